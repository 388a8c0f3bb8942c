module vb_sched_fv
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 4,
    parameter int unsigned NUM_PIPES = 1,
    parameter int unsigned WATCH = 0,
    parameter int unsigned LEN_MIN = 128,
    parameter int unsigned PIN_RETRY_CYCLES = 8,
    parameter int unsigned ROUND_HOLD_CYCLES = 8,
    // the wait bounds below count one hold length for both kinds of hold
    parameter int unsigned ROOM_HOLD_CYCLES = ROUND_HOLD_CYCLES,
    // pipeline of vb_sched: readiness register, then select to commit
    parameter int unsigned READY_STAGE = 1,
    parameter int unsigned PICK_LATENCY = 1
) (
    input logic                       i_clk,
    input offer_t                     i_offer          [NUM_QUEUES],
    input logic      [NUM_QUEUES-1:0] i_backlog,
    input logic      [ NUM_PIPES-1:0] i_tag_avail,
    input read_tag_t                  i_tag_id         [ NUM_PIPES],
    input logic      [ NUM_PIPES-1:0] i_land_avail,
    input land_t                      i_land_id        [ NUM_PIPES],
    input logic      [ NUM_PIPES-1:0] i_tag_avail_keep,
    input logic      [ NUM_PIPES-1:0] i_tag_avail_pop,
    input logic      [ NUM_PIPES-1:0] i_land_avail_keep,
    input logic      [ NUM_PIPES-1:0] i_land_avail_pop,
    input logic                       i_pin_ack,
    input entry_t                     i_pin_entry,
    input logic                       i_share_start
);

  localparam int unsigned SHARE_W = 16;
  localparam int SAME_TENANT_BOUND = 256 + 1280;

  // service bound, derived in the architecture document
  localparam int TENANT_QUANTUM = 512;
  localparam int QUEUE_QUANTUM = 256;
  localparam int ACTIVE_TENANTS = (NUM_QUEUES + 1) / 2;
  localparam int SIBLINGS = ((WATCH ^ 1) < NUM_QUEUES) ? 1 : 0;
  localparam int OTHER_TENANTS = ACTIVE_TENANTS - 1;
  localparam int EXPRESS_PICKS = CHUNK_MAX_BYTES / LEN_MIN + 1;
  localparam int JOB_CHUNKS = (2 * CHUNK_MAX_BYTES + LEN_MIN - 1) / LEN_MIN;
  localparam int QUEUE_TURN_GRANTS = (2 * QUEUE_QUANTUM + LEN_MIN - 1) / LEN_MIN;
  localparam int TENANT_TURN_GRANTS = (2 * TENANT_QUANTUM + LEN_MIN - 1) / LEN_MIN;
  localparam int SIBLING_GRANTS = 2 * SIBLINGS * QUEUE_TURN_GRANTS;
  localparam int ROUNDS = SIBLING_GRANTS + 2;
  localparam int NORMAL_GRANTS = SIBLING_GRANTS + ROUNDS * OTHER_TENANTS * TENANT_TURN_GRANTS;
  localparam int REFILL_GRANTS = EXPRESS_REFILL_BYTES / CHUNK_MAX_BYTES;
  localparam int BUDGET_PERIODS = ROUNDS + (NORMAL_GRANTS + REFILL_GRANTS - 1) / REFILL_GRANTS;
  localparam int GRANT_BOUND = NORMAL_GRANTS +
      JOB_CHUNKS * (BUDGET_PERIODS * (OTHER_TENANTS + 1) * EXPRESS_PICKS + NUM_QUEUES);
  localparam int PICK_DELAY = READY_STAGE + PICK_LATENCY;
  localparam int HOLD_CYCLES = 2 * (ROUND_HOLD_CYCLES + 1);
  localparam int REFUSALS = NUM_QUEUES + SIBLINGS;
  localparam int PERIODS = (HOLD_CYCLES + PIN_RETRY_CYCLES - REFUSALS - 1) /
      (PIN_RETRY_CYCLES - REFUSALS) + 1;
  localparam int GAP_BOUND = PIN_RETRY_CYCLES * PERIODS + 2 * EXPRESS_PICKS + PICK_DELAY;
  localparam int SERVICE_BOUND = PICK_DELAY + GAP_BOUND * (GRANT_BOUND + 1);
  localparam int unsigned WAIT_W = $clog2(SERVICE_BOUND + 2);
  localparam int unsigned GAP_W = $clog2(GAP_BOUND + 2);
  localparam int unsigned OTHERS_W = $clog2(GRANT_BOUND + 2);

  logic        [            1:0]                  reset_count_r = '0;
  logic                                           rst_n;
  queue_cfg_t                                     queue_cfg           [ NUM_QUEUES];
  tenant_cfg_t                                    tenant_cfg          [NUM_TENANTS];
  tenant_t                                        land_free_tenant    [  NUM_PIPES];
  grant_t                                         grant;
  logic        [  NUM_PIPES-1:0]                  alloc;
  logic        [  NUM_PIPES-1:0]                  alloc_has_tag;
  logic                                           pin_req_valid;
  key_slot_t                                      pin_req_slot;
  tenant_t                                        pin_req_tenant;
  logic                                           pin_commit;
  logic        [NUM_TENANTS-1:0]                  tenant_busy;
  logic        [ NUM_QUEUES-1:0]                  granted;
  logic        [ NUM_QUEUES-1:0]                  offer_valid;
  logic        [ NUM_QUEUES-1:0]                  granted1_r;
  logic        [ NUM_QUEUES-1:0]                  granted2_r;
  logic        [ NUM_QUEUES-1:0]                  granted3_r;
  offer_t                                         offer_r             [ NUM_QUEUES];
  logic        [  NUM_PIPES-1:0]                  tag_avail_r;
  logic        [  NUM_PIPES-1:0]                  land_avail_r;
  logic        [  NUM_PIPES-1:0]                  alloc_r;
  logic        [  NUM_PIPES-1:0]                  alloc_has_tag_r;
  logic        [  NUM_PIPES-1:0]                  tag_next_r;
  logic        [  NUM_PIPES-1:0]                  land_next_r;
  logic                                           watch_ready;
  logic        [     WAIT_W-1:0]                  wait_r;
  logic        [      GAP_W-1:0]                  gap_r;
  logic        [   OTHERS_W-1:0]                  others_r;
  logic        [ NUM_QUEUES-1:0]                  queue_ready;
  logic                                           share_pinned;
  logic                                           share_window;
  logic                                           share_on_r;
  logic                                           share_done_r;
  logic signed [    SHARE_W-1:0]                  share_diff_r;
  logic signed [    SHARE_W-1:0]                  share_step;

  // scheduler configuration fields
  tenant_t     [ NUM_QUEUES-1:0]                  sched_queue_tenant;
  logic        [ NUM_QUEUES-1:0][   WEIGHT_W-1:0] sched_queue_weight;
  logic        [NUM_TENANTS-1:0][   WEIGHT_W-1:0] sched_tenant_weight;
  logic        [NUM_TENANTS-1:0][ CAP_TAGS_W-1:0] sched_cap_read_tags;
  logic        [NUM_TENANTS-1:0][BUF_BYTES_W-1:0] sched_cap_buf_bytes;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sched_queue
    assign sched_queue_tenant[q] = queue_cfg[q].tenant;
    assign sched_queue_weight[q] = queue_cfg[q].weight;
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_sched_tenant
    assign sched_tenant_weight[t] = tenant_cfg[t].weight;
    assign sched_cap_read_tags[t] = tenant_cfg[t].cap_read_tags;
    assign sched_cap_buf_bytes[t] = tenant_cfg[t].cap_buf_bytes;
  end

  // reset for the first two cycles
  always_ff @(posedge i_clk) begin
    if (reset_count_r != 2'd3) reset_count_r <= reset_count_r + 2'd1;
  end

  assign rst_n = reset_count_r >= 2'd2;

  // queues paired into tenants, weight one, no caps
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cfg[q] = '0;
      queue_cfg[q].enable = 1'b1;
      queue_cfg[q].tenant = tenant_t'(q / 2);
      queue_cfg[q].weight = WEIGHT_W'(1);
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].weight = WEIGHT_W'(1);
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      land_free_tenant[p] = '0;
    end
  end

  vb_sched #(
      .NUM_QUEUES       (NUM_QUEUES),
      .NUM_PIPES        (NUM_PIPES),
      .PIN_RETRY_CYCLES (PIN_RETRY_CYCLES),
      .ROUND_HOLD_CYCLES(ROUND_HOLD_CYCLES),
      .ROOM_HOLD_CYCLES (ROOM_HOLD_CYCLES)
  ) u_dut (
      .i_clk                 (i_clk),
      .i_rst_n               (rst_n),
      .i_queue_tenant        (sched_queue_tenant),
      .i_queue_weight        (sched_queue_weight),
      .i_tenant_weight       (sched_tenant_weight),
      .i_tenant_cap_read_tags(sched_cap_read_tags),
      .i_tenant_cap_buf_bytes(sched_cap_buf_bytes),
      .i_queue_discard       ('0),
      .i_tenant_clear        ('0),
      .i_offer               (i_offer),
      .i_backlog             (i_backlog),
      .o_grant               (grant),
      .i_tag_avail           (i_tag_avail),
      .i_tag_id              (i_tag_id),
      .i_land_avail          (i_land_avail),
      .i_land_id             (i_land_id),
      .i_tag_avail_keep      (i_tag_avail_keep),
      .i_tag_avail_pop       (i_tag_avail_pop),
      .i_land_avail_keep     (i_land_avail_keep),
      .i_land_avail_pop      (i_land_avail_pop),
      .o_alloc               (alloc),
      .o_alloc_has_tag       (alloc_has_tag),
      .o_pin_req_valid       (pin_req_valid),
      .o_pin_req_slot        (pin_req_slot),
      .o_pin_req_tenant      (pin_req_tenant),
      .i_pin_ack             (i_pin_ack),
      .i_pin_entry           (i_pin_entry),
      .o_pin_commit          (pin_commit),
      .i_tag_free_valid      (1'b0),
      .i_tag_free_tenant     ('0),
      .i_land_free_valid     ('0),
      .i_land_free_tenant    (land_free_tenant),
      .i_retire_valid        (1'b0),
      .i_retire_queue        ('0),
      .i_retire_tenant       ('0),
      .i_inline_tenant       ('0),
      .i_inline_weight       ('0),
      .i_inline_offer_valid  (1'b0),
      .i_inline_offer_slot   ('0),
      .i_inline_offer_tenant ('0),
      .o_inline_grant        (),
      .i_inline_retire_valid (1'b0),
      .i_inline_retire_tenant('0),
      .o_tenant_busy         (tenant_busy)
  );

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_granted
    assign granted[q] = grant.valid && grant.queue == queue_t'(q);
    assign offer_valid[q] = i_offer[q].valid;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      granted1_r <= '0;
      granted2_r <= '0;
      granted3_r <= '0;
    end else begin
      granted1_r <= granted;
      granted2_r <= granted1_r;
      granted3_r <= granted2_r;
    end
    offer_r <= i_offer;
    tag_avail_r <= i_tag_avail;
    land_avail_r <= i_land_avail;
    alloc_r <= alloc;
    alloc_has_tag_r <= alloc_has_tag;
    tag_next_r <= (i_tag_avail_pop & alloc_has_tag) | (i_tag_avail_keep & ~alloc_has_tag);
    land_next_r <= (i_land_avail_pop & alloc) | (i_land_avail_keep & ~alloc);
  end

  // bounded service of the watched queue
  assign watch_ready = i_backlog[WATCH] && i_offer[WATCH].valid && !granted1_r[WATCH] &&
      !granted2_r[WATCH] && i_land_avail[0] && i_tag_avail[0];

  // Cycles of the wait, cycles since the last grant of the wait, and grants
  // to other queues in the wait. Each counter stops one above its bound.
  always_ff @(posedge i_clk) begin
    if (!rst_n || granted[WATCH] || !watch_ready) begin
      wait_r   <= '0;
      gap_r    <= '0;
      others_r <= '0;
    end else begin
      if (wait_r <= WAIT_W'(SERVICE_BOUND)) wait_r <= wait_r + 1'b1;
      if (grant.valid) begin
        gap_r <= '0;
      end else if (gap_r <= GAP_W'(GAP_BOUND)) begin
        gap_r <= gap_r + 1'b1;
      end
      if (grant.valid && others_r <= OTHERS_W'(GRANT_BOUND)) others_r <= others_r + 1'b1;
    end
  end

  // granted bytes of queues 0 and 1 over an interval in which both are ready
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_ready
    assign queue_ready[q] = (i_offer[q].valid && i_land_avail[0] && i_tag_avail[0]) ||
        granted1_r[q] || granted2_r[q];
  end

  // A pin the cache refuses for queue 0 or 1 ends the interval, because the
  // harness may refuse the pins of queue 1 for ever.
  assign share_pinned = !(pin_req_valid && pin_req_slot <= key_slot_t'(1) && !i_pin_ack);
  assign share_window = (share_on_r || i_share_start) && !share_done_r && queue_ready[0] &&
      queue_ready[1] && share_pinned;

  always_comb begin
    share_step = '0;
    if (granted[0]) share_step = share_step + SHARE_W'(i_offer[0].len);
    if (granted[1]) share_step = share_step - SHARE_W'(i_offer[1].len);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      share_on_r   <= 1'b0;
      share_done_r <= 1'b0;
      share_diff_r <= '0;
    end else if (share_window) begin
      share_on_r   <= 1'b1;
      share_diff_r <= share_diff_r + share_step;
    end else if (share_on_r) begin
      share_done_r <= 1'b1;
    end
  end

`ifdef FORMAL
  // environment
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      // chunks of LEN_MIN to 256 bytes, one key slot per queue
      assume (!i_offer[q].zero);
      assume (32'(i_offer[q].len) >= LEN_MIN && 32'(i_offer[q].len) <= CHUNK_MAX_BYTES);
      assume (i_offer[q].key_slot == key_slot_t'(q));
      assume (!i_offer[q].valid || i_backlog[q]);
    end
    // the cache acknowledges the watched queue's key, others at will
    if (pin_req_valid && pin_req_slot == key_slot_t'(WATCH)) assume (i_pin_ack);
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        // An offer stays until it is granted. In the two cycles after a grant
        // it is free, so a stale offer is covered.
        if (offer_r[q].valid && !granted1_r[q] && !granted2_r[q] && !granted3_r[q]) begin
          assume (i_offer[q] == offer_r[q]);
        end
      end
      // Free lists shrink only by an allocation, and the data mover shows
      // their next avail flags a cycle ahead.
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (land_avail_r[p] && !alloc_r[p]) assume (i_land_avail[p]);
        if (tag_avail_r[p] && !alloc_has_tag_r[p]) assume (i_tag_avail[p]);
        assume (i_land_avail[p] == land_next_r[p] && i_tag_avail[p] == tag_next_r[p]);
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      a_service_gap : assert (gap_r <= GAP_W'(GAP_BOUND));
      a_service_grants : assert (others_r <= OTHERS_W'(GRANT_BOUND));
      a_service_bound : assert (wait_r <= WAIT_W'(SERVICE_BOUND));
      a_share_bound :
      assert (int'(share_diff_r) <= SAME_TENANT_BOUND && int'(share_diff_r) >= -SAME_TENANT_BOUND);
      a_grant_offer : assert ((granted & ~offer_valid) == '0);
      a_pin_commit : assert (pin_commit == grant.valid && (!pin_commit || i_pin_ack));
    end
  end

  // Invariants that make the bound inductive. Credit stays between the
  // deficit floors and two quanta, the flags follow the deficits, the express
  // budget and counters stay in range and the candidate is a real chunk. A
  // tenant starts express jobs while it owes less than a quantum, and each of
  // its two queues adds at most three chunks of a job under way.
  localparam int TENANT_CREDIT_MAX = 2 * 512;
  localparam int QUEUE_CREDIT_MAX = 2 * 256;
  localparam int TENANT_FLOOR = -(TENANT_QUANTUM + 7 * int'(CHUNK_MAX_BYTES));
  localparam int QUEUE_FLOOR = -3 * int'(CHUNK_MAX_BYTES);
  localparam int EXPRESS_MAX = 2 * CHUNK_MAX_BYTES;

  // A tenant's debt beyond its floor sum is bounded by what the express jobs
  // under way may still take, three chunks less the queue's debt each. A job
  // starts only while the tenant owes less than a quantum, read a cycle late.
  localparam int JOB_ROOM = 3 * int'(CHUNK_MAX_BYTES);
  localparam int START_FLOOR = -(TENANT_QUANTUM + int'(CHUNK_MAX_BYTES));

  typedef logic signed [15:0] debt_t;

  debt_t tenant_deficit_prev_r[NUM_TENANTS];
  debt_t job_room             [NUM_TENANTS];
  logic  start_pick_r;

  always_ff @(posedge i_clk) begin
    start_pick_r <= rst_n && u_dut.u_select.select_queue_express &&
        (u_dut.u_select.select_queue & u_dut.request_express_more) == '0;
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_deficit_prev_r[t] <= rst_n ? debt_t'(u_dut.u_tenant_credit.deficit_r[t]) : '0;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      job_room[t] = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (q / 2 == t && u_dut.u_request.express_job_r[q]) begin
          job_room[t] += debt_t'(u_dut.u_queue_credit.deficit_r[q]) + debt_t'(JOB_ROOM);
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    if (t < ACTIVE_TENANTS) begin : g_active
      always_comb begin
        if (rst_n) begin
          a_floor : assert (int'(u_dut.u_tenant_credit.deficit_r[t]) > TENANT_FLOOR);
          a_quantum : assert (u_dut.u_tenant_credit.quantum_r[t] == TENANT_QUANTUM);
          a_debt_low :
          assert (u_dut.u_tenant_credit.debt_low_r[t] ==
              (tenant_deficit_prev_r[t] > -debt_t'(TENANT_QUANTUM)));
          a_job_room :
          assert (debt_t'(u_dut.u_tenant_credit.deficit_r[t]) - job_room[t] > debt_t'(TENANT_FLOOR));
          a_ceiling : assert (int'(u_dut.u_tenant_credit.deficit_r[t]) <= TENANT_CREDIT_MAX);
          a_positive :
          assert (u_dut.tenant_positive[t] == (int'(u_dut.u_tenant_credit.deficit_r[t]) > 0));
          a_ample :
          assert (u_dut.tenant_ample[t] ==
              (int'(u_dut.u_tenant_credit.deficit_r[t]) > int'(CHUNK_MAX_BYTES)));
          a_solvent :
          assert (u_dut.tenant_solvent[t] ==
              (int'(u_dut.u_tenant_credit.deficit_r[t]) > -int'(CHUNK_MAX_BYTES)));
          a_express_budget : assert (32'(u_dut.u_request.express_bytes_r[t]) <= EXPRESS_MAX);
          if (u_dut.cand_valid_r && u_dut.cand_tenant_oh_r[t] && u_dut.cand_tenant_express_r) begin
            a_express_pick :
            assert (32'(u_dut.u_request.express_bytes_r[t]) <= CHUNK_MAX_BYTES ||
                (u_dut.u_request.express_job_r & u_dut.cand_queue_oh_r) != '0);
          end
          a_queue_hold : assert (u_dut.u_select.queue_hold_r[t] <= ROUND_HOLD_CYCLES);
        end
      end
    end else begin : g_idle
      always_comb begin
        if (rst_n) begin
          a_idle :
          assert (!u_dut.tenant_positive[t] && !u_dut.tenant_ample[t] &&
              !u_dut.cand_tenant_oh_r[t] && u_dut.u_request.express_bytes_r[t] == '0);
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_comb begin
      if (rst_n) begin
        a_floor : assert (int'(u_dut.u_queue_credit.deficit_r[q]) > QUEUE_FLOOR);
        a_ceiling : assert (int'(u_dut.u_queue_credit.deficit_r[q]) <= QUEUE_CREDIT_MAX);
        a_positive :
        assert (u_dut.queue_positive[q] == (int'(u_dut.u_queue_credit.deficit_r[q]) > 0));
        a_queue_solvent :
        assert (u_dut.u_queue_credit.solvent_r[q] ==
            (int'(u_dut.u_queue_credit.deficit_r[q]) > -int'(CHUNK_MAX_BYTES)));
        a_queue_afloat :
        assert (u_dut.u_queue_credit.afloat_r[q] ==
            (int'(u_dut.u_queue_credit.deficit_r[q]) > -2 * int'(CHUNK_MAX_BYTES)));
        if (u_dut.cand_valid_r && u_dut.cand_queue_oh_r[q] && u_dut.cand_queue_express_r) begin
          a_queue_express_pick :
          assert (int'(u_dut.u_queue_credit.deficit_r[q]) > -2 * int'(CHUNK_MAX_BYTES) &&
              int'(u_dut.u_queue_credit.deficit_r[q]) <= 0);
          if (start_pick_r) begin
            a_queue_express_start :
            assert (int'(u_dut.u_tenant_credit.deficit_r[q/2]) > START_FLOOR);
          end else begin
            a_queue_express_more : assert (u_dut.u_request.express_job_r[q]);
          end
        end
        if (u_dut.u_request.express_job_r[q]) begin
          a_queue_job : assert (int'(u_dut.u_queue_credit.deficit_r[q]) <= 0);
        end
        if (u_dut.u_request.queue_dry_r[q]) begin
          a_queue_dry : assert (!u_dut.u_request.express_job_r[q] && !u_dut.queue_positive[q]);
        end
        if (u_dut.request_express[q]) begin
          a_queue_express_debt : assert (int'(u_dut.u_queue_credit.deficit_r[q]) <= 0);
        end
        if (u_dut.request_express[q] && !u_dut.request_express_more[q]) begin
          a_queue_express_request :
          assert (32'(u_dut.u_request.express_bytes_r[q/2]) <= CHUNK_MAX_BYTES);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_tenant_hold : assert (u_dut.u_select.tenant_hold_r <= ROUND_HOLD_CYCLES);
      a_retry : assert (u_dut.retry_r < PIN_RETRY_CYCLES);
      a_granted : assert (u_dut.granted1_r == granted1_r && u_dut.granted2_r == granted2_r);
      // the requests were formed a cycle ahead with the hazard and the state
      // of this cycle
      a_request_hazard :
      assert ((u_dut.request_eligible & (granted1_r | granted2_r | granted3_r)) == '0);
      a_request_classes :
      assert ((u_dut.request_credit & u_dut.request_fresh) == '0 &&
          ((u_dut.request_credit | u_dut.request_fresh | u_dut.request_express) &
          ~u_dut.request_eligible) == '0);
      a_request_credit :
      assert ((u_dut.request_credit & ~(u_dut.queue_had & u_dut.queue_positive)) == '0 &&
          (u_dut.request_fresh & u_dut.queue_had) == '0);
      a_request_express :
      assert ((u_dut.request_express & ~u_dut.request_express_more &
          ~u_dut.u_queue_credit.solvent_r) == '0 &&
          (u_dut.request_express_more & ~u_dut.u_queue_credit.afloat_r) == '0 &&
          (u_dut.request_express_more & ~u_dut.request_express) == '0);
      if (u_dut.cand_valid_r) begin
        a_cand_queue :
        assert (u_dut.cand_queue_r < NUM_QUEUES &&
            u_dut.cand_queue_oh_r == NUM_QUEUES'(1) << u_dut.cand_queue_r);
        a_cand_tenant :
        assert (u_dut.cand_tenant_r == tenant_t'(u_dut.cand_queue_r / 2) &&
            u_dut.cand_tenant_oh_r == NUM_TENANTS'(1) << u_dut.cand_tenant_r);
        a_cand_chunk :
        assert (u_dut.cand_has_tag_r && u_dut.cand_pipe_r == '0 &&
            32'(u_dut.cand_charge_r) >= LEN_MIN && 32'(u_dut.cand_charge_r) <= CHUNK_MAX_BYTES &&
            u_dut.cand_slot_r == key_slot_t'(u_dut.cand_queue_r));
      end else begin
        a_cand_idle : assert (u_dut.cand_tenant_oh_r == '0 && u_dut.cand_queue_oh_r == '0);
      end
    end
  end
`endif

endmodule
