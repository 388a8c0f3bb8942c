module tb_vb_desc_fetch #(
    parameter int NUM_QUEUES = 8,
    parameter int NUM_JOBS = 64,
    parameter int CYCLE_LIMIT = 200000
);
  import vb_pkg::*;
  import vb_desc_pkg::*;

  localparam int COUNT_W = $clog2(NUM_JOBS + 1);
  localparam int FAIR_JOBS = NUM_JOBS / NUM_QUEUES;
  localparam int SQ_LOG2 = 4;
  localparam int SQ_SIZE = 1 << SQ_LOG2;
  localparam longint SQ_AREA = 64'h1000_0000;
  localparam int READ_LATENCY = 40;
  localparam int SWEEP = 6;

  typedef struct {
    int     tag;
    int     beats;
    longint due;
  } read_t;

  logic                                          clk;
  logic                                          rst_n;
  logic        [ NUM_QUEUES-1:0]                 queue_enable;
  ring_base_t  [ NUM_QUEUES-1:0]                 queue_sq_base;
  ring_log2_t  [ NUM_QUEUES-1:0]                 queue_sq_log2;
  ring_idx_t   [ NUM_QUEUES-1:0]                 queue_sq_tail;
  tenant_t     [ NUM_QUEUES-1:0]                 queue_tenant;
  logic        [NUM_TENANTS-1:0][CAP_JOBS_W-1:0] tenant_cap_jobs;
  logic                                          engine_enable;
  logic        [ NUM_QUEUES-1:0]                 queue_discard;
  logic        [ NUM_QUEUES-1:0]                 queue_clear;
  logic        [ NUM_QUEUES-1:0]                 desc_err;
  logic                                          head_valid;
  queue_t                                        head_queue;
  logic        [            2:0]                 head_count;
  ring_idx_t                                     sq_head          [    NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0]                 queue_error;
  logic        [ NUM_QUEUES-1:0]                 restart;
  logic        [ NUM_QUEUES-1:0]                 has_work;
  logic        [    COUNT_W-1:0]                 jobs             [    NUM_QUEUES];
  logic        [    COUNT_W-1:0]                 shared_free;
  logic        [    COUNT_W-1:0]                 shared_used      [   NUM_TENANTS];
  logic                                          charge_valid;
  queue_t                                        charge_queue;
  logic                                          alloc_valid;
  queue_t                                        alloc_queue;
  tenant_t                                       alloc_tenant;
  job_t                                          alloc_job;
  logic        [ NUM_QUEUES-1:0]                 queue_reads_ok;
  logic        [NUM_TENANTS-1:0]                 tenant_reads_ok;
  logic                                          prio_tag_avail;
  ctrl_tag_t                                     prio_tag;
  logic                                          shared_tag_avail;
  ctrl_tag_t                                     shared_tag;
  logic                                          claim_valid;
  ctrl_tag_t                                     claim_tag;
  queue_t                                        claim_queue;
  tenant_t                                       claim_tenant;
  logic                                          req_valid;
  logic                                          req_ready;
  ctrl_tag_t                                     req_tag;
  addr_t                                         req_addr;
  logic        [            2:0]                 req_count;
  tenant_t                                       req_tenant;
  job_t                                          req_jobs         [DESC_PER_FETCH];
  logic                                          cr_req_valid;
  ctrl_tag_t                                     cr_req_tag;
  addr_t                                         cr_req_addr;
  logic        [            3:0]                 cr_req_beats;
  logic                                          cr_rsp_valid;
  ctrl_tag_t                                     cr_rsp_tag;
  logic                                          cr_rsp_last;
  logic                                          adm_valid;
  queue_t                                        adm_queue;
  logic        [ NUM_QUEUES-1:0]                 queue_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // outputs the cases do not look at
  logic                                          wr_valid;
  logic                                          wr_half;
  job_t                                          wr_job;
  desc_half_t                                    wr_data;
  job_t                                          adm_job;
  tenant_t                                       adm_tenant;
  adm_fields_t                                   adm_fields;
  status_e                                       adm_read_status;
  logic                                          sgl_valid;
  logic                                          sgl_dst;
  queue_t                                        sgl_queue;
  logic        [            1:0]                 sgl_lanes;
  sgl_pair_t                                     sgl_pair;
  status_e                                       sgl_status;
  logic                                          src_req_ready;
  logic                                          dst_req_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vb_desc_fetch #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_JOBS  (NUM_JOBS)
  ) u_fetch (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_queue_enable    (queue_enable),
      .i_queue_sq_base   (queue_sq_base),
      .i_queue_sq_log2   (queue_sq_log2),
      .i_queue_sq_tail   (queue_sq_tail),
      .i_queue_tenant    (queue_tenant),
      .i_tenant_cap_jobs (tenant_cap_jobs),
      .i_engine_enable   (engine_enable),
      .i_queue_discard   (queue_discard),
      .i_queue_clear     (queue_clear),
      .i_error_set       (desc_err),
      .i_head_valid      (head_valid),
      .i_head_queue      (head_queue),
      .i_head_count      (head_count),
      .o_sq_head         (sq_head),
      .o_queue_error     (queue_error),
      .o_restart         (restart),
      .o_has_work        (has_work),
      .i_jobs            (jobs),
      .i_shared_free     (shared_free),
      .i_shared_used     (shared_used),
      .i_charge_valid    (charge_valid),
      .i_charge_queue    (charge_queue),
      .i_charge_bytes    (ahead_t'(AHEAD_MIN)),
      .i_charge_class    (CLASS_W'($clog2(AHEAD_MIN))),
      .i_release_valid   (1'b0),
      .i_release_queue   ('0),
      .i_release_bytes   ('0),
      .i_alloc_ready     (1'b1),
      .i_alloc_job       (alloc_job),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_queue     (alloc_queue),
      .o_alloc_tenant    (alloc_tenant),
      .i_queue_reads_ok  (queue_reads_ok),
      .i_tenant_reads_ok (tenant_reads_ok),
      .i_prio_tag_avail  (prio_tag_avail),
      .i_prio_tag        (prio_tag),
      .i_shared_tag_avail(shared_tag_avail),
      .i_shared_tag      (shared_tag),
      .o_claim_valid     (claim_valid),
      .o_claim_tag       (claim_tag),
      .o_claim_queue     (claim_queue),
      .o_claim_tenant    (claim_tenant),
      .o_req_valid       (req_valid),
      .i_req_ready       (req_ready),
      .o_req_tag         (req_tag),
      .o_req_addr        (req_addr),
      .o_req_count       (req_count),
      .o_req_tenant      (req_tenant),
      .o_req_jobs        (req_jobs)
  );

  vb_desc_ctrl_rd #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_ctrl_rd (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .o_prio_tag_avail  (prio_tag_avail),
      .o_prio_tag        (prio_tag),
      .o_shared_tag_avail(shared_tag_avail),
      .o_shared_tag      (shared_tag),
      .i_claim_valid     (claim_valid),
      .i_claim_tag       (claim_tag),
      .i_claim_queue     (claim_queue),
      .i_claim_tenant    (claim_tenant),
      .o_queue_reads_ok  (queue_reads_ok),
      .o_tenant_reads_ok (tenant_reads_ok),
      .i_desc_req_valid  (req_valid),
      .o_desc_req_ready  (req_ready),
      .i_desc_req_tag    (req_tag),
      .i_desc_req_addr   (req_addr),
      .i_desc_req_count  (req_count),
      .i_desc_req_tenant (req_tenant),
      .i_desc_req_jobs   (req_jobs),
      .i_src_req_valid   (1'b0),
      .o_src_req_ready   (src_req_ready),
      .i_src_req         ('0),
      .i_dst_req_valid   (1'b0),
      .o_dst_req_ready   (dst_req_ready),
      .i_dst_req         ('0),
      .o_cr_req_valid    (cr_req_valid),
      .i_cr_req_ready    (1'b1),
      .o_cr_req_tag      (cr_req_tag),
      .o_cr_req_addr     (cr_req_addr),
      .o_cr_req_beats    (cr_req_beats),
      .i_cr_rsp_valid    (cr_rsp_valid),
      .i_cr_rsp_tag      (cr_rsp_tag),
      .i_cr_rsp_data     ('0),
      .i_cr_rsp_last     (cr_rsp_last),
      .i_cr_rsp_resp     (RESP_OKAY),
      .o_wr_valid        (wr_valid),
      .o_wr_half         (wr_half),
      .o_wr_job          (wr_job),
      .o_wr_data         (wr_data),
      .o_adm_valid       (adm_valid),
      .o_adm_job         (adm_job),
      .o_adm_queue       (adm_queue),
      .o_adm_tenant      (adm_tenant),
      .o_adm_fields      (adm_fields),
      .o_adm_read_status (adm_read_status),
      .o_sgl_valid       (sgl_valid),
      .o_sgl_dst         (sgl_dst),
      .o_sgl_queue       (sgl_queue),
      .o_sgl_lanes       (sgl_lanes),
      .o_sgl_pair        (sgl_pair),
      .o_sgl_status      (sgl_status),
      .o_head_valid      (head_valid),
      .o_head_queue      (head_queue),
      .o_head_count      (head_count),
      .o_desc_err        (desc_err),
      .o_queue_busy      (queue_busy)
  );

  // testbench state
  longint cycle;
  int     errors;
  int     fetched     [    NUM_QUEUES];
  int     claim_tail  [    NUM_QUEUES];
  longint claim_cycle [    NUM_QUEUES];
  int     pass_allocs [    NUM_QUEUES];
  int     claims      [             $];
  int     zero_passes;
  int     cap_limit   [   NUM_TENANTS];
  longint cap_cycle   [   NUM_TENANTS];
  int     next_job;
  logic   hold_valid;
  int     hold_queue;
  int     hold_count;
  logic   drop_valid;
  int     drop_queue;
  int     tag_queue   [CTRL_READ_TAGS];
  int     open_passes;
  bit     trace;
  read_t  reads       [             $];
  int     rsp_beat;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int ring_distance(input int from, input int to);
    return (to - from + SQ_SIZE) % SQ_SIZE;
  endfunction

  // job table: each queue's first entry is its own, the rest are shared.
  // The scenario asks for changes through one-cycle requests, so this is
  // the only process that writes the counts.
  always @(posedge clk) begin
    if (!rst_n) begin
      next_job <= 0;
      shared_free <= COUNT_W'(NUM_JOBS - NUM_QUEUES);
      for (int q = 0; q < NUM_QUEUES; q++) jobs[q] <= '0;
      for (int t = 0; t < NUM_TENANTS; t++) shared_used[t] <= '0;
    end else begin
      int free_count;
      int queue_jobs [ NUM_QUEUES];
      int tenant_used[NUM_TENANTS];
      free_count = int'(shared_free);
      foreach (queue_jobs[q]) queue_jobs[q] = int'(jobs[q]);
      foreach (tenant_used[t]) tenant_used[t] = int'(shared_used[t]);
      if (alloc_valid) begin
        int q;
        int t;
        q = int'(alloc_queue);
        t = int'(alloc_tenant);
        if (queue_jobs[q] != 0) begin
          tenant_used[t]++;
          free_count--;
          if (cap_limit[t] != 0 && tenant_used[t] > cap_limit[t] && claim_cycle[q] >= cap_cycle[t])
            fail($sformatf("queue %0d took a shared entry above the cap of tenant %0d", q, t));
        end
        queue_jobs[q]++;
        pass_allocs[q]++;
        next_job <= (next_job + 1) % NUM_JOBS;
      end
      if (hold_valid) begin
        int shared_change;
        shared_change = ((hold_count > 0) ? hold_count - 1 : 0)
            - ((queue_jobs[hold_queue] > 0) ? queue_jobs[hold_queue] - 1 : 0);
        tenant_used[int'(queue_tenant[hold_queue])] += shared_change;
        free_count -= shared_change;
        queue_jobs[hold_queue] = hold_count;
      end
      if (drop_valid && queue_jobs[drop_queue] > 1) begin
        tenant_used[int'(queue_tenant[drop_queue])]--;
        free_count++;
        queue_jobs[drop_queue]--;
      end
      shared_free <= COUNT_W'(free_count);
      foreach (queue_jobs[q]) jobs[q] <= COUNT_W'(queue_jobs[q]);
      foreach (tenant_used[t]) shared_used[t] <= COUNT_W'(tenant_used[t]);
    end
  end

  assign alloc_job = job_t'(next_job);

  // claims and requests against the ring
  always @(posedge clk) begin
    if (!rst_n) begin
      open_passes = 0;
    end else begin
      cycle <= cycle + 1;
      if (claim_valid) begin
        int q;
        q = int'(claim_queue);
        claims.push_back(q);
        if (trace) $display("cycle %0d: claim of queue %0d, tag %0d", cycle, q, claim_tag);
        tag_queue[int'(claim_tag)] = q;
        open_passes++;
        claim_tail[q]  = int'(queue_sq_tail[q]);
        claim_cycle[q] = cycle;
        pass_allocs[q] = 0;
        if (queue_discard[q]) fail($sformatf("queue %0d claimed while discarded", q));
        if (!queue_enable[q]) fail($sformatf("queue %0d claimed while disabled", q));
      end
      if (req_valid && req_ready) begin
        int q;
        q = tag_queue[int'(req_tag)];
        open_passes--;
        if (int'(req_count) > ring_distance(fetched[q], claim_tail[q]))
          fail($sformatf(
               "queue %0d read %0d descriptors from %0d with the tail at %0d",
               q,
               req_count,
               fetched[q],
               claim_tail[q]
               ));
        if (pass_allocs[q] != int'(req_count))
          fail($sformatf(
               "queue %0d took %0d entries for %0d descriptors", q, pass_allocs[q], req_count));
        if (req_count == '0) begin
          zero_passes++;
        end else if (req_addr != addr_t'(SQ_AREA + 64'h1000 * q + 64 * fetched[q])) begin
          fail($sformatf("queue %0d read at %h, descriptor %0d expected", q, req_addr, fetched[q]));
        end
        fetched[q] = (fetched[q] + int'(req_count)) % SQ_SIZE;
      end
    end
  end

  // memory: every read answers after a fixed latency, one beat per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      cr_rsp_valid <= 1'b0;
      rsp_beat <= 0;
      reads.delete();
    end else begin
      if (cr_req_valid) begin
        reads.push_back('{tag: int'(cr_req_tag), beats: int'(cr_req_beats),
                        due: cycle + longint'(READ_LATENCY)});
      end
      cr_rsp_valid <= 1'b0;
      if (reads.size() != 0 && reads[0].due <= cycle) begin
        cr_rsp_valid <= 1'b1;
        cr_rsp_tag   <= ctrl_tag_t'(reads[0].tag);
        cr_rsp_last  <= (rsp_beat + 1 == reads[0].beats);
        if (rsp_beat + 1 == reads[0].beats) begin
          rsp_beat <= 0;
          void'(reads.pop_front());
        end else begin
          rsp_beat <= rsp_beat + 1;
        end
      end
    end
  end

  // admission charges every landed descriptor the minimum
  always @(posedge clk) begin
    if (!rst_n) begin
      charge_valid <= 1'b0;
    end else begin
      charge_valid <= adm_valid;
      charge_queue <= adm_queue;
    end
  end

  // Whole vectors are written at once, because an indexed nonblocking write
  // in a loop of a task keeps only its last element here.
  task automatic start(input int queues_used);
    ring_base_t [NUM_QUEUES-1:0] bases;
    tenant_t [NUM_QUEUES-1:0] tenants;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bases[q] = ring_base_t'((SQ_AREA + 64'h1000 * q) >> RING_ALIGN_W);
      tenants[q] = tenant_t'(q);
      fetched[q] = 0;
      claim_tail[q] = 0;
      claim_cycle[q] = 0;
      pass_allocs[q] = 0;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      cap_limit[t] = 0;
      cap_cycle[t] = 0;
    end
    rst_n <= 1'b0;
    engine_enable <= 1'b0;
    queue_discard <= '0;
    queue_clear <= '0;
    queue_enable <= '0;
    queue_sq_base <= bases;
    queue_sq_log2 <= {NUM_QUEUES{ring_log2_t'(SQ_LOG2)}};
    queue_sq_tail <= '0;
    queue_tenant <= tenants;
    tenant_cap_jobs <= '0;
    hold_valid <= 1'b0;
    drop_valid <= 1'b0;
    claims.delete();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    engine_enable <= 1'b1;
    queue_enable <= NUM_QUEUES'((1 << queues_used) - 1);
    repeat (4) @(posedge clk);
  endtask

  // Reset for exactly one clock edge with the configuration kept. Every
  // register of the design returns to its reset value, so the rings are
  // fetched again from their bases.
  task automatic reset_one_cycle();
    rst_n <= 1'b0;
    @(posedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      fetched[q] = 0;
      claim_tail[q] = 0;
      claim_cycle[q] = 0;
      pass_allocs[q] = 0;
    end
    claims.delete();
    rst_n <= 1'b1;
  endtask

  // random doorbells, discards and released entries for a number of cycles
  task automatic random_traffic(input int steps);
    for (int step = 0; step < steps; step++) begin
      int q;
      q = $urandom_range(0, NUM_QUEUES - 1);
      if ($urandom_range(0, 9) == 0) begin
        queue_sq_tail[q] <= ring_idx_t'((int'(queue_sq_tail[q]) + $urandom_range(1, 5)) % SQ_SIZE);
      end
      if ($urandom_range(0, 49) == 0) queue_discard[q] <= !queue_discard[q];
      drop_valid <= ($urandom_range(0, 29) == 0);
      drop_queue <= $urandom_range(0, NUM_QUEUES - 1);
      @(posedge clk);
    end
  endtask

  // queue q holds n entries, n - 1 of them shared
  task automatic hold(input int q, input int n);
    hold_valid <= 1'b1;
    hold_queue <= q;
    hold_count <= n;
    @(posedge clk);
    hold_valid <= 1'b0;
  endtask

  // idle once nothing has moved for 100 cycles, longer than a read
  task automatic wait_idle(input string name);
    int first_cycle;
    int quiet;
    first_cycle = int'(cycle);
    quiet = 0;
    while (quiet < 100 && int'(cycle) - first_cycle < 5000) begin
      @(posedge clk);
      if (queue_busy != '0 || open_passes != 0 || reads.size() != 0 || claim_valid) quiet = 0;
      else quiet++;
    end
    if (queue_busy != '0 || open_passes != 0)
      fail($sformatf(
           "%s: control reads still busy (queues %b, %0d passes open, %0d reads)",
           name,
           queue_busy,
           open_passes,
           reads.size()
           ));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (int'(sq_head[q]) != fetched[q])
        fail($sformatf("%s: queue %0d head %0d after %0d fetched", name, q, sq_head[q], fetched[q]
             ));
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    zero_passes = 0;
    rst_n = 1'b0;
    trace = $test$plusargs("trace");
    hold_valid = 1'b0;
    drop_valid = 1'b0;

    // A winner that fails its check in the claim cycle holds back the lower
    // classes: queue 1 and 2 hold fewer than the fair share, queue 3 more, and
    // queue 1 is discarded around its claim. Queue 2 must go before queue 3.
    for (int offset = 0; offset < SWEEP; offset++) begin
      int first;
      start(4);
      hold(1, 2);
      hold(2, 2);
      hold(3, FAIR_JOBS + 1);
      for (int q = 1; q <= 3; q++) queue_sq_tail[q] <= ring_idx_t'(4);
      repeat (offset) @(posedge clk);
      queue_discard[1] <= 1'b1;
      repeat (200) @(posedge clk);
      first = -1;
      foreach (claims[k]) begin
        if (claims[k] != 1 && first < 0) first = claims[k];
      end
      if (first != 2)
        fail($sformatf("offset %0d: queue %0d claimed before queue 2", offset, first));
      wait_idle($sformatf("class order, offset %0d", offset));
    end

    // A tail written back to the fetch pointer between the flags and the claim
    // leaves a pass with nothing to read.
    for (int offset = 0; offset < SWEEP; offset++) begin
      start(5);
      queue_sq_tail[4] <= ring_idx_t'(3);
      repeat (offset) @(posedge clk);
      queue_sq_tail[4] <= '0;
      repeat (200) @(posedge clk);
      wait_idle($sformatf("tail written back, offset %0d", offset));
    end
    if (zero_passes == 0) fail("no pass ended with nothing to read after a tail written back");
    $display("tail written back: %0d passes with nothing to read", zero_passes);

    // A cap lowered to the tenant's use between the flags and the claim.
    zero_passes = 0;
    for (int offset = 0; offset < SWEEP; offset++) begin
      start(6);
      hold(5, 2);
      tenant_cap_jobs[5] <= CAP_JOBS_W'(3);
      repeat (3) @(posedge clk);
      queue_sq_tail[5] <= ring_idx_t'(8);
      repeat (offset) @(posedge clk);
      tenant_cap_jobs[5] <= CAP_JOBS_W'(1);
      cap_limit[5] = 1;
      cap_cycle[5] = cycle + 1;
      repeat (200) @(posedge clk);
      wait_idle($sformatf("cap lowered, offset %0d", offset));
    end
    if (zero_passes == 0) fail("no pass ended with nothing to read after a cap write");
    $display("cap lowered: %0d passes with nothing to read", zero_passes);

    // Many queues with rings of random length, doorbells and discards at
    // random: every claimed pass reads inside the ring and takes one entry
    // per descriptor.
    for (int round = 0; round < 20; round++) begin
      start(NUM_QUEUES);
      random_traffic(400);
      queue_discard <= '0;
      drop_valid <= 1'b0;
      wait_idle($sformatf("random round %0d", round));
    end

    // The same traffic with a reset of one cycle in the middle, with reads,
    // claims and takes of the picks in flight.
    for (int round = 0; round < 10; round++) begin
      start(NUM_QUEUES);
      random_traffic($urandom_range(50, 300));
      reset_one_cycle();
      random_traffic(300);
      queue_discard <= '0;
      drop_valid <= 1'b0;
      wait_idle($sformatf("one-cycle reset, round %0d", round));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * CYCLE_LIMIT);
    $display("TEST FAILED: cycle limit");
    $finish;
  end

endmodule
