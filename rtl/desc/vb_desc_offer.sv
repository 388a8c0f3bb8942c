module vb_desc_offer
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [NUM_QUEUES-1:0] i_queue_discard,
    input  logic        [NUM_QUEUES-1:0] i_discard_settled,
    input  logic        [NUM_QUEUES-1:0] i_restart,
    // chunk from the cutter
    input  logic                         i_set_valid,
    input  queue_t                       i_set_queue,
    input  pend_chunk_t                  i_set_chunk,
    input  logic                         i_params_valid,
    input  logic        [    QIDX_W-1:0] i_params_queue,
    input  job_params_t                  i_params,
    // scheduler
    output offer_t                       o_offer          [NUM_QUEUES],
    output logic        [NUM_QUEUES-1:0] o_pending,
    input  grant_t                       i_grant,
    output logic                         o_grant_valid,
    output job_t                         o_grant_job,
    // broadcast
    output logic                         o_chunk_valid,
    output chunk_t                       o_chunk,
    output job_params_t                  o_chunk_params
);

  localparam int unsigned CHUNK_W = $bits(pend_chunk_t);
  localparam int unsigned PARAMS_W = $bits(job_params_t);

  logic        [NUM_QUEUES-1:0] pending_r;
  logic        [NUM_QUEUES-1:0] offer_valid_r;
  logic        [NUM_QUEUES-1:0] offer_first_r;
  logic        [NUM_QUEUES-1:0] offer_zero_r;
  chunk_len_t                   offer_len_r     [NUM_QUEUES];
  key_slot_t                    offer_slot_r    [NUM_QUEUES];
  job_t                         pend_job_r      [NUM_QUEUES];
  logic        [    QIDX_W-1:0] grant_index;

  logic                         bcast_valid_r;
  queue_t                       bcast_queue_r;
  pipe_t                        bcast_pipe_r;
  logic                         bcast_has_tag_r;
  read_tag_t                    bcast_tag_r;
  land_t                        bcast_land_r;
  entry_t                       bcast_entry_r;
  logic                         bcast_express_r;
  logic        [   CHUNK_W-1:0] chunk_rdata;
  logic        [  PARAMS_W-1:0] params_rdata;
  pend_chunk_t                  bcast_chunk;

  assign grant_index = i_grant.queue[QIDX_W-1:0];

  // pending chunk per queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      offer_valid_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_set_valid && (i_set_queue == queue_t'(q))) begin
          pending_r[q] <= 1'b1;
          offer_valid_r[q] <= !i_queue_discard[q];
        end
        if (i_grant.valid && (i_grant.queue == queue_t'(q))) begin
          pending_r[q] <= 1'b0;
          offer_valid_r[q] <= 1'b0;
        end
        // A grant may still come from an offer sampled before the discard, so
        // the chunk is dropped only once the discard has settled.
        if (i_queue_discard[q]) begin
          offer_valid_r[q] <= 1'b0;
        end
        if (i_discard_settled[q] || i_restart[q]) begin
          pending_r[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_set_valid && (i_set_queue == queue_t'(q))) begin
        offer_first_r[q] <= i_set_chunk.first;
        offer_zero_r[q] <= (i_set_chunk.len == '0);
        offer_len_r[q] <= i_set_chunk.len;
        offer_slot_r[q] <= i_set_chunk.key_slot;
        pend_job_r[q] <= i_set_chunk.job;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_offer
    assign o_offer[q].valid = offer_valid_r[q];
    assign o_offer[q].first = offer_first_r[q];
    assign o_offer[q].zero = offer_zero_r[q];
    assign o_offer[q].len = offer_len_r[q];
    assign o_offer[q].key_slot = offer_slot_r[q];
  end

  assign o_pending = pending_r;
  assign o_grant_valid = i_grant.valid;
  assign o_grant_job = pend_job_r[grant_index];

  // chunk and job parameters, read on the grant
  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CHUNK_W)
  ) u_chunk_ram (
      .i_clk  (i_clk),
      .i_we   (i_set_valid),
      .i_waddr(i_set_queue[QIDX_W-1:0]),
      .i_wdata(i_set_chunk),
      .i_re   (i_grant.valid),
      .i_raddr(grant_index),
      .o_rdata(chunk_rdata)
  );

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PARAMS_W)
  ) u_params_ram (
      .i_clk  (i_clk),
      .i_we   (i_params_valid),
      .i_waddr(i_params_queue),
      .i_wdata(i_params),
      .i_re   (i_grant.valid),
      .i_raddr(grant_index),
      .o_rdata(params_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_valid_r <= 1'b0;
    end else begin
      bcast_valid_r <= i_grant.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant.valid) begin
      bcast_queue_r <= i_grant.queue;
      bcast_pipe_r <= i_grant.pipe;
      bcast_has_tag_r <= i_grant.has_tag;
      bcast_tag_r <= i_grant.tag;
      bcast_land_r <= i_grant.land;
      bcast_entry_r <= i_grant.entry;
      bcast_express_r <= i_grant.express;
    end
  end

  assign bcast_chunk = pend_chunk_t'(chunk_rdata);

  assign o_chunk_valid = bcast_valid_r;
  assign o_chunk.job = bcast_chunk.job;
  assign o_chunk.queue = bcast_queue_r;
  assign o_chunk.tenant = bcast_chunk.tenant;
  assign o_chunk.pipe = bcast_pipe_r;
  assign o_chunk.has_tag = bcast_has_tag_r;
  assign o_chunk.tag = bcast_tag_r;
  assign o_chunk.land = bcast_land_r;
  assign o_chunk.entry = bcast_entry_r;
  assign o_chunk.express = bcast_express_r;
  assign o_chunk.key_slot = bcast_chunk.key_slot;
  assign o_chunk.addr = bcast_chunk.addr;
  assign o_chunk.len = bcast_chunk.len;
  assign o_chunk.section = bcast_chunk.section;
  assign o_chunk.section_last = bcast_chunk.section_last;
  assign o_chunk.first = bcast_chunk.first;
  assign o_chunk.last = bcast_chunk.last;
  assign o_chunk_params = job_params_t'(params_rdata);

`ifndef SYNTHESIS
  logic [NUM_QUEUES-1:0] granted_r;
  logic [NUM_QUEUES-1:0] granted_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r   <= '0;
      granted_2_r <= '0;
    end else begin
      granted_r <= '0;
      if (i_grant.valid) begin
        granted_r[grant_index] <= 1'b1;
      end
      granted_2_r <= granted_r;
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_hazard
    // offer hazard: low for the two cycles after a grant
    a_offer_low_after_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (granted_r[q] || granted_2_r[q]) |-> !o_offer[q].valid);
  end

  a_grant_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant.valid |-> 32'(i_grant.queue) < NUM_QUEUES && pending_r[grant_index]);
  a_set_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid |-> !pending_r[i_set_queue[QIDX_W-1:0]]);
  a_set_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && i_grant.valid |-> i_set_queue != i_grant.queue);
  a_chunk_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid |-> i_set_chunk.len <= chunk_len_t'(CHUNK_MAX_BYTES)
      && 10'(i_set_chunk.addr[4:0]) + 10'(i_set_chunk.len) <= 10'(CHUNK_MAX_BYTES)
      && 13'(i_set_chunk.addr[11:0]) + 13'(i_set_chunk.len) <= 13'(PAGE_BYTES));
  a_zero_chunk_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && (i_set_chunk.len == '0) |-> i_set_chunk.first && i_set_chunk.last);
`endif

endmodule
