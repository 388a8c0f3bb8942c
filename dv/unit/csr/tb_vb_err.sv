module tb_vb_err #(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES = 2,
    parameter int CYCLES = 30000
);

  import vb_pkg::*;

  localparam int QUIET_CYCLES = 4;
  localparam int SOURCES = 3;

  logic                         clk;
  logic                         rst_n;
  tenant_t                      queue_tenant    [NUM_QUEUES];
  logic       [ NUM_QUEUES-1:0] abort_req;
  logic       [NUM_TENANTS-1:0] treset_start;
  logic       [NUM_TENANTS-1:0] busy_desc;
  logic       [NUM_TENANTS-1:0] busy_sched;
  logic       [NUM_TENANTS-1:0] busy_keycache;
  logic       [NUM_TENANTS-1:0] busy_dma;
  logic       [NUM_TENANTS-1:0] busy_inline;
  logic       [NUM_TENANTS-1:0] busy_mode       [ NUM_PIPES];
  logic       [ NUM_QUEUES-1:0] queue_discard;
  logic       [NUM_TENANTS-1:0] treset_active;
  logic       [NUM_TENANTS-1:0] treset_done;
  logic       [ NUM_QUEUES-1:0] queue_clear;
  logic       [NUM_TENANTS-1:0] tenant_clear;
  logic                         source_valid    [   SOURCES];
  log_event_t                   source_event    [   SOURCES];
  logic                         log_valid;
  log_event_t                   log_event;
  logic       [ NUM_QUEUES-1:0] log_drop_queues;

  vb_err #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PIPES (NUM_PIPES)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_queue_tenant   (queue_tenant),
      .i_abort_req      (abort_req),
      .i_treset_start   (treset_start),
      .i_busy_desc      (busy_desc),
      .i_busy_sched     (busy_sched),
      .i_busy_keycache  (busy_keycache),
      .i_busy_dma       (busy_dma),
      .i_busy_inline    (busy_inline),
      .i_busy_mode      (busy_mode),
      .o_queue_discard  (queue_discard),
      .o_treset_active  (treset_active),
      .o_treset_done    (treset_done),
      .o_queue_clear    (queue_clear),
      .o_tenant_clear   (tenant_clear),
      .i_desc_log_valid (source_valid[0]),
      .i_desc_log       (source_event[0]),
      .i_dma_log_valid  (source_valid[1]),
      .i_dma_log        (source_event[1]),
      .i_key_log_valid  (source_valid[2]),
      .i_key_log        (source_event[2]),
      .o_log_valid      (log_valid),
      .o_log            (log_event),
      .o_log_drop_queues(log_drop_queues)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reset model: a tenant is done once its busy bits were low in four
  // consecutive cycles counted from the start cycle, and the pulse follows
  // two cycles after the fourth
  bit                          active_model     [NUM_TENANTS];
  int                          quiet_model      [NUM_TENANTS];
  int                          done_due         [NUM_TENANTS];
  int                          start_cycle      [NUM_TENANTS];
  bit                          abort_prev       [ NUM_QUEUES];
  tenant_t                     tenant_prev      [ NUM_QUEUES];

  // log model: inputs in order, outputs must follow in order, and every
  // missing event must be counted by a drop marker
  log_event_t                  sent             [          $];
  int                          dropped_total;
  int                          marker_total;
  int                          delivered;

  // queues of the dropped queue error events, and those the markers name
  logic       [NUM_QUEUES-1:0] error_drops;
  logic       [NUM_QUEUES-1:0] marked_queues;
  int                          error_drops_seen;

  // stimulus controls
  int                          busy_rate;
  int                          start_rate;
  int                          log_rate;
  int                          abort_rate;
  int                          hold_unit;
  int                          hold_tenant;
  int                          cycle;

  // statistics
  int                          errors;
  int                          resets_done;
  int                          markers;
  int                          held_resets;

  function automatic logic [NUM_QUEUES-1:0] error_queue(input log_event_t event_in);
    logic [NUM_QUEUES-1:0] result;
    result = '0;
    if ((event_in.code == LOG_DESC_READ || event_in.code == LOG_CMPL_WRITE) &&
        int'(event_in.queue) < NUM_QUEUES) begin
      result[event_in.queue] = 1'b1;
    end
    return result;
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  function automatic logic [NUM_TENANTS-1:0] busy_any();
    logic [NUM_TENANTS-1:0] result;
    result = busy_desc | busy_sched | busy_keycache | busy_dma | busy_inline;
    for (int p = 0; p < NUM_PIPES; p++) result |= busy_mode[p];
    return result;
  endfunction

  task automatic clear_model();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      active_model[t] = 0;
      quiet_model[t] = 0;
      done_due[t] = -1;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort_prev[q]  = 0;
      tenant_prev[q] = queue_tenant[q];
    end
    sent.delete();
  endtask

  task automatic drive();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [4 + NUM_PIPES:0] bits;
      for (int b = 0; b < 5 + NUM_PIPES; b++) bits[b] = ($urandom_range(99) < busy_rate);
      // one unit of one tenant stays busy while a test holds it
      if (t == hold_tenant && hold_unit >= 0) bits[hold_unit] = 1'b1;
      busy_desc[t] = bits[0];
      busy_sched[t] = bits[1];
      busy_keycache[t] = bits[2];
      busy_dma[t] = bits[3];
      for (int p = 0; p < NUM_PIPES; p++) busy_mode[p][t] = bits[4+p];
      busy_inline[t]  = bits[4+NUM_PIPES];
      treset_start[t] = ($urandom_range(999) < start_rate);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if ($urandom_range(99) < abort_rate) abort_req[q] = ~abort_req[q];
      if ($urandom_range(499) == 0) queue_tenant[q] = tenant_t'($urandom);
    end
    for (int s = 0; s < SOURCES; s++) begin
      source_valid[s] = ($urandom_range(99) < log_rate);
      source_event[s] = '{
          code: log_code_e'($urandom_range(6, 1)),
          queue: queue_t'($urandom),
          detail: 16'($urandom)
      };
    end
  endtask

  task automatic observe();
    logic [NUM_TENANTS-1:0] busy;
    if (!rst_n) begin
      if (treset_done != '0 || queue_clear != '0 || tenant_clear != '0 || log_valid) begin
        fail("pulse output in reset");
      end
      return;
    end
    busy = busy_any();

    // reset sequencing
    for (int t = 0; t < NUM_TENANTS; t++) begin
      bit done_now;
      done_now = (done_due[t] == cycle);
      if (treset_done[t] !== done_now) begin
        fail($sformatf("tenant %0d done %0b, expected %0b", t, treset_done[t], done_now));
      end
      if (tenant_clear[t] !== done_now) fail($sformatf("tenant %0d clear differs", t));
      if (treset_active[t] !== (active_model[t] && !done_now)) begin
        fail(
            $sformatf(
            "tenant %0d active %0b, expected %0b", t, treset_active[t], active_model[t] && !done_now
            ));
      end
      if (done_now) begin
        resets_done++;
        if (cycle - start_cycle[t] > 40) held_resets++;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bit expected;
      bit clear_expected;
      expected = abort_prev[q] || active_model[tenant_prev[q]] || done_due[tenant_prev[q]] == cycle;
      clear_expected = done_due[tenant_prev[q]] == cycle;
      if (queue_discard[q] !== expected) fail($sformatf("queue %0d discard differs", q));
      if (queue_clear[q] !== clear_expected) fail($sformatf("queue %0d clear differs", q));
      abort_prev[q]  = abort_req[q];
      tenant_prev[q] = queue_tenant[q];
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (done_due[t] == cycle) begin
        active_model[t] = 0;
        done_due[t] = -1;
      end
      if (!active_model[t] && done_due[t] < 0) begin
        if (treset_start[t]) begin
          active_model[t] = 1;
          start_cycle[t]  = cycle;
          quiet_model[t]  = busy[t] ? 0 : 1;
        end
      end else if (done_due[t] < 0) begin
        quiet_model[t] = busy[t] ? 0 : quiet_model[t] + 1;
      end
      if (active_model[t] && done_due[t] < 0 && quiet_model[t] == QUIET_CYCLES) begin
        done_due[t] = cycle + 2;
      end
    end

    // merged log
    if (log_valid) begin
      if (log_event.code == LOG_NONE) begin
        markers++;
        marker_total += int'(log_event.detail);
        marked_queues |= log_drop_queues;
      end else begin
        // events between the last delivered one and this one were dropped
        int index;
        index = -1;
        foreach (sent[i]) begin
          if (index < 0 && sent[i] == log_event) index = i;
        end
        if (index < 0) begin
          fail($sformatf("log event %p was never sent", log_event));
        end else begin
          dropped_total += index;
          for (int i = 0; i < index; i++) error_drops |= error_queue(sent[i]);
          for (int i = 0; i <= index; i++) void'(sent.pop_front());
          delivered++;
        end
      end
    end
    if (log_drop_queues != '0 && !(log_valid && log_event.code == LOG_NONE)) begin
      fail("drop queues outside a marker");
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (source_valid[s]) sent.push_back(source_event[s]);
    end
  endtask

  initial begin
    int watchdog;
    watchdog = 0;
    forever begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      observe();
      if (++watchdog > 10 * CYCLES) $fatal(1, "watchdog: test ran past %0d cycles", 10 * CYCLES);
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // events still in the log before the reset count as dropped
  task automatic settle_log();
    int saved_rate;
    saved_rate = log_rate;
    log_rate   = 0;
    wait_cycles(20);
    dropped_total += sent.size();
    foreach (sent[i]) error_drops |= error_queue(sent[i]);
    sent.delete();
    if (marked_queues !== error_drops) begin
      fail($sformatf("markers name %h, dropped %h", marked_queues, error_drops));
    end
    error_drops_seen += $countones(error_drops);
    error_drops = '0;
    marked_queues = '0;
    log_rate = saved_rate;
  endtask

  // the log drains first, reset sequencing stays under traffic
  task automatic apply_reset(input int length);
    settle_log();
    rst_n = 1'b0;
    wait_cycles(length);
    clear_model();
    rst_n = 1'b1;
  endtask

  // Each unit by itself holds a reset. The data mover's busy bit covers
  // writes still waiting for B, the descriptor engine's covers every job
  // entry and control transfer.
  task automatic test_each_unit_holds();
    busy_rate  = 0;
    start_rate = 0;
    for (int unit = 0; unit < 5 + NUM_PIPES; unit++) begin
      int t;
      t = unit % NUM_TENANTS;
      hold_tenant = t;
      hold_unit = unit;
      wait_cycles(2);
      start_rate = 1000;
      @(negedge clk);
      #2;
      start_rate = 0;
      wait_cycles(100);
      if (!treset_active[t])
        fail($sformatf("reset of tenant %0d ended while unit %0d busy", t, unit));
      hold_unit = -1;
      wait_cycles(10);
      if (treset_active[t]) fail($sformatf("reset of tenant %0d did not end", t));
    end
  endtask

  // a busy pulse shorter than the window restarts the count
  task automatic test_short_gaps();
    busy_rate  = 50;
    start_rate = 5;
    wait_cycles(CYCLES / 3);
    busy_rate  = 10;
    log_rate   = 60;
    abort_rate = 2;
    wait_cycles(CYCLES / 3);
    log_rate = 10;
    apply_reset(2);
    busy_rate = 20;
    wait_cycles(CYCLES / 3);
    busy_rate  = 0;
    start_rate = 0;
    log_rate   = 0;
    wait_cycles(50);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    resets_done = 0;
    markers = 0;
    held_resets = 0;
    dropped_total = 0;
    marker_total = 0;
    delivered = 0;
    error_drops = '0;
    marked_queues = '0;
    error_drops_seen = 0;
    busy_rate = 0;
    start_rate = 0;
    log_rate = 0;
    abort_rate = 0;
    hold_unit = -1;
    hold_tenant = 0;
    abort_req = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_tenant[q] = tenant_t'(q % NUM_TENANTS);
    end
    rst_n = 1'b0;
    wait_cycles(3);
    clear_model();
    rst_n = 1'b1;

    test_each_unit_holds();
    test_short_gaps();

    settle_log();
    if (dropped_total != marker_total) begin
      fail($sformatf("%0d events dropped, markers count %0d", dropped_total, marker_total));
    end
    $display("tenant resets %0d, held %0d, log delivered %0d dropped %0d markers %0d", resets_done,
             held_resets, delivered, dropped_total, markers);
    $display("queues named by markers %0d", error_drops_seen);
    if (resets_done < 50 || held_resets < 4 + NUM_PIPES || markers < 5 || delivered < 1000 ||
        error_drops_seen < 1) begin
      fail("stimulus did not reach its targets");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
