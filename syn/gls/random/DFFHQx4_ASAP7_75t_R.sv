`timescale 1ns / 1ps

module DFFHQx4_ASAP7_75t_R (
    input  wire CLK,
    input  wire D,
    output wire Q
);

  logic start;

  initial start = tb_gls_reset.random_start_bit();

  vb_gls_random_dff u_state (Q, CLK, D, start);

endmodule
