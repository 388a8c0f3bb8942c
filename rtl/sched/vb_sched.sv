module vb_sched
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned PIN_RETRY_CYCLES = 2 * NUM_QUEUES,
    parameter int unsigned ROUND_HOLD_CYCLES = 8,
    parameter int unsigned ROOM_HOLD_CYCLES = 32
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
    input  logic      [  NUM_PIPES-1:0]                  i_tag_avail_keep,
    input  logic      [  NUM_PIPES-1:0]                  i_tag_avail_pop,
    input  logic      [  NUM_PIPES-1:0]                  i_land_avail_keep,
    input  logic      [  NUM_PIPES-1:0]                  i_land_avail_pop,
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
  localparam int unsigned RETRY_W = $clog2(PIN_RETRY_CYCLES);
  localparam int unsigned NUM_CLIENTS = NUM_TENANTS + 1;
  // A tenant starts express jobs only while it owes less than a quantum, and
  // every queue of it may have a job of at most three chunks under way.
  localparam int unsigned TENANT_DEBT_MAX = TENANT_QUANTUM * ((1 << WEIGHT_W) - 1) +
      NUM_QUEUES * 3 * CHUNK_MAX_BYTES + CHUNK_MAX_BYTES;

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
  tenant_vec_t                 queue_tenant_r         [ NUM_QUEUES];
  queue_vec_t                  member                 [NUM_TENANTS];
  queue_vec_t                  queue_clear;
  queue_vec_t                  cand_group;
  tenant_vec_t                 tenant_backlog_held;
  client_vec_t                 client_backlog_held;
  client_vec_t                 client_clear;
  tenant_vec_t                 inline_tenant_oh;
  tenant_vec_t                 inline_offer_tenant_oh;

  // usage
  tenant_vec_t                 tag_room;
  tenant_vec_t                 tag_room_zero;
  tenant_vec_t                 buf_room;
  tenant_vec_t                 cap_settled;
  queue_vec_t                  queue_idle;
  queue_vec_t                  queue_idle_nxt;

  // round state
  client_vec_t                 tenant_had;
  client_vec_t                 tenant_solvent;
  client_vec_t                 tenant_debt_low;
  client_vec_t                 tenant_positive;
  client_vec_t                 tenant_ample;
  client_vec_t                 tenant_after;
  client_vec_t                 tenant_last;
  queue_vec_t                  queue_had;
  queue_vec_t                  queue_positive;
  queue_vec_t                  queue_had_nxt;
  queue_vec_t                  queue_solvent_nxt;
  queue_vec_t                  queue_afloat_nxt;
  queue_vec_t                  queue_positive_nxt;
  queue_vec_t                  queue_after;
  queue_vec_t                  queue_last;
  queue_vec_t                  queue_round_clear;
  logic                        tenant_round_end;

  // requests
  pipe_t                       queue_pipe             [ NUM_QUEUES];
  queue_vec_t                  queue_spread;
  queue_vec_t                  request_eligible;
  queue_vec_t                  request_credit;
  queue_vec_t                  request_fresh;
  queue_vec_t                  request_express;
  queue_vec_t                  request_express_more;
  queue_vec_t                  request_room_wait;
  logic                        inline_eligible;

  // candidate
  logic                        cand_valid_r;
  logic                        cand_inline_r;
  client_vec_t                 cand_client_oh_r;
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
  logic                        inline_granted1_r;
  logic                        inline_granted2_r;

  // pin retry
  queue_vec_t                  pin_wait_r;
  queue_vec_t                  pin_wait_nxt;
  logic                        inline_pin_wait_r;
  logic                        inline_pin_wait_nxt;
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
      inline_tenant_oh[t] = i_inline_tenant == tenant_t'(t);
      inline_offer_tenant_oh[t] = i_inline_offer_tenant == tenant_t'(t);
    end
  end

  // inline client, always on pipe 0 and without a read tag
  assign client_backlog_held = {
    i_inline_offer_valid || inline_granted1_r || inline_granted2_r, tenant_backlog_held
  };
  assign client_clear = {|(inline_tenant_oh & i_tenant_clear), i_tenant_clear};

  // pipe per queue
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
    // one pipe takes every queue, idle or not
    logic unused_idle;
    assign unused_idle = ^queue_idle;

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
      assign queue_pipe[q]   = '0;
      assign queue_spread[q] = 1'b0;
    end
  end

  // request stage
  vb_sched_request #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PIPES (NUM_PIPES)
  ) u_request (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_queue_tenant       (queue_tenant),
      .i_queue_live         (queue_live),
      .i_queue_clear        (queue_clear),
      .i_queue_discard      (i_queue_discard),
      .i_queue_backlog_held (queue_backlog_held),
      .i_offer_valid        (offer_valid),
      .i_offer_first        (offer_first),
      .i_offer_zero         (offer_zero),
      .i_queue_pipe         (queue_pipe),
      .i_queue_spread       (queue_spread),
      .i_queue_idle_nxt     (queue_idle_nxt),
      .i_tag_room           (tag_room),
      .i_tag_room_zero      (tag_room_zero),
      .i_buf_room           (buf_room),
      .i_land_avail_keep    (i_land_avail_keep),
      .i_land_avail_pop     (i_land_avail_pop),
      .i_tag_avail_keep     (i_tag_avail_keep),
      .i_tag_avail_pop      (i_tag_avail_pop),
      .i_alloc              (o_alloc),
      .i_alloc_has_tag      (o_alloc_has_tag),
      .i_queue_had_nxt      (queue_had_nxt),
      .i_queue_positive_nxt (queue_positive_nxt),
      .i_queue_solvent_nxt  (queue_solvent_nxt),
      .i_queue_afloat_nxt   (queue_afloat_nxt),
      .i_tenant_debt_low    (tenant_debt_low[NUM_TENANTS-1:0]),
      .i_grant              (grant),
      .i_queue_grant        (queue_grant),
      .i_cand_valid         (cand_valid_r),
      .i_grant_queue        (cand_queue_oh_r),
      .i_grant_tenant       (cand_tenant_oh_r),
      .i_grant_inline       (cand_inline_r),
      .i_grant_express      (cand_queue_express_r),
      .i_grant_charge       (cand_charge_r),
      .i_granted1           (granted1_r),
      .i_granted2           (granted2_r),
      .i_pin_wait_nxt       (pin_wait_nxt),
      .i_inline_granted1    (inline_granted1_r),
      .i_inline_granted2    (inline_granted2_r),
      .i_inline_pin_wait_nxt(inline_pin_wait_nxt),
      .i_tenant_round_end   (tenant_round_end),
      .i_tenant_clear       (i_tenant_clear),
      .i_inline_offer_valid (i_inline_offer_valid),
      .i_inline_offer_tenant(inline_offer_tenant_oh),
      .o_queue_tenant       (queue_tenant_r),
      .o_eligible           (request_eligible),
      .o_credit             (request_credit),
      .o_fresh              (request_fresh),
      .o_express            (request_express),
      .o_express_more       (request_express_more),
      .o_room_wait          (request_room_wait),
      .o_inline_eligible    (inline_eligible)
  );

  // select stage
  vb_sched_select #(
      .NUM_QUEUES       (NUM_QUEUES),
      .ROUND_HOLD_CYCLES(ROUND_HOLD_CYCLES),
      .ROOM_HOLD_CYCLES (ROOM_HOLD_CYCLES)
  ) u_select (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_queue_tenant       (queue_tenant_r),
      .i_eligible           (request_eligible),
      .i_credit             (request_credit),
      .i_fresh              (request_fresh),
      .i_express            (request_express),
      .i_express_more       (request_express_more),
      .i_room_wait          (request_room_wait),
      .i_inline_eligible    (inline_eligible),
      .i_queue_backlog_held (queue_backlog_held),
      .i_queue_had          (queue_had),
      .i_queue_positive     (queue_positive),
      .i_queue_after        (queue_after),
      .i_queue_last         (queue_last),
      .i_client_backlog_held(client_backlog_held),
      .i_tenant_had         (tenant_had),
      .i_tenant_solvent     (tenant_solvent),
      .i_tenant_debt_low    (tenant_debt_low[NUM_TENANTS-1:0]),
      .i_tenant_positive    (tenant_positive),
      .i_tenant_ample       (tenant_ample),
      .i_tenant_after       (tenant_after),
      .i_tenant_last        (tenant_last),
      .i_offer              (i_offer),
      .i_queue_pipe         (queue_pipe),
      .i_queue_weight       (i_queue_weight),
      .i_tenant_weight      (i_tenant_weight),
      .i_inline_weight      (i_inline_weight),
      .i_inline_offer_slot  (i_inline_offer_slot),
      .i_inline_offer_tenant(i_inline_offer_tenant),
      .i_grant              (grant),
      .i_queue_grant        (queue_grant),
      .o_queue_round_clear  (queue_round_clear),
      .o_tenant_round_end   (tenant_round_end),
      .o_cand_valid         (cand_valid_r),
      .o_cand_inline        (cand_inline_r),
      .o_cand_client        (cand_client_oh_r),
      .o_cand_queue_oh      (cand_queue_oh_r),
      .o_cand_queue         (cand_queue_r),
      .o_cand_tenant_oh     (cand_tenant_oh_r),
      .o_cand_tenant        (cand_tenant_r),
      .o_cand_pipe          (cand_pipe_r),
      .o_cand_has_tag       (cand_has_tag_r),
      .o_cand_charge        (cand_charge_r),
      .o_cand_slot          (cand_slot_r),
      .o_cand_queue_weight  (cand_queue_weight_r),
      .o_cand_tenant_weight (cand_tenant_weight_r),
      .o_cand_queue_express (cand_queue_express_r),
      .o_cand_tenant_express(cand_tenant_express_r)
  );

  // commit stage
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_cand_pipe
    assign cand_pipe_oh[p] = cand_pipe_r == pipe_t'(p);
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
      inline_granted1_r <= 1'b0;
      inline_granted2_r <= 1'b0;
    end else begin
      granted1_r <= cand_queue_oh_r & {NUM_QUEUES{grant}};
      granted2_r <= granted1_r;
      inline_granted1_r <= cand_inline_r && grant;
      inline_granted2_r <= inline_granted1_r;
    end
  end

  // pin retry
  // A queue refused a pin sits out until the retry counter wraps, so each
  // waiting queue costs at most one commit slot per retry period.
  assign retry_wrap = retry_r == RETRY_W'(PIN_RETRY_CYCLES - 1);
  assign pin_wait_nxt = (pin_wait_r & {NUM_QUEUES{!retry_wrap}}) |
      (cand_queue_oh_r & {NUM_QUEUES{cand_valid_r && !i_pin_ack}});
  assign inline_pin_wait_nxt = (inline_pin_wait_r && !retry_wrap) ||
      (cand_valid_r && cand_inline_r && !i_pin_ack);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_wait_r <= '0;
      inline_pin_wait_r <= 1'b0;
      retry_r <= '0;
    end else begin
      pin_wait_r <= pin_wait_nxt;
      inline_pin_wait_r <= inline_pin_wait_nxt;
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
    o_grant.express = cand_queue_express_r;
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
  // The select reads the tenant flags in its own cycle, and the request stage
  // reads the queue flags a cycle ahead, so each level leaves some outputs
  // open.
  /* verilator lint_off PINCONNECTEMPTY */
  vb_sched_credit #(
      .CLIENTS        (NUM_CLIENTS),
      .QUANTUM        (TENANT_QUANTUM),
      .QUANTUM_FORGIVE(1'b1),
      .DEBT_MAX       (TENANT_DEBT_MAX)
  ) u_tenant_credit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_backlog      (client_backlog_held),
      .i_round_clear  ({NUM_CLIENTS{tenant_round_end}}),
      .i_forgive      ({NUM_CLIENTS{tenant_round_end}}),
      .i_clear        (client_clear),
      .i_weight       ({i_inline_weight, i_tenant_weight}),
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
      .o_last         (tenant_last),
      .o_debt_low     (tenant_debt_low),
      .o_had_nxt      (),
      .o_solvent_nxt  (),
      .o_positive_nxt (),
      .o_afloat_nxt   ()
  );

  // Every queue is charged with the same chunk, and a queue is never the
  // candidate in two cycles in a row, so its ample flag is not needed. A
  // queue without backlog drops its debt once no chunk of it is in flight,
  // so an idle queue starts its next express job without debt. A queue that
  // runs dry while its chunks are out keeps the debt until a round end, or
  // every job it posts behind a chunk in flight would be express.
  vb_sched_credit #(
      .CLIENTS(NUM_QUEUES),
      .QUANTUM(QUEUE_QUANTUM)
  ) u_queue_credit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_backlog      (queue_backlog_held),
      .i_round_clear  (queue_round_clear),
      .i_forgive      (queue_idle | queue_round_clear | {NUM_QUEUES{tenant_round_end}}),
      .i_clear        (queue_clear),
      .i_weight       (i_queue_weight),
      .i_grant        (queue_grant),
      .i_grant_express(cand_queue_express_r),
      .i_grant_client (cand_queue_oh_r),
      .i_grant_weight (cand_queue_weight_r),
      .i_grant_charge (cand_charge_r),
      .i_pointer_group(cand_group),
      .o_had          (queue_had),
      .o_solvent      (),
      .o_positive     (queue_positive),
      .o_ample        (),
      .o_after        (queue_after),
      .o_last         (queue_last),
      .o_debt_low     (),
      .o_had_nxt      (queue_had_nxt),
      .o_solvent_nxt  (queue_solvent_nxt),
      .o_positive_nxt (queue_positive_nxt),
      .o_afloat_nxt   (queue_afloat_nxt)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the inline port is never express
  logic unused_inline_debt;
  assign unused_inline_debt = tenant_debt_low[NUM_TENANTS];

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
      .o_queue_idle          (queue_idle),
      .o_queue_idle_nxt      (queue_idle_nxt)
  );

