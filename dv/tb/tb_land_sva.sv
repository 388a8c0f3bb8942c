module tb_land_sva
  import vb_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_land_valid,
    input logic [LAND_W-1:0] i_land_slot,
    input logic              i_free_valid,
    input logic [LAND_W-1:0] i_free_slot
);

  // landed slots not yet released
  logic [LAND_SLOTS-1:0] landed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landed_r <= '0;
    end else begin
      if (i_free_valid) landed_r[i_free_slot] <= 1'b0;
      if (i_land_valid) landed_r[i_land_slot] <= 1'b1;
    end
  end

  a_land_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land_valid |-> !landed_r[i_land_slot])
  else $error("landing slot %0d reported landed twice without a release", i_land_slot);

  a_land_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land_valid && i_free_valid |-> i_free_slot != i_land_slot)
  else $error("landing slot %0d landed in the cycle of its release", i_land_slot);

endmodule

bind vb_mode tb_land_sva u_land_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_land_valid(i_land_valid),
    .i_land_slot (i_land_slot),
    .i_free_valid(o_land_free_valid),
    .i_free_slot (o_land_free_slot)
);
