module vb_desc_fetch
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_JOBS = 256,
    localparam int unsigned COUNT_W = $clog2(NUM_JOBS + 1)
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic       [ NUM_QUEUES-1:0]                 i_queue_enable,
    input  ring_base_t [ NUM_QUEUES-1:0]                 i_queue_sq_base,
    input  ring_log2_t [ NUM_QUEUES-1:0]                 i_queue_sq_log2,
    input  ring_idx_t  [ NUM_QUEUES-1:0]                 i_queue_sq_tail,
    input  tenant_t    [ NUM_QUEUES-1:0]                 i_queue_tenant,
    input  logic       [NUM_TENANTS-1:0][CAP_JOBS_W-1:0] i_tenant_cap_jobs,
    input  logic                                         i_engine_enable,
    input  logic       [ NUM_QUEUES-1:0]                 i_queue_discard,
    input  logic       [ NUM_QUEUES-1:0]                 i_queue_clear,
    input  logic       [ NUM_QUEUES-1:0]                 i_error_set,
    input  logic                                         i_head_valid,
    input  queue_t                                       i_head_queue,
    input  logic       [            2:0]                 i_head_count,
    output ring_idx_t                                    o_sq_head         [    NUM_QUEUES],
    output logic       [ NUM_QUEUES-1:0]                 o_queue_error,
    output logic       [ NUM_QUEUES-1:0]                 o_restart,
    output logic       [ NUM_QUEUES-1:0]                 o_has_work,
    // job table
    input  logic       [    COUNT_W-1:0]                 i_jobs            [    NUM_QUEUES],
    input  logic       [    COUNT_W-1:0]                 i_shared_free,
    input  logic       [    COUNT_W-1:0]                 i_shared_used     [   NUM_TENANTS],
    // work admitted and cut
    input  logic                                         i_charge_valid,
    input  queue_t                                       i_charge_queue,
    input  ahead_t                                       i_charge_bytes,
    input  logic       [    CLASS_W-1:0]                 i_charge_class,
    input  logic                                         i_release_valid,
    input  queue_t                                       i_release_queue,
    input  ahead_t                                       i_release_bytes,
    input  logic                                         i_alloc_ready,
    input  job_t                                         i_alloc_job,
    output logic                                         o_alloc_valid,
    output queue_t                                       o_alloc_queue,
    output tenant_t                                      o_alloc_tenant,
    // control read tags
    input  logic       [ NUM_QUEUES-1:0]                 i_queue_reads_ok,
    input  logic       [NUM_TENANTS-1:0]                 i_tenant_reads_ok,
    input  logic                                         i_prio_tag_avail,
    input  ctrl_tag_t                                    i_prio_tag,
    input  logic                                         i_shared_tag_avail,
    input  ctrl_tag_t                                    i_shared_tag,
    output logic                                         o_claim_valid,
    output ctrl_tag_t                                    o_claim_tag,
    output queue_t                                       o_claim_queue,
    output tenant_t                                      o_claim_tenant,
    // descriptor read
    output logic                                         o_req_valid,
    input  logic                                         i_req_ready,
    output ctrl_tag_t                                    o_req_tag,
    output addr_t                                        o_req_addr,
    output logic       [            2:0]                 o_req_count,
    output tenant_t                                      o_req_tenant,
    output job_t                                         o_req_jobs        [DESC_PER_FETCH]
);

  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam logic [2:0] MAX_COUNT = 3'(DESC_PER_FETCH);
  localparam int unsigned FAIR_JOBS = (NUM_JOBS / NUM_QUEUES > 1) ? NUM_JOBS / NUM_QUEUES : 1;
  localparam int unsigned INFLIGHT_W = $clog2(QUEUE_JOBS_MAX + 1);
  localparam int unsigned CHECKS = 3;
  localparam logic [CLASS_W-1:0] CLASS_RESET = CLASS_W'(8);
  localparam logic [AHEAD_W-1:0] AHEAD_FULL = AHEAD_W'(AHEAD_LIMIT);

  typedef logic [INFLIGHT_W-1:0] inflight_t;

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_PREP,
    FETCH_ROOM,
    FETCH_CALC,
    FETCH_ALLOC,
    FETCH_REQ
  } fetch_state_e;

  ring_idx_t                      ptr_r           [    NUM_QUEUES];
  ring_idx_t                      head_r          [    NUM_QUEUES];
  logic         [ NUM_QUEUES-1:0] enable_r;
  logic         [ NUM_QUEUES-1:0] error_r;
  ring_idx_t                      size_mask       [    NUM_QUEUES];
  logic         [ NUM_QUEUES-1:0] fetch_ok;
  logic         [ NUM_QUEUES-1:0] prio_req;
  logic         [ NUM_QUEUES-1:0] shared_ok;
  logic         [ NUM_QUEUES-1:0] few_jobs;
  logic         [ NUM_QUEUES-1:0] low_req;
  logic         [ NUM_QUEUES-1:0] norm_req;
  logic         [ NUM_QUEUES-1:0] fetched;
  logic         [ NUM_QUEUES-1:0] prio_req_r;
  logic         [ NUM_QUEUES-1:0] low_req_r;
  logic         [ NUM_QUEUES-1:0] norm_req_r;
  logic         [ NUM_QUEUES-1:0] live;
  logic         [ NUM_QUEUES-1:0] live_shared;
  logic         [ CAP_JOBS_W-1:0] cap_jobs_r      [   NUM_TENANTS];
  logic         [NUM_TENANTS-1:0] tenant_room;
  logic         [NUM_TENANTS-1:0] tenant_join;
  logic         [ NUM_QUEUES-1:0] claim_grant;
  tenant_t                        claim_tenant;
  logic         [ NUM_QUEUES-1:0] prio_grant;
  logic         [ NUM_QUEUES-1:0] low_grant;
  logic         [ NUM_QUEUES-1:0] norm_grant;
  logic         [     QIDX_W-1:0] prio_index;
  logic         [     QIDX_W-1:0] low_index;
  logic         [     QIDX_W-1:0] norm_index;
  logic                           prio_valid;
  logic                           low_valid;
  logic                           norm_valid;
  logic                           take_prio;
  logic                           take_low;
  logic                           take_norm;
  logic                           prio_ready;
  logic                           low_ready;
  logic         [     QIDX_W-1:0] pick_index;

  // work fetched ahead
  ahead_t                         ahead_r         [    NUM_QUEUES];
  inflight_t                      inflight_r      [    NUM_QUEUES];
  logic         [    CLASS_W-1:0] class_r         [    NUM_QUEUES];
  logic         [ NUM_QUEUES-1:0] ahead_ok_r;
  logic                           charge_valid_r;
  logic         [     QIDX_W-1:0] charge_queue_r;
  ahead_t                         charge_bytes_r;
  logic         [    CLASS_W-1:0] charge_class_r;
  logic                           release_valid_r;
  logic         [     QIDX_W-1:0] release_queue_r;
  ahead_t                         release_bytes_r;
  logic                           req_fire;
  logic         [     QIDX_W-1:0] req_index;
  logic                           charge_same;
  logic                           req_same;
  ahead_t                         charge_ahead;
  ahead_t                         release_ahead;
  inflight_t                      charge_inflight;
  inflight_t                      req_inflight;
  logic         [     CHECKS-1:0] check_valid_r;
  logic         [     QIDX_W-1:0] check_queue_r   [        CHECKS];
  logic         [     CHECKS-1:0] check_ok;
  ahead_t                         pick_ahead_r;
  inflight_t                      pick_inflight_r;
  logic         [    CLASS_W-1:0] pick_class_r;
  logic         [    AHEAD_W-1:0] room_bytes_r;
  logic         [            2:0] room_count_r;

  fetch_state_e                   state_r;
  queue_t                         queue_r;
  ctrl_tag_t                      tag_r;
  tenant_t                        tenant_r;
  addr_t                          base_r;
  ring_idx_t                      mask_r;
  ring_idx_t                      tail_r;
  ring_idx_t                      ptr_pick_r;
  logic                           empty_r;
  logic         [    COUNT_W-1:0] shared_free_r;
  logic         [            2:0] count_r;
  logic         [            2:0] taken_r;
  addr_t                          addr_r;
  job_t                           jobs_r          [DESC_PER_FETCH];

  ring_idx_t                      prep_avail;
  logic         [   RING_IDX_W:0] prep_to_end;
  logic         [            5:0] prep_page_slot;
  logic         [    COUNT_W-1:0] prep_cap_room;
  logic         [    COUNT_W-1:0] cap_jobs;
  logic         [    COUNT_W-1:0] shared_used;
  logic         [   RING_IDX_W:0] avail_r;
  logic         [   RING_IDX_W:0] to_end_r;
  logic         [   RING_IDX_W:0] to_page_r;
  logic         [   RING_IDX_W:0] entries_r;
  logic         [            2:0] calc_count;

  function automatic logic [2:0] clamp_count(input logic [RING_IDX_W:0] value);
    return (value >= (RING_IDX_W + 1)'(DESC_PER_FETCH)) ? MAX_COUNT : value[2:0];
  endfunction

  // descriptors in flight count at the size of the last admitted one
  function automatic logic ahead_fits(input ahead_t ahead, input inflight_t inflight,
                                      input logic [CLASS_W-1:0] size_class);
    logic [AHEAD_W-1:0] room;
    room = (AHEAD_FULL - 1'b1 - ahead) >> size_class;
    return (ahead < AHEAD_FULL) && (AHEAD_W'(inflight) <= room);
  endfunction

  // queue state
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign size_mask[q] = ring_idx_t'((17'd1 << i_queue_sq_log2[q]) - 1'b1);
    assign o_restart[q] = i_queue_enable[q] && !enable_r[q];
    assign fetch_ok[q] = i_engine_enable && i_queue_enable[q] && enable_r[q] && !error_r[q]
        && !i_queue_discard[q] && (ptr_r[q] != (i_queue_sq_tail[q] & size_mask[q]));
    assign few_jobs[q] = i_jobs[q] < COUNT_W'(FAIR_JOBS);
    assign live[q] = i_engine_enable && i_queue_enable[q] && enable_r[q] && !error_r[q]
        && !i_queue_discard[q];
    assign live_shared[q] = live[q] && ahead_ok_r[q];
    assign shared_ok[q] = fetch_ok[q] && ahead_ok_r[q] && (i_jobs[q] < COUNT_W'(QUEUE_JOBS_MAX))
        && i_queue_reads_ok[q] && ((i_jobs[q] == '0) ? i_tenant_reads_ok[i_queue_tenant[q]]
        : tenant_join[i_queue_tenant[q]]);
    assign prio_req[q] = fetch_ok[q] && (i_jobs[q] == '0);
    assign low_req[q] = shared_ok[q] && few_jobs[q];
    assign norm_req[q] = shared_ok[q] && !few_jobs[q];
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    assign tenant_room[t] = (cap_jobs_r[t] == '0) || (i_shared_used[t] < COUNT_W'(cap_jobs_r[t]));
    assign tenant_join[t] = i_tenant_reads_ok[t] && (i_shared_free != '0) && tenant_room[t];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      error_r  <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        ptr_r[q]  <= '0;
        head_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        enable_r[q] <= i_queue_enable[q];
        if (o_restart[q]) begin
          error_r[q] <= 1'b0;
        end else if (i_error_set[q]) begin
          error_r[q] <= 1'b1;
        end
        if (o_restart[q] || i_queue_clear[q]) begin
          head_r[q] <= '0;
        end else if (i_head_valid && (i_head_queue == queue_t'(q))) begin
          head_r[q] <= (head_r[q] + ring_idx_t'(i_head_count)) & size_mask[q];
        end
        if (o_restart[q] || i_queue_clear[q]) begin
          ptr_r[q] <= '0;
        end else if ((state_r == FETCH_REQ) && i_req_ready && (queue_r == queue_t'(q))) begin
          ptr_r[q] <= (ptr_r[q] + ring_idx_t'(count_r)) & size_mask[q];
        end
      end
    end
  end

  // The cap arrives from the register block and is compared a cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cap_jobs_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cap_jobs_r[t] <= i_tenant_cap_jobs[t];
      end
    end
  end

  // request flags, the queue fetched in this cycle left out
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_fetched
    assign fetched[q] = req_fire && (req_index == QIDX_W'(q));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_req_r <= '0;
      low_req_r  <= '0;
      norm_req_r <= '0;
    end else begin
      prio_req_r <= prio_req & ~fetched;
      low_req_r  <= low_req & ~fetched;
      norm_req_r <= norm_req & ~fetched;
    end
  end

  // Queues with no job in the table go first, on their own tags, so an idle
  // queue's first descriptor never waits behind the shared entries and tags.
  // Each pick registers its winner. A fetch request takes its queue out of the
  // flags and out of the winners picked in its cycle, so the claim after it
  // never takes the same queue on a flag that misses the request.
  vb_desc_pick #(
      .N(NUM_QUEUES)
  ) u_prio_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (prio_req_r),
      .i_take (take_prio),
      .i_kill (fetched),
      .o_valid(prio_valid),
      .o_index(prio_index),
      .o_grant(prio_grant)
  );

  // Queues holding few entries go before the others, so a released shared
  // entry goes to a queue with the fewest and the table is split about
  // evenly among backlogged queues.
  vb_desc_pick #(
      .N(NUM_QUEUES)
  ) u_low_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (low_req_r),
      .i_take (take_low),
      .i_kill (fetched),
      .o_valid(low_valid),
      .o_index(low_index),
      .o_grant(low_grant)
  );

  vb_desc_pick #(
      .N(NUM_QUEUES)
  ) u_norm_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (norm_req_r),
      .i_take (take_norm),
      .i_kill (fetched),
      .o_valid(norm_valid),
      .o_index(norm_index),
      .o_grant(norm_grant)
  );

  // A winner is checked again for what stops fetch at once. A winner that
  // fails the check with its tag free claims nothing and holds back the
  // classes below it, so they never pass a queue of its class that the next
  // winner may be.
  assign prio_ready = (state_r == FETCH_IDLE) && prio_valid && i_prio_tag_avail;
  assign low_ready = (state_r == FETCH_IDLE) && low_valid && i_shared_tag_avail;
  assign take_prio = prio_ready && live[prio_index];
  assign take_low = !prio_ready && low_ready && live_shared[low_index];
  assign take_norm = (state_r == FETCH_IDLE) && !prio_ready && !low_ready && norm_valid
      && i_shared_tag_avail && live_shared[norm_index];
  assign pick_index = take_prio ? prio_index : (take_low ? low_index : norm_index);

  assign o_claim_valid = take_prio || take_low || take_norm;
  assign o_claim_tag = take_prio ? i_prio_tag : i_shared_tag;
  assign o_claim_queue = queue_t'(pick_index);
  assign o_claim_tenant = claim_tenant;

  // The tenant is read through the one-hot grant, which saves the index
  // encoder and the wide mux on the path into the read counts.
  assign claim_grant = take_prio ? prio_grant : (take_low ? low_grant : norm_grant);

  always_comb begin
    claim_tenant = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      claim_tenant = claim_tenant | (i_queue_tenant[q] & {TENANT_W{claim_grant[q]}});
    end
  end

  // work fetched ahead
  // Admissions, releases and requests each touch one queue per cycle. The
  // event registers cut the path from the admission and cut stages.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_valid_r  <= 1'b0;
      release_valid_r <= 1'b0;
    end else begin
      charge_valid_r  <= i_charge_valid;
      release_valid_r <= i_release_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    charge_queue_r  <= i_charge_queue[QIDX_W-1:0];
    charge_bytes_r  <= i_charge_bytes;
    charge_class_r  <= i_charge_class;
    release_queue_r <= i_release_queue[QIDX_W-1:0];
    release_bytes_r <= i_release_bytes;
  end

  assign req_fire = (state_r == FETCH_REQ) && i_req_ready;
  assign req_index = queue_r[QIDX_W-1:0];
  assign charge_same = release_valid_r && (release_queue_r == charge_queue_r);
  assign req_same = charge_valid_r && (charge_queue_r == req_index);

  // Work of a queue that was cleared may still land, so the sums stop at zero.
  always_comb begin
    logic [AHEAD_W:0] sum;
    sum = {1'b0, ahead_r[charge_queue_r]} + {1'b0, charge_bytes_r}
        - (charge_same ? {1'b0, release_bytes_r} : '0);
    charge_ahead = sum[AHEAD_W] ? '0 : sum[AHEAD_W-1:0];
    sum = {1'b0, ahead_r[release_queue_r]} - {1'b0, release_bytes_r};
    release_ahead = sum[AHEAD_W] ? '0 : sum[AHEAD_W-1:0];
    charge_inflight = inflight_r[charge_queue_r] - inflight_t'(inflight_r[charge_queue_r] != '0);
    req_inflight = inflight_r[req_index] + inflight_t'(count_r)
        - inflight_t'(req_same && (inflight_r[req_index] != '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        ahead_r[q] <= '0;
        inflight_r[q] <= '0;
        class_r[q] <= CLASS_RESET;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (o_restart[q] || i_queue_clear[q]) begin
          ahead_r[q] <= '0;
          inflight_r[q] <= '0;
          class_r[q] <= CLASS_RESET;
        end else begin
          if (release_valid_r && (release_queue_r == QIDX_W'(q))) begin
            ahead_r[q] <= release_ahead;
          end
          if (charge_valid_r && (charge_queue_r == QIDX_W'(q))) begin
            ahead_r[q] <= charge_ahead;
            inflight_r[q] <= charge_inflight;
            class_r[q] <= charge_class_r;
          end
          if (req_fire && (req_index == QIDX_W'(q))) begin
            inflight_r[q] <= req_inflight;
          end
        end
      end
    end
  end

  // The flag of a queue touched in one cycle is recomputed in the next. A
  // request drops its queue's flag at once, so the queue cannot be picked
  // again on a stale flag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else begin
      check_valid_r <= {release_valid_r, charge_valid_r, req_fire};
    end
  end

  always_ff @(posedge i_clk) begin
    check_queue_r[0] <= req_index;
    check_queue_r[1] <= charge_queue_r;
    check_queue_r[2] <= release_queue_r;
  end

  always_comb begin
    for (int i = 0; i < CHECKS; i++) begin
      check_ok[i] = ahead_fits(ahead_r[check_queue_r[i]], inflight_r[check_queue_r[i]],
                               class_r[check_queue_r[i]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_ok_r <= '1;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (o_restart[q] || i_queue_clear[q]) begin
          ahead_ok_r[q] <= 1'b1;
        end else if (req_fire && (req_index == QIDX_W'(q))) begin
          ahead_ok_r[q] <= 1'b0;
        end else begin
          for (int i = 0; i < CHECKS; i++) begin
            if (check_valid_r[i] && (check_queue_r[i] == QIDX_W'(q))) begin
              ahead_ok_r[q] <= check_ok[i];
            end
          end
        end
      end
    end
  end

  // descriptors in this read: ring end, 4 KiB page, entries and four at most
  assign prep_avail = (tail_r - ptr_pick_r) & mask_r;
  assign prep_to_end = {1'b0, mask_r} - {1'b0, ptr_pick_r} + 1'b1;
  assign prep_page_slot = base_r[11:6] + ptr_pick_r[5:0];
  assign cap_jobs = COUNT_W'(cap_jobs_r[tenant_r]);
  assign shared_used = i_shared_used[tenant_r];

  always_comb begin
    prep_cap_room = shared_free_r;
    if (cap_jobs != '0) begin
      if (cap_jobs <= shared_used) begin
        prep_cap_room = '0;
      end else if (cap_jobs - shared_used < shared_free_r) begin
        prep_cap_room = cap_jobs - shared_used;
      end
    end
  end

  always_comb begin
    logic [2:0] count;
    count = clamp_count(avail_r);
    if (clamp_count(to_end_r) < count) begin
      count = clamp_count(to_end_r);
    end
    if (clamp_count(to_page_r) < count) begin
      count = clamp_count(to_page_r);
    end
    if (clamp_count(entries_r) < count) begin
      count = clamp_count(entries_r);
    end
    if (room_count_r < count) begin
      count = room_count_r;
    end
    calc_count = count;
  end

  // fetch sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FETCH_IDLE;
    end else begin
      case (state_r)
        FETCH_IDLE: begin
          if (o_claim_valid) begin
            state_r <= FETCH_PREP;
          end
        end
        FETCH_PREP: begin
          state_r <= FETCH_ROOM;
        end
        FETCH_ROOM: begin
          state_r <= FETCH_CALC;
        end
        FETCH_CALC: begin
          state_r <= (calc_count == '0) ? FETCH_REQ : FETCH_ALLOC;
        end
        FETCH_ALLOC: begin
          if (i_alloc_ready && (taken_r + 1'b1 == count_r)) begin
            state_r <= FETCH_REQ;
          end
        end
        default: begin
          if (i_req_ready) begin
            state_r <= FETCH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_claim_valid) begin
      queue_r <= o_claim_queue;
      tag_r <= o_claim_tag;
      tenant_r <= claim_tenant;
      base_r <= {i_queue_sq_base[pick_index], RING_ALIGN_W'(0)};
      mask_r <= size_mask[pick_index];
      tail_r <= i_queue_sq_tail[pick_index] & size_mask[pick_index];
      ptr_pick_r <= ptr_r[pick_index];
      empty_r <= (i_jobs[pick_index] == '0);
      shared_free_r <= i_shared_free;
      pick_ahead_r <= ahead_r[pick_index];
      pick_inflight_r <= inflight_r[pick_index];
      pick_class_r <= class_r[pick_index];
    end
    if (state_r == FETCH_PREP) begin
      avail_r <= {1'b0, prep_avail};
      to_end_r <= prep_to_end;
      to_page_r <= (RING_IDX_W + 1)'(7'd64 - {1'b0, prep_page_slot});
      entries_r <= (RING_IDX_W + 1)'(prep_cap_room) + (RING_IDX_W + 1)'(empty_r);
      addr_r <= base_r + {42'd0, ptr_pick_r, 6'd0};
      room_bytes_r <= (pick_ahead_r < AHEAD_FULL) ?
          (AHEAD_FULL - 1'b1 - pick_ahead_r) >> pick_class_r : '0;
    end
    // at least one descriptor, because the tag is already claimed
    if (state_r == FETCH_ROOM) begin
      if (room_bytes_r < AHEAD_W'(pick_inflight_r)) begin
        room_count_r <= 3'd1;
      end else begin
        room_count_r <=
            clamp_count((RING_IDX_W + 1)'(room_bytes_r - AHEAD_W'(pick_inflight_r)) + 1'b1);
      end
    end
    if (state_r == FETCH_CALC) begin
      count_r <= calc_count;
      taken_r <= '0;
    end
    if ((state_r == FETCH_ALLOC) && i_alloc_ready) begin
      jobs_r[taken_r[1:0]] <= i_alloc_job;
      taken_r <= taken_r + 1'b1;
    end
  end

  assign o_alloc_valid = (state_r == FETCH_ALLOC);
  assign o_alloc_queue = queue_r;
  assign o_alloc_tenant = tenant_r;

  assign o_req_valid = (state_r == FETCH_REQ);
  assign o_req_tag = tag_r;
  assign o_req_addr = addr_r;
  assign o_req_count = count_r;
  assign o_req_tenant = tenant_r;
  assign o_req_jobs = jobs_r;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_out
    assign o_sq_head[q] = head_r[q];
  end

  assign o_queue_error = error_r;
  assign o_has_work = fetch_ok;

`ifndef SYNTHESIS
  a_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == FETCH_ALLOC |-> count_r != '0 && count_r <= MAX_COUNT);
  a_count_zero_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == FETCH_CALC && calc_count == '0 |-> avail_r == '0 || entries_r == '0);
  a_claim_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim_valid |-> live[pick_index] && (take_prio || ahead_ok_r[pick_index]));
  // cycles since the reset, for the checks that look back
  int unsigned up_cycles;

  vb_up_cycles #(
      .LOOK_BACK(2)
  ) u_up_cycles (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_up_cycles(up_cycles)
  );

  // flags the winners were picked from
  logic [NUM_QUEUES-1:0] prio_req_d;
  logic [NUM_QUEUES-1:0] low_req_d;
  logic [NUM_QUEUES-1:0] norm_req_d;

  always_ff @(posedge i_clk) begin
    prio_req_d <= prio_req_r;
    low_req_d  <= low_req_r;
    norm_req_d <= norm_req_r;
  end

  a_claim_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 1 && o_claim_valid |-> (take_prio && prio_req_d[pick_index]) ||
      (take_low && low_req_d[pick_index])
      || (take_norm && norm_req_d[pick_index]));
  a_claim_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 2 && o_claim_valid |-> !($past(
      req_fire
  ) && ($past(
      req_index
  ) == pick_index)) && !($past(
      req_fire, 2
  ) && ($past(
      req_index, 2
  ) == pick_index)));
  a_claim_class_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim_valid && !take_prio |-> !(prio_valid && i_prio_tag_avail)
      && (take_low || !(low_valid && i_shared_tag_avail)));
  a_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> 13'(o_req_addr[11:0]) + 13'(o_req_count) * 13'(DESC_BYTES) <= 13'(PAGE_BYTES));
  a_no_ring_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> 18'(ptr_pick_r) + 18'(count_r) <= 18'(mask_r) + 18'd1);
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req_addr
  ) && $stable(
      o_req_count
  ));
  a_claim_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim_valid |-> 32'(o_claim_queue) < NUM_QUEUES);
  a_charge_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid |-> 32'(i_charge_queue) < NUM_QUEUES);
  a_release_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> 32'(i_release_queue) < NUM_QUEUES);
  a_claim_tenant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim_valid |-> o_claim_tenant == i_queue_tenant[pick_index]);
  a_claim_one_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_prio, take_low, take_norm}
  ));
  a_release_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid_r && !charge_same && i_queue_enable[release_queue_r]
      && !i_queue_discard[release_queue_r] |-> release_bytes_r <= ahead_r[release_queue_r]);
  a_charge_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      charge_valid_r && i_queue_enable[charge_queue_r] && !i_queue_discard[charge_queue_r]
      |-> inflight_r[charge_queue_r] != '0);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    a_inflight_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r[q]) <= QUEUE_JOBS_MAX);
  end
`endif

endmodule
