module vb_inline_out
  import vb_pkg::*;
  import vb_inline_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // results of pipe 0 for the port's output slots
    input  logic                          i_wr_valid,
    input  out_part_t                     i_wr_part,
    input  logic        [OUT_BLOCK_W-1:0] i_wr_block,
    input  block_t                        i_wr_data,
    // next sector to send
    input  logic                          i_start_valid,
    output logic                          o_start_ready,
    input  logic                          i_start_ok,
    input  logic                          i_start_4k,
    input  part_count_t                   i_start_parts,
    output logic                          o_part_free,
    // status of the oldest record, whose beats are at the port
    input  status_e                       i_head_status,
    output logic                          o_present,
    output logic                          o_pop,
    // output port
    output logic                          o_out_tvalid,
    input  logic                          i_out_tready,
    output beat_t                         o_out_tdata,
    output logic                          o_out_tlast,
    output status_e                       o_out_tuser
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BANK_DEPTH = OUT_PARTS * PART_BEATS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  // walk over the beats of one sector
  logic                           walk_r;
  logic                           walk_ok_r;
  logic                           walk_4k_r;
  part_count_t                    walk_parts_r;
  sector_beat_t                   walk_beat_r;
  out_part_t                      part_head_r;
  logic                           walk_step;
  logic                           walk_end;
  logic                           part_end;
  part_count_t                    walk_part;

  // read stage
  logic                           rd_valid_r;
  logic                           rd_first_r;
  logic                           rd_last_r;
  logic                           rd_zero_r;
  logic         [    BLOCK_W-1:0] bank_rdata   [BLOCKS_PER_BEAT];
  logic         [BANK_ADDR_W-1:0] bank_waddr;
  logic         [BANK_ADDR_W-1:0] bank_raddr;
  out_beat_t                      fifo_in;
  out_beat_t                      fifo_out;
  logic                           fifo_ready;
  logic                           fifo_valid;
  logic         [    COUNT_W-1:0] fifo_count;
  logic         [    COUNT_W-1:0] in_flight;

  // sector walk
  assign o_start_ready = !walk_r;
  assign in_flight = fifo_count + COUNT_W'(rd_valid_r);
  assign walk_step = walk_r && (in_flight < COUNT_W'(FIFO_DEPTH));
  assign walk_end = walk_beat_r == sector_last_beat(walk_4k_r);
  assign part_end = walk_beat_r[PART_BEAT_W-1:0] == '1;
  assign walk_part = part_count_t'(walk_beat_r >> PART_BEAT_W);
  assign o_part_free = walk_step && part_end && (walk_part < walk_parts_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= 1'b0;
      walk_ok_r <= 1'b0;
      walk_4k_r <= 1'b0;
      walk_parts_r <= '0;
      walk_beat_r <= '0;
      part_head_r <= '0;
    end else begin
      if (i_start_valid && o_start_ready) begin
        walk_r <= 1'b1;
        walk_ok_r <= i_start_ok;
        walk_4k_r <= i_start_4k;
        walk_parts_r <= i_start_parts;
        walk_beat_r <= '0;
      end else if (walk_step) begin
        walk_beat_r <= walk_beat_r + 1'b1;
        if (walk_end) begin
          walk_r <= 1'b0;
        end
      end
      if (o_part_free) begin
        part_head_r <= part_head_r + 1'b1;
      end
    end
  end

  // output RAM, even and odd blocks of a beat in two banks
  assign bank_waddr = {i_wr_part, i_wr_block[PART_BEAT_W:1]};
  assign bank_raddr = {part_head_r, walk_beat_r[PART_BEAT_W-1:0]};

  for (genvar b = 0; b < BLOCKS_PER_BEAT; b++) begin : g_bank
    vb_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(BLOCK_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_we   (i_wr_valid && (i_wr_block[0] == 1'(b))),
        .i_waddr(bank_waddr),
        .i_wdata(block_to_le(i_wr_data)),
        .i_re   (walk_step && walk_ok_r),
        .i_raddr(bank_raddr),
        .o_rdata(bank_rdata[b])
    );
  end

  // read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= walk_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_step) begin
      rd_first_r <= walk_beat_r == '0;
      rd_last_r  <= walk_end;
      rd_zero_r  <= !walk_ok_r;
    end
  end

  always_comb begin
    fifo_in.first = rd_first_r;
    fifo_in.last  = rd_last_r;
    fifo_in.data  = {bank_rdata[1], bank_rdata[0]} & {DATA_W{!rd_zero_r}};
  end

  vb_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(out_beat_t))
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_valid_r),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(fifo_valid),
      .i_ready(i_out_tready),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  // The status of the record is applied here and not at the read, because an
  // abort may still reach a sector whose beats wait in the FIFO.
  assign o_out_tvalid = fifo_valid;
  assign o_out_tdata = fifo_out.data & {DATA_W{i_head_status == ST_OK}};
  assign o_out_tlast = fifo_out.last;
  assign o_out_tuser = fifo_out.last ? i_head_status : ST_OK;
  assign o_present = fifo_valid && fifo_out.first;
  assign o_pop = fifo_valid && i_out_tready && fifo_out.last;

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> fifo_ready);
  a_parts_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && o_start_ready |-> i_start_parts <= sector_parts(
      i_start_4k
  ));
  a_ok_has_all_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && o_start_ready && i_start_ok |-> i_start_parts == sector_parts(
      i_start_4k
  ));
  a_write_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> 32'(i_wr_block) < PART_BEATS * BLOCKS_PER_BEAT);
`endif

endmodule
