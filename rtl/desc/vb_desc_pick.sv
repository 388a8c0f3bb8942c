module vb_desc_pick #(
    parameter int unsigned N = 64,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_req,
    input  logic               i_take,
    input  logic [      N-1:0] i_kill,
    output logic               o_valid,
    output logic [INDEX_W-1:0] o_index,
    output logic [      N-1:0] o_grant
);

  // Sets every bit at or above the lowest set bit, in log2(N) OR levels.
  function automatic logic [N-1:0] fill_up(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // pointer as a thermometer of the queues after the last winner taken
  logic [      N-1:0] mask_r;
  logic [      N-1:0] masked_fill;
  logic [      N-1:0] full_fill;
  logic [      N-1:0] pick_fill;
  logic [      N-1:0] pick_above;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] index;

  // winner of the requests of the cycle before
  logic               valid_r;
  logic [INDEX_W-1:0] index_r;
  logic [      N-1:0] grant_r;
  logic [      N-1:0] above_r;

  assign masked_fill = fill_up(i_req & mask_r);
  assign full_fill = fill_up(i_req);
  assign pick_fill = masked_fill[N-1] ? masked_fill : full_fill;
  assign grant = pick_fill & ~pick_above;

  if (N > 1) begin : g_above
    assign pick_above = {pick_fill[N-2:0], 1'b0};
  end else begin : g_single
    assign pick_above = '0;
  end

  always_comb begin
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        index = index | INDEX_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      mask_r  <= '0;
    end else begin
      valid_r <= full_fill[N-1] && ((grant & i_kill) == '0) && !i_take;
      if (i_take && valid_r) begin
        mask_r <= above_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    index_r <= index;
    grant_r <= grant;
    above_r <= pick_above;
  end

  assign o_valid = valid_r;
  assign o_index = index_r;
  assign o_grant = grant_r;

`ifndef SYNTHESIS
  // cycles since the reset, for the checks that look back
  int unsigned up_cycles;

  vb_up_cycles #(
      .LOOK_BACK(1)
  ) u_up_cycles (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_up_cycles(up_cycles)
  );

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_req, i_take, i_kill}));
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> valid_r);
  a_winner_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_cycles >= 1 && valid_r |-> (($past(
      i_req
  ) & grant_r) != '0) && $onehot(
      grant_r
  ) && grant_r[index_r]);
  a_above_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> above_r == (fill_up(
      grant_r
  ) << 1));
  a_winner_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_cycles >= 1 && valid_r |-> ($past(
      i_kill
  ) & grant_r) == '0);
  a_mask_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_r == fill_up(mask_r));
  a_mask_moves_on_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_cycles >= 1 && !$past(
      i_take
  ) |-> $stable(
      mask_r
  ));
`endif

endmodule
