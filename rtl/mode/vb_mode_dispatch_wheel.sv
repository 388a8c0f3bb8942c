module vb_mode_dispatch_wheel #(
    parameter  int unsigned NUM_STREAMS    = 64,
    parameter  int unsigned LENGTH         = 32,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_write,
    input  logic                      i_steal,
    input  logic [STREAM_INDEX_W-1:0] i_stream,
    output logic                      o_done_valid,
    output logic                      o_done_steal,
    output logic [STREAM_INDEX_W-1:0] o_done_stream
);

  localparam int unsigned POINTER_W = (LENGTH > 1) ? $clog2(LENGTH) : 1;

  typedef logic [POINTER_W-1:0] pointer_t;

  logic     [        LENGTH-1:0] valid_r;
  logic     [        LENGTH-1:0] steal_r;
  logic     [STREAM_INDEX_W-1:0] stream_r  [LENGTH];
  pointer_t                      pointer_r;

  // an entry written now is read again LENGTH cycles later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      steal_r   <= '0;
      pointer_r <= '0;
    end else begin
      valid_r[pointer_r] <= i_write;
      steal_r[pointer_r] <= i_write && i_steal;
      pointer_r <= (pointer_r == pointer_t'(LENGTH - 1)) ? '0 : pointer_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    stream_r[pointer_r] <= i_stream;
  end

  assign o_done_valid  = valid_r[pointer_r];
  assign o_done_steal  = steal_r[pointer_r];
  assign o_done_stream = stream_r[pointer_r];

`ifndef SYNTHESIS
  a_steal_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_steal |-> o_done_valid);
`endif

endmodule
