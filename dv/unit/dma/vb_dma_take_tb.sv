module vb_dma_take_tb;
  import vb_pkg::*;
  import vb_dma_pkg::*;

  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned OTHERS = 8;
  localparam int unsigned EXPRESS_QUEUE = 9;
  localparam int unsigned WAIT_CYCLES = 200;

  logic                            clk;
  logic                            rst_n;
  logic        [    NUM_PIPES-1:0] out_done_valid;
  out_done_t                       out_done        [    NUM_PIPES];
  logic        [  NUM_TENANTS-1:0] treset_active;
  logic        [  NUM_TENANTS-1:0] tenant_full_nxt;
  logic        [  NUM_TENANTS-1:0] tenant_hold_nxt;
  logic        [  NUM_TENANTS-1:0] tenant_wait_nxt;
  logic                            dst_accept;
  logic                            seg_first;
  logic                            retire_valid;
  tenant_t                         retire_tenant;
  logic        [   MAX_QUEUES-1:0] dst_queue_ready;
  logic        [        QUEUE_W:0] dst_park_count;
  logic        [TAKE_RELEASES-1:0] release_valid;
  queue_t                          release_queue   [TAKE_RELEASES];
  logic                            held_valid;
  held_t                           held;
  logic        [   MAX_QUEUES-1:0] dst_queue_hold;
  logic        [   MAX_QUEUES-1:0] write_wait;

  int unsigned                     errors;
  int unsigned                     taken_queue     [            $];
  int unsigned                     taken_slot      [            $];
  int unsigned                     taken_express   [            $];
  logic                            accept_next;

  vb_dma_wr_take #(
      .NUM_PIPES(NUM_PIPES)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_out_done_valid (out_done_valid),
      .i_out_done       (out_done),
      .i_treset_active  (treset_active),
      .i_tenant_full_nxt(tenant_full_nxt),
      .i_tenant_hold_nxt(tenant_hold_nxt),
      .i_tenant_wait_nxt(tenant_wait_nxt),
      .i_dst_accept     (dst_accept),
      .i_seg_first      (seg_first),
      .i_retire_valid   (retire_valid),
      .i_retire_tenant  (retire_tenant),
      .i_dst_queue_ready(dst_queue_ready),
      .i_dst_park_count (dst_park_count),
      .i_release_valid  (release_valid),
      .i_release_queue  (release_queue),
      .i_load           (1'b1),
      .o_held_valid     (held_valid),
      .o_held           (held),
      .o_dst_queue_hold (dst_queue_hold),
      .o_write_wait     (write_wait)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %s", message);
  endfunction

  // the mapper accepts every request a cycle after the held register sees it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_next <= 1'b0;
    end else begin
      accept_next <= held_valid && held.write;
      if (held_valid) begin
        taken_queue.push_back(32'(held.record.queue));
        taken_slot.push_back(32'(held.record.slot));
        taken_express.push_back(32'(held.record.express));
      end
    end
  end

  assign dst_accept = accept_next;

  task automatic hand_over(input int unsigned queue, input int unsigned slot, input bit express,
                           input bit first);
    @(negedge clk);
    out_done_valid[0] = 1'b1;
    out_done[0] = '0;
    out_done[0].slot = out_t'(slot);
    out_done[0].job = job_t'(slot);
    out_done[0].queue = queue_t'(queue);
    out_done[0].tenant = tenant_t'(queue % NUM_TENANTS);
    out_done[0].bytes = OUT_LEN_W'(256);
    out_done[0].status = ST_OK;
    out_done[0].first = first;
    out_done[0].last = 1'b1;
    out_done[0].express = express;
    @(negedge clk);
    out_done_valid[0] = 1'b0;
  endtask

  // the request of a queue ends with its one segment
  task automatic end_request(input int unsigned queue);
    @(negedge clk);
    seg_first = 1'b1;
    release_valid[1] = 1'b1;
    release_queue[1] = queue_t'(queue);
    @(negedge clk);
    seg_first = 1'b0;
    release_valid[1] = 1'b0;
  endtask

  task automatic wait_taken(input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (taken_queue.size() < count && waited < WAIT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (taken_queue.size() != count) begin
      fail($sformatf("%0d records taken, %0d expected", taken_queue.size(), count));
    end
  endtask

  // Every queue has a request outstanding when its second record arrives, so
  // the second records are young, except the express record of the last
  // queue, which is handed over last. Once the requests end, the express
  // record goes first.
  initial begin
    int unsigned expected_queue[$];
    int unsigned expected_slot [$];
    errors = 0;
    rst_n = 1'b0;
    out_done_valid = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      out_done[p] = '0;
    end
    treset_active = '0;
    tenant_full_nxt = '0;
    tenant_hold_nxt = '0;
    tenant_wait_nxt = '0;
    seg_first = 1'b0;
    retire_valid = 1'b0;
    retire_tenant = '0;
    dst_queue_ready = '1;
    dst_park_count = '0;
    release_valid = '0;
    for (int r = 0; r < TAKE_RELEASES; r++) begin
      release_queue[r] = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // first records, each of an idle queue, all taken
    for (int q = 1; q <= OTHERS; q++) begin
      hand_over(q, q, 1'b0, 1'b1);
    end
    hand_over(EXPRESS_QUEUE, EXPRESS_QUEUE, 1'b0, 1'b1);
    wait_taken(OTHERS + 1);
    taken_queue.delete();
    taken_slot.delete();
    taken_express.delete();

    // second records behind the outstanding requests
    for (int q = 1; q <= OTHERS; q++) begin
      hand_over(q, 16 + q, 1'b0, 1'b0);
    end
    hand_over(EXPRESS_QUEUE, 16 + EXPRESS_QUEUE, 1'b1, 1'b0);
    repeat (4) @(negedge clk);
    if (taken_queue.size() != 0) begin
      fail("a record was taken while its queue had a request outstanding");
    end

    // the requests end while the mapper shows no queue ready
    dst_queue_ready = '0;
    for (int q = 1; q <= OTHERS; q++) begin
      end_request(q);
    end
    end_request(EXPRESS_QUEUE);
    repeat (4) @(negedge clk);
    dst_queue_ready = '1;
    wait_taken(OTHERS + 1);

    // The young records may leave their handover order by the group stage's
    // delay, so only their set is checked.
    foreach (taken_queue[i]) begin
      $display("take %0d: queue %0d slot %0d express %0d", i, taken_queue[i], taken_slot[i],
               taken_express[i]);
    end
    if (taken_queue.size() != 0 &&
        (taken_queue[0] != EXPRESS_QUEUE || taken_slot[0] != 16 + EXPRESS_QUEUE)) begin
      fail($sformatf(
           "the express record was not taken first, take 0 is queue %0d slot %0d",
           taken_queue[0],
           taken_slot[0]
           ));
    end
    for (int q = 1; q <= OTHERS; q++) begin
      int unsigned seen;
      seen = 0;
      foreach (taken_queue[i]) begin
        if (taken_queue[i] == q && taken_slot[i] == 16 + q) begin
          seen++;
        end
      end
      if (seen != 1) begin
        fail($sformatf("the second record of queue %0d was taken %0d times", q, seen));
      end
    end

    if (errors == 0) begin
      $display("PASS test=take_express");
    end else begin
      $display("FAIL test=take_express errors=%0d", errors);
    end
    $finish;
  end

endmodule
