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
    input  out_t                                            i_out_slot,
    output logic                                            o_out_claim,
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

  // A block picked in cycle t enters the pipe in cycle t+4 and returns in
  // t+38. The next block of a cbc encryption stream may be picked in t+35,
  // because its data stage in t+38 takes the returning block straight from
  // the pipe. The tag issues of a gcm job wait as long after its length
  // block, which leaves the tag in the tag stage long before they arrive.
  localparam int unsigned PICK_TO_PIPE = 4;
  localparam int unsigned PICK_TO_DATA = 3;
  localparam int unsigned FEEDBACK_WAIT = SM4_PIPE_LATENCY + PICK_TO_PIPE - PICK_TO_DATA - 1;
  localparam int unsigned WHEEL_W = $clog2(FEEDBACK_WAIT);
  localparam int unsigned UNIT_POS_W = 8;
  localparam int unsigned STEAL_WAIT_W = 4;

  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;
  typedef logic [CAP_PIPE_W-1:0] slot_count_t;
  typedef logic [WHEEL_W-1:0] wheel_index_t;
  typedef logic [UNIT_POS_W-1:0] unit_pos_t;
  typedef logic [STEAL_WAIT_W-1:0] steal_wait_t;

  // what the pick needs of one stream
  typedef struct packed {
    plan_t        plan;
    issue_index_t index;
    out_t         out_slot;
    mode_e        mode;
    logic         decrypt;
    logic         bad;
    status_e      status;
    logic         fresh;
    status_e      land_status;
    logic         discard;
    logic         key_fail;
    du_size_e     du_size;
    unit_pos_t    unit_pos;
  } pick_t;

  // per-stream state
  plan_t                                 plan_r            [  NUM_STREAMS];
  plan_t                                 plan_nxt          [  NUM_STREAMS];
  issue_index_t                          index_r           [  NUM_STREAMS];
  issue_index_t                          index_nxt         [  NUM_STREAMS];
  out_t                                  out_r             [  NUM_STREAMS];
  out_t                                  out_nxt           [  NUM_STREAMS];
  mode_e                                 mode_r            [  NUM_STREAMS];
  mode_e                                 mode_nxt          [  NUM_STREAMS];
  status_e                               status_r          [  NUM_STREAMS];
  status_e                               status_nxt        [  NUM_STREAMS];
  byte_count_t                           carry_r           [  NUM_STREAMS];
  byte_count_t                           carry_nxt         [  NUM_STREAMS];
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

  // xts unit position, unit tweaks and blocks that may be stolen from
  du_size_e                              du_r              [  NUM_STREAMS];
  du_size_e                              du_nxt            [  NUM_STREAMS];
  unit_pos_t                             unit_pos_r        [  NUM_STREAMS];
  unit_pos_t                             unit_pos_nxt      [  NUM_STREAMS];
  steal_wait_t                           steal_wait_r      [  NUM_STREAMS];
  steal_wait_t                           steal_wait_nxt    [  NUM_STREAMS];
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
  slot_count_t                           slots_r           [  NUM_TENANTS];
  slot_count_t                           slots_nxt         [  NUM_TENANTS];
  logic          [      NUM_TENANTS-1:0] slot_taken;
  logic          [      NUM_TENANTS-1:0] slot_freed;
  logic          [      NUM_TENANTS-1:0] room_same;
  logic          [      NUM_TENANTS-1:0] room_taken;
  logic          [      NUM_TENANTS-1:0] room_freed;
  logic          [      NUM_TENANTS-1:0] cap_ok_nxt;
  logic          [      NUM_TENANTS-1:0] cap_ok_r;
  logic          [      NUM_TENANTS-1:0] cap_ok;

  // inputs of the pick, registered
  logic          [MAX_CACHE_ENTRIES-1:0] entry_ready_r;
  logic          [MAX_CACHE_ENTRIES-1:0] entry_refused_r;
  logic          [      NUM_STREAMS-1:0] discard_r;

  // cbc encryption blocks on their way through the pipe
  logic          [    FEEDBACK_WAIT-1:0] wheel_valid_r;
  logic          [    FEEDBACK_WAIT-1:0] wheel_steal_r;
  stream_index_t                         wheel_stream_r    [FEEDBACK_WAIT];
  wheel_index_t                          wheel_pointer_r;
  logic                                  wheel_write;
  logic                                  wheel_steal;
  logic                                  block_wait;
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
  logic          [      NUM_STREAMS-1:0] claim_ask;
  logic          [      NUM_STREAMS-1:0] own_out;
  logic          [      NUM_STREAMS-1:0] own_claim;
  logic          [      NUM_STREAMS-1:0] issue_grant;
  stream_index_t                         issue_grant_index;
  logic                                  issue_valid;
  logic          [      NUM_STREAMS-1:0] claim_grant;
  // claims use the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  stream_index_t                         claim_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  claim_valid;

  // pick
  pick_t                                 pick;
  // the output slot of the picked plan is taken from the stream state
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t                                 plan;
  /* verilator lint_on UNUSEDSIGNAL */
  issue_index_t                          index;
  issue_index_t                          step;
  logic                                  is_j0;
  logic                                  is_block;
  logic                                  at_extra;
  logic                                  at_seal;
  logic                                  at_tag;
  logic                                  sealing;
  logic                                  at_mark;
  logic                                  at_last;
  logic                                  job_first;
  logic                                  bad_before;
  status_e                               status_before;
  status_e                               chunk_status;
  logic                                  skip;
  logic                                  data;
  logic                                  fresh_before;
  logic                                  pop;
  logic                                  xts;
  logic                                  steal_head;
  logic                                  unit_start;
  logic                                  last_block;
  unit_pos_t                             unit_mask;
  issue_t                                issue_nxt;
  issue_t                                issue_r;

  // head loads
  plan_t                                 plan_new;
  plan_t                                 plan_next;

  // tenant caps, zero means no cap
  assign cap_ok = cap_ok_r;

  // requests
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      key_fail[s] = tw_fail_r[s] || entry_refused_r[plan_r[s].entry];
      skip_now[s] = plan_r[s].unsupported || (i_head_status[s] != ST_OK) || discard_r[s] ||
          (bad_r[s] && !plan_r[s].first) || key_fail[s];
      key_ok[s] = entry_ready_r[plan_r[s].entry] || skip_now[s];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      issue_req[s] = loaded_r[s] && claimed_r[s] && !waiting_r[s] && cap_ok[plan_r[s].tenant] &&
          key_ok[s] && !xts_hold[s];
      claim_req[s] = loaded_r[s] && !claimed_r[s] && i_head_landed[s] && key_ok[s];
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
  assign claim_ask = claim_req_r & loaded_r & ~claimed_r & ~own_out;

  vb_rr_arb #(
      .N(NUM_STREAMS)
  ) u_issue_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (issue_req),
      .i_advance    (1'b1),
      .o_grant      (issue_grant),
      .o_grant_index(issue_grant_index),
      .o_valid      (issue_valid)
  );

  vb_rr_arb #(
      .N(NUM_STREAMS)
  ) u_claim_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (claim_ask),
      .i_advance    (i_out_avail),
      .o_grant      (claim_grant),
      .o_grant_index(claim_grant_index),
      .o_valid      (claim_valid)
  );

  assign o_out_claim = i_out_avail && claim_valid;

  // picked stream, and-or select on the one-hot grant
  always_comb begin
    pick = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (issue_grant[s]) begin
        pick.plan = pick.plan | plan_r[s];
        pick.index = pick.index | index_r[s];
        pick.out_slot = pick.out_slot | out_r[s];
        pick.mode = mode_e'(pick.mode | mode_r[s]);
        pick.decrypt = pick.decrypt | decrypt_r[s];
        pick.bad = pick.bad | bad_r[s];
        pick.status = status_e'(pick.status | status_r[s]);
        pick.fresh = pick.fresh | fresh_r[s];
        pick.land_status = status_e'(pick.land_status | i_head_status[s]);
        pick.discard = pick.discard | discard_r[s];
        pick.key_fail = pick.key_fail | key_fail[s];
        pick.du_size = du_size_e'(pick.du_size | du_r[s]);
        pick.unit_pos = pick.unit_pos | unit_pos_r[s];
      end
    end
  end

  // issue of the picked stream, blocks counted from after the j0 issue
  always_comb begin
    plan = pick.plan;
    index = pick.index;
    step = index - issue_index_t'(plan.lead);
    is_j0 = plan.lead && (index == '0);
    is_block = step < plan.blocks;
    at_extra = plan.extra && (step == plan.blocks);
    at_seal = plan.seal && (index + 1'b1 == plan.tag_issue);
    at_tag = plan.finish && (index >= plan.tag_issue);
    at_mark = index == plan.mark_issue;
    at_last = index == plan.last_issue;
    job_first = plan.first && (index == '0);
    bad_before = !plan.first && pick.bad;
    status_before = plan.first ? ST_OK : pick.status;
    fresh_before = job_first || pick.fresh;
    xts = pick.mode == MODE_XTS;
    unit_start = xts && (pick.unit_pos == '0) && ((pick.du_size != DU_WHOLE) || fresh_before);
    last_block = step == plan.blocks - 1'b1;
    unique case (pick.du_size)
      DU_512:  unit_mask = unit_pos_t'(31);
      DU_4K:   unit_mask = unit_pos_t'(255);
      default: unit_mask = '0;
    endcase

    if (plan.unsupported) begin
      chunk_status = ST_BAD_DESCRIPTOR;
    end else if (pick.land_status != ST_OK) begin
      chunk_status = pick.land_status;
    end else if (pick.key_fail && !pick.discard && (status_before == ST_OK)) begin
      chunk_status = ST_KEY_ERROR;
    end else begin
      chunk_status = status_before;
    end

    // Once the end marker is out only the tail read is left, and it still runs.
    skip = (plan.unsupported || (pick.land_status != ST_OK) || pick.discard || bad_before ||
        pick.key_fail) && (index <= plan.mark_issue);
    data = !skip && (is_block || (at_extra && plan.flush));
    steal_head = !skip && plan.steal && (step == plan.blocks + 1'b1);
    pop = skip || at_last;

    // the tag issues of a gcm job wait behind its length block
    sealing = !skip && (at_seal || (data && (plan.block_kind == KIND_LEN)));

    issue_nxt = '0;
    issue_nxt.valid = issue_valid;
    issue_nxt.slot_valid = skip || is_j0 || data || at_mark || at_seal || at_tag;
    issue_nxt.read = !skip && (is_block || (at_extra && plan.extra_read));
    issue_nxt.stream = stream_t'(issue_grant_index);
    issue_nxt.land = plan.land;
    issue_nxt.offset = (step == '0) ? LAND_OFFSET_W'(plan.offset) :
        plan.base + {step[BYTE_COUNT_W-1:0], 4'h0};
    if (skip) begin
      issue_nxt.kind = KIND_MARK;
    end else if (data) begin
      issue_nxt.kind = plan.block_kind;
    end else if (steal_head) begin
      issue_nxt.kind = KIND_STEAL;
    end else if (is_j0) begin
      issue_nxt.kind = KIND_J0;
    end else if (at_seal) begin
      issue_nxt.kind = KIND_LEN;
    end else if (at_tag) begin
      issue_nxt.kind = KIND_TAG;
    end else begin
      issue_nxt.kind = KIND_MARK;
    end
    issue_nxt.mode = pick.mode;
    issue_nxt.decrypt = pick.decrypt && !(pick.mode inside {MODE_CTR, MODE_GCM});
    issue_nxt.tenant = plan.tenant;
    issue_nxt.entry = plan.entry;
    if (is_block) begin
      issue_nxt.bytes = block_bytes_t'(BLOCK_BYTES);
    end else if (at_tag) begin
      issue_nxt.bytes = block_bytes_t'(plan.tag_offset);
    end else begin
      issue_nxt.bytes = block_bytes_t'(plan.tail);
    end
    issue_nxt.out_slot = pick.out_slot;
    // the final partial block of an xts job takes the place of the stolen block
    if (at_tag) begin
      issue_nxt.out_block = plan.tag_block + out_block_t'(index != plan.tag_issue);
    end else if (is_j0) begin
      issue_nxt.out_block = '0;
    end else if (plan.steal && !is_block && (plan.blocks != '0)) begin
      issue_nxt.out_block = out_block_t'(step - 1'b1);
    end else begin
      issue_nxt.out_block = out_block_t'(step);
    end
    issue_nxt.chunk_first = plan.first;
    issue_nxt.chunk_last = skip || at_mark;
    issue_nxt.job_last = (skip || at_mark) && plan.last;
    issue_nxt.discard = skip;
    issue_nxt.status = skip ? chunk_status : ST_OK;
    issue_nxt.job_start = job_first && !skip;
    issue_nxt.job_block = data && fresh_before;
    issue_nxt.merge = (step == '0) ? plan.carry : '0;
    issue_nxt.to_carry = !skip && at_extra && !plan.flush && plan.extra_read;
    issue_nxt.free = pop;
    issue_nxt.tweak_load = data && is_block && unit_start;
  end

  assign o_pop_valid = issue_valid && pop;
  assign o_pop_stream = issue_grant_index;

  // cbc encryption and gcm tag wait, and the wait for a block that may be
  // stolen from
  assign block_wait = (data && (pick.mode == MODE_CBC) && !pick.decrypt) || sealing;
  assign wheel_steal = data && xts && is_block && last_block;
  assign wheel_write = issue_valid && (block_wait || wheel_steal);
  assign wheel_done_stream = wheel_stream_r[wheel_pointer_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wheel_valid_r   <= '0;
      wheel_steal_r   <= '0;
      wheel_pointer_r <= '0;
    end else begin
      wheel_valid_r[wheel_pointer_r] <= wheel_write;
      wheel_steal_r[wheel_pointer_r] <= wheel_steal;
      wheel_pointer_r <= (wheel_pointer_r == wheel_index_t'(FEEDBACK_WAIT - 1)) ? '0 :
          wheel_pointer_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    wheel_stream_r[wheel_pointer_r] <= issue_grant_index;
  end

  // registered inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_ready_r <= '0;
      entry_refused_r <= '0;
      discard_r <= '0;
      claim_req_r <= '0;
    end else begin
      entry_ready_r <= MAX_CACHE_ENTRIES'(i_entry_ready);
      entry_refused_r <= MAX_CACHE_ENTRIES'(i_entry_refused);
      discard_r <= i_discard;
      claim_req_r <= claim_req;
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
    du_nxt = du_r;
    unit_pos_nxt = unit_pos_r;
    steal_wait_nxt = steal_wait_r;
    tw_have_nxt = tw_have_r;
    tw_pend_nxt = tw_pend_r;
    tw_first_nxt = tw_first_r;
    tw_drop_nxt = tw_drop_r;
    tw_none_nxt = tw_none_r;
    tw_fail_nxt = tw_fail_r;

    if (wheel_valid_r[wheel_pointer_r]) begin
      if (wheel_steal_r[wheel_pointer_r]) begin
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
        index_nxt[s]   = index + 1'b1;
        waiting_nxt[s] = block_wait;
        if (wheel_steal) begin
          steal_wait_nxt[s] = steal_wait_nxt[s] + 1'b1;
        end
        if (data && is_block && xts) begin
          unit_pos_nxt[s] = (pick.unit_pos + 1'b1) & unit_mask;
        end
        if (issue_nxt.tweak_load) begin
          tw_have_nxt[s] = 1'b0;
        end
        bad_nxt[s] = bad_before || skip;
        status_nxt[s] = skip ? chunk_status : status_before;
        fresh_nxt[s] = fresh_before && !data;
        if (pop) begin
          loaded_nxt[s]  = 1'b0;
          claimed_nxt[s] = 1'b0;
          carry_nxt[s]   = (skip || plan.flush) ? '0 : plan.tail;
        end
      end

      // head loads
      if (i_load_new.valid && (i_load_new.stream == stream_t'(s))) begin
        plan_nxt[s] = plan_new;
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
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      slot_taken[t] = issue_valid && issue_nxt.slot_valid && (plan.tenant == tenant_t'(t));
      slot_freed[t] = i_exit_valid && (i_exit_tenant == tenant_t'(t));
      slots_nxt[t]  = slots_r[t];
      if (slot_taken[t]) begin
        slots_nxt[t] = slots_nxt[t] + 1'b1;
      end
      if (slot_freed[t]) begin
        slots_nxt[t] = slots_nxt[t] - 1'b1;
      end
      o_tenant_busy[t] = (slots_r[t] != '0) || (tw_req_valid_r && (tw_req_tenant_r == tenant_t'(t)));
    end
  end

  // The cap check of the next cycle is compared for each way the count can
  // move and only steered by the pick, which keeps the compare off the path
  // from the pick into the issue request.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      room_same[t] = slots_r[t] < i_tenant_cap_pipe_slots[t];
      room_taken[t] = ({1'b0, slots_r[t]} + 1'b1) < {1'b0, i_tenant_cap_pipe_slots[t]};
      room_freed[t] = slots_r[t] <= i_tenant_cap_pipe_slots[t];
      cap_ok_nxt[t] = (i_tenant_cap_pipe_slots[t] == '0) ||
          (slot_taken[t] && !slot_freed[t] ? room_taken[t] :
           slot_freed[t] && !slot_taken[t] ? room_freed[t] : room_same[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_ok_r <= '1;
    end else begin
      cap_ok_r <= cap_ok_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
      claimed_r <= '0;
      waiting_r <= '0;
      bad_r <= '0;
      fresh_r <= '0;
      decrypt_r <= '0;
      split_r <= '0;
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
      for (int t = 0; t < NUM_TENANTS; t++) begin
        slots_r[t] <= '0;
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
      slots_r <= slots_nxt;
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
  a_issue_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> issue_req[issue_grant_index]);
  a_issue_in_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid |-> index <= plan.last_issue);
  a_out_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue_nxt.slot_valid |-> 32'(issue_nxt.out_block) < OUT_SLOT_BLOCKS);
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
  a_key_fail_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && pick.key_fail && (index <= plan.mark_issue) |-> !data && !issue_nxt.read);
  a_unit_tweak_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue_nxt.tweak_load |-> tw_have_r[issue_grant_index]);
  a_steal_after_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && data && xts && plan.steal && at_extra |->
      steal_wait_r[issue_grant_index] == '0);
  a_steal_wait_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && wheel_steal |-> steal_wait_r[issue_grant_index] != '1);

  // the cap as a plain register, against which the cap check is compared
  slot_count_t cap_seen_r[NUM_TENANTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cap_seen_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cap_seen_r[t] <= i_tenant_cap_pipe_slots[t];
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_slot_checks
    a_slots_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_exit_valid && (i_exit_tenant == tenant_t'(t)) |-> slots_r[t] != '0);
    a_slots_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_r[t] != '1);
    a_cap_ok_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cap_ok_r[t] == ((cap_seen_r[t] == '0) || (slots_r[t] < cap_seen_r[t])));
  end
`endif

endmodule
