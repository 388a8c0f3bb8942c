`timescale 1ns / 1ps

module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic enable_latched;

  initial enable_latched = tb_gls_reset.random_start_bit();

  always @(CLK or ENA or SE) begin
    if (!CLK) begin
      enable_latched = ENA || SE;
    end
  end

  assign GCLK = CLK && enable_latched;

endmodule
