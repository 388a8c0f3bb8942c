module tb_fv_order_jobs;
  import vb_pkg::*;
  import vb_mode_pkg::*;

  parameter int unsigned NUM_QUEUES = 2;
  parameter int unsigned CACHE_ENTRIES = 2;
  parameter int unsigned LAND_USED_W = 2;
  parameter int unsigned OUT_USED_W = 2;
  parameter int unsigned STALLS = 1;
  parameter int unsigned CYCLES = 100000;

  localparam int unsigned QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned ENTRY_INDEX_W = (CACHE_ENTRIES > 1) ? $clog2(CACHE_ENTRIES) : 1;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     accept_valid;
  logic            [QUEUE_INDEX_W-1:0]      accept_queue;
  logic            [BEAT_OFFSET_W-1:0]      accept_offset;
  logic            [              2:0]      job_mode;
  logic                                     job_decrypt;
  logic            [              5:0]      job_length;
  logic            [              5:0]      job_aad_len;
  logic            [              4:0]      job_tag_len;
  logic            [              1:0]      job_du_size;
  logic            [ENTRY_INDEX_W-1:0]      job_entry;
  logic                                     land_valid;
  logic            [  LAND_USED_W-1:0]      land_slot;
  logic                                     land_error;
  logic                                     out_avail;
  logic            [CACHE_ENTRIES-1:0]      entry_ready;
  logic                                     tk_ready;
  logic                                     tk_answer;
  logic            [              1:0][1:0] cap;

  // event counts, so that a run that never reaches the checked cases fails
  longint unsigned                          writes;
  longint unsigned                          dones;
  longint unsigned                          jobs;
  longint unsigned                          skipped;
  longint unsigned                          mode_jobs      [5];
  longint unsigned                          gcm_splits;
  longint unsigned                          xts_steals;
  longint unsigned                          two_job_rounds;

  fv_order_jobs #(
      .NUM_QUEUES   (NUM_QUEUES),
      .CACHE_ENTRIES(CACHE_ENTRIES),
      .LAND_USED_W  (LAND_USED_W),
      .OUT_USED_W   (OUT_USED_W),
      .STALLS       (STALLS)
  ) u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_accept_valid (accept_valid),
      .i_accept_queue (accept_queue),
      .i_accept_offset(accept_offset),
      .i_job_mode     (job_mode),
      .i_job_decrypt  (job_decrypt),
      .i_job_length   (job_length),
      .i_job_aad_len  (job_aad_len),
      .i_job_tag_len  (job_tag_len),
      .i_job_du_size  (job_du_size),
      .i_job_entry    (job_entry),
      .i_land_valid   (land_valid),
      .i_land_slot    (land_slot),
      .i_land_error   (land_error),
      .i_out_avail    (out_avail),
      .i_entry_ready  (entry_ready),
      .i_tk_ready     (tk_ready),
      .i_tk_answer    (tk_answer),
      .i_cap          (cap)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // inputs change after each rising edge
  task automatic drive();
    accept_valid = chance(40);
    accept_queue = QUEUE_INDEX_W'($urandom);
    accept_offset = BEAT_OFFSET_W'($urandom);
    job_mode = 3'($urandom % 5);
    job_decrypt = chance(50);
    job_length = chance(50) ? 6'(16 * (1 + $urandom % 3)) : 6'(1 + $urandom % 48);
    job_aad_len = chance(50) ? '0 : 6'($urandom % 33);
    job_tag_len = 5'(4 + $urandom % 13);
    job_du_size = 2'($urandom % 3);
    job_entry = ENTRY_INDEX_W'($urandom);
    land_valid = chance(50);
    land_slot = LAND_USED_W'($urandom);
    land_error = chance(3);
    out_avail = chance(70);
    entry_ready = CACHE_ENTRIES'($urandom) | CACHE_ENTRIES'($urandom);
    tk_ready = chance(60);
    tk_answer = chance(40);
    if (chance(1)) begin
      for (int t = 0; t < 2; t++) begin
        cap[t] = 2'($urandom);
      end
    end
  endtask

  initial begin
    rst_n  = 1'b0;
    cap[0] = '0;
    cap[1] = '0;
    drive();
    writes = 0;
    dones = 0;
    jobs = 0;
    skipped = 0;
    gcm_splits = 0;
    xts_steals = 0;
    two_job_rounds = 0;
    for (int m = 0; m < 5; m++) begin
      mode_jobs[m] = 0;
    end
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      #0.5 drive();
    end
    $display("writes %0d dones %0d jobs %0d skipped %0d ecb %0d cbc %0d ctr %0d gcm %0d xts %0d",
             writes, dones, jobs, skipped, mode_jobs[0], mode_jobs[1], mode_jobs[2], mode_jobs[3],
             mode_jobs[4]);
    $display("gcm tags in two blocks %0d xts steals %0d", gcm_splits, xts_steals);
    if (writes < 64'(CYCLES / 20) || jobs < 64'(CYCLES / 200) || skipped == 0 || gcm_splits == 0 ||
        xts_steals == 0 || !u_harness.two_jobs_gcm_xts) begin
      $fatal(1, "stimulus did not reach the checked cases");
    end
    for (int m = 0; m < 5; m++) begin
      if (mode_jobs[m] < 64'(CYCLES / 2000)) $fatal(1, "too few jobs of mode %0d", m);
    end
    $display("TEST PASSED");
    $finish;
  end

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.out_wr_valid) writes++;
      if (u_harness.out_done_valid) begin
        dones++;
        if (u_harness.out_done.discard) skipped++;
        if (u_harness.out_done.last) jobs++;
      end
      if (u_harness.pipe_in.valid && u_harness.pipe_in.chunk_last &&
          32'(u_harness.pipe_in.mode) < 5) begin
        if (u_harness.in_head.last) mode_jobs[3'(u_harness.pipe_in.mode)]++;
      end
      if (u_harness.pipe_in.valid && u_harness.pipe_in.kind == KIND_TAG &&
          !u_harness.pipe_in.chunk_last) begin
        gcm_splits++;
      end
      if (u_harness.pipe_in.valid && u_harness.pipe_in.kind == KIND_STEAL) xts_steals++;
    end
  end

endmodule
