module vb_dma_tb_write
  import vb_pkg::*;
  import vb_dma_tb_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
) (
    input  logic                        i_step,
    input  logic                        i_rst_n,
    output logic                        o_idle,
    // output buffer and records
    input  logic      [  NUM_PIPES-1:0] i_out_avail,
    input  out_t                        i_out_slot       [NUM_PIPES],
    output logic      [  NUM_PIPES-1:0] o_out_claim,
    output logic      [  NUM_PIPES-1:0] o_out_wr_valid,
    output out_t                        o_out_wr_slot    [NUM_PIPES],
    output logic      [OUT_BLOCK_W-1:0] o_out_wr_block   [NUM_PIPES],
    output block_t                      o_out_wr_data    [NUM_PIPES],
    output logic      [  NUM_PIPES-1:0] o_out_done_valid,
    output out_done_t                   o_out_done       [NUM_PIPES],
    // destination mapping
    input  logic                        i_dst_req_valid,
    output logic                        o_dst_req_ready,
    input  dst_req_t                    i_dst_req,
    output logic      [ MAX_QUEUES-1:0] o_dst_queue_ready,
    input  logic      [ MAX_QUEUES-1:0] i_dst_queue_hold,
    input  logic      [ MAX_QUEUES-1:0] i_write_wait,
    output logic                        o_dst_seg_valid,
    input  logic                        i_dst_seg_ready,
    output dst_seg_t                    o_dst_seg,
    // retirement and tenants
    input  logic                        i_retire_valid,
    input  retire_t                     i_retire,
    input  logic      [NUM_TENANTS-1:0] i_tenant_busy,
    // bus monitor
    input  logic                        i_awvalid,
    input  logic                        i_awready,
    input  logic      [   AXI_ID_W-1:0] i_awid,
    input  addr_t                       i_awaddr,
    input  logic      [  AXI_LEN_W-1:0] i_awlen,
    input  logic                        i_wvalid,
    input  logic                        i_wready,
    input  beat_t                       i_wdata,
    input  strb_t                       i_wstrb,
    input  logic                        i_wlast,
    input  logic                        i_bvalid,
    input  logic                        i_bready,
    input  logic      [   AXI_ID_W-1:0] i_bid,
    input  logic      [            1:0] i_bresp
);

  localparam int unsigned OUT_BYTES = OUT_SLOT_BLOCKS * BLOCK_BYTES;
  localparam int unsigned WRITE_TAG_W = $clog2(DATA_WRITE_TAGS);

  typedef class record_item;
  typedef class segment_item;

  class job_item;
    int unsigned id;
    int unsigned queue;
    int unsigned tenant;
    int unsigned records_total;
    int unsigned records_made;
    bit          record_open;
    record_item  unretired     [$];
    status_e     failures      [$];
  endclass

  class record_item;
    int unsigned       serial;
    int unsigned       pipe;
    int unsigned       slot;
    job_item           job;
    int unsigned       bytes;
    status_e           status;
    bit                discard;
    bit                first;
    bit                last;
    logic        [7:0] image         [OUT_BYTES];
    int unsigned       blocks_left   [        $];
    int unsigned       done_wait;
    bit                handed;
    bit                requested;
    bit                segments_done;
    int unsigned       bursts_open;
    status_e           seg_error;
    status_e           resp_error;
  endclass

  // a request inside the mapper, parked before one of its segments
  class request_item;
    record_item  record;
    int unsigned queue;
    segment_item segments   [$];
    int unsigned park_at;
    longint      park_until;
    bit          parked;
  endclass

  class segment_item;
    record_item  record;
    u64_t        addr;
    int unsigned len;
    int unsigned offset;
    bit          error;
    status_e     status;
    bit          last;
    bit          aw_seen;
    bit          w_done;
    longint      w_done_cycle;
    longint      accept_cycle;
  endclass

  u64_t        rng;
  u64_t        noise_rng;
  record_item  out_owner          [      NUM_PIPES] [OUT_SLOTS];
  record_item  open_records       [      NUM_PIPES] [        $];
  job_item     jobs_by_id         [       MAX_JOBS];
  job_item     pipe_jobs          [      NUM_PIPES] [        $];
  int unsigned free_jobs          [              $];
  request_item requests_open      [              $];
  bit          queue_held         [     MAX_QUEUES];
  longint      queue_free_at      [     MAX_QUEUES];
  segment_item segment_driven;
  bit          segment_fired;
  segment_item segment_by_line    [          u64_t];
  segment_item write_inflight     [DATA_WRITE_TAGS];
  int unsigned tenant_records     [    NUM_TENANTS];
  u64_t        write_cursor       [              4];
  // payload writes from AW to B per tenant, for the write ID limits
  int unsigned tenant_writes      [    NUM_TENANTS];
  // segments with bytes taken by the write engine and not yet answered, and
  // the hold bits of the cycle before
  int unsigned tenant_issued      [    NUM_TENANTS];
  bit          hold_before        [     MAX_QUEUES];
  int unsigned tenant_writes_max  [    NUM_TENANTS];
  int unsigned late_level         [    NUM_TENANTS];
  int unsigned late_seen;
  segment_item aw_order           [              $];
  int unsigned records_made;
  longint      w_beats;
  int unsigned aw_ids             [              $];
  longint      w_lasts            [              $];
  bit          w_burst_dirty      [              $];
  bit          w_dirty;
  longint      window_start_cycle;
  longint      window_start_beats;

  function automatic int unsigned pick(input int unsigned bound);
    return (bound == 0) ? 0 : next_random(rng) % bound;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (next_random(rng) % 100) < percent;
  endfunction

  function automatic bit status_in(input status_e value, input status_e allowed[$]);
    foreach (allowed[i]) begin
      if (allowed[i] == value) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void clear();
    rng = seed_state(seed, 3);
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int s = 0; s < OUT_SLOTS; s++) begin
        out_owner[p][s] = null;
      end
      open_records[p].delete();
      pipe_jobs[p].delete();
    end
    free_jobs.delete();
    for (int j = 0; j < MAX_JOBS; j++) begin
      jobs_by_id[j] = null;
      free_jobs.push_back(j);
    end
    for (int t = 0; t < DATA_WRITE_TAGS; t++) begin
      write_inflight[t] = null;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_records[t] = 0;
    end
    requests_open.delete();
    for (int q = 0; q < MAX_QUEUES; q++) begin
      queue_held[q] = 1'b0;
      queue_free_at[q] = 0;
      hold_before[q] = 1'b0;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_issued[t] = 0;
      late_until[t] = -1;
    end
    segment_by_line.delete();
    segment_driven = null;
    segment_fired = 1'b0;
    records_made = 0;
    w_beats = 0;
    aw_ids.delete();
    w_lasts.delete();
    w_burst_dirty.delete();
    w_dirty = 1'b0;
    window_start_cycle = -1;
    write_cursor[0] = WRITE_BASE;
    write_cursor[1] = WRITE_SLVERR_BASE;
    write_cursor[2] = WRITE_DECERR_BASE;
    write_cursor[3] = WRITE_SLOW_BASE;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_writes[t] = 0;
      tenant_writes_max[t] = 0;
      late_level[t] = 0;
    end
    late_seen = 0;
    aw_order.delete();
    o_out_claim = '0;
    o_out_wr_valid = '0;
    o_out_done_valid = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      o_out_wr_slot[p] = '0;
      o_out_wr_block[p] = '0;
      o_out_wr_data[p] = '0;
      o_out_done[p] = '0;
    end
    o_dst_req_ready = 1'b0;
    o_dst_queue_ready = '0;
    o_dst_seg_valid = 1'b0;
    o_dst_seg = '0;
  endfunction

  function automatic bit record_writes(input record_item r);
    return r.bytes != 0 && !r.discard && r.status == ST_OK;
  endfunction

  function automatic job_item start_job(input int unsigned pipe);
    job_item j;
    j = new();
    j.id = free_jobs.pop_front();
    // a queue stays on one pipe and with one tenant, as the scheduler binds it
    j.queue = pick(64 / NUM_PIPES) * NUM_PIPES + pipe;
    if (two_queues) j.queue = (pipe == 0) ? 0 : 3;
    if (chance(slow_tenant_pct)) j.queue = pipe;
    if (reserve_mix) begin
      j.tenant = chance(slow_tenant_pct) ? pick(slow_tenants) : slow_tenants;
      j.queue  = (j.tenant + NUM_TENANTS * pick(64 / NUM_PIPES / NUM_TENANTS)) * NUM_PIPES + pipe;
    end
    j.tenant = (j.queue / NUM_PIPES) % NUM_TENANTS;
    j.records_total = 1 + pick(6);
    j.records_made = 0;
    jobs_by_id[j.id] = j;
    pipe_jobs[pipe].push_back(j);
    return j;
  endfunction

  function automatic record_item make_record(input int unsigned pipe, input job_item j);
    record_item  r;
    int unsigned kind;
    int unsigned blocks;
    r = new();
    r.serial = records_made;
    r.pipe = pipe;
    r.job = j;
    r.first = j.records_made == 0;
    j.records_made++;
    r.last = j.records_made == j.records_total;
    kind   = aligned_only ? 2 : pick(10);
    if (kind == 0) begin
      r.bytes = 0;
    end else if (kind < 3) begin
      r.bytes = 256;
    end else if (kind < 5) begin
      r.bytes = OUT_BYTES - pick(16);
    end else begin
      r.bytes = 1 + pick(OUT_BYTES);
    end
    r.status  = ST_OK;
    r.discard = 1'b0;
    if (record_errors && chance(5)) begin
      r.discard = 1'b1;
    end
    if (record_errors && chance(5)) begin
      case (pick(
          3
      ))
        0: r.status = ST_AUTH_FAIL;
        1: r.status = ST_READ_SLVERR;
        default: r.status = ST_ABORTED;
      endcase
    end
    for (int i = 0; i < OUT_BYTES; i++) begin
      r.image[i] = 8'(next_random(rng));
    end
    blocks = (r.bytes + 15) / 16;
    for (int b = 0; b < blocks; b++) begin
      r.blocks_left.insert(pick(r.blocks_left.size() + 1), b);
    end
    r.done_wait   = pick(3);
    r.seg_error   = ST_OK;
    r.resp_error  = ST_OK;
    j.record_open = 1'b1;
    return r;
  endfunction

  // A slot may come back only once its record no longer needs the data: the
  // record was handed over and either got all its segments or could skip.
  function automatic bit slot_reusable(input record_item r);
    if (r == null) begin
      return 1'b1;
    end
    if (!r.handed || (r.requested && !r.segments_done)) begin
      return 1'b0;
    end
    return r.requested || !record_writes(r) || (!r.first && r.job.failures.size() != 0);
  endfunction

  // mode unit side: claim a slot, write its blocks in any order, hand it over
  function automatic void drive_records();
    record_item  r;
    job_item     j;
    int unsigned block;
    o_out_claim = '0;
    o_out_wr_valid = '0;
    o_out_done_valid = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      foreach (open_records[p][i]) begin
        r = open_records[p][i];
        if (r.blocks_left.size() == 0) begin
          if (r.done_wait != 0) begin
            r.done_wait--;
            continue;
          end
          o_out_done_valid[p] = 1'b1;
          o_out_done[p].slot = out_t'(r.slot);
          o_out_done[p].job = job_t'(r.job.id);
          o_out_done[p].queue = queue_t'(r.job.queue);
          o_out_done[p].tenant = tenant_t'(r.job.tenant);
          o_out_done[p].bytes = OUT_LEN_W'(r.bytes);
          o_out_done[p].status = r.status;
          o_out_done[p].discard = r.discard;
          o_out_done[p].first = r.first;
          o_out_done[p].last = r.last;
          r.handed = 1'b1;
          r.job.record_open = 1'b0;
          r.job.unretired.push_back(r);
          tenant_records[r.job.tenant]++;
          open_records[p].delete(i);
          break;
        end
      end

      if (open_records[p].size() != 0 && chance(out_wr_pct)) begin
        r = open_records[p][pick(open_records[p].size())];
        if (r.blocks_left.size() != 0) begin
          block = r.blocks_left.pop_front();
          o_out_wr_valid[p] = 1'b1;
          o_out_wr_slot[p] = out_t'(r.slot);
          o_out_wr_block[p] = OUT_BLOCK_W'(block);
          for (int k = 0; k < BLOCK_BYTES; k++) begin
            o_out_wr_data[p][BLOCK_W-1-8*k-:8] = r.image[16*block+k];
          end
        end
      end

      if (records_made < record_target && open_records[p].size() < record_open_max &&
          i_out_avail[p] && (first_cycle_after_reset || chance(
              70
          ))) begin
        j = null;
        foreach (pipe_jobs[p][i]) begin
          if (!pipe_jobs[p][i].record_open &&
              pipe_jobs[p][i].records_made < pipe_jobs[p][i].records_total) begin
            j = pipe_jobs[p][i];
            break;
          end
        end
        if ((j == null || chance(30)) && free_jobs.size() != 0 && pipe_jobs[p].size() < 6) begin
          j = start_job(p);
        end
        if (j != null) begin
          check(slot_reusable(out_owner[p][i_out_slot[p]]), $sformatf(
                "output slot %0d of pipe %0d offered while in use", i_out_slot[p], p));
          r = make_record(p, j);
          r.slot = 32'(i_out_slot[p]);
          out_owner[p][r.slot] = r;
          o_out_claim[p] = 1'b1;
          open_records[p].push_back(r);
          records_made++;
          if (j.records_made == j.records_total) begin
            foreach (pipe_jobs[p][i]) begin
              if (pipe_jobs[p][i] == j) begin
                pipe_jobs[p].delete(i);
                break;
              end
            end
          end
        end
      end
    end
  endfunction

  // segments start in a fresh line and stay within a page
  function automatic u64_t place_segment(inout u64_t cursor, input int unsigned len);
    int unsigned lane;
    u64_t        start;
    lane  = aligned_only ? 0 : pick(32);
    start = cursor + u64_t'(lane);
    if ((start & 64'hfff) + u64_t'(len) > 4096) begin
      cursor = (cursor | 64'hfff) + 1;
      start  = cursor + u64_t'(lane);
    end
    cursor = ((start + u64_t'(len) + 31) & ~u64_t'(31)) + u64_t'(aligned_only ? 0 : 32 * pick(3));
    return start;
  endfunction

  function automatic void make_segments(input record_item r, input request_item q);
    segment_item s;
    int unsigned remaining;
    int unsigned offset;
    int unsigned region;
    remaining = r.bytes;
    offset = 0;
    while (remaining != 0) begin
      s = new();
      s.record = r;
      if (seg_errors && chance(3)) begin
        s.error = 1'b1;
        s.status = chance(50) ? ST_READ_SLVERR : ST_READ_DECERR;
        s.len = pick(4);
        s.addr = 64'(next_random(rng));
        s.last = chance(50);
        q.segments.push_back(s);
        return;
      end
      s.len = (aligned_only || chance(40)) ? remaining : 1 + pick(remaining);
      if (slow_small_segments && r.job.tenant < slow_tenants) begin
        s.len = (remaining < 48) ? remaining : 16 + pick(33);
      end
      region = 0;
      if (write_errors && chance(6)) begin
        region = 1 + pick(2);
      end else if (slow_tenant_b != 0 && r.job.tenant < slow_tenants) begin
        region = 3;
      end
      s.addr   = place_segment(write_cursor[region], s.len);
      s.offset = offset;
      s.status = ST_OK;
      remaining -= s.len;
      offset += s.len;
      s.last = remaining == 0;
      q.segments.push_back(s);
    end
  endfunction

  // Descriptor engine side: the request names its output slot, whose record
  // must be the oldest writing record of the job not yet requested.
  function automatic void observe_dst_request();
    job_item     j;
    record_item  r;
    record_item  oldest;
    request_item q;
    if (!(i_dst_req_valid && o_dst_req_ready)) begin
      return;
    end
    check(o_dst_queue_ready[i_dst_req.queue], $sformatf(
          "destination request of queue %0d, which is not ready", i_dst_req.queue));
    j = jobs_by_id[i_dst_req.job];
    check(j != null, $sformatf("destination request for idle job %0d", i_dst_req.job));
    if (j == null) begin
      return;
    end
    check(i_dst_req.queue == queue_t'(j.queue), "destination request queue");
    r = null;
    if (int'(i_dst_req.slot.pipe) < NUM_PIPES && int'(i_dst_req.slot.index) < OUT_SLOTS) begin
      r = out_owner[i_dst_req.slot.pipe][i_dst_req.slot.index];
    end
    oldest = null;
    foreach (j.unretired[i]) begin
      if (record_writes(j.unretired[i]) && !j.unretired[i].requested) begin
        oldest = j.unretired[i];
        break;
      end
    end
    check(r != null && r == oldest, $sformatf(
          "destination request for job %0d names slot %0d of pipe %0d out of order",
          i_dst_req.job,
          i_dst_req.slot.index,
          i_dst_req.slot.pipe
          ));
    if (r == null || r != oldest) begin
      return;
    end
    check(int'(i_dst_req.bytes) == r.bytes, $sformatf(
          "record %0d requests %0d of %0d bytes", r.serial, i_dst_req.bytes, r.bytes));
    r.requested = 1'b1;
    records_requested++;
    foreach (requests_open[i]) begin
      if (requests_open[i].parked) begin
        requests_past_park++;
        break;
      end
    end
    q = new();
    q.record = r;
    q.queue = j.queue;
    make_segments(r, q);
    q.park_at = (chance(dst_park_pct) && q.segments.size() != 0) ? pick(q.segments.size()) :
        q.segments.size();
    q.parked = 1'b0;
    requests_open.push_back(q);
    queue_held[q.queue] = 1'b1;
  endfunction

  // A segment with bytes is first presented only in the cycle after one in
  // which its queue's hold bit was low.
  function automatic bit held_back(input request_item q);
    return hold_before[q.queue] && q.segments.size() != 0 && !q.segments[0].error;
  endfunction

  // A request parks before one of its segments as if its element were being
  // read, while the segments of the other requests go on.
  function automatic void choose_segment();
    request_item ready[$];
    request_item q;
    bit          held;
    held = 1'b0;
    foreach (requests_open[i]) begin
      q = requests_open[i];
      if (q.parked && cycle >= q.park_until) begin
        q.parked  = 1'b0;
        q.park_at = q.segments.size();
      end
      if (!q.parked && q.park_at == 0 && q.segments.size() != 0) begin
        q.parked = 1'b1;
        q.park_until = cycle + 40 + longint'(pick(400));
        parks_made++;
      end
      if (!q.parked && held_back(q)) begin
        held = 1'b1;
      end else if (!q.parked) begin
        ready.push_back(q);
      end
    end
    if (held) begin
      hold_waits++;
    end
    if (ready.size() == 0) begin
      return;
    end
    q = dst_interleave ? ready[pick(ready.size())] : ready[0];
    segment_driven = q.segments.pop_front();
    if (q.park_at != 0) begin
      q.park_at--;
    end
    if (q.segments.size() == 0) begin
      foreach (requests_open[i]) begin
        if (requests_open[i] == q) begin
          requests_open.delete(i);
          break;
        end
      end
    end
  endfunction

  // A queue is ready again a cycle or more after its last segment is taken.
  function automatic void drive_queue_ready();
    for (int q = 0; q < MAX_QUEUES; q++) begin
      o_dst_queue_ready[q] = !queue_held[q] && cycle >= queue_free_at[q];
    end
  endfunction

  function automatic void accept_segment(input segment_item s);
    record_item r;
    r = s.record;
    segments_sent++;
    if (trace) begin
      $display("%0d segment record %0d job %0d addr %h len %0d offset %0d last %0d error %0d",
               cycle, r.serial, r.job.id, s.addr, s.len, s.offset, s.last, s.error);
    end
    if (s.error || s.last) begin
      queue_held[r.job.queue] = 1'b0;
      queue_free_at[r.job.queue] = cycle + longint'(pick(3));
    end
    if (s.error) begin
      if (r.seg_error == ST_OK) begin
        r.seg_error = s.status;
      end
      r.job.failures.push_back(s.status);
      r.segments_done = 1'b1;
      return;
    end
    r.bursts_open++;
    tenant_issued[r.job.tenant]++;
    s.accept_cycle = cycle;
    segment_by_line[s.addr&~u64_t'(31)] = s;
    if (write_response(s.addr) == RESP_OKAY) begin
      for (int i = 0; i < s.len; i++) begin
        expected_data[s.addr+u64_t'(i)] = r.image[s.offset+i];
      end
    end
    if (s.last) begin
      r.segments_done = 1'b1;
    end
  endfunction

  // segments are held until taken
  function automatic void drive_segments();
    if (segment_fired) begin
      accept_segment(segment_driven);
      segment_driven = null;
      segment_fired  = 1'b0;
    end
    // the ready bits are registered, so a request taken now shows next cycle
    o_dst_req_ready = chance(dst_req_ready_pct);
    drive_queue_ready();
    observe_dst_request();
    if (segment_driven == null && chance(dst_seg_valid_pct)) begin
      choose_segment();
    end
    o_dst_seg_valid = segment_driven != null;
    check_hold();
    if (segment_driven != null) begin
      o_dst_seg.slot.pipe = pipe_t'(segment_driven.record.pipe);
      o_dst_seg.slot.index = out_t'(segment_driven.record.slot);
      o_dst_seg.addr = segment_driven.addr;
      o_dst_seg.len = OUT_LEN_W'(segment_driven.len);
      o_dst_seg.last = segment_driven.last;
      o_dst_seg.error = segment_driven.error;
      o_dst_seg.status = segment_driven.status;
      segment_fired = i_dst_seg_ready;
    end
  endfunction

  // The write engine holds a tenant before its issued segments and the one
  // presented pass the ceiling of 56. A hold or wait bit never names a queue
  // whose tenant is far below the lower, stalled ceiling, unless the tenant
  // has 8 or more issued, or a late write, while 16 or fewer of the 64 IDs
  // are left, less the release room of 4. The engine counts a response up to two cycles after the
  // bus does.
  localparam int unsigned ISSUED_CEILING = 56;
  localparam int unsigned HOLD_FLOOR = 24 - 1 - 4 + 1;
  localparam int unsigned WAIT_FLOOR = 16;
  localparam int unsigned RESERVE_SMALL = 8;
  localparam int unsigned RESERVE_FLOOR = 64 - 16 - 4 + 1;

  // A tenant with a write unanswered 321 cycles after its data may be held
  // below RESERVE_SMALL. The engine ages a tag from its W skid, a cycle or
  // more before the bus sees the beat, and its flag is registered.
  localparam int unsigned RESERVE_LATE = 321 - 4;

  // Late flags and the issued total, formed once per cycle. A late write
  // keeps its tenant late for a few cycles after its response, because the
  // engine's flag is registered behind the tag it clears.
  longint      late_until    [NUM_TENANTS];
  bit          tenant_late   [NUM_TENANTS];
  int unsigned issued_total;

  function automatic void update_late();
    issued_total = 0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      issued_total += tenant_issued[t];
      tenant_late[t] = cycle <= late_until[t];
    end
    for (int k = 0; k < DATA_WRITE_TAGS; k++) begin
      if (write_inflight[k] != null && write_inflight[k].w_done &&
          cycle >= write_inflight[k].w_done_cycle + RESERVE_LATE) begin
        tenant_late[write_inflight[k].record.job.tenant] = 1'b1;
      end
    end
  endfunction

  function automatic bit reserve_held(input int unsigned tenant);
    return (tenant_issued[tenant] + 2 >= RESERVE_SMALL || tenant_late[tenant]) &&
        issued_total + 2 >= RESERVE_FLOOR;
  endfunction

  function automatic void check_hold();
    int unsigned driven_tenant;
    update_late();
    if (segment_driven != null && !segment_driven.error) begin
      driven_tenant = segment_driven.record.job.tenant;
      check(tenant_issued[driven_tenant] + 1 <= ISSUED_CEILING, $sformatf(
            "tenant %0d has %0d segments issued and one more presented",
            driven_tenant,
            tenant_issued[driven_tenant]
            ));
    end
    for (int q = 0; q < MAX_QUEUES; q++) begin
      int unsigned tenant;
      tenant = (q / NUM_PIPES) % NUM_TENANTS;
      if (i_dst_queue_hold[q]) begin
        check(tenant_issued[tenant] + 2 >= HOLD_FLOOR || reserve_held(tenant), $sformatf(
              "queue %0d held with %0d segments of tenant %0d issued",
              q,
              tenant_issued[tenant],
              tenant
              ));
      end
      if (i_write_wait[q]) begin
        check(tenant_issued[tenant] + 2 >= WAIT_FLOOR || reserve_held(tenant), $sformatf(
              "queue %0d waits for write IDs with %0d segments of tenant %0d issued",
              q,
              tenant_issued[tenant],
              tenant
              ));
      end
      hold_before[q] = i_dst_queue_hold[q];
    end
  endfunction

  function automatic void monitor_bus();
    segment_item                   s;
    record_item                    r;
    u64_t                          line;
    logic        [WRITE_TAG_W-1:0] tag;
    if (i_awvalid && i_awready && i_awid[AXI_ID_W-1:WRITE_TAG_W] == '0) begin
      line = u64_t'(i_awaddr);
      tag  = WRITE_TAG_W'(i_awid);
      check(segment_by_line.exists(line), $sformatf("write to %h matches no segment", line));
      if (segment_by_line.exists(line)) begin
        s = segment_by_line[line];
        segment_by_line.delete(line);
        check(!s.aw_seen && write_inflight[tag] == null, $sformatf(
              "write ID %0d reused while outstanding", tag));
        check(int'(i_awlen) + 1 == (int'(s.addr[4:0]) + int'(s.len) + 31) / 32, $sformatf(
              "write of %0d beats for %0d bytes at lane %0d", i_awlen + 1, s.len, s.addr[4:0]));
        s.aw_seen = 1'b1;
        write_inflight[tag] = s;
        if (reserve_mix && s.record.job.tenant == slow_tenants) begin
          fast_segments++;
          if (cycle - s.accept_cycle > fast_wait_max) begin
            fast_wait_max = cycle - s.accept_cycle;
          end
          if (s.accept_cycle < longint'(slow_tenant_b) &&
              cycle - s.accept_cycle > fast_start_wait_max) begin
            fast_start_wait_max = cycle - s.accept_cycle;
          end
        end
        check_write_limits(s.record.job.tenant);
        tenant_writes[s.record.job.tenant]++;
        if (tenant_writes[s.record.job.tenant] > tenant_writes_max[s.record.job.tenant]) begin
          tenant_writes_max[s.record.job.tenant] = tenant_writes[s.record.job.tenant];
        end
      end
    end
    if (i_awvalid && i_awready) begin
      aw_order.push_back(
          (i_awid[AXI_ID_W-1:WRITE_TAG_W] == '0 &&
                          write_inflight[WRITE_TAG_W'(i_awid)] != null) ?
                         write_inflight[WRITE_TAG_W'(i_awid)] : null);
    end
    // data bursts carry zeros in lanes without a strobe
    if (i_awvalid && i_awready) begin
      aw_ids.push_back(32'(i_awid));
    end
    if (i_wvalid && i_wready) begin
      w_beats++;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (!i_wstrb[i] && i_wdata[8*i+:8] != 8'h00) begin
          w_dirty = 1'b1;
        end
      end
      if (i_wlast) begin
        w_burst_dirty.push_back(w_dirty);
        w_dirty = 1'b0;
        w_lasts.push_back(cycle);
      end
    end
    while (aw_ids.size() != 0 && w_burst_dirty.size() != 0) begin
      check(aw_ids[0] >= DATA_WRITE_TAGS || !w_burst_dirty[0], $sformatf(
            "data write ID %0d carries bytes in lanes without a strobe", aw_ids[0]));
      void'(aw_ids.pop_front());
      void'(w_burst_dirty.pop_front());
    end
    while (aw_order.size() != 0 && w_lasts.size() != 0) begin
      if (aw_order[0] != null) begin
        aw_order[0].w_done = 1'b1;
        aw_order[0].w_done_cycle = w_lasts[0];
      end
      void'(aw_order.pop_front());
      void'(w_lasts.pop_front());
    end
    tag = WRITE_TAG_W'(i_bid);
    if (i_bvalid && i_bready && i_bid[AXI_ID_W-1:WRITE_TAG_W] == '0 && write_inflight[tag] != null) begin
      s = write_inflight[tag];
      write_inflight[tag] = null;
      if (s.w_done && cycle >= s.w_done_cycle + RESERVE_LATE) begin
        late_until[s.record.job.tenant] = cycle + 6;
      end
      tenant_writes[s.record.job.tenant]--;
      tenant_issued[s.record.job.tenant]--;
      r = s.record;
      r.bursts_open--;
      if (i_bresp[1]) begin
        if (r.resp_error == ST_OK) begin
          r.resp_error = write_status(i_bresp);
        end
        r.job.failures.push_back(write_status(i_bresp));
      end
    end
  endfunction

  // A tenant holds at most TENANT_WRITE_TAGS payload write IDs. A tenant with
  // a write unanswered LATE_CYCLES after its last W beat stops taking records
  // at STALLED_WRITE_TAGS, or at what it held when it became late. Records
  // taken before the limit may still add WRITE_LIMIT_SLACK bursts.
  localparam int unsigned TENANT_WRITE_IDS = 48;
  localparam int unsigned STALLED_WRITE_IDS = 16;
  localparam int unsigned WRITE_LIMIT_SLACK = 8;
  localparam longint LATE_CYCLES = 448 + 16;

  function automatic void check_write_limits(input int unsigned tenant);
    bit late;
    late = 1'b0;
    foreach (write_inflight[k]) begin
      if (write_inflight[k] != null && write_inflight[k].record.job.tenant == tenant &&
          write_inflight[k].w_done && cycle >= write_inflight[k].w_done_cycle + LATE_CYCLES) begin
        late = 1'b1;
      end
    end
    check(tenant_writes[tenant] < TENANT_WRITE_IDS + WRITE_LIMIT_SLACK, $sformatf(
          "tenant %0d has %0d payload writes outstanding", tenant, tenant_writes[tenant]));
    if (!late) begin
      late_level[tenant] = 0;
    end else begin
      if (late_level[tenant] == 0) begin
        late_level[tenant] = (tenant_writes[tenant] > STALLED_WRITE_IDS) ?
            tenant_writes[tenant] : STALLED_WRITE_IDS;
        late_seen++;
      end
      check(tenant_writes[tenant] < late_level[tenant] + WRITE_LIMIT_SLACK, $sformatf(
            "tenant %0d with a late response has %0d payload writes outstanding, limit %0d",
            tenant,
            tenant_writes[tenant],
            late_level[tenant]
            ));
    end
  endfunction

  // Records of a job retire in order. A written record retires after all its
  // write responses, with its first error. A record that wrote nothing
  // retires with its own status or with an earlier error of its job.
  function automatic void observe_retire();
    job_item    j;
    record_item r;
    status_e    allowed[$];
    if (!i_retire_valid) begin
      return;
    end
    j = jobs_by_id[i_retire.job];
    check(j != null && j.unretired.size() != 0, $sformatf("retire of idle job %0d", i_retire.job));
    if (j == null || j.unretired.size() == 0) begin
      return;
    end
    r = j.unretired.pop_front();
    check(
        i_retire.queue == queue_t'(j.queue) && i_retire.tenant == tenant_t'(j.tenant) &&
          i_retire.last == r.last,
        $sformatf("record %0d retire fields", r.serial));
    if (r.requested) begin
      check(r.segments_done && r.bursts_open == 0, $sformatf(
            "record %0d retired before its write responses", r.serial));
      if (r.seg_error != ST_OK) begin
        allowed.push_back(r.seg_error);
      end
      if (r.resp_error != ST_OK) begin
        allowed.push_back(r.resp_error);
      end
      if (allowed.size() == 0) begin
        allowed.push_back(ST_OK);
      end
    end else if (r.status != ST_OK) begin
      allowed.push_back(r.status);
    end else begin
      check(!(record_writes(r) && r.first), $sformatf(
            "record %0d of a new job skipped its writes", r.serial));
      if (!record_writes(r)) begin
        allowed.push_back(ST_OK);
      end
      foreach (j.failures[i]) begin
        allowed.push_back(j.failures[i]);
      end
    end
    check(status_in(i_retire.status, allowed), $sformatf(
          "record %0d retired with %s", r.serial, i_retire.status.name()));
    tenant_records[j.tenant]--;
    records_retired++;
    if (r.last) begin
      check(j.unretired.size() == 0, "last record of a job retired before the others");
      jobs_by_id[j.id] = null;
      free_jobs.push_back(j.id);
    end
    if (measure_writes) begin
      if (records_retired == 100) begin
        window_start_cycle = cycle;
        window_start_beats = w_beats;
      end
      if (window_start_cycle >= 0) begin
        write_window_cycles = cycle - window_start_cycle;
        write_window_beats  = w_beats - window_start_beats;
      end
    end
  endfunction

  // busy follows the records between hand-over and retirement exactly
  function automatic void check_tenant_busy();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      check(
          i_tenant_busy[t] == (tenant_records[t] != 0), $sformatf(
          "tenant %0d busy %0d with %0d records outstanding", t, i_tenant_busy[t], tenant_records[t]
          ));
    end
  endfunction

  // unexpected write responses on IDs no write uses
  // Any payload write ID may be outstanding when a stray response arrives, so
  // strays use the IDs above the control write tags, which are never issued.
  function automatic void drive_strays();
    if (stray_made >= stray_target || !chance(1)) begin
      return;
    end
    expect_stray(1'b0, 72 + pick(56));
  endfunction

  // Inputs toggle at random in reset, where the data mover must take nothing.
  function automatic void drive_reset_noise();
    if (noise_rng == 0) begin
      noise_rng = seed_state(seed, 13);
    end
    o_out_claim = NUM_PIPES'(next_random(noise_rng));
    o_out_wr_valid = NUM_PIPES'(next_random(noise_rng));
    o_out_done_valid = NUM_PIPES'(next_random(noise_rng));
    // slots and blocks past the buffer too, which the RAMs must not take
    for (int p = 0; p < NUM_PIPES; p++) begin
      o_out_wr_slot[p] = out_t'(next_random(noise_rng));
      o_out_wr_block[p] = OUT_BLOCK_W'(next_random(noise_rng));
      o_out_wr_data[p] = {4{next_random(noise_rng)}};
      o_out_done[p] = $bits(out_done_t)'({2{next_random(noise_rng)}});
      o_out_done[p].slot = out_t'(next_random(noise_rng) % OUT_SLOTS);
    end
    o_dst_req_ready = next_random(noise_rng) % 2 == 0;
    o_dst_queue_ready = MAX_QUEUES'({next_random(noise_rng)});
    o_dst_seg_valid = next_random(noise_rng) % 2 == 0;
    o_dst_seg = $bits(dst_seg_t)'({3{next_random(noise_rng)}});
  endfunction

  initial begin
    noise_rng = 0;
    clear();
  end

  always @(i_step) begin
    if (!i_rst_n) begin
      clear();
      drive_reset_noise();
    end else begin
      check_tenant_busy();
      monitor_bus();
      observe_retire();
      drive_records();
      drive_segments();
      drive_strays();
    end
    o_idle = records_made == record_target && records_retired == record_target;
  end

endmodule
