module DFFHQx4_ASAP7_75t_R (
    input  logic CLK,
    input  logic D,
    output logic Q
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
