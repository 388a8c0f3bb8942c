module vb_mode_dispatch
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS    = 64,
    parameter  int unsigned CACHE_ENTRIES  = 16,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic       [   NUM_TENANTS-1:0][CAP_PIPE_W-1:0] i_tenant_cap_pipe_slots,
    input  logic       [   NUM_STREAMS-1:0]                 i_discard,
    input  logic       [ CACHE_ENTRIES-1:0]                 i_entry_ready,
    input  logic       [ CACHE_ENTRIES-1:0]                 i_entry_refused,
    // head chunks
    input  head_load_t                                      i_load_new,
    input  head_load_t                                      i_load_next,
    input  logic       [   NUM_STREAMS-1:0]                 i_head_landed,
    input  status_e                                         i_head_status          [NUM_STREAMS],
    output logic                                            o_pop_valid,
    output logic       [STREAM_INDEX_W-1:0]                 o_pop_stream,
    // output slot claims
    input  logic                                            i_out_avail,
    input  logic                                            i_out_unreserved,
    input  logic       [   NUM_TENANTS-1:0]                 i_tenant_write_wait,
    input  logic                                            i_out_spare,
    input  logic       [   NUM_TENANTS-1:0]                 i_tenant_out_many,
    input  out_t                                            i_out_slot,
    output logic                                            o_out_claim,
    output logic                                            o_claim_express,
    output tenant_t                                         o_claim_tenant,
    output logic                                            o_own_claim,
    output out_t                                            o_own_slot,
    // pipe exits
    input  logic                                            i_exit_valid,
    input  tenant_t                                         i_exit_tenant,
    // xts unit tweaks
    output logic                                            o_tw_req_valid,
    input  logic                                            i_tw_req_ready,
    output logic       [STREAM_INDEX_W-1:0]                 o_tw_req_stream,
    output logic                                            o_tw_req_first,
    output land_t                                           o_tw_req_land,
    output tenant_t                                         o_tw_req_tenant,
    input  logic                                            i_tw_done_valid,
    input  logic       [STREAM_INDEX_W-1:0]                 i_tw_done_stream,
    input  logic                                            i_tw_none_valid,
    input  logic       [STREAM_INDEX_W-1:0]                 i_tw_none_stream,
    input  logic                                            i_tw_fail_valid,
    input  logic       [STREAM_INDEX_W-1:0]                 i_tw_fail_stream,
    // issue, one cycle after the pick
    output issue_t                                          o_issue,
    output logic       [   NUM_TENANTS-1:0]                 o_tenant_busy
);

  // A block issued in cycle t enters the pipe in cycle t+4 and returns in
  // t+38. The next block of a cbc encryption stream may be issued in t+35,
  // because its data stage in t+38 takes the returning block straight from
  // the pipe. The tag issues of a gcm job wait as long after its length
  // block, which leaves the tag in the tag stage long before they arrive.
  // An issue needs its request two cycles before, so the wheel releases a
  // waiting stream that much earlier.
  localparam int unsigned PICK_TO_PIPE = 4;
  localparam int unsigned PICK_TO_DATA = 3;
  localparam int unsigned REQUEST_LEAD = 2;
  localparam int unsigned FEEDBACK_WAIT = SM4_PIPE_LATENCY + PICK_TO_PIPE - PICK_TO_DATA - 1;
  localparam int unsigned WHEEL_LEN = FEEDBACK_WAIT - REQUEST_LEAD;
  localparam int unsigned UNIT_POS_W = 8;
  localparam int unsigned STEAL_WAIT_W = 4;

  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;
  typedef logic [UNIT_POS_W-1:0] unit_pos_t;
  typedef logic [STEAL_WAIT_W-1:0] steal_wait_t;

  // per-stream state
  plan_t                                 plan_r            [NUM_STREAMS];
  plan_t                                 plan_nxt          [NUM_STREAMS];
  issue_index_t                          index_r           [NUM_STREAMS];
  issue_index_t                          index_nxt         [NUM_STREAMS];
  out_t                                  out_r             [NUM_STREAMS];
  out_t                                  out_nxt           [NUM_STREAMS];
  mode_e                                 mode_r            [NUM_STREAMS];
  mode_e                                 mode_nxt          [NUM_STREAMS];
  status_e                               status_r          [NUM_STREAMS];
  status_e                               status_nxt        [NUM_STREAMS];
  byte_count_t                           carry_r           [NUM_STREAMS];
  byte_count_t                           carry_nxt         [NUM_STREAMS];
  logic          [      NUM_STREAMS-1:0] loaded_r;
  logic          [      NUM_STREAMS-1:0] loaded_nxt;
  logic          [      NUM_STREAMS-1:0] claimed_r;
  logic          [      NUM_STREAMS-1:0] claimed_nxt;
  logic          [      NUM_STREAMS-1:0] waiting_r;
  logic          [      NUM_STREAMS-1:0] waiting_nxt;
  logic          [      NUM_STREAMS-1:0] bad_r;
  logic          [      NUM_STREAMS-1:0] bad_nxt;
  logic          [      NUM_STREAMS-1:0] fresh_r;
  logic          [      NUM_STREAMS-1:0] fresh_nxt;
  logic          [      NUM_STREAMS-1:0] decrypt_r;
  logic          [      NUM_STREAMS-1:0] decrypt_nxt;
  logic          [      NUM_STREAMS-1:0] split_r;
  logic          [      NUM_STREAMS-1:0] split_nxt;
  logic          [      NUM_STREAMS-1:0] express_r;
  logic          [      NUM_STREAMS-1:0] express_nxt;

  // xts unit position, unit tweaks and blocks that may be stolen from
  du_size_e                              du_r              [NUM_STREAMS];
  du_size_e                              du_nxt            [NUM_STREAMS];
  unit_pos_t                             unit_pos_r        [NUM_STREAMS];
  unit_pos_t                             unit_pos_nxt      [NUM_STREAMS];
  steal_wait_t                           steal_wait_r      [NUM_STREAMS];
  steal_wait_t                           steal_wait_nxt    [NUM_STREAMS];
  logic          [      NUM_STREAMS-1:0] tw_have_r;
  logic          [      NUM_STREAMS-1:0] tw_have_nxt;
  logic          [      NUM_STREAMS-1:0] tw_pend_r;
  logic          [      NUM_STREAMS-1:0] tw_pend_nxt;
  logic          [      NUM_STREAMS-1:0] tw_first_r;
  logic          [      NUM_STREAMS-1:0] tw_first_nxt;
  logic          [      NUM_STREAMS-1:0] tw_drop_r;
  logic          [      NUM_STREAMS-1:0] tw_drop_nxt;
  logic          [      NUM_STREAMS-1:0] tw_none_r;
  logic          [      NUM_STREAMS-1:0] tw_none_nxt;
  logic          [      NUM_STREAMS-1:0] tw_fail_r;
  logic          [      NUM_STREAMS-1:0] tw_fail_nxt;

  // tenant pipeline slots
  logic          [      NUM_TENANTS-1:0] cap_ok;
  logic                                  slot_take;

  // inputs of the pick, registered
  logic          [MAX_CACHE_ENTRIES-1:0] entry_ready_r;
  logic          [MAX_CACHE_ENTRIES-1:0] entry_refused_r;
  logic          [      NUM_STREAMS-1:0] discard_r;

  // cbc encryption blocks on their way through the pipe
  logic                                  wheel_write;
  logic                                  wheel_steal;
  logic                                  wheel_done_valid;
  logic                                  wheel_done_steal;
  stream_index_t                         wheel_done_stream;

  // stream requests
  logic          [      NUM_STREAMS-1:0] key_fail;
  logic          [      NUM_STREAMS-1:0] skip_now;
  logic          [      NUM_STREAMS-1:0] key_ok;
  logic          [      NUM_STREAMS-1:0] unit_start_next;
  logic          [      NUM_STREAMS-1:0] flush_next;
  logic          [      NUM_STREAMS-1:0] xts_hold;
  logic          [      NUM_STREAMS-1:0] tw_want;
  // requests use the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [      NUM_STREAMS-1:0] tw_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  stream_index_t                         tw_grant_index;
  logic                                  tw_grant_valid;
  logic                                  tw_pick;
  logic                                  tw_req_valid_r;
  stream_index_t                         tw_req_stream_r;
  logic                                  tw_req_first_r;
  land_t                                 tw_req_land_r;
  tenant_t                               tw_req_tenant_r;
  logic                                  tw_accept;
  logic          [      NUM_STREAMS-1:0] issue_req;
  logic          [      NUM_STREAMS-1:0] claim_req;
  logic          [      NUM_STREAMS-1:0] claim_req_r;
  logic          [      NUM_STREAMS-1:0] claim_first_r;
  logic                                  claim_any_first_r;
  logic          [      NUM_STREAMS-1:0] express_ask_r;
  logic                                  express_any_r;
  logic                                  claim_avail;
  logic          [      NUM_STREAMS-1:0] claim_ask;
  logic          [      NUM_STREAMS-1:0] own_out;
  logic          [      NUM_STREAMS-1:0] own_claim;
  logic          [      NUM_STREAMS-1:0] pick_grant;
  stream_index_t                         pick_grant_index;
  logic          [      NUM_STREAMS-1:0] issue_grant;
  stream_index_t                         issue_grant_index;
  logic                                  issue_valid;
  logic          [      NUM_STREAMS-1:0] claim_grant;
  // claims use the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  stream_index_t                         claim_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  claim_valid;

  // issue of the picked stream
  tenant_t                               pick_tenant;
  logic                                  pop;
  logic                                  block_wait;
  // the final partial block is checked by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  steal_final;
  /* verilator lint_on UNUSEDSIGNAL */
  issue_index_t                          index_next;
  logic                                  unit_step;
  unit_pos_t                             unit_pos_next;
  logic                                  bad_next;
  status_e                               status_next;
  logic                                  fresh_next;
  byte_count_t                           carry_next;
  issue_t                                issue_nxt;
  issue_t                                issue_r;

  // head loads
  plan_t                                 plan_new;
  plan_t                                 plan_next;

  // requests
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      key_fail[s] = tw_fail_r[s] || entry_refused_r[plan_r[s].entry];
      skip_now[s] = plan_r[s].unsupported || (i_head_status[s] != ST_OK) || discard_r[s] ||
          (bad_r[s] && !plan_r[s].first) || key_fail[s];
      key_ok[s] = entry_ready_r[plan_r[s].entry] || skip_now[s];
    end
  end

  // A chunk of a tenant that the write engine holds would sit in its output
  // slot until the tenant's slow responses return, so it waits in its landing
  // slot instead and leaves the output slots to tenants whose writes flow. A
  // chunk that writes nothing or brings its own slot is not held. A tenant
  // that holds OUT_TENANT_SLOTS of the pipe's output slots claims only while
  // more than OUT_SPARE_SLOTS are free, unless the chunk is express.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      issue_req[s] = loaded_r[s] && claimed_r[s] && !waiting_r[s] && cap_ok[plan_r[s].tenant] &&
          key_ok[s] && !xts_hold[s];
      claim_req[s] = loaded_r[s] && !claimed_r[s] && i_head_landed[s] && key_ok[s] &&
          (skip_now[s] || own_out[s] || (!i_tenant_write_wait[plan_r[s].tenant] &&
          (express_r[s] || i_out_spare || !i_tenant_out_many[plan_r[s].tenant])));
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      own_out[s] = plan_r[s].own_out;
    end
  end

  // A chunk that brings its own output slot takes it once it could claim one.
  assign own_claim = claim_req & own_out;

  always_comb begin
    o_own_slot = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      o_own_slot |= plan_r[s].out_slot & {OUT_W{own_claim[s]}};
    end
  end

  assign o_own_claim = |own_claim;

  // An xts block that starts a unit waits for the unit tweak, and the final
  // partial block waits until every block that may have been the stolen one
  // is back. The first chunk of a job is held until the tweak request has read
  // its seed, because the seed sits under its landing slot.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      unit_start_next[s] = (index_r[s] < plan_r[s].blocks) && (unit_pos_r[s] == '0) &&
          ((du_r[s] != DU_WHOLE) || fresh_r[s] || (plan_r[s].first && (index_r[s] == '0)));
      flush_next[s] = plan_r[s].steal && (index_r[s] == plan_r[s].blocks);
      xts_hold[s] = (mode_r[s] == MODE_XTS) && (
          (tw_first_r[s] && (tw_pend_r[s] || !skip_now[s])) ||
          (!skip_now[s] && unit_start_next[s] && !tw_have_r[s]) ||
          (!skip_now[s] && flush_next[s] && (steal_wait_r[s] != '0)));
      tw_want[s] = loaded_r[s] && (mode_r[s] == MODE_XTS) && !skip_now[s] && !tw_have_r[s] &&
          !tw_pend_r[s] && !tw_none_r[s];
    end
  end

  // unit tweak requests, one held at a time
  vb_rr_arb #(
      .N(NUM_STREAMS)
  ) u_tweak_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (tw_want),
      .i_advance    (!tw_req_valid_r),
      .o_grant      (tw_grant),
      .o_grant_index(tw_grant_index),
      .o_valid      (tw_grant_valid)
  );

  assign tw_pick   = tw_grant_valid && !tw_req_valid_r;
  assign tw_accept = tw_req_valid_r && i_tw_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tw_req_valid_r  <= 1'b0;
      tw_req_stream_r <= '0;
      tw_req_first_r  <= 1'b0;
      tw_req_land_r   <= '0;
      tw_req_tenant_r <= '0;
    end else if (tw_pick) begin
      tw_req_valid_r  <= 1'b1;
      tw_req_stream_r <= tw_grant_index;
      tw_req_first_r  <= tw_first_r[tw_grant_index];
      tw_req_land_r   <= plan_r[tw_grant_index].land;
      tw_req_tenant_r <= plan_r[tw_grant_index].tenant;
    end else if (tw_accept) begin
      tw_req_valid_r <= 1'b0;
    end
  end

  assign o_tw_req_valid = tw_req_valid_r;
  assign o_tw_req_stream = tw_req_stream_r;
  assign o_tw_req_first = tw_req_first_r;
  assign o_tw_req_land = tw_req_land_r;
  assign o_tw_req_tenant = tw_req_tenant_r;

  // A claim request is a cycle old, so a stream that claimed since is masked.
  // A discarded chunk writes nothing and hands its slot back soon, so the
  // streams of an aborted queue or a tenant under reset claim first and do
  // not wait for slots that other tenants hold for their writes. Express
  // chunks claim next and may take the slots kept for them, normal chunks
  // claim only while more than those are free.
  assign claim_ask = (claim_any_first_r ? claim_first_r :
      express_any_r ? express_ask_r : claim_req_r) & loaded_r & ~claimed_r & ~own_out;
  assign claim_avail = (claim_any_first_r || express_any_r) ? i_out_avail : i_out_unreserved;

  // The pick works on requests two cycles old, so a grant issues only when
  // its stream still requests in the issue cycle. The state updates below
  // are gated the same way, so a request bit set before the stream's own
  // issue, pop, wait or cap cannot issue a second time.
  vb_mode_dispatch_pick #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (issue_req),
      .i_express    (express_r),
      .i_issued     (issue_valid),
      .o_grant      (pick_grant),
      .o_grant_index(pick_grant_index)
  );

  assign issue_grant = pick_grant & issue_req;
  assign issue_grant_index = pick_grant_index;
  assign issue_valid = issue_grant != '0;

  vb_rr_arb #(
      .N(NUM_STREAMS)
  ) u_claim_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (claim_ask),
      .i_advance    (claim_avail),
      .o_grant      (claim_grant),
      .o_grant_index(claim_grant_index),
      .o_valid      (claim_valid)
  );

  assign o_out_claim = claim_avail && claim_valid;
  assign o_claim_express = (claim_grant & express_r) != '0;

  assign o_claim_tenant = plan_r[claim_grant_index].tenant;

  vb_mode_dispatch_issue #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (issue_valid),
      .i_grant        (pick_grant),
      .i_grant_index  (pick_grant_index),
      .i_plan         (plan_r),
      .i_index        (index_r),
      .i_out          (out_r),
      .i_mode         (mode_r),
      .i_decrypt      (decrypt_r),
      .i_bad          (bad_r),
      .i_status       (status_r),
      .i_fresh        (fresh_r),
      .i_land_status  (i_head_status),
      .i_discard      (discard_r),
      .i_key_fail     (key_fail),
      .i_du           (du_r),
      .i_unit_pos     (unit_pos_r),
      .o_issue        (issue_nxt),
      .o_tenant       (pick_tenant),
      .o_pop          (pop),
      .o_block_wait   (block_wait),
      .o_wheel_steal  (wheel_steal),
      .o_steal_final  (steal_final),
      .o_index_next   (index_next),
      .o_unit_step    (unit_step),
      .o_unit_pos_next(unit_pos_next),
      .o_bad_next     (bad_next),
      .o_status_next  (status_next),
      .o_fresh_next   (fresh_next),
      .o_carry_next   (carry_next)
  );

  assign o_pop_valid  = issue_valid && pop;
  assign o_pop_stream = issue_grant_index;

  assign wheel_write  = issue_valid && (block_wait || wheel_steal);

  vb_mode_dispatch_wheel #(
      .NUM_STREAMS(NUM_STREAMS),
      .LENGTH     (WHEEL_LEN)
  ) u_wheel (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (wheel_write),
      .i_steal      (wheel_steal),
      .i_stream     (issue_grant_index),
      .o_done_valid (wheel_done_valid),
      .o_done_steal (wheel_done_steal),
      .o_done_stream(wheel_done_stream)
  );

  // registered inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_ready_r <= '0;
      entry_refused_r <= '0;
      discard_r <= '0;
      claim_req_r <= '0;
      claim_first_r <= '0;
      claim_any_first_r <= 1'b0;
      express_ask_r <= '0;
      express_any_r <= 1'b0;
    end else begin
      entry_ready_r <= MAX_CACHE_ENTRIES'(i_entry_ready);
      entry_refused_r <= MAX_CACHE_ENTRIES'(i_entry_refused);
      discard_r <= i_discard;
      claim_req_r <= claim_req;
      claim_first_r <= claim_req & discard_r;
      claim_any_first_r <= (claim_req & discard_r) != '0;
      express_ask_r <= claim_req & express_r;
      express_any_r <= (claim_req & express_r) != '0;
    end
  end

  // plans of new heads
  assign plan_new = plan_chunk(
      i_load_new.land,
      i_load_new.info,
      mode_r[stream_index_t'(i_load_new.stream)],
      split_r[stream_index_t'(i_load_new.stream)],
      carry_r[stream_index_t'(i_load_new.stream)]
  );
  assign plan_next = plan_chunk(
      i_load_next.land,
      i_load_next.info,
      mode_r[stream_index_t'(i_load_next.stream)],
      split_r[stream_index_t'(i_load_next.stream)],
      carry_r[stream_index_t'(i_load_next.stream)]
  );

  // per-stream state updates
  always_comb begin
    plan_nxt = plan_r;
    index_nxt = index_r;
    out_nxt = out_r;
    mode_nxt = mode_r;
    status_nxt = status_r;
    carry_nxt = carry_r;
    loaded_nxt = loaded_r;
    claimed_nxt = claimed_r;
    waiting_nxt = waiting_r;
    bad_nxt = bad_r;
    fresh_nxt = fresh_r;
    decrypt_nxt = decrypt_r;
    split_nxt = split_r;
    express_nxt = express_r;
    du_nxt = du_r;
    unit_pos_nxt = unit_pos_r;
    steal_wait_nxt = steal_wait_r;
    tw_have_nxt = tw_have_r;
    tw_pend_nxt = tw_pend_r;
    tw_first_nxt = tw_first_r;
    tw_drop_nxt = tw_drop_r;
    tw_none_nxt = tw_none_r;
    tw_fail_nxt = tw_fail_r;

    if (wheel_done_valid) begin
      if (wheel_done_steal) begin
        steal_wait_nxt[wheel_done_stream] = steal_wait_r[wheel_done_stream] - 1'b1;
      end else begin
        waiting_nxt[wheel_done_stream] = 1'b0;
      end
    end

    // unit tweaks, a result for a job that has ended is dropped
    if (i_tw_done_valid) begin
      tw_pend_nxt[i_tw_done_stream] = 1'b0;
      tw_drop_nxt[i_tw_done_stream] = 1'b0;
      tw_have_nxt[i_tw_done_stream] = !tw_drop_r[i_tw_done_stream];
    end
    if (i_tw_none_valid) begin
      tw_pend_nxt[i_tw_none_stream] = 1'b0;
      tw_drop_nxt[i_tw_none_stream] = 1'b0;
      tw_none_nxt[i_tw_none_stream] = !tw_drop_r[i_tw_none_stream];
    end
    if (i_tw_fail_valid) begin
      tw_pend_nxt[i_tw_fail_stream] = 1'b0;
      tw_drop_nxt[i_tw_fail_stream] = 1'b0;
      tw_fail_nxt[i_tw_fail_stream] = !tw_drop_r[i_tw_fail_stream];
    end
    if (tw_pick) begin
      tw_pend_nxt[tw_grant_index] = 1'b1;
    end
    if (tw_accept && tw_req_first_r) begin
      tw_first_nxt[tw_req_stream_r] = 1'b0;
    end

    for (int s = 0; s < NUM_STREAMS; s++) begin
      // claim
      if (o_out_claim && claim_grant[s]) begin
        claimed_nxt[s] = 1'b1;
        out_nxt[s] = i_out_slot;
      end
      if (own_claim[s]) begin
        claimed_nxt[s] = 1'b1;
        out_nxt[s] = plan_r[s].out_slot;
      end

      // issue
      if (issue_grant[s]) begin
        index_nxt[s]   = index_next;
        waiting_nxt[s] = block_wait;
        if (wheel_steal) begin
          steal_wait_nxt[s] = steal_wait_nxt[s] + 1'b1;
        end
        if (unit_step) begin
          unit_pos_nxt[s] = unit_pos_next;
        end
        if (issue_nxt.tweak_load) begin
          tw_have_nxt[s] = 1'b0;
        end
        bad_nxt[s] = bad_next;
        status_nxt[s] = status_next;
        fresh_nxt[s] = fresh_next;
        if (pop) begin
          loaded_nxt[s]  = 1'b0;
          claimed_nxt[s] = 1'b0;
          carry_nxt[s]   = carry_next;
        end
      end

      // head loads
      if (i_load_new.valid && (i_load_new.stream == stream_t'(s))) begin
        plan_nxt[s] = plan_new;
        express_nxt[s] = i_load_new.info.express;
        index_nxt[s] = '0;
        loaded_nxt[s] = 1'b1;
        claimed_nxt[s] = 1'b0;
        if (i_load_new.info.first) begin
          mode_nxt[s] = i_load_new.info.mode;
          decrypt_nxt[s] = i_load_new.info.decrypt;
          split_nxt[s] = i_load_new.info.split;
          du_nxt[s] = i_load_new.info.du_size;
          unit_pos_nxt[s] = '0;
          tw_have_nxt[s] = 1'b0;
          tw_none_nxt[s] = 1'b0;
          tw_fail_nxt[s] = 1'b0;
          tw_first_nxt[s] = i_load_new.info.mode == MODE_XTS;
          tw_drop_nxt[s] = tw_pend_nxt[s];
        end
      end
      if (i_load_next.valid && (i_load_next.stream == stream_t'(s))) begin
        plan_nxt[s] = plan_next;
        express_nxt[s] = i_load_next.info.express;
        index_nxt[s] = '0;
        loaded_nxt[s] = 1'b1;
        claimed_nxt[s] = 1'b0;
        if (i_load_next.info.first) begin
          mode_nxt[s] = i_load_next.info.mode;
          decrypt_nxt[s] = i_load_next.info.decrypt;
          split_nxt[s] = i_load_next.info.split;
          du_nxt[s] = i_load_next.info.du_size;
          unit_pos_nxt[s] = '0;
          tw_have_nxt[s] = 1'b0;
          tw_none_nxt[s] = 1'b0;
          tw_fail_nxt[s] = 1'b0;
          tw_first_nxt[s] = i_load_next.info.mode == MODE_XTS;
          tw_drop_nxt[s] = tw_pend_nxt[s];
        end
      end
    end
  end

  // tenant pipeline slots
  assign slot_take = issue_valid && issue_nxt.slot_valid;

  vb_mode_dispatch_slots u_slots (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_tenant_cap_pipe_slots(i_tenant_cap_pipe_slots),
      .i_take_valid           (slot_take),
      .i_take_tenant          (pick_tenant),
      .i_exit_valid           (i_exit_valid),
      .i_exit_tenant          (i_exit_tenant),
      .i_tw_req_valid         (tw_req_valid_r),
      .i_tw_req_tenant        (tw_req_tenant_r),
      .o_cap_ok               (cap_ok),
      .o_tenant_busy          (o_tenant_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
      claimed_r <= '0;
      waiting_r <= '0;
      bad_r <= '0;
      fresh_r <= '0;
      decrypt_r <= '0;
      split_r <= '0;
      express_r <= '0;
      issue_r <= '0;
      tw_have_r <= '0;
      tw_pend_r <= '0;
      tw_first_r <= '0;
      tw_drop_r <= '0;
      tw_none_r <= '0;
      tw_fail_r <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        plan_r[s] <= '0;
        index_r[s] <= '0;
        out_r[s] <= '0;
        mode_r[s] <= MODE_ECB;
        status_r[s] <= ST_OK;
        carry_r[s] <= '0;
        du_r[s] <= DU_WHOLE;
        unit_pos_r[s] <= '0;
        steal_wait_r[s] <= '0;
      end
    end else begin
      plan_r <= plan_nxt;
      index_r <= index_nxt;
      out_r <= out_nxt;
      mode_r <= mode_nxt;
      status_r <= status_nxt;
      carry_r <= carry_nxt;
      loaded_r <= loaded_nxt;
      claimed_r <= claimed_nxt;
      waiting_r <= waiting_nxt;
      bad_r <= bad_nxt;
      fresh_r <= fresh_nxt;
      decrypt_r <= decrypt_nxt;
      split_r <= split_nxt;
      express_r <= express_nxt;
      du_r <= du_nxt;
      unit_pos_r <= unit_pos_nxt;
      steal_wait_r <= steal_wait_nxt;
      tw_have_r <= tw_have_nxt;
      tw_pend_r <= tw_pend_nxt;
      tw_first_r <= tw_first_nxt;
      tw_drop_r <= tw_drop_nxt;
      tw_none_r <= tw_none_nxt;
      tw_fail_r <= tw_fail_nxt;
      issue_r <= issue_nxt;
    end
  end

  assign o_issue = issue_r;

`ifndef SYNTHESIS
  a_one_own_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(own_claim));
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(issue_grant));
  a_one_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(claim_grant));
  a_claim_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_claim |-> i_out_avail);
  a_discard_claims_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_any_first_r |-> (claim_grant & ~claim_first_r) == '0);
  a_express_claims_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      express_any_r && !claim_any_first_r |-> (claim_grant & ~express_r) == '0);
  a_normal_claim_leaves_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_claim && !o_claim_express && !claim_any_first_r |-> i_out_unreserved);
  a_unreserved_within :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_unreserved |-> i_out_avail);
  a_issue_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> issue_req[issue_grant_index]);
  a_issue_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> pick_grant[issue_grant_index]);
  a_load_idle_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_new.valid |-> !loaded_r[stream_index_t'(i_load_new.stream)]);
  a_load_next_idle_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_next.valid |-> !loaded_r[stream_index_t'(i_load_next.stream)]);
  a_wheel_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wheel_write |-> !waiting_r[issue_grant_index]);
  a_tweak_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tw_req_valid && !i_tw_req_ready |=> o_tw_req_valid && $stable(
      o_tw_req_stream
  ));
  a_tweak_result_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tw_done_valid |-> tw_pend_r[i_tw_done_stream]);
  a_tweak_none_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tw_none_valid |-> tw_pend_r[i_tw_none_stream]);
  a_tweak_results_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tw_done_valid && i_tw_none_valid |-> i_tw_done_stream != i_tw_none_stream);
  a_fail_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tw_fail_valid |-> tw_pend_r[i_tw_fail_stream]);
  a_fail_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tw_fail_valid |-> !i_tw_none_valid &&
      !(i_tw_done_valid && (i_tw_done_stream == i_tw_fail_stream)));
  a_unit_tweak_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue_nxt.tweak_load |-> tw_have_r[issue_grant_index]);
  a_steal_after_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && steal_final |->
      steal_wait_r[issue_grant_index] == '0);
  a_steal_wait_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && wheel_steal |-> steal_wait_r[issue_grant_index] != '1);

  // A grant whose stream stopped requesting since its request was registered
  // must be seen to be dropped.
  c_stale_grant_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (pick_grant != '0) && !issue_req[pick_grant_index]);

  // Spacing of a waiting stream, counted apart from the wheel: after a block
  // that waits for its result the stream issues nothing for FEEDBACK_WAIT
  // cycles, and the final partial block of an xts job comes as long after
  // the last block that may be stolen from.
  typedef logic [$clog2(FEEDBACK_WAIT + 1)-1:0] wait_count_t;
  wait_count_t wait_left_r [NUM_STREAMS];
  wait_count_t steal_left_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        wait_left_r[s]  <= '0;
        steal_left_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (issue_grant[s] && block_wait) begin
          wait_left_r[s] <= wait_count_t'(FEEDBACK_WAIT);
        end else if (wait_left_r[s] != '0) begin
          wait_left_r[s] <= wait_left_r[s] - 1'b1;
        end
        if (issue_grant[s] && wheel_steal) begin
          steal_left_r[s] <= wait_count_t'(FEEDBACK_WAIT);
        end else if (steal_left_r[s] != '0) begin
          steal_left_r[s] <= steal_left_r[s] - 1'b1;
        end
      end
    end
  end

  // service bound: every stream of its class ahead of a requesting stream
  // issues once or is dropped, which it can be twice before its request
  // falls. A normal stream does not count the cycles the express class takes.
  localparam int unsigned SERVICE_BOUND = 4 * NUM_STREAMS + 16;
  int unsigned unserved_r[NUM_STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        unserved_r[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!issue_req[s] || issue_grant[s]) begin
          unserved_r[s] <= 0;
        end else if (express_r[s] || !u_pick.express_pick_r) begin
          unserved_r[s] <= unserved_r[s] + 1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_service_checks
    a_service_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) unserved_r[s] < SERVICE_BOUND);
  end

  a_wait_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> wait_left_r[issue_grant_index] == '0);
  a_steal_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && steal_final |-> steal_left_r[issue_grant_index] == '0);
`endif

endmodule
