module vb_sched_count
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES  = 2
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic    [NUM_TENANTS-1:0][ CAP_TAGS_W-1:0] i_cap_read_tags,
    input  logic    [NUM_TENANTS-1:0][BUF_BYTES_W-1:0] i_cap_buf_bytes,
    // grant
    input  logic                                       i_grant,
    input  tenant_t                                    i_grant_tenant,
    input  logic                                       i_grant_has_tag,
    input  logic                                       i_queue_grant,
    input  queue_t                                     i_grant_queue,
    // releases
    input  logic                                       i_tag_free_valid,
    input  tenant_t                                    i_tag_free_tenant,
    input  logic    [  NUM_PIPES-1:0]                  i_land_free_valid,
    input  tenant_t                                    i_land_free_tenant    [NUM_PIPES],
    input  logic                                       i_retire_valid,
    input  queue_t                                     i_retire_queue,
    input  tenant_t                                    i_retire_tenant,
    input  logic                                       i_inline_retire_valid,
    input  tenant_t                                    i_inline_retire_tenant,
    // room under the caps
    output logic    [NUM_TENANTS-1:0]                  o_tag_room,
    output logic    [NUM_TENANTS-1:0]                  o_tag_room_zero,
    output logic    [NUM_TENANTS-1:0]                  o_buf_room,
    // caps unchanged in the cycle before
    output logic    [NUM_TENANTS-1:0]                  o_cap_settled,
    output logic    [NUM_TENANTS-1:0]                  o_tenant_busy,
    // queues with no chunk between grant and retirement
    output logic    [ NUM_QUEUES-1:0]                  o_queue_idle,
    output logic    [ NUM_QUEUES-1:0]                  o_queue_idle_nxt
);

  localparam int unsigned TAG_COUNT_W = CAP_TAGS_W;
  localparam int unsigned SLOT_SHIFT = $clog2(SLOT_CHARGE_BYTES);
  localparam int unsigned SLOT_COUNT_W = BUF_BYTES_W - SLOT_SHIFT;
  localparam int unsigned CHUNK_COUNT_W = 9;
  localparam int unsigned SLOTS_PER_GRANT = 2;
  localparam int unsigned SLOT_DEC_W = $clog2(NUM_PIPES + 3);

  typedef logic [TAG_COUNT_W-1:0] tag_count_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [CHUNK_COUNT_W-1:0] chunk_count_t;

  tag_count_t                     tags_r              [NUM_TENANTS];
  tag_count_t                     tags_nxt            [NUM_TENANTS];
  slot_count_t                    slots_r             [NUM_TENANTS];
  slot_count_t                    slots_nxt           [NUM_TENANTS];
  chunk_count_t                   tenant_chunks_r     [NUM_TENANTS];
  chunk_count_t                   tenant_chunks_nxt   [NUM_TENANTS];

  logic         [NUM_TENANTS-1:0] grant_tenant;
  logic         [NUM_TENANTS-1:0] tag_inc;
  logic         [NUM_TENANTS-1:0] tag_dec;
  logic         [NUM_TENANTS-1:0] chunk_inc;
  logic         [            1:0] chunk_dec           [NUM_TENANTS];
  logic         [ SLOT_DEC_W-1:0] slot_dec            [NUM_TENANTS];
  chunk_count_t                   queue_chunks_r      [ NUM_QUEUES];
  logic         [NUM_TENANTS-1:0] tag_room_r;
  logic         [NUM_TENANTS-1:0] tag_room_nxt;
  logic         [NUM_TENANTS-1:0] tag_room_zero_r;
  logic         [NUM_TENANTS-1:0] tag_room_zero_nxt;
  logic         [NUM_TENANTS-1:0] buf_room_r;
  logic         [NUM_TENANTS-1:0] buf_room_nxt;
  logic         [ CAP_TAGS_W-1:0] cap_tags_seen_r     [NUM_TENANTS];
  logic         [BUF_BYTES_W-1:0] cap_bytes_seen_r    [NUM_TENANTS];
  logic         [NUM_TENANTS-1:0] cap_same;
  logic         [NUM_TENANTS-1:0] cap_same_r;
  logic         [ NUM_QUEUES-1:0] queue_inc;
  logic         [ NUM_QUEUES-1:0] queue_dec;
  tag_count_t                     tags_kept           [NUM_TENANTS];
  tag_count_t                     tags_taken          [NUM_TENANTS];
  slot_count_t                    slots_kept          [NUM_TENANTS];
  slot_count_t                    slots_taken         [NUM_TENANTS];
  logic         [NUM_TENANTS-1:0] tag_room_kept;
  logic         [NUM_TENANTS-1:0] tag_room_taken;
  logic         [NUM_TENANTS-1:0] tag_room_zero_kept;
  logic         [NUM_TENANTS-1:0] tag_room_zero_taken;
  logic         [NUM_TENANTS-1:0] buf_room_kept;
  logic         [NUM_TENANTS-1:0] buf_room_taken;

  // tenant events
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      grant_tenant[t] = i_grant_tenant == tenant_t'(t);
      tag_inc[t] = i_grant && i_grant_has_tag && grant_tenant[t];
      tag_dec[t] = i_tag_free_valid && i_tag_free_tenant == tenant_t'(t);
      chunk_inc[t] = i_grant && grant_tenant[t];
      chunk_dec[t] = 2'(i_retire_valid && i_retire_tenant == tenant_t'(t)) +
          2'(i_inline_retire_valid && i_inline_retire_tenant == tenant_t'(t));
      slot_dec[t] = SLOT_DEC_W'(chunk_dec[t]);
      for (int p = 0; p < NUM_PIPES; p++) begin
        slot_dec[t] += SLOT_DEC_W'(i_land_free_valid[p] && i_land_free_tenant[p] == tenant_t'(t));
      end
    end
  end

  // next counts without and with the grant of this cycle
  // The grant arrives late in the cycle, so both counts and their room flags
  // are formed ahead of it and the grant only selects.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tags_kept[t] = tags_r[t] - tag_count_t'(tag_dec[t]);
      tags_taken[t] = tags_kept[t] + tag_count_t'(i_grant_has_tag && grant_tenant[t]);
      slots_kept[t] = slots_r[t] - slot_count_t'(slot_dec[t]);
      slots_taken[t] = slots_kept[t] + (grant_tenant[t] ? slot_count_t'(SLOTS_PER_GRANT) : '0);
      tags_nxt[t] = chunk_inc[t] ? tags_taken[t] : tags_kept[t];
      slots_nxt[t] = chunk_inc[t] ? slots_taken[t] : slots_kept[t];
      tenant_chunks_nxt[t] = tenant_chunks_r[t] + chunk_count_t'(chunk_inc[t]) -
          chunk_count_t'(chunk_dec[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tags_r[t] <= '0;
        slots_r[t] <= '0;
        tenant_chunks_r[t] <= '0;
      end
    end else begin
      tags_r <= tags_nxt;
      slots_r <= slots_nxt;
      tenant_chunks_r <= tenant_chunks_nxt;
    end
  end

  // chunks in flight per queue
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_inc[q] = i_queue_grant && i_grant_queue == queue_t'(q);
      queue_dec[q] = i_retire_valid && i_retire_queue == queue_t'(q);
      o_queue_idle[q] = queue_chunks_r[q] == '0;
      o_queue_idle_nxt[q] = !queue_inc[q] &&
          (o_queue_idle[q] || (queue_chunks_r[q] == chunk_count_t'(1) && queue_dec[q]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_chunks_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_inc[q] != queue_dec[q]) begin
          queue_chunks_r[q] <= queue_inc[q] ? queue_chunks_r[q] + 1'b1 : queue_chunks_r[q] - 1'b1;
        end
      end
    end
  end

  // cap room after one more grant
  // The flags are registered from the next counts, which keeps the counts
  // and their compares out of the picks. They are computed with the caps of
  // the cycle before, so a tenant whose cap has just been written has no room
  // for one cycle. The copies of the caps reset to zero, so after reset only
  // a tenant without caps has room in the first cycle.
  function automatic logic tag_room_of(tag_count_t tags, logic [CAP_TAGS_W-1:0] cap, logic zero);
    return cap == '0 || (zero ? tags <= cap : tags < cap);
  endfunction

  // A tenant that holds no slot has room for one grant under any cap, so a
  // cap below two slots admits one chunk at a time instead of none.
  function automatic logic buf_room_of(slot_count_t slots, logic [BUF_BYTES_W-1:0] cap);
    return cap == '0 || slots == '0 || (SLOT_COUNT_W + 1)'(slots) +
        (SLOT_COUNT_W + 1)'(SLOTS_PER_GRANT) <= (SLOT_COUNT_W + 1)'(cap[BUF_BYTES_W-1:SLOT_SHIFT]);
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tag_room_zero_kept[t] = tag_room_of(tags_kept[t], i_cap_read_tags[t], 1'b1);
      tag_room_zero_taken[t] = tag_room_of(tags_taken[t], i_cap_read_tags[t], 1'b1);
      tag_room_kept[t] = tag_room_of(tags_kept[t], i_cap_read_tags[t], 1'b0);
      tag_room_taken[t] = tag_room_of(tags_taken[t], i_cap_read_tags[t], 1'b0);
      buf_room_kept[t] = buf_room_of(slots_kept[t], i_cap_buf_bytes[t]);
      buf_room_taken[t] = buf_room_of(slots_taken[t], i_cap_buf_bytes[t]);
      tag_room_zero_nxt[t] = chunk_inc[t] ? tag_room_zero_taken[t] : tag_room_zero_kept[t];
      tag_room_nxt[t] = chunk_inc[t] ? tag_room_taken[t] : tag_room_kept[t];
      buf_room_nxt[t] = chunk_inc[t] ? buf_room_taken[t] : buf_room_kept[t];
      cap_same[t] = cap_tags_seen_r[t] == i_cap_read_tags[t] &&
          cap_bytes_seen_r[t] == i_cap_buf_bytes[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_room_r <= '1;
      tag_room_zero_r <= '1;
      buf_room_r <= '1;
      cap_same_r <= '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cap_tags_seen_r[t]  <= '0;
        cap_bytes_seen_r[t] <= '0;
      end
    end else begin
      tag_room_r <= tag_room_nxt;
      tag_room_zero_r <= tag_room_zero_nxt;
      buf_room_r <= buf_room_nxt;
      cap_same_r <= cap_same;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cap_tags_seen_r[t]  <= i_cap_read_tags[t];
        cap_bytes_seen_r[t] <= i_cap_buf_bytes[t];
      end
    end
  end

  assign o_tag_room = tag_room_r & cap_same;
  assign o_tag_room_zero = tag_room_zero_r & cap_same;
  assign o_buf_room = buf_room_r & cap_same;
  assign o_cap_settled = cap_same_r;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      o_tenant_busy[t] = tags_r[t] != '0 || slots_r[t] != '0 || tenant_chunks_r[t] != '0;
    end
  end

`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_check
    a_tags_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_dec[t] |-> tags_r[t] != '0);
    a_tags_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tag_inc[t] |-> 32'(tags_r[t]) < DATA_READ_TAGS);
    a_slots_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(slot_dec[t]) <= 32'(slots_r[t]));
    a_slots_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chunk_inc[t] |-> 32'(slots_r[t]) + SLOTS_PER_GRANT < (1 << SLOT_COUNT_W));
    a_chunks_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(chunk_dec[t]) <= 32'(tenant_chunks_r[t]));
    a_chunks_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chunk_inc[t] |-> tenant_chunks_r[t] != '1);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    a_queue_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_dec[q] |-> queue_chunks_r[q] != '0);
    a_queue_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_inc[q] |-> queue_chunks_r[q] != '1);
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_room_check
    a_tag_room_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tag_room[t] == (cap_same[t] && (i_cap_read_tags[t] == '0 ||
        tags_r[t] < i_cap_read_tags[t])));
    a_tag_room_zero_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tag_room_zero[t] == (cap_same[t] && (i_cap_read_tags[t] == '0 ||
        tags_r[t] <= i_cap_read_tags[t])));
    a_buf_room_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_buf_room[t] == (cap_same[t] && (i_cap_buf_bytes[t] == '0 || slots_r[t] == '0 ||
        (32'(slots_r[t]) + SLOTS_PER_GRANT) * SLOT_CHARGE_BYTES <=
        32'(i_cap_buf_bytes[t]) / SLOT_CHARGE_BYTES * SLOT_CHARGE_BYTES)));
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_cap_check
    a_tag_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tag_inc[t] && i_cap_read_tags[t] != '0 |->
        tags_r[t] < i_cap_read_tags[t]);
    a_buf_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chunk_inc[t] && i_cap_buf_bytes[t] != '0 |->
        slots_r[t] == '0 || (32'(slots_r[t]) + SLOTS_PER_GRANT) * SLOT_CHARGE_BYTES <=
        32'(i_cap_buf_bytes[t]));
  end
`endif

endmodule
