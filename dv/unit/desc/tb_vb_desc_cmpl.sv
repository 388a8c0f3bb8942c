module tb_vb_desc_cmpl #(
    parameter int NUM_QUEUES = 64,
    parameter int NUM_JOBS = 256,
    parameter int CYCLE_LIMIT = 120000
);
  import vb_pkg::*;
  import vb_desc_pkg::*;

  localparam int COUNT_W = $clog2(NUM_JOBS + 1);
  localparam int TOUCHES = 4;
  localparam int TAGS = CTRL_WRITE_TAGS;
  localparam int RING_LOG2 = 4;
  localparam int RING_SIZE = 1 << RING_LOG2;
  localparam int BUSY_JOBS = 4;

  // run bound of the completion writer with the W channel kept within it
  localparam int RUN_BOUND = 110;
  localparam int PAYLOAD_WAIT_MAX = 81;

  typedef struct {
    int     tag;
    int     queue;
    longint addr;
    int     beats;
    int     sent;
    longint start;
    longint req_at;
    longint claim_at;
    logic   express;
  } burst_t;

  typedef struct {
    int     tag;
    longint due;
    logic   error;
  } response_t;

  logic                         clk;
  logic                         rst_n;
  ring_base_t  [NUM_QUEUES-1:0] queue_cq_base;
  ring_log2_t  [NUM_QUEUES-1:0] queue_sq_log2;
  ring_log2_t  [NUM_QUEUES-1:0] queue_cq_log2;
  ring_idx_t   [NUM_QUEUES-1:0] queue_cq_head;
  logic        [NUM_QUEUES-1:0] abort_req;
  logic        [NUM_QUEUES-1:0] queue_discard;
  logic        [NUM_QUEUES-1:0] discard_settled;
  logic        [NUM_QUEUES-1:0] restart;
  logic        [NUM_QUEUES-1:0] queue_clear;
  logic        [NUM_QUEUES-1:0] queue_error;
  logic        [NUM_QUEUES-1:0] read_busy;
  job_t                         head             [NUM_QUEUES];
  logic        [   COUNT_W-1:0] jobs             [NUM_QUEUES];
  logic        [  NUM_JOBS-1:0] quiet;
  logic        [  NUM_JOBS-1:0] finished;
  status_e                      status           [  NUM_JOBS];
  job_t                         next             [  NUM_JOBS];
  job_touch_t                   touch            [   TOUCHES];
  logic                         express_valid;
  queue_t                       express_queue_id;
  job_t                         express_job_id;
  logic                         rd_req;
  job_t                         rd_job;
  logic                         rd_gnt;
  desc_half_t                   rd_lo;
  logic                         rel_valid;
  queue_t                       rel_queue;
  logic                         rel_two;
  job_t                         rel_job          [          2];
  logic                         cw_req_valid;
  logic                         cw_req_ready;
  ctrl_tag_t                    cw_req_tag;
  addr_t                        cw_req_addr;
  logic        [           3:0] cw_req_beats;
  logic                         cw_data_valid;
  logic                         cw_data_ready;
  beat_t                        cw_data;
  strb_t                        cw_strb;
  logic                         cw_data_last;
  logic                         cw_rsp_valid;
  ctrl_tag_t                    cw_rsp_tag;
  axi_resp_e                    cw_rsp_resp;
  ring_idx_t                    cq_tail          [NUM_QUEUES];
  logic                         cq_post_valid;
  queue_t                       cq_post_queue;
  logic        [           4:0] cq_post_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // outputs the cases do not look at
  logic        [NUM_QUEUES-1:0] abort_done;
  logic        [NUM_QUEUES-1:0] write_err;
  logic        [NUM_QUEUES-1:0] write_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  vb_desc_cmpl #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_JOBS  (NUM_JOBS),
      .TOUCHES   (TOUCHES)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_queue_cq_base  (queue_cq_base),
      .i_queue_sq_log2  (queue_sq_log2),
      .i_queue_cq_log2  (queue_cq_log2),
      .i_queue_cq_head  (queue_cq_head),
      .i_abort_req      (abort_req),
      .i_queue_discard  (queue_discard),
      .i_discard_settled(discard_settled),
      .i_restart        (restart),
      .i_queue_clear    (queue_clear),
      .i_queue_error    (queue_error),
      .i_read_busy      (read_busy),
      .i_head           (head),
      .i_jobs           (jobs),
      .i_quiet          (quiet),
      .i_finished       (finished),
      .i_status         (status),
      .i_next           (next),
      .i_touch          (touch),
      .i_express_valid  (express_valid),
      .i_express_queue  (express_queue_id),
      .i_express_job    (express_job_id),
      .o_rd_req         (rd_req),
      .o_rd_job         (rd_job),
      .i_rd_gnt         (rd_gnt),
      .i_rd_lo          (rd_lo),
      .o_rel_valid      (rel_valid),
      .o_rel_queue      (rel_queue),
      .o_rel_two        (rel_two),
      .o_rel_job        (rel_job),
      .o_cw_req_valid   (cw_req_valid),
      .i_cw_req_ready   (cw_req_ready),
      .o_cw_req_tag     (cw_req_tag),
      .o_cw_req_addr    (cw_req_addr),
      .o_cw_req_beats   (cw_req_beats),
      .o_cw_data_valid  (cw_data_valid),
      .i_cw_data_ready  (cw_data_ready),
      .o_cw_data        (cw_data),
      .o_cw_strb        (cw_strb),
      .o_cw_data_last   (cw_data_last),
      .i_cw_rsp_valid   (cw_rsp_valid),
      .i_cw_rsp_tag     (cw_rsp_tag),
      .i_cw_rsp_resp    (cw_rsp_resp),
      .o_cq_tail        (cq_tail),
      .o_cq_post_valid  (cq_post_valid),
      .o_cq_post_queue  (cq_post_queue),
      .o_cq_post_count  (cq_post_count),
      .o_abort_done     (abort_done),
      .o_write_err      (write_err),
      .o_write_busy     (write_busy)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // job table model: a list per queue, jobs finish at set cycles
  int          list_head    [NUM_QUEUES];
  int          list_tail    [NUM_QUEUES];
  int          list_count   [NUM_QUEUES];
  int          job_next     [  NUM_JOBS];
  int          job_queue    [  NUM_JOBS];
  longint      job_cookie   [  NUM_JOBS];
  status_e     job_status   [  NUM_JOBS];
  int          job_sq       [  NUM_JOBS];
  longint      job_finish_at[  NUM_JOBS];
  logic        job_used     [  NUM_JOBS];
  logic        job_done     [  NUM_JOBS];
  longint      job_mark_at  [  NUM_JOBS];
  int          sq_next      [NUM_QUEUES];

  // completion queue model
  int          cq_model_tail [NUM_QUEUES];
  logic        cq_model_phase[NUM_QUEUES];
  int          cq_posted     [NUM_QUEUES];
  int          cq_head_model [NUM_QUEUES];
  longint      cq_head_due   [NUM_QUEUES];
  int          written       [NUM_QUEUES];
  longint      written_at    [NUM_QUEUES];
  longint      claim_at      [NUM_QUEUES];
  logic        claim_express [NUM_QUEUES];
  int          dropped       [NUM_QUEUES];
  logic        drop_allowed  [NUM_QUEUES];
  longint      no_write_from [NUM_QUEUES];

  // write channel model
  burst_t      bursts        [$];
  response_t   responses     [$];
  logic        tag_out       [TAGS];
  int          tag_queue     [TAGS];
  int          rsp_latency;
  int          error_tag_of  [NUM_QUEUES];
  int          cur_beat;

  longint      cycle;
  int          errors;
  int          express_queue;
  int          watch_job;
  longint      express_done_at;
  longint      express_addr_at;
  longint      express_claim_at;
  logic        watch_class;
  int          fill_queue;
  int          fill_next;

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  function automatic longint cq_base_of(input int q);
    return longint'(q + 1) << 20;
  endfunction

  function automatic int queue_of_addr(input longint addr);
    return int'(addr >> 20) - 1;
  endfunction

  // allocation of one job to the tail of a queue
  function automatic int alloc_job(input int q, input longint finish_at);
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (!job_used[j]) begin
        job_used[j] = 1'b1;
        job_done[j] = 1'b0;
        job_queue[j] = q;
        job_cookie[j] = {$urandom(), $urandom()};
        job_status[j] = ($urandom_range(0, 3) == 0) ? ST_AUTH_FAIL : ST_OK;
        job_sq[j] = sq_next[q];
        sq_next[q] = (sq_next[q] + 1) % RING_SIZE;
        job_finish_at[j] = finish_at;
        job_mark_at[j] = -1;
        job_next[j] = 0;
        if (list_count[q] == 0) list_head[q] = j;
        else job_next[list_tail[q]] = j;
        list_tail[q] = j;
        list_count[q]++;
        return j;
      end
    end
    return -1;
  endfunction

  task automatic reset_model();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      list_head[q] = 0;
      list_tail[q] = 0;
      list_count[q] = 0;
      sq_next[q] = 0;
      cq_model_tail[q] = 0;
      cq_model_phase[q] = 1'b1;
      cq_posted[q] = 0;
      cq_head_model[q] = 0;
      cq_head_due[q] = 0;
      written[q] = 0;
      written_at[q] = -1;
      claim_at[q] = -1;
      claim_express[q] = 1'b0;
      dropped[q] = 0;
      drop_allowed[q] = 1'b0;
      no_write_from[q] = -1;
      error_tag_of[q] = 0;
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      job_used[j] = 1'b0;
      job_done[j] = 1'b0;
      job_mark_at[j] = -1;
      job_next[j] = 0;
    end
    for (int t = 0; t < TAGS; t++) tag_out[t] = 1'b0;
    bursts.delete();
    responses.delete();
    cur_beat = 0;
    watch_job = -1;
    fill_queue = -1;
    fill_next = 0;
  endtask

  // The first chunk of an express job is broadcast some cycles after the
  // job is fetched, as the scheduler grants it.
  task automatic mark_express(input int job, input int delay);
    job_mark_at[job] = cycle + delay;
  endtask

  // ring state of a queue after an enable or a tenant clear
  task automatic restart_model(input int q);
    sq_next[q] = 0;
    cq_model_tail[q] = 0;
    cq_model_phase[q] = 1'b1;
    cq_posted[q] = 0;
    cq_head_model[q] = 0;
    cq_head_due[q] = 0;
  endtask

  // One entry written in a beat lane, checked against the job the writer
  // releases with it.
  task automatic check_lane(input longint lane_addr, input cmpl_t entry, input int job);
    int q;
    int index;
    q = job_queue[job];
    index = cq_model_tail[q];
    if (!job_used[job] || list_count[q] == 0 || list_head[q] != job) begin
      fail($sformatf("job %0d released out of order", job));
      return;
    end
    if (lane_addr != cq_base_of(q) + 16 * index)
      fail($sformatf("queue %0d entry written at %h, expected CQ index %0d", q, lane_addr, index));
    if (((index + 1) % RING_SIZE) == cq_head_model[q])
      fail($sformatf("queue %0d writes index %0d with CQ_HEAD %0d", q, index, cq_head_model[q]));
    if (entry.cookie != job_cookie[job])
      fail($sformatf("queue %0d entry %0d cookie %h, expected %h", q, index, entry.cookie,
                     job_cookie[job]));
    if (entry.status != 16'(job_status[job]))
      fail($sformatf("queue %0d entry %0d status %0d", q, index, entry.status));
    if (entry.sq_head != 16'((job_sq[job] + 1) % RING_SIZE))
      fail($sformatf("queue %0d entry %0d SQ_HEAD %0d", q, index, entry.sq_head));
    if (entry.queue != 16'(q) || entry.flags != 16'(cq_model_phase[q]))
      fail($sformatf("queue %0d entry %0d queue %0d flags %0d", q, index, entry.queue,
                     entry.flags));
    if (no_write_from[q] >= 0 && cycle > no_write_from[q] + 2)
      fail($sformatf("queue %0d written after its completions were dropped", q));
    cq_model_tail[q] = (index + 1) % RING_SIZE;
    if (cq_model_tail[q] == 0) cq_model_phase[q] = !cq_model_phase[q];
    written[q]++;
    written_at[q] = cycle;
    if (job == watch_job) begin
      express_addr_at = bursts[0].req_at;
      express_claim_at = bursts[0].claim_at;
      watch_class = bursts[0].express;
    end
  endtask

  task automatic release_job(input int q, input int job);
    if (!job_used[job] || job_queue[job] != q || list_head[q] != job || list_count[q] == 0) begin
      fail($sformatf("queue %0d releases job %0d that is not its head", q, job));
      return;
    end
    if (!job_done[job]) fail($sformatf("queue %0d releases job %0d before it is done", q, job));
    list_head[q] = job_next[job];
    list_count[q]--;
    job_used[job] = 1'b0;
  endtask

  // model step, once per cycle
  always @(posedge clk) begin
    int touches;
    if (!rst_n) begin
      cycle <= cycle + 1;
    end else begin
      cycle <= cycle + 1;

      // descriptor store: granted at once, the cookie a cycle later
      if (rd_req) begin
        desc_t d;
        d = '0;
        d.cookie = job_cookie[rd_job];
        rd_lo <= d[DESC_HALF_W-1:0];
      end

      // claims, seen at the writer's state
      if (u_dut.take_express || u_dut.take_normal) begin
        claim_at[u_dut.claim_index] = cycle;
        claim_express[u_dut.claim_index] = u_dut.take_express;
      end

      // express broadcast, one a cycle
      express_valid <= 1'b0;
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (job_used[j] && job_mark_at[j] >= 0 && cycle >= job_mark_at[j]) begin
          express_valid <= 1'b1;
          express_queue_id <= queue_t'(job_queue[j]);
          express_job_id <= job_t'(j);
          job_mark_at[j] = -1;
          break;
        end
      end

      // address channel
      if (cw_req_valid && cw_req_ready) begin
        burst_t b;
        int q;
        q = queue_of_addr(cw_req_addr);
        if (tag_out[cw_req_tag]) fail($sformatf("write tag %0d issued while in use", cw_req_tag));
        if (q < 0 || q >= NUM_QUEUES) fail($sformatf("completion address %h", cw_req_addr));
        if (q >= 0 && q < NUM_QUEUES && no_write_from[q] >= 0 && cycle > no_write_from[q] + 2)
          fail($sformatf("queue %0d issues a completion write after its drop", q));
        tag_out[cw_req_tag] = 1'b1;
        tag_queue[cw_req_tag] = q;
        b.tag = cw_req_tag;
        b.queue = q;
        b.addr = cw_req_addr;
        b.beats = cw_req_beats;
        b.sent = 0;
        b.start = cycle + $urandom_range(0, PAYLOAD_WAIT_MAX);
        b.req_at = cycle;
        b.claim_at = (q >= 0 && q < NUM_QUEUES) ? claim_at[q] : -1;
        b.express = (q >= 0 && q < NUM_QUEUES) ? claim_express[q] : 1'b0;
        bursts.push_back(b);
      end

      // data channel, the entries checked against the jobs released with them
      if (cw_data_valid && cw_data_ready) begin
        int j;
        j = 0;
        if (bursts.size() == 0) begin
          fail("W beat without a burst");
        end else begin
          for (int l = 0; l < 2; l++) begin
            if (cw_strb[16*l] == 1'b1) begin
              cmpl_t entry;
              entry = cw_data[128*l+:128];
              if (!rel_valid || (j == 1 && !rel_two)) begin
                fail("entry written without a release");
              end else begin
                check_lane(bursts[0].addr + 32 * bursts[0].sent + 16 * l, entry, rel_job[j]);
                release_job(job_queue[rel_job[j]], rel_job[j]);
              end
              j++;
            end
          end
          bursts[0].sent++;
          if (cw_data_last != (bursts[0].sent == bursts[0].beats)) fail("W last misplaced");
          if (bursts[0].sent == bursts[0].beats) begin
            response_t r;
            r.tag = bursts[0].tag;
            r.due = cycle + rsp_latency;
            r.error = (error_tag_of[bursts[0].queue] != 0);
            responses.push_back(r);
            void'(bursts.pop_front());
          end
        end
      end else if (rel_valid) begin
        int q;
        q = int'(rel_queue);
        if (!drop_allowed[q]) fail($sformatf("queue %0d drops completions", q));
        release_job(q, rel_job[0]);
        dropped[q]++;
        if (rel_two) begin
          release_job(q, rel_job[1]);
          dropped[q]++;
        end
      end
      cw_data_ready <= (bursts.size() > 0) && (cycle + 1 >= bursts[0].start);

      // write responses, one per cycle in order of issue
      cw_rsp_valid <= 1'b0;
      if (responses.size() > 0 && responses[0].due <= cycle) begin
        cw_rsp_valid <= 1'b1;
        cw_rsp_tag <= ctrl_tag_t'(responses[0].tag);
        cw_rsp_resp <= responses[0].error ? RESP_SLVERR : RESP_OKAY;
        tag_out[responses[0].tag] = 1'b0;
        void'(responses.pop_front());
      end
      if (cq_post_valid) begin
        cq_posted[cq_post_queue] = (cq_posted[cq_post_queue] + int'(cq_post_count)) % RING_SIZE;
        cq_head_due[cq_post_queue] = cycle + $urandom_range(5, 40);
      end

      // software takes posted entries after a while
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (cq_head_model[q] != cq_posted[q] && cycle >= cq_head_due[q]) begin
          cq_head_model[q] = cq_posted[q];
        end
        queue_cq_head[q] <= ring_idx_t'(cq_head_model[q]);
      end

      // jobs finish, at most one touch per lane
      touches = 0;
      for (int t = 0; t < TOUCHES; t++) touch[t].valid <= 1'b0;
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (job_used[j] && !job_done[j] && cycle >= job_finish_at[j] && touches < TOUCHES) begin
          job_done[j] = 1'b1;
          touch[touches].valid <= 1'b1;
          touch[touches].job <= job_t'(j);
          touch[touches].queue <= queue_t'(job_queue[j]);
          touches++;
          if (j == watch_job) express_done_at = cycle + 1;
        end
      end

      // job table outputs
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head[q] <= job_t'(list_head[q]);
        jobs[q] <= COUNT_W'(list_count[q]);
      end
      for (int j = 0; j < NUM_JOBS; j++) begin
        next[j] <= job_t'(job_next[j]);
        quiet[j] <= job_used[j] && job_done[j];
        finished[j] <= job_used[j] && job_done[j];
        status[j] <= job_status[j];
      end
    end
  end

  task automatic start();
    rst_n <= 1'b0;
    reset_model();
    queue_discard <= '0;
    abort_req <= '0;
    queue_error <= '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cq_base[q] <= ring_base_t'(cq_base_of(q) >> RING_ALIGN_W);
      queue_sq_log2[q] <= ring_log2_t'(RING_LOG2);
      queue_cq_log2[q] <= ring_log2_t'(RING_LOG2);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_empty(input string what, input int limit);
    int left;
    for (int c = 0; c < limit; c++) begin
      left = 0;
      for (int q = 0; q < NUM_QUEUES; q++) left += list_count[q];
      if (left == 0 && bursts.size() == 0 && responses.size() == 0) return;
      @(posedge clk);
    end
    fail($sformatf("%s: jobs left after %0d cycles", what, limit));
  endtask

  // Busy queues are refilled one job a cycle, a queue at a time up to four
  // jobs, as a fetch of several descriptors does.
  task automatic busy_cycle();
    if (fill_queue < 0 || list_count[fill_queue] >= BUSY_JOBS) begin
      fill_queue = -1;
      for (int n = 0; n < NUM_QUEUES - 1 && fill_queue < 0; n++) begin
        int q;
        q = (fill_next + n) % (NUM_QUEUES - 1);
        if (list_count[q] <= BUSY_JOBS - 2) fill_queue = q;
      end
      if (fill_queue >= 0) fill_next = (fill_queue + 1) % (NUM_QUEUES - 1);
    end
    if (fill_queue >= 0) void'(alloc_job(fill_queue, cycle + $urandom_range(30, 400)));
    @(posedge clk);
  endtask

  task automatic busy_wait(input int cycles);
    repeat (cycles) busy_cycle();
  endtask

  function automatic void watch(input int job);
    watch_job = job;
    express_done_at = -1;
    express_addr_at = -1;
    express_claim_at = -1;
    watch_class = 1'b0;
  endfunction

  // Busy cycles until the watched job is written, then its claim and address
  // request checked against the express bounds.
  task automatic check_watched(input string what, inout int worst);
    int claim_bound;
    int addr_bound;
    longint stop;
    claim_bound = 4 + 2 * RUN_BOUND + rsp_latency + 3;
    addr_bound = 8 + 2 * RUN_BOUND + rsp_latency + 3;
    stop = cycle + 6000;
    while (cycle < stop && express_addr_at < 0) busy_cycle();
    if (express_done_at < 0 || express_addr_at < 0) begin
      fail($sformatf("%s: the express completion was not written", what));
    end else begin
      int claim_wait;
      int addr_wait;
      claim_wait = int'(express_claim_at - express_done_at);
      addr_wait = int'(express_addr_at - express_done_at);
      $display("%s: express completion claimed %0d and requested %0d cycles after its job was done",
               what, claim_wait, addr_wait);
      if (addr_wait > worst) worst = addr_wait;
      if (!watch_class) fail($sformatf("%s: the express completion was written by a normal run", what));
      if (claim_wait > claim_bound)
        fail($sformatf("%s: claimed after %0d cycles, bound %0d", what, claim_wait, claim_bound));
      if (addr_wait > addr_bound)
        fail($sformatf("%s: requested after %0d cycles, bound %0d", what, addr_wait, addr_bound));
    end
    watch_job = -1;
  endtask

  // Express: 63 queues with completions waiting, started from idle, beside
  // one idle queue that takes a lone express job now and then.
  task automatic case_express();
    int worst;
    longint trial_at;
    rsp_latency = 300;
    express_queue = NUM_QUEUES - 1;
    worst = 0;
    start();
    repeat (1500) @(posedge clk);
    trial_at = cycle + 20;
    for (int k = 0; k < 8; k++) begin
      int j;
      // Odd trials answer completion writes after 20 cycles, so the W channel
      // and not the tags holds the normal runs back.
      rsp_latency = (k % 2 == 0) ? 300 : 20;
      while (cycle < trial_at) busy_cycle();
      j = alloc_job(express_queue, cycle + $urandom_range(100, 300));
      mark_express(j, $urandom_range(2, 40));
      watch(j);
      check_watched($sformatf("trial %0d", k), worst);
      if (written[express_queue] != k + 1)
        fail($sformatf("trial %0d: idle queue has %0d completions", k, written[express_queue]));
      trial_at = trial_at + 2500 + $urandom_range(0, 200);
    end
    wait_empty("express", 20000);
    $display("express: worst %0d cycles, %0d completions written", worst, written.sum());
  endtask

  // Recent: the express job of a queue whose previous completion was
  // written 100 cycles before it, with completion writes answered after
  // 267 cycles.
  task automatic case_recent();
    int worst;
    int j;
    rsp_latency = 267;
    express_queue = NUM_QUEUES - 1;
    worst = 0;
    start();
    busy_wait(1500);
    j = alloc_job(express_queue, cycle + 100);
    mark_express(j, 5);
    watch(j);
    check_watched("first job", worst);
    for (int k = 0; k < 8; k++) begin
      while (cycle < written_at[express_queue] + 100) busy_cycle();
      j = alloc_job(express_queue, cycle + $urandom_range(100, 300));
      mark_express(j, $urandom_range(2, 40));
      watch(j);
      check_watched($sformatf("trial %0d", k), worst);
    end
    // Then the next express job is marked while the run that takes the
    // previous one waits for its address, so that run must leave the class set.
    for (int k = 0; k < 4; k++) begin
      int previous;
      longint stop;
      previous = alloc_job(express_queue, cycle + $urandom_range(100, 300));
      mark_express(previous, $urandom_range(2, 40));
      stop = cycle + 6000;
      while (cycle < stop && !(u_dut.state_r == 3'd3 && int'(u_dut.q_r) == express_queue)) begin
        busy_cycle();
      end
      if (cycle >= stop) fail($sformatf("run trial %0d: the queue's run was not seen", k));
      j = alloc_job(express_queue, cycle + $urandom_range(100, 300));
      mark_express(j, 1);
      watch(j);
      check_watched($sformatf("run trial %0d", k), worst);
    end
    wait_empty("recent", 20000);
    $display("recent: worst %0d cycles, %0d completions written", worst, written.sum());
  endtask

  // Pair: two jobs of the idle queue rung together, the first an express job
  // and the second a normal one.
  task automatic case_pair();
    int worst;
    rsp_latency = 267;
    express_queue = NUM_QUEUES - 1;
    worst = 0;
    start();
    busy_wait(1500);
    for (int k = 0; k < 8; k++) begin
      int first;
      int second;
      longint done_at;
      done_at = cycle + $urandom_range(100, 300);
      first = alloc_job(express_queue, done_at);
      busy_cycle();
      second = alloc_job(express_queue, done_at + $urandom_range(0, 300));
      mark_express(first, $urandom_range(2, 40));
      watch(first);
      check_watched($sformatf("trial %0d", k), worst);
      while (list_count[express_queue] != 0) busy_cycle();
      if (written[express_queue] != 2 * (k + 1))
        fail($sformatf("trial %0d: idle queue has %0d completions", k, written[express_queue]));
      busy_wait($urandom_range(200, 1500));
    end
    wait_empty("pair", 20000);
    $display("pair: worst %0d cycles, %0d completions written", worst, written.sum());
  endtask

  // Behind: an express job behind a normal job of its queue that is done and
  // waits for its completion. The express run writes both. A queue with more
  // than two jobs asks in the normal class.
  task automatic case_behind();
    int worst;
    int waited;
    rsp_latency = 267;
    express_queue = NUM_QUEUES - 1;
    worst = 0;
    start();
    busy_wait(1500);
    waited = 0;
    for (int k = 0; k < 6; k++) begin
      int j;
      int earlier;
      rsp_latency = (k % 2 == 0) ? 267 : 20;
      earlier = written[express_queue];
      void'(alloc_job(express_queue, cycle + 2));
      busy_wait($urandom_range(20, 60));
      if (written[express_queue] == earlier) waited++;
      j = alloc_job(express_queue, cycle + $urandom_range(100, 300));
      mark_express(j, $urandom_range(2, 40));
      watch(j);
      check_watched($sformatf("trial %0d", k), worst);
      if (written[express_queue] != earlier + 2)
        fail($sformatf("trial %0d: %0d completions of the queue", k,
                       written[express_queue] - earlier));
      busy_wait($urandom_range(200, 1500));
    end
    // the normal job must still wait when the express job comes, or the
    // case does not test the express run that writes them
    if (waited < 3) fail($sformatf("behind: normal jobs waited in %0d of 6 trials", waited));
    wait_empty("behind", 20000);
    $display("behind: worst %0d cycles, normal jobs waiting in %0d of 6 trials, %0d completions written",
             worst, waited, written.sum());
  endtask

  // A normal job of queue q must be claimed in the normal class.
  task automatic check_normal_after(input string what, input int q);
    int j;
    longint stop;
    j = alloc_job(q, cycle + $urandom_range(20, 60));
    watch(j);
    stop = cycle + 8000;
    while (cycle < stop && express_addr_at < 0) busy_cycle();
    if (express_addr_at < 0) fail($sformatf("%s: the next job was not written", what));
    else if (watch_class) fail($sformatf("%s: the next normal job was written as express", what));
    else $display("%s: the next job was claimed as normal", what);
    watch_job = -1;
  endtask

  // no burst or response of queue q outstanding, as before an enable
  task automatic wait_quiet(input int q);
    logic busy;
    for (int c = 0; c < 4000; c++) begin
      busy = 1'b0;
      foreach (bursts[b]) if (bursts[b].queue == q) busy = 1'b1;
      for (int t = 0; t < TAGS; t++) if (tag_out[t] && tag_queue[t] == q) busy = 1'b1;
      if (!busy) begin
        busy_wait(2);
        return;
      end
      busy_cycle();
    end
    fail($sformatf("queue %0d keeps completion writes outstanding", q));
  endtask

  task automatic check_class_clear(input string what, input int q);
    busy_wait(4);
    if (u_dut.express_r[q]) fail($sformatf("%s: queue %0d kept its express class", what, q));
  endtask

  // Clear: an express job that ends with an error status, is dropped after a
  // completion write error, is dropped by a tenant reset or is aborted ends
  // the class, and the queue's next job is normal.
  task automatic case_clear();
    int q;
    int j;
    int worst;
    longint stop;
    rsp_latency = 267;
    q = NUM_QUEUES - 1;
    worst = 0;
    start();
    busy_wait(1500);

    // error status
    j = alloc_job(q, cycle + 200);
    job_status[j] = ST_AUTH_FAIL;
    mark_express(j, 5);
    watch(j);
    check_watched("error status", worst);
    check_class_clear("error status", q);
    check_normal_after("error status", q);

    // queue error: the express job is dropped by a run of its own
    j = alloc_job(q, cycle + 200);
    mark_express(j, 5);
    busy_wait(20);
    if (!u_dut.express_r[q]) fail("queue error: the express job was not marked");
    queue_error[q] <= 1'b1;
    drop_allowed[q] = 1'b1;
    no_write_from[q] = cycle;
    stop = cycle + 4000;
    while (cycle < stop && list_count[q] != 0) busy_cycle();
    if (dropped[q] != 1) fail($sformatf("queue error: %0d completions dropped", dropped[q]));
    check_class_clear("queue error", q);
    wait_quiet(q);
    queue_error[q] <= 1'b0;
    restart[q] <= 1'b1;
    busy_cycle();
    restart[q] <= 1'b0;
    restart_model(q);
    drop_allowed[q] = 1'b0;
    no_write_from[q] = -1;
    busy_wait(4);
    check_normal_after("queue error", q);

    // tenant reset: the job is dropped during the discard, then the clear
    j = alloc_job(q, cycle + 300);
    mark_express(j, 5);
    busy_wait(20);
    queue_discard[q] <= 1'b1;
    drop_allowed[q] = 1'b1;
    no_write_from[q] = cycle;
    stop = cycle + 4000;
    while (cycle < stop && list_count[q] != 0) busy_cycle();
    if (list_count[q] != 0) fail("tenant reset: the job was not dropped");
    check_class_clear("tenant reset", q);
    wait_quiet(q);
    queue_clear[q] <= 1'b1;
    busy_cycle();
    queue_clear[q] <= 1'b0;
    queue_discard[q] <= 1'b0;
    restart_model(q);
    drop_allowed[q] = 1'b0;
    no_write_from[q] = -1;
    busy_wait(4);
    check_normal_after("tenant reset", q);

    // abort: the job is written with its own status, then the queue is
    // enabled again
    j = alloc_job(q, cycle + 300);
    mark_express(j, 5);
    busy_wait(20);
    abort_req[q] <= 1'b1;
    queue_discard[q] <= 1'b1;
    stop = cycle + 4000;
    while (cycle < stop && list_count[q] != 0) busy_cycle();
    if (list_count[q] != 0) fail("abort: the job was not written");
    check_class_clear("abort", q);
    abort_req[q] <= 1'b0;
    queue_discard[q] <= 1'b0;
    wait_quiet(q);
    restart[q] <= 1'b1;
    busy_cycle();
    restart[q] <= 1'b0;
    restart_model(q);
    busy_wait(4);
    check_normal_after("abort", q);

    wait_empty("clear", 20000);
    $display("clear: %0d completions written, %0d dropped", written.sum(), dropped.sum());
  endtask

  // Drop flag changes after the run's limits were set.
  task automatic case_drop();
    int d;
    int e;
    int f;
    longint stop;
    rsp_latency = 2000;
    start();
    repeat (20) @(posedge clk);

    // Eight queues with two done jobs each hold the tags with slow responses.
    // The dropping run of queue d is claimed, and CTRL.ABORT is written in
    // its claim cycle, so it becomes a writing run with no tag free.
    d = 10;
    for (int q = 0; q < 8; q++) begin
      void'(alloc_job(q, cycle + 2));
      void'(alloc_job(q, cycle + 2));
    end
    for (int n = 0; n < 3; n++) void'(alloc_job(d, cycle + 2));
    queue_discard[d] <= 1'b1;
    drop_allowed[d] = 1'b1;
    stop = cycle + 3000;
    @(negedge clk);
    while (cycle < stop && !(u_dut.state_r == 3'd1 && int'(u_dut.q_r) == d)) @(negedge clk);
    if (cycle >= stop) fail("queue d was never claimed");
    abort_req[d] = 1'b1;
    @(posedge clk);
    wait_empty("abort in the claim cycle", 10000);
    $display("abort in the claim cycle: queue %0d wrote %0d and dropped %0d completions", d,
             written[d], dropped[d]);
    if (written[d] + dropped[d] != 3) fail("queue d lost completions");
    abort_req[d] <= 1'b0;
    queue_discard[d] <= 1'b0;
    rsp_latency = 40;

    // A tenant reset starts (queue e) and an error is raised (queue f)
    // during a writing run's walk.
    e = 20;
    f = 21;
    foreach (drop_allowed[q]) drop_allowed[q] = 1'b0;
    for (int step = 0; step < 2; step++) begin
      int q;
      int tail_before;
      q = (step == 0) ? e : f;
      for (int n = 0; n < 15; n++) void'(alloc_job(q, cycle + 2));
      tail_before = int'(cq_tail[q]);
      stop = cycle + 3000;
      @(negedge clk);
      while (cycle < stop && !(u_dut.state_r == 3'd2 && int'(u_dut.q_r) == q
                               && u_dut.count_r == 3)) begin
        @(negedge clk);
      end
      if (cycle >= stop) fail($sformatf("queue %0d never walked", q));
      if (step == 0) queue_discard[q] = 1'b1;
      else queue_error[q] = 1'b1;
      drop_allowed[q] = 1'b1;
      no_write_from[q] = cycle;
      @(posedge clk);
      wait_empty($sformatf("drop during the walk of queue %0d", q), 10000);
      $display("drop during the walk: queue %0d wrote %0d and dropped %0d completions", q,
               written[q], dropped[q]);
      if (dropped[q] != 15) fail($sformatf("queue %0d dropped %0d of 15", q, dropped[q]));
      if (int'(cq_tail[q]) != tail_before) fail($sformatf("queue %0d moved its CQ tail", q));
    end
  endtask

  initial begin
    string name;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    rd_gnt = 1'b1;
    cw_req_ready = 1'b1;
    cw_data_ready = 1'b0;
    cw_rsp_valid = 1'b0;
    cw_rsp_tag = '0;
    cw_rsp_resp = RESP_OKAY;
    discard_settled = '0;
    restart = '0;
    queue_clear = '0;
    read_busy = '0;
    rd_lo = '0;
    for (int t = 0; t < TOUCHES; t++) touch[t] = '0;
    express_valid = 1'b0;
    express_queue_id = '0;
    express_job_id = '0;
    reset_model();
    if (!$value$plusargs("case=%s", name)) name = "express";
    if (name == "express") case_express();
    else if (name == "recent") case_recent();
    else if (name == "pair") case_pair();
    else if (name == "behind") case_behind();
    else if (name == "clear") case_clear();
    else if (name == "drop") case_drop();
    else fail($sformatf("unknown case %s", name));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * CYCLE_LIMIT);
    $display("TEST FAILED: cycle limit");
    $finish;
  end

endmodule