`ifndef SYNTHESIS
  localparam int unsigned QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;

  // cycles since the reset, for the checks that look back
  int unsigned up_cycles;

  vb_up_cycles #(
      .LOOK_BACK(4)
  ) u_up_cycles (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_up_cycles(up_cycles)
  );

  queue_vec_t                     grant_queue_oh;
  logic       [QUEUE_INDEX_W-1:0] grant_queue_index;
  logic       [QUEUE_INDEX_W-1:0] cand_queue_index;
  logic       [QUEUE_INDEX_W-1:0] retire_queue_index;

  // queues the select may pick in this cycle
  queue_vec_t                     eligible;

  assign eligible = request_eligible & ~(cand_queue_oh_r &{NUM_QUEUES{cand_valid_r}});
  assign grant_queue_oh = cand_queue_oh_r & {NUM_QUEUES{grant}};
  assign grant_queue_index = o_grant.queue[QUEUE_INDEX_W-1:0];
  assign cand_queue_index = cand_queue_r[QUEUE_INDEX_W-1:0];
  assign retire_queue_index = i_retire_queue[QUEUE_INDEX_W-1:0];

  // reference requests
  // The requests are formed again in the select cycle from the state of that
  // cycle and the live room, as the select formed them before the request
  // stage, and must match the registered ones.
  queue_vec_t                 ready_ref_r;
  queue_vec_t                 first_ref_r;
  queue_vec_t                 zero_ref_r;
  queue_vec_t                 spread_ref_r;
  pipe_t                      pipe_ref_r     [NUM_QUEUES];
  queue_vec_t                 cap_ref;
  queue_vec_t                 room_ref;
  queue_vec_t                 eligible_ref;
  queue_vec_t                 granted3_ref_r;
  logic       [NUM_PIPES-1:0] land_room_r;
  logic       [NUM_PIPES-1:0] tag_room_r;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      cap_ref[q] = |(queue_tenant[q] & buf_room & (offer_zero[q] ? tag_room_zero : tag_room));
      if (spread_ref_r[q]) begin
        room_ref[q] = |(i_land_avail & (i_tag_avail |{NUM_PIPES{zero_ref_r[q]}}));
      end else begin
        room_ref[q] = i_land_avail[pipe_ref_r[q]] && (i_tag_avail[pipe_ref_r[q]] || zero_ref_r[q]);
      end
    end
  end

  assign eligible_ref = ready_ref_r & room_ref & ~(granted1_r | granted2_r | granted3_ref_r) &
      ~pin_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_ref_r <= '0;
      granted3_ref_r <= '0;
    end else begin
      ready_ref_r <= queue_live & offer_valid & cap_ref;
      granted3_ref_r <= granted2_r;
    end
    first_ref_r  <= offer_first;
    zero_ref_r   <= offer_zero;
    spread_ref_r <= queue_spread;
    pipe_ref_r   <= queue_pipe;
    land_room_r  <= (i_land_avail_pop & o_alloc) | (i_land_avail_keep & ~o_alloc);
    tag_room_r   <= (i_tag_avail_pop & o_alloc_has_tag) | (i_tag_avail_keep & ~o_alloc_has_tag);
  end

  a_room_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 1 |-> land_room_r == i_land_avail && tag_room_r == i_tag_avail);
  a_request_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_eligible == eligible_ref);
  a_request_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_credit == (eligible_ref & queue_had & queue_positive));
  a_request_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_fresh == (eligible_ref & ~queue_had));
  a_request_room_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_room_wait == (ready_ref_r & ~room_ref & ~(granted1_r | granted2_r | granted3_ref_r) &
      ~pin_wait_r));
  a_request_express :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (request_express & ~(eligible_ref & (~first_ref_r | queue_idle))) == '0);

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 4 && o_inline_grant |-> !$past(
      o_inline_grant, 1
  ) && !$past(
      o_inline_grant, 2
  ) && !$past(
      o_inline_grant, 3
  ) && !$past(
      o_inline_grant, 4
  ) && $past(
      inline_eligible
  ));
  a_cand_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_valid_r && !cand_inline_r |-> $onehot(
      cand_queue_oh_r
  ) && $onehot(
      cand_tenant_oh_r
  ) && 32'(cand_queue_r) < NUM_QUEUES && cand_queue_oh_r[cand_queue_index] &&
      cand_tenant_oh_r[cand_tenant_r] && queue_tenant[cand_queue_index] == cand_tenant_oh_r);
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
        up_cycles >= 3 && grant && cand_tenant_oh_r[t] |-> caps == caps_r &&
        caps_changed_r == '0);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    a_offer_hazard :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up_cycles >= 4 && grant_queue_oh[q] |-> !$past(
        grant_queue_oh[q], 1
    ) && !$past(
        grant_queue_oh[q], 2
    ) && !$past(
        grant_queue_oh[q], 3
    ) && !$past(
        grant_queue_oh[q], 4
    ));
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up_cycles >= 1 && grant_queue_oh[q] |-> $past(
        eligible[q]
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
