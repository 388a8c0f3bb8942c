`timescale 1ns / 1ps

module DFFHQNx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire D,
    output wire QN
);

  logic start;
  wire  state;

  initial start = tb_gls_reset.random_start_bit();

  vb_gls_random_dff u_state (state, CLK, D, start);

  assign QN = !state;

endmodule
