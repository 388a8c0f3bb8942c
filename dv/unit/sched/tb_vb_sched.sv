// Indices travel as int and only their low bits address the arrays, and the
// simulator does not see class members read through a handle.
/* verilator lint_off UNUSEDSIGNAL */
// The reference model class belongs to this testbench alone.
/* verilator lint_off DECLFILENAME */
module tb_vb_sched
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES  = 2
);

  localparam int unsigned ROUND_HOLD = 8;
  localparam int unsigned TAGS_PER_PIPE = DATA_READ_TAGS / NUM_PIPES;
  localparam int unsigned TENANT_QUANTUM = 512;
  localparam int unsigned QUEUE_QUANTUM = 256;
  localparam int unsigned ZERO_CHARGE = 16;
  localparam int unsigned EXPRESS_BUDGET = 2 * CHUNK_MAX_BYTES;
  localparam longint WINDOW_BYTES = 256 * 1024;
  localparam real SHARE_TOLERANCE = 0.05;

  typedef enum int {
    QUEUE_OFF,
    QUEUE_SATURATE,
    QUEUE_PERIODIC,
    QUEUE_RANDOM
  } queue_mode_e;

  typedef struct {
    longint due;
    int     tenant;
    int     queue;
    int     pipe;
    int     id;
  } release_t;

  // reference model of the usage counters, caps, binding and offer hazard
  class sched_ref;
    int     tags              [NUM_TENANTS];
    int     slots             [NUM_TENANTS];
    int     tenant_chunks     [NUM_TENANTS];
    int     queue_chunks      [ NUM_QUEUES];
    int     queue_chunks_start[ NUM_QUEUES];
    int     queue_chunks_prev [ NUM_QUEUES];
    int     pipe_of           [ NUM_QUEUES];
    int     pipe_chunks       [  NUM_PIPES];
    int     pipe_chunks_start [  NUM_PIPES];
    int     pipe_chunks_prev  [  NUM_PIPES];
    longint last_grant        [ NUM_QUEUES];
    int     errors;

    function new();
      foreach (tags[t]) begin
        tags[t] = 0;
        slots[t] = 0;
        tenant_chunks[t] = 0;
      end
      foreach (queue_chunks[q]) begin
        queue_chunks[q] = 0;
        queue_chunks_start[q] = 0;
        queue_chunks_prev[q] = 0;
        pipe_of[q] = 0;
        last_grant[q] = -100;
      end
      foreach (pipe_chunks[p]) begin
        pipe_chunks[p] = 0;
        pipe_chunks_prev[p] = 0;
        pipe_chunks_start[p] = 0;
      end
      errors = 0;
    endfunction

    function void fail(string message);
      errors++;
      $error("%0t: %s", $time, message);
    endfunction

    // a tenant stays within every nonzero cap after the grant, and one that
    // holds no buffer slot may always take one grant
    function bit cap_ok(int tenant, bit has_tag, tenant_cfg_t cfg);
      if (cfg.cap_read_tags != 0 && tags[tenant] + int'(has_tag) > int'(cfg.cap_read_tags)) begin
        return 1'b0;
      end
      if (cfg.cap_buf_bytes != 0 && slots[tenant] != 0 &&
          (slots[tenant] + 2) * SLOT_CHARGE_BYTES > int'(cfg.cap_buf_bytes)) begin
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit busy(int tenant);
      return tags[tenant] != 0 || slots[tenant] != 0 || tenant_chunks[tenant] != 0;
    endfunction

    // a queue keeps its pipe while a chunk is out or the offer continues a job
    function bit must_keep(int queue, bit first);
      return queue_chunks[queue] != 0 || !first;
    endfunction

    // the pipe with fewer outstanding chunks, pipe 0 on a tie
    function int preferred_pipe();
      int other;
      other = NUM_PIPES - 1;
      if (pipe_chunks_prev[other] < pipe_chunks_prev[0]) return other;
      return 0;
    endfunction

    // counts seen by the select stage, one cycle before the grant
    function void start_cycle();
      pipe_chunks_prev   = pipe_chunks_start;
      pipe_chunks_start  = pipe_chunks;
      queue_chunks_prev  = queue_chunks_start;
      queue_chunks_start = queue_chunks;
    endfunction

    function void on_grant(int queue, int tenant, int pipe, bit has_tag, longint now);
      tags[tenant] += int'(has_tag);
      slots[tenant] += 2;
      tenant_chunks[tenant]++;
      queue_chunks[queue]++;
      pipe_chunks[pipe]++;
      pipe_of[queue] = pipe;
      last_grant[queue] = now;
    endfunction

    function void on_tag_free(int tenant);
      if (tags[tenant] == 0) fail($sformatf("tag freed for tenant %0d with none out", tenant));
      else tags[tenant]--;
    endfunction

    function void on_land_free(int tenant);
      if (slots[tenant] == 0) fail($sformatf("slot freed for tenant %0d with none held", tenant));
      else slots[tenant]--;
    endfunction

    function void on_retire(int queue, int tenant);
      if (slots[tenant] == 0 || tenant_chunks[tenant] == 0 || queue_chunks[queue] == 0) begin
        fail($sformatf("retire of queue %0d with nothing outstanding", queue));
        return;
      end
      slots[tenant]--;
      tenant_chunks[tenant]--;
      queue_chunks[queue]--;
      pipe_chunks[pipe_of[queue]]--;
    endfunction
  endclass

  // dut ports
  logic                                           clk;
  logic                                           rst_n;
  queue_cfg_t                                     queue_cfg           [ NUM_QUEUES];
  tenant_cfg_t                                    tenant_cfg          [NUM_TENANTS];
  logic        [ NUM_QUEUES-1:0]                  queue_discard;
  logic        [NUM_TENANTS-1:0]                  tenant_clear;
  offer_t                                         offer               [ NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0]                  backlog;
  grant_t                                         grant;
  logic        [  NUM_PIPES-1:0]                  tag_avail;
  read_tag_t                                      tag_id              [  NUM_PIPES];
  logic        [  NUM_PIPES-1:0]                  land_avail;
  logic        [  NUM_PIPES-1:0]                  tag_avail_keep;
  logic        [  NUM_PIPES-1:0]                  tag_avail_pop;
  logic        [  NUM_PIPES-1:0]                  land_avail_keep;
  logic        [  NUM_PIPES-1:0]                  land_avail_pop;
  land_t                                          land_id             [  NUM_PIPES];
  logic        [  NUM_PIPES-1:0]                  alloc;
  logic        [  NUM_PIPES-1:0]                  alloc_has_tag;
  logic                                           pin_req_valid;
  key_slot_t                                      pin_req_slot;
  tenant_t                                        pin_req_tenant;
  logic                                           pin_ack;
  entry_t                                         pin_entry;
  logic                                           pin_commit;
  logic                                           tag_free_valid;
  tenant_t                                        tag_free_tenant;
  logic        [  NUM_PIPES-1:0]                  land_free_valid;
  tenant_t                                        land_free_tenant    [  NUM_PIPES];
  logic                                           retire_valid;
  retire_t                                        retire;
  logic        [NUM_TENANTS-1:0]                  tenant_busy;
  logic                                           inline_grant;

  // scheduler configuration fields
  tenant_t     [ NUM_QUEUES-1:0]                  sched_queue_tenant;
  logic        [ NUM_QUEUES-1:0][   WEIGHT_W-1:0] sched_queue_weight;
  logic        [NUM_TENANTS-1:0][   WEIGHT_W-1:0] sched_tenant_weight;
  logic        [NUM_TENANTS-1:0][ CAP_TAGS_W-1:0] sched_cap_read_tags;
  logic        [NUM_TENANTS-1:0][BUF_BYTES_W-1:0] sched_cap_buf_bytes;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sched_queue
    assign sched_queue_tenant[q] = queue_cfg[q].tenant;
    assign sched_queue_weight[q] = queue_cfg[q].weight;
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_sched_tenant
    assign sched_tenant_weight[t] = tenant_cfg[t].weight;
    assign sched_cap_read_tags[t] = tenant_cfg[t].cap_read_tags;
    assign sched_cap_buf_bytes[t] = tenant_cfg[t].cap_buf_bytes;
  end

  vb_sched #(
      .NUM_QUEUES       (NUM_QUEUES),
      .NUM_PIPES        (NUM_PIPES),
      .ROUND_HOLD_CYCLES(ROUND_HOLD)
  ) u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_queue_tenant        (sched_queue_tenant),
      .i_queue_weight        (sched_queue_weight),
      .i_tenant_weight       (sched_tenant_weight),
      .i_tenant_cap_read_tags(sched_cap_read_tags),
      .i_tenant_cap_buf_bytes(sched_cap_buf_bytes),
      .i_queue_discard       (queue_discard),
      .i_tenant_clear        (tenant_clear),
      .i_offer               (offer),
      .i_backlog             (backlog),
      .o_grant               (grant),
      .i_tag_avail           (tag_avail),
      .i_tag_id              (tag_id),
      .i_land_avail          (land_avail),
      .i_land_id             (land_id),
      .i_tag_avail_keep      (tag_avail_keep),
      .i_tag_avail_pop       (tag_avail_pop),
      .i_land_avail_keep     (land_avail_keep),
      .i_land_avail_pop      (land_avail_pop),
      .o_alloc               (alloc),
      .o_alloc_has_tag       (alloc_has_tag),
      .o_pin_req_valid       (pin_req_valid),
      .o_pin_req_slot        (pin_req_slot),
      .o_pin_req_tenant      (pin_req_tenant),
      .i_pin_ack             (pin_ack),
      .i_pin_entry           (pin_entry),
      .o_pin_commit          (pin_commit),
      .i_tag_free_valid      (tag_free_valid),
      .i_tag_free_tenant     (tag_free_tenant),
      .i_land_free_valid     (land_free_valid),
      .i_land_free_tenant    (land_free_tenant),
      .i_retire_valid        (retire_valid),
      .i_retire_queue        (retire.queue),
      .i_retire_tenant       (retire.tenant),
      .i_inline_tenant       ('0),
      .i_inline_weight       ('0),
      .i_inline_offer_valid  (1'b0),
      .i_inline_offer_slot   ('0),
      .i_inline_offer_tenant ('0),
      .o_inline_grant        (inline_grant),
      .i_inline_retire_valid (1'b0),
      .i_inline_retire_tenant('0),
      .o_tenant_busy         (tenant_busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  sched_ref    model;
  string       scenario;
  longint      now;
  longint      run_cycles;
  longint      next_reset;
  longint      measure_from;
  int          errors;
  bit          trace;

  // stimulus knobs
  queue_mode_e queue_mode         [ NUM_QUEUES];
  int          len_min            [ NUM_QUEUES];
  int          len_max            [ NUM_QUEUES];
  int          job_chunks_min     [ NUM_QUEUES];
  int          job_chunks_max     [ NUM_QUEUES];
  int          zero_percent       [ NUM_QUEUES];
  int          period             [ NUM_QUEUES];
  int          fetch_max          [ NUM_QUEUES];
  int          gap_max;
  int          tag_delay_min;
  int          tag_delay_max;
  int          land_delay_min;
  int          land_delay_max;
  int          retire_delay_max;
  int          land_slots;
  int          pool_slots;
  int          pool_free;
  int          tags_per_pipe;
  int          ack_percent;
  int          discard_percent;
  int          clear_percent;
  int          clear_tenants;
  int          cap_change_percent;
  bit          check_service;
  bit          check_fairness;
  bit          check_hold;
  bit          key_by_queue;
  int          small_cap_tenants;
  int          reset_gap_min;
  int          reset_gap_max;
  int          resets;

  // descriptor engine model
  bit          chunk_ready        [ NUM_QUEUES];
  int          chunk_len          [ NUM_QUEUES];
  bit          chunk_first        [ NUM_QUEUES];
  bit          chunk_zero         [ NUM_QUEUES];
  int          chunk_key          [ NUM_QUEUES];
  int          chunks_left        [ NUM_QUEUES];
  longint      ready_at           [ NUM_QUEUES];
  offer_t      stale_offer        [ NUM_QUEUES];
  longint      stale_until        [ NUM_QUEUES];
  longint      next_ring          [ NUM_QUEUES];
  int          discard_left       [ NUM_QUEUES];
  bit          backlog_gap        [ NUM_QUEUES];

  // data mover and cache models
  int          land_free_list     [  NUM_PIPES] [          $];
  int          tag_free_list      [  NUM_PIPES] [          $];
  release_t    tag_events         [          $];
  release_t    land_events        [  NUM_PIPES] [          $];
  release_t    retire_events      [          $];
  int          slow_key;
  int          ring_queue;
  bit          prev_free          [  NUM_PIPES] [          2];

  // hold check: the queue of each pipe refused only by its pipe's room
  int          hold_queue         [  NUM_PIPES];
  int          hold_refusals;
  int          hold_passes;
  int          hold_aborts;
  bit          maybe_hold         [  NUM_PIPES] [ NUM_QUEUES];
  bit          maybe_land         [  NUM_PIPES] [ NUM_QUEUES];
  bit          select_hold        [  NUM_PIPES] [ NUM_QUEUES];
  bit          select_land        [  NUM_PIPES] [ NUM_QUEUES];
  bit          start_hold         [  NUM_PIPES] [ NUM_QUEUES];
  bit          start_land         [  NUM_PIPES] [ NUM_QUEUES];
  bit          discard_prev       [ NUM_QUEUES];
  int          stall_count        [  NUM_PIPES];
  int          stall_max;

  // measurement
  longint      granted_bytes      [ NUM_QUEUES];
  longint      tenant_bytes       [NUM_TENANTS];
  longint      tenant_charged     [NUM_TENANTS];
  longint      tenant_grants      [NUM_TENANTS];
  longint      total_bytes;
  longint      grant_count;
  longint      window_total       [          $];
  longint      window_tenant      [          $] [NUM_TENANTS];
  longint      window_queue       [          $] [ NUM_QUEUES];
  int          watch_limit        [ NUM_QUEUES];
  int          watch_count        [ NUM_QUEUES];
  int          watch_worst        [ NUM_QUEUES];
  int          watch_rings        [ NUM_QUEUES];
  bit          watch_armed        [ NUM_QUEUES];
  int          wait_count         [ NUM_QUEUES];
  int          wait_max;

  // express watch: one idle queue, the grants that pass each of its jobs
  int          express_queue;
  int          express_limit;
  bit          express_armed;
  bit          express_checked;
  int          express_passes;
  int          express_worst;
  longint      express_rang_at;
  longint      express_cycles;
  int          express_rings;
  int          express_checks;
  int          express_in_debt;
  longint      normal_bytes;
  longint      express_mark       [          2];
  int          service_bound;
  bit          service_active;

  // Loop bounds are variables, so the simulator compiles the loops instead of
  // unrolling them.
  int          queue_count;
  int          tenant_count;
  int          pipe_count;

  // job shape
  function automatic void next_chunk(int q, bit first);
    chunk_first[q] = first;
    if (first) begin
      chunks_left[q] = $urandom_range(job_chunks_max[q], job_chunks_min[q]);
      chunk_key[q]   = key_by_queue ? q : $urandom_range(MAX_KEY_SLOTS - 1, 0);
      chunk_zero[q]  = $urandom_range(99, 0) < zero_percent[q];
      if (chunk_zero[q]) chunks_left[q] = 1;
    end else begin
      chunk_zero[q] = 1'b0;
    end
    chunk_len[q]   = chunk_zero[q] ? 0 : $urandom_range(len_max[q], len_min[q]);
    chunk_ready[q] = 1'b1;
  endfunction

  function automatic void start_job(int q);
    ready_at[q] = now + 1 + longint'($urandom_range(fetch_max[q], 0));
    next_chunk(q, 1'b1);
  endfunction

  // After a grant the next chunk is offered three cycles later at the
  // earliest. Half of the time the granted chunk stays on offer in between,
  // as a stale offer the scheduler must not take.
  function automatic void advance_queue(int q);
    if ($urandom_range(1, 0) == 1) begin
      stale_offer[q] = offer[q];
      stale_until[q] = now + 2;
    end
    chunks_left[q]--;
    if (chunks_left[q] > 0) begin
      ready_at[q] = now + 3 + longint'($urandom_range(gap_max, 0));
      next_chunk(q, 1'b0);
    end else if (queue_mode[q] == QUEUE_SATURATE || queue_mode[q] == QUEUE_RANDOM) begin
      ready_at[q] = now + 3 + longint'($urandom_range(fetch_max[q], 0));
      next_chunk(q, 1'b1);
    end else begin
      chunk_ready[q] = 1'b0;
      next_ring[q]   = now + longint'($urandom_range(period[q], period[q] / 2));
    end
  endfunction

  function automatic void push_release(ref release_t list[$], input release_t event_item);
    int position;
    position = list.size();
    while (position > 0 && list[position-1].due > event_item.due) position--;
    list.insert(position, event_item);
  endfunction

  function automatic int charge_of(int len);
    return (len == 0) ? ZERO_CHARGE : len;
  endfunction

  function automatic int weight_of(int weight);
    return (weight == 0) ? 1 : weight;
  endfunction

  function automatic longint quantum_bytes(int quantum, int weight);
    int bytes;
    bytes = quantum * weight_of(weight);
    return longint'(bytes);
  endfunction

  // most bytes one client can take in one turn: two quanta and an overshoot
  function automatic longint turn_bytes(int quantum, int weight);
    return 2 * quantum_bytes(quantum, weight) + longint'(CHUNK_MAX_BYTES) - 1;
  endfunction

  // scenario setup
  function automatic void set_queue(int q, int tenant, int weight, queue_mode_e mode, int len_low,
                                    int len_high, int chunks_low, int chunks_high);
    queue_cfg[q].enable = mode != QUEUE_OFF;
    queue_cfg[q].tenant = tenant_t'(tenant);
    queue_cfg[q].weight = WEIGHT_W'(weight);
    queue_mode[q] = mode;
    len_min[q] = len_low;
    len_max[q] = len_high;
    job_chunks_min[q] = chunks_low;
    job_chunks_max[q] = chunks_high;
  endfunction

  function automatic void defaults();
    for (int q = 0; q < queue_count; q++) begin
      queue_cfg[q] = '0;
      queue_mode[q] = QUEUE_OFF;
      len_min[q] = 256;
      len_max[q] = 256;
      job_chunks_min[q] = 1;
      job_chunks_max[q] = 16;
      zero_percent[q] = 0;
      period[q] = 0;
      fetch_max[q] = 0;
      chunk_ready[q] = 1'b0;
      ready_at[q] = 0;
      stale_offer[q] = '0;
      stale_until[q] = -1;
      next_ring[q] = 0;
      discard_left[q] = 0;
      backlog_gap[q] = 1'b0;
      watch_limit[q] = 0;
      watch_count[q] = 0;
      watch_worst[q] = 0;
      watch_rings[q] = 0;
      watch_armed[q] = 1'b0;
      granted_bytes[q] = 0;
      wait_count[q] = 0;
    end
    for (int t = 0; t < tenant_count; t++) begin
      tenant_cfg[t] = '0;
      tenant_bytes[t] = 0;
      tenant_charged[t] = 0;
      tenant_grants[t] = 0;
    end
    gap_max = 0;
    tag_delay_min = 20;
    tag_delay_max = 120;
    land_delay_min = 30;
    land_delay_max = 200;
    retire_delay_max = 100;
    land_slots = LAND_SLOTS;
    pool_slots = 0;
    tags_per_pipe = TAGS_PER_PIPE;
    ack_percent = 100;
    discard_percent = 0;
    clear_percent = 0;
    clear_tenants = NUM_TENANTS;
    cap_change_percent = 0;
    check_service = 1'b0;
    check_fairness = 1'b0;
    check_hold = 1'b0;
    key_by_queue = 1'b0;
    small_cap_tenants = 0;
    reset_gap_min = 0;
    reset_gap_max = 0;
    slow_key = -1;
    ring_queue = 17;
    run_cycles = 100000;
    measure_from = 20000;
    total_bytes = 0;
    grant_count = 0;
    wait_max = 0;
    service_bound = 0;
    express_queue = -1;
    express_limit = 0;
    express_armed = 1'b0;
    express_checked = 1'b0;
    express_passes = 0;
    express_worst = 0;
    express_rang_at = 0;
    express_cycles = 0;
    express_rings = 0;
    express_checks = 0;
    express_in_debt = 0;
    normal_bytes = 0;
    express_mark[0] = 0;
    express_mark[1] = 0;
  endfunction

  function automatic void random_tenant_caps(int tenant);
    case ($urandom_range(
        3, 0
    ))
      0: tenant_cfg[tenant].cap_read_tags = CAP_TAGS_W'($urandom_range(6, 1));
      1: tenant_cfg[tenant].cap_buf_bytes = BUF_BYTES_W'($urandom_range(8192, 300));
      2: begin
        tenant_cfg[tenant].cap_read_tags = CAP_TAGS_W'($urandom_range(20, 1));
        tenant_cfg[tenant].cap_buf_bytes = BUF_BYTES_W'($urandom_range(30000, 512));
      end
      default: ;
    endcase
  endfunction

  function automatic void configure();
    int used;
    int tenants;
    defaults();
    if (NUM_QUEUES < 18 && scenario != "legal" && scenario != "pins" && scenario != "caps" &&
        scenario != "bind" && scenario != "service" && scenario != "small_cap" &&
        scenario != "reset" && scenario != "hold" &&
        scenario != "hold_abort") begin
      $fatal(1, "scenario %s needs 18 queues", scenario);
    end
    used = NUM_QUEUES;
    case (scenario)
      // random traffic with caps, pins, discards and tenant clears
      // The reset case also has scarce landing slots and read tags and resets
      // the scheduler for exactly one cycle every 1,000 to 4,000 cycles.
      "legal", "pins", "caps", "reset": begin
        tenants = (NUM_QUEUES < 8) ? 2 : 6;
        for (int q = 0; q < used; q++) begin
          set_queue(q, $urandom_range(tenants - 1, 0), $urandom_range(4, 0), QUEUE_RANDOM, 1, 256,
                    1, 12);
          zero_percent[q] = 5;
          fetch_max[q] = 60;
        end
        for (int t = 0; t < tenants; t++) begin
          tenant_cfg[t].weight = WEIGHT_W'($urandom_range(4, 0));
          if (scenario != "pins") random_tenant_caps(t);
        end
        gap_max = 6;
        land_slots = 24;
        tags_per_pipe = 12;
        ack_percent = (scenario == "pins") ? 70 : 95;
        if (scenario == "pins") slow_key = 3;
        discard_percent = (scenario == "legal") ? 2 : 0;
        clear_percent = (scenario == "legal") ? 1 : 0;
        cap_change_percent = (scenario == "caps") ? 2 : 0;
        run_cycles = 60000;
        if (scenario == "reset") begin
          land_slots = 3;
          tags_per_pipe = 4;
          reset_gap_min = 1000;
          reset_gap_max = 4000;
        end
      end

      // chunks retire before the next one of the same job is granted
      "bind": begin
        for (int q = 0; q < used; q++) begin
          set_queue(q, q % 3, 1, QUEUE_SATURATE, 16, 256, 2, 24);
          fetch_max[q] = 20;
        end
        for (int t = 0; t < 3; t++) tenant_cfg[t].weight = 1;
        gap_max = 400;
        tag_delay_min = 2;
        tag_delay_max = 10;
        land_delay_min = 2;
        land_delay_max = 20;
        retire_delay_max = 10;
        run_cycles = 60000;
      end

      // every queue served within the stated bound
      // The small cap case gives tenant 0 a CAP_BUF_BYTES of 1 and, with four
      // tenants, tenant 1 one of 2 to 511 bytes, less than one grant's two
      // slots, so each of them takes a grant only while it holds no slot.
      "service", "small_cap": begin
        tenants = (NUM_QUEUES < 8) ? 2 : 4;
        for (int q = 0; q < used; q++) begin
          set_queue(q, q % tenants, 1 + q % 3, QUEUE_RANDOM, 64, 256, 1, 16);
          fetch_max[q] = 40;
        end
        for (int t = 0; t < tenants; t++) tenant_cfg[t].weight = WEIGHT_W'(1 + t % 2);
        if (scenario == "small_cap") begin
          tenant_cfg[0].cap_buf_bytes = BUF_BYTES_W'(1);
          small_cap_tenants = 1;
          if (tenants > 2) begin
            tenant_cfg[1].cap_buf_bytes =
                BUF_BYTES_W'($urandom_range(2 * SLOT_CHARGE_BYTES - 1, 2));
            small_cap_tenants = 2;
          end
        end
        gap_max = 4;
        land_slots = 32;
        tags_per_pipe = 16;
        check_service = 1'b1;
        run_cycles = 80000;
      end

      // weights 1:2:4:8, the weight-1 tenant with 16-byte chunks
      // The gap runs drop the backlog of the 16-byte queues between a grant
      // and the next offer three cycles later, as the descriptor engine does
      // for a queue whose ring has been fetched.
      "fair", "fair4", "fair8", "fair_gap", "fair8_gap": begin
        if (scenario == "fair8" || scenario == "fair8_gap") fairness_layout(3, 4);
        else fairness_layout(0, (scenario == "fair4") ? 4 : 2);
        if (scenario == "fair_gap" || scenario == "fair8_gap") begin
          for (int q = 0; q < queue_count; q++) backlog_gap[q] = len_max[q] == 16;
        end
        check_fairness = 1'b1;
        run_cycles = (scenario == "fair8" || scenario == "fair8_gap") ? 300000 : 200000;
        measure_from = 10000;
      end

      // a tenant and a queue that ring every few hundred cycles
      "late": begin
        late_layout(400, 16, 20, 1);
        run_cycles   = 400000;
        measure_from = 20000;
      end

      // a tenant and a queue that ring after a long idle time
      "isolate": begin
        late_layout(12000, 2, 9000, 1);
        tenant_cfg[0].weight = 1;
        // An idle tenant's first chunk is express, so only the three grants
        // in flight pass it. The ringing queue drops its debt while it is
        // idle, so its chunk is express as well. Its tenant is an express
        // client only in the cycles in which it is not being committed, so
        // each of its two siblings may pass it once more.
        watch_limit[0] = 3;
        watch_limit[ring_queue] = 3 + 2;
        run_cycles = 300000;
        measure_from = 20000;
      end

      // One idle queue of tenant 0 posts a job of one 64-byte chunk 100 to
      // 200 cycles after its last grant, beside three saturated siblings and
      // fifteen saturated tenants, every tenant at weight 32. A tenant round
      // is about 16 x 32 x 512 bytes and holds many of its jobs. In the debt
      // case the weights are 16 and each job is one 256-byte chunk 150 to
      // 300 cycles apart, which leaves tenant 0 at or below -256 until its
      // next turn when it comes after the turn's end.
      "express_w32", "express_debt": begin
        if (NUM_QUEUES < 49) $fatal(1, "scenario %s needs 49 queues", scenario);
        for (int t = 0; t < NUM_TENANTS; t++) begin
          tenant_cfg[t].weight = (scenario == "express_w32") ? 32 : 16;
        end
        for (int q = 0; q < 48; q++) set_queue(q, q % 16, 1, QUEUE_SATURATE, 256, 256, 4, 4);
        express_queue = 48;
        if (scenario == "express_w32") begin
          set_queue(express_queue, 0, 1, QUEUE_PERIODIC, 64, 64, 1, 1);
          period[express_queue] = 200;
        end else begin
          set_queue(express_queue, 0, 1, QUEUE_PERIODIC, 256, 256, 1, 1);
          period[express_queue] = 300;
        end
        // Express ranks first, and the tenant sits out only while one of its
        // three siblings is being committed, at most three cycles in a row.
        express_limit = 3 + 3;
        // Room is ample and a chunk retires within 70 cycles of its grant,
        // so the queue is idle when it rings again.
        tag_delay_min = 20;
        tag_delay_max = 40;
        land_delay_min = 30;
        land_delay_max = 50;
        retire_delay_max = 20;
        run_cycles = 100000;
        measure_from = 2000;
      end

      // Eight tenants at weight 1 with three queues each post a job of one
      // 64-byte chunk 40 to 80 cycles after their last grant, so each of them
      // asks for express jobs at several times its share. Eight tenants at
      // weight 8 keep two queues each full. The express jobs of a light tenant
      // are charged to it, so every heavy tenant keeps its share.
      "express_light": begin
        if (NUM_QUEUES < 40) $fatal(1, "scenario %s needs 40 queues", scenario);
        for (int t = 0; t < NUM_TENANTS; t++) tenant_cfg[t].weight = (t < 8) ? 1 : 8;
        for (int q = 0; q < 24; q++) begin
          set_queue(q, q / 3, 1, QUEUE_PERIODIC, 64, 64, 1, 1);
          period[q] = 80;
        end
        for (int q = 24; q < 40; q++) begin
          set_queue(q, 8 + (q - 24) / 2, 1, QUEUE_SATURATE, 256, 256, 4, 4);
        end
        tag_delay_min = 20;
        tag_delay_max = 40;
        land_delay_min = 30;
        land_delay_max = 50;
        retire_delay_max = 20;
        run_cycles = 150000;
        measure_from = 10000;
      end

      // Landing slots of each pipe are scarce, and a candidate refused only by
      // its pipe's room must get the next slot of that pipe. Four tenants of
      // equal weight with two queues each, one key slot per queue so that the
      // pin request names the candidate. The abort case also discards queues
      // and clears tenants, often enough to end a few hundred holds.
      "hold", "hold_abort": begin
        for (int q = 0; q < 8; q++) begin
          set_queue(q, q / 2, 1, QUEUE_SATURATE, 64, 256, 1, 4);
        end
        for (int t = 0; t < 4; t++) tenant_cfg[t].weight = 1;
        key_by_queue = 1'b1;
        check_hold = 1'b1;
        land_slots = 3;
        land_delay_min = 20;
        land_delay_max = 90;
        gap_max = 2;
        run_cycles = 40000;
        measure_from = 2000;
        if (scenario == "hold_abort") begin
          discard_percent = 40;
          clear_percent   = 40;
          clear_tenants   = 4;
        end
      end

      // a tenant of zero-length chunks beside one of 256-byte chunks
      "zero": begin
        tenant_cfg[0].weight = 1;
        tenant_cfg[1].weight = 1;
        for (int q = 0; q < 4; q++) begin
          set_queue(q, 0, 1, QUEUE_SATURATE, 1, 1, 1, 1);
          zero_percent[q] = 100;
        end
        set_queue(4, 1, 1, QUEUE_SATURATE, 256, 256, 16, 16);
        set_queue(5, 1, 1, QUEUE_SATURATE, 256, 256, 16, 16);
        pool_slots = 32;
        land_delay_min = 20;
        land_delay_max = 80;
        run_cycles = 60000;
        measure_from = 5000;
      end

      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
  endfunction

  // tenants 0..3 with weights 1, 2, 4, 8 and queue weights inside each, one
  // tenant with 16-byte chunks: the weight-1 tenant on two or four queues, or
  // the weight-8 tenant on four queues
  function automatic void fairness_layout(int small_tenant, int small_queues);
    int next;
    int big;
    for (int t = 0; t < 4; t++) tenant_cfg[t].weight = WEIGHT_W'(1 << t);
    next = 0;
    for (int i = 0; i < small_queues; i++) begin
      set_queue(next, small_tenant, 1, QUEUE_SATURATE, 16, 16, 1, 1);
      next++;
    end
    set_queue(next, 1, 1, QUEUE_SATURATE, 256, 256, 16, 16);
    set_queue(next + 1, 1, 3, QUEUE_SATURATE, 256, 256, 16, 16);
    set_queue(next + 2, 2, 1, QUEUE_SATURATE, 256, 256, 16, 16);
    set_queue(next + 3, 2, 1, QUEUE_SATURATE, 256, 256, 16, 16);
    set_queue(next + 4, 2, 2, QUEUE_SATURATE, 256, 256, 16, 16);
    next += 5;
    big = (small_tenant == 0) ? 3 : 0;
    if (big == 3) begin
      set_queue(next, 3, 1, QUEUE_SATURATE, 256, 256, 16, 16);
      set_queue(next + 1, 3, 2, QUEUE_SATURATE, 256, 256, 16, 16);
      set_queue(next + 2, 3, 4, QUEUE_SATURATE, 256, 256, 16, 16);
    end else begin
      set_queue(next, 0, 1, QUEUE_SATURATE, 256, 256, 16, 16);
      set_queue(next + 1, 0, 1, QUEUE_SATURATE, 256, 256, 16, 16);
    end
    gap_max = 2;
    // Scarcity is shared by both pipes, so a tenant whose queues are bound to
    // one pipe is not starved by a full pipe while the other has room.
    pool_slots = 48;
    tag_delay_min = 20;
    tag_delay_max = 60;
    land_delay_min = 60;
    land_delay_max = 250;
  endfunction

  // Fifteen saturated tenants and one that rings a job some time after its
  // previous job was granted, plus a ringing queue of weight 1 beside two
  // saturated queues of weight 4. Each ringing client asks for more than its
  // share.
  function automatic void late_layout(int tenant_period, int tenant_chunks, int queue_period,
                                      int queue_chunks);
    for (int t = 0; t < tenant_count; t++) tenant_cfg[t].weight = 8;
    for (int t = 1; t < NUM_TENANTS; t++) begin
      set_queue(t, t, 4, QUEUE_SATURATE, 256, 256, 16, 16);
    end
    set_queue(0, 0, 1, QUEUE_PERIODIC, 256, 256, tenant_chunks, tenant_chunks);
    period[0] = tenant_period;
    set_queue(16, 1, 4, QUEUE_SATURATE, 256, 256, 16, 16);
    set_queue(ring_queue, 1, 1, QUEUE_PERIODIC, 256, 256, queue_chunks, queue_chunks);
    period[ring_queue] = queue_period;
    // about 30 bytes per cycle from a shared pool, so a round is long
    pool_slots = 48;
    tag_delay_min = 100;
    tag_delay_max = 200;
    land_delay_min = 380;
    land_delay_max = 450;
    retire_delay_max = 50;
  endfunction

  // Testbench state after a reset: the model, the free lists and the
  // release events start over, as the data mover's do, and every queue
  // starts a new job.
  task automatic restart_state();
    errors += model.errors;
    model = new();
    tag_events.delete();
    retire_events.delete();
    pool_free = pool_slots;
    for (int p = 0; p < pipe_count; p++) begin
      for (int q = 0; q < queue_count; q++) begin
        maybe_hold[p][q]  = 1'b0;
        maybe_land[p][q]  = 1'b0;
        select_hold[p][q] = 1'b0;
        select_land[p][q] = 1'b0;
      end
      hold_queue[p]   = -1;
      stall_count[p]  = 0;
      prev_free[p][0] = 1'b0;
      prev_free[p][1] = 1'b0;
      land_events[p].delete();
      land_free_list[p] = {};
      tag_free_list[p]  = {};
      for (int i = 0; i < land_slots; i++) land_free_list[p].push_back(i);
      for (int i = 0; i < tags_per_pipe; i++) tag_free_list[p].push_back(p * TAGS_PER_PIPE + i);
    end
    for (int q = 0; q < queue_count; q++) begin
      discard_prev[q] = 1'b0;
      stale_until[q]  = -1;
      wait_count[q]   = 0;
      chunk_ready[q]  = 1'b0;
      if (queue_mode[q] == QUEUE_SATURATE || queue_mode[q] == QUEUE_RANDOM) start_job(q);
      if (queue_mode[q] == QUEUE_PERIODIC)
        next_ring[q] = now + longint'($urandom_range(period[q], 1));
    end
  endtask

  // free list heads
  task automatic drive_heads();
    for (int p = 0; p < pipe_count; p++) begin
      land_avail[p] = land_free_list[p].size() > 0 && (pool_slots == 0 || pool_free > 0);
      land_id[p] = land_avail[p] ? land_t'(land_free_list[p][0]) : '0;
      tag_avail[p] = tag_free_list[p].size() > 0 && (pool_slots == 0 || pool_free > 0);
      tag_id[p] = tag_avail[p] ? read_tag_t'(tag_free_list[p][0]) : '0;
    end
  endtask

  // drive the inputs of one cycle
  task automatic drive_cycle();
    release_t item;
    model.start_cycle();

    // doorbells and offers
    for (int q = 0; q < queue_count; q++) begin
      // a ringing queue submits its next job some time after the last one
      // was granted
      if (queue_mode[q] == QUEUE_PERIODIC && !chunk_ready[q] && now >= next_ring[q]) begin
        start_job(q);
        watch_armed[q] = watch_limit[q] != 0 && now >= measure_from;
        watch_count[q] = 0;
        if (q == express_queue) arm_express();
      end
      if (discard_left[q] > 0) discard_left[q]--;
      else if (discard_percent != 0 && $urandom_range(9999, 0) < discard_percent) begin
        discard_left[q] = $urandom_range(40, 1);
      end
      queue_discard[q] = discard_left[q] > 0;
      offer[q] = '0;
      if (now <= stale_until[q]) begin
        offer[q] = stale_offer[q];
      end else if (chunk_ready[q] && now >= ready_at[q]) begin
        offer[q].valid = 1'b1;
        offer[q].first = chunk_first[q];
        offer[q].zero = chunk_zero[q];
        offer[q].len = chunk_len_t'(chunk_len[q]);
        offer[q].key_slot = key_slot_t'(chunk_key[q]);
      end
      // an offer, stale or not, is part of the backlog, as in the descriptor engine
      backlog[q] = chunk_ready[q] || offer[q].valid;
      if (backlog_gap[q] && now < ready_at[q]) backlog[q] = offer[q].valid;
    end

    tenant_clear = '0;
    if (clear_percent != 0 && $urandom_range(9999, 0) < clear_percent) begin
      tenant_clear[$urandom_range(clear_tenants-1, 0)] = 1'b1;
    end
    if (cap_change_percent != 0 && $urandom_range(999, 0) < cap_change_percent) begin
      random_tenant_caps($urandom_range(5, 0));
    end

    drive_heads();

    // pin answer to the registered request
    pin_ack = $urandom_range(99, 0) < ack_percent;
    if (slow_key >= 0 && int'(pin_req_slot) % 8 == slow_key) pin_ack = $urandom_range(9, 0) == 0;
    pin_entry = entry_t'($urandom_range(MAX_CACHE_ENTRIES - 1, 0));

    // releases, one of each kind per cycle
    tag_free_valid = 1'b0;
    tag_free_tenant = '0;
    if (tag_events.size() > 0 && tag_events[0].due <= now) begin
      item = tag_events.pop_front();
      tag_free_valid = 1'b1;
      tag_free_tenant = tenant_t'(item.tenant);
      tag_free_list[item.pipe].push_back(item.id);
    end
    for (int p = 0; p < pipe_count; p++) begin
      land_free_valid[p]  = 1'b0;
      land_free_tenant[p] = '0;
      if (land_events[p].size() > 0 && land_events[p][0].due <= now) begin
        item = land_events[p].pop_front();
        land_free_valid[p] = 1'b1;
        land_free_tenant[p] = tenant_t'(item.tenant);
        land_free_list[p].push_back(item.id);
        pool_free++;
      end
    end
    retire_valid = 1'b0;
    retire = '0;
    if (retire_events.size() > 0 && retire_events[0].due <= now) begin
      item = retire_events.pop_front();
      retire_valid = 1'b1;
      retire.queue = queue_t'(item.queue);
      retire.tenant = tenant_t'(item.tenant);
      retire.last = 1'b0;
    end
  endtask

  // room for a queue's offer on the pipe the rules allow
  function automatic bit offer_room(int q);
    bit free[NUM_PIPES];
    bit any;
    any = 1'b0;
    for (int p = 0; p < pipe_count; p++) begin
      free[p] = land_avail[p] && (tag_avail[p] || offer[q].zero);
      any |= free[p];
    end
    if (model.must_keep(q, offer[q].first)) return free[model.pipe_of[q]];
    return any;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  // check the outputs of one cycle against the reference model
  task automatic check_cycle();
    int q;
    int p;
    int t;
    int preferred;
    bit zero;
    release_t item;

    start_hold = maybe_hold;
    start_land = maybe_land;

    for (int i = 0; i < tenant_count; i++) begin
      if (tenant_busy[i] != model.busy(i)) begin
        fail($sformatf("tenant %0d busy %0b, expected %0b", i, tenant_busy[i], model.busy(i)));
      end
    end

    if (trace && grant.valid) begin
      q = int'(grant.queue);
      $display("grant %0d %0d %0d %0d %0d", now, q, queue_cfg[q].tenant, offer[q].len, grant.pipe);
    end
    track_maybe_hold();
    if (check_hold) begin
      track_stall();
      track_hold();
    end
    if (inline_grant) fail("inline grant without an inline offer");
    if (!grant.valid) begin
      if (alloc != '0 || alloc_has_tag != '0 || pin_commit) fail("allocation without a grant");
    end else begin
      q = int'(grant.queue);
      p = int'(grant.pipe);
      if (q >= NUM_QUEUES || p >= NUM_PIPES) begin
        fail($sformatf("grant to queue %0d pipe %0d out of range", q, p));
        return;
      end
      t = int'(queue_cfg[q].tenant);
      zero = offer[q].zero;
      if (alloc != NUM_PIPES'(1) << p) fail($sformatf("alloc %b for pipe %0d", alloc, p));
      if (alloc_has_tag != (grant.has_tag ? NUM_PIPES'(1) << p : '0)) fail("alloc_has_tag");
      if (!pin_commit || !pin_req_valid || !pin_ack) fail("grant without an acknowledged pin");
      if (!offer[q].valid) fail($sformatf("grant to queue %0d without an offer", q));
      if (!queue_cfg[q].enable || queue_discard[q]) fail($sformatf("grant to idle queue %0d", q));
      if (now - model.last_grant[q] < 4) begin
        fail($sformatf(
             "queue %0d granted %0d cycles after its last grant", q, now - model.last_grant[q]));
      end
      if (grant.has_tag == zero)
        fail($sformatf("queue %0d has_tag %0b for zero %0b", q, grant.has_tag, zero));
      if (pin_req_slot != offer[q].key_slot || int'(pin_req_tenant) != t) begin
        fail($sformatf(
             "pin request slot %0d tenant %0d for queue %0d", pin_req_slot, pin_req_tenant, q));
      end
      if (!land_avail[p] || grant.land != land_id[p]) fail("landing slot not the free list head");
      if (!zero && (!tag_avail[p] || grant.tag != tag_id[p]))
        fail("read tag not the free list head");
      if (grant.entry != pin_entry) fail("cache entry not the acknowledged one");
      if (!model.cap_ok(t, !zero, tenant_cfg[t])) begin
        fail($sformatf("tenant %0d over a cap: tags %0d slots %0d", t, model.tags[t], model.slots[t]
             ));
      end
      if (model.must_keep(q, offer[q].first)) begin
        if (p != model.pipe_of[q]) begin
          fail($sformatf(
               "queue %0d moved from pipe %0d to %0d with %0d chunks out",
               q,
               model.pipe_of[q],
               p,
               model.queue_chunks[q]
               ));
        end
      end else if (NUM_PIPES > 1 && model.queue_chunks_prev[q] == 0) begin
        // the pipe choice is made when the chunk is selected, a cycle earlier
        preferred = model.preferred_pipe();
        if (p != preferred && prev_free[preferred][zero] && !held_for(preferred, q, zero)) begin
          fail($sformatf(
               "queue %0d bound to pipe %0d over the less loaded pipe %0d", q, p, preferred));
        end
      end

      // take the resources and schedule their release
      model.on_grant(q, t, p, !zero, now);
      void'(land_free_list[p].pop_front());
      pool_free--;
      item.queue  = q;
      item.tenant = t;
      item.pipe   = p;
      if (!zero) begin
        item.id  = tag_free_list[p].pop_front();
        item.due = now + longint'($urandom_range(tag_delay_max, tag_delay_min));
        push_release(tag_events, item);
      end
      item.id  = int'(grant.land);
      item.due = now + longint'($urandom_range(land_delay_max, land_delay_min));
      push_release(land_events[p], item);
      item.due += longint'($urandom_range(retire_delay_max, 1));
      push_release(retire_events, item);

      record_grant(q, t, charge_of(int'(offer[q].len)), int'(offer[q].len));
      track_watch(q, t);
      track_express(q, grant.express, charge_of(int'(offer[q].len)));
      advance_queue(q);
    end

    if (tag_free_valid) model.on_tag_free(int'(tag_free_tenant));
    for (int i = 0; i < pipe_count; i++) begin
      if (land_free_valid[i]) model.on_land_free(int'(land_free_tenant[i]));
    end
    if (retire_valid) model.on_retire(int'(retire.queue), int'(retire.tenant));
  endtask

  // Next values of the avail flags, as the data mover prepares them for a
  // cycle with and without a pop. The one that applies is the flag the free
  // lists will show in the next cycle. The other is the value the lists would
  // show had the pop gone the other way, so a scheduler that takes the wrong
  // one sees a different flag whenever a list is down to its last entry.
  task automatic drive_next_room();
    bit land_next;
    bit tag_next;
    bit pool_next;
    for (int p = 0; p < pipe_count; p++) begin
      pool_next = pool_slots == 0 || pool_free > 0;
      land_next = land_free_list[p].size() > 0 && pool_next;
      tag_next  = tag_free_list[p].size() > 0 && pool_next;
      if (alloc[p]) begin
        land_avail_pop[p]  = land_next;
        land_avail_keep[p] = 1'b1;
      end else begin
        land_avail_keep[p] = land_next;
        land_avail_pop[p]  = land_free_list[p].size() > 1 && (pool_slots == 0 || pool_free > 1);
      end
      if (alloc_has_tag[p]) begin
        tag_avail_pop[p]  = tag_next;
        tag_avail_keep[p] = 1'b1;
      end else begin
        tag_avail_keep[p] = tag_next;
        tag_avail_pop[p]  = tag_free_list[p].size() > 1 && (pool_slots == 0 || pool_free > 1);
      end
    end
  endtask

  // A candidate whose commit fails only for the room of its pipe (its offer,
  // caps and pin are fine) holds that pipe: the next grant on the pipe must
  // be its own. The hold ends when its offer goes, its queue is discarded,
  // its tenant is cleared or over a cap, it is granted on the other pipe
  // once it may take either, or another queue of its tenant is granted,
  // which may spend the credit the candidate was picked with. The candidate
  // is known by its key slot, one per queue in this scenario, and its pipe by
  // the binding rule.
  task automatic track_hold();
    int x;
    int t;
    int p;
    bit room;
    for (int i = 0; i < pipe_count; i++) begin
      x = hold_queue[i];
      if (x < 0) continue;
      t = int'(queue_cfg[x].tenant);
      if (queue_discard[x] || tenant_clear[t]) hold_aborts++;
      if (!offer[x].valid || queue_discard[x] || tenant_clear[t] || !model.cap_ok(
              t, !offer[x].zero, tenant_cfg[t]
          ) || (grant.valid && int'(grant.queue) == x && int'(grant.pipe) != i) ||
              (grant.valid && int'(grant.queue) != x && int'(queue_cfg[grant.queue].tenant) == t &&
               int'(grant.pipe) != i)) begin
        hold_queue[i] = -1;
      end
    end
    if (grant.valid) begin
      p = int'(grant.pipe);
      x = hold_queue[p];
      if (x >= 0 && x != int'(grant.queue)) begin
        hold_passes++;
        if (hold_passes <= 3) begin
          $display("hold: cycle %0d, queue %0d took the room of pipe %0d while queue %0d held it",
                   now, grant.queue, p, x);
        end
      end
      hold_queue[p] = -1;
    end else if (pin_req_valid && pin_ack) begin
      x = int'(pin_req_slot);
      // The commit also refuses a queue discarded in the cycle before and a
      // tenant being cleared, so those refusals are not for room alone.
      if (x < queue_count && offer[x].valid && !queue_discard[x] && !discard_prev[x] &&
          !tenant_clear[queue_cfg[x].tenant] && model.must_keep(
              x, offer[x].first
          ) && model.cap_ok(
              int'(queue_cfg[x].tenant), !offer[x].zero, tenant_cfg[queue_cfg[x].tenant]
          )) begin
        p = model.pipe_of[x];
        room = land_avail[p] && (tag_avail[p] || offer[x].zero);
        if (!room) begin
          hold_refusals++;
          if (hold_queue[p] < 0) hold_queue[p] = x;
        end
      end
    end
  endtask

  // whether a hold of another queue may close pipe p in the select cycle to
  // a chunk of queue q
  function automatic bit held_for(int p, int q, bit zero);
    for (int x = 0; x < queue_count; x++) begin
      if (x != q && select_hold[p][x] && (select_land[p][x] || !zero)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every queue that may hold a pipe, kept until a grant shows that it holds
  // the pipe no longer. The candidate of a refused commit is known only by
  // its key slot and tenant, so every queue that offers that key may be it,
  // and a queue free to take either pipe may hold either. The binding check
  // lets a queue avoid a pipe that may be held.
  task automatic track_maybe_hold();
    int t;
    bit zero;
    bit held;
    for (int i = 0; i < pipe_count; i++) begin
      for (int x = 0; x < queue_count; x++) begin
        if (!maybe_hold[i][x]) continue;
        t = int'(queue_cfg[x].tenant);
        if (!offer[x].valid || queue_discard[x] || tenant_clear[t] ||
            (grant.valid && (int'(grant.queue) == x || (int'(grant.pipe) == i &&
            (maybe_land[i][x] || grant.has_tag))))) begin
          maybe_hold[i][x] = 1'b0;
        end
      end
    end
    if (grant.valid || !pin_req_valid || !pin_ack) return;
    for (int x = 0; x < queue_count; x++) begin
      t = int'(queue_cfg[x].tenant);
      if (!offer[x].valid || offer[x].key_slot != pin_req_slot || t != int'(pin_req_tenant))
        continue;
      if (queue_discard[x] || discard_prev[x] || tenant_clear[t]) continue;
      held = 1'b0;
      for (int i = 0; i < pipe_count; i++) held |= maybe_hold[i][x];
      if (held) continue;
      zero = offer[x].zero;
      for (int i = 0; i < pipe_count; i++) begin
        if (model.must_keep(x, offer[x].first) && model.pipe_of[x] != i) continue;
        if (land_avail[i] && (tag_avail[i] || zero)) continue;
        maybe_hold[i][x] = 1'b1;
        maybe_land[i][x] = !land_avail[i];
      end
    end
  endtask

  // A pipe whose room could go to a queue that offers a chunk, with its
  // caps, outside its offer hazard and not behind another queue's hold, must
  // be granted within the service bound. A hold left on a queue that was
  // discarded or whose tenant was cleared would stall the pipe.
  task automatic track_stall();
    bit ready;
    bit granted;
    int t;
    for (int p = 0; p < pipe_count; p++) begin
      ready = 1'b0;
      for (int q = 0; q < queue_count; q++) begin
        t = int'(queue_cfg[q].tenant);
        if (!offer[q].valid || queue_discard[q] || now <= stale_until[q]) continue;
        if (now - model.last_grant[q] < 5) continue;
        if (!model.cap_ok(t, !offer[q].zero, tenant_cfg[t])) continue;
        if (model.must_keep(q, offer[q].first) && model.pipe_of[q] != p) continue;
        if (hold_queue[p] >= 0 && hold_queue[p] != q) continue;
        if (land_avail[p] && (tag_avail[p] || offer[q].zero)) ready = 1'b1;
      end
      granted = grant.valid && int'(grant.pipe) == p;
      if (granted || !ready) stall_count[p] = 0;
      else stall_count[p]++;
      if (stall_count[p] > stall_max) stall_max = stall_count[p];
    end
  endtask

  task automatic remember_cycle();
    select_hold = start_hold;
    select_land = start_land;
    for (int q = 0; q < queue_count; q++) discard_prev[q] = queue_discard[q];
    for (int p = 0; p < pipe_count; p++) begin
      prev_free[p][0] = land_avail[p] && tag_avail[p];
      prev_free[p][1] = land_avail[p];
    end
  endtask

  // bytes per grant, kept for the window check
  function automatic void record_grant(int q, int t, int charge, int len);
    grant_count++;
    tenant_grants[t]++;
    if (now < measure_from) return;
    granted_bytes[q] += longint'(len);
    tenant_bytes[t] += longint'(len);
    tenant_charged[t] += longint'(charge);
    total_bytes += longint'(len);
    if (check_fairness) begin
      window_total.push_back(total_bytes);
      window_tenant.push_back(tenant_bytes);
      window_queue.push_back(granted_bytes);
    end
    if (charge == 0) $fatal(1, "charge of zero");
  endfunction

  // grants that pass a ringing client before its first grant
  function automatic void track_watch(int q, int t);
    for (int w = 0; w < queue_count; w++) begin
      if (!watch_armed[w]) continue;
      if (w == q) begin
        watch_armed[w] = 1'b0;
        watch_rings[w]++;
        if (watch_count[w] > watch_worst[w]) watch_worst[w] = watch_count[w];
      end else if (w == 0 ? t != 0 : t == int'(queue_cfg[w].tenant)) begin
        watch_count[w]++;
      end
    end
  endfunction

  // A job of the express queue must be granted in the express class, with at
  // most express_limit grants passing it, whenever its tenant's budget is
  // open by the rule: a period ends after every EXPRESS_REFILL_BYTES of
  // normal grants, so with that many since the job before the last one the
  // period holds at most the last job, one chunk. Other rings are counted
  // but not checked.
  function automatic void arm_express();
    express_armed = now >= measure_from;
    express_passes = 0;
    express_rang_at = now;
    express_checked = normal_bytes - express_mark[1] >=
        longint'(EXPRESS_REFILL_BYTES + CHUNK_MAX_BYTES);
    if (express_armed && int'(u_dut.u_tenant_credit.deficit_r[0]) <= -int'(CHUNK_MAX_BYTES)) begin
      express_in_debt++;
    end
  endfunction

  task automatic track_express(int q, bit express, int charge);
    if (!express) normal_bytes += longint'(charge);
    if (express_queue < 0) return;
    if (q != express_queue) begin
      if (express_armed) express_passes++;
      return;
    end
    express_mark[1] = express_mark[0];
    express_mark[0] = normal_bytes;
    if (!express_armed) return;
    express_armed = 1'b0;
    express_rings++;
    if (!express_checked) return;
    express_checks++;
    if (express_passes > express_worst) express_worst = express_passes;
    if (now - express_rang_at > express_cycles) express_cycles = now - express_rang_at;
    if (!express) begin
      fail($sformatf("job of idle queue %0d not express, %0d grants passed it", q, express_passes));
    end else if (express_passes > express_limit) begin
      fail($sformatf(
           "express job of queue %0d passed by %0d grants, limit %0d",
           q,
           express_passes,
           express_limit
           ));
    end
  endtask

  task automatic check_express();
    $display("express: %0d rings, %0d checked, %0d with tenant 0 at or below -%0d", express_rings,
             express_checks, express_in_debt, CHUNK_MAX_BYTES);
    $display("express: at most %0d grants passed a job, limit %0d, at most %0d cycles to its grant",
             express_worst, express_limit, express_cycles);
    if (express_checks < 100) fail($sformatf("only %0d express jobs checked", express_checks));
    if (express_checks < express_rings * 9 / 10) fail("fewer than 90% of the rings checked");
    if (scenario == "express_debt" && express_in_debt < 50) begin
      fail($sformatf("only %0d rings found tenant 0 in debt", express_in_debt));
    end
  endtask

  task automatic check_watch();
    for (int w = 0; w < queue_count; w++) begin
      if (watch_limit[w] == 0) continue;
      $display("isolate: queue %0d rang %0d times, at most %0d grants passed it, limit %0d", w,
               watch_rings[w], watch_worst[w], watch_limit[w]);
      if (watch_rings[w] < 10) fail($sformatf("queue %0d rang only %0d times", w, watch_rings[w]));
      if (watch_worst[w] > watch_limit[w])
        fail($sformatf("idle client %0d not served ahead of the round", w));
    end
  endtask

  // a zero-length chunk is charged 16 bytes, so both tenants get equal charges
  task automatic check_zero();
    real got;
    got = real'(tenant_charged[0]) / real'(tenant_charged[0] + tenant_charged[1]);
    $display("zero: tenant of zero-length chunks got %0.2f%% of the charged bytes in %0d grants",
             100.0 * got, tenant_charged[0] / longint'(ZERO_CHARGE));
    if (got > 0.5 * (1.0 + SHARE_TOLERANCE) || got < 0.5 * (1.0 - SHARE_TOLERANCE)) begin
      fail("zero-length chunks not charged 16 bytes");
    end
  endtask

  // A tenant under a cap of less than two slots holds at most one grant, and
  // its chunks retire within about 300 cycles of their grant, so it gets one
  // grant per 600 cycles at the least.
  task automatic check_small_cap();
    for (int t = 0; t < small_cap_tenants; t++) begin
      $display("small cap: tenant %0d CAP_BUF_BYTES %0d, %0d grants", t,
               tenant_cfg[t].cap_buf_bytes, tenant_grants[t]);
      if (tenant_grants[t] < run_cycles / 600) begin
        fail($sformatf(
             "tenant %0d under a cap below two slots got only %0d grants", t, tenant_grants[t]));
      end
    end
  endtask

  // service: cycles a queue has waited with everything it needs
  task automatic track_service();
    for (int q = 0; q < queue_count; q++) begin
      int t;
      bit ready;
      t = int'(queue_cfg[q].tenant);
      ready = queue_cfg[q].enable && !queue_discard[q] && backlog[q] && offer[q].valid &&
          now > stale_until[q] &&
          offer_room(q) && model.cap_ok(t, !offer[q].zero, tenant_cfg[t]) && (ack_percent == 100);
      if (grant.valid && int'(grant.queue) == q) wait_count[q] = 0;
      else if (ready) wait_count[q]++;
      else wait_count[q] = 0;
      if (wait_count[q] > wait_max) wait_max = wait_count[q];
    end
  endtask

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_service
    a_service_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !service_active)
        wait_count[q] <= service_bound);
  end

  // Bound on the cycles a queue waits with its offer, room and pin, from the
  // weights and quanta. A client's credit lies between minus one chunk and
  // two quanta. The queue's siblings take at most two turns each before it,
  // its tenant needs enough level-one turns to cover them, and every other
  // tenant takes at most one turn per level-one round. Between two grants
  // there is at most one failed commit, the round hold and the round end.
  function automatic int compute_service_bound();
    longint worst;
    longint charge_min;
    int     hold_gap;
    hold_gap = int'(ROUND_HOLD) + 3;
    worst = 0;
    charge_min = longint'(CHUNK_MAX_BYTES);
    for (int q = 0; q < queue_count; q++) begin
      if (queue_cfg[q].enable) begin
        if (zero_percent[q] != 0 && longint'(ZERO_CHARGE) < charge_min) begin
          charge_min = longint'(ZERO_CHARGE);
        end
        if (longint'(len_min[q]) < charge_min) charge_min = longint'(len_min[q]);
      end
    end
    for (int x = 0; x < queue_count; x++) begin
      int     tx;
      int     siblings;
      int     tenants;
      longint level_two;
      longint level_one;
      longint rounds;
      longint turn;
      longint periods;
      longint budget_periods;
      longint grants;
      longint bound;
      if (!queue_cfg[x].enable) continue;
      tx = int'(queue_cfg[x].tenant);
      level_two = 0;
      siblings = 0;
      for (int k = 0; k < queue_count; k++) begin
        if (k == x || !queue_cfg[k].enable || int'(queue_cfg[k].tenant) != tx) continue;
        level_two += 2 * turn_bytes(QUEUE_QUANTUM, int'(queue_cfg[k].weight));
        siblings++;
      end
      turn = quantum_bytes(TENANT_QUANTUM, int'(tenant_cfg[tx].weight)) -
          longint'(CHUNK_MAX_BYTES) + 1;
      rounds = (level_two + turn - 1) / turn + 2;
      level_one = 0;
      tenants = 0;
      for (int t = 0; t < tenant_count; t++) begin
        bit present;
        present = 1'b0;
        for (int k = 0; k < queue_count; k++) begin
          if (queue_cfg[k].enable && int'(queue_cfg[k].tenant) == t) present = 1'b1;
        end
        if (t == tx || !present) continue;
        level_one += (rounds + 1) * turn_bytes(TENANT_QUANTUM, int'(tenant_cfg[t].weight));
        tenants++;
      end
      // every tenant, the queue's own included, may take two chunks of
      // express grants in each budget period, and a period ends at every
      // round end and after every EXPRESS_REFILL_BYTES of other grants
      budget_periods = rounds + 1 + (level_one + level_two + longint'(EXPRESS_REFILL_BYTES) - 1) /
          longint'(EXPRESS_REFILL_BYTES);
      level_one += budget_periods * (tenants + 1) * EXPRESS_BUDGET;
      periods = (rounds + 1) * tenants + 2 * siblings;
      grants  = (level_one + level_two) / charge_min + periods;
      bound   = (grants + 1) * longint'(hold_gap) + 1;
      if (bound > worst) worst = bound;
    end
    return int'(worst);
  endfunction

  // A queue's bytes arrive one quantum per round, so a queue that gets fewer
  // than twenty quanta in a window cannot match its share to 5%. Such a queue
  // is checked against its tenant's bytes in the same window instead. Its
  // credit lies between minus one chunk and two quanta, so it may lead or lag
  // by two quanta and a chunk.
  function automatic bit coarse_queue(int q, real share);
    return share < 20.0 * real'(QUEUE_QUANTUM * weight_of(int'(queue_cfg[q].weight)));
  endfunction

  // tenant and queue shares over every window of 256 KiB
  task automatic check_windows();
    int     start;
    longint bytes;
    real    worst_tenant;
    real    worst_queue;
    real    weight_sum;
    real    queue_weight_sum[NUM_TENANTS];
    real    share;
    real    error;
    longint windows;
    int     worst_tenant_at;
    int     worst_tenant_id;
    int     worst_queue_at;
    int     worst_queue_id;
    real    worst_coarse;
    int     worst_coarse_id;
    worst_coarse = 0.0;
    worst_coarse_id = -1;
    worst_tenant_at = 0;
    worst_tenant_id = 0;
    worst_queue_at = 0;
    worst_queue_id = 0;
    worst_tenant = 0.0;
    worst_queue = 0.0;
    weight_sum = 0.0;
    windows = 0;
    for (int t = 0; t < tenant_count; t++) queue_weight_sum[t] = 0.0;
    for (int q = 0; q < queue_count; q++) begin
      if (queue_cfg[q].enable) begin
        queue_weight_sum[queue_cfg[q].tenant] += real'(weight_of(int'(queue_cfg[q].weight)));
      end
    end
    for (int t = 0; t < tenant_count; t++) begin
      if (queue_weight_sum[t] > 0.0) weight_sum += real'(weight_of(int'(tenant_cfg[t].weight)));
    end
    start = 0;
    for (int i = 1; i < window_total.size(); i++) begin
      while (start + 1 < i && window_total[i] - window_total[start+1] >= WINDOW_BYTES) start++;
      bytes = window_total[i] - window_total[start];
      if (bytes < WINDOW_BYTES) continue;
      windows++;
      for (int t = 0; t < tenant_count; t++) begin
        if (queue_weight_sum[t] == 0.0) continue;
        share = real'(weight_of(int'(tenant_cfg[t].weight))) / weight_sum * real'(bytes);
        error = (real'(window_tenant[i][t] - window_tenant[start][t]) - share) / share;
        if (error < 0.0) error = -error;
        if (error > worst_tenant) begin
          worst_tenant = error;
          worst_tenant_at = i;
          worst_tenant_id = t;
        end
      end
      for (int q = 0; q < queue_count; q++) begin
        int  t;
        real part;
        if (!queue_cfg[q].enable) continue;
        t = int'(queue_cfg[q].tenant);
        part = real'(weight_of(int'(queue_cfg[q].weight))) / queue_weight_sum[t];
        share = real'(weight_of(int'(tenant_cfg[t].weight))) / weight_sum * part * real'(bytes);
        if (coarse_queue(q, share)) begin
          share = part * real'(window_tenant[i][t] - window_tenant[start][t]);
          error = real'(window_queue[i][q] - window_queue[start][q]) - share;
          if (error < 0.0) error = -error;
          error = error /
              real'(2 * QUEUE_QUANTUM * weight_of(int'(queue_cfg[q].weight)) + len_max[q]);
          if (error > worst_coarse) begin
            worst_coarse = error;
            worst_coarse_id = q;
          end
        end else begin
          error = (real'(window_queue[i][q] - window_queue[start][q]) - share) / share;
          if (error < 0.0) error = -error;
          if (error > worst_queue) begin
            worst_queue = error;
            worst_queue_at = i;
            worst_queue_id = q;
          end
        end
      end
    end
    $display(
        "fairness: %0d windows of 256 KiB, worst tenant error %0.2f%%, worst queue error %0.2f%%",
        windows, 100.0 * worst_tenant, 100.0 * worst_queue);
    if (worst_coarse_id >= 0) begin
      $display(
          "fairness: queues under twenty quanta a window, worst deviation from the tenant's bytes %0.2f of two quanta and a chunk (queue %0d)",
          worst_coarse, worst_coarse_id);
    end
    $display(
        "fairness: worst tenant %0d in the window ending at grant %0d of %0d, worst queue %0d at grant %0d",
        worst_tenant_id, worst_tenant_at, window_total.size(), worst_queue_id, worst_queue_at);
    for (int t = 0; t < tenant_count; t++) begin
      if (queue_weight_sum[t] > 0.0) begin
        $display("fairness: tenant %0d weight %0d share %0.2f%% expected %0.2f%%", t, weight_of(
                 int'(tenant_cfg[t].weight)), 100.0 * real'(tenant_bytes[t]) / real'(total_bytes),
                 100.0 * real'(weight_of(int'(tenant_cfg[t].weight))) / weight_sum);
      end
    end
    if (windows < 20) fail($sformatf("only %0d full windows", windows));
    if (worst_tenant > SHARE_TOLERANCE) fail("tenant share outside 5% in a window");
    if (worst_queue > SHARE_TOLERANCE) fail("queue share outside 5% in a window");
    if (worst_coarse > 1.0) fail("queue share off by more than two quanta in a window");
  endtask

  // a ringing tenant and a ringing queue get no more than their shares
  task automatic check_late();
    real weight_sum;
    real share;
    real got;
    weight_sum = 0.0;
    for (int t = 0; t < tenant_count; t++)
      weight_sum += real'(weight_of(int'(tenant_cfg[t].weight)));
    share = real'(weight_of(int'(tenant_cfg[0].weight))) / weight_sum;
    got   = real'(tenant_bytes[0]) / real'(total_bytes);
    $display("late: ringing tenant got %0.2f%% of %0d bytes, share %0.2f%%", 100.0 * got,
             total_bytes, 100.0 * share);
    if (got > share * (1.0 + SHARE_TOLERANCE)) fail("ringing tenant above its share");
    if (got < share * 0.5) fail("ringing tenant starved");
    got   = real'(granted_bytes[ring_queue]) / real'(tenant_bytes[1]);
    share = 1.0 / 9.0;
    $display("late: ringing queue got %0.2f%% of its tenant's bytes, share %0.2f%%", 100.0 * got,
             100.0 * share);
    if (got > share * (1.0 + SHARE_TOLERANCE)) fail("ringing queue above its share");
    if (got < share * 0.5) fail("ringing queue starved");
  endtask

  // light tenants that ring often stay within their shares, heavy ones keep
  // theirs
  task automatic check_light();
    real weight_sum;
    real share;
    real got;
    real light_max;
    real heavy_min;
    weight_sum = 0.0;
    light_max  = 0.0;
    heavy_min  = 1.0;
    for (int t = 0; t < tenant_count; t++)
      weight_sum += real'(weight_of(int'(tenant_cfg[t].weight)));
    for (int t = 0; t < tenant_count; t++) begin
      share = real'(weight_of(int'(tenant_cfg[t].weight))) / weight_sum;
      got   = real'(tenant_bytes[t]) / real'(total_bytes);
      $display("light: tenant %0d weight %0d got %0.2f%% of %0d bytes, share %0.2f%%", t,
               weight_of(int'(tenant_cfg[t].weight)), 100.0 * got, total_bytes, 100.0 * share);
      if (t < 8 && got / share > light_max) light_max = got / share;
      if (t >= 8 && got / share < heavy_min) heavy_min = got / share;
    end
    $display("light: most of a light tenant %0.3f of its share, least of a heavy tenant %0.3f",
             light_max, heavy_min);
    if (light_max > 1.0 + SHARE_TOLERANCE) fail("a light tenant above its share");
    if (heavy_min < 1.0 - SHARE_TOLERANCE) fail("a heavy tenant below its share");
  endtask

  initial begin
    queue_count  = NUM_QUEUES;
    tenant_count = NUM_TENANTS;
    pipe_count   = NUM_PIPES;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "legal";
    trace = $test$plusargs("trace");
    model = new();
    errors = 0;
    now = 0;
    configure();
    if (check_service) service_bound = compute_service_bound();
    hold_refusals = 0;
    hold_passes = 0;
    hold_aborts = 0;
    stall_max = 0;
    if (check_hold) service_bound = compute_service_bound();
    service_active = 1'b0;
    resets = 0;
    restart_state();

    // reset
    rst_n = 1'b0;
    queue_discard = '0;
    tenant_clear = '0;
    backlog = '0;
    tag_avail = '0;
    land_avail = '0;
    tag_avail_keep = '1;
    tag_avail_pop = '1;
    land_avail_keep = '1;
    land_avail_pop = '1;
    pin_ack = 1'b0;
    pin_entry = '0;
    tag_free_valid = 1'b0;
    tag_free_tenant = '0;
    land_free_valid = '0;
    retire_valid = 1'b0;
    retire = '0;
    for (int q = 0; q < queue_count; q++) offer[q] = '0;
    for (int p = 0; p < pipe_count; p++) begin
      tag_id[p] = '0;
      land_id[p] = '0;
      land_free_tenant[p] = '0;
    end
    repeat (4) @(posedge clk);
    // The free lists show their heads as soon as the reset ends, as the data
    // mover's do.
    #0.5 rst_n = 1'b1;
    drive_heads();
    service_active = check_service;
    $display("scenario %s: %0d queues, %0d pipes, %0d cycles", scenario, NUM_QUEUES, NUM_PIPES,
             run_cycles);
    if (check_service) $display("service: bound %0d cycles", service_bound);

    next_reset = (reset_gap_max != 0) ? longint'($urandom_range(reset_gap_max, reset_gap_min)) : -1;
    for (now = 0; now < run_cycles; now++) begin
      // i_rst_n low for exactly one clock edge, with grants and releases in flight
      if (now == next_reset) begin
        rst_n = 1'b0;
        @(posedge clk);
        #0.1;
        rst_n = 1'b1;
        restart_state();
        resets++;
        next_reset = now + longint'($urandom_range(reset_gap_max, reset_gap_min));
      end else begin
        @(posedge clk);
        #0.1;
      end
      drive_cycle();
      @(negedge clk);
      if (check_service) track_service();
      check_cycle();
      drive_next_room();
      remember_cycle();
    end

    $display("grants %0d, bytes measured %0d", grant_count, total_bytes);
    if (reset_gap_max != 0) begin
      $display("reset: %0d resets of one cycle", resets);
      if (resets < 10) fail($sformatf("only %0d resets", resets));
    end
    if (check_service)
      $display("service: longest wait %0d cycles, bound %0d", wait_max, service_bound);
    if (check_fairness) check_windows();
    if (scenario == "late") check_late();
    if (scenario == "express_light") check_light();
    if (scenario == "isolate") check_watch();
    if (express_queue >= 0) check_express();
    if (scenario == "zero") check_zero();
    if (small_cap_tenants != 0) check_small_cap();
    if (check_hold) begin
      $display("hold: %0d candidates refused only by room, %0d grants passed a held pipe",
               hold_refusals, hold_passes);
      $display(
          "hold: %0d holds ended by a discard or a tenant clear, longest stall %0d cycles, bound %0d",
          hold_aborts, stall_max, service_bound);
      if (hold_passes != 0) fail("the room of a pipe went past the queue that held it");
      if (stall_max > service_bound) fail("a pipe with room and a ready queue went ungranted");
      if (scenario == "hold_abort" && hold_aborts == 0) fail("no hold was ended by an abort");
    end
    if (grant_count < run_cycles / 50) fail($sformatf("only %0d grants", grant_count));
    errors += model.errors;
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
