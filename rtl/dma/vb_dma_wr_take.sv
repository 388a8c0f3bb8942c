module vb_dma_wr_take
  import vb_pkg::*;
  import vb_dma_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // finished output slots
    input  logic      [    NUM_PIPES-1:0] i_out_done_valid,
    input  out_done_t                     i_out_done       [    NUM_PIPES],
    // tenant resets in progress
    input  logic      [  NUM_TENANTS-1:0] i_treset_active,
    // tenants at their write tag limit from the next cycle
    input  logic      [  NUM_TENANTS-1:0] i_tenant_full_nxt,
    // tenants held at their write tag ceiling, and those held or stalled at
    // their limit, from the next cycle
    input  logic      [  NUM_TENANTS-1:0] i_tenant_hold_nxt,
    input  logic      [  NUM_TENANTS-1:0] i_tenant_wait_nxt,
    // requests accepted by the destination mapper, and first segments back
    input  logic                          i_dst_accept,
    input  logic                          i_seg_first,
    // retired records
    input  logic                          i_retire_valid,
    input  tenant_t                       i_retire_tenant,
    // queues the destination mapper can take a request of, and its requests
    // parked after their first segment
    input  logic      [   MAX_QUEUES-1:0] i_dst_queue_ready,
    input  logic      [        QUEUE_W:0] i_dst_park_count,
    // requests that ended, by their last segment or by writing nothing
    input  logic      [TAKE_RELEASES-1:0] i_release_valid,
    input  queue_t                        i_release_queue  [TAKE_RELEASES],
    // taken records, read a cycle after the take
    input  logic                          i_load,
    output logic                          o_held_valid,
    output held_t                         o_held,
    // per queue, the hold of its tenant for the mapper and the wait for the
    // cutter
    output logic      [   MAX_QUEUES-1:0] o_dst_queue_hold,
    output logic      [   MAX_QUEUES-1:0] o_write_wait
);

  localparam int unsigned QUEUE_INDEX_W = $clog2(MAX_QUEUES);
  localparam int unsigned FLIGHT_W = $clog2(MAX_QUEUES + 1);
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = MAX_QUEUES / GROUP_SIZE;
  localparam int unsigned GROUP_INDEX_W = $clog2(GROUP_SIZE);
  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_OLD = 2'd2;

  // record of an output slot, named by its pipe and slot
  typedef struct packed {
    pipe_t pipe;
    out_t  slot;
  } record_index_t;

  typedef logic [TAKE_STAMP_W-1:0] stamp_t;
  typedef logic [AGE_W-1:0] age_t;

  // record store
  stamp_t                            record_stamp_r     [  NUM_PIPES] [OUT_SLOTS];
  age_t                              record_age_r       [  NUM_PIPES] [OUT_SLOTS];
  logic          [    OUT_SLOTS-1:0] record_nowrite_r   [  NUM_PIPES];
  record_index_t                     record_next_r      [  NUM_PIPES] [OUT_SLOTS];
  out_done_t                         record_data        [  NUM_PIPES];
  logic          [    NUM_PIPES-1:0] append_nowrite;
  record_index_t                     append_index       [  NUM_PIPES];

  // one list per queue
  logic          [   MAX_QUEUES-1:0] list_valid_r;
  record_index_t                     head_r             [ MAX_QUEUES];
  record_index_t                     tail_r             [ MAX_QUEUES];
  logic          [   MAX_QUEUES-1:0] head_nowrite_r;
  stamp_t                            head_stamp_r       [ MAX_QUEUES];
  age_t                              head_age_r         [ MAX_QUEUES];
  tenant_t                           queue_tenant_r     [ MAX_QUEUES];
  logic          [  NUM_TENANTS-1:0] queue_member       [ MAX_QUEUES];
  logic          [   MAX_QUEUES-1:0] request_r;
  logic          [   MAX_QUEUES-1:0] list_keep;
  logic          [   MAX_QUEUES-1:0] queue_hold_r;
  logic          [   MAX_QUEUES-1:0] write_wait_r;

  // ready head records
  logic          [   MAX_QUEUES-1:0] claimed_r;
  logic          [   MAX_QUEUES-1:0] nowrite_req;
  logic          [   MAX_QUEUES-1:0] nowrite_req_r;
  logic          [   MAX_QUEUES-1:0] write_req;
  logic          [   MAX_QUEUES-1:0] write_req_r;
  logic          [   MAX_QUEUES-1:0] head_old;

  // handover order
  stamp_t                            stamp_r;
  logic                              stamp_step;
  logic                              age_step;
  logic          [    NUM_PIPES-1:0] append_express;

  // record entries per tenant, from the queue stage until retirement
  logic          [ENTRY_COUNT_W-1:0] tenant_entries_r   [NUM_TENANTS];
  logic          [ENTRY_COUNT_W-1:0] shared_entries_r;
  logic          [  NUM_TENANTS-1:0] entries_kept_r;
  logic          [  NUM_TENANTS-1:0] entries_at_max_r;
  logic                              shared_full_r;
  logic          [  NUM_TENANTS-1:0] entry_limit;
  logic          [  NUM_TENANTS-1:0] tenant_full_r;
  logic          [ENTRY_COUNT_W-1:0] tenant_entries_nxt [NUM_TENANTS];
  logic          [ENTRY_COUNT_W-1:0] shared_entries_nxt;
  logic          [  NUM_TENANTS-1:0] entries_kept_nxt;
  logic          [  NUM_TENANTS-1:0] entries_at_max_nxt;
  logic                              shared_full_nxt;
  logic          [  NUM_TENANTS-1:0] entries_over_kept;
  logic          [  NUM_TENANTS-1:0] share_on_take;
  logic          [  NUM_TENANTS-1:0] take_hit;
  logic          [  NUM_TENANTS-1:0] retire_hit;
  logic                              take_shared;
  logic                              retire_shared;
  logic          [ENTRY_COUNT_W-1:0] shared_stay;
  logic          [ENTRY_COUNT_W-1:0] shared_up;

  // writing records outside the destination mapper
  logic          [     FLIGHT_W-1:0] flight_r;
  logic                              flight_room;

  // group stage, the oldest young head of each group of queues
  logic          [   MAX_QUEUES-1:0] young_open;
  logic          [       GROUPS-1:0] group_valid_r;
  logic          [QUEUE_INDEX_W-1:0] group_queue_r      [     GROUPS];
  stamp_t                            group_stamp_r      [     GROUPS];

  // queue stage
  logic          [   MAX_QUEUES-1:0] queue_limited;
  logic          [   MAX_QUEUES-1:0] nowrite_open;
  logic          [   MAX_QUEUES-1:0] nowrite_mask_r;
  logic          [   MAX_QUEUES-1:0] nowrite_grant;
  logic          [QUEUE_INDEX_W-1:0] nowrite_index;
  logic                              nowrite_any;
  logic          [   MAX_QUEUES-1:0] old_open;
  logic          [   MAX_QUEUES-1:0] old_mask_r;
  logic          [   MAX_QUEUES-1:0] old_grant;
  logic                              old_any;
  logic          [       GROUPS-1:0] group_open;
  logic          [       GROUPS-1:0] group_grant;
  logic          [   MAX_QUEUES-1:0] young_grant;
  logic          [   MAX_QUEUES-1:0] write_first;
  logic          [QUEUE_INDEX_W-1:0] write_index;
  logic                              write_any;
  logic                              queue_load;
  logic                              queue_write;
  logic                              queue_take;
  tenant_t                           take_tenant;
  logic                              pick_valid_r;
  logic                              pick_write_r;
  queue_t                            pick_queue_r;
  tenant_t                           pick_tenant_r;

  // update stage
  logic                              pick;
  record_index_t                     pick_head;
  logic                              pick_single;
  record_index_t                     pick_next;
  logic                              read_valid_r;
  pipe_t                             read_pipe_r;
  logic                              held_write_r;

  // first set bit inside a mask, else the first set bit
  function automatic logic [MAX_QUEUES-1:0] first_from(input logic [MAX_QUEUES-1:0] value,
                                                       input logic [MAX_QUEUES-1:0] mask);
    logic [MAX_QUEUES-1:0] upper;
    logic [MAX_QUEUES-1:0] chosen;
    logic [MAX_QUEUES-1:0] fill;
    upper  = value & mask;
    chosen = (upper != '0) ? upper : value;
    fill   = chosen;
    for (int shift = 1; shift < MAX_QUEUES; shift = shift * 2) begin
      fill = fill | (fill << shift);
    end
    return fill & ~(fill << 1);
  endfunction

  function automatic logic [QUEUE_INDEX_W-1:0] index_of(input logic [MAX_QUEUES-1:0] onehot);
    logic [QUEUE_INDEX_W-1:0] index;
    index = '0;
    for (int q = 0; q < MAX_QUEUES; q++) begin
      index = index | (onehot[q] ? QUEUE_INDEX_W'(q) : '0);
    end
    return index;
  endfunction

  // The oldest of eight stamps, first index on a tie. Every pair is compared
  // once, so the search is one subtract deep. Stamps of young heads are less
  // than half the stamp range apart, so the order is total among them.
  function automatic logic [GROUP_SIZE-1:0] oldest_of(input logic [GROUP_SIZE-1:0] valid,
                                                      input stamp_t stamps[GROUP_SIZE]);
    logic   [GROUP_SIZE-1:0] ahead      [GROUP_SIZE];
    logic   [GROUP_SIZE-1:0] wins;
    stamp_t                  difference;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      ahead[i] = '1;
    end
    for (int i = 0; i < GROUP_SIZE; i++) begin
      for (int j = i + 1; j < GROUP_SIZE; j++) begin
        difference  = stamps[j] - stamps[i];
        ahead[i][j] = !valid[j] || !difference[TAKE_STAMP_W-1];
        ahead[j][i] = !valid[i] || difference[TAKE_STAMP_W-1];
      end
    end
    for (int i = 0; i < GROUP_SIZE; i++) begin
      wins[i] = valid[i] && (ahead[i] == '1);
    end
    return wins;
  endfunction

  // queues above a one-hot queue
  function automatic logic [MAX_QUEUES-1:0] above(input logic [MAX_QUEUES-1:0] onehot);
    logic [MAX_QUEUES-1:0] fill;
    fill = onehot;
    for (int shift = 1; shift < MAX_QUEUES; shift = shift * 2) begin
      fill = fill | (fill << shift);
    end
    return fill << 1;
  endfunction

  // queues at or above a pointer
  function automatic logic [MAX_QUEUES-1:0] upper_mask(input logic [QUEUE_INDEX_W-1:0] pointer);
    logic [MAX_QUEUES-1:0] mask;
    for (int q = 0; q < MAX_QUEUES; q++) begin
      mask[q] = QUEUE_INDEX_W'(q) >= pointer;
    end
    return mask;
  endfunction

  // record store, written at the handover
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_store
    assign append_nowrite[p] = i_out_done[p].discard || (i_out_done[p].status != ST_OK) ||
        (i_out_done[p].bytes == '0);
    assign append_index[p].pipe = pipe_t'(p);
    assign append_index[p].slot = i_out_done[p].slot;

    vb_ram_1r1w #(
        .DEPTH(OUT_SLOTS),
        .WIDTH($bits(out_done_t))
    ) u_record_ram (
        .i_clk  (i_clk),
        .i_we   (i_out_done_valid[p] && i_rst_n),
        .i_waddr(i_out_done[p].slot),
        .i_wdata(i_out_done[p]),
        .i_re   (pick && (pick_head.pipe == pipe_t'(p))),
        .i_raddr(pick_head.slot),
        .o_rdata(record_data[p])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        record_nowrite_r[p] <= '0;
      end else if (i_out_done_valid[p]) begin
        record_nowrite_r[p][i_out_done[p].slot] <= append_nowrite[p];
      end
    end

    // A record of an express chunk, and the first record of a queue with
    // nothing listed, requested or in the take, counts as old at once, so it
    // waits for no backlog of other queues' records. Express chunks are the
    // oldest of their queue, so the queue's order is kept.
    assign append_express[p] = i_out_done[p].express || (!list_valid_r[i_out_done[p].queue] &&
        !request_r[i_out_done[p].queue] && !claimed_r[i_out_done[p].queue]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int o = 0; o < OUT_SLOTS; o++) begin
          record_age_r[p][o] <= '0;
        end
      end else begin
        for (int o = 0; o < OUT_SLOTS; o++) begin
          if (i_out_done_valid[p] && (i_out_done[p].slot == out_t'(o))) begin
            record_age_r[p][o] <= append_express[p] ? AGE_OLD : '0;
          end else if (age_step && (record_age_r[p][o] != AGE_OLD)) begin
            record_age_r[p][o] <= record_age_r[p][o] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_out_done_valid[p]) begin
        record_stamp_r[p][i_out_done[p].slot] <= stamp_r;
      end
      // the tail of a listed queue is on the appending pipe
      if (i_out_done_valid[p] && list_keep[i_out_done[p].queue]) begin
        record_next_r[p][tail_r[i_out_done[p].queue].slot] <= append_index[p];
      end
    end
  end

  // Handover stamps. Records handed over in one cycle share a stamp. Every
  // 2^TAKE_AGE_SHIFT steps all records age, and a record that has aged twice
  // is old, so the stamps of young records are less than half the range apart.
  assign stamp_step = i_out_done_valid != '0;
  assign age_step   = stamp_step && (stamp_r[TAKE_AGE_SHIFT-1:0] == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r <= '0;
    end else if (stamp_step) begin
      stamp_r <= stamp_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      read_pipe_r  <= pick_head.pipe;
      held_write_r <= pick_write_r;
    end
  end

  assign o_held_valid  = read_valid_r && i_rst_n;
  assign o_held.record = record_data[read_pipe_r];
  assign o_held.pipe   = read_pipe_r;
  assign o_held.write  = held_write_r;

  // A record of a resetting tenant writes nothing, so the reset drains at the
  // take rate instead of at the tenant's share. A queue in the update stage
  // waits until its list has moved on.
  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_req
    logic head_nowrite;

    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_member
      assign queue_member[q][t] = queue_tenant_r[q] == tenant_t'(t);
    end

    assign head_nowrite = head_nowrite_r[q] || ((queue_member[q] & i_treset_active) != '0);
    assign queue_limited[q] = (queue_member[q] & (entry_limit | tenant_full_r)) != '0;
    assign head_old[q] = head_age_r[q] == AGE_OLD;
    assign nowrite_req[q] = list_valid_r[q] && head_nowrite && !claimed_r[q];
    assign write_req[q] = list_valid_r[q] && !head_nowrite && !claimed_r[q] && !request_r[q] &&
        i_dst_queue_ready[q];
  end

  // Tenant holds per queue. The queue's tenant is known only while it has a
  // record listed or a request outstanding, and a queue without either has
  // nothing to hold.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_hold_r <= '0;
      write_wait_r <= '0;
    end else begin
      for (int q = 0; q < MAX_QUEUES; q++) begin
        queue_hold_r[q] <= request_r[q] && ((queue_member[q] & i_tenant_hold_nxt) != '0);
        write_wait_r[q] <= (list_valid_r[q] || request_r[q]) &&
            ((queue_member[q] & i_tenant_wait_nxt) != '0);
      end
    end
  end

  assign o_dst_queue_hold = queue_hold_r;
  assign o_write_wait = write_wait_r;

  // per-tenant views of the queues, one OR tree per tenant
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    logic [MAX_QUEUES-1:0] member;

    for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_member
      assign member[q] = queue_member[q][t];
    end

    // The tenant of the queue stage's take is found from the grant rather
    // than from its index, to keep the queue tenant mux off the limit path.
    assign take_hit[t] = queue_load && ((((nowrite_grant | (queue_write ? write_first : '0)) &
        member) != '0));
    assign retire_hit[t] = i_retire_valid && (i_retire_tenant == tenant_t'(t));
  end

  // Ready masks are a cycle behind the lists. A queue that changed in that
  // cycle was in the update stage, so masking the update stage's queue is
  // enough to keep a stale bit from being taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nowrite_req_r <= '0;
      write_req_r   <= '0;
    end else begin
      nowrite_req_r <= nowrite_req;
      write_req_r   <= write_req;
    end
  end

  // Group stage, the oldest young head of each group of eight queues. A queue
  // taken in the meantime is checked again in the queue stage.
  assign young_open = write_req_r & ~claimed_r & ~queue_limited & ~head_old;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    stamp_t                     stamps   [GROUP_SIZE];
    logic   [   GROUP_SIZE-1:0] wins;
    logic   [   GROUP_SIZE-1:0] first;
    logic   [GROUP_INDEX_W-1:0] position;

    for (genvar i = 0; i < GROUP_SIZE; i++) begin : g_stamp
      assign stamps[i] = head_stamp_r[g*GROUP_SIZE+i];
    end

    assign wins = oldest_of(young_open[g*GROUP_SIZE+:GROUP_SIZE], stamps);
    assign first = wins & ~(wins - 1'b1);
    assign position = GROUP_INDEX_W'(index_of(MAX_QUEUES'(first)));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        group_valid_r[g] <= 1'b0;
      end else begin
        group_valid_r[g] <= wins != '0;
      end
    end

    always_ff @(posedge i_clk) begin
      group_queue_r[g] <= QUEUE_INDEX_W'(g * GROUP_SIZE) + QUEUE_INDEX_W'(position);
      group_stamp_r[g] <= stamps[position];
    end
  end

  // Queue stage, records that write nothing first, round robin from the
  // queue after the last one picked. The pick is made in this module rather
  // than in vb_rr_arb, so that a build with its hierarchy kept maps the path
  // from the masks through the pick into the entry counters as one.
  assign nowrite_grant = first_from(nowrite_open, nowrite_mask_r);
  assign nowrite_any   = nowrite_open != '0;
  assign nowrite_index = index_of(nowrite_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nowrite_mask_r <= '0;
    end else if (queue_load && nowrite_any) begin
      nowrite_mask_r <= above(nowrite_grant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_mask_r <= '0;
    end else if (queue_load && !nowrite_any && write_any && old_any) begin
      old_mask_r <= above(old_grant);
    end
  end

  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_open
    assign nowrite_open[q] = nowrite_req_r[q] && !claimed_r[q] &&
        !((queue_member[q] & entry_limit) != '0) && i_rst_n;
    assign old_open[q] = write_req_r[q] && !claimed_r[q] && !queue_limited[q] && head_old[q] &&
        i_rst_n;
  end

  // Old heads go first, round robin, then the oldest young head. A group's
  // winner that was taken or limited since the group stage drops out.
  assign old_grant = first_from(old_open, old_mask_r);
  assign old_any   = old_open != '0;

  always_comb begin
    stamp_t stamps[GROUP_SIZE];
    logic [GROUP_SIZE-1:0] wins;
    for (int g = 0; g < GROUPS; g++) begin
      group_open[g] = group_valid_r[g] && write_req_r[group_queue_r[g]] &&
          !claimed_r[group_queue_r[g]] && !queue_limited[group_queue_r[g]];
      stamps[g] = group_stamp_r[g];
    end
    wins = oldest_of(group_open, stamps);
    group_grant = wins & ~(wins - 1'b1);
    young_grant = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_grant[g]) begin
        young_grant[group_queue_r[g]] = 1'b1;
      end
    end
  end

  assign write_first = old_any ? old_grant : young_grant;
  assign write_index = index_of(write_first);
  assign write_any   = (write_first != '0) && flight_room;
  assign queue_load  = !pick_valid_r || pick;
  assign queue_write = !nowrite_any && write_any;
  assign queue_take  = queue_load && (nowrite_any || write_any);
  assign take_tenant = queue_tenant_r[nowrite_any?nowrite_index : write_index];

  // the update stage's queue is also held one-hot, for the masks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      claimed_r <= '0;
    end else if (queue_load) begin
      pick_valid_r <= nowrite_any || write_any;
      claimed_r <= nowrite_any ? nowrite_grant : (write_any ? write_first : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_load) begin
      pick_write_r  <= queue_write;
      pick_queue_r  <= queue_t'(nowrite_any ? nowrite_index : write_index);
      pick_tenant_r <= take_tenant;
    end
  end

  // Entries are counted from the queue stage, so the held FIFO never holds a
  // record that finds the table full. Every tenant keeps TENANT_ENTRIES_KEPT
  // entries and the rest are shared up to TENANT_ENTRIES_MAX per tenant. The
  // limit is registered as its three terms, and each term is formed for both
  // outcomes of the take, so the queue stage's tenant only selects between
  // results that are ready and the pick still sees every take before it.
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_entries
    logic [ENTRY_COUNT_W-1:0] entries_stay;
    logic [ENTRY_COUNT_W-1:0] entries_up;

    assign entries_over_kept[t] = 32'(tenant_entries_r[t]) > TENANT_ENTRIES_KEPT;
    assign entries_stay = tenant_entries_r[t] - ENTRY_COUNT_W'(retire_hit[t]);
    assign entries_up = tenant_entries_r[t] + ENTRY_COUNT_W'(1) - ENTRY_COUNT_W'(retire_hit[t]);

    assign tenant_entries_nxt[t] = take_hit[t] ? entries_up : entries_stay;
    assign entries_kept_nxt[t] = take_hit[t] ? (32'(entries_up) >= TENANT_ENTRIES_KEPT) :
        (32'(entries_stay) >= TENANT_ENTRIES_KEPT);
    assign entries_at_max_nxt[t] = take_hit[t] ? (32'(entries_up) >= TENANT_ENTRIES_MAX) :
        (32'(entries_stay) >= TENANT_ENTRIES_MAX);

    // A take and a retirement of the same tenant leave the shared count as
    // it is, so the take is counted as shared exactly when the retirement is.
    assign share_on_take[t] = retire_hit[t] ? entries_over_kept[t] : entries_kept_r[t];
  end

  assign take_shared = (take_hit & share_on_take) != '0;
  assign retire_shared = (retire_hit & entries_over_kept) != '0;
  assign shared_stay = shared_entries_r - ENTRY_COUNT_W'(retire_shared);
  assign shared_up = shared_entries_r + ENTRY_COUNT_W'(1) - ENTRY_COUNT_W'(retire_shared);
  assign shared_entries_nxt = take_shared ? shared_up : shared_stay;
  assign shared_full_nxt = take_shared ? (32'(shared_up) >= SHARED_ENTRIES) :
      (32'(shared_stay) >= SHARED_ENTRIES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tenant_entries_r[t] <= '0;
      end
      shared_entries_r <= '0;
      entries_kept_r <= '0;
      entries_at_max_r <= '0;
      shared_full_r <= 1'b0;
    end else begin
      tenant_entries_r <= tenant_entries_nxt;
      shared_entries_r <= shared_entries_nxt;
      entries_kept_r <= entries_kept_nxt;
      entries_at_max_r <= entries_at_max_nxt;
      shared_full_r <= shared_full_nxt;
    end
  end

  assign entry_limit = entries_at_max_r | (entries_kept_r & {NUM_TENANTS{shared_full_r}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tenant_full_r <= '0;
    end else begin
      tenant_full_r <= i_tenant_full_nxt;
    end
  end

  // Writing records are counted from the take until the mapper accepts their
  // request, and again from their first segment until the segment that ends
  // them. A request inside the mapper, parked or not, is not counted, so a
  // slow table read never holds the budget. The mapper counts the requests it
  // parked after their first segment, and they are left out here.
  assign flight_room = 32'(flight_r) < WRITE_FLIGHT_MAX + 32'(i_dst_park_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      logic [FLIGHT_W-1:0] flight;
      flight = flight_r + FLIGHT_W'(queue_load && queue_write) + FLIGHT_W'(i_seg_first) -
          FLIGHT_W'(i_dst_accept);
      for (int r = 0; r < TAKE_RELEASES; r++) begin
        flight = flight - FLIGHT_W'(i_release_valid[r]);
      end
      flight_r <= flight;
    end
  end

  // update stage, the head record goes to the held register
  assign pick = pick_valid_r && i_load && i_rst_n;
  assign pick_head = head_r[pick_queue_r];
  assign pick_single = pick_head == tail_r[pick_queue_r];
  assign pick_next = record_next_r[pick_head.pipe][pick_head.slot];


  // a queue keeps one destination request from its take until it ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= '0;
    end else begin
      for (int r = 0; r < TAKE_RELEASES; r++) begin
        if (i_release_valid[r]) begin
          request_r[i_release_queue[r]] <= 1'b0;
        end
      end
      if (pick && pick_write_r) begin
        request_r[pick_queue_r] <= 1'b1;
      end
    end
  end

  // list updates, a pop of the only record may meet an append
  always_comb begin
    for (int q = 0; q < MAX_QUEUES; q++) begin
      list_keep[q] = list_valid_r[q] && !(pick && (pick_queue_r == queue_t'(q)) && pick_single);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
    end else begin
      if (pick && pick_single) begin
        list_valid_r[pick_queue_r] <= 1'b0;
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_out_done_valid[p]) begin
          list_valid_r[i_out_done[p].queue] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick && !pick_single) begin
      head_r[pick_queue_r] <= pick_next;
      head_nowrite_r[pick_queue_r] <= record_nowrite_r[pick_next.pipe][pick_next.slot];
      head_stamp_r[pick_queue_r] <= record_stamp_r[pick_next.pipe][pick_next.slot];
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (i_out_done_valid[p]) begin
        tail_r[i_out_done[p].queue] <= append_index[p];
        queue_tenant_r[i_out_done[p].queue] <= i_out_done[p].tenant;
        if (!list_keep[i_out_done[p].queue]) begin
          head_r[i_out_done[p].queue] <= append_index[p];
          head_nowrite_r[i_out_done[p].queue] <= append_nowrite[p];
          head_stamp_r[i_out_done[p].queue] <= stamp_r;
        end
      end
    end
  end

  // The head's age follows its record, including the step of this cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < MAX_QUEUES; q++) begin
        head_age_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < MAX_QUEUES; q++) begin
        if (age_step && (head_age_r[q] != AGE_OLD)) begin
          head_age_r[q] <= head_age_r[q] + 1'b1;
        end
      end
      if (pick && !pick_single) begin
        head_age_r[pick_queue_r] <= (age_step &&
            (record_age_r[pick_next.pipe][pick_next.slot] != AGE_OLD)) ?
            record_age_r[pick_next.pipe][pick_next.slot] + 1'b1 :
            record_age_r[pick_next.pipe][pick_next.slot];
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_out_done_valid[p] && !list_keep[i_out_done[p].queue]) begin
          head_age_r[i_out_done[p].queue] <= append_express[p] ? AGE_OLD : '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_out_done_valid,
        i_load,
        i_treset_active,
        i_tenant_full_nxt,
        i_tenant_hold_nxt,
        i_tenant_wait_nxt,
        i_dst_queue_ready,
        i_release_valid
      }
  ));
  a_pick_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> list_valid_r[pick_queue_r]);
  a_pick_write_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick && pick_write_r |-> !request_r[pick_queue_r]);
  a_head_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> head_age_r[pick_queue_r] == record_age_r[head_r[pick_queue_r].pipe][
      head_r[pick_queue_r].slot]);
  a_head_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> head_stamp_r[pick_queue_r] == record_stamp_r[head_r[pick_queue_r].pipe][
      head_r[pick_queue_r].slot]);
  a_write_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_first));

  for (genvar r = 0; r < TAKE_RELEASES; r++) begin : g_release_checks
    a_release_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_release_valid[r] |-> request_r[i_release_queue[r]]);
  end

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe_checks
    a_append_one_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_out_done_valid[p] |-> !(list_valid_r[i_out_done[p].queue] &&
        head_r[i_out_done[p].queue].pipe != pipe_t'(p)));
    a_append_same_tenant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_out_done_valid[p] && list_valid_r[i_out_done[p].queue] |->
        queue_tenant_r[i_out_done[p].queue] == i_out_done[p].tenant);
    for (genvar o = p + 1; o < NUM_PIPES; o++) begin : g_other
      a_append_queues_differ :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_out_done_valid[p] && i_out_done_valid[o] |->
          i_out_done[p].queue != i_out_done[o].queue);
    end
  end

  // entries taken past the queue stage, for the checks only
  int unsigned entries_past_r[NUM_TENANTS];
  int unsigned shared_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        entries_past_r[t] <= 0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        entries_past_r[t] <= entries_past_r[t] + 32'(pick && (pick_tenant_r == tenant_t'(t))) -
            32'(i_retire_valid && (i_retire_tenant == tenant_t'(t)));
      end
    end
  end

  always_comb begin
    shared_sum = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (32'(tenant_entries_r[t]) > TENANT_ENTRIES_KEPT) begin
        shared_sum = shared_sum + 32'(tenant_entries_r[t]) - TENANT_ENTRIES_KEPT;
      end
    end
  end

  a_shared_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(shared_entries_r) == shared_sum && 32'(shared_entries_r) <= SHARED_ENTRIES);

  // writing records taken and not yet ended, for the checks only
  int unsigned requests_open;

  always_comb begin
    requests_open = 32'(pick_valid_r && pick_write_r);
    for (int q = 0; q < MAX_QUEUES; q++) begin
      requests_open = requests_open + 32'(request_r[q]);
    end
  end

  a_flight_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(flight_r) <= requests_open);
  a_flight_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(flight_r) + 32'(queue_load && queue_write) + 32'(i_seg_first) >=
      32'(i_dst_accept) + 32'(i_release_valid[0]) + 32'(i_release_valid[1]));
  a_flight_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_load && queue_write |-> 32'(flight_r) < WRITE_FLIGHT_MAX + 32'(i_dst_park_count));
  a_park_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_dst_park_count) <= 32'(flight_r));
  a_take_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_take |-> !entry_limit[take_tenant]);
  a_nowrite_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      nowrite_grant
  ) && ((nowrite_grant & ~nowrite_open) == '0) && (nowrite_any == (nowrite_grant != '0)));
  a_nowrite_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((nowrite_mask_r << 1) & ~nowrite_mask_r) == '0);
  a_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claimed_r == (pick_valid_r ? MAX_QUEUES'(1) << pick_queue_r : '0));
  a_take_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_hit == (queue_take ? NUM_TENANTS'(1) << take_tenant : '0));

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_checks
    a_entries_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(tenant_entries_r[t]) <= TENANT_ENTRIES_MAX);
    a_entry_limit_terms :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        entry_limit[t] == ((32'(tenant_entries_r[t]) >= TENANT_ENTRIES_MAX) ||
        ((32'(tenant_entries_r[t]) >= TENANT_ENTRIES_KEPT) &&
        (32'(shared_entries_r) >= SHARED_ENTRIES))));
    a_entries_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(tenant_entries_r[t]) == entries_past_r[t] +
        32'(pick_valid_r && (pick_tenant_r == tenant_t'(t))));
    a_retire_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid && (i_retire_tenant == tenant_t'(t)) |-> entries_past_r[t] != 0);
  end
`endif

endmodule
