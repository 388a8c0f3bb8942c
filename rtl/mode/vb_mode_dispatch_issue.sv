module vb_mode_dispatch_issue
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS    = 64,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned UNIT_POS_W     = 8
) (
    // clock and reset of the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    // picked stream
    input  logic                              i_valid,
    input  logic         [   NUM_STREAMS-1:0] i_grant,
    input  logic         [STREAM_INDEX_W-1:0] i_grant_index,
    // stream state
    input  plan_t                             i_plan         [NUM_STREAMS],
    input  issue_index_t                      i_index        [NUM_STREAMS],
    input  out_t                              i_out          [NUM_STREAMS],
    input  mode_e                             i_mode         [NUM_STREAMS],
    input  logic         [   NUM_STREAMS-1:0] i_decrypt,
    input  logic         [   NUM_STREAMS-1:0] i_bad,
    input  status_e                           i_status       [NUM_STREAMS],
    input  logic         [   NUM_STREAMS-1:0] i_fresh,
    input  status_e                           i_land_status  [NUM_STREAMS],
    input  logic         [   NUM_STREAMS-1:0] i_discard,
    input  logic         [   NUM_STREAMS-1:0] i_key_fail,
    input  du_size_e                          i_du           [NUM_STREAMS],
    input  logic         [    UNIT_POS_W-1:0] i_unit_pos     [NUM_STREAMS],
    // issue and the next state of the picked stream
    output issue_t                            o_issue,
    output tenant_t                           o_tenant,
    output logic                              o_pop,
    output logic                              o_block_wait,
    output logic                              o_wheel_steal,
    output logic                              o_steal_final,
    output issue_index_t                      o_index_next,
    output logic                              o_unit_step,
    output logic         [    UNIT_POS_W-1:0] o_unit_pos_next,
    output logic                              o_bad_next,
    output status_e                           o_status_next,
    output logic                              o_fresh_next,
    output byte_count_t                       o_carry_next
);

  typedef logic [UNIT_POS_W-1:0] unit_pos_t;

  // what the issue needs of one stream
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

  pick_t        pick;
  // the output slot of the picked plan is taken from the stream state
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t        plan;
  /* verilator lint_on UNUSEDSIGNAL */
  issue_index_t index;
  issue_index_t step;
  logic         is_j0;
  logic         is_block;
  logic         at_extra;
  logic         at_seal;
  logic         at_tag;
  logic         sealing;
  logic         at_mark;
  logic         at_last;
  logic         job_first;
  logic         bad_before;
  status_e      status_before;
  status_e      chunk_status;
  logic         skip;
  logic         data;
  logic         fresh_before;
  logic         pop;
  logic         xts;
  logic         steal_head;
  logic         unit_start;
  logic         last_block;
  unit_pos_t    unit_mask;
  issue_t       issue;

  // picked stream, and-or select on the one-hot grant
  always_comb begin
    pick = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (i_grant[s]) begin
        pick.plan = pick.plan | i_plan[s];
        pick.index = pick.index | i_index[s];
        pick.out_slot = pick.out_slot | i_out[s];
        pick.mode = mode_e'(pick.mode | i_mode[s]);
        pick.decrypt = pick.decrypt | i_decrypt[s];
        pick.bad = pick.bad | i_bad[s];
        pick.status = status_e'(pick.status | i_status[s]);
        pick.fresh = pick.fresh | i_fresh[s];
        pick.land_status = status_e'(pick.land_status | i_land_status[s]);
        pick.discard = pick.discard | i_discard[s];
        pick.key_fail = pick.key_fail | i_key_fail[s];
        pick.du_size = du_size_e'(pick.du_size | i_du[s]);
        pick.unit_pos = pick.unit_pos | i_unit_pos[s];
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

    issue = '0;
    issue.valid = i_valid;
    issue.slot_valid = skip || is_j0 || data || at_mark || at_seal || at_tag;
    issue.read = !skip && (is_block || (at_extra && plan.extra_read));
    issue.stream = stream_t'(i_grant_index);
    issue.land = plan.land;
    issue.offset = (step == '0) ? LAND_OFFSET_W'(plan.offset) :
        plan.base + {step[BYTE_COUNT_W-1:0], 4'h0};
    if (skip) begin
      issue.kind = KIND_MARK;
    end else if (data) begin
      issue.kind = plan.block_kind;
    end else if (steal_head) begin
      issue.kind = KIND_STEAL;
    end else if (is_j0) begin
      issue.kind = KIND_J0;
    end else if (at_seal) begin
      issue.kind = KIND_LEN;
    end else if (at_tag) begin
      issue.kind = KIND_TAG;
    end else begin
      issue.kind = KIND_MARK;
    end
    issue.mode = pick.mode;
    issue.decrypt = pick.decrypt && !(pick.mode inside {MODE_CTR, MODE_GCM});
    issue.tenant = plan.tenant;
    issue.entry = plan.entry;
    if (is_block) begin
      issue.bytes = block_bytes_t'(BLOCK_BYTES);
    end else if (at_tag) begin
      issue.bytes = block_bytes_t'(plan.tag_offset);
    end else begin
      issue.bytes = block_bytes_t'(plan.tail);
    end
    issue.out_slot = pick.out_slot;
    // the final partial block of an xts job takes the place of the stolen block
    if (at_tag) begin
      issue.out_block = plan.tag_block + out_block_t'(index != plan.tag_issue);
    end else if (is_j0) begin
      issue.out_block = '0;
    end else if (plan.steal && !is_block && (plan.blocks != '0)) begin
      issue.out_block = out_block_t'(step - 1'b1);
    end else begin
      issue.out_block = out_block_t'(step);
    end
    issue.chunk_first = plan.first;
    issue.chunk_last = skip || at_mark;
    issue.job_last = (skip || at_mark) && plan.last;
    issue.discard = skip;
    issue.status = skip ? chunk_status : ST_OK;
    issue.job_start = job_first && !skip;
    issue.job_block = data && fresh_before;
    issue.merge = (step == '0) ? plan.carry : '0;
    issue.to_carry = !skip && at_extra && !plan.flush && plan.extra_read;
    issue.free = pop;
    issue.tweak_load = data && is_block && unit_start;
  end

  // cbc encryption and gcm tag wait, and the wait for a block that may be
  // stolen from
  assign o_block_wait = (data && (pick.mode == MODE_CBC) && !pick.decrypt) || sealing;
  assign o_wheel_steal = data && xts && is_block && last_block;
  assign o_steal_final = data && xts && plan.steal && at_extra;

  // next state of the picked stream
  assign o_issue = issue;
  assign o_tenant = plan.tenant;
  assign o_pop = pop;
  assign o_index_next = index + 1'b1;
  assign o_unit_step = data && is_block && xts;
  assign o_unit_pos_next = (pick.unit_pos + 1'b1) & unit_mask;
  assign o_bad_next = bad_before || skip;
  assign o_status_next = skip ? chunk_status : status_before;
  assign o_fresh_next = fresh_before && !data;
  assign o_carry_next = (skip || plan.flush) ? '0 : plan.tail;

`ifndef SYNTHESIS
  a_issue_in_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> index <= plan.last_issue);
  a_out_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && issue.slot_valid |-> 32'(issue.out_block) < OUT_SLOT_BLOCKS);
  a_key_fail_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && pick.key_fail && (index <= plan.mark_issue) |-> !data && !issue.read);
`endif

endmodule
