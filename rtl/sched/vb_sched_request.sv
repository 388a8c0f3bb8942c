module vb_sched_request
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES  = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // queue state
    input  logic       [NUM_TENANTS-1:0] i_queue_tenant       [NUM_QUEUES],
    input  logic       [ NUM_QUEUES-1:0] i_queue_live,
    input  logic       [ NUM_QUEUES-1:0] i_queue_clear,
    input  logic       [ NUM_QUEUES-1:0] i_queue_discard,
    input  logic       [ NUM_QUEUES-1:0] i_queue_backlog_held,
    input  logic       [ NUM_QUEUES-1:0] i_offer_valid,
    input  logic       [ NUM_QUEUES-1:0] i_offer_first,
    input  logic       [ NUM_QUEUES-1:0] i_offer_zero,
    input  pipe_t                        i_queue_pipe         [NUM_QUEUES],
    input  logic       [ NUM_QUEUES-1:0] i_queue_spread,
    input  logic       [ NUM_QUEUES-1:0] i_queue_idle_nxt,
    // room under the caps
    input  logic       [NUM_TENANTS-1:0] i_tag_room,
    input  logic       [NUM_TENANTS-1:0] i_tag_room_zero,
    input  logic       [NUM_TENANTS-1:0] i_buf_room,
    // free lists of the next cycle
    input  logic       [  NUM_PIPES-1:0] i_land_avail_keep,
    input  logic       [  NUM_PIPES-1:0] i_land_avail_pop,
    input  logic       [  NUM_PIPES-1:0] i_tag_avail_keep,
    input  logic       [  NUM_PIPES-1:0] i_tag_avail_pop,
    input  logic       [  NUM_PIPES-1:0] i_alloc,
    input  logic       [  NUM_PIPES-1:0] i_alloc_has_tag,
    // queue round state of the next cycle
    input  logic       [ NUM_QUEUES-1:0] i_queue_had_nxt,
    input  logic       [ NUM_QUEUES-1:0] i_queue_positive_nxt,
    input  logic       [ NUM_QUEUES-1:0] i_queue_solvent_nxt,
    input  logic       [ NUM_QUEUES-1:0] i_queue_afloat_nxt,
    input  logic       [NUM_TENANTS-1:0] i_tenant_debt_low,
    // grant and hazards
    input  logic                         i_grant,
    input  logic                         i_queue_grant,
    input  logic                         i_cand_valid,
    input  logic       [ NUM_QUEUES-1:0] i_grant_queue,
    input  logic       [NUM_TENANTS-1:0] i_grant_tenant,
    input  logic                         i_grant_inline,
    input  logic                         i_grant_express,
    input  chunk_len_t                   i_grant_charge,
    input  logic       [ NUM_QUEUES-1:0] i_granted1,
    input  logic       [ NUM_QUEUES-1:0] i_granted2,
    input  logic       [ NUM_QUEUES-1:0] i_pin_wait_nxt,
    input  logic                         i_inline_granted1,
    input  logic                         i_inline_granted2,
    input  logic                         i_inline_pin_wait_nxt,
    input  logic                         i_tenant_round_end,
    input  logic       [NUM_TENANTS-1:0] i_tenant_clear,
    // inline offer
    input  logic                         i_inline_offer_valid,
    input  logic       [NUM_TENANTS-1:0] i_inline_offer_tenant,
    // requests for the select of the next cycle
    output logic       [NUM_TENANTS-1:0] o_queue_tenant       [NUM_QUEUES],
    output logic       [ NUM_QUEUES-1:0] o_eligible,
    output logic       [ NUM_QUEUES-1:0] o_credit,
    output logic       [ NUM_QUEUES-1:0] o_fresh,
    output logic       [ NUM_QUEUES-1:0] o_express,
    output logic       [ NUM_QUEUES-1:0] o_express_more,
    output logic       [ NUM_QUEUES-1:0] o_room_wait,
    output logic                         o_inline_eligible
);

  localparam int unsigned EXPRESS_W = $clog2(2 * CHUNK_MAX_BYTES + 1);
  localparam int unsigned REFILL_W = $clog2(EXPRESS_REFILL_BYTES + CHUNK_MAX_BYTES);

  typedef logic [NUM_QUEUES-1:0] queue_vec_t;
  typedef logic [NUM_TENANTS-1:0] tenant_vec_t;

  queue_vec_t                  queue_cap;
  queue_vec_t                  queue_room;
  queue_vec_t                  hazard;
  queue_vec_t                  eligible;
  queue_vec_t                  room_wait;
  queue_vec_t                  express_start;
  queue_vec_t                  express_more;
  queue_vec_t                  express_chunk;
  queue_vec_t                  express_stop;
  queue_vec_t                  express_room;
  queue_vec_t                  express_credit;
  queue_vec_t                  start_open;
  logic        [NUM_PIPES-1:0] land_room;
  logic        [NUM_PIPES-1:0] tag_room;
  logic        [NUM_PIPES-1:0] free_zero;
  logic        [NUM_PIPES-1:0] free_tag;
  logic                        inline_eligible;
  queue_vec_t                  queue_dry_r;
  queue_vec_t                  queue_dry_nxt;
  queue_vec_t                  express_job_r;
  queue_vec_t                  express_job_nxt;
  queue_vec_t                  express_job_kept;
  logic        [EXPRESS_W-1:0] express_bytes_r   [NUM_TENANTS];
  logic        [EXPRESS_W-1:0] express_bytes_nxt [NUM_TENANTS];
  logic        [EXPRESS_W-1:0] express_bytes_kept[NUM_TENANTS];
  tenant_vec_t                 express_open;
  logic        [ REFILL_W-1:0] refill_bytes_r;
  logic        [ REFILL_W-1:0] refill_bytes_nxt;
  logic        [ REFILL_W-1:0] refill_sum;
  logic                        refill;
  logic                        period_end;
  tenant_vec_t                 queue_tenant_r    [ NUM_QUEUES];
  queue_vec_t                  eligible_r;
  queue_vec_t                  credit_r;
  queue_vec_t                  fresh_r;
  queue_vec_t                  express_r;
  queue_vec_t                  express_more_r;
  queue_vec_t                  room_wait_r;
  logic                        inline_eligible_r;

  // room of the next cycle
  // The data mover prepares the next value of each avail flag for a cycle
  // with and without a pop, and the scheduler's own allocation picks one, so
  // the select sees the room of its own cycle from registers.
  assign land_room = (i_land_avail_pop & i_alloc) | (i_land_avail_keep & ~i_alloc);
  assign tag_room  = (i_tag_avail_pop & i_alloc_has_tag) | (i_tag_avail_keep & ~i_alloc_has_tag);
  assign free_zero = land_room;
  assign free_tag  = land_room & tag_room;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cap[q] = |(i_queue_tenant[q] & i_buf_room &
          (i_offer_zero[q] ? i_tag_room_zero : i_tag_room));
      if (i_queue_spread[q]) begin
        queue_room[q] = |(i_offer_zero[q] ? free_zero : free_tag);
      end else begin
        queue_room[q] = i_offer_zero[q] ? free_zero[i_queue_pipe[q]] : free_tag[i_queue_pipe[q]];
      end
    end
  end

  // offer hazard window
  // An offer sampled up to two cycles after a grant to its queue may be
  // stale, and the select reads the offers of the cycle before. A granted
  // queue is therefore kept out of the requests for the three cycles after
  // its commit, and the select masks the candidate being committed.
  assign hazard = (i_grant_queue & {NUM_QUEUES{i_queue_grant}}) | i_granted1 | i_granted2;

  // An offer implies a backlog, which therefore has no part in the
  // eligibility. The commit checks offer, discard, caps and room again.
  assign eligible = i_queue_live & i_offer_valid & queue_cap & queue_room & ~hazard &
      ~i_pin_wait_nxt;

  // offers that only the room of their pipe keeps out
  assign room_wait = i_queue_live & i_offer_valid & queue_cap & ~queue_room & ~hazard &
      ~i_pin_wait_nxt;

  assign inline_eligible = i_inline_offer_valid &&
      |(i_inline_offer_tenant & i_buf_room & i_tag_room_zero) && land_room[0] &&
      !(i_grant_inline && i_grant) && !i_inline_granted1 && !i_inline_granted2 &&
      !i_inline_pin_wait_nxt;

  // express state
  // A queue that stays backlogged but is granted rarely retires its chunks
  // between turns. It must have run dry since its last grant to start an
  // express job, or every job of it would go ahead of the round.
  assign queue_dry_nxt = (queue_dry_r & ~(i_grant_queue & {NUM_QUEUES{i_queue_grant}})) |
      ~i_queue_backlog_held;

  // budget period
  // The budgets are refilled at every tenant round end and after every
  // EXPRESS_REFILL_BYTES of normal grants, so a long round at high weights
  // still leaves express room for an idle queue.
  assign refill = refill_bytes_r >= REFILL_W'(EXPRESS_REFILL_BYTES);
  assign period_end = i_tenant_round_end || refill;

  // The sum is formed from registers, and the grant and the late round end
  // only select the result.
  assign refill_sum = refill_bytes_r + REFILL_W'(i_grant_charge);

  always_comb begin
    if (i_grant && !i_grant_express) begin
      refill_bytes_nxt = period_end ? REFILL_W'(i_grant_charge) : refill_sum;
    end else begin
      refill_bytes_nxt = period_end ? '0 : refill_bytes_r;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      // An express candidate spends the budget also when its commit fails. A
      // refused pin would otherwise let the queue take the commit slot ahead of
      // its siblings and the other tenants on every retry. Once the budget is
      // closed the count stays, because only the start of a job reads it.
      if (i_cand_valid && i_grant_express && i_grant_tenant[t] &&
          express_bytes_r[t] <= EXPRESS_W'(CHUNK_MAX_BYTES)) begin
        express_bytes_kept[t] = express_bytes_r[t] + EXPRESS_W'(i_grant_charge);
      end else begin
        express_bytes_kept[t] = express_bytes_r[t];
      end
      express_bytes_nxt[t] = (period_end || i_tenant_clear[t]) ? '0 : express_bytes_kept[t];
      express_open[t] = i_tenant_clear[t] || refill ||
          express_bytes_kept[t] <= EXPRESS_W'(CHUNK_MAX_BYTES);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      express_room[q]   = |(i_queue_tenant[q] & express_open);
      express_credit[q] = |(i_queue_tenant[q] & i_tenant_debt_low);
    end
  end

  // level two classes
  // An express job starts on a queue with nothing in flight that offers the
  // first chunk of a job and owes less than a chunk, while its tenant owes
  // less than a quantum and has budget left. Its later chunks stay express
  // while the queue owes less than two chunks, whatever the budget and the
  // tenant's debt, so a job that has started is not left to wait for a
  // round. A tenant round end, which comes late from the select, opens every
  // budget, so it only selects between the results.
  assign express_start = eligible & i_offer_first & i_queue_idle_nxt & queue_dry_nxt &
      i_queue_solvent_nxt & express_credit;
  assign start_open = express_start & (express_room | {NUM_QUEUES{i_tenant_round_end}});
  assign express_chunk = eligible & ~i_offer_first & express_job_kept;
  assign express_more = express_chunk & i_queue_afloat_nxt;
  assign express_stop = express_chunk & ~i_queue_afloat_nxt;

  // A job that finds its queue two chunks in debt is over, so it never
  // resumes after the queue's debt is dropped.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_queue_clear[q] || i_queue_discard[q]) begin
        express_job_kept[q] = 1'b0;
      end else if (i_queue_grant && i_grant_queue[q]) begin
        express_job_kept[q] = i_grant_express;
      end else begin
        express_job_kept[q] = express_job_r[q];
      end
    end
  end

  // A job also ends when its queue runs out of work, because the queue's
  // debt may be dropped then and the job would go on without it.
  assign express_job_nxt = express_job_kept & ~express_stop & i_queue_backlog_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_dry_r    <= '1;
      express_job_r  <= '0;
      refill_bytes_r <= '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        express_bytes_r[t] <= '0;
      end
    end else begin
      queue_dry_r     <= queue_dry_nxt;
      express_job_r   <= express_job_nxt;
      refill_bytes_r  <= refill_bytes_nxt;
      express_bytes_r <= express_bytes_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
      credit_r <= '0;
      fresh_r <= '0;
      express_r <= '0;
      express_more_r <= '0;
      room_wait_r <= '0;
      inline_eligible_r <= 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_tenant_r[q] <= '0;
      end
    end else begin
      eligible_r <= eligible;
      credit_r <= eligible & i_queue_had_nxt & i_queue_positive_nxt;
      fresh_r <= eligible & ~i_queue_had_nxt;
      express_r <= start_open | express_more;
      express_more_r <= express_more;
      room_wait_r <= room_wait;
      inline_eligible_r <= inline_eligible;
      queue_tenant_r <= i_queue_tenant;
    end
  end

  assign o_queue_tenant = queue_tenant_r;
  assign o_eligible = eligible_r;
  assign o_credit = credit_r;
  assign o_fresh = fresh_r;
  assign o_express = express_r;
  assign o_express_more = express_more_r;
  assign o_room_wait = room_wait_r;
  assign o_inline_eligible = inline_eligible_r;

`ifndef SYNTHESIS
  logic [TENANT_W-1:0] grant_tenant_index;

  always_comb begin
    grant_tenant_index = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      grant_tenant_index |= TENANT_W'(t) & {TENANT_W{i_grant_tenant[t]}};
    end
  end

  // express starts of the select and of the commit
  queue_vec_t start_r;
  queue_vec_t start_pick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r      <= '0;
      start_pick_r <= '0;
    end else begin
      start_r      <= start_open;
      start_pick_r <= start_r;
    end
  end

  a_express_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_queue_grant && i_grant_express && (start_pick_r & i_grant_queue) != '0 |->
      32'(express_bytes_r[grant_tenant_index]) <= CHUNK_MAX_BYTES);
  a_request_classes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (credit_r & fresh_r) == '0 && ((credit_r | fresh_r | express_r) & ~eligible_r) == '0 &&
      (express_more_r & ~express_r) == '0);
  a_refill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(refill_bytes_r) < EXPRESS_REFILL_BYTES + CHUNK_MAX_BYTES);
  a_room_wait_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (room_wait_r & eligible_r) == '0);

  // at most two chunks of express grants per tenant and budget period
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_check
    a_express_spent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(express_bytes_r[t]) <= 2 * CHUNK_MAX_BYTES);
  end
`endif

endmodule
