module vb_csr_tenant
  import vb_pkg::*;
  import vb_axil_pkg::*;
  import vb_csr_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned NUM_JOBS = 256,
    parameter int unsigned CACHE_ENTRIES = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // register write, already decoded to this tenant
    input  logic                          i_wr_valid,
    input  tenant_reg_e                   i_wr_reg,
    input  logic        [BUF_BYTES_W-1:0] i_wr_data,
    input  logic        [LITE_STRB_W-1:0] i_wr_strb,
    // register read, selected by tenant in the top
    input  tenant_reg_e                   i_rd_reg,
    output word_t                         o_rd_data,
    // reset handshake
    input  logic                          i_treset_active,
    output logic                          o_treset_start,
    // outputs
    output tenant_cfg_t                   o_cfg
);

  // Caps reset to three quarters of their pools, so a tenant left at the
  // reset values leaves a quarter of every pool to the others. The pipe
  // never stalls, so its slots need no cap.
  localparam int unsigned SHARED_JOBS = NUM_JOBS - NUM_QUEUES;
  localparam int unsigned BUF_POOL_BYTES = NUM_PIPES * (LAND_SLOTS + OUT_SLOTS) * SLOT_CHARGE_BYTES;
  localparam logic [CAP_TAGS_W-1:0] CAP_TAGS_RESET = CAP_TAGS_W'(cap_reset(DATA_READ_TAGS));
  localparam logic [BUF_BYTES_W-1:0] CAP_BYTES_RESET = BUF_BYTES_W'(cap_reset(BUF_POOL_BYTES));
  localparam logic [CAP_JOBS_W-1:0] CAP_JOBS_RESET = CAP_JOBS_W'(cap_reset(SHARED_JOBS));
  localparam logic [CAP_CACHE_W-1:0] CAP_CACHE_RESET = CAP_CACHE_W'(cap_reset(CACHE_ENTRIES));

  // clock gates of the caps, one per written byte
  localparam int unsigned BYTES_LANES = (BUF_BYTES_W + 7) / 8;
  localparam int unsigned JOBS_LANES = (CAP_JOBS_W + 7) / 8;
  localparam int unsigned GATE_WEIGHT = 0;
  localparam int unsigned GATE_PIPE = GATE_WEIGHT + 1;
  localparam int unsigned GATE_TAGS = GATE_PIPE + 1;
  localparam int unsigned GATE_BYTES = GATE_TAGS + 1;
  localparam int unsigned GATE_JOBS = GATE_BYTES + BYTES_LANES;
  localparam int unsigned GATE_CACHE = GATE_JOBS + JOBS_LANES;
  localparam int unsigned GATES = GATE_CACHE + 1;

  logic  [       GATES-1:0] gate_enable;
  logic  [    WEIGHT_W-1:0] weight_r;
  logic  [  CAP_PIPE_W-1:0] cap_pipe_r;
  logic  [  CAP_TAGS_W-1:0] cap_tags_r;
  logic  [ BUF_BYTES_W-1:0] cap_bytes_r;
  logic  [  CAP_JOBS_W-1:0] cap_jobs_r;
  logic  [ CAP_CACHE_W-1:0] cap_cache_r;
  logic                     start_r;
  logic                     start_nxt;
  logic  [TENANT_WORDS-1:0] word_write;
  logic  [TENANT_WORDS-1:0] word_read;
  logic  [ BUF_BYTES_W-1:0] load_data;
  logic                     in_reset;
  word_t                    words       [TENANT_WORDS];

  always_comb begin
    for (int w = 0; w < TENANT_WORDS; w++) begin
      word_write[w] = i_wr_valid && i_wr_reg == tenant_reg_e'(w);
      word_read[w]  = i_rd_reg == tenant_reg_e'(w);
    end
  end

  assign in_reset  = !i_rst_n;
  assign load_data = in_reset ? '0 : i_wr_data;

  // clock gate enables
  always_comb begin
    gate_enable = '0;
    gate_enable[GATE_WEIGHT] = word_write[TREG_WEIGHT] && i_wr_strb[0];
    gate_enable[GATE_PIPE] = word_write[TREG_CAP_PIPE_SLOTS] && i_wr_strb[0];
    gate_enable[GATE_TAGS] = word_write[TREG_CAP_READ_TAGS] && i_wr_strb[0];
    for (int b = 0; b < BYTES_LANES; b++) begin
      gate_enable[GATE_BYTES+b] = word_write[TREG_CAP_BUF_BYTES] && i_wr_strb[b];
    end
    for (int b = 0; b < JOBS_LANES; b++) begin
      gate_enable[GATE_JOBS+b] = word_write[TREG_CAP_JOBS] && i_wr_strb[b];
    end
    gate_enable[GATE_CACHE] = word_write[TREG_CAP_CACHE] && i_wr_strb[0];
    gate_enable = gate_enable | {GATES{in_reset}};
  end

  // Gated registers load the write data, zero in reset while every gate is
  // open, with the ones of their reset value added then.
  vb_csr_gated_reg #(
      .WIDTH(WEIGHT_W)
  ) u_weight (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_WEIGHT]),
      .i_data(load_data[WEIGHT_W-1:0] | {{(WEIGHT_W - 1) {1'b0}}, in_reset}),
      .o_data(weight_r)
  );

  vb_csr_gated_reg #(
      .WIDTH(CAP_PIPE_W)
  ) u_cap_pipe (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_PIPE]),
      .i_data(load_data[CAP_PIPE_W-1:0]),
      .o_data(cap_pipe_r)
  );

  vb_csr_gated_reg #(
      .WIDTH(CAP_TAGS_W)
  ) u_cap_tags (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_TAGS]),
      .i_data(load_data[CAP_TAGS_W-1:0] | (CAP_TAGS_RESET & {CAP_TAGS_W{in_reset}})),
      .o_data(cap_tags_r)
  );

  for (genvar b = 0; b < BYTES_LANES; b++) begin : g_bytes
    localparam int unsigned WIDTH = (b == BYTES_LANES - 1) ? BUF_BYTES_W - 8 * b : 8;

    vb_csr_gated_reg #(
        .WIDTH(WIDTH)
    ) u_byte (
        .i_clk (i_clk),
        .i_en  (gate_enable[GATE_BYTES+b]),
        .i_data(load_data[8*b+:WIDTH] | (CAP_BYTES_RESET[8*b+:WIDTH] & {WIDTH{in_reset}})),
        .o_data(cap_bytes_r[8*b+:WIDTH])
    );
  end

  for (genvar b = 0; b < JOBS_LANES; b++) begin : g_jobs
    localparam int unsigned WIDTH = (b == JOBS_LANES - 1) ? CAP_JOBS_W - 8 * b : 8;

    vb_csr_gated_reg #(
        .WIDTH(WIDTH)
    ) u_byte (
        .i_clk (i_clk),
        .i_en  (gate_enable[GATE_JOBS+b]),
        .i_data(load_data[8*b+:WIDTH] | (CAP_JOBS_RESET[8*b+:WIDTH] & {WIDTH{in_reset}})),
        .o_data(cap_jobs_r[8*b+:WIDTH])
    );
  end

  vb_csr_gated_reg #(
      .WIDTH(CAP_CACHE_W)
  ) u_cap_cache (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_CACHE]),
      .i_data(load_data[CAP_CACHE_W-1:0] | (CAP_CACHE_RESET & {CAP_CACHE_W{in_reset}})),
      .o_data(cap_cache_r)
  );

  // a start while one is running has no effect
  assign start_nxt = word_write[TREG_RESET] && i_wr_strb[0] && i_wr_data[0] &&
      !i_treset_active && !start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= start_nxt;
    end
  end

  // configuration out, a zero weight counts as one
  always_comb begin
    o_cfg.weight = (weight_r == '0) ? WEIGHT_W'(1) : weight_r;
    o_cfg.cap_pipe_slots = cap_pipe_r;
    o_cfg.cap_read_tags = cap_tags_r;
    o_cfg.cap_buf_bytes = cap_bytes_r;
    o_cfg.cap_jobs = cap_jobs_r;
    o_cfg.cap_cache = cap_cache_r;
  end

  assign o_treset_start = start_r && i_rst_n;

  // register words, RESET also covers the cycle before the controller answers
  always_comb begin
    for (int w = 0; w < TENANT_WORDS; w++) begin
      words[w] = '0;
    end
    words[TREG_WEIGHT][WEIGHT_W-1:0] = weight_r;
    words[TREG_CAP_PIPE_SLOTS][CAP_PIPE_W-1:0] = cap_pipe_r;
    words[TREG_CAP_READ_TAGS][CAP_TAGS_W-1:0] = cap_tags_r;
    words[TREG_CAP_BUF_BYTES][BUF_BYTES_W-1:0] = cap_bytes_r;
    words[TREG_CAP_JOBS][CAP_JOBS_W-1:0] = cap_jobs_r;
    words[TREG_CAP_CACHE][CAP_CACHE_W-1:0] = cap_cache_r;
    words[TREG_RESET][0] = i_treset_active || start_r;
  end

  // read select, an and-or over the one-hot word
  always_comb begin
    o_rd_data = '0;
    for (int w = 0; w < TENANT_WORDS; w++) begin
      o_rd_data = o_rd_data | (words[w] & {LITE_DATA_W{word_read[w]}});
    end
  end

`ifndef SYNTHESIS
  initial begin
    a_caps_fit :
    assert (NUM_JOBS >= NUM_QUEUES && 32'(CAP_TAGS_RESET) == cap_reset(
        DATA_READ_TAGS
    ) && 32'(CAP_BYTES_RESET) == cap_reset(
        BUF_POOL_BYTES
    ) && 32'(CAP_JOBS_RESET) == cap_reset(
        SHARED_JOBS
    ) && 32'(CAP_CACHE_RESET) == cap_reset(
        CACHE_ENTRIES
    ));
  end

  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_treset_start |=> !o_treset_start);
  a_start_not_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_treset_start |-> !i_treset_active);
  a_no_write_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_wr_valid);
`endif

endmodule
