module vb_dma_records
  import vb_pkg::*;
  import vb_dma_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    // allocation at the take
    output logic    o_space,
    output record_t o_entry,
    input  logic    i_alloc,
    input  retire_t i_alloc_info,
    input  logic    i_alloc_done,
    // destination segments
    input  logic    i_seg_valid,
    input  record_t i_seg_entry,
    input  logic    i_seg_burst,
    input  logic    i_seg_end,
    input  logic    i_seg_error,
    input  status_e i_seg_status,
    // write responses
    input  logic    i_resp_valid,
    input  record_t i_resp_entry,
    input  logic    i_resp_error,
    input  status_e i_resp_status,
    // retirement
    output logic    o_retire_valid,
    output retire_t o_retire
);

  localparam int unsigned COUNT_W = $clog2(RECORD_COUNT + 1);

  // entries
  retire_t                       info_r              [RECORD_COUNT];
  logic    [   RECORD_COUNT-1:0] done_r;
  logic    [RECORD_BURSTS_W-1:0] bursts_r            [RECORD_COUNT];
  logic    [   RECORD_COUNT-1:0] oldest_r;
  logic    [   RECORD_COUNT-1:0] next_valid_r;
  record_t                       next_r              [RECORD_COUNT];

  // queue chains
  logic    [     MAX_QUEUES-1:0] queue_live_r;
  record_t                       queue_tail_r        [  MAX_QUEUES];
  queue_t                        alloc_queue;
  logic                          alloc_link;

  // free entries
  logic                          free_avail;
  record_t                       free_id;
  record_t                       free_push_id        [           1];
  logic    [        COUNT_W-1:0] free_count;

  // retirement pick
  logic    [   RECORD_COUNT-1:0] retire_req;
  logic    [   RECORD_COUNT-1:0] unused_retire_grant;
  record_t                       retire_pick;
  logic                          retire_any;
  logic                          retire_go_r;
  record_t                       retire_entry_r;
  logic                          retire_single;
  queue_t                        retire_queue;
  logic                          retire_valid_r;
  retire_t                       retire_r;

  assign o_space = free_avail;
  assign o_entry = free_id;

  vb_dma_free_list #(
      .COUNT (RECORD_COUNT),
      .ID_W  (RECORD_W),
      .BASE  (0),
      .PUSHES(1)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_avail     (free_avail),
      .o_id        (free_id),
      .i_pop       (i_alloc),
      .i_push      (retire_go_r),
      .i_push_id   (free_push_id),
      .o_free_count(free_count)
  );

  assign free_push_id[0] = retire_entry_r;

  // Only the oldest entry of a queue can retire. The pick is registered and
  // the entry is retired the next cycle, so the entry in that stage is left
  // out of the pick.
  for (genvar e = 0; e < RECORD_COUNT; e++) begin : g_ready
    assign retire_req[e] = oldest_r[e] && done_r[e] && (bursts_r[e] == '0) &&
        !(retire_go_r && (retire_entry_r == record_t'(e)));
  end

  vb_rr_arb #(
      .N(RECORD_COUNT)
  ) u_retire_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (retire_req),
      .i_advance    (1'b1),
      .o_grant      (unused_retire_grant),
      .o_grant_index(retire_pick),
      .o_valid      (retire_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_go_r <= 1'b0;
    end else begin
      retire_go_r <= retire_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire_any) begin
      retire_entry_r <= retire_pick;
    end
  end

  assign retire_single = !next_valid_r[retire_entry_r];
  assign retire_queue = info_r[retire_entry_r].queue;

  // An entry taken for a queue whose only entry retires in the same cycle
  // starts a new chain rather than linking to the freed entry.
  assign alloc_queue = i_alloc_info.queue;
  assign alloc_link = queue_live_r[alloc_queue] &&
      !(retire_go_r && retire_single && (retire_queue == alloc_queue));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
      oldest_r <= '0;
      next_valid_r <= '0;
      queue_live_r <= '0;
      retire_valid_r <= 1'b0;
      for (int e = 0; e < RECORD_COUNT; e++) begin
        bursts_r[e] <= '0;
      end
    end else begin
      retire_valid_r <= retire_go_r;

      // retirement hands the chain to the next entry
      if (retire_go_r) begin
        oldest_r[retire_entry_r] <= 1'b0;
        if (!retire_single) begin
          oldest_r[next_r[retire_entry_r]] <= 1'b1;
        end else begin
          queue_live_r[retire_queue] <= 1'b0;
        end
      end

      // take appends to the queue chain
      if (i_alloc) begin
        done_r[free_id] <= i_alloc_done;
        next_valid_r[free_id] <= 1'b0;
        oldest_r[free_id] <= !alloc_link;
        queue_live_r[alloc_queue] <= 1'b1;
        if (alloc_link) begin
          next_valid_r[queue_tail_r[alloc_queue]] <= 1'b1;
        end
      end

      if (i_seg_valid && i_seg_end) begin
        done_r[i_seg_entry] <= 1'b1;
      end

      for (int e = 0; e < RECORD_COUNT; e++) begin
        bursts_r[e] <= bursts_r[e]
            + RECORD_BURSTS_W'(i_seg_valid && i_seg_burst && (i_seg_entry == record_t'(e)))
            - RECORD_BURSTS_W'(i_resp_valid && (i_resp_entry == record_t'(e)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      queue_tail_r[alloc_queue] <= free_id;
      if (alloc_link) begin
        next_r[queue_tail_r[alloc_queue]] <= free_id;
      end
    end
  end

  // the first error of a record stays
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < RECORD_COUNT; e++) begin
      if (i_alloc && (free_id == record_t'(e))) begin
        info_r[e] <= i_alloc_info;
      end else if (info_r[e].status == ST_OK) begin
        if (i_seg_valid && i_seg_error && (i_seg_entry == record_t'(e))) begin
          info_r[e].status <= i_seg_status;
        end else if (i_resp_valid && i_resp_error && (i_resp_entry == record_t'(e))) begin
          info_r[e].status <= i_resp_status;
        end
      end
    end
    if (retire_go_r) begin
      retire_r <= info_r[retire_entry_r];
    end
  end

  assign o_retire_valid = retire_valid_r && i_rst_n;
  assign o_retire = retire_r;

`ifndef SYNTHESIS
  logic [RECORD_COUNT-1:0] live_r;
  logic [     COUNT_W-1:0] live_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (retire_go_r) begin
        live_r[retire_entry_r] <= 1'b0;
      end
      if (i_alloc) begin
        live_r[free_id] <= 1'b1;
      end
    end
  end

  always_comb begin
    live_count = '0;
    for (int e = 0; e < RECORD_COUNT; e++) begin
      live_count = live_count + COUNT_W'(live_r[e]);
    end
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_alloc, i_seg_valid, i_resp_valid}
  ));
  a_alloc_with_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_space);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> !live_r[free_id] && bursts_r[free_id] == '0);
  a_seg_entry_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_valid |-> live_r[i_seg_entry] && !done_r[i_seg_entry]);
  a_resp_entry_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resp_valid |-> live_r[i_resp_entry] && bursts_r[i_resp_entry] != '0);
  a_bursts_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_valid && i_seg_burst |-> bursts_r[i_seg_entry] != RECORD_BURSTS_W'(DATA_WRITE_TAGS));
  a_retire_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_go_r |-> live_r[retire_entry_r]);
  a_oldest_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (oldest_r & ~live_r) == '0);
  // the free list counts a push a cycle after the retirement
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_count) + 32'(live_count) + 32'(retire_valid_r) == RECORD_COUNT);

  // every live queue has exactly one oldest entry, an idle queue none
  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_queue_checks
    logic [COUNT_W-1:0] oldest_count;
    logic [COUNT_W-1:0] live_entries;

    always_comb begin
      oldest_count = '0;
      live_entries = '0;
      for (int e = 0; e < RECORD_COUNT; e++) begin
        oldest_count = oldest_count + COUNT_W'(oldest_r[e] && (info_r[e].queue == queue_t'(q)));
        live_entries = live_entries + COUNT_W'(live_r[e] && (info_r[e].queue == queue_t'(q)));
      end
    end

    a_one_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        oldest_count == COUNT_W'(queue_live_r[q]));
    a_idle_queue_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !queue_live_r[q] |-> live_entries == '0);
  end
`endif

endmodule
