module vb_up_cycles #(
    parameter  int unsigned LOOK_BACK = 1,
    localparam int unsigned COUNT_W   = $clog2(LOOK_BACK + 1)
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output int unsigned o_up_cycles
);

  // cycles since the reset, saturating at the look-back
  logic [COUNT_W-1:0] up_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_cycles_r <= '0;
    end else if (32'(up_cycles_r) < LOOK_BACK) begin
      up_cycles_r <= up_cycles_r + 1'b1;
    end
  end

  assign o_up_cycles = 32'(up_cycles_r);

`ifndef SYNTHESIS
  a_saturated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_up_cycles <= LOOK_BACK);
  a_counts_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_up_cycles < LOOK_BACK |=> o_up_cycles == $past(
      o_up_cycles
  ) + 1);
`endif

endmodule
