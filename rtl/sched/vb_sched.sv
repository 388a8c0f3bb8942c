module vb_sched
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned PIN_RETRY_CYCLES = 2 * NUM_QUEUES,
    parameter int unsigned ROUND_HOLD_CYCLES = 8
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // configuration
    input  tenant_t   [ NUM_QUEUES-1:0]                  i_queue_tenant,
    input  logic      [ NUM_QUEUES-1:0][   WEIGHT_W-1:0] i_queue_weight,
    input  logic      [NUM_TENANTS-1:0][   WEIGHT_W-1:0] i_tenant_weight,
    input  logic      [NUM_TENANTS-1:0][ CAP_TAGS_W-1:0] i_tenant_cap_read_tags,
    input  logic      [NUM_TENANTS-1:0][BUF_BYTES_W-1:0] i_tenant_cap_buf_bytes,
    input  logic      [ NUM_QUEUES-1:0]                  i_queue_discard,
    input  logic      [NUM_TENANTS-1:0]                  i_tenant_clear,
    // offers
    input  offer_t                                       i_offer               [NUM_QUEUES],
    input  logic      [ NUM_QUEUES-1:0]                  i_backlog,
    output grant_t                                       o_grant,
    // data mover allocation
    input  logic      [  NUM_PIPES-1:0]                  i_tag_avail,
    input  read_tag_t                                    i_tag_id              [ NUM_PIPES],
    input  logic      [  NUM_PIPES-1:0]                  i_land_avail,
    input  land_t                                        i_land_id             [ NUM_PIPES],
    output logic      [  NUM_PIPES-1:0]                  o_alloc,
    output logic      [  NUM_PIPES-1:0]                  o_alloc_has_tag,
    // round-key cache pins
    output logic                                         o_pin_req_valid,
    output key_slot_t                                    o_pin_req_slot,
    output tenant_t                                      o_pin_req_tenant,
    input  logic                                         i_pin_ack,
    input  entry_t                                       i_pin_entry,
    output logic                                         o_pin_commit,
    // releases
    input  logic                                         i_tag_free_valid,
    input  tenant_t                                      i_tag_free_tenant,
    input  logic      [  NUM_PIPES-1:0]                  i_land_free_valid,
    input  tenant_t                                      i_land_free_tenant    [ NUM_PIPES],
    input  logic                                         i_retire_valid,
    input  queue_t                                       i_retire_queue,
    input  tenant_t                                      i_retire_tenant,
    // inline port, one more level-one client
    input  tenant_t                                      i_inline_tenant,
    input  logic      [   WEIGHT_W-1:0]                  i_inline_weight,
    input  logic                                         i_inline_offer_valid,
    input  key_slot_t                                    i_inline_offer_slot,
    input  tenant_t                                      i_inline_offer_tenant,
    output logic                                         o_inline_grant,
    input  logic                                         i_inline_retire_valid,
    input  tenant_t                                      i_inline_retire_tenant,
    output logic      [NUM_TENANTS-1:0]                  o_tenant_busy
);

  localparam int unsigned TENANT_QUANTUM = 512;
  localparam int unsigned QUEUE_QUANTUM = 256;
  localparam int unsigned ZERO_CHARGE = 16;
  localparam int unsigned RETRY_W = $clog2(PIN_RETRY_CYCLES);
  localparam int unsigned HOLD_W = $clog2(ROUND_HOLD_CYCLES + 1);
  localparam int unsigned NUM_CLIENTS = NUM_TENANTS + 1;
  localparam int unsigned INLINE_CLIENT = NUM_TENANTS;
  localparam int unsigned EXPRESS_BUDGET = 2 * CHUNK_MAX_BYTES;
  localparam int unsigned EXPRESS_W = $clog2(EXPRESS_BUDGET + 1);

  typedef logic [NUM_QUEUES-1:0] queue_vec_t;
  typedef logic [NUM_TENANTS-1:0] tenant_vec_t;
  typedef logic [NUM_CLIENTS-1:0] client_vec_t;

  // queue decode
  queue_vec_t                  queue_live;
  queue_vec_t                  live_r;
  queue_vec_t                  queue_backlog;
  queue_vec_t                  queue_backlog_held;
  queue_vec_t                  offer_valid;
  queue_vec_t                  offer_first;
  queue_vec_t                  offer_zero;
  tenant_vec_t                 queue_tenant           [ NUM_QUEUES];
  queue_vec_t                  member                 [NUM_TENANTS];
  queue_vec_t                  queue_ready;
  queue_vec_t                  ready_r;
  queue_vec_t                  first_r;
  tenant_vec_t                 queue_tenant_r         [ NUM_QUEUES];
  queue_vec_t                  member_r               [NUM_TENANTS];
  tenant_vec_t                 tenant_backlog_held;
  client_vec_t                 client_backlog_held;
  client_vec_t                 client_ready;
  client_vec_t                 client_clear;

  // inline client
  tenant_vec_t                 inline_tenant_oh;
  tenant_vec_t                 inline_offer_tenant_oh;
  logic                        inline_hazard;
  logic                        inline_ready;
  logic                        inline_ready_r;
  logic                        inline_eligible;
  logic                        select_inline;
  logic                        cand_inline_r;
  client_vec_t                 cand_client_oh_r;
  logic                        inline_granted1_r;
  logic                        inline_granted2_r;
  logic                        inline_granted3_r;
  logic                        inline_pin_wait_r;
  queue_vec_t                  queue_clear;
  queue_vec_t                  cand_group;

  // usage
  tenant_vec_t                 tag_room;
  tenant_vec_t                 tag_room_zero;
  tenant_vec_t                 buf_room;
  tenant_vec_t                 cap_settled;

  // round state
  client_vec_t                 tenant_had;
  client_vec_t                 tenant_solvent;
  client_vec_t                 tenant_positive;
  client_vec_t                 tenant_ample;
  client_vec_t                 tenant_after;
  client_vec_t                 tenant_last;
  queue_vec_t                  queue_had;
  queue_vec_t                  queue_solvent;
  queue_vec_t                  queue_positive;
  queue_vec_t                  queue_idle;
  queue_vec_t                  express_job_r;
  logic        [EXPRESS_W-1:0] express_bytes_r        [NUM_TENANTS];
  tenant_vec_t                 express_room;
  queue_vec_t                  queue_express_room;
  queue_vec_t                  queue_after;
  queue_vec_t                  queue_last;

  // select stage
  queue_vec_t                  hazard;
  pipe_t                       queue_pipe             [ NUM_QUEUES];
  pipe_t                       pipe_r                 [ NUM_QUEUES];
  queue_vec_t                  queue_spread;
  queue_vec_t                  spread_r;
  queue_vec_t                  zero_r;
  logic        [NUM_PIPES-1:0] free_zero;
  logic        [NUM_PIPES-1:0] free_tag;
  queue_vec_t                  queue_room;
  queue_vec_t                  queue_cap;
  queue_vec_t                  eligible;
  queue_vec_t                  queue_credit;
  queue_vec_t                  queue_dry_r;
  queue_vec_t                  queue_dry_nxt;
  queue_vec_t                  queue_express_start;
  queue_vec_t                  queue_express_more;
  queue_vec_t                  queue_express;
  queue_vec_t                  queue_fresh;
  queue_vec_t                  queue_holding;
  queue_vec_t                  queue_pick             [NUM_TENANTS];
  queue_vec_t                  queue_round_clear;
  tenant_vec_t                 tenant_ready;
  tenant_vec_t                 tenant_eligible;
  tenant_vec_t                 tenant_holding_queue;
  tenant_vec_t                 tenant_stuck;
  tenant_vec_t                 tenant_queue_round_end;
  logic        [   HOLD_W-1:0] queue_hold_r           [NUM_TENANTS];
  client_vec_t                 committing_tenant;
  client_vec_t                 tenant_funded;
  client_vec_t                 tenant_credit;
  client_vec_t                 tenant_express;
  client_vec_t                 tenant_fresh;
  client_vec_t                 tenant_holding;
  client_vec_t                 tenant_pick;
  logic                        tenant_stuck_all;
  logic                        tenant_round_end;
  logic        [   HOLD_W-1:0] tenant_hold_r;
  logic                        select_valid;
  queue_vec_t                  select_queue;
  logic                        select_queue_express;
  logic                        select_tenant_express;
  queue_t                      select_queue_index;
  tenant_t                     select_tenant_index;
  offer_t                      select_offer;
  pipe_t                       select_pipe;
  logic        [ WEIGHT_W-1:0] select_queue_weight;
  logic        [ WEIGHT_W-1:0] select_tenant_weight;

  // candidate
  logic                        cand_valid_r;
  queue_vec_t                  cand_queue_oh_r;
  queue_t                      cand_queue_r;
  tenant_vec_t                 cand_tenant_oh_r;
  tenant_t                     cand_tenant_r;
  pipe_t                       cand_pipe_r;
  logic                        cand_has_tag_r;
  chunk_len_t                  cand_charge_r;
  key_slot_t                   cand_slot_r;
  logic        [ WEIGHT_W-1:0] cand_queue_weight_r;
  logic        [ WEIGHT_W-1:0] cand_tenant_weight_r;
  logic                        cand_queue_express_r;
  logic                        cand_tenant_express_r;

  // commit stage
  logic                        commit_live;
  logic                        commit_cap;
  logic                        commit_room;
  logic                        grant;
  logic                        queue_grant;
  logic        [NUM_PIPES-1:0] cand_pipe_oh;
  read_tag_t                   grant_tag;
  land_t                       grant_land;
  queue_vec_t                  granted1_r;
  queue_vec_t                  granted2_r;
  queue_vec_t                  granted3_r;

  // pin retry
  queue_vec_t                  pin_wait_r;
  queue_vec_t                  pin_wait_nxt;
  logic        [  RETRY_W-1:0] retry_r;
  logic                        retry_wrap;

  // queue decode
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_live[q] = !i_queue_discard[q];
      queue_backlog[q] = queue_live[q] && i_backlog[q];
      offer_valid[q] = i_offer[q].valid;
      offer_first[q] = i_offer[q].first;
      offer_zero[q] = i_offer[q].zero;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        queue_tenant[q][t] = i_queue_tenant[q] == tenant_t'(t);
        member[t][q] = queue_tenant[q][t];
      end
      queue_clear[q] = |(queue_tenant[q] & i_tenant_clear);
      cand_group[q]  = |(queue_tenant[q] & cand_client_oh_r[NUM_TENANTS-1:0]);
    end
  end

  // backlog seen by the round state
  // A client counts as backlogged in the two cycles after each of its own
  // grants, while its next offer is on its way. A queue of one-chunk jobs
  // would otherwise lose its credit after every grant.
  assign queue_backlog_held = queue_backlog | (queue_live & (granted1_r | granted2_r));

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_backlog_held[t] = |(queue_backlog_held & member[t]);
    end
  end

  // inline client, always on pipe 0 and without a read tag
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      inline_tenant_oh[t] = i_inline_tenant == tenant_t'(t);
      inline_offer_tenant_oh[t] = i_inline_offer_tenant == tenant_t'(t);
    end
  end

  assign inline_hazard = (cand_valid_r && cand_inline_r) || inline_granted1_r ||
      inline_granted2_r || inline_granted3_r;
  assign inline_ready = i_inline_offer_valid && |(inline_offer_tenant_oh & buf_room & tag_room_zero);
  assign inline_eligible = inline_ready_r && i_land_avail[0] && !inline_hazard && !inline_pin_wait_r;
  assign client_backlog_held = {
    i_inline_offer_valid || inline_granted1_r || inline_granted2_r, tenant_backlog_held
  };
  assign client_clear = {|(inline_tenant_oh & i_tenant_clear), i_tenant_clear};

  // offer hazard window
  // An offer sampled up to two cycles after a grant to its queue may be
  // stale. The select reads offers sampled a cycle earlier, so the queue sits
  // out the commit cycle and the three after it.
  assign hazard = (cand_queue_oh_r & {NUM_QUEUES{cand_valid_r}}) | granted1_r | granted2_r |
      granted3_r;

  // pipe and room per queue
  if (NUM_PIPES > 1) begin : g_bind
    vb_sched_bind #(
        .NUM_QUEUES(NUM_QUEUES),
        .NUM_PIPES (NUM_PIPES)
    ) u_bind (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_offer_first (offer_first),
        .i_offer_zero  (offer_zero),
        .i_queue_idle  (queue_idle),
        .i_land_avail  (i_land_avail),
        .i_tag_avail   (i_tag_avail),
        .i_grant       (queue_grant),
        .i_grant_queue (cand_queue_r),
        .i_grant_pipe  (cand_pipe_r),
        .i_retire_valid(i_retire_valid),
        .i_retire_queue(i_retire_queue),
        .o_queue_pipe  (queue_pipe),
        .o_queue_spread(queue_spread)
    );
  end else begin : g_one_pipe
    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
      assign queue_pipe[q]   = '0;
      assign queue_spread[q] = 1'b0;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cap[q] = |(queue_tenant[q] & buf_room & (offer_zero[q] ? tag_room_zero : tag_room));
    end
  end

  // registered readiness
  // The select works from the offers, room and caps of the cycle before, so
  // the inputs and the cap compare stay out of the picks. The commit checks
  // them again in its own cycle. An offer implies a backlog, which therefore
  // has no part in the eligibility.
  assign queue_ready = queue_live & offer_valid & queue_cap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r  <= '0;
      first_r  <= '0;
      zero_r   <= '0;
      spread_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        pipe_r[q] <= '0;
      end
      inline_ready_r <= 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_tenant_r[q] <= '0;
      end
    end else begin
      ready_r <= queue_ready;
      first_r <= offer_first;
      zero_r <= offer_zero;
      spread_r <= queue_spread;
      pipe_r <= queue_pipe;
      inline_ready_r <= inline_ready;
      queue_tenant_r <= queue_tenant;
    end
  end

  // A queue discarded in the select cycle has dropped its credit there, so
  // its candidate is not committed in the cycle after.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= queue_live;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        member_r[t][q] = queue_tenant_r[q][t];
      end
    end
  end

  // pipe room of the select cycle
  // Landing slots and read tags are read in the select cycle itself, because
  // with the room of the cycle before the queue shares inside a tenant moved
  // past 5% in the fairness runs, where slots are scarce. Only the pipe bits
  // are live, and the zero flag and the choice of pipe come from the snapshot.
  assign free_zero = i_land_avail;
  assign free_tag  = i_land_avail & i_tag_avail;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (spread_r[q]) begin
        queue_room[q] = |(zero_r[q] ? free_zero : free_tag);
      end else begin
        queue_room[q] = zero_r[q] ? free_zero[pipe_r[q]] : free_tag[pipe_r[q]];
      end
    end
  end

  assign eligible = ready_r & queue_room & ~hazard & ~pin_wait_r;

  // level two classes
  // An express job starts on a queue with nothing in flight that offers the
  // first chunk of a job and owes less than a chunk. Its later chunks stay
  // express while the tenant's express budget for the round lasts.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_express_room[q] = |(queue_tenant_r[q] & express_room);
    end
  end

  // A queue that stays backlogged but is granted rarely retires its chunks
  // between turns. It must have run dry since its last grant to start an
  // express job, or every job of it would go ahead of the round.
  assign queue_dry_nxt = (queue_dry_r & ~(cand_queue_oh_r & {NUM_QUEUES{queue_grant}})) |
      ~queue_backlog_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_dry_r <= '1;
    end else begin
      queue_dry_r <= queue_dry_nxt;
    end
  end

  assign queue_express_start = eligible & first_r & queue_idle & queue_dry_r & queue_solvent;
  assign queue_express_more = eligible & ~first_r & express_job_r;
  assign queue_express = (queue_express_start | queue_express_more) & queue_express_room;
  assign queue_credit = eligible & queue_had & queue_positive;
  assign queue_fresh = eligible & ~queue_had;
  // the queue being committed starts or continues a turn
  assign queue_holding = (queue_backlog_held & queue_had & queue_positive) |
      (cand_queue_oh_r & {NUM_QUEUES{cand_valid_r}});

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_queue_pick
    vb_sched_pick #(
        .CLIENTS(NUM_QUEUES)
    ) u_pick (
        .i_credit (queue_credit & member_r[t]),
        .i_express(queue_express & member_r[t]),
        .i_fresh  (queue_fresh & member_r[t]),
        .i_after  (queue_after),
        .i_last   (queue_last),
        .o_pick   (queue_pick[t]),
        .o_valid  (tenant_ready[t])
    );
  end

  // level two round end
  // A round ends when no eligible queue may start or continue a turn. While a
  // queue with credit is blocked, the round is held open for a few such
  // cycles, so a queue between two offers keeps its turn. The hold counts
  // them since the tenant's last grant and not since the last attempt, so a
  // long or repeated block, such as a pin refused on every retry, does not
  // stall the holder's siblings.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_eligible[t] = |(eligible & member_r[t]);
      tenant_holding_queue[t] = |(queue_holding & member_r[t]);
      tenant_stuck[t] = tenant_eligible[t] && !tenant_ready[t];
      tenant_queue_round_end[t] = tenant_stuck[t] &&
          (!tenant_holding_queue[t] || queue_hold_r[t] == HOLD_W'(ROUND_HOLD_CYCLES));
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_round_clear[q] = |(queue_tenant_r[q] & tenant_queue_round_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        queue_hold_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if ((queue_grant && !cand_queue_express_r && cand_client_oh_r[t]) ||
            tenant_queue_round_end[t]) begin
          queue_hold_r[t] <= '0;
        end else if (tenant_stuck[t] && queue_hold_r[t] != HOLD_W'(ROUND_HOLD_CYCLES)) begin
          queue_hold_r[t] <= queue_hold_r[t] + 1'b1;
        end
      end
    end
  end

  // level one classes
  // The tenant being committed needs more than one chunk of credit, because
  // its deficit has not been charged yet.
  assign client_ready = {inline_eligible, tenant_ready};
  assign committing_tenant = cand_client_oh_r & {NUM_CLIENTS{cand_valid_r}};
  assign tenant_funded = (tenant_positive & ~committing_tenant) | (tenant_ample & committing_tenant);
  assign tenant_credit = client_ready & tenant_had & tenant_funded;
  // A tenant whose turn is being started needs its first chunk to leave
  // credit, which a tenant in debt from express grants may not.
  assign tenant_fresh = client_ready & ~tenant_had & (~committing_tenant | tenant_solvent);

  // A tenant takes express grants while it has spent at most one chunk of its
  // budget in this round, so a round holds two chunks of them at most. A new
  // express job also needs the tenant to owe less than a chunk. The tenant
  // being committed sits out, because its charge is not known yet, and an
  // express chunk being committed is not yet in the budget.
  // An express candidate spends the budget also when its commit fails. A
  // refused pin would otherwise let the queue take the commit slot ahead of
  // its siblings and the other tenants on every retry.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      express_room[t] = express_bytes_r[t] <= EXPRESS_W'(CHUNK_MAX_BYTES) &&
          !(committing_tenant[t] && cand_queue_express_r);
      tenant_express[t] = |(queue_express & member_r[t]) && !committing_tenant[t] &&
          (tenant_solvent[t] || |(queue_express_more & member_r[t]));
    end
    tenant_express[INLINE_CLIENT] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        express_bytes_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (tenant_round_end || i_tenant_clear[t]) begin
          express_bytes_r[t] <= '0;
        end else if (cand_valid_r && cand_queue_express_r && cand_tenant_oh_r[t]) begin
          express_bytes_r[t] <= express_bytes_r[t] + EXPRESS_W'(cand_charge_r);
        end
      end
    end
  end

  // An express job ends with a grant outside the express class or with the
  // tenant round it started in, so its debt stays within one budget.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      express_job_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (tenant_round_end || queue_clear[q] || i_queue_discard[q]) begin
          express_job_r[q] <= 1'b0;
        end else if (queue_grant && cand_queue_oh_r[q]) begin
          express_job_r[q] <= cand_queue_express_r;
        end
      end
    end
  end
  assign tenant_holding = (client_backlog_held & tenant_had & tenant_positive) | committing_tenant;

  vb_sched_pick #(
      .CLIENTS(NUM_CLIENTS)
  ) u_pick_tenant (
      .i_credit (tenant_credit),
      .i_express(tenant_express),
      .i_fresh  (tenant_fresh),
      .i_after  (tenant_after),
      .i_last   (tenant_last),
      .o_pick   (tenant_pick),
      .o_valid  (select_valid)
  );

  // level one round end, held open like level two
  assign tenant_stuck_all = |client_ready && !select_valid;
  assign tenant_round_end = tenant_stuck_all &&
      (!(|tenant_holding) || tenant_hold_r == HOLD_W'(ROUND_HOLD_CYCLES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tenant_hold_r <= '0;
    end else if ((grant && !cand_tenant_express_r) || tenant_round_end) begin
      tenant_hold_r <= '0;
    end else if (tenant_stuck_all && tenant_hold_r != HOLD_W'(ROUND_HOLD_CYCLES)) begin
      tenant_hold_r <= tenant_hold_r + 1'b1;
    end
  end

  // selected chunk
  always_comb begin
    select_queue = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      select_queue |= queue_pick[t] & {NUM_QUEUES{tenant_pick[t]}};
    end
  end

  assign select_queue_express  = |(select_queue & queue_express);
  assign select_tenant_express = |(tenant_pick & tenant_express);

  always_comb begin
    select_queue_index = '0;
    select_offer = '0;
    select_pipe = '0;
    select_queue_weight = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      select_queue_index |= queue_t'(q) & {QUEUE_W{select_queue[q]}};
      select_offer |= i_offer[q] & {$bits(offer_t) {select_queue[q]}};
      select_pipe |= queue_pipe[q] & {PIPE_W{select_queue[q]}};
      select_queue_weight |= i_queue_weight[q] & {WEIGHT_W{select_queue[q]}};
    end
    select_tenant_index  = '0;
    select_tenant_weight = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      select_tenant_index |= tenant_t'(t) & {TENANT_W{tenant_pick[t]}};
      select_tenant_weight |= i_tenant_weight[t] & {WEIGHT_W{tenant_pick[t]}};
    end
    if (select_inline) begin
      select_tenant_index = i_inline_offer_tenant;
      select_tenant_weight = i_inline_weight;
      select_offer.valid = 1'b1;
      select_offer.len = chunk_len_t'(CHUNK_MAX_BYTES);
      select_offer.key_slot = i_inline_offer_slot;
    end
  end

  assign select_inline = tenant_pick[INLINE_CLIENT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_inline_r <= 1'b0;
      cand_client_oh_r <= '0;
      cand_queue_oh_r <= '0;
      cand_queue_r <= '0;
      cand_tenant_oh_r <= '0;
      cand_tenant_r <= '0;
      cand_pipe_r <= '0;
      cand_has_tag_r <= 1'b0;
      cand_charge_r <= '0;
      cand_slot_r <= '0;
      cand_queue_weight_r <= '0;
      cand_tenant_weight_r <= '0;
      cand_queue_express_r <= 1'b0;
      cand_tenant_express_r <= 1'b0;
    end else begin
      cand_valid_r <= select_valid;
      cand_inline_r <= select_inline;
      cand_client_oh_r <= tenant_pick;
      cand_queue_oh_r <= select_queue;
      cand_queue_r <= select_queue_index;
      cand_tenant_oh_r <= select_inline ? inline_offer_tenant_oh : tenant_pick[NUM_TENANTS-1:0];
      cand_tenant_r <= select_tenant_index;
      cand_pipe_r <= select_pipe;
      cand_has_tag_r <= !select_offer.zero && !select_inline;
      cand_charge_r <= select_offer.zero ? chunk_len_t'(ZERO_CHARGE) : select_offer.len;
      cand_slot_r <= select_offer.key_slot;
      cand_queue_weight_r <= select_queue_weight;
      cand_tenant_weight_r <= select_tenant_weight;
      cand_queue_express_r <= select_queue_express;
      cand_tenant_express_r <= select_tenant_express;
    end
  end

  // commit stage
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_cand_pipe
    assign cand_pipe_oh[p] = cand_pipe_r == pipe_t'(p);
  end

  // The caps must also be unchanged since the select, so a tenant gets no
  // grant in the cycle its caps change or in the two after it.
  assign commit_live = |(cand_queue_oh_r & queue_live & live_r & offer_valid) ||
      (cand_inline_r && i_inline_offer_valid);
  assign commit_cap = |(cand_tenant_oh_r & cap_settled & buf_room &
      (cand_has_tag_r ? tag_room : tag_room_zero));
  assign commit_room = |(cand_pipe_oh & i_land_avail & (i_tag_avail |{NUM_PIPES{!cand_has_tag_r}}));

  // The candidate's credit needs no check here. Its queue cannot have been
  // charged since the select, and its tenant was selected with more than a
  // chunk of credit if it was being charged.
  assign grant = cand_valid_r && commit_live && commit_cap && commit_room && i_pin_ack;

  always_comb begin
    grant_tag  = '0;
    grant_land = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      grant_tag |= i_tag_id[p] & {READ_TAG_W{cand_pipe_oh[p]}};
      grant_land |= i_land_id[p] & {LAND_W{cand_pipe_oh[p]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted1_r <= '0;
      granted2_r <= '0;
      granted3_r <= '0;
      inline_granted1_r <= 1'b0;
      inline_granted2_r <= 1'b0;
      inline_granted3_r <= 1'b0;
    end else begin
      granted1_r <= cand_queue_oh_r & {NUM_QUEUES{grant}};
      granted2_r <= granted1_r;
      granted3_r <= granted2_r;
      inline_granted1_r <= cand_inline_r && grant;
      inline_granted2_r <= inline_granted1_r;
      inline_granted3_r <= inline_granted2_r;
    end
  end

  // pin retry
  // A queue refused a pin sits out until the retry counter wraps, so each
  // waiting queue costs at most one commit slot per retry period.
  assign retry_wrap = retry_r == RETRY_W'(PIN_RETRY_CYCLES - 1);
  assign pin_wait_nxt = (pin_wait_r & {NUM_QUEUES{!retry_wrap}}) |
      (cand_queue_oh_r & {NUM_QUEUES{cand_valid_r && !i_pin_ack}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_wait_r <= '0;
      inline_pin_wait_r <= 1'b0;
      retry_r <= '0;
    end else begin
      pin_wait_r <= pin_wait_nxt;
      inline_pin_wait_r <= (inline_pin_wait_r && !retry_wrap) ||
          (cand_valid_r && cand_inline_r && !i_pin_ack);
      retry_r <= retry_wrap ? '0 : retry_r + 1'b1;
    end
  end

  // outputs
  always_comb begin
    o_grant = '0;
    o_grant.valid = queue_grant;
    o_grant.queue = cand_queue_r;
    o_grant.pipe = cand_pipe_r;
    o_grant.has_tag = cand_has_tag_r;
    o_grant.tag = grant_tag;
    o_grant.land = grant_land;
    o_grant.entry = i_pin_entry;
  end

  assign o_inline_grant = grant && cand_inline_r;
  assign queue_grant = grant && !cand_inline_r;
  assign o_alloc = cand_pipe_oh & {NUM_PIPES{grant}};
  assign o_alloc_has_tag = cand_pipe_oh & {NUM_PIPES{grant && cand_has_tag_r}};
  assign o_pin_req_valid = cand_valid_r;
  assign o_pin_req_slot = cand_slot_r;
  assign o_pin_req_tenant = cand_tenant_r;
  assign o_pin_commit = grant;

  // round state
  vb_sched_credit #(
      .CLIENTS(NUM_CLIENTS),
      .QUANTUM(TENANT_QUANTUM)
  ) u_tenant_credit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_backlog      (client_backlog_held),
      .i_round_clear  ({NUM_CLIENTS{tenant_round_end}}),
      .i_forgive      ({NUM_CLIENTS{tenant_round_end}}),
      .i_clear        (client_clear),
      .i_grant        (grant),
      .i_grant_express(cand_tenant_express_r),
      .i_grant_client (cand_client_oh_r),
      .i_grant_weight (cand_tenant_weight_r),
      .i_grant_charge (cand_charge_r),
      .i_pointer_group({NUM_CLIENTS{1'b1}}),
      .o_had          (tenant_had),
      .o_solvent      (tenant_solvent),
      .o_positive     (tenant_positive),
      .o_ample        (tenant_ample),
      .o_after        (tenant_after),
      .o_last         (tenant_last)
  );

  // Every queue is charged with the same chunk, and a queue is never the
  // candidate in two cycles in a row, so its ample flag is not needed. A
  // tenant whose only queue is idle has no level two round ends, so an idle
  // queue's debt is also dropped at the level one round end.
  /* verilator lint_off PINCONNECTEMPTY */
  vb_sched_credit #(
      .CLIENTS(NUM_QUEUES),
      .QUANTUM(QUEUE_QUANTUM)
  ) u_queue_credit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_backlog      (queue_backlog_held),
      .i_round_clear  (queue_round_clear),
      .i_forgive      (queue_round_clear | {NUM_QUEUES{tenant_round_end}}),
      .i_clear        (queue_clear),
      .i_grant        (queue_grant),
      .i_grant_express(cand_queue_express_r),
      .i_grant_client (cand_queue_oh_r),
      .i_grant_weight (cand_queue_weight_r),
      .i_grant_charge (cand_charge_r),
      .i_pointer_group(cand_group),
      .o_had          (queue_had),
      .o_solvent      (queue_solvent),
      .o_positive     (queue_positive),
      .o_ample        (),
      .o_after        (queue_after),
      .o_last         (queue_last)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // usage counters
  vb_sched_count #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PIPES (NUM_PIPES)
  ) u_count (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cap_read_tags       (i_tenant_cap_read_tags),
      .i_cap_buf_bytes       (i_tenant_cap_buf_bytes),
      .i_grant               (grant),
      .i_grant_tenant        (cand_tenant_r),
      .i_grant_has_tag       (cand_has_tag_r),
      .i_queue_grant         (queue_grant),
      .i_grant_queue         (cand_queue_r),
      .i_tag_free_valid      (i_tag_free_valid),
      .i_tag_free_tenant     (i_tag_free_tenant),
      .i_land_free_valid     (i_land_free_valid),
      .i_land_free_tenant    (i_land_free_tenant),
      .i_retire_valid        (i_retire_valid),
      .i_retire_queue        (i_retire_queue),
      .i_retire_tenant       (i_retire_tenant),
      .i_inline_retire_valid (i_inline_retire_valid),
      .i_inline_retire_tenant(i_inline_retire_tenant),
      .o_tag_room            (tag_room),
      .o_tag_room_zero       (tag_room_zero),
      .o_buf_room            (buf_room),
      .o_cap_settled         (cap_settled),
      .o_tenant_busy         (o_tenant_busy),
      .o_queue_idle          (queue_idle)
  );

`ifndef SYNTHESIS
  localparam int unsigned QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  queue_vec_t                     grant_queue_oh;
  logic       [QUEUE_INDEX_W-1:0] grant_queue_index;
  logic       [QUEUE_INDEX_W-1:0] cand_queue_index;
  logic       [QUEUE_INDEX_W-1:0] retire_queue_index;

  assign grant_queue_oh = cand_queue_oh_r & {NUM_QUEUES{grant}};
  assign grant_queue_index = o_grant.queue[QUEUE_INDEX_W-1:0];
  assign cand_queue_index = cand_queue_r[QUEUE_INDEX_W-1:0];
  assign retire_queue_index = i_retire_queue[QUEUE_INDEX_W-1:0];

  initial begin
    a_pipes_supported : assert (NUM_PIPES >= 1 && NUM_PIPES <= MAX_PIPES);
    a_queues_supported : assert (NUM_QUEUES >= 2 && NUM_QUEUES <= MAX_QUEUES);
    a_retry_period : assert (PIN_RETRY_CYCLES >= 2);
    a_hold_period : assert (ROUND_HOLD_CYCLES >= 1);
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_alloc
  ) && (o_grant.valid || o_inline_grant) == (o_alloc != '0));
  a_grant_offer_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant.valid |-> 32'(o_grant.queue) < NUM_QUEUES && i_offer[grant_queue_index].valid);
  a_grant_not_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant.valid |-> !i_queue_discard[grant_queue_index]);
  a_alloc_land_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_alloc & ~i_land_avail) == '0);
  a_alloc_tag_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_alloc_has_tag & ~(i_tag_avail & o_alloc)) == '0);
  a_pin_commit_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pin_commit |-> o_pin_req_valid && i_pin_ack);
  a_pin_commit_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pin_commit == (o_grant.valid || o_inline_grant));
  a_inline_grant_pipe0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inline_grant |-> o_alloc[0] && !o_alloc_has_tag[0] && i_inline_offer_valid &&
      !o_grant.valid);
  a_inline_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inline_grant |-> !$past(
      o_inline_grant, 1
  ) && !$past(
      o_inline_grant, 2
  ) && !$past(
      o_inline_grant, 3
  ) && !$past(
      o_inline_grant, 4
  ) && $past(
      inline_ready_r
  ));
  a_cand_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_valid_r && !cand_inline_r |-> $onehot(
      cand_queue_oh_r
  ) && $onehot(
      cand_tenant_oh_r
  ) && 32'(cand_queue_r) < NUM_QUEUES && cand_queue_oh_r[cand_queue_index] &&
      cand_tenant_oh_r[cand_tenant_r] && queue_tenant[cand_queue_index] == cand_tenant_oh_r);
  a_express_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant && cand_queue_express_r |-> 32'(express_bytes_r[cand_tenant_r]) <= CHUNK_MAX_BYTES);
  a_express_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant && cand_tenant_express_r |-> cand_queue_express_r);
  a_inline_not_express :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inline_grant |-> !cand_tenant_express_r && !cand_queue_express_r);
  a_grant_tag_matches_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant.valid |-> o_grant.has_tag == !i_offer[grant_queue_index].zero);
  a_retire_tenant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> 32'(i_retire_queue) < NUM_QUEUES &&
      i_queue_tenant[retire_queue_index] == i_retire_tenant);

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_check
    // A grant of the tenant never falls in the cycle its caps change or in
    // the two after it.
    logic [CAP_TAGS_W+BUF_BYTES_W-1:0] caps;
    logic [CAP_TAGS_W+BUF_BYTES_W-1:0] caps_r;
    logic [                       1:0] caps_changed_r;

    assign caps = {i_tenant_cap_read_tags[t], i_tenant_cap_buf_bytes[t]};

    always_ff @(posedge i_clk) begin
      caps_r <= caps;
      caps_changed_r <= {caps_changed_r[0], caps != caps_r};
    end

    a_cap_change_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        grant && cand_tenant_oh_r[t] |-> caps == caps_r && caps_changed_r == '0);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    a_offer_hazard :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_queue_oh[q] |-> !$past(
        grant_queue_oh[q], 1
    ) && !$past(
        grant_queue_oh[q], 2
    ) && !$past(
        grant_queue_oh[q], 3
    ) && !$past(
        grant_queue_oh[q], 4
    ));
    a_grant_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_queue_oh[q] |-> $past(
        ready_r[q]
    ));
    a_offer_backlog :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer[q].valid |-> i_backlog[q]);
    a_offer_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_offer[q].valid |-> (i_offer[q].zero ? i_offer[q].len == '0 :
        i_offer[q].len != '0 && 32'(i_offer[q].len) <= CHUNK_MAX_BYTES));
    // An offer stays valid and unchanged until it is granted or its queue is
    // discarded. In the two cycles after a grant it may still show the old
    // chunk.
    logic [$bits(offer_t)-1:0] offer_bits;
    logic [$bits(offer_t)-1:0] offer_held_r;
    logic                      offer_hold_r;

    assign offer_bits = i_offer[q];

    always_ff @(posedge i_clk) begin
      offer_held_r <= offer_bits;
      offer_hold_r <= i_rst_n && i_offer[q].valid && !grant_queue_oh[q] && !granted1_r[q] &&
          !granted2_r[q] && !i_queue_discard[q];
    end

    a_offer_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer_hold_r |-> i_queue_discard[q] || offer_bits == offer_held_r);
  end
`endif

endmodule
