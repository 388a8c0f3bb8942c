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
    input  word_t                         i_wr_data,
    input  logic        [LITE_STRB_W-1:0] i_wr_strb,
    // reset handshake
    input  logic                          i_treset_active,
    output logic                          o_treset_start,
    // outputs
    output tenant_cfg_t                   o_cfg,
    output word_t                         o_words        [TENANT_WORDS]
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

  logic  [   WEIGHT_W-1:0] weight_r;
  logic  [   WEIGHT_W-1:0] weight_nxt;
  logic  [ CAP_PIPE_W-1:0] cap_pipe_r;
  logic  [ CAP_PIPE_W-1:0] cap_pipe_nxt;
  logic  [ CAP_TAGS_W-1:0] cap_tags_r;
  logic  [ CAP_TAGS_W-1:0] cap_tags_nxt;
  logic  [BUF_BYTES_W-1:0] cap_bytes_r;
  logic  [BUF_BYTES_W-1:0] cap_bytes_nxt;
  logic  [ CAP_JOBS_W-1:0] cap_jobs_r;
  logic  [ CAP_JOBS_W-1:0] cap_jobs_nxt;
  logic  [CAP_CACHE_W-1:0] cap_cache_r;
  logic  [CAP_CACHE_W-1:0] cap_cache_nxt;
  logic                    start_r;
  logic                    start_nxt;
  // only the fields of the written register are used
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                   merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign merged = apply_strobe(o_words[i_wr_reg], i_wr_data, i_wr_strb);

  always_comb begin
    weight_nxt = weight_r;
    cap_pipe_nxt = cap_pipe_r;
    cap_tags_nxt = cap_tags_r;
    cap_bytes_nxt = cap_bytes_r;
    cap_jobs_nxt = cap_jobs_r;
    cap_cache_nxt = cap_cache_r;
    start_nxt = 1'b0;
    if (i_wr_valid) begin
      unique case (i_wr_reg)
        TREG_WEIGHT: weight_nxt = merged[WEIGHT_W-1:0];
        TREG_CAP_PIPE_SLOTS: cap_pipe_nxt = merged[CAP_PIPE_W-1:0];
        TREG_CAP_READ_TAGS: cap_tags_nxt = merged[CAP_TAGS_W-1:0];
        TREG_CAP_BUF_BYTES: cap_bytes_nxt = merged[BUF_BYTES_W-1:0];
        TREG_CAP_JOBS: cap_jobs_nxt = merged[CAP_JOBS_W-1:0];
        TREG_CAP_CACHE: cap_cache_nxt = merged[CAP_CACHE_W-1:0];
        // a start while one is running has no effect
        TREG_RESET: start_nxt = i_wr_strb[0] && i_wr_data[0] && !i_treset_active && !start_r;
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_r <= WEIGHT_W'(1);
      cap_pipe_r <= '0;
      cap_tags_r <= CAP_TAGS_RESET;
      cap_bytes_r <= CAP_BYTES_RESET;
      cap_jobs_r <= CAP_JOBS_RESET;
      cap_cache_r <= CAP_CACHE_RESET;
      start_r <= 1'b0;
    end else begin
      weight_r <= weight_nxt;
      cap_pipe_r <= cap_pipe_nxt;
      cap_tags_r <= cap_tags_nxt;
      cap_bytes_r <= cap_bytes_nxt;
      cap_jobs_r <= cap_jobs_nxt;
      cap_cache_r <= cap_cache_nxt;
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

  // read view, RESET also covers the cycle before the controller answers
  always_comb begin
    for (int w = 0; w < TENANT_WORDS; w++) begin
      o_words[w] = '0;
    end
    o_words[TREG_WEIGHT][WEIGHT_W-1:0] = weight_r;
    o_words[TREG_CAP_PIPE_SLOTS][CAP_PIPE_W-1:0] = cap_pipe_r;
    o_words[TREG_CAP_READ_TAGS][CAP_TAGS_W-1:0] = cap_tags_r;
    o_words[TREG_CAP_BUF_BYTES][BUF_BYTES_W-1:0] = cap_bytes_r;
    o_words[TREG_CAP_JOBS][CAP_JOBS_W-1:0] = cap_jobs_r;
    o_words[TREG_CAP_CACHE][CAP_CACHE_W-1:0] = cap_cache_r;
    o_words[TREG_RESET][0] = i_treset_active || start_r;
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
`endif

endmodule
