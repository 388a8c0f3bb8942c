module vb_err
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES  = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  tenant_t                      i_queue_tenant   [NUM_QUEUES],
    input  logic       [ NUM_QUEUES-1:0] i_abort_req,
    input  logic       [NUM_TENANTS-1:0] i_treset_start,
    input  logic       [NUM_TENANTS-1:0] i_busy_desc,
    input  logic       [NUM_TENANTS-1:0] i_busy_sched,
    input  logic       [NUM_TENANTS-1:0] i_busy_keycache,
    input  logic       [NUM_TENANTS-1:0] i_busy_dma,
    input  logic       [NUM_TENANTS-1:0] i_busy_inline,
    input  logic       [NUM_TENANTS-1:0] i_busy_mode      [ NUM_PIPES],
    output logic       [ NUM_QUEUES-1:0] o_queue_discard,
    output logic       [NUM_TENANTS-1:0] o_treset_active,
    output logic       [NUM_TENANTS-1:0] o_treset_done,
    output logic       [ NUM_QUEUES-1:0] o_queue_clear,
    output logic       [NUM_TENANTS-1:0] o_tenant_clear,
    // log merge
    input  logic                         i_desc_log_valid,
    input  log_event_t                   i_desc_log,
    input  logic                         i_dma_log_valid,
    input  log_event_t                   i_dma_log,
    input  logic                         i_key_log_valid,
    input  log_event_t                   i_key_log,
    output logic                         o_log_valid,
    output log_event_t                   o_log,
    output logic       [ NUM_QUEUES-1:0] o_log_drop_queues
);

  localparam int unsigned QUIET_CYCLES = 4;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned SOURCES = 3;
  localparam int unsigned MERGE_DEPTH = 8;
  localparam int unsigned POINTER_W = $clog2(MERGE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(MERGE_DEPTH + 1);
  localparam int unsigned DROP_W = 16;

  // tenant reset sequencing
  logic       [NUM_TENANTS-1:0] busy_any;
  logic       [NUM_TENANTS-1:0] busy_r;
  logic       [NUM_TENANTS-1:0] active_r;
  logic       [NUM_TENANTS-1:0] active_nxt;
  logic       [NUM_TENANTS-1:0] done_r;
  logic       [NUM_TENANTS-1:0] done_nxt;
  logic       [    QUIET_W-1:0] quiet_r           [NUM_TENANTS];
  logic       [    QUIET_W-1:0] quiet_nxt         [NUM_TENANTS];
  logic       [ NUM_QUEUES-1:0] discard_r;
  logic       [ NUM_QUEUES-1:0] clear_r;

  // log merge
  logic                         source_valid      [    SOURCES];
  log_event_t                   source_event      [    SOURCES];
  log_event_t                   entries_r         [MERGE_DEPTH];
  logic       [  POINTER_W-1:0] write_pointer_r;
  logic       [  POINTER_W-1:0] read_pointer_r;
  logic       [    COUNT_W-1:0] count_r;
  logic       [    COUNT_W-1:0] count_nxt;
  logic       [    COUNT_W-1:0] space;
  logic                         take              [    SOURCES];
  logic       [  POINTER_W-1:0] slot              [    SOURCES];
  logic       [    COUNT_W-1:0] taken;
  logic       [            1:0] dropped;
  logic       [     DROP_W-1:0] drop_count_r;
  logic       [     DROP_W-1:0] drop_count_nxt;
  logic                         send_marker;
  logic                         pop;
  logic                         log_valid_r;
  log_event_t                   log_r;
  logic       [ NUM_QUEUES-1:0] queue_drops;
  logic       [ NUM_QUEUES-1:0] drop_queues_r;
  logic       [ NUM_QUEUES-1:0] drop_queues_nxt;
  logic       [ NUM_QUEUES-1:0] log_drop_queues_r;

  // a tenant is busy while any unit holds anything of it
  always_comb begin
    busy_any = i_busy_desc | i_busy_sched | i_busy_keycache | i_busy_dma | i_busy_inline;
    for (int p = 0; p < NUM_PIPES; p++) begin
      busy_any = busy_any | i_busy_mode[p];
    end
  end

  // The quiet count restarts on every busy sample, so done needs four
  // consecutive idle cycles that all follow the start.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      active_nxt[t] = active_r[t];
      done_nxt[t]   = 1'b0;
      quiet_nxt[t]  = quiet_r[t];
      if (!active_r[t]) begin
        quiet_nxt[t] = '0;
        if (i_treset_start[t]) begin
          active_nxt[t] = 1'b1;
        end
      end else if (busy_r[t]) begin
        quiet_nxt[t] = '0;
      end else if (quiet_r[t] == QUIET_W'(QUIET_CYCLES - 1)) begin
        quiet_nxt[t]  = '0;
        active_nxt[t] = 1'b0;
        done_nxt[t]   = 1'b1;
      end else begin
        quiet_nxt[t] = quiet_r[t] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= '0;
      active_r <= '0;
      done_r   <= '0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        quiet_r[t] <= '0;
      end
    end else begin
      busy_r   <= busy_any;
      active_r <= active_nxt;
      done_r   <= done_nxt;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        quiet_r[t] <= quiet_nxt[t];
      end
    end
  end

  // Discard stays up through the done cycle, so it covers the queue until the
  // register block has cleared its enable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= '0;
      clear_r   <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        discard_r[q] <= i_abort_req[q] || active_nxt[i_queue_tenant[q]] ||
            done_nxt[i_queue_tenant[q]];
        clear_r[q] <= done_nxt[i_queue_tenant[q]];
      end
    end
  end

  assign o_queue_discard = discard_r;
  assign o_treset_active = active_r;
  assign o_treset_done = i_rst_n ? done_r : '0;
  assign o_tenant_clear = i_rst_n ? done_r : '0;
  assign o_queue_clear = i_rst_n ? clear_r : '0;

  // log merge, sources in a fixed order within a cycle
  assign source_valid[0] = i_desc_log_valid;
  assign source_event[0] = i_desc_log;
  assign source_valid[1] = i_dma_log_valid;
  assign source_event[1] = i_dma_log;
  assign source_valid[2] = i_key_log_valid;
  assign source_event[2] = i_key_log;

  assign space = COUNT_W'(MERGE_DEPTH) - count_r;

  always_comb begin
    logic [COUNT_W-1:0] used;
    used = '0;
    dropped = '0;
    queue_drops = '0;
    for (int s = 0; s < SOURCES; s++) begin
      slot[s] = write_pointer_r + POINTER_W'(used);
      take[s] = source_valid[s] && (used < space);
      if (take[s]) begin
        used = used + 1'b1;
      end
      if (source_valid[s] && !take[s]) begin
        dropped = dropped + 1'b1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (source_valid[s] && !take[s] && source_event[s].queue == queue_t'(q) &&
            (source_event[s].code == LOG_DESC_READ || source_event[s].code == LOG_CMPL_WRITE)) begin
          queue_drops[q] = 1'b1;
        end
      end
    end
    taken = used;
  end

  // The drop count goes out as a LOG_NONE event ahead of queued entries, so a
  // steady flood still reports its losses.
  assign send_marker = drop_count_r != '0;
  assign pop = !send_marker && (count_r != '0);
  assign count_nxt = count_r + taken - COUNT_W'(pop);

  always_comb begin
    logic [DROP_W:0] sum;
    sum = (send_marker ? '0 : (DROP_W + 1)'(drop_count_r)) + (DROP_W + 1)'(dropped);
    drop_count_nxt = sum[DROP_W] ? '1 : sum[DROP_W-1:0];
  end

  // The marker names the queues whose error events it counts, so the register
  // block can show their error state.
  assign drop_queues_nxt = (send_marker ? '0 : drop_queues_r) | queue_drops;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      count_r <= '0;
      drop_count_r <= '0;
      drop_queues_r <= '0;
      log_valid_r <= 1'b0;
      log_r <= '0;
      log_drop_queues_r <= '0;
    end else begin
      write_pointer_r <= write_pointer_r + POINTER_W'(taken);
      read_pointer_r <= read_pointer_r + POINTER_W'(pop);
      count_r <= count_nxt;
      drop_count_r <= drop_count_nxt;
      drop_queues_r <= drop_queues_nxt;
      log_valid_r <= send_marker || pop;
      log_drop_queues_r <= send_marker ? drop_queues_r : '0;
      if (send_marker) begin
        log_r <= '{code: LOG_NONE, queue: '0, detail: drop_count_r};
      end else if (pop) begin
        log_r <= entries_r[read_pointer_r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (take[s]) begin
        entries_r[slot[s]] <= source_event[s];
      end
    end
  end

  assign o_log_valid = log_valid_r && i_rst_n;
  assign o_log = log_r;
  assign o_log_drop_queues = log_drop_queues_r;

`ifndef SYNTHESIS
  // cycles since the reset, for the checks that look back
  int unsigned up_cycles;

  vb_up_cycles #(
      .LOOK_BACK(5)
  ) u_up_cycles (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_up_cycles(up_cycles)
  );

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 1 |-> (o_treset_done & $past(
      o_treset_done
  )) == '0);
  a_done_after_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 1 |-> (o_treset_done & ~$past(
      o_treset_active
  )) == '0);
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_quiet
    a_done_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up_cycles >= 5 && o_treset_done[t] |-> !$past(
        busy_any[t], 2
    ) && !$past(
        busy_any[t], 3
    ) && !$past(
        busy_any[t], 4
    ) && !$past(
        busy_any[t], 5
    ));
  end
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_discard
    // discard follows the tenant of the previous cycle
    tenant_t tenant_d_r;
    logic    check_r;

    always_ff @(posedge i_clk) begin
      tenant_d_r <= i_queue_tenant[q];
      check_r <= i_rst_n;
    end

    a_active_discards :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        check_r && o_treset_active[tenant_d_r] |-> o_queue_discard[q]);
  end
  a_clear_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_queue_clear != '0 |-> o_treset_done != '0);
  a_merge_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(MERGE_DEPTH));
  a_merge_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      POINTER_W'(write_pointer_r - read_pointer_r) == count_r[POINTER_W-1:0]);
  a_drop_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dropped != '0 |-> count_r + taken == COUNT_W'(MERGE_DEPTH));
  a_sources_never_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_desc_log_valid || i_desc_log.code != LOG_NONE) &&
      (!i_dma_log_valid || i_dma_log.code != LOG_NONE) &&
      (!i_key_log_valid || i_key_log.code != LOG_NONE));
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_treset_start, busy_any, i_abort_req, i_desc_log_valid, i_dma_log_valid, i_key_log_valid}
  ));
  a_drop_queues_with_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_queues_r != '0 |-> send_marker);
  a_log_drop_queues_on_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_drop_queues != '0 |-> o_log_valid && o_log.code == LOG_NONE);
  c_merge_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dropped != '0);
`endif

endmodule
