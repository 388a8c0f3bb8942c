module vb_keycache
  import vb_pkg::*;
  import vb_sm4_pkg::*;
#(
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned CACHE_ENTRIES = 16,
    parameter int unsigned HOLD_CYCLES   = 2048
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic      [  NUM_TENANTS-1:0][CAP_CACHE_W-1:0] i_tenant_cap_cache,
    // pins
    input  logic                                           i_pin_req_valid,
    input  key_slot_t                                      i_pin_req_slot,
    input  tenant_t                                        i_pin_req_tenant,
    output logic                                           o_pin_ack,
    output entry_t                                         o_pin_entry,
    input  logic                                           i_pin_commit,
    input  logic      [    NUM_PIPES-1:0]                  i_unpin_valid,
    input  entry_t                                         i_unpin_entry      [NUM_PIPES],
    output logic      [CACHE_ENTRIES-1:0]                  o_entry_ready,
    output logic      [CACHE_ENTRIES-1:0]                  o_entry_refused,
    output logic      [  NUM_TENANTS-1:0]                  o_tenant_busy,
    // round keys
    input  entry_t                                         i_rk_entry         [NUM_PIPES][ROUNDS],
    input  logic                                           i_rk_decrypt       [NUM_PIPES][ROUNDS],
    output word_t                                          o_rk               [NUM_PIPES][ROUNDS],
    // hash subkey
    input  entry_t                                         i_h_rd_entry       [NUM_PIPES],
    output block_t                                         o_h                [NUM_PIPES],
    // key store
    output logic                                           o_key_rd_valid,
    input  logic                                           i_key_rd_ready,
    output key_slot_t                                      o_key_rd_slot,
    output tenant_t                                        o_key_rd_tenant,
    input  logic                                           i_key_rd_data_valid,
    input  logic                                           i_key_rd_error,
    input  logic      [        KEY_W-1:0]                  i_key_rd_data,
    input  logic                                           i_inval_valid,
    input  key_slot_t                                      i_inval_slot,
    output logic                                           o_inval_done,
    input  logic                                           i_free_query_valid,
    input  key_slot_t                                      i_free_query_slot,
    output logic                                           o_free_busy
);

  localparam int unsigned PIN_W = 8;
  localparam logic [PIN_W-1:0] PIN_MAX = '1;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES);
  localparam int unsigned INDEX_W = (CACHE_ENTRIES > 1) ? $clog2(CACHE_ENTRIES) : 1;

  function automatic entry_t encode(input logic [CACHE_ENTRIES-1:0] onehot);
    entry_t result;
    result = '0;
    for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
      if (onehot[e]) begin
        result = result | entry_t'(e);
      end
    end
    return result;
  endfunction

  // position of an entry in the per-entry vectors, which are shorter in reduced builds
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INDEX_W-1:0] position(input entry_t entry);
    return INDEX_W'(entry);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CACHE_ENTRIES-1:0] decode(input entry_t entry);
    logic [CACHE_ENTRIES-1:0] result;
    for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
      result[e] = (entry == entry_t'(e));
    end
    return result;
  endfunction

  // entry state
  logic      [CACHE_ENTRIES-1:0] valid_r;
  logic      [CACHE_ENTRIES-1:0] filled_r;
  logic      [CACHE_ENTRIES-1:0] pending_r;
  logic      [CACHE_ENTRIES-1:0] filling_r;
  logic      [CACHE_ENTRIES-1:0] draining_r;
  logic      [CACHE_ENTRIES-1:0] protect_r;
  logic      [CACHE_ENTRIES-1:0] aged_r;
  logic      [CACHE_ENTRIES-1:0] zero_r;
  logic      [CACHE_ENTRIES-1:0] refused_r;
  key_slot_t                     tag_r             [CACHE_ENTRIES];
  tenant_t                       owner_r           [CACHE_ENTRIES];
  key_slot_t                     reserve_slot_r    [CACHE_ENTRIES];
  tenant_t                       reserve_tenant_r  [CACHE_ENTRIES];
  logic      [        PIN_W-1:0] pins_r            [CACHE_ENTRIES];
  logic      [CACHE_ENTRIES-1:0] valid_nxt;
  logic      [CACHE_ENTRIES-1:0] filled_nxt;
  logic      [CACHE_ENTRIES-1:0] pending_nxt;
  logic      [CACHE_ENTRIES-1:0] filling_nxt;
  logic      [CACHE_ENTRIES-1:0] draining_nxt;
  logic      [CACHE_ENTRIES-1:0] protect_nxt;
  logic      [CACHE_ENTRIES-1:0] aged_nxt;
  logic      [CACHE_ENTRIES-1:0] zero_nxt;
  logic      [CACHE_ENTRIES-1:0] refused_nxt;
  key_slot_t                     tag_nxt           [CACHE_ENTRIES];
  tenant_t                       owner_nxt         [CACHE_ENTRIES];
  key_slot_t                     reserve_slot_nxt  [CACHE_ENTRIES];
  tenant_t                       reserve_tenant_nxt[CACHE_ENTRIES];
  logic      [        PIN_W-1:0] pins_nxt          [CACHE_ENTRIES];

  // tenant and control state
  // only the assertions look at the entry counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  CAP_CACHE_W-1:0] count             [  NUM_TENANTS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  NUM_TENANTS-1:0] tenant_at_cap;
  logic      [  NUM_TENANTS-1:0] tenant_busy;
  logic                          free_busy_r;
  logic                          free_busy_nxt;
  logic                          inval_pending_r;
  logic                          inval_done_r;
  logic                          inval_start;
  logic      [       HOLD_W-1:0] hold_count_r;

  // per-entry views of the state and the requests
  logic      [CACHE_ENTRIES-1:0] pins_zero;
  logic      [CACHE_ENTRIES-1:0] pins_full;
  logic      [CACHE_ENTRIES-1:0] request_match;
  logic      [CACHE_ENTRIES-1:0] request_reserved;
  logic      [CACHE_ENTRIES-1:0] request_owner;
  logic      [CACHE_ENTRIES-1:0] query_match;
  logic      [CACHE_ENTRIES-1:0] query_reserved;
  logic      [CACHE_ENTRIES-1:0] inval_match;
  logic      [CACHE_ENTRIES-1:0] victim_eligible;
  logic      [CACHE_ENTRIES-1:0] drain_eligible;
  logic      [CACHE_ENTRIES-1:0] drain_ready;

  // pin decision
  logic                          hit;
  entry_t                        hit_entry;
  logic                          hit_open;
  logic                          waiting;
  logic                          at_cap;
  logic      [CACHE_ENTRIES-1:0] own_victims;
  logic      [CACHE_ENTRIES-1:0] own_drains;
  logic                          victim_found;
  entry_t                        victim_entry;
  logic                          no_victim;
  logic                          drain_found;
  entry_t                        drain_entry;
  logic                          commit;
  logic                          commit_miss;
  logic                          reserve;

  // events of this cycle, one bit per entry
  logic      [CACHE_ENTRIES-1:0] commit_vec;
  logic      [CACHE_ENTRIES-1:0] reserve_vec;
  logic      [CACHE_ENTRIES-1:0] retag_vec;
  logic      [CACHE_ENTRIES-1:0] fill_start_vec;
  logic      [CACHE_ENTRIES-1:0] fill_done_vec;
  logic      [CACHE_ENTRIES-1:0] refused_done_vec;
  logic      [CACHE_ENTRIES-1:0] zero_vec;
  logic      [CACHE_ENTRIES-1:0] invalidate_vec;
  logic      [CACHE_ENTRIES-1:0] protect_release;
  logic      [        PIN_W-1:0] unpin_count       [CACHE_ENTRIES];
  logic      [        PIN_W-1:0] pins_left         [CACHE_ENTRIES];
  logic                          count_up;
  logic                          count_down;
  logic                          retag;
  entry_t                        retag_entry;
  logic                          zero_now;
  logic                          hold_tick;

  // picks from the order module
  logic                          victim_valid_r;
  entry_t                        victim_r;
  logic      [CACHE_ENTRIES-1:0] victim_group_r;
  logic                          drain_valid_r;
  entry_t                        drain_r;
  logic      [CACHE_ENTRIES-1:0] drain_group_r;

  // fill engine
  entry_t                        fill_entry;
  logic                          fill_refused;
  logic                          fill_done;
  logic                          fill_writing;
  // only the assertions look at the idle flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          fill_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // lookups
  for (genvar e = 0; e < CACHE_ENTRIES; e++) begin : g_lookup
    assign pins_zero[e] = (pins_r[e] == '0);
    assign pins_full[e] = (pins_r[e] == PIN_MAX);
    assign request_match[e] = valid_r[e] && (tag_r[e] == i_pin_req_slot);
    assign request_reserved[e] = draining_r[e] && (reserve_slot_r[e] == i_pin_req_slot);
    assign request_owner[e] = valid_r[e] && (owner_r[e] == i_pin_req_tenant);
    assign query_match[e] = valid_r[e] && (tag_r[e] == i_free_query_slot);
    assign query_reserved[e] = draining_r[e] && (reserve_slot_r[e] == i_free_query_slot);
    assign inval_match[e] = valid_r[e] && (tag_r[e] == i_inval_slot);
  end

  assign victim_eligible = pins_zero & ~(draining_r | protect_r | pending_r | filling_r | zero_r);
  // An entry changes owner only when it is retagged, and then waits for its fill, so leaving
  // out entries with a fill keeps the registered picks of every owner group one-hot.
  assign drain_eligible = valid_r & ~(draining_r | protect_r | zero_r | pending_r | filling_r);
  assign drain_ready = draining_r & pins_zero & ~(filling_r | pending_r | zero_r);

  // Pin decision. A hit takes the entry of the slot unless it drains or is being zeroed. A miss
  // waits while an entry drains for the slot, and otherwise takes the victim picked in the
  // cycle before if that entry can still be taken. Without any victim the cache reserves the
  // drain candidate for the slot.
  assign hit = |request_match;
  assign hit_entry = encode(request_match);
  assign hit_open = |(request_match & ~(draining_r | zero_r | pins_full));
  assign waiting = |request_reserved;
  assign at_cap = tenant_at_cap[i_pin_req_tenant];
  assign own_victims = victim_group_r & request_owner & victim_eligible;
  assign own_drains = drain_group_r & request_owner & drain_eligible;

  always_comb begin
    if (at_cap) begin
      victim_found = |own_victims;
      victim_entry = encode(own_victims);
      no_victim = !(|(victim_group_r & request_owner));
      drain_found = |own_drains;
      drain_entry = encode(own_drains);
    end else begin
      victim_found = victim_valid_r && victim_eligible[position(victim_r)];
      victim_entry = victim_r;
      no_victim = !victim_valid_r;
      drain_found = drain_valid_r && drain_eligible[position(drain_r)];
      drain_entry = drain_r;
    end
  end

  assign o_pin_ack = i_pin_req_valid && (hit ? hit_open : (!waiting && victim_found));
  assign o_pin_entry = hit ? hit_entry : victim_entry;
  assign commit = i_pin_commit && o_pin_ack;
  assign commit_miss = commit && !hit;
  assign reserve = i_pin_req_valid && !hit && !waiting && no_victim && drain_found;

  // events
  assign commit_vec = commit ? decode(o_pin_entry) : '0;
  assign reserve_vec = reserve ? decode(drain_entry) : '0;
  assign retag_vec = drain_ready & ~(drain_ready - 1'b1);
  assign retag = |drain_ready;
  assign retag_entry = encode(retag_vec);
  assign fill_done_vec = fill_done ? decode(fill_entry) : '0;
  assign refused_done_vec = fill_refused ? fill_done_vec : '0;
  assign zero_now = inval_pending_r && !fill_writing;
  assign zero_vec = zero_now ? zero_r : '0;

  // An entry of the freed slot can be taken as a victim in the cycle the invalidation arrives.
  // Its old words are zeroed all the same, its fill waits for that, and only the entries that
  // still hold the slot lose their tag. A retagged entry is the only kind that waits for a fill.
  assign invalidate_vec = zero_vec & ~pending_r;
  assign protect_release = i_free_query_valid ? (query_match & filled_r) : '0;
  assign hold_tick = (hold_count_r == '1);

  always_comb begin
    for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
      unpin_count[e] = '0;
      for (int unsigned p = 0; p < NUM_PIPES; p++) begin
        if (i_unpin_valid[p] && i_unpin_entry[p] == entry_t'(e)) begin
          unpin_count[e] = unpin_count[e] + 1'b1;
        end
      end
    end
  end

  // entry next state
  always_comb begin
    valid_nxt = valid_r;
    filled_nxt = filled_r;
    pending_nxt = pending_r;
    filling_nxt = filling_r;
    draining_nxt = draining_r;
    protect_nxt = protect_r;
    aged_nxt = aged_r;
    refused_nxt = refused_r;
    tag_nxt = tag_r;
    owner_nxt = owner_r;
    reserve_slot_nxt = reserve_slot_r;
    reserve_tenant_nxt = reserve_tenant_r;

    for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
      // invalidation
      if (invalidate_vec[e]) begin
        valid_nxt[e]   = 1'b0;
        filled_nxt[e]  = 1'b0;
        protect_nxt[e] = 1'b0;
      end

      // drained entry taken by its reserved slot, held for that slot's next request
      if (retag_vec[e]) begin
        tag_nxt[e] = reserve_slot_r[e];
        owner_nxt[e] = reserve_tenant_r[e];
        valid_nxt[e] = 1'b1;
        filled_nxt[e] = 1'b0;
        pending_nxt[e] = 1'b1;
        draining_nxt[e] = 1'b0;
        protect_nxt[e] = 1'b1;
        aged_nxt[e] = 1'b0;
        refused_nxt[e] = 1'b0;
      end

      if (reserve_vec[e]) begin
        draining_nxt[e] = 1'b1;
        reserve_slot_nxt[e] = i_pin_req_slot;
        reserve_tenant_nxt[e] = i_pin_req_tenant;
      end

      if (commit_vec[e]) begin
        protect_nxt[e] = 1'b0;
        if (!hit) begin
          tag_nxt[e] = i_pin_req_slot;
          owner_nxt[e] = i_pin_req_tenant;
          valid_nxt[e] = 1'b1;
          filled_nxt[e] = 1'b0;
          pending_nxt[e] = 1'b1;
          refused_nxt[e] = 1'b0;
        end
      end

      // fill
      if (fill_start_vec[e]) begin
        pending_nxt[e] = 1'b0;
        filling_nxt[e] = 1'b1;
      end
      if (fill_done_vec[e]) begin
        filling_nxt[e] = 1'b0;
        filled_nxt[e]  = 1'b1;
      end

      // A refused fill drops the tag, so no later pin hits it and the next pin
      // of the slot refills for its own tenant. Chunks already pinned see the
      // refused bit.
      if (refused_done_vec[e]) begin
        valid_nxt[e]   = 1'b0;
        filled_nxt[e]  = 1'b0;
        protect_nxt[e] = 1'b0;
        refused_nxt[e] = 1'b1;
      end

      // A held entry that its slot never asks for is released after one to two hold periods,
      // so that an abandoned reservation cannot keep an entry or a tenant's cap.
      if (protect_r[e] && filled_r[e] && hold_tick) begin
        if (aged_r[e]) begin
          protect_nxt[e] = 1'b0;
        end else begin
          aged_nxt[e] = 1'b1;
        end
      end
      if (protect_release[e]) begin
        protect_nxt[e] = 1'b0;
      end
    end
  end

  // pins
  always_comb begin
    for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
      pins_left[e] = pins_r[e] - unpin_count[e];
      pins_nxt[e]  = commit_vec[e] ? pins_left[e] + 1'b1 : pins_left[e];
    end
  end

  // entry counts and busy answers per tenant
  assign count_up   = reserve || (commit_miss && !at_cap);
  assign count_down = commit_miss && !at_cap && valid_r[position(victim_r)];

  vb_keycache_tenant #(
      .CACHE_ENTRIES(CACHE_ENTRIES),
      .PIN_W        (PIN_W)
  ) u_tenant (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tenant_cap_cache(i_tenant_cap_cache),
      .i_valid           (valid_r),
      .i_owner           (owner_r),
      .i_pins_left       (pins_left),
      .i_pin_req_tenant  (i_pin_req_tenant),
      .i_commit          (commit),
      .i_count_up        (count_up),
      .i_count_down      (count_down),
      .i_victim          (victim_r),
      .i_retag_vec       (retag_vec),
      .i_fill_refused    (fill_refused),
      .i_fill_done       (fill_done),
      .i_fill_entry      (fill_entry),
      .i_invalidate_ready(zero_r & ~pending_r),
      .i_invalidate_now  (zero_now),
      .o_count           (count),
      .o_at_cap          (tenant_at_cap),
      .o_tenant_busy     (tenant_busy)
  );

  // busy answer to a free query
  always_comb begin
    free_busy_nxt = |(query_match & (~pins_zero | filling_r | pending_r | protect_r)) ||
        |query_reserved;
  end

  // invalidation
  // The key store holds its request until done, so only the first cycle starts one.
  assign inval_start = i_inval_valid && !inval_pending_r && !inval_done_r;

  always_comb begin
    zero_nxt = zero_r;
    if (inval_start) begin
      zero_nxt = inval_match;
    end else if (zero_now) begin
      zero_nxt = '0;
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      filled_r <= '0;
      pending_r <= '0;
      filling_r <= '0;
      draining_r <= '0;
      protect_r <= '0;
      aged_r <= '0;
      zero_r <= '0;
      refused_r <= '0;
      for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
        pins_r[e] <= '0;
      end
      free_busy_r <= 1'b0;
      inval_pending_r <= 1'b0;
      inval_done_r <= 1'b0;
      hold_count_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      filled_r <= filled_nxt;
      pending_r <= pending_nxt;
      filling_r <= filling_nxt;
      draining_r <= draining_nxt;
      protect_r <= protect_nxt;
      aged_r <= aged_nxt;
      zero_r <= zero_nxt;
      refused_r <= refused_nxt;
      pins_r <= pins_nxt;
      free_busy_r <= free_busy_nxt;
      inval_pending_r <= inval_start || (inval_pending_r && !zero_now);
      inval_done_r <= zero_now;
      hold_count_r <= hold_count_r + 1'b1;
    end
  end

  // tags are qualified by the valid and draining bits
  always_ff @(posedge i_clk) begin
    tag_r <= tag_nxt;
    owner_r <= owner_nxt;
    reserve_slot_r <= reserve_slot_nxt;
    reserve_tenant_r <= reserve_tenant_nxt;
  end

  // replacement order and victim picks
  vb_keycache_lru #(
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_lru (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_oldest_valid      (|((invalidate_vec | refused_done_vec) & valid_r)),
      .i_oldest_entry      (encode((invalidate_vec | refused_done_vec) & valid_r)),
      .i_touch_first_valid (retag),
      .i_touch_first_entry (retag_entry),
      .i_touch_second_valid(commit),
      .i_touch_second_entry(o_pin_entry),
      .i_victim_eligible   (victim_eligible),
      .i_drain_eligible    (drain_eligible),
      .i_valid             (valid_r),
      .i_owner             (owner_r),
      .o_victim_valid      (victim_valid_r),
      .o_victim            (victim_r),
      .o_victim_group      (victim_group_r),
      .o_drain_valid       (drain_valid_r),
      .o_drain             (drain_r),
      .o_drain_group       (drain_group_r)
  );

  // fill sequence and round-key store
  vb_keycache_fill #(
      .NUM_PIPES    (NUM_PIPES),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_fill (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_pending          (pending_r),
      .i_zero             (zero_r),
      .i_tag              (tag_r),
      .i_owner            (owner_r),
      .o_start            (fill_start_vec),
      .o_entry            (fill_entry),
      .o_refused          (fill_refused),
      .o_done             (fill_done),
      .o_writing          (fill_writing),
      .o_idle             (fill_idle),
      .o_key_rd_valid     (o_key_rd_valid),
      .i_key_rd_ready     (i_key_rd_ready),
      .o_key_rd_slot      (o_key_rd_slot),
      .o_key_rd_tenant    (o_key_rd_tenant),
      .i_key_rd_data_valid(i_key_rd_data_valid),
      .i_key_rd_error     (i_key_rd_error),
      .i_key_rd_data      (i_key_rd_data),
      .i_zero_vec         (zero_vec),
      .i_rk_entry         (i_rk_entry),
      .i_rk_decrypt       (i_rk_decrypt),
      .o_rk               (o_rk),
      .i_h_rd_entry       (i_h_rd_entry),
      .o_h                (o_h)
  );

  // outputs
  assign o_entry_ready = filled_r;
  assign o_entry_refused = refused_r;
  assign o_tenant_busy = tenant_busy;
  assign o_free_busy = free_busy_r;
  assign o_inval_done = inval_done_r;

`ifndef SYNTHESIS
  logic [CACHE_ENTRIES-1:0] duplicate_slot;
  logic [NUM_TENANTS-1:0] count_mismatch;
  logic [CACHE_ENTRIES-1:0] unpin_underflow;
  logic [NUM_PIPES-1:0] unpin_out_of_range;
  logic [CACHE_ENTRIES-1:0] inval_reserved;

  always_comb begin
    key_slot_t   slot;
    int unsigned entries;
    duplicate_slot = '0;
    for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
      slot = draining_r[e] ? reserve_slot_r[e] : tag_r[e];
      for (int unsigned j = 0; j < CACHE_ENTRIES; j++) begin
        if (j != e && (valid_r[e] || draining_r[e])) begin
          if ((valid_r[j] && !draining_r[j] && tag_r[j] == slot) ||
              (draining_r[j] && reserve_slot_r[j] == slot)) begin
            duplicate_slot[e] = 1'b1;
          end
        end
      end
    end
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      entries = 0;
      for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
        if (valid_r[e] && owner_r[e] == tenant_t'(t)) entries++;
        if (draining_r[e] && reserve_tenant_r[e] == tenant_t'(t)) entries++;
      end
      count_mismatch[t] = (entries != 32'(count[t]));
    end
    for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
      unpin_underflow[e] = (unpin_count[e] > pins_r[e]);
      inval_reserved[e]  = draining_r[e] && (reserve_slot_r[e] == i_inval_slot);
    end
    for (int unsigned p = 0; p < NUM_PIPES; p++) begin
      unpin_out_of_range[p] = i_unpin_valid[p] && 32'(i_unpin_entry[p]) >= CACHE_ENTRIES;
    end
  end

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {valid_r, filled_r, pending_r, filling_r, draining_r, protect_r, zero_r, refused_r}
  ));
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_pin_req_valid,
        i_pin_commit,
        i_unpin_valid,
        i_key_rd_ready,
        i_key_rd_data_valid,
        i_key_rd_error,
        i_inval_valid,
        i_free_query_valid
      }
  ));
  a_commit_with_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pin_commit |-> o_pin_ack);
  a_commit_not_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pin_commit |-> !draining_r[position(
      o_pin_entry
  )] && !zero_r[position(
      o_pin_entry
  )]);
  a_commit_miss_unpinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_miss |-> pins_r[position(
      o_pin_entry
  )] == '0 && !pending_r[position(
      o_pin_entry
  )] && !filling_r[position(
      o_pin_entry
  )]);
  a_unpin_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpin_underflow == '0);
  a_unpin_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpin_out_of_range == '0);
  a_pin_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> pins_r[position(
      o_pin_entry
  )] != PIN_MAX);
  a_ready_not_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (filled_r & (filling_r | pending_r)) == '0);
  a_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (filled_r & ~valid_r) == '0);
  a_one_entry_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) duplicate_slot == '0);
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(request_match));
  a_own_picks_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      own_victims
  ) && $onehot0(
      own_drains
  ));
  a_hit_same_tenant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit && hit |-> owner_r[position(
      o_pin_entry
  )] == i_pin_req_tenant);
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_mismatch == '0);
  a_fill_entry_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fill_idle |-> filling_r[position(
      fill_entry
  )] && !zero_r[position(
      fill_entry
  )]);
  a_filling_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(filling_r));
  a_refused_untagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (refused_r & (valid_r | filled_r | pending_r | filling_r)) == '0);
  a_invalidate_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(invalidate_vec & valid_r));
  a_zero_before_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_start_vec & zero_r) == '0);
  a_inval_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inval_pending_r && !zero_now |-> i_inval_valid);
  a_inval_unused_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inval_start |-> (inval_match & (~pins_zero | filling_r | pending_r | draining_r)) == '0);
  a_inval_not_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inval_start |-> inval_reserved == '0);
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (!i_pin_commit || o_pin_ack);
      assert (!i_pin_commit || !draining_r[position(o_pin_entry)]);
      assert ((filled_r & (filling_r | pending_r)) == '0);
      assert ((request_match & (request_match - 1'b1)) == '0);
      for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
        assert (unpin_count[e] <= pins_r[e]);
        assert (!commit_vec[e] || pins_r[e] != PIN_MAX);
      end
    end
  end
`endif

endmodule
