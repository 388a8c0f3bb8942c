module tb_pool_account
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES  = 2
) (
    input logic i_clk,
    input logic i_rst_n
);

  typedef enum int unsigned {
    POOL_JOBS,
    POOL_DESC_READS,
    POOL_READ_TAGS,
    POOL_LANDING,
    POOL_PINS,
    POOL_OFFER,
    POOL_ORDER,
    POOL_PIPE,
    POOL_OUTPUT,
    POOL_RECORDS,
    POOL_FLIGHT,
    POOL_WRITE_TAGS,
    POOL_CTRL_WRITES,
    POOLS
  } pool_e;

  localparam string POOL_NAMES[POOLS] = '{
      "job_entries",
      "desc_reads",
      "read_tags",
      "landing_slots",
      "cache_pins",
      "offer",
      "sched_order",
      "pipe_slots",
      "output_slots",
      "write_records",
      "write_flight",
      "write_tags",
      "cmpl_write_tags"
  };

  // occupancy sums, cycles refused by the free pool and by the tenant's cap
  longint unsigned occupancy[POOLS][NUM_TENANTS];
  longint unsigned refused[POOLS][NUM_TENANTS];
  longint unsigned capped[POOLS][NUM_TENANTS];
  longint unsigned waiting[POOLS][NUM_TENANTS];
  longint unsigned cycles;
  longint unsigned first_cycle;
  longint unsigned cycle;

  // shadow owners of landing and output slots
  int land_owner[NUM_PIPES][LAND_SLOTS];
  int out_owner[NUM_PIPES][OUT_SLOTS];
  int land_held[NUM_TENANTS];
  int out_held[NUM_TENANTS];

  // per-pipe views of the dispatcher, one generate block per mode unit
  int pipe_slots[NUM_PIPES][NUM_TENANTS];
  bit pipe_work[NUM_PIPES][NUM_TENANTS];
  bit pipe_issued[NUM_PIPES][NUM_TENANTS];
  bit pipe_capped[NUM_PIPES][NUM_TENANTS];
  bit out_work[NUM_PIPES][NUM_TENANTS];
  bit out_refused[NUM_PIPES][NUM_TENANTS];
  bit claim_seen[NUM_PIPES];
  int claim_tenant[NUM_PIPES];
  int claim_slot[NUM_PIPES];
  bit out_free[NUM_PIPES][2];
  int out_free_slot[NUM_PIPES][2];
  bit alloc_seen[NUM_PIPES];
  int alloc_slot[NUM_PIPES];
  bit land_free_seen[NUM_PIPES];
  int land_free_slot[NUM_PIPES];

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    always_comb begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        pipe_slots[p][t]  = int'(tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.u_slots.slots_r[t]);
        pipe_work[p][t]   = 1'b0;
        pipe_issued[p][t] = 1'b0;
        pipe_capped[p][t] = 1'b0;
        out_work[p][t]    = 1'b0;
        out_refused[p][t] = 1'b0;
      end
      claim_tenant[p] = -1;
      for (int s = 0; s < $size(tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.plan_r); s++) begin
        int t;
        bit ready;
        t = int'(tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.plan_r[s].tenant);
        ready = tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.loaded_r[s] &&
            tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.claimed_r[s] &&
            !tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.waiting_r[s] &&
            tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.key_ok[s] &&
            !tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.xts_hold[s];
        if (ready) begin
          pipe_work[p][t] = 1'b1;
          if (!tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.cap_ok[t]) pipe_capped[p][t] = 1'b1;
        end
        if (tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.issue_valid &&
            tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.issue_grant[s])
          pipe_issued[p][t] = 1'b1;
        if (tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.claim_ask[s]) begin
          out_work[p][t] = 1'b1;
          if (!tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.i_out_avail) out_refused[p][t] = 1'b1;
        end
        if (tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.claim_grant[s]) claim_tenant[p] = t;
      end
      claim_seen[p] = tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.o_out_claim;
      claim_slot[p] = int'(tb_top.u_dut.g_pipe[p].u_mode.u_dispatch.i_out_slot);
      for (int k = 0; k < 2; k++) begin
        out_free[p][k] = tb_top.u_dut.u_dma.g_pipe[p].out_push[k];
        out_free_slot[p][k] = int'(tb_top.u_dut.u_dma.g_pipe[p].out_push_id[k]);
      end
      alloc_seen[p] = tb_top.u_dut.u_dma.i_alloc[p];
      alloc_slot[p] = int'(tb_top.u_dut.u_dma.o_land_id[p]);
      land_free_seen[p] = tb_top.u_dut.u_dma.i_land_free_valid[p];
      land_free_slot[p] = int'(tb_top.u_dut.u_dma.i_land_free_slot[p]);
    end
  end

  // span of the account
  // A fairness program is counted from its first tracked payload beat until
  // the first tenant has read its last source byte. Other programs are
  // counted from reset to the end.
  function automatic bit counting();
    if (tb_pkg::tracked_beats.size() == 0) return 1'b1;
    return tb_pkg::share_beats.size() != 0 && tb_pkg::backlog_ends.size() == 0;
  endfunction

  function automatic int tenant_of(input int q);
    return int'(tb_top.u_dut.u_sched.i_queue_tenant[q]);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (land_owner[p, s]) land_owner[p][s] = -1;
      foreach (out_owner[p, s]) out_owner[p][s] = -1;
      foreach (land_held[t]) land_held[t] = 0;
      foreach (out_held[t]) out_held[t] = 0;
      foreach (occupancy[k, t]) begin
        occupancy[k][t] = 0;
        refused[k][t]   = 0;
        capped[k][t]    = 0;
        waiting[k][t]   = 0;
      end
      cycles = 0;
      first_cycle = 0;
      cycle = 0;
    end else begin
      cycle++;
      account();
      track_slots();
    end
  end

  // landing and output slot owners, from allocation to release
  task automatic track_slots();
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (land_free_seen[p] && land_owner[p][land_free_slot[p]] >= 0) begin
        land_held[land_owner[p][land_free_slot[p]]]--;
        land_owner[p][land_free_slot[p]] = -1;
      end
      if (alloc_seen[p]) begin
        int t = int'(tb_top.u_dut.u_sched.cand_tenant_r);
        land_owner[p][alloc_slot[p]] = t;
        land_held[t]++;
      end
      for (int k = 0; k < 2; k++) begin
        if (out_free[p][k] && out_owner[p][out_free_slot[p][k]] >= 0) begin
          out_held[out_owner[p][out_free_slot[p][k]]]--;
          out_owner[p][out_free_slot[p][k]] = -1;
        end
      end
      if (claim_seen[p] && claim_tenant[p] >= 0) begin
        out_owner[p][claim_slot[p]] = claim_tenant[p];
        out_held[claim_tenant[p]]++;
      end
    end
  endtask

  task automatic account();
    bit fetch_work[NUM_TENANTS];
    bit fetch_go[NUM_TENANTS];
    bit job_block[NUM_TENANTS];
    bit job_cap[NUM_TENANTS];
    bit read_block[NUM_TENANTS];
    bit read_cap[NUM_TENANTS];
    bit offer[NUM_TENANTS];
    bit backlog[NUM_TENANTS];
    bit go[NUM_TENANTS];
    bit tag_block[NUM_TENANTS];
    bit land_block[NUM_TENANTS];
    bit pin_block[NUM_TENANTS];
    bit take_ready[NUM_TENANTS];
    bit cmpl_ready[NUM_TENANTS];
    int jobs[NUM_TENANTS];
    int cmpl_tags[NUM_TENANTS];
    int pins[NUM_TENANTS];
    int granted;

    if (!counting()) return;
    if (cycles == 0) first_cycle = cycle;
    cycles++;

    foreach (offer[t]) begin
      fetch_work[t] = 0;
      fetch_go[t] = 0;
      job_block[t] = 0;
      job_cap[t] = 0;
      read_block[t] = 0;
      read_cap[t] = 0;
      offer[t] = 0;
      backlog[t] = 0;
      go[t] = 0;
      tag_block[t] = 0;
      land_block[t] = 0;
      pin_block[t] = 0;
      take_ready[t] = 0;
      cmpl_ready[t] = 0;
      jobs[t] = 0;
      cmpl_tags[t] = 0;
      pins[t] = 0;
    end

    // fetch and scheduler stages, per queue
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int t = tenant_of(q);
      int pipe = int'(tb_top.u_dut.u_sched.queue_pipe[q]);
      bit spread = tb_top.u_dut.u_sched.queue_spread[q];
      bit zero = tb_top.u_dut.u_sched.offer_zero[q];
      bit land_room;
      bit tag_room;
      bit want;

      jobs[t] += int'(tb_top.u_dut.u_desc.u_jobs.jobs_r[q]);
      if (tb_top.u_dut.u_desc.u_cmpl.eligible[q]) cmpl_ready[t] = 1;
      want = tb_top.u_dut.u_desc.u_fetch.fetch_ok[q] && tb_top.u_dut.u_desc.u_fetch.ahead_ok_r[q];
      if (want) begin
        fetch_work[t] = 1;
        if (tb_top.u_dut.u_desc.u_fetch.prio_req[q] || tb_top.u_dut.u_desc.u_fetch.shared_ok[q])
          fetch_go[t] = 1;
        if (tb_top.u_dut.u_desc.u_fetch.i_jobs[q] != '0) begin
          if (tb_top.u_dut.u_desc.u_fetch.i_shared_free == '0) job_block[t] = 1;
          if (!tb_top.u_dut.u_desc.u_fetch.tenant_room[t]) job_cap[t] = 1;
          if (!tb_top.u_dut.u_desc.u_fetch.i_tenant_reads_ok[t]) read_cap[t] = 1;
        end
        if (!tb_top.u_dut.u_desc.u_fetch.i_queue_reads_ok[q]) read_cap[t] = 1;
        if (!tb_top.u_dut.u_desc.u_ctrl_rd.o_shared_tag_avail) read_block[t] = 1;
      end

      if (tb_top.u_dut.u_sched.queue_backlog[q]) backlog[t] = 1;
      if (!(tb_top.u_dut.u_sched.queue_live[q] && tb_top.u_dut.u_sched.offer_valid[q]) ||
          tb_top.u_dut.u_sched.u_request.hazard[q])
        continue;
      offer[t] = 1;
      if (spread) begin
        land_room = |tb_top.u_dut.u_sched.i_land_avail;
        tag_room  = |(tb_top.u_dut.u_sched.i_land_avail & tb_top.u_dut.u_sched.i_tag_avail);
      end else begin
        land_room = tb_top.u_dut.u_sched.i_land_avail[pipe];
        tag_room  = tb_top.u_dut.u_sched.i_tag_avail[pipe];
      end
      if (tb_top.u_dut.u_sched.pin_wait_r[q]) pin_block[t] = 1;
      if (!land_room) land_block[t] = 1;
      else if (!zero && !tag_room) tag_block[t] = 1;
      if (land_room && (zero || tag_room) && tb_top.u_dut.u_sched.u_request.queue_cap[q] &&
          !tb_top.u_dut.u_sched.pin_wait_r[q])
        go[t] = 1;
    end

    // the inline client
    if (tb_top.u_dut.u_sched.i_inline_offer_valid &&
        !(tb_top.u_dut.u_sched.inline_granted1_r || tb_top.u_dut.u_sched.inline_granted2_r)) begin
      int t = int'(tb_top.u_dut.u_sched.i_inline_offer_tenant);
      offer[t]   = 1;
      backlog[t] = 1;
      if (!tb_top.u_dut.u_sched.i_land_avail[0]) land_block[t] = 1;
      if (tb_top.u_dut.u_sched.inline_pin_wait_r) pin_block[t] = 1;
      if (tb_top.u_dut.u_sched.inline_eligible) go[t] = 1;
    end

    // records ready for the write take
    for (int q = 0; q < MAX_QUEUES; q++) begin
      if (tb_top.u_dut.u_dma.u_wr_ctrl.u_take.write_req_r[q])
        take_ready[int'(tb_top.u_dut.u_dma.u_wr_ctrl.u_take.queue_tenant_r[q])] = 1;
    end

    granted = tb_top.u_dut.u_sched.grant ? int'(tb_top.u_dut.u_sched.cand_tenant_r) : -1;

    for (int k = 0; k < CTRL_WRITE_TAGS; k++) begin
      if (tb_top.u_dut.u_desc.u_cmpl.tag_busy_r[k])
        cmpl_tags[tenant_of(int'(tb_top.u_dut.u_desc.u_cmpl.tag_queue_r[k]))]++;
    end
    for (int e = 0; e < $size(tb_top.u_dut.u_keycache.pins_r); e++) begin
      if (tb_top.u_dut.u_keycache.valid_r[e])
        pins[int'(tb_top.u_dut.u_keycache.owner_r[e])] += int'(tb_top.u_dut.u_keycache.pins_r[e]);
    end

    for (int t = 0; t < NUM_TENANTS; t++) begin
      bit take_work;
      bit cmpl_work = 1'b0;

      // occupancy
      occupancy[POOL_JOBS][t] += longint'(jobs[t]);
      occupancy[POOL_DESC_READS][t] += longint'(tb_top.u_dut.u_desc.u_ctrl_rd.tenant_reads_r[t]);
      occupancy[POOL_READ_TAGS][t] += longint'(tb_top.u_dut.u_sched.u_count.tags_r[t]);
      occupancy[POOL_LANDING][t] += longint'(land_held[t]);
      occupancy[POOL_PINS][t] += longint'(pins[t]);
      for (int p = 0; p < NUM_PIPES; p++) occupancy[POOL_PIPE][t] += longint'(pipe_slots[p][t]);
      occupancy[POOL_OUTPUT][t] += longint'(out_held[t]);
      occupancy[POOL_RECORDS][t] += longint'(tb_top.u_dut.u_dma.u_wr_ctrl.u_take.tenant_entries_r[t]);
      occupancy[POOL_WRITE_TAGS][t] += longint'(tb_top.u_dut.u_dma.u_wr_ctrl.tenant_tags_r[t]);
      occupancy[POOL_CTRL_WRITES][t] += longint'(cmpl_tags[t]);

      // fetch stage
      if (fetch_work[t]) begin
        waiting[POOL_JOBS][t]++;
        waiting[POOL_DESC_READS][t]++;
        if (!fetch_go[t]) begin
          if (job_block[t]) refused[POOL_JOBS][t]++;
          if (job_cap[t]) capped[POOL_JOBS][t]++;
          if (read_block[t]) refused[POOL_DESC_READS][t]++;
          if (read_cap[t]) capped[POOL_DESC_READS][t]++;
        end
      end

      // grant stage: a tenant with an offer and no queue that could take a grant
      if (offer[t]) begin
        waiting[POOL_READ_TAGS][t]++;
        waiting[POOL_LANDING][t]++;
        waiting[POOL_PINS][t]++;
        if (!go[t]) begin
          if (tag_block[t]) refused[POOL_READ_TAGS][t]++;
          if (!tb_top.u_dut.u_sched.tag_room[t]) capped[POOL_READ_TAGS][t]++;
          if (land_block[t]) refused[POOL_LANDING][t]++;
          if (!tb_top.u_dut.u_sched.buf_room[t]) capped[POOL_LANDING][t]++;
          if (pin_block[t]) refused[POOL_PINS][t]++;
        end
      end
      if (backlog[t]) begin
        waiting[POOL_OFFER][t]++;
        if (!offer[t]) refused[POOL_OFFER][t]++;
      end
      if (go[t]) begin
        waiting[POOL_ORDER][t]++;
        if (granted != t) refused[POOL_ORDER][t]++;
      end

      // dispatch stage
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (pipe_work[p][t]) begin
          waiting[POOL_PIPE][t]++;
          if (pipe_capped[p][t] && !pipe_issued[p][t]) capped[POOL_PIPE][t]++;
          else if (!pipe_issued[p][t]) refused[POOL_PIPE][t]++;
        end
        if (out_work[p][t]) begin
          waiting[POOL_OUTPUT][t]++;
          if (out_refused[p][t]) refused[POOL_OUTPUT][t]++;
        end
      end

      // write take
      take_work = take_ready[t];
      if (take_work) begin
        waiting[POOL_RECORDS][t]++;
        waiting[POOL_FLIGHT][t]++;
        if (tb_top.u_dut.u_dma.u_wr_ctrl.u_take.entry_limit[t]) capped[POOL_RECORDS][t]++;
        if (tb_top.u_dut.u_dma.u_wr_ctrl.u_take.tenant_full_r[t]) capped[POOL_WRITE_TAGS][t]++;
        if (!tb_top.u_dut.u_dma.u_wr_ctrl.u_take.flight_room) refused[POOL_FLIGHT][t]++;
      end
      if (tb_top.u_dut.u_dma.u_wr_ctrl.seg_valid && tb_top.u_dut.u_dma.u_wr_ctrl.seg_burst &&
          int'(tb_top.u_dut.u_dma.u_wr_ctrl.seg_wait.tenant) == t) begin
        waiting[POOL_WRITE_TAGS][t]++;
        if (!tb_top.u_dut.u_dma.u_wr_ctrl.tag_avail) refused[POOL_WRITE_TAGS][t]++;
      end

      // completion writes
      cmpl_work = cmpl_ready[t];
      if (cmpl_work) begin
        waiting[POOL_CTRL_WRITES][t]++;
        if (!tb_top.u_dut.u_desc.u_cmpl.tag_free) refused[POOL_CTRL_WRITES][t]++;
      end
    end
  endtask

  // One line per pool and tenant that took part: mean occupancy, cycles with
  // work for the pool, cycles refused by the pool and by the tenant's cap.
  final begin
    bit active[NUM_TENANTS];
    if (cycles != 0) begin
      foreach (active[t]) begin
        active[t] = 1'b0;
        for (int k = 0; k < POOLS; k++) begin
          if (occupancy[k][t] != 0 || waiting[k][t] != 0) active[t] = 1'b1;
        end
      end
      $display("POOL span cycles=%0d from_cycle=%0d", cycles, first_cycle);
      for (int k = 0; k < POOLS; k++) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          if (!active[t]) continue;
          $display("POOL %-16s tenant=%0d mean=%0.2f work=%0d refused=%0d capped=%0d",
                   POOL_NAMES[k], t, real'(occupancy[k][t]) / real'(cycles), waiting[k][t],
                   refused[k][t], capped[k][t]);
        end
      end
    end
  end

endmodule

bind tb_top tb_pool_account #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_PIPES (NUM_PIPES)
) u_pool_account (
    .i_clk  (clk),
    .i_rst_n(rst_n)
);
