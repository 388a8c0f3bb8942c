module vb_dma_out_buf
  import vb_pkg::*;
  import vb_dma_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // result blocks
    input  logic                             i_wr_valid,
    input  out_t                             i_wr_slot,
    input  logic        [   OUT_BLOCK_W-1:0] i_wr_block,
    input  block_t                           i_wr_data,
    // four blocks from a signed first block, data one cycle later
    input  logic                             i_rd_valid,
    input  out_t                             i_rd_slot,
    input  logic signed [WINDOW_BLOCK_W-1:0] i_rd_block,
    output logic        [     4*BLOCK_W-1:0] o_rd_window
);

  localparam int unsigned BANK_DEPTH = OUT_SLOTS * OUT_BANK_ROWS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  logic        [   BANK_ADDR_W-1:0] write_base;
  logic        [   BANK_ADDR_W-1:0] write_addr;
  logic        [   BANK_ADDR_W-1:0] read_base;
  logic        [   BANK_ADDR_W-1:0] read_addr  [OUT_BANKS];
  block_t                           bank_rdata [OUT_BANKS];
  logic        [               1:0] rotate_r;
  logic signed [WINDOW_BLOCK_W-3:0] first_row;

  // a slot takes OUT_BANK_ROWS rows of every bank
  function automatic logic [BANK_ADDR_W-1:0] slot_base(input out_t slot);
    return BANK_ADDR_W'(slot) * BANK_ADDR_W'(OUT_BANK_ROWS);
  endfunction

  assign write_base = slot_base(i_wr_slot);
  assign write_addr = write_base + BANK_ADDR_W'(i_wr_block[OUT_BLOCK_W-1:2]);
  assign read_base  = slot_base(i_rd_slot);

  // Bank k holds the one block of the four that is k modulo 4. It sits one
  // row below the first block's row when k is below the first block's bank.
  assign first_row  = (WINDOW_BLOCK_W - 2)'(i_rd_block >>> 2);

  for (genvar k = 0; k < OUT_BANKS; k++) begin : g_bank
    logic                             wraps;
    logic signed [WINDOW_BLOCK_W-3:0] row;
    logic                             in_slot;

    if (k == OUT_BANKS - 1) begin : g_last
      assign wraps = 1'b0;
    end else begin : g_wrap
      assign wraps = 2'(k) < i_rd_block[1:0];
    end
    assign row = first_row + (WINDOW_BLOCK_W - 2)'(wraps);
    assign in_slot = (row >= 0) && ({row, 2'(k)} < WINDOW_BLOCK_W'(OUT_SLOT_BLOCKS));
    assign read_addr[k] = read_base + (in_slot ? BANK_ADDR_W'(row) : '0);

    vb_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(BLOCK_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_wr_valid && i_rst_n && (i_wr_block[1:0] == 2'(k))),
        .i_waddr(write_addr),
        .i_wdata(i_wr_data),
        .i_re   (i_rd_valid),
        .i_raddr(read_addr[k]),
        .o_rdata(bank_rdata[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rotate_r <= i_rd_block[1:0];
    end
  end

  // window bytes in memory order, byte 0 of the first block lowest
  always_comb begin
    for (int i = 0; i < OUT_BANKS; i++) begin
      o_rd_window[i*BLOCK_W+:BLOCK_W] = block_to_le(bank_rdata[2'(rotate_r+2'(i))]);
    end
  end

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_wr_valid, i_rd_valid}));
  a_write_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> 32'(i_wr_block) < OUT_SLOT_BLOCKS && 32'(i_wr_slot) < OUT_SLOTS);
  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> 32'(i_rd_slot) < OUT_SLOTS && i_rd_block >= -2 && i_rd_block < 18);
`endif

endmodule
