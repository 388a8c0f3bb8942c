`timescale 1ns / 1ps

module DFFHQNx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic D,
    output logic QN
);

  initial QN = tb_gls_reset.random_start_bit();

  always @(posedge CLK) begin
    QN <= !D;
  end

endmodule
