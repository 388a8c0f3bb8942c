module vb_dma_dst_order
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // write engine side
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  dst_req_t                  i_req,
    output logic     [NUM_QUEUES-1:0] o_queue_ready,
    output logic                      o_seg_valid,
    input  logic                      i_seg_ready,
    output dst_seg_t                  o_seg,
    // mapper that answers one request at a time, in order
    output logic                      o_map_req_valid,
    input  logic                      i_map_req_ready,
    output queue_t                    o_map_req_queue,
    output job_t                      o_map_req_job,
    output logic     [ OUT_LEN_W-1:0] o_map_req_bytes,
    input  logic                      i_map_seg_valid,
    output logic                      o_map_seg_ready,
    input  dst_seg_t                  i_map_seg
);

  logic     hold_r;
  queue_t   hold_queue_r;
  out_ref_t hold_slot_r;
  logic     req_fire;
  logic     seg_end;

  assign o_map_req_valid = i_req_valid;
  assign o_req_ready = i_map_req_ready;
  assign o_map_req_queue = i_req.queue;
  assign o_map_req_job = i_req.job;
  assign o_map_req_bytes = i_req.bytes;

  assign req_fire = i_req_valid && i_map_req_ready;
  assign seg_end = i_map_seg_valid && i_seg_ready && (i_map_seg.last || i_map_seg.error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else if (req_fire) begin
      hold_r <= 1'b1;
    end else if (seg_end) begin
      hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_fire) begin
      hold_queue_r <= i_req.queue;
      hold_slot_r  <= i_req.slot;
    end
  end

  // every queue is ready but the one whose request the mapper holds
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_ready
    assign o_queue_ready[q] = !(hold_r && (hold_queue_r == queue_t'(q)));
  end

  // segments carry the slot of the request in progress
  always_comb begin
    o_seg = i_map_seg;
    o_seg.slot = hold_slot_r;
  end

  assign o_seg_valid = i_map_seg_valid;
  assign o_map_seg_ready = i_seg_ready;

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_req_valid, i_map_req_ready, i_map_seg_valid, i_seg_ready}
  ));
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire |-> !hold_r);
  a_segment_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_seg_valid |-> hold_r);
`endif

endmodule
