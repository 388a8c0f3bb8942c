module vb_dma_wr_take
  import vb_pkg::*;
  import vb_dma_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // finished output slots
    input  logic        [  NUM_PIPES-1:0] i_out_done_valid,
    input  out_done_t                     i_out_done      [  NUM_PIPES],
    // tenant weights and resets in progress
    input  tenant_cfg_t                   i_tenant_cfg    [NUM_TENANTS],
    input  logic        [NUM_TENANTS-1:0] i_treset_active,
    // take into the held register
    input  logic                          i_load,
    output logic                          o_take_valid,
    output pipe_t                         o_take_pipe,
    output out_done_t                     o_held
);

  localparam int unsigned DEFICIT_W = 18;
  localparam int unsigned QUANTUM_SHIFT = 8;
  localparam int unsigned QUEUE_INDEX_W = $clog2(MAX_QUEUES);
  localparam int unsigned TENANT_INDEX_W = $clog2(NUM_TENANTS);

  // record of an output slot, named by its pipe and slot
  typedef struct packed {
    pipe_t pipe;
    out_t  slot;
  } record_index_t;

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  // record store
  logic          [     OUT_LEN_W-1:0] record_bytes_r       [  NUM_PIPES] [OUT_SLOTS];
  logic          [     OUT_SLOTS-1:0] record_nowrite_r     [  NUM_PIPES];
  record_index_t                      record_next_r        [  NUM_PIPES] [OUT_SLOTS];
  out_done_t                          record_data          [  NUM_PIPES];
  logic          [     NUM_PIPES-1:0] append_nowrite;
  record_index_t                      append_index         [  NUM_PIPES];

  // one list per queue
  logic          [    MAX_QUEUES-1:0] list_valid_r;
  record_index_t                      head_r               [ MAX_QUEUES];
  record_index_t                      tail_r               [ MAX_QUEUES];
  logic          [    MAX_QUEUES-1:0] head_nowrite_r;
  logic          [     OUT_LEN_W-1:0] head_bytes_r         [ MAX_QUEUES];
  tenant_t                            queue_tenant_r       [ MAX_QUEUES];
  logic          [    MAX_QUEUES-1:0] list_keep;

  // tenants
  deficit_t                           deficit_r            [NUM_TENANTS];
  deficit_t                           quantum              [NUM_TENANTS];
  logic          [ QUEUE_INDEX_W-1:0] queue_pointer_r      [NUM_TENANTS];
  logic          [   NUM_TENANTS-1:0] tenant_active;
  logic          [   NUM_TENANTS-1:0] tenant_writes;
  logic          [   NUM_TENANTS-1:0] tenant_credit;
  logic          [   NUM_TENANTS-1:0] tenant_append;

  // pick
  logic          [    MAX_QUEUES-1:0] nowrite_req;
  logic          [    MAX_QUEUES-1:0] write_req;
  logic          [    MAX_QUEUES-1:0] tenant_req;
  logic          [    MAX_QUEUES-1:0] unused_nowrite_grant;
  logic          [ QUEUE_INDEX_W-1:0] nowrite_index;
  logic                               nowrite_any;
  logic          [   NUM_TENANTS-1:0] unused_tenant_grant;
  logic          [TENANT_INDEX_W-1:0] tenant_index;
  logic                               credit_any;
  logic          [ QUEUE_INDEX_W-1:0] write_index;
  logic                               refill;
  logic                               pick;
  logic                               pick_write;
  queue_t                             pick_queue;
  record_index_t                      pick_head;
  logic                               pick_single;
  record_index_t                      pick_next;
  pipe_t                              read_pipe_r;

  // first set bit at or above a position, else the first set bit
  function automatic logic [QUEUE_INDEX_W-1:0] first_from(input logic [MAX_QUEUES-1:0] value,
                                                          input logic [QUEUE_INDEX_W-1:0] start);
    logic [MAX_QUEUES-1:0] upper;
    logic [MAX_QUEUES-1:0] chosen;
    logic [QUEUE_INDEX_W-1:0] index;
    upper  = value & ~((MAX_QUEUES'(1) << start) - MAX_QUEUES'(1));
    chosen = (upper != '0) ? upper : value;
    index  = '0;
    for (int q = MAX_QUEUES - 1; q >= 0; q--) begin
      if (chosen[q]) begin
        index = QUEUE_INDEX_W'(q);
      end
    end
    return index;
  endfunction

  // record store, written at the handover
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_store
    assign append_nowrite[p] = i_out_done[p].discard || (i_out_done[p].status != ST_OK) ||
        (i_out_done[p].bytes == '0);
    assign append_index[p].pipe = pipe_t'(p);
    assign append_index[p].slot = i_out_done[p].slot;

    vb_ram_1r1w #(
        .DEPTH(OUT_SLOTS),
        .WIDTH($bits(out_done_t))
    ) u_record_ram (
        .i_clk  (i_clk),
        .i_we   (i_out_done_valid[p] && i_rst_n),
        .i_waddr(i_out_done[p].slot),
        .i_wdata(i_out_done[p]),
        .i_re   (pick && (pick_head.pipe == pipe_t'(p))),
        .i_raddr(pick_head.slot),
        .o_rdata(record_data[p])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        record_nowrite_r[p] <= '0;
      end else if (i_out_done_valid[p]) begin
        record_nowrite_r[p][i_out_done[p].slot] <= append_nowrite[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_out_done_valid[p]) begin
        record_bytes_r[p][i_out_done[p].slot] <= i_out_done[p].bytes;
      end
      // the tail of a listed queue is on the appending pipe
      if (i_out_done_valid[p] && list_keep[i_out_done[p].queue]) begin
        record_next_r[p][tail_r[i_out_done[p].queue].slot] <= append_index[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      read_pipe_r <= pick_head.pipe;
    end
  end

  assign o_held = record_data[read_pipe_r];

  // A record of a resetting tenant writes nothing, so the reset drains at the
  // take rate instead of at the tenant's share.
  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_req
    logic head_nowrite;

    assign head_nowrite   = head_nowrite_r[q] || i_treset_active[queue_tenant_r[q]];
    assign nowrite_req[q] = list_valid_r[q] && head_nowrite;
    assign write_req[q]   = list_valid_r[q] && !head_nowrite;
  end

  always_comb begin
    tenant_active = '0;
    tenant_writes = '0;
    tenant_append = '0;
    for (int q = 0; q < MAX_QUEUES; q++) begin
      tenant_active[queue_tenant_r[q]] = tenant_active[queue_tenant_r[q]] | list_valid_r[q];
      tenant_writes[queue_tenant_r[q]] = tenant_writes[queue_tenant_r[q]] | write_req[q];
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      tenant_append[i_out_done[p].tenant] = tenant_append[i_out_done[p].tenant] |
          i_out_done_valid[p];
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_credit
    logic [WEIGHT_W-1:0] weight;

    assign weight = (i_tenant_cfg[t].weight == '0) ? WEIGHT_W'(1) : i_tenant_cfg[t].weight;
    assign quantum[t] = deficit_t'({weight, QUANTUM_SHIFT'(0)});
    assign tenant_credit[t] = tenant_writes[t] && (deficit_r[t] > deficit_t'(0));
  end

  // records that write nothing first, round robin over queues
  vb_rr_arb #(
      .N(MAX_QUEUES)
  ) u_nowrite_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (nowrite_req),
      .i_advance    (i_load),
      .o_grant      (unused_nowrite_grant),
      .o_grant_index(nowrite_index),
      .o_valid      (nowrite_any)
  );

  // deficit round robin over tenants, then round robin over the tenant's queues
  vb_rr_arb #(
      .N(NUM_TENANTS)
  ) u_tenant_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (tenant_credit),
      .i_advance    (i_load && !nowrite_any),
      .o_grant      (unused_tenant_grant),
      .o_grant_index(tenant_index),
      .o_valid      (credit_any)
  );

  for (genvar q = 0; q < MAX_QUEUES; q++) begin : g_tenant_req
    assign tenant_req[q] = write_req[q] && (queue_tenant_r[q] == tenant_t'(tenant_index));
  end

  assign write_index = first_from(tenant_req, queue_pointer_r[tenant_index]);

  assign pick_write = !nowrite_any && credit_any;
  assign pick = i_load && (nowrite_any || credit_any) && i_rst_n;
  assign refill = i_load && !nowrite_any && !credit_any && (tenant_writes != '0);
  assign pick_queue = queue_t'(nowrite_any ? nowrite_index : write_index);
  assign pick_head = head_r[pick_queue];
  assign pick_single = pick_head == tail_r[pick_queue];
  assign pick_next = record_next_r[pick_head.pipe][pick_head.slot];

  assign o_take_valid = pick;
  assign o_take_pipe = pick_head.pipe;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        deficit_r[t] <= '0;
        queue_pointer_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (tenant_append[t] && !tenant_active[t]) begin
          deficit_r[t] <= quantum[t];
        end else if (pick && pick_write && (tenant_index == TENANT_INDEX_W'(t))) begin
          deficit_r[t] <= deficit_r[t] - deficit_t'(head_bytes_r[pick_queue]);
        end else if (refill && tenant_writes[t]) begin
          deficit_r[t] <= deficit_r[t] + quantum[t];
        end
      end
      if (pick && pick_write) begin
        queue_pointer_r[tenant_index] <= write_index + 1'b1;
      end
    end
  end

  // list updates, a pop of the only record may meet an append
  always_comb begin
    for (int q = 0; q < MAX_QUEUES; q++) begin
      list_keep[q] = list_valid_r[q] && !(pick && (pick_queue == queue_t'(q)) && pick_single);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= '0;
    end else begin
      if (pick && pick_single) begin
        list_valid_r[pick_queue] <= 1'b0;
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (i_out_done_valid[p]) begin
          list_valid_r[i_out_done[p].queue] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick && !pick_single) begin
      head_r[pick_queue] <= pick_next;
      head_nowrite_r[pick_queue] <= record_nowrite_r[pick_next.pipe][pick_next.slot];
      head_bytes_r[pick_queue] <= record_bytes_r[pick_next.pipe][pick_next.slot];
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (i_out_done_valid[p]) begin
        tail_r[i_out_done[p].queue] <= append_index[p];
        queue_tenant_r[i_out_done[p].queue] <= i_out_done[p].tenant;
        if (!list_keep[i_out_done[p].queue]) begin
          head_r[i_out_done[p].queue] <= append_index[p];
          head_nowrite_r[i_out_done[p].queue] <= append_nowrite[p];
          head_bytes_r[i_out_done[p].queue] <= i_out_done[p].bytes;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_out_done_valid, i_load, i_treset_active}
  ));
  a_pick_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> list_valid_r[pick_queue]);
  a_deficit_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick && pick_write |-> deficit_r[tenant_index] > deficit_t'(0));

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe_checks
    a_append_one_pipe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_out_done_valid[p] |-> !(list_valid_r[i_out_done[p].queue] &&
        head_r[i_out_done[p].queue].pipe != pipe_t'(p)));
    a_append_same_tenant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_out_done_valid[p] && list_valid_r[i_out_done[p].queue] |->
        queue_tenant_r[i_out_done[p].queue] == i_out_done[p].tenant);
    for (genvar o = p + 1; o < NUM_PIPES; o++) begin : g_other
      a_append_queues_differ :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_out_done_valid[p] && i_out_done_valid[o] |->
          i_out_done[p].queue != i_out_done[o].queue);
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_checks
    a_deficit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        deficit_r[t] >= -deficit_t'(OUT_BYTES - 1) &&
        deficit_r[t] <= deficit_t'(32'(1 << (WEIGHT_W + QUANTUM_SHIFT)) - 256));
  end
`endif

endmodule
