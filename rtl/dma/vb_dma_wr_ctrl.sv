module vb_dma_wr_ctrl
  import vb_pkg::*;
  import vb_dma_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // finished output slots
    input  logic         [  NUM_PIPES-1:0] i_out_done_valid,
    input  out_done_t                      i_out_done       [NUM_PIPES],
    // tenant resets in progress
    input  logic         [NUM_TENANTS-1:0] i_treset_active,
    // destination mapping
    output logic                           o_dst_req_valid,
    input  logic                           i_dst_req_ready,
    output dst_req_t                       o_dst_req,
    input  logic         [ MAX_QUEUES-1:0] i_dst_queue_ready,
    input  logic         [      QUEUE_W:0] i_dst_park_count,
    output logic         [ MAX_QUEUES-1:0] o_dst_queue_hold,
    output logic         [NUM_TENANTS-1:0] o_tenant_wait,
    output logic         [NUM_TENANTS-1:0] o_tenant_slow,
    input  logic                           i_dst_seg_valid,
    output logic                           o_dst_seg_ready,
    input  dst_seg_t                       i_dst_seg,
    // data writes
    output logic                           o_burst_valid,
    input  logic                           i_burst_ready,
    output write_burst_t                   o_burst,
    output logic                           o_desc_valid,
    input  logic                           i_desc_ready,
    output write_desc_t                    o_desc,
    // output slots released without writes
    output logic                           o_slot_free_valid,
    output pipe_t                          o_slot_free_pipe,
    output out_t                           o_slot_free_slot,
    // write address handshakes and write responses
    input  logic                           i_aw_fire,
    input  logic         [   AXI_ID_W-1:0] i_aw_id,
    input  logic                           i_data_done_valid,
    input  write_tag_t                     i_data_done_tag,
    input  logic                           i_m_bvalid,
    output logic                           o_m_bready,
    input  logic         [   AXI_ID_W-1:0] i_m_bid,
    input  logic         [            1:0] i_m_bresp,
    // retirement
    output logic                           o_retire_valid,
    output retire_t                        o_retire,
    // control write responses
    output logic                           o_cw_rsp_valid,
    output ctrl_tag_t                      o_cw_rsp_tag,
    output axi_resp_e                      o_cw_rsp_resp,
    // queues whose tenant is held or stalled at its take limit
    output logic         [ MAX_QUEUES-1:0] o_write_wait,
    // status
    output logic         [NUM_TENANTS-1:0] o_tenant_busy,
    output logic                           o_log_valid,
    output log_event_t                     o_log
);

  localparam int unsigned BURST_DEPTH = 3;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned HELD_DEPTH = 4;
  localparam logic [AXI_ID_W-CTRL_WRITE_TAG_W-1:0] CTRL_ID_HIGH =
      CTRL_ID_BASE[AXI_ID_W-1:CTRL_WRITE_TAG_W];

  // take stage
  logic                                         take_load;
  logic                                         read_valid;
  held_t                                        read_record;
  logic                                         unused_held_ready;
  logic                                         unused_held_express;
  logic         [     $clog2(HELD_DEPTH+1)-1:0] held_count;
  logic                                         held_valid;
  held_t                                        held_entry;
  out_done_t                                    held;
  logic                                         held_take_write;
  pipe_t                                        held_pipe;
  status_e                                      job_status;
  logic                                         held_writes;
  status_e                                      held_status;
  logic                                         held_go;
  retire_t                                      alloc_info;

  // job write errors
  status_e                                      job_error_r         [       MAX_JOBS];

  // destination requests and segments
  dst_req_t                                     dst_req_in;
  logic                                         dst_req_ready;
  logic         [                NUM_PIPES-1:0] slot_set;
  slot_wait_t                                   slot_wait_r         [      NUM_PIPES] [OUT_SLOTS];
  slot_wait_t                                   seg_wait;
  logic         [                OUT_SLOTS-1:0] seg_seen_r          [      NUM_PIPES];
  logic                                         seg_first;
  logic         [            TAKE_RELEASES-1:0] release_valid;
  queue_t                                       release_queue       [  TAKE_RELEASES];
  logic                                         seg_valid;
  // segments come back in request order, so their slot is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  dst_seg_t                                     seg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         seg_burst;
  logic                                         seg_end;
  logic                                         seg_needs_desc;
  logic                                         seg_go;
  logic         [         LANE_W+OUT_LEN_W-1:0] seg_last_byte;
  logic         [              WRITE_LEN_W-1:0] seg_last_beat;
  write_burst_t                                 burst_in;
  logic                                         burst_ready;
  write_desc_t                                  desc_in;
  logic                                         desc_ready;
  logic                                         tag_avail;
  write_tag_t                                   tag_id;
  write_tag_t                                   tag_release         [              1];
  record_t                                      tag_entry_r         [DATA_WRITE_TAGS];
  job_t                                         tag_job_r           [DATA_WRITE_TAGS];
  tenant_t                                      tag_tenant_r        [DATA_WRITE_TAGS];
  logic         [              TAG_COUNT_W-1:0] tenant_tags_r       [    NUM_TENANTS];
  logic         [              TAG_COUNT_W-1:0] tenant_tags_nxt     [    NUM_TENANTS];
  logic         [              NUM_TENANTS-1:0] tenant_full_nxt;
  logic         [          DATA_WRITE_TAGS-1:0] tag_sent_r;
  logic         [              WRITE_AGE_W-1:0] tag_age_r           [DATA_WRITE_TAGS];
  logic         [ $clog2(WRITE_AGE_PERIOD)-1:0] age_tick_r;
  logic         [              NUM_TENANTS-1:0] tenant_stalled_nxt;
  logic         [              NUM_TENANTS-1:0] tenant_stalled_r;
  logic         [              NUM_TENANTS-1:0] tenant_stall_soon;
  logic         [              NUM_TENANTS-1:0] tenant_late_nxt;
  logic         [              NUM_TENANTS-1:0] tenant_late_r;
  logic         [              NUM_TENANTS-1:0] tenant_slow_nxt;
  logic         [              NUM_TENANTS-1:0] tenant_slow_r;
  logic         [              NUM_TENANTS-1:0] tenant_resp;

  // destination hold
  logic                                         seg_in;
  tenant_t                                      seg_in_tenant;
  logic         [              TAG_COUNT_W-1:0] issued_r            [    NUM_TENANTS];
  logic         [              TAG_COUNT_W-1:0] issued_nxt          [    NUM_TENANTS];
  logic         [              NUM_TENANTS-1:0] hold_state_r;
  logic         [              NUM_TENANTS-1:0] hold_state_nxt;
  logic         [              NUM_TENANTS-1:0] tenant_hold_nxt;
  logic         [              NUM_TENANTS-1:0] tenant_wait_nxt;
  logic         [              NUM_TENANTS-1:0] tenant_wait_r;
  logic         [              TAG_COUNT_W-1:0] issued_total_r;
  logic         [              TAG_COUNT_W-1:0] issued_total_nxt;
  logic                                         reserve_state_r;
  logic                                         reserve_state_nxt;
  logic         [              NUM_TENANTS-1:0] reserve_hold_nxt;

  // record table
  logic                                         record_space;
  record_t                                      record_entry;
  job_t                                         seg_job;
  job_t                                         resp_job;

  // write responses
  logic                                         resp_valid_r;
  logic         [                 AXI_ID_W-1:0] resp_id_r;
  logic         [                          1:0] resp_code_r;
  write_tag_t                                   resp_tag;
  ctrl_tag_t                                    resp_ctrl_tag;
  logic                                         resp_data_hit;
  logic                                         resp_ctrl_hit;
  logic                                         resp_stray;
  status_e                                      resp_status;
  logic         [          DATA_WRITE_TAGS-1:0] data_wait_r;
  logic         [          CTRL_WRITE_TAGS-1:0] ctrl_wait_r;
  logic                                         log_valid_r;
  logic         [                 AXI_ID_W-1:0] log_id_r;

  // tenants
  logic         [                RECORDS_W-1:0] tenant_records_r    [    NUM_TENANTS];
  logic         [              NUM_TENANTS-1:0] tenant_busy_r;
  logic         [$clog2(DATA_WRITE_TAGS+1)-1:0] tag_free_count;

  // occupancies the control does not need
  logic         [    $clog2(BURST_DEPTH+1)-1:0] unused_burst_count;
  logic         [     $clog2(DESC_DEPTH+1)-1:0] unused_desc_count;

  // take from the queue lists in handover order
  vb_dma_wr_take #(
      .NUM_PIPES(NUM_PIPES)
  ) u_take (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_done_valid (i_out_done_valid),
      .i_out_done       (i_out_done),
      .i_treset_active  (i_treset_active),
      .i_tenant_full_nxt(tenant_full_nxt),
      .i_tenant_hold_nxt(tenant_hold_nxt),
      .i_tenant_wait_nxt(tenant_wait_nxt),
      .i_dst_accept     (o_dst_req_valid && i_dst_req_ready),
      .i_seg_first      (seg_first),
      .i_retire_valid   (o_retire_valid),
      .i_retire_tenant  (o_retire.tenant),
      .i_dst_queue_ready(i_dst_queue_ready),
      .i_dst_park_count (i_dst_park_count),
      .i_release_valid  (release_valid),
      .i_release_queue  (release_queue),
      .i_load           (take_load),
      .o_held_valid     (read_valid),
      .o_held           (read_record),
      .o_dst_queue_hold (o_dst_queue_hold),
      .o_write_wait     (o_write_wait)
  );

  // The take sends a record only when the held FIFO has room for it and the
  // one being read, so it does not wait on the held register's outcome.
  assign take_load = 32'(held_count) + 32'(read_valid) < HELD_DEPTH;

  vb_fifo #(
      .DEPTH(HELD_DEPTH),
      .WIDTH($bits(held_t))
  ) u_held (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid),
      .o_ready(unused_held_ready),
      .i_data (read_record),
      .o_valid(held_valid),
      .i_ready(held_go),
      .o_data (held_entry),
      .o_count(held_count)
  );

  assign held = held_entry.record;

  // the class of a record matters only to the take's order
  assign unused_held_express = held.express;
  assign held_take_write = held_entry.write;
  assign held_pipe = held_entry.pipe;

  // A record writes only when it has bytes, is not discarded, its tenant is
  // not resetting, and neither it nor an earlier chunk of its job has failed.
  // One taken as writing nothing stays so, because its queue was not checked
  // for a free destination request.
  assign job_status = held.first ? ST_OK : job_error_r[held.job];
  assign held_writes = held_take_write && (held.bytes != '0) && !held.discard &&
      (held.status == ST_OK) && (job_status == ST_OK) && !i_treset_active[held.tenant];
  assign held_status = (held.status != ST_OK) ? held.status : job_status;
  assign held_go = held_valid && record_space && (!held_writes || dst_req_ready);

  assign alloc_info.job = held.job;
  assign alloc_info.queue = held.queue;
  assign alloc_info.tenant = held.tenant;
  assign alloc_info.status = held_writes ? ST_OK : held_status;
  assign alloc_info.last = held.last;

  assign o_slot_free_valid = held_go && !held_writes;
  assign o_slot_free_pipe = held_pipe;
  assign o_slot_free_slot = held.slot;

  // destination request and the output slot waiting for its segments
  assign dst_req_in.queue = held.queue;
  assign dst_req_in.job = held.job;
  assign dst_req_in.bytes = held.bytes;
  assign dst_req_in.slot.pipe = held_pipe;
  assign dst_req_in.slot.index = held.slot;

  vb_skid #(
      .WIDTH($bits(dst_req_t))
  ) u_dst_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(held_go && held_writes),
      .o_ready(dst_req_ready),
      .i_data (dst_req_in),
      .o_valid(o_dst_req_valid),
      .i_ready(i_dst_req_ready),
      .o_data (o_dst_req)
  );

  // A slot's entry is written at its request, and its segments come back
  // only after the request, so the write never meets a read of the slot.
  assign seg_wait = slot_wait_r[seg.slot.pipe][seg.slot.index];

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_slot_wait
    assign slot_set[p] = held_go && held_writes && (held_pipe == pipe_t'(p));

    always_ff @(posedge i_clk) begin
      if (seg_go && (seg.slot.pipe == pipe_t'(p))) begin
        slot_wait_r[p][seg.slot.index].offset <= seg_wait.offset + seg.len;
      end
      if (slot_set[p]) begin
        slot_wait_r[p][held.slot].entry <= record_entry;
        slot_wait_r[p][held.slot].job <= held.job;
        slot_wait_r[p][held.slot].queue_id <= held.queue;
        slot_wait_r[p][held.slot].tenant <= held.tenant;
        slot_wait_r[p][held.slot].offset <= '0;
      end
    end
  end

  // first segment of each request, as it enters the skid
  assign seg_first = i_dst_seg_valid && o_dst_seg_ready &&
      !seg_seen_r[i_dst_seg.slot.pipe][i_dst_seg.slot.index];

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_seg_seen
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seg_seen_r[p] <= '0;
      end else begin
        if (slot_set[p]) begin
          seg_seen_r[p][held.slot] <= 1'b0;
        end
        if (i_dst_seg_valid && o_dst_seg_ready && (i_dst_seg.slot.pipe == pipe_t'(p))) begin
          seg_seen_r[p][i_dst_seg.slot.index] <= 1'b1;
        end
      end
    end
  end

  // a queue may send its next request once this one has ended
  assign release_valid[0] = held_go && held_take_write && !held_writes;
  assign release_queue[0] = held.queue;
  assign release_valid[1] = seg_go && seg_end;
  assign release_queue[1] = seg_wait.queue_id;

  // segments
  vb_skid #(
      .WIDTH($bits(dst_seg_t))
  ) u_seg_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_dst_seg_valid),
      .o_ready(o_dst_seg_ready),
      .i_data (i_dst_seg),
      .o_valid(seg_valid),
      .i_ready(seg_go),
      .o_data (seg)
  );

  // One burst per segment with bytes. A segment that ends the record also
  // carries the slot release to the data path, behind the slot's last read.
  assign seg_burst = !seg.error && (seg.len != '0);
  assign seg_end = seg.last || seg.error;
  assign seg_needs_desc = seg_burst || seg_end;
  assign seg_go = seg_valid && (!seg_needs_desc || desc_ready) &&
      (!seg_burst || (tag_avail && burst_ready));

  assign seg_last_byte = (LANE_W + OUT_LEN_W)'(seg.addr[LANE_W-1:0]) +
      (LANE_W + OUT_LEN_W)'(seg.len) - 1'b1;
  assign seg_last_beat = WRITE_LEN_W'(seg_last_byte >> BEAT_SHIFT);

  assign burst_in.tag = tag_id;
  assign burst_in.line = seg.addr[ADDR_W-1:BEAT_SHIFT];
  assign burst_in.len = seg_last_beat;

  assign desc_in.empty = !seg_burst;
  assign desc_in.record_end = seg_end;
  assign desc_in.pipe = seg.slot.pipe;
  assign desc_in.slot = seg.slot.index;
  // signed output byte under lane 0 of the first beat
  assign desc_in.start = WINDOW_BYTE_W'(seg_wait.offset) - WINDOW_BYTE_W'(seg.addr[LANE_W-1:0]);
  assign desc_in.lane = seg.addr[LANE_W-1:0];
  assign desc_in.len = seg.len;
  assign desc_in.last_beat = seg_last_beat;

  vb_fifo #(
      .DEPTH(BURST_DEPTH),
      .WIDTH($bits(write_burst_t))
  ) u_burst_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(seg_go && seg_burst),
      .o_ready(burst_ready),
      .i_data (burst_in),
      .o_valid(o_burst_valid),
      .i_ready(i_burst_ready),
      .o_data (o_burst),
      .o_count(unused_burst_count)
  );

  vb_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(write_desc_t))
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(seg_go && seg_needs_desc),
      .o_ready(desc_ready),
      .i_data (desc_in),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(unused_desc_count)
  );

  // data write tags, released on the write response
  vb_dma_free_list #(
      .COUNT (DATA_WRITE_TAGS),
      .ID_W  (DATA_WRITE_TAG_W),
      .BASE  (0),
      .PUSHES(1)
  ) u_tag_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_avail     (tag_avail),
      .o_id        (tag_id),
      .i_pop       (seg_go && seg_burst),
      .i_push      (resp_data_hit),
      .i_push_id   (tag_release),
      .o_free_count(tag_free_count)
  );

  always_ff @(posedge i_clk) begin
    if (seg_go && seg_burst) begin
      tag_entry_r[tag_id]  <= seg_wait.entry;
      tag_job_r[tag_id]    <= seg_wait.job;
      tag_tenant_r[tag_id] <= seg_wait.tenant;
    end
  end

  // Age of each tag from the last W beat of its burst until its response. It
  // is also cleared when the tag is taken, so a late tag never marks its next
  // tenant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_sent_r <= '0;
      age_tick_r <= '0;
      for (int k = 0; k < DATA_WRITE_TAGS; k++) begin
        tag_age_r[k] <= '0;
      end
    end else begin
      age_tick_r <= age_tick_r + 1'b1;
      for (int k = 0; k < DATA_WRITE_TAGS; k++) begin
        if ((seg_go && seg_burst && (tag_id == write_tag_t'(k))) ||
            (resp_data_hit && (resp_tag == write_tag_t'(k)))) begin
          tag_sent_r[k] <= 1'b0;
          tag_age_r[k]  <= '0;
        end else begin
          if (i_data_done_valid && (i_data_done_tag == write_tag_t'(k))) begin
            tag_sent_r[k] <= 1'b1;
          end
          if (tag_sent_r[k] && (age_tick_r == '1) && (32'(tag_age_r[k]) < WRITE_STALL_TICKS)) begin
            tag_age_r[k] <= tag_age_r[k] + 1'b1;
          end
        end
      end
    end
  end

  // A tenant with a late response is stalled, and one with a tag a step
  // short of it can be stalled from the next cycle.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_stalled_nxt[t] = 1'b0;
      tenant_stall_soon[t]  = 1'b0;
      tenant_late_nxt[t]    = 1'b0;
      for (int k = 0; k < DATA_WRITE_TAGS; k++) begin
        if (tag_sent_r[k] && (tag_tenant_r[k] == tenant_t'(t))) begin
          tenant_late_nxt[t] = tenant_late_nxt[t] || (32'(tag_age_r[k]) >= WRITE_LATE_TICKS);
          tenant_stalled_nxt[t] = tenant_stalled_nxt[t] || (32'(tag_age_r[k]) == WRITE_STALL_TICKS);
          tenant_stall_soon[t] = tenant_stall_soon[t] ||
              (32'(tag_age_r[k]) == WRITE_STALL_TICKS - 1);
        end
      end
      tenant_stall_soon[t] = tenant_stall_soon[t] && (age_tick_r == '1);
      tenant_resp[t] = resp_data_hit && (tag_tenant_r[resp_tag] == tenant_t'(t));
      // The slow flag is set while a tag of the tenant is late and outlives
      // it, so that a slow tenant keeps its lower buffer cap between the waves
      // of its responses. A response within WRITE_LATE_TICKS age periods of
      // its data or a reset of the tenant clears it once no tag is late.
      tenant_slow_nxt[t] = tenant_late_nxt[t] || (tenant_slow_r[t] && !i_treset_active[t] &&
          !(tenant_resp[t] && (32'(tag_age_r[resp_tag]) < WRITE_LATE_TICKS)));
    end
  end

  // Write tags held per tenant. A tenant at its limit gets no new record
  // taken, and a stalled tenant has a lower limit, so a tenant whose writes
  // answer slowly leaves tags for the others. The flag is registered in the
  // take, because the take's pick would leave too little of the cycle to an
  // input.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_tags_nxt[t] = tenant_tags_r[t] +
          TAG_COUNT_W'(seg_go && seg_burst && (seg_wait.tenant == tenant_t'(t))) -
          TAG_COUNT_W'(tenant_resp[t]);
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_full_nxt[t] = (32'(tenant_tags_nxt[t]) >= TENANT_WRITE_TAGS) ||
          (tenant_stalled_r[t] && (32'(tenant_tags_nxt[t]) >= STALLED_WRITE_TAGS)) ||
          reserve_hold_nxt[t];
    end
  end

  // Segments with bytes issued per tenant, from the segment skid to the write
  // response. A record over small destination elements can make more bursts
  // than the carry allows, so the mapper parks the requests of a tenant near
  // its ceiling. The mapper's output register holds one segment not yet
  // counted, so the hold is set one below the ceiling.
  assign o_tenant_wait = tenant_wait_r;
  assign o_tenant_slow = tenant_slow_r;

  assign seg_in = i_dst_seg_valid && o_dst_seg_ready && !i_dst_seg.error && (i_dst_seg.len != '0);
  assign seg_in_tenant = slot_wait_r[i_dst_seg.slot.pipe][i_dst_seg.slot.index].tenant;

  // Shared reserve. While the issued total leaves WRITE_TAGS_RESERVED or
  // fewer tags, every tenant with WRITE_TAGS_SMALL or more issued is held and
  // gets no writing record taken. The reserve is released once the total is
  // WRITE_HOLD_ROOM below, and a tenant that falls below WRITE_TAGS_SMALL is
  // released at once.
  assign issued_total_nxt = issued_total_r + TAG_COUNT_W'(seg_in) - TAG_COUNT_W'(resp_data_hit);
  assign reserve_state_nxt = (32'(issued_total_nxt) >= DATA_WRITE_TAGS - WRITE_TAGS_RESERVED) ||
      (reserve_state_r &&
       (32'(issued_total_nxt) > DATA_WRITE_TAGS - WRITE_TAGS_RESERVED - WRITE_HOLD_ROOM));

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      int unsigned ceiling;
      issued_nxt[t] = issued_r[t] + TAG_COUNT_W'(seg_in && (seg_in_tenant == tenant_t'(t))) -
          TAG_COUNT_W'(tenant_resp[t]);
      // A tenant in reset takes no new record, and holding it at the small
      // count would stretch its drain, so it is held at the stalled count.
      reserve_hold_nxt[t] = reserve_state_nxt && (i_treset_active[t] ?
          (32'(issued_nxt[t]) >= STALLED_WRITE_TAGS) :
          ((32'(issued_nxt[t]) >= WRITE_TAGS_SMALL) || tenant_late_r[t]));
      ceiling = tenant_stalled_nxt[t] ? STALLED_WRITE_TAGS + WRITE_TAG_CARRY :
          TENANT_WRITE_TAGS + WRITE_TAG_CARRY;
      hold_state_nxt[t] = (32'(issued_nxt[t]) >= ceiling - 1) ||
          (hold_state_r[t] && (32'(issued_nxt[t]) > ceiling - 1 - WRITE_HOLD_ROOM));
      // The stalled ceiling is applied a cycle early, so that no segment is
      // decided on the flowing ceiling in the cycle in which the next stall
      // flag rises. It is kept out of the hold state, since most such steps
      // stall nothing.
      tenant_hold_nxt[t] = hold_state_nxt[t] || reserve_hold_nxt[t] || (tenant_stall_soon[t] &&
          (32'(issued_nxt[t]) >= STALLED_WRITE_TAGS + WRITE_TAG_CARRY - 1));
      tenant_wait_nxt[t] = tenant_hold_nxt[t] ||
          (tenant_stalled_r[t] && (32'(tenant_tags_nxt[t]) >= STALLED_WRITE_TAGS));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tenant_tags_r[t] <= '0;
        issued_r[t] <= '0;
      end
      tenant_stalled_r <= '0;
      tenant_late_r <= '0;
      tenant_slow_r <= '0;
      tenant_wait_r <= '0;
      hold_state_r <= '0;
      issued_total_r <= '0;
      reserve_state_r <= 1'b0;
    end else begin
      tenant_tags_r    <= tenant_tags_nxt;
      issued_r         <= issued_nxt;
      tenant_stalled_r <= tenant_stalled_nxt;
      tenant_late_r <= tenant_late_nxt;
      tenant_slow_r <= tenant_slow_nxt;
      tenant_wait_r <= tenant_wait_nxt;
      hold_state_r     <= hold_state_nxt;
      issued_total_r   <= issued_total_nxt;
      reserve_state_r  <= reserve_state_nxt;
    end
  end

  // write responses are registered before the lookup
  assign o_m_bready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= 1'b0;
    end else begin
      resp_valid_r <= i_m_bvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_bvalid) begin
      resp_id_r   <= i_m_bid;
      resp_code_r <= i_m_bresp;
    end
  end

  assign resp_tag = write_tag_t'(resp_id_r);
  assign resp_ctrl_tag = ctrl_tag_t'(resp_id_r[CTRL_WRITE_TAG_W-1:0]);
  assign resp_data_hit = resp_valid_r && (resp_id_r[AXI_ID_W-1:DATA_WRITE_TAG_W] == '0) &&
      data_wait_r[resp_tag];
  assign resp_ctrl_hit = resp_valid_r && (resp_id_r[AXI_ID_W-1:CTRL_WRITE_TAG_W] == CTRL_ID_HIGH) &&
      ctrl_wait_r[resp_ctrl_tag[CTRL_WRITE_TAG_W-1:0]];
  assign resp_stray = resp_valid_r && !resp_data_hit && !resp_ctrl_hit;
  assign resp_status = resp_code_r[0] ? ST_WRITE_DECERR : ST_WRITE_SLVERR;
  assign tag_release[0] = resp_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_wait_r <= '0;
      ctrl_wait_r <= '0;
      log_valid_r <= 1'b0;
    end else begin
      if (i_aw_fire && (i_aw_id[AXI_ID_W-1:DATA_WRITE_TAG_W] == '0)) begin
        data_wait_r[write_tag_t'(i_aw_id)] <= 1'b1;
      end
      if (i_aw_fire && (i_aw_id[AXI_ID_W-1:CTRL_WRITE_TAG_W] == CTRL_ID_HIGH)) begin
        ctrl_wait_r[i_aw_id[CTRL_WRITE_TAG_W-1:0]] <= 1'b1;
      end
      if (resp_data_hit) begin
        data_wait_r[resp_tag] <= 1'b0;
      end
      if (resp_ctrl_hit) begin
        ctrl_wait_r[resp_ctrl_tag[CTRL_WRITE_TAG_W-1:0]] <= 1'b0;
      end
      log_valid_r <= resp_stray;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resp_stray) begin
      log_id_r <= resp_id_r;
    end
  end

  assign o_log_valid = log_valid_r && i_rst_n;
  assign o_log.code = LOG_UNEXPECTED_B;
  assign o_log.queue = '0;
  assign o_log.detail = 16'(log_id_r);

  assign o_cw_rsp_valid = resp_ctrl_hit && i_rst_n;
  assign o_cw_rsp_tag = resp_ctrl_tag;
  assign o_cw_rsp_resp = axi_resp_e'(resp_code_r);

  // record table and per-queue retirement
  vb_dma_records u_records (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_space       (record_space),
      .o_entry       (record_entry),
      .i_alloc       (held_go),
      .i_alloc_info  (alloc_info),
      .i_alloc_done  (!held_writes),
      .i_seg_valid   (seg_go),
      .i_seg_entry   (seg_wait.entry),
      .i_seg_burst   (seg_burst),
      .i_seg_end     (seg_end),
      .i_seg_error   (seg.error),
      .i_seg_status  (seg.status),
      .i_resp_valid  (resp_data_hit),
      .i_resp_entry  (tag_entry_r[resp_tag]),
      .i_resp_error  (resp_code_r[1]),
      .i_resp_status (resp_status),
      .o_retire_valid(o_retire_valid),
      .o_retire      (o_retire)
  );

  // A new job starts clean. Later chunks of a job skip their writes once a
  // segment or a write response of the job has failed. The job is kept with
  // the slot and the tag rather than read from the record table, to keep the
  // table's read off the path into the job flags.
  assign seg_job  = seg_wait.job;
  assign resp_job = tag_job_r[resp_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < MAX_JOBS; j++) begin
        job_error_r[j] <= ST_OK;
      end
    end else begin
      for (int j = 0; j < MAX_JOBS; j++) begin
        if (held_go && held.first && (held.job == job_t'(j))) begin
          job_error_r[j] <= ST_OK;
        end
        if (job_error_r[j] == ST_OK) begin
          if (seg_go && seg.error && (seg_job == job_t'(j))) begin
            job_error_r[j] <= seg.status;
          end else if (resp_data_hit && resp_code_r[1] && (resp_job == job_t'(j))) begin
            job_error_r[j] <= resp_status;
          end
        end
      end
    end
  end

  // records of each tenant from the pipe until retirement
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tenant_records_r[t] <= '0;
      end
      tenant_busy_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        logic [RECORDS_W-1:0] records;
        records = tenant_records_r[t];
        for (int p = 0; p < NUM_PIPES; p++) begin
          records = records + RECORDS_W'(i_out_done_valid[p] && (i_out_done[p].tenant ==
                                                                  tenant_t'(t)));
        end
        records = records - RECORDS_W'(o_retire_valid && (o_retire.tenant == tenant_t'(t)));
        tenant_records_r[t] <= records;
        tenant_busy_r[t] <= records != '0;
      end
    end
  end

  assign o_tenant_busy = tenant_busy_r & {NUM_TENANTS{i_rst_n}};

`ifndef SYNTHESIS
  // requested slots and their byte counts, for the checks only
  logic        [  OUT_SLOTS-1:0] slot_live_r       [  NUM_PIPES];
  out_len_t                      slot_bytes_r      [  NUM_PIPES] [OUT_SLOTS];
  logic        [ MAX_QUEUES-1:0] queue_request_r;
  logic                          seg_live;
  int unsigned                   tags_held;
  logic                          tag_push_r;
  out_len_t                      seg_total;
  int unsigned                   skid_issued_r     [NUM_TENANTS];
  logic        [NUM_TENANTS-1:0] out_issued;
  logic        [NUM_TENANTS-1:0] stall_check_r;
  int unsigned                   issued_seen_r     [NUM_TENANTS];
  logic                          seg_waiting_r;
  logic        [ MAX_QUEUES-1:0] queue_hold_seen_r;
  logic        [ MAX_QUEUES-1:0] request_seen_r;
  logic        [NUM_TENANTS-1:0] hold_seen_r;
  int unsigned                   issued_sum;
  int unsigned                   large_sum;
  logic        [NUM_TENANTS-1:0] reserve_check_r;
  logic        [NUM_TENANTS-1:0] reserve_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        slot_live_r[p] <= '0;
      end
      queue_request_r <= '0;
    end else begin
      if (seg_go && seg_end) begin
        slot_live_r[seg.slot.pipe][seg.slot.index] <= 1'b0;
        queue_request_r[seg_wait.queue_id] <= 1'b0;
      end
      if (held_go && held_writes) begin
        slot_live_r[held_pipe][held.slot] <= 1'b1;
        queue_request_r[held.queue] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (held_go && held_writes) begin
      slot_bytes_r[held_pipe][held.slot] <= held.bytes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_push_r <= 1'b0;
    end else begin
      tag_push_r <= resp_data_hit;
    end
  end

  always_comb begin
    tags_held = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tags_held = tags_held + 32'(tenant_tags_r[t]);
    end
  end

  // segments with bytes in the skid, and the mapper's output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        skid_issued_r[t] <= 0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        skid_issued_r[t] <= skid_issued_r[t] +
            32'(seg_in && (seg_in_tenant == tenant_t'(t))) -
            32'(seg_go && seg_burst && (seg_wait.tenant == tenant_t'(t)));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      out_issued[t] = i_dst_seg_valid && !i_dst_seg.error && (i_dst_seg.len != '0) &&
          (seg_in_tenant == tenant_t'(t));
    end
  end

  // Issued total, and the issued counts with the segment in the mapper's
  // output register of the tenants at WRITE_TAGS_SMALL + 2 or more. A tenant
  // below WRITE_TAGS_SMALL when the reserve sets reaches at most one more.
  always_comb begin
    issued_sum = 0;
    large_sum  = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      issued_sum = issued_sum + 32'(issued_r[t]);
      if (!i_treset_active[t] && (32'(issued_r[t]) + 32'(out_issued[t]) >= WRITE_TAGS_SMALL + 2)) begin
        large_sum = large_sum + 32'(issued_r[t]) + 32'(out_issued[t]);
      end
    end
  end

  // From a cycle with the reserve in use, a tenant at WRITE_TAGS_SMALL or
  // more gains no segment.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_check_r <= '0;
      reserve_seen_r  <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        reserve_check_r[t] <= (issued_sum >= DATA_WRITE_TAGS - WRITE_TAGS_RESERVED) &&
            !i_treset_active[t] && (32'(issued_r[t]) >= WRITE_TAGS_SMALL);
      end
      reserve_seen_r <= reserve_hold_nxt & ~tenant_late_r;
    end
  end

  a_issued_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(issued_total_r) == issued_sum);
  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      large_sum <= DATA_WRITE_TAGS - WRITE_TAGS_RESERVED + 1);

  // From a cycle with the next stall flag set, a stalled tenant at its
  // ceiling gains no segment.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_check_r <= '0;
      seg_waiting_r <= 1'b0;
      queue_hold_seen_r <= '0;
      request_seen_r <= '0;
      hold_seen_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        stall_check_r[t] <= tenant_stalled_nxt[t] && (32'(issued_r[t]) + 32'(out_issued[t]) >=
            STALLED_WRITE_TAGS + WRITE_TAG_CARRY);
        issued_seen_r[t] <= 32'(issued_r[t]) + 32'(out_issued[t]);
      end
      seg_waiting_r <= i_dst_seg_valid && !o_dst_seg_ready;
      queue_hold_seen_r <= o_dst_queue_hold;
      request_seen_r <= u_take.request_r;
      hold_seen_r <= tenant_hold_nxt;
    end
  end

  a_hold_contract :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dst_seg_valid && !seg_waiting_r && !i_dst_seg.error && (i_dst_seg.len != '0) |->
      !queue_hold_seen_r[slot_wait_r[i_dst_seg.slot.pipe][i_dst_seg.slot.index].queue_id]);

  assign seg_live  = slot_live_r[seg.slot.pipe][seg.slot.index];
  assign seg_total = seg_wait.offset + seg.len;

  a_segment_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid |-> seg_job == u_records.info_r[seg_wait.entry].job);
  a_response_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_data_hit |-> resp_job == u_records.info_r[tag_entry_r[resp_tag]].job);
  a_tag_avail_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_avail == (tag_free_count != '0));
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_out_done_valid, i_dst_req_ready, i_dst_seg_valid, i_m_bvalid, i_aw_fire}
  ));
  // the free list counts a released tag a cycle after the response
  a_response_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp_data_hit |-> tag_sent_r[resp_tag]);
  a_data_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_done_valid |-> !tag_sent_r[i_data_done_tag]);

  for (genvar k = 0; k < DATA_WRITE_TAGS; k++) begin : g_age_checks
    a_age_after_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_age_r[k] != '0 |-> tag_sent_r[k]);
  end

  a_tenant_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tags_held + 32'(tag_free_count) + 32'(tag_push_r) == DATA_WRITE_TAGS);
  a_held_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid |-> unused_held_ready);
  // the take counts entries, so a record never waits for table space
  a_held_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_valid |-> record_space);
  a_record_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid |-> 32'(held.bytes) <= OUT_BYTES && 32'(held.slot) < OUT_SLOTS);
  a_segment_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_valid |-> seg_live);
  a_segment_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid && !seg.error |-> seg_total <= slot_bytes_r[seg.slot.pipe][seg.slot.index]);
  a_segment_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid && !seg.error && seg.last |->
      seg_total == slot_bytes_r[seg.slot.pipe][seg.slot.index]);
  a_request_one_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_go && held_writes |-> !queue_request_r[held.queue]);
  a_request_queue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_req_valid |-> i_dst_queue_ready[o_dst_req.queue]);
  a_segment_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid && !seg.error |-> 32'(seg.len) <= OUT_BYTES);
  a_segment_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid && !seg.error |-> 32'(seg.addr[11:0]) + 32'(seg.len) <= PAGE_BYTES);
  a_segment_error_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_valid && seg.error |-> seg.status != ST_OK);
  a_data_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_fire && (i_aw_id[AXI_ID_W-1:DATA_WRITE_TAG_W] == '0) |->
      !data_wait_r[write_tag_t'(i_aw_id)]);
  a_ctrl_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_fire && (i_aw_id[AXI_ID_W-1:CTRL_WRITE_TAG_W] == CTRL_ID_HIGH) |->
      !ctrl_wait_r[i_aw_id[CTRL_WRITE_TAG_W-1:0]]);

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_checks
    a_records_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_retire_valid && (o_retire.tenant == tenant_t'(t)) |-> tenant_records_r[t] != '0);
    a_records_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tenant_records_r[t] <= RECORDS_W'(NUM_PIPES * OUT_SLOTS + RECORD_COUNT));
    a_tags_capped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(tenant_tags_r[t]) <= TENANT_WRITE_TAGS + WRITE_TAG_CARRY);
    a_issued_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issued_r[t] == tenant_tags_r[t] + TAG_COUNT_W'(skid_issued_r[t]));
    a_issued_ceiling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(issued_r[t]) + 32'(out_issued[t]) <= TENANT_WRITE_TAGS + WRITE_TAG_CARRY);
    a_stalled_ceiling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stall_check_r[t] |-> 32'(issued_r[t]) + 32'(out_issued[t]) <= issued_seen_r[t]);
    a_reserve_ceiling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        reserve_check_r[t] |-> 32'(issued_r[t]) + 32'(out_issued[t]) <= issued_seen_r[t]);
    a_reserve_small :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        reserve_seen_r[t] |-> 32'(issued_r[t]) >= WRITE_TAGS_SMALL);
  end

  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_queue_checks
    a_queue_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_take.request_r[q] && request_seen_r[q] |->
        o_dst_queue_hold[q] == hold_seen_r[u_take.queue_tenant_r[q]]);
  end
`endif

endmodule
