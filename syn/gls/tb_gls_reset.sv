`timescale 1ns / 1ps

module tb_gls_reset;

  localparam int unsigned NUM_QUEUES = 8;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned CONTROLS = 18 + NUM_QUEUES;

  logic                         clk;
  logic                         rst_n;
  logic                         host_awready;
  logic                         host_wready;
  logic                         host_bvalid;
  logic                         host_arready;
  logic                         host_rvalid;
  logic                         key_awready;
  logic                         key_wready;
  logic                         key_bvalid;
  logic                         key_arready;
  logic                         key_rvalid;
  logic                         m_awvalid;
  logic                         m_wvalid;
  logic                         m_bready;
  logic                         m_arvalid;
  logic                         m_rready;
  logic                         in_tready;
  logic                         out_tvalid;
  logic        [NUM_QUEUES-1:0] irq;
  logic                         err_irq;
  logic        [  CONTROLS-1:0] controls;
  string                        names         [CONTROLS];
  int                           failures;
  int unsigned                  random_state;
  bit                           random_seeded;

  // every input idle, every ready from outside high
  vb_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_host_awvalid(1'b0),
      .o_host_awready(host_awready),
      .i_host_awaddr ('0),
      .i_host_awprot ('0),
      .i_host_wvalid (1'b0),
      .o_host_wready (host_wready),
      .i_host_wdata  ('0),
      .i_host_wstrb  ('0),
      .o_host_bvalid (host_bvalid),
      .i_host_bready (1'b1),
      .o_host_bresp  (),
      .i_host_arvalid(1'b0),
      .o_host_arready(host_arready),
      .i_host_araddr ('0),
      .i_host_arprot ('0),
      .o_host_rvalid (host_rvalid),
      .i_host_rready (1'b1),
      .o_host_rdata  (),
      .o_host_rresp  (),
      .i_key_awvalid (1'b0),
      .o_key_awready (key_awready),
      .i_key_awaddr  ('0),
      .i_key_awprot  ('0),
      .i_key_wvalid  (1'b0),
      .o_key_wready  (key_wready),
      .i_key_wdata   ('0),
      .i_key_wstrb   ('0),
      .o_key_bvalid  (key_bvalid),
      .i_key_bready  (1'b1),
      .o_key_bresp   (),
      .i_key_arvalid (1'b0),
      .o_key_arready (key_arready),
      .i_key_araddr  ('0),
      .i_key_arprot  ('0),
      .o_key_rvalid  (key_rvalid),
      .i_key_rready  (1'b1),
      .o_key_rdata   (),
      .o_key_rresp   (),
      .o_m_awvalid   (m_awvalid),
      .i_m_awready   (1'b1),
      .o_m_awid      (),
      .o_m_awaddr    (),
      .o_m_awlen     (),
      .o_m_awsize    (),
      .o_m_awburst   (),
      .o_m_awcache   (),
      .o_m_awprot    (),
      .o_m_wvalid    (m_wvalid),
      .i_m_wready    (1'b1),
      .o_m_wdata     (),
      .o_m_wstrb     (),
      .o_m_wlast     (),
      .i_m_bvalid    (1'b0),
      .o_m_bready    (m_bready),
      .i_m_bid       ('0),
      .i_m_bresp     ('0),
      .o_m_arvalid   (m_arvalid),
      .i_m_arready   (1'b1),
      .o_m_arid      (),
      .o_m_araddr    (),
      .o_m_arlen     (),
      .o_m_arsize    (),
      .o_m_arburst   (),
      .o_m_arcache   (),
      .o_m_arprot    (),
      .i_m_rvalid    (1'b0),
      .o_m_rready    (m_rready),
      .i_m_rid       ('0),
      .i_m_rdata     ('0),
      .i_m_rresp     ('0),
      .i_m_rlast     (1'b0),
      .i_in_tvalid   (1'b0),
      .o_in_tready   (in_tready),
      .i_in_tdata    ('0),
      .i_in_tlast    (1'b0),
      .i_in_tuser    ('0),
      .o_out_tvalid  (out_tvalid),
      .i_out_tready  (1'b1),
      .o_out_tdata   (),
      .o_out_tlast   (),
      .o_out_tuser   (),
      .o_irq         (irq),
      .o_err_irq     (err_irq)
  );

  assign controls = {
    host_awready,
    host_wready,
    host_bvalid,
    host_arready,
    host_rvalid,
    key_awready,
    key_wready,
    key_bvalid,
    key_arready,
    key_rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    in_tready,
    out_tvalid,
    err_irq,
    irq
  };

  initial begin
    names[0]  = "o_host_awready";
    names[1]  = "o_host_wready";
    names[2]  = "o_host_bvalid";
    names[3]  = "o_host_arready";
    names[4]  = "o_host_rvalid";
    names[5]  = "o_key_awready";
    names[6]  = "o_key_wready";
    names[7]  = "o_key_bvalid";
    names[8]  = "o_key_arready";
    names[9]  = "o_key_rvalid";
    names[10] = "o_m_awvalid";
    names[11] = "o_m_wvalid";
    names[12] = "o_m_bready";
    names[13] = "o_m_arvalid";
    names[14] = "o_m_rready";
    names[15] = "o_in_tready";
    names[16] = "o_out_tvalid";
    names[17] = "o_err_irq";
    for (int q = 0; q < NUM_QUEUES; q++) begin
      names[CONTROLS-1-q] = $sformatf("o_irq[%0d]", q);
    end
  end

  // First values of the random-start cell models, a xorshift sequence from
  // +seed. The default cell models leave every register at X instead.
  function automatic bit random_start_bit();
    int unsigned steps = 1;
    if (!random_seeded) begin
      if (!$value$plusargs("seed=%d", random_state)) begin
        random_state = 1;
      end
      random_state = random_state * 32'h9e37_79b9 + 32'h7f4a_7c15;
      random_seeded = 1'b1;
      steps = 9;
    end
    repeat (steps) begin
      random_state = random_state ^ (random_state << 13);
      random_state = random_state ^ (random_state >> 17);
      random_state = random_state ^ (random_state << 5);
    end
    return random_state[31];
  endfunction

  // clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    failures = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      $display("controls %0d %b", cycle, controls);
      for (int c = 0; c < CONTROLS; c++) begin
        if (controls[CONTROLS-1-c] !== 1'b0 && controls[CONTROLS-1-c] !== 1'b1) begin
          $display("cycle %0d after reset: %s is unknown", cycle, names[c]);
          failures++;
        end
      end
    end
    if (failures == 0) begin
      $display("TEST PASSED: %0d control outputs known for %0d cycles after reset", CONTROLS,
               CHECK_CYCLES);
    end else begin
      $display("TEST FAILED: %0d unknown samples", failures);
    end
    $finish;
  end

endmodule
