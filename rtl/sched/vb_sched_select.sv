module vb_sched_select
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned ROUND_HOLD_CYCLES = 8,
    parameter int unsigned ROOM_HOLD_CYCLES = 32,
    localparam int unsigned NUM_CLIENTS = NUM_TENANTS + 1
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // requests
    input  logic       [NUM_TENANTS-1:0]               i_queue_tenant       [NUM_QUEUES],
    input  logic       [ NUM_QUEUES-1:0]               i_eligible,
    input  logic       [ NUM_QUEUES-1:0]               i_credit,
    input  logic       [ NUM_QUEUES-1:0]               i_fresh,
    input  logic       [ NUM_QUEUES-1:0]               i_express,
    input  logic       [ NUM_QUEUES-1:0]               i_express_more,
    input  logic       [ NUM_QUEUES-1:0]               i_room_wait,
    input  logic                                       i_inline_eligible,
    // round state
    input  logic       [ NUM_QUEUES-1:0]               i_queue_backlog_held,
    input  logic       [ NUM_QUEUES-1:0]               i_queue_had,
    input  logic       [ NUM_QUEUES-1:0]               i_queue_positive,
    input  logic       [ NUM_QUEUES-1:0]               i_queue_after,
    input  logic       [ NUM_QUEUES-1:0]               i_queue_last,
    input  logic       [NUM_CLIENTS-1:0]               i_client_backlog_held,
    input  logic       [NUM_CLIENTS-1:0]               i_tenant_had,
    input  logic       [NUM_CLIENTS-1:0]               i_tenant_solvent,
    input  logic       [NUM_TENANTS-1:0]               i_tenant_debt_low,
    input  logic       [NUM_CLIENTS-1:0]               i_tenant_positive,
    input  logic       [NUM_CLIENTS-1:0]               i_tenant_ample,
    input  logic       [NUM_CLIENTS-1:0]               i_tenant_after,
    input  logic       [NUM_CLIENTS-1:0]               i_tenant_last,
    // chunk fields
    input  offer_t                                     i_offer              [NUM_QUEUES],
    input  pipe_t                                      i_queue_pipe         [NUM_QUEUES],
    input  logic       [ NUM_QUEUES-1:0][WEIGHT_W-1:0] i_queue_weight,
    input  logic       [NUM_TENANTS-1:0][WEIGHT_W-1:0] i_tenant_weight,
    input  logic       [   WEIGHT_W-1:0]               i_inline_weight,
    input  key_slot_t                                  i_inline_offer_slot,
    input  tenant_t                                    i_inline_offer_tenant,
    // commit
    input  logic                                       i_grant,
    input  logic                                       i_queue_grant,
    // round ends
    output logic       [ NUM_QUEUES-1:0]               o_queue_round_clear,
    output logic                                       o_tenant_round_end,
    // candidate
    output logic                                       o_cand_valid,
    output logic                                       o_cand_inline,
    output logic       [NUM_CLIENTS-1:0]               o_cand_client,
    output logic       [ NUM_QUEUES-1:0]               o_cand_queue_oh,
    output queue_t                                     o_cand_queue,
    output logic       [NUM_TENANTS-1:0]               o_cand_tenant_oh,
    output tenant_t                                    o_cand_tenant,
    output pipe_t                                      o_cand_pipe,
    output logic                                       o_cand_has_tag,
    output chunk_len_t                                 o_cand_charge,
    output key_slot_t                                  o_cand_slot,
    output logic       [   WEIGHT_W-1:0]               o_cand_queue_weight,
    output logic       [   WEIGHT_W-1:0]               o_cand_tenant_weight,
    output logic                                       o_cand_queue_express,
    output logic                                       o_cand_tenant_express
);

  localparam int unsigned ZERO_CHARGE = 16;
  localparam int unsigned HOLD_MAX = (ROOM_HOLD_CYCLES > ROUND_HOLD_CYCLES) ?
      ROOM_HOLD_CYCLES : ROUND_HOLD_CYCLES;
  localparam int unsigned HOLD_W = $clog2(HOLD_MAX + 1);
  localparam int unsigned INLINE_CLIENT = NUM_TENANTS;

  typedef logic [NUM_QUEUES-1:0] queue_vec_t;
  typedef logic [NUM_TENANTS-1:0] tenant_vec_t;
  typedef logic [NUM_CLIENTS-1:0] client_vec_t;

  queue_vec_t                 member                 [NUM_TENANTS];
  tenant_vec_t                inline_offer_tenant_oh;
  queue_vec_t                 cand_mask;
  tenant_vec_t                express_blocked;
  queue_vec_t                 eligible;
  queue_vec_t                 queue_credit;
  queue_vec_t                 queue_fresh;
  queue_vec_t                 queue_express;
  queue_vec_t                 queue_holding;
  queue_vec_t                 queue_waiting;
  queue_vec_t                 queue_pick             [NUM_TENANTS];
  tenant_vec_t                tenant_ready;
  tenant_vec_t                tenant_eligible;
  tenant_vec_t                tenant_holding_queue;
  tenant_vec_t                tenant_waiting_queue;
  tenant_vec_t                tenant_queue_hold_done;
  tenant_vec_t                tenant_stuck;
  tenant_vec_t                tenant_queue_round_end;
  logic        [  HOLD_W-1:0] queue_hold_r           [NUM_TENANTS];
  client_vec_t                client_ready;
  client_vec_t                committing_tenant;
  client_vec_t                tenant_funded;
  client_vec_t                tenant_credit;
  client_vec_t                tenant_express;
  client_vec_t                tenant_fresh;
  client_vec_t                tenant_holding;
  client_vec_t                tenant_waiting;
  logic                       tenant_hold_done;
  client_vec_t                tenant_pick;
  logic                       tenant_stuck_all;
  logic        [  HOLD_W-1:0] tenant_hold_r;
  logic                       inline_eligible;
  logic                       select_valid;
  logic                       select_inline;
  queue_vec_t                 select_queue;
  logic                       select_queue_express;
  logic                       select_tenant_express;
  queue_t                     select_queue_index;
  tenant_t                    select_tenant_index;
  offer_t                     select_offer;
  pipe_t                      select_pipe;
  logic        [WEIGHT_W-1:0] select_queue_weight;
  logic        [WEIGHT_W-1:0] select_tenant_weight;
  logic                       cand_valid_r;
  logic                       cand_inline_r;
  client_vec_t                cand_client_r;
  queue_vec_t                 cand_queue_oh_r;
  queue_t                     cand_queue_r;
  tenant_vec_t                cand_tenant_oh_r;
  tenant_t                    cand_tenant_r;
  pipe_t                      cand_pipe_r;
  logic                       cand_has_tag_r;
  chunk_len_t                 cand_charge_r;
  key_slot_t                  cand_slot_r;
  logic        [WEIGHT_W-1:0] cand_queue_weight_r;
  logic        [WEIGHT_W-1:0] cand_tenant_weight_r;
  logic                       cand_queue_express_r;
  logic                       cand_tenant_express_r;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      inline_offer_tenant_oh[t] = i_inline_offer_tenant == tenant_t'(t);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        member[t][q] = i_queue_tenant[q][t];
      end
    end
  end

  // candidate mask
  // The queue being committed sits out the select of its commit cycle, the
  // one cycle of the offer hazard that the requests do not contain. A tenant
  // committing an express chunk takes no express request, because its
  // budget does not yet hold that chunk.
  assign committing_tenant = cand_client_r & {NUM_CLIENTS{cand_valid_r}};
  assign cand_mask = cand_queue_oh_r & {NUM_QUEUES{cand_valid_r}};
  assign express_blocked = committing_tenant[NUM_TENANTS-1:0] & {NUM_TENANTS{cand_queue_express_r}};

  // A new express job also needs its tenant to owe less than a quantum. The
  // later chunks of a job that has started do not.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      eligible[q] = i_eligible[q] && !cand_mask[q];
      queue_express[q] = i_express[q] && !cand_mask[q] &&
          !(|(i_queue_tenant[q] & express_blocked)) &&
          (i_express_more[q] || |(i_queue_tenant[q] & i_tenant_debt_low));
    end
  end

  assign queue_credit = i_credit & ~cand_mask;
  assign queue_fresh = i_fresh & ~cand_mask;
  assign inline_eligible = i_inline_eligible && !(cand_valid_r && cand_inline_r);

  // the queue being committed starts or continues a turn
  assign queue_holding = (i_queue_backlog_held & i_queue_had & i_queue_positive) | cand_mask;

  // A queue that may start or continue a turn but finds no room on its pipe
  // keeps the round open for up to ROOM_HOLD_CYCLES blocked cycles. Without
  // it a full pool of one pipe ends the round of a tenant bound to that pipe,
  // and the next free slot goes to a client of the next round.
  assign queue_waiting = i_room_wait & ~cand_mask & ((i_queue_had & i_queue_positive) | ~i_queue_had);

  // level two picks
  // A tenant's readiness is formed from its request bits rather than taken
  // from its pick, so the round ends do not wait for the picks.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_queue_pick
    vb_sched_pick #(
        .CLIENTS(NUM_QUEUES)
    ) u_pick (
        .i_credit (queue_credit & member[t]),
        .i_express(queue_express & member[t]),
        .i_fresh  (queue_fresh & member[t]),
        .i_after  (i_queue_after),
        .i_last   (i_queue_last),
        .o_pick   (queue_pick[t]),
        .o_valid  ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // level two round end
  // A round ends when no eligible queue may start or continue a turn. While a
  // queue with credit is blocked, the round is held open for a few such
  // cycles, so a queue between two offers keeps its turn. The hold counts
  // them since the tenant's last grant and not since the last attempt, so a
  // long or repeated block, such as a pin refused on every retry, does not
  // stall the holder's siblings.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_ready[t] = |((queue_credit | queue_express | queue_fresh) & member[t]);
      tenant_eligible[t] = |(eligible & member[t]);
      tenant_holding_queue[t] = |(queue_holding & member[t]);
      tenant_waiting_queue[t] = |(queue_waiting & member[t]);
      tenant_stuck[t] = tenant_eligible[t] && !tenant_ready[t];
      if (tenant_waiting_queue[t]) begin
        tenant_queue_hold_done[t] = queue_hold_r[t] >= HOLD_W'(ROOM_HOLD_CYCLES);
      end else begin
        tenant_queue_hold_done[t] = !tenant_holding_queue[t] ||
            queue_hold_r[t] >= HOLD_W'(ROUND_HOLD_CYCLES);
      end
      tenant_queue_round_end[t] = tenant_stuck[t] && tenant_queue_hold_done[t];
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_queue_round_clear[q] = |(i_queue_tenant[q] & tenant_queue_round_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        queue_hold_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if ((i_queue_grant && !cand_queue_express_r && cand_client_r[t]) ||
            tenant_queue_round_end[t]) begin
          queue_hold_r[t] <= '0;
        end else if (tenant_stuck[t] && queue_hold_r[t] != HOLD_W'(HOLD_MAX)) begin
          queue_hold_r[t] <= queue_hold_r[t] + 1'b1;
        end
      end
    end
  end

  // level one classes
  // The tenant being committed needs more than one chunk of credit, because
  // its deficit has not been charged yet.
  assign client_ready = {inline_eligible, tenant_ready};
  assign tenant_funded = (i_tenant_positive & ~committing_tenant) |
      (i_tenant_ample & committing_tenant);
  assign tenant_credit = client_ready & i_tenant_had & tenant_funded;
  // A tenant whose turn is being started needs its first chunk to leave
  // credit, which a tenant in debt from express grants may not.
  assign tenant_fresh = client_ready & ~i_tenant_had & (~committing_tenant | i_tenant_solvent);

  // The tenant being committed sits out, because its charge is not known yet.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_express[t] = |(queue_express & member[t]) && !committing_tenant[t];
    end
    tenant_express[INLINE_CLIENT] = 1'b0;
  end

  assign tenant_holding = (i_client_backlog_held & i_tenant_had & i_tenant_positive) |
      committing_tenant;
  assign tenant_waiting = {1'b0, tenant_waiting_queue} &
      ((i_tenant_had & i_tenant_positive) | ~i_tenant_had);

  vb_sched_pick #(
      .CLIENTS(NUM_CLIENTS)
  ) u_pick_tenant (
      .i_credit (tenant_credit),
      .i_express(tenant_express),
      .i_fresh  (tenant_fresh),
      .i_after  (i_tenant_after),
      .i_last   (i_tenant_last),
      .o_pick   (tenant_pick),
      .o_valid  (select_valid)
  );

  // level one round end, held open like level two
  assign tenant_stuck_all = |client_ready && !select_valid;
  always_comb begin
    if (|tenant_waiting) begin
      tenant_hold_done = tenant_hold_r >= HOLD_W'(ROOM_HOLD_CYCLES);
    end else begin
      tenant_hold_done = !(|tenant_holding) || tenant_hold_r >= HOLD_W'(ROUND_HOLD_CYCLES);
    end
  end

  assign o_tenant_round_end = tenant_stuck_all && tenant_hold_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tenant_hold_r <= '0;
    end else if ((i_grant && !cand_tenant_express_r) || o_tenant_round_end) begin
      tenant_hold_r <= '0;
    end else if (tenant_stuck_all && tenant_hold_r != HOLD_W'(HOLD_MAX)) begin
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

  assign select_queue_express = |(select_queue & queue_express);
  assign select_tenant_express = |(tenant_pick & tenant_express);
  assign select_inline = tenant_pick[INLINE_CLIENT];

  always_comb begin
    select_queue_index = '0;
    select_offer = '0;
    select_pipe = '0;
    select_queue_weight = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      select_queue_index |= queue_t'(q) & {QUEUE_W{select_queue[q]}};
      select_offer |= i_offer[q] & {$bits(offer_t) {select_queue[q]}};
      select_pipe |= i_queue_pipe[q] & {PIPE_W{select_queue[q]}};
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

  // candidate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      cand_inline_r <= 1'b0;
      cand_client_r <= '0;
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
      cand_client_r <= tenant_pick;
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

  assign o_cand_valid = cand_valid_r;
  assign o_cand_inline = cand_inline_r;
  assign o_cand_client = cand_client_r;
  assign o_cand_queue_oh = cand_queue_oh_r;
  assign o_cand_queue = cand_queue_r;
  assign o_cand_tenant_oh = cand_tenant_oh_r;
  assign o_cand_tenant = cand_tenant_r;
  assign o_cand_pipe = cand_pipe_r;
  assign o_cand_has_tag = cand_has_tag_r;
  assign o_cand_charge = cand_charge_r;
  assign o_cand_slot = cand_slot_r;
  assign o_cand_queue_weight = cand_queue_weight_r;
  assign o_cand_tenant_weight = cand_tenant_weight_r;
  assign o_cand_queue_express = cand_queue_express_r;
  assign o_cand_tenant_express = cand_tenant_express_r;

`ifndef SYNTHESIS
  a_express_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant && cand_tenant_express_r |-> cand_queue_express_r);
  a_hold_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(tenant_hold_r) <= HOLD_MAX);
  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      select_queue
  ) && (select_queue & ~eligible) == '0);
`endif

endmodule
