module tb_vb_desc_dst #(
    parameter int NUM_QUEUES = 8,
    parameter int CYCLE_LIMIT = 1000000
);
  import vb_pkg::*;
  import vb_desc_pkg::*;

  localparam int LEN_MAX = (1 << OUT_LEN_W) - 1;
  localparam int SLOTS = 1 << $bits(out_ref_t);
  localparam int SGL_LATENCY_SLOW = 300;

  // one job: its destination elements and the request sizes of the write engine
  class job_c;
    int     id;
    int     queue;
    bit     sgl;
    longint dst;
    longint table_addr;
    int     total;
    longint elem_addr[$];
    int     elem_len [$];
    int     bad_entry;
    int     req_bytes[$];
    int     sgl_latency;
    // expected stream position
    int     elem;
    int     offset;
    int     failed_status;
    int     sent;
    int     done;
    bit     released;
  endclass

  typedef struct {
    job_c job;
    int   left;
    int   bytes;
    int   slot;
    bit   open;
    longint accepted_cycle;
  } out_req_t;

  typedef struct {
    sgl_req_t req;
    longint   due;
  } sgl_read_t;

  logic                          clk;
  logic                          rst_n;
  logic        [ NUM_QUEUES-1:0] restart;
  logic                          rel_valid;
  queue_t                        rel_queue;
  job_t                          rel_job          [2];
  logic                          dst_req_valid;
  logic                          dst_req_ready;
  dst_req_t                      dst_req;
  logic        [ NUM_QUEUES-1:0] dst_queue_ready;
  logic        [ NUM_QUEUES-1:0] dst_queue_hold;
  logic                          dst_seg_valid;
  logic                          dst_seg_ready;
  dst_seg_t                      dst_seg;
  logic                          rd_req;
  job_t                          rd_job;
  logic                          rd_gnt;
  desc_half_t                    rd_lo;
  desc_half_t                    rd_hi;
  logic                          sgl_valid;
  queue_t                        sgl_queue;
  logic        [            1:0] sgl_lanes;
  sgl_pair_t                     sgl_pair;
  status_e                       sgl_status;
  logic                          sgl_req_valid;
  logic                          sgl_req_ready;
  sgl_req_t                      sgl_req;
  logic        [ NUM_QUEUES-1:0] sgl_busy;
  logic        [ NUM_QUEUES-1:0] parked;
  logic        [    QUEUE_W:0] park_count;
  logic                          err_valid;
  job_t                          err_job;
  status_e                       err_status;

  vb_desc_dst #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_restart        (restart),
      .i_rel_valid      (rel_valid),
      .i_rel_queue      (rel_queue),
      .i_rel_two        (1'b0),
      .i_rel_job        (rel_job),
      .i_dst_req_valid  (dst_req_valid),
      .o_dst_req_ready  (dst_req_ready),
      .i_dst_req        (dst_req),
      .o_dst_queue_ready(dst_queue_ready),
      .i_dst_queue_hold (dst_queue_hold),
      .o_dst_seg_valid  (dst_seg_valid),
      .i_dst_seg_ready  (dst_seg_ready),
      .o_dst_seg        (dst_seg),
      .o_rd_req         (rd_req),
      .o_rd_job         (rd_job),
      .i_rd_gnt         (rd_gnt),
      .i_rd_lo          (rd_lo),
      .i_rd_hi          (rd_hi),
      .i_sgl_valid      (sgl_valid),
      .i_sgl_queue      (sgl_queue),
      .i_sgl_lanes      (sgl_lanes),
      .i_sgl_pair       (sgl_pair),
      .i_sgl_status     (sgl_status),
      .o_sgl_req_valid  (sgl_req_valid),
      .i_sgl_req_ready  (sgl_req_ready),
      .o_sgl_req        (sgl_req),
      .o_sgl_busy       (sgl_busy),
      .o_parked         (parked),
      .o_park_count     (park_count),
      .o_err_valid      (err_valid),
      .o_err_job        (err_job),
      .o_err_status     (err_status)
  );

  // testbench state
  longint      cycle;
  int          errors;
  job_c        by_id         [256];
  job_c        queue_jobs    [NUM_QUEUES][$];
  out_req_t    outstanding   [NUM_QUEUES];
  int          slot_queue    [SLOTS];
  int          next_slot;
  int          parked_cycles [NUM_QUEUES];
  sgl_read_t   sgl_reads     [$];
  job_c        table_owner   [longint];
  bit          store_grant_pending;
  job_t        store_job;
  int          ready_percent;
  int          store_percent;
  int          sgl_ready_percent;
  bit          hold_queue    [NUM_QUEUES];
  longint      requests_accepted;
  longint      segments_accepted;
  longint      error_segments;
  longint      passes;
  int          parked_sent;
  longint      parked_sent_cycles;
  int          watch_queue;
  int          drop_job;
  int          offer_percent;
  int          pass_queue;
  // hold bits of the write engine: forced per queue, or flipped at random
  bit          hold_force    [NUM_QUEUES];
  int          hold_flip_percent;
  logic        [ NUM_QUEUES-1:0] hold_before;
  bit          seg_waiting;
  longint      hold_parks;
  longint      held_cycles   [NUM_QUEUES];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // descriptor of a job as the store returns it
  function automatic desc_t make_desc(input job_c j);
    desc_t d;
    d = '0;
    d.ctrl.mode = MODE_CTR;
    d.ctrl.dst_sgl = j.sgl;
    d.dst = j.sgl ? j.table_addr : j.dst;
    d.dst_count = 16'(j.elem_len.size());
    d.length = 32'(j.total);
    d.cookie = 64'($urandom);
    d.src = {$urandom, $urandom};
    return d;
  endfunction

  // read groups follow the table alignment: a lone upper entry first, then pairs
  function automatic int group_start(input job_c j, input int entry);
    int first;
    first = j.table_addr[4] ? 1 : 0;
    if (entry < first) begin
      return 0;
    end
    return first + ((entry - first) / 2) * 2;
  endfunction

  function automatic job_c new_job(input int id, input int queue, input bit sgl,
                                   input int total, input int latency);
    job_c j;
    j = new();
    j.id = id;
    j.queue = queue;
    j.sgl = sgl;
    j.total = total;
    j.bad_entry = -1;
    j.sgl_latency = latency;
    j.failed_status = ST_OK;
    return j;
  endfunction

  // flat destination anywhere in a page-crossing window
  function automatic void make_flat(input job_c j);
    j.dst = 64'h4000_0000 + 64'(j.id) * 64'h10_0000 + 64'($urandom_range(0, 8191));
    j.elem_addr.push_back(j.dst);
    j.elem_len.push_back(j.total);
  endfunction

  // SGL table at a 16-byte boundary, elements covering the stream
  function automatic void make_sgl(input job_c j, input int min_len, input int max_len,
                                   input bit allow_empty, input int extra);
    int left;
    j.table_addr = 64'h6000_0000 + 64'(j.id) * 64'h1_0000 + 64'(16 * $urandom_range(0, 1));
    left = j.total;
    while (left > 0) begin
      int len;
      len = $urandom_range(min_len, max_len);
      if (allow_empty && ($urandom_range(0, 9) == 0)) begin
        len = 0;
      end
      if (len > left) begin
        len = left;
      end
      j.elem_addr.push_back(64'h8000_0000 + 64'(j.id) * 64'h10_0000
                            + 64'(j.elem_addr.size()) * 64'h1_0000 + 64'($urandom_range(0, 4095)));
      j.elem_len.push_back(len);
      left -= len;
    end
    for (int e = 0; e < extra; e++) begin
      j.elem_addr.push_back(64'h9000_0000 + 64'(e) * 64'h1000);
      j.elem_len.push_back($urandom_range(1, 100));
    end
    table_owner[j.table_addr >> 16] = j;
  endfunction

  function automatic void split_requests(input job_c j, input int min_bytes, input int max_bytes);
    int left;
    left = j.total;
    while (left > 0) begin
      int n;
      n = $urandom_range(min_bytes, max_bytes);
      if (n > left) begin
        n = left;
      end
      j.req_bytes.push_back(n);
      left -= n;
    end
  endfunction

  function automatic void add_job(input job_c j);
    if (by_id[j.id] != null && !by_id[j.id].released) begin
      $fatal(1, "testbench: job %0d reused before its release", j.id);
    end
    by_id[j.id] = j;
    queue_jobs[j.queue].push_back(j);
  endfunction

  // entry e of a job's table as memory holds it
  function automatic sgl_elem_t table_entry(input longint addr);
    sgl_elem_t entry;
    job_c j;
    int e;
    entry.addr = {$urandom, $urandom};
    entry.len  = $urandom;
    if (!table_owner.exists(addr >> 16)) begin
      return entry;
    end
    j = table_owner[addr>>16];
    e = int'((addr - j.table_addr) / 16);
    if (e >= 0 && e < j.elem_len.size()) begin
      entry.addr = j.elem_addr[e];
      entry.len  = 32'(j.elem_len[e]);
    end
    return entry;
  endfunction

  function automatic bit entry_bad(input longint addr);
    job_c j;
    int e;
    if (!table_owner.exists(addr >> 16)) begin
      return 1'b0;
    end
    j = table_owner[addr>>16];
    e = int'((addr - j.table_addr) / 16);
    return (j.bad_entry >= 0) && (e == j.bad_entry);
  endfunction

  // the segment the mapper must give next for a queue's open request
  function automatic void check_segment(input int q);
    job_c j;
    int expect_len;
    longint expect_addr;
    int status;
    j = outstanding[q].job;
    status = j.failed_status;
    if (status == ST_OK) begin
      while (j.elem < j.elem_len.size() && j.offset == j.elem_len[j.elem]) begin
        j.elem++;
        j.offset = 0;
      end
      if (j.sgl && j.bad_entry >= 0 && j.elem >= group_start(j, j.bad_entry)) begin
        status = ST_READ_SLVERR;
      end else if (j.elem >= j.elem_len.size()) begin
        status = ST_BAD_DESCRIPTOR;
      end
    end
    if (status != ST_OK) begin
      j.failed_status = status;
      if (!dst_seg.error || int'(dst_seg.status) != status || int'(dst_seg.len) != outstanding[q].left
          || !dst_seg.last) begin
        fail($sformatf("q%0d job %0d: expected error segment of %0d bytes status %0d, got error %0b status %0d len %0d last %0b",
                       q, j.id, outstanding[q].left, status, dst_seg.error, dst_seg.status,
                       dst_seg.len, dst_seg.last));
      end
      if (!err_valid || int'(err_job) != j.id || int'(err_status) != status) begin
        fail($sformatf("q%0d job %0d: error segment without its job status", q, j.id));
      end
      error_segments++;
      outstanding[q].left = 0;
      return;
    end
    expect_addr = j.elem_addr[j.elem] + 64'(j.offset);
    expect_len = outstanding[q].left;
    if (j.sgl && (j.elem_len[j.elem] - j.offset) < expect_len) begin
      expect_len = j.elem_len[j.elem] - j.offset;
    end
    if (4096 - int'(expect_addr % 4096) < expect_len) begin
      expect_len = 4096 - int'(expect_addr % 4096);
    end
    if (expect_len > LEN_MAX) begin
      expect_len = LEN_MAX;
    end
    if (dst_seg.error || dst_seg.addr != expect_addr || int'(dst_seg.len) != expect_len
        || dst_seg.last != (expect_len == outstanding[q].left)) begin
      fail($sformatf("q%0d job %0d: expected %0h+%0d last %0b, got %0h+%0d last %0b error %0b",
                     q, j.id, expect_addr, expect_len, expect_len == outstanding[q].left,
                     dst_seg.addr, dst_seg.len, dst_seg.last, dst_seg.error));
    end
    if (err_valid) begin
      fail($sformatf("q%0d job %0d: job status on a data segment", q, j.id));
    end
    j.offset += expect_len;
    outstanding[q].left -= expect_len;
  endfunction

  // write engine: requests, segments, releases
  always @(posedge clk) begin
    if (!rst_n) begin
      dst_req_valid <= 1'b0;
      dst_seg_ready <= 1'b0;
      rel_valid <= 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        outstanding[q].open = 1'b0;
      end
    end else begin
      // the parked bits name only queues with a request in the mapper, and the
      // count names those parked after a segment
      parked_sent = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (parked[q] && outstanding[q].open && outstanding[q].left < outstanding[q].bytes) begin
          parked_sent++;
        end
        if (parked[q]) begin
          parked_cycles[q]++;
          if (!outstanding[q].open) begin
            fail($sformatf("queue %0d shown parked with no request in the mapper", q));
          end
        end
      end

      if (int'(park_count) != parked_sent) begin
        fail($sformatf("%0d requests parked after a segment, count shows %0d", parked_sent,
                       park_count));
      end
      if (parked_sent != 0) parked_sent_cycles++;

      rel_valid <= 1'b0;
      if (drop_job >= 0) begin
        rel_valid <= 1'b1;
        rel_queue <= queue_t'(by_id[drop_job].queue);
        rel_job[0] <= job_t'(drop_job);
        drop_job = -1;
      end

      // A segment with bytes is first presented only in the cycle after one
      // in which its queue's hold bit was low.
      if (dst_seg_valid && !seg_waiting && !dst_seg.error) begin
        int q;
        q = slot_queue[int'(dst_seg.slot)];
        if (q >= 0 && hold_before[q]) begin
          fail($sformatf("segment of queue %0d presented after a cycle with its hold bit high", q));
        end
      end
      seg_waiting = dst_seg_valid && !dst_seg_ready;
      hold_before = dst_queue_hold;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (dst_queue_hold[q] && parked[q] && outstanding[q].open) begin
          held_cycles[q]++;
        end
      end

      // segment accepted
      if (dst_seg_valid && dst_seg_ready) begin
        int q;
        q = slot_queue[int'(dst_seg.slot)];
        segments_accepted++;
        if (q < 0 || !outstanding[q].open || int'(dst_seg.slot) != outstanding[q].slot) begin
          fail($sformatf("segment of slot %0d that has no open request", dst_seg.slot));
        end else begin
          check_segment(q);
          if (outstanding[q].left == 0) begin
            job_c j;
            j = outstanding[q].job;
            outstanding[q].open = 1'b0;
            slot_queue[outstanding[q].slot] = -1;
            j.done++;
            if (q == pass_queue && outstanding[watch_queue].open
                && outstanding[watch_queue].accepted_cycle < outstanding[q].accepted_cycle) begin
              passes++;
            end
            if (j.done == j.req_bytes.size()) begin
              void'(queue_jobs[q].pop_front());
              j.released = 1'b1;
              rel_valid <= 1'b1;
              rel_queue <= queue_t'(q);
              rel_job[0] <= job_t'(j.id);
              rel_job[1] <= job_t'($urandom);
            end
          end else if (err_valid) begin
            fail($sformatf("job status before the last segment"));
          end
        end
      end else if (err_valid) begin
        fail("job status without an accepted error segment");
      end
      dst_seg_ready <= ($urandom_range(0, 99) < ready_percent);

      // request accepted
      if (dst_req_valid && dst_req_ready) begin
        int q;
        q = int'(dst_req.queue);
        requests_accepted++;
        outstanding[q].open = 1'b1;
        outstanding[q].accepted_cycle = cycle;
        dst_req_valid <= 1'b0;
      end

      // next request, any queue whose ready bit is up and whose last segment is in
      if (!dst_req_valid || dst_req_ready) begin
        int pick;
        int start;
        pick  = -1;
        start = $urandom_range(0, NUM_QUEUES - 1);
        for (int k = 0; k < NUM_QUEUES; k++) begin
          int q;
          q = (start + k) % NUM_QUEUES;
          if (pick < 0 && !hold_queue[q] && dst_queue_ready[q] && !outstanding[q].open
              && !(dst_req_valid && int'(dst_req.queue) == q) && queue_jobs[q].size() != 0
              && queue_jobs[q][0].sent < queue_jobs[q][0].req_bytes.size()) begin
            pick = q;
          end
        end
        if (pick >= 0 && $urandom_range(0, 99) < offer_percent) begin
          job_c j;
          j = queue_jobs[pick][0];
          while (slot_queue[next_slot] >= 0) begin
            next_slot = (next_slot + 1) % SLOTS;
          end
          slot_queue[next_slot] = pick;
          outstanding[pick].job = j;
          outstanding[pick].left = j.req_bytes[j.sent];
          outstanding[pick].bytes = j.req_bytes[j.sent];
          outstanding[pick].slot = next_slot;
          dst_req_valid <= 1'b1;
          dst_req.queue <= queue_t'(pick);
          dst_req.job <= job_t'(j.id);
          dst_req.bytes <= OUT_LEN_W'(j.req_bytes[j.sent]);
          dst_req.slot <= out_ref_t'(next_slot);
          j.sent++;
          next_slot = (next_slot + 1) % SLOTS;
        end else begin
          dst_req_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dst_queue_hold <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (hold_flip_percent == 0) begin
          dst_queue_hold[q] <= hold_force[q];
        end else if ($urandom_range(0, 99) < hold_flip_percent) begin
          dst_queue_hold[q] <= !dst_queue_hold[q];
        end
      end
    end
  end

  // parks for the hold, seen at the park record write
  always @(posedge clk) begin
    if (rst_n && u_dut.s3_park_hold) begin
      hold_parks++;
    end
  end

  // descriptor store: a grant after an arbitration wait, data one cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_gnt <= 1'b0;
    end else begin
      rd_lo <= {8{$urandom}};
      rd_hi <= {8{$urandom}};
      if (rd_req && rd_gnt) begin
        desc_t d;
        if (by_id[int'(rd_job)] == null) begin
          fail($sformatf("descriptor read of unknown job %0d", rd_job));
        end else begin
          d = make_desc(by_id[int'(rd_job)]);
          {rd_hi, rd_lo} <= d;
        end
        rd_gnt <= 1'b0;
      end else begin
        rd_gnt <= rd_req && ($urandom_range(0, 99) < store_percent);
      end
    end
  end

  // scatter-gather reads, returned in due order with the job's latency
  always @(posedge clk) begin
    if (!rst_n) begin
      sgl_valid <= 1'b0;
      sgl_req_ready <= 1'b0;
      sgl_reads.delete();
    end else begin
      sgl_valid <= 1'b0;
      if (sgl_req_valid && sgl_req_ready) begin
        sgl_read_t r;
        int latency;
        latency = 20;
        if (table_owner.exists(sgl_req.addr >> 16)) begin
          latency = table_owner[sgl_req.addr>>16].sgl_latency;
        end
        r.req = sgl_req;
        r.due = cycle + longint'($urandom_range(latency / 2 + 2, latency + 2));
        sgl_reads.push_back(r);
      end
      sgl_req_ready <= ($urandom_range(0, 99) < sgl_ready_percent);
      begin
        int first;
        first = -1;
        for (int i = 0; i < sgl_reads.size(); i++) begin
          if (sgl_reads[i].due <= cycle && (first < 0 || sgl_reads[i].due < sgl_reads[first].due)) begin
            first = i;
          end
        end
        if (first >= 0) begin
          sgl_read_t r;
          longint beat;
          bit bad;
          r = sgl_reads[first];
          sgl_reads.delete(first);
          beat = r.req.addr & ~64'h1f;
          bad = (r.req.lanes[0] && entry_bad(beat)) || (r.req.lanes[1] && entry_bad(beat + 16));
          sgl_valid <= 1'b1;
          sgl_queue <= r.req.queue;
          sgl_lanes <= r.req.lanes;
          sgl_pair.lower <= table_entry(beat);
          sgl_pair.upper <= table_entry(beat + 16);
          sgl_status <= bad ? ST_READ_SLVERR : ST_OK;
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "cycle limit reached");
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit idle;
      idle = (sgl_reads.size() == 0) && !dst_req_valid && !dst_seg_valid;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_jobs[q].size() != 0 && !hold_queue[q] || outstanding[q].open) begin
          idle = 1'b0;
        end
      end
      if (idle) begin
        return;
      end
      @(posedge clk);
      waited++;
    end
    fail("jobs did not finish in time");
  endtask

  int next_id;

  function automatic int take_id();
    int id;
    id = next_id;
    next_id = (next_id + 1) % 256;
    return id;
  endfunction

  // queue A waits for slow SGL reads while queue B's requests pass it
  task automatic run_pass();
    job_c a;
    job_c b;
    $display("case pass");
    watch_queue = 0;
    pass_queue = 1;
    passes = 0;
    a = new_job(take_id(), 0, 1'b1, 1200, SGL_LATENCY_SLOW);
    make_sgl(a, 30, 90, 1'b0, 0);
    split_requests(a, 100, 250);
    b = new_job(take_id(), 1, 1'b0, 6000, 10);
    make_flat(b);
    split_requests(b, 16, 256);
    parked_cycles[0] = 0;
    parked_cycles[1] = 0;
    add_job(a);
    add_job(b);
    wait_idle(50000);
    $display("  %0d requests of queue 1 finished while a request of queue 0 was open", passes);
    if (passes < 10) begin
      fail("queue 1 did not pass the parked queue 0");
    end
    $display("  queue 0 shown parked for %0d cycles, queue 1 for %0d", parked_cycles[0],
             parked_cycles[1]);
    if (parked_cycles[0] < SGL_LATENCY_SLOW / 2) begin
      fail("queue 0 was not shown parked while its SGL read was slow");
    end
    if (parked_cycles[1] != 0) begin
      fail("queue 1 without SGL was shown parked");
    end
  endtask

  // a parked request whose job is given up: its read completes, its slot is
  // released, and a new job on the queue starts with a dropped read pending
  task automatic run_abort();
    job_c a;
    job_c c;
    job_c d;
    int   wait_count;
    $display("case abort");
    a = new_job(take_id(), 2, 1'b1, 1000, SGL_LATENCY_SLOW);
    make_sgl(a, 50, 50, 1'b0, 0);
    a.table_addr = a.table_addr & ~64'h1f;
    // The second element crosses a page, so the request is still in the
    // mapper after taking it and reads the next table beat ahead.
    a.elem_addr[1] = 64'h8800_0000 + 64'(4096 - 100);
    a.elem_len[1] = 400;
    a.req_bytes.push_back(300);
    a.req_bytes.push_back(700);
    hold_queue[2] = 1'b0;
    add_job(a);
    // one request only, then the rest of the job is dropped
    while (a.sent == 0) begin
      @(posedge clk);
    end
    hold_queue[2] = 1'b1;
    wait_count = 0;
    while (a.done == 0) begin
      @(posedge clk);
      wait_count++;
    end
    $display("  request of the dropped job finished after %0d cycles", wait_count);
    if (wait_count < SGL_LATENCY_SLOW / 2) begin
      fail("the dropped job's request never waited for its SGL read");
    end
    if (!sgl_busy[2]) begin
      fail("no SGL read pending after the dropped job's request");
    end
    void'(queue_jobs[2].pop_front());
    a.released = 1'b1;
    drop_job = a.id;
    wait_cycles(2);

    // same entry, new job, while the old read is still out
    c = new_job(a.id, 2, 1'b1, 700, 40);
    table_owner.delete(a.table_addr >> 16);
    make_sgl(c, 50, 200, 1'b1, 0);
    split_requests(c, 60, 200);
    add_job(c);
    hold_queue[2] = 1'b0;
    wait_idle(50000);

    // queue restart once idle, then a job of the same entry number again
    while (sgl_busy[2] || !dst_queue_ready[2]) begin
      @(posedge clk);
    end
    restart[2] <= 1'b1;
    @(posedge clk);
    restart[2] <= 1'b0;
    d = new_job(take_id(), 2, 1'b0, 900, 10);
    make_flat(d);
    split_requests(d, 100, 300);
    add_job(d);
    wait_idle(50000);
  endtask

  // failed SGL reads: at the first table read, and in the middle of a job
  task automatic run_error();
    job_c e;
    job_c f;
    job_c g;
    int start_errors;
    $display("case error");
    start_errors = int'(error_segments);
    e = new_job(take_id(), 4, 1'b1, 600, 80);
    make_sgl(e, 60, 60, 1'b0, 0);
    e.bad_entry = 4;
    split_requests(e, 100, 100);
    f = new_job(take_id(), 5, 1'b1, 300, 80);
    make_sgl(f, 50, 80, 1'b0, 0);
    f.bad_entry = 0;
    split_requests(f, 100, 100);
    // a table that ends before the stream does
    g = new_job(take_id(), 6, 1'b1, 400, 40);
    make_sgl(g, 60, 60, 1'b0, 0);
    void'(g.elem_addr.pop_back());
    void'(g.elem_len.pop_back());
    split_requests(g, 100, 100);
    add_job(e);
    add_job(f);
    add_job(g);
    wait_idle(50000);
    $display("  %0d error segments", int'(error_segments) - start_errors);
    if (e.failed_status != ST_READ_SLVERR || f.failed_status != ST_READ_SLVERR
        || g.failed_status != ST_BAD_DESCRIPTOR) begin
      fail("a failed read or a short table gave no error segment");
    end
  endtask

  // queue 0 held by the write engine while queue 1's requests pass it, then
  // released
  task automatic run_hold();
    job_c a;
    job_c b;
    $display("case hold");
    watch_queue = 0;
    pass_queue = 1;
    passes = 0;
    held_cycles[0] = 0;
    a = new_job(take_id(), 0, 1'b1, 2000, 20);
    make_sgl(a, 16, 48, 1'b0, 0);
    split_requests(a, 100, 250);
    b = new_job(take_id(), 1, 1'b0, 6000, 10);
    make_flat(b);
    split_requests(b, 16, 256);
    add_job(a);
    while (a.sent == 0) begin
      @(posedge clk);
    end
    wait_cycles(3);
    hold_force[0] = 1'b1;
    add_job(b);
    wait_cycles(1500);
    $display("  %0d requests of queue 1 finished while queue 0 was held, held parked %0d cycles",
             passes, held_cycles[0]);
    if (passes < 10) begin
      fail("queue 1 did not pass the held queue 0");
    end
    if (held_cycles[0] < 1000) begin
      fail("queue 0 was not parked while held");
    end
    hold_force[0] = 1'b0;
    wait_idle(50000);
  endtask

  // every queue, random jobs and latencies
  task automatic run_random(input int jobs);
    int made;
    $display("case random, %0d jobs", jobs);
    made = 0;
    while (made < jobs) begin
      int q;
      q = $urandom_range(0, NUM_QUEUES - 1);
      if (queue_jobs[q].size() < 3) begin
        job_c j;
        bit sgl;
        sgl = ($urandom_range(0, 1) == 1);
        j = new_job(take_id(), q, sgl, $urandom_range(1, 3000),
                    ($urandom_range(0, 3) == 0) ? SGL_LATENCY_SLOW : $urandom_range(4, 60));
        if (sgl) begin
          make_sgl(j, 1, 700, 1'b1, $urandom_range(0, 3));
          if ($urandom_range(0, 9) == 0) begin
            j.bad_entry = $urandom_range(0, j.elem_len.size() - 1);
          end
        end else begin
          make_flat(j);
        end
        split_requests(j, 1, LEN_MAX);
        add_job(j);
        made++;
      end else begin
        @(posedge clk);
      end
    end
    wait_idle(200000);
  endtask

  // full rate: one-segment requests on every queue, nothing held back
  task automatic run_rate();
    longint start_requests;
    longint start_segments;
    longint start_cycle;
    real request_rate;
    real segment_rate;
    $display("case rate");
    ready_percent = 100;
    store_percent = 100;
    offer_percent = 100;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      job_c j;
      j = new_job(take_id(), q, 1'b0, 16 * 400, 10);
      j.dst = 64'h4000_0000 + 64'(j.id) * 64'h10_0000;
      j.elem_addr.push_back(j.dst);
      j.elem_len.push_back(j.total);
      for (int r = 0; r < 400; r++) begin
        j.req_bytes.push_back(16);
      end
      add_job(j);
    end
    wait_cycles(200);
    start_requests = requests_accepted;
    start_segments = segments_accepted;
    start_cycle = cycle;
    wait_cycles(1000);
    request_rate = real'(requests_accepted - start_requests) / real'(cycle - start_cycle);
    segment_rate = real'(segments_accepted - start_segments) / real'(cycle - start_cycle);
    $display("  %0.3f requests and %0.3f segments per cycle", request_rate, segment_rate);
    if (request_rate < 0.95 || segment_rate < 0.95) begin
      fail("one-segment requests ran below one per cycle");
    end
    wait_idle(50000);
    ready_percent = 70;
    store_percent = 60;
    offer_percent = 90;
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    restart = '0;
    next_slot = 0;
    next_id = 0;
    ready_percent = 70;
    store_percent = 60;
    sgl_ready_percent = 80;
    watch_queue = -1;
    pass_queue = -1;
    drop_job = -1;
    offer_percent = 90;
    hold_flip_percent = 0;
    hold_before = '0;
    seg_waiting = 1'b0;
    hold_parks = 0;
    parked_sent_cycles = 0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_queue[s] = -1;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      hold_queue[q] = 1'b0;
      hold_force[q] = 1'b0;
      held_cycles[q] = 0;
    end
    rel_job[0] = '0;
    rel_job[1] = '0;
    rel_queue = '0;
    dst_req = '0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    run_pass();
    watch_queue = -1;
    pass_queue = -1;
    run_abort();
    run_error();
    run_hold();
    watch_queue = -1;
    pass_queue = -1;
    hold_flip_percent = 5;
    run_random(400);
    hold_flip_percent = 0;
    run_rate();

    $display("%0d requests, %0d segments, %0d error segments", requests_accepted,
             segments_accepted, error_segments);
    $display("%0d cycles with a request parked after a segment", parked_sent_cycles);
    if (parked_sent_cycles == 0) fail("no request parked after a segment");
    $display("%0d parks for the hold", hold_parks);
    if (hold_parks == 0) fail("no request parked for the hold");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED, %0d errors", errors);
    end
    $finish;
  end

endmodule
