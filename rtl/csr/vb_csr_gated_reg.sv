module vb_csr_gated_reg #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic             gated_clk;
  logic [WIDTH-1:0] data_r;

  vb_clkgate u_gate (
      .i_clk    (i_clk),
      .i_en     (i_en),
      .i_test_en(1'b0),
      .o_clk    (gated_clk)
  );

  // The register has no reset of its own. In reset the owner opens the gate
  // and drives the reset value, so no reset gate sits in front of the data.
  always_ff @(posedge gated_clk) begin
    data_r <= i_data;
  end

  assign o_data = data_r;

endmodule
