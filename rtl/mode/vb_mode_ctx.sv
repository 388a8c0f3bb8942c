module vb_mode_ctx
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS    = 64,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // read, data in the next cycle
    input  logic                          i_rd_valid,
    input  logic     [STREAM_INDEX_W-1:0] i_rd_stream,
    output context_t                      o_rd_context,
    // write
    input  logic                          i_wr_valid,
    input  logic     [STREAM_INDEX_W-1:0] i_wr_stream,
    input  context_t                      i_wr_context
);

  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;

  localparam int unsigned CONTEXT_W = $bits(context_t);

  stream_index_t                 rd_stream_r;
  logic                          last_valid_r;
  stream_index_t                 last_stream_r;
  context_t                      last_context_r;
  logic          [CONTEXT_W-1:0] ram_rdata;

  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(CONTEXT_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid && i_rst_n),
      .i_waddr(i_wr_stream),
      .i_wdata(i_wr_context),
      .i_re   (i_rd_valid && i_rst_n),
      .i_raddr(i_rd_stream),
      .o_rdata(ram_rdata)
  );

  // The RAM returns old data for a write in the cycle of the read, so that
  // write is kept one cycle and replaces the read data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r  <= 1'b0;
      last_stream_r <= '0;
      rd_stream_r   <= '0;
    end else begin
      last_valid_r  <= i_wr_valid;
      last_stream_r <= i_wr_stream;
      if (i_rd_valid) begin
        rd_stream_r <= i_rd_stream;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      last_context_r <= i_wr_context;
    end
  end

  assign o_rd_context = (last_valid_r && (last_stream_r == rd_stream_r)) ? last_context_r :
      context_t'(ram_rdata);

`ifndef SYNTHESIS
  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> 32'(i_rd_stream) < NUM_STREAMS);
  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> 32'(i_wr_stream) < NUM_STREAMS);
`endif

endmodule
