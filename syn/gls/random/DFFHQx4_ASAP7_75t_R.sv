`timescale 1ns / 1ps

module DFFHQx4_ASAP7_75t_R (
    input  logic CLK,
    input  logic D,
    output logic Q
);

  initial Q = tb_gls_reset.random_start_bit();

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
