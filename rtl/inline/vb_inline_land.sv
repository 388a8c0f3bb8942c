module vb_inline_land
  import vb_pkg::*;
  import vb_inline_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // input part allocation and release
    output logic                       o_part_avail,
    output part_id_t                   o_part_id,
    input  logic                       i_part_take,
    input  logic     [   IN_PARTS-1:0] i_part_drop,
    // input beats
    input  logic                       i_wr_valid,
    input  part_id_t                   i_wr_part,
    input  logic     [PART_BEAT_W-1:0] i_wr_beat,
    input  beat_t                      i_wr_data,
    // landing numbers lent by the data mover
    input  logic                       i_map_valid,
    input  land_t                      i_map_land,
    input  part_id_t                   i_map_part,
    input  logic                       i_dma_land_valid,
    output logic                       o_land_valid,
    output land_t                      o_land_slot,
    // landing reads and releases of pipe 0
    input  logic                       i_rd_valid,
    input  land_t                      i_rd_slot,
    input  logic     [            7:0] i_rd_offset,
    output logic                       o_rd_mine,
    output logic                       o_rd_data_mine,
    output block_t                     o_rd_data,
    input  logic                       i_free_valid,
    input  land_t                      i_free_slot,
    output logic     [   IN_PARTS-1:0] o_part_held
);

  localparam int unsigned RAM_DEPTH = IN_PARTS * PART_BEATS;
  localparam int unsigned NOTICE_DEPTH = 2;

  logic     [  IN_PARTS-1:0] free_r;
  logic     [  IN_PARTS-1:0] free_nxt;
  logic     [LAND_SLOTS-1:0] mine_r;
  logic     [LAND_SLOTS-1:0] mine_nxt;
  part_id_t                  part_of_r      [LAND_SLOTS];
  logic     [  IN_PARTS-1:0] take_mask;
  logic     [  IN_PARTS-1:0] land_free_mask;
  logic                      land_free_mine;

  logic                      notice_push_r;
  land_t                     notice_land_r;
  logic                      notice_ready;
  logic                      notice_valid;
  land_t                     notice_land;

  logic                      rd_mine;
  logic     [           1:0] rd_mine_r;
  logic                      rd_half_r;
  beat_t                     rd_beat;
  block_t                    rd_data_r;

  // free input parts, lowest first
  always_comb begin
    o_part_avail = free_r != '0;
    o_part_id = '0;
    for (int p = IN_PARTS - 1; p >= 0; p--) begin
      if (free_r[p]) begin
        o_part_id = part_id_t'(p);
      end
    end
  end

  assign land_free_mine = i_free_valid && mine_r[i_free_slot];

  always_comb begin
    take_mask = '0;
    take_mask[o_part_id] = i_part_take;
    land_free_mask = '0;
    land_free_mask[part_of_r[i_free_slot]] = land_free_mine;
    free_nxt = (free_r & ~take_mask) | i_part_drop | land_free_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      free_r <= free_nxt;
    end
  end

  assign o_part_held = ~free_r;

  // landing numbers that name an input part
  always_comb begin
    mine_nxt = mine_r;
    if (land_free_mine) begin
      mine_nxt[i_free_slot] = 1'b0;
    end
    if (i_map_valid) begin
      mine_nxt[i_map_land] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mine_r <= '0;
    end else begin
      mine_r <= mine_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_map_valid) begin
      part_of_r[i_map_land] <= i_map_part;
    end
  end

  // landed notices, two cycles after the grant and never beside the data mover's
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_push_r <= 1'b0;
    end else begin
      notice_push_r <= i_map_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_map_valid) begin
      notice_land_r <= i_map_land;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  vb_fifo #(
      .DEPTH(NOTICE_DEPTH),
      .WIDTH(LAND_W)
  ) u_notice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(notice_push_r),
      .o_ready(notice_ready),
      .i_data (notice_land_r),
      .o_valid(notice_valid),
      .i_ready(!i_dma_land_valid),
      .o_data (notice_land),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_land_valid = notice_valid && !i_dma_land_valid;
  assign o_land_slot = notice_land;

  // input RAM, one beat per row
  assign rd_mine = i_rd_valid && mine_r[i_rd_slot];

  vb_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr({i_wr_part, i_wr_beat}),
      .i_wdata(i_wr_data),
      .i_re   (rd_mine),
      .i_raddr({part_of_r[i_rd_slot], i_rd_offset[7:5]}),
      .o_rdata(rd_beat)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_mine_r <= '0;
    end else begin
      rd_mine_r <= {rd_mine_r[0], rd_mine};
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_mine) begin
      rd_half_r <= i_rd_offset[4];
    end
    if (rd_mine_r[0]) begin
      rd_data_r <= block_from_le(rd_half_r ? rd_beat[BLOCK_W+:BLOCK_W] : rd_beat[0+:BLOCK_W]);
    end
  end

  assign o_rd_mine = rd_mine;
  assign o_rd_data_mine = rd_mine_r[1];
  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_part_take |-> o_part_avail);
  a_drop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_part_drop & free_r) == '0);
  a_drop_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_part_drop & take_mask) == '0);
  a_drop_not_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_part_drop & land_free_mask) == '0);
  a_map_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_valid |-> !mine_r[i_map_land]);
  a_map_held_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_valid |-> !free_r[i_map_part]);
  a_write_held_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> !free_r[i_wr_part] || (i_part_take && i_wr_part == o_part_id));
  a_read_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_mine |-> i_rd_offset[3:0] == '0);
  a_notice_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notice_push_r |-> notice_ready);
`endif

endmodule
