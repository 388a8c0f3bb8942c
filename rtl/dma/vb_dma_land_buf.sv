module vb_dma_land_buf
  import vb_pkg::*;
  import vb_dma_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // returning beats
    input  logic                     i_wr_valid,
    input  land_t                    i_wr_slot,
    input  logic   [LAND_WORD_W-1:0] i_wr_word,
    input  beat_t                    i_wr_data,
    // 16-byte windows
    input  logic                     i_rd_valid,
    input  land_t                    i_rd_slot,
    input  logic   [            7:0] i_rd_offset,
    output block_t                   o_rd_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_WORD_W = LAND_WORD_W - 1;
  localparam int unsigned BANK_DEPTH = LAND_SLOTS * LAND_WORDS / BANKS;
  localparam int unsigned BANK_ADDR_W = LAND_W + BANK_WORD_W;

  logic   [LAND_WORD_W-1:0] first_word;
  logic   [BANK_WORD_W-1:0] first_row;
  logic   [BANK_WORD_W-1:0] even_row;
  logic   [BANK_WORD_W-1:0] odd_row;
  logic   [BANK_ADDR_W-1:0] read_addr   [BANKS];
  logic   [BANK_ADDR_W-1:0] write_addr;
  beat_t                    bank_rdata  [BANKS];
  logic                     odd_first_r;
  lane_t                    lane_r;
  logic                     read_r;
  beat_t                    low_word;
  beat_t                    high_word;
  logic   [   2*DATA_W-1:0] window;
  logic   [    BLOCK_W-1:0] window_le;
  block_t                   data_r;

  // word pair holding the window, wrapping inside the slot
  assign first_word = i_rd_offset[7:BEAT_SHIFT];
  assign first_row = first_word[LAND_WORD_W-1:1];
  assign even_row = first_row + BANK_WORD_W'(first_word[0]);
  assign odd_row = first_row;
  assign read_addr[0] = {i_rd_slot, even_row};
  assign read_addr[1] = {i_rd_slot, odd_row};
  assign write_addr = {i_wr_slot, i_wr_word[LAND_WORD_W-1:1]};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    vb_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_wr_valid && i_rst_n && (i_wr_word[0] == 1'(b))),
        .i_waddr(write_addr),
        .i_wdata(i_wr_data),
        .i_re   (i_rd_valid),
        .i_raddr(read_addr[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      odd_first_r <= first_word[0];
      lane_r <= i_rd_offset[BEAT_SHIFT-1:0];
    end
  end

  // shift out the window and turn it big-endian
  assign low_word = odd_first_r ? bank_rdata[1] : bank_rdata[0];
  assign high_word = odd_first_r ? bank_rdata[0] : bank_rdata[1];
  assign window = {high_word, low_word};
  assign window_le = BLOCK_W'(window >> {lane_r, 3'b000});

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      data_r <= block_from_le(window_le);
    end
  end

  assign o_rd_data = data_r;

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_wr_valid, i_rd_valid}));
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !$isunknown(
      {i_wr_slot, i_wr_word}
  ));
  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !$isunknown(
      {i_rd_slot, i_rd_offset}
  ));
`endif

endmodule
