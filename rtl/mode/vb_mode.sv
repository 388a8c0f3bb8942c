module vb_mode
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter int unsigned NUM_QUEUES    = 64,
    parameter int unsigned PIPE_INDEX    = 0,
    parameter int unsigned CACHE_ENTRIES = 16,
    parameter int unsigned INLINE        = 0
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic        [  NUM_TENANTS-1:0][CAP_PIPE_W-1:0] i_tenant_cap_pipe_slots,
    input  logic        [   NUM_QUEUES-1:0]                 i_queue_discard,
    // used only by the pipe with the inline stream
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                            i_inline_discard,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [  NUM_TENANTS-1:0]                 o_tenant_busy,
    // chunks
    input  logic                                            i_chunk_valid,
    // Read tags belong to the data mover.
    /* verilator lint_off UNUSEDSIGNAL */
    input  chunk_t                                          i_chunk,
    input  job_params_t                                     i_chunk_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            i_chunk_inline,
    input  out_t                                            i_chunk_out,
    // landing buffer
    input  logic                                            i_land_valid,
    input  land_t                                           i_land_slot,
    input  status_e                                         i_land_status,
    output logic                                            o_land_rd_valid,
    output land_t                                           o_land_rd_slot,
    output logic        [              7:0]                 o_land_rd_offset,
    input  block_t                                          i_land_rd_data,
    output logic                                            o_land_free_valid,
    output land_t                                           o_land_free_slot,
    output tenant_t                                         o_land_free_tenant,
    // output buffer
    input  logic                                            i_out_avail,
    input  logic                                            i_out_unreserved,
    input  logic        [  NUM_TENANTS-1:0]                 i_tenant_write_wait,
    input  logic                                            i_out_spare,
    input  logic        [  NUM_TENANTS-1:0]                 i_tenant_out_many,
    output tenant_t                                         o_out_claim_tenant,
    input  out_t                                            i_out_slot,
    output logic                                            o_out_claim,
    output logic                                            o_out_wr_valid,
    output out_t                                            o_out_wr_slot,
    output logic        [  OUT_BLOCK_W-1:0]                 o_out_wr_block,
    output block_t                                          o_out_wr_data,
    output logic                                            o_out_done_valid,
    output out_done_t                                       o_out_done,
    // round-key cache
    input  logic        [CACHE_ENTRIES-1:0]                 i_entry_ready,
    input  logic        [CACHE_ENTRIES-1:0]                 i_entry_refused,
    output logic                                            o_unpin_valid,
    output entry_t                                          o_unpin_entry,
    output entry_t                                          o_h_rd_entry,
    input  block_t                                          i_h,
    // pipeline
    output slot_t                                           o_pipe_slot,
    output block_t                                          o_pipe_block,
    output block_t                                          o_pipe_side,
    input  slot_t                                           i_pipe_slot,
    input  block_t                                          i_pipe_block,
    input  block_t                                          i_pipe_side,
    // xts tweak keys
    output logic                                            o_tk_rd_valid,
    input  logic                                            i_tk_rd_ready,
    output key_slot_t                                       o_tk_rd_slot,
    output tenant_t                                         o_tk_rd_tenant,
    input  logic                                            i_tk_rd_data_valid,
    input  block_t                                          i_tk_rd_data,
    input  logic                                            i_tk_rd_error,
    output tk_count_t                                       o_tk_pending,
    output logic                                            o_tk_answer
);

  localparam int unsigned NUM_STREAMS = NUM_QUEUES + INLINE;
  localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int unsigned HELD_W = LAND_W + 1;

  typedef logic [HELD_W-1:0] held_t;

  logic                             accept;
  stream_t                          accept_stream;
  logic        [   NUM_STREAMS-1:0] discard;
  logic                             own_claim;
  logic                             claim_express;
  out_t                             own_slot;
  chunk_info_t                      accept_info;
  chunk_tag_t                       accept_tag;
  gcm_job_t                         accept_job;
  logic        [               4:0] tag_end;
  head_load_t                       load_new;
  head_load_t                       load_next;
  logic        [   NUM_STREAMS-1:0] head_landed;
  status_e                          head_status     [NUM_STREAMS];
  logic                             pop_valid;
  logic        [STREAM_INDEX_W-1:0] pop_stream;
  issue_t                           issue;
  logic                             feedback_valid;
  logic        [STREAM_INDEX_W-1:0] feedback_stream;
  block_t                           feedback_block;
  logic                             tw_req_valid;
  logic                             tw_req_ready;
  logic        [STREAM_INDEX_W-1:0] tw_req_stream;
  logic                             tw_req_first;
  land_t                            tw_req_land;
  tenant_t                          tw_req_tenant;
  logic                             tw_done_valid;
  logic        [STREAM_INDEX_W-1:0] tw_done_stream;
  logic                             tw_none_valid;
  logic        [STREAM_INDEX_W-1:0] tw_none_stream;
  logic                             tw_fail_valid;
  logic        [STREAM_INDEX_W-1:0] tw_fail_stream;
  logic                             tw_front_busy;
  logic        [   NUM_TENANTS-1:0] tweak_busy;
  logic                             tweak_rd_valid;
  logic        [STREAM_INDEX_W-1:0] tweak_rd_stream;
  block_t                           tweak;
  logic                             exit_valid;
  tenant_t                          exit_tenant;
  slot_t                            exit_slot_r;
  block_t                           exit_block_r;
  block_t                           exit_side_r;
  logic                             hold;
  logic                             tag_write;
  block_t                           tag_data;
  logic        [     OUT_LEN_W-1:0] tag_bytes;
  logic                             auth_fail;
  logic        [   NUM_TENANTS-1:0] pipe_busy;

  // chunks held, from acceptance to the landing release and to the hand-over
  held_t                            land_held_r     [NUM_TENANTS];
  held_t                            out_held_r      [NUM_TENANTS];

  // accepted chunks
  assign accept = i_chunk_valid && (i_chunk.pipe == pipe_t'(PIPE_INDEX));
  assign accept_stream = i_chunk_inline ? stream_t'(NUM_QUEUES) : stream_t'(i_chunk.queue);

  // the inline stream follows the last queue
  if (INLINE != 0) begin : g_inline_discard
    assign discard = {i_inline_discard, i_queue_discard};
  end else begin : g_queue_discard
    assign discard = i_queue_discard;
  end

  // A gcm encryption whose tag does not fit beside the partial last block
  // writes it in two blocks.
  assign tag_end = {1'b0, i_chunk_params.length[BYTE_COUNT_W-1:0]} + i_chunk_params.tag_len;

  always_comb begin
    accept_info.tenant = i_chunk.tenant;
    accept_info.entry = i_chunk.entry;
    accept_info.offset = i_chunk.addr[BEAT_OFFSET_W-1:0];
    accept_info.len = i_chunk.len;
    accept_info.section = i_chunk.section;
    accept_info.section_last = i_chunk.section_last;
    accept_info.first = i_chunk.first;
    accept_info.last = i_chunk.last;
    accept_info.mode = i_chunk_params.mode;
    accept_info.decrypt = i_chunk_params.decrypt;
    accept_info.split = (i_chunk_params.mode == MODE_GCM) && !i_chunk_params.decrypt &&
        (tag_end > 5'(BLOCK_BYTES));
    accept_info.du_size = i_chunk_params.du_size;
    accept_info.own_out = i_chunk_inline;
    accept_info.out_slot = i_chunk_out;
    accept_info.express = i_chunk.express && !i_chunk_inline;
    accept_tag.job = i_chunk.job;
    accept_tag.key_slot = i_chunk.key_slot;
    accept_job.aad_len = i_chunk_params.aad_len;
    accept_job.length = i_chunk_params.length;
    accept_job.tag_len = i_chunk_params.tag_len;
    accept_job.decrypt = i_chunk_params.decrypt;
  end

  vb_mode_chunks #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_chunks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_accept_valid (accept),
      .i_accept_stream(accept_stream),
      .i_accept_land  (i_chunk.land),
      .i_accept_info  (accept_info),
      .i_land_valid   (i_land_valid),
      .i_land_slot    (i_land_slot),
      .i_land_status  (i_land_status),
      .i_pop_valid    (pop_valid),
      .i_pop_stream   (pop_stream),
      .o_load_new     (load_new),
      .o_load_next    (load_next),
      .o_head_landed  (head_landed),
      .o_head_status  (head_status)
  );

  vb_mode_dispatch #(
      .NUM_STREAMS  (NUM_STREAMS),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_dispatch (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_tenant_cap_pipe_slots(i_tenant_cap_pipe_slots),
      .i_discard              (discard),
      .i_entry_ready          (i_entry_ready),
      .i_entry_refused        (i_entry_refused),
      .i_load_new             (load_new),
      .i_load_next            (load_next),
      .i_head_landed          (head_landed),
      .i_head_status          (head_status),
      .o_pop_valid            (pop_valid),
      .o_pop_stream           (pop_stream),
      .i_out_avail            (i_out_avail),
      .i_out_unreserved       (i_out_unreserved),
      .i_tenant_write_wait    (i_tenant_write_wait),
      .i_out_spare            (i_out_spare),
      .i_tenant_out_many      (i_tenant_out_many),
      .i_out_slot             (i_out_slot),
      .o_out_claim            (o_out_claim),
      .o_claim_express        (claim_express),
      .o_claim_tenant         (o_out_claim_tenant),
      .o_own_claim            (own_claim),
      .o_own_slot             (own_slot),
      .i_exit_valid           (exit_valid),
      .i_exit_tenant          (exit_tenant),
      .o_tw_req_valid         (tw_req_valid),
      .i_tw_req_ready         (tw_req_ready),
      .o_tw_req_stream        (tw_req_stream),
      .o_tw_req_first         (tw_req_first),
      .o_tw_req_land          (tw_req_land),
      .o_tw_req_tenant        (tw_req_tenant),
      .i_tw_done_valid        (tw_done_valid),
      .i_tw_done_stream       (tw_done_stream),
      .i_tw_none_valid        (tw_none_valid),
      .i_tw_none_stream       (tw_none_stream),
      .i_tw_fail_valid        (tw_fail_valid),
      .i_tw_fail_stream       (tw_fail_stream),
      .o_issue                (issue),
      .o_tenant_busy          (pipe_busy)
  );

  vb_mode_tweak #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_tweak (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_accept_valid    (accept),
      .i_accept_land     (i_chunk.land),
      .i_accept_first    (i_chunk.first),
      .i_accept_key_slot (i_chunk.key_slot),
      .i_accept_iv       (i_chunk_params.iv),
      .i_accept_length   (i_chunk_params.length),
      .i_accept_du_size  (i_chunk_params.du_size),
      .i_req_valid       (tw_req_valid),
      .o_req_ready       (tw_req_ready),
      .i_req_stream      (tw_req_stream),
      .i_req_first       (tw_req_first),
      .i_req_land        (tw_req_land),
      .i_req_tenant      (tw_req_tenant),
      .o_tk_rd_valid     (o_tk_rd_valid),
      .i_tk_rd_ready     (i_tk_rd_ready),
      .o_tk_rd_slot      (o_tk_rd_slot),
      .o_tk_rd_tenant    (o_tk_rd_tenant),
      .i_tk_rd_data_valid(i_tk_rd_data_valid),
      .i_tk_rd_data      (i_tk_rd_data),
      .i_tk_rd_error     (i_tk_rd_error),
      .o_done_valid      (tw_done_valid),
      .o_done_stream     (tw_done_stream),
      .o_none_valid      (tw_none_valid),
      .o_none_stream     (tw_none_stream),
      .o_fail_valid      (tw_fail_valid),
      .o_fail_stream     (tw_fail_stream),
      .o_front_busy      (tw_front_busy),
      .o_answer          (o_tk_answer),
      .o_tenant_busy     (tweak_busy),
      .i_rd_valid        (tweak_rd_valid),
      .i_rd_stream       (tweak_rd_stream),
      .o_rd_tweak        (tweak)
  );

  // tweak requests a free waits for
  assign o_tk_pending = TWEAK_PENDING_W'(tw_req_valid) + TWEAK_PENDING_W'(tw_front_busy);

  // cbc encryption results and xts stolen blocks
  assign feedback_valid = i_pipe_slot.valid && (i_pipe_slot.kind == KIND_DATA) && (
      ((i_pipe_slot.mode == MODE_CBC) && !i_pipe_slot.decrypt) ||
      ((i_pipe_slot.mode == MODE_XTS) && (i_pipe_slot.bytes == '0)));
  assign feedback_stream = i_pipe_slot.stream[STREAM_INDEX_W-1:0];
  assign feedback_block = (i_pipe_slot.mode == MODE_XTS) ? i_pipe_block ^ i_pipe_side :
      i_pipe_block;

  // landing reads
  assign o_land_rd_valid = issue.valid && issue.read;
  assign o_land_rd_slot = issue.land;
  assign o_land_rd_offset = issue.offset;

  vb_mode_pre #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_pre (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_accept_valid    (accept),
      .i_accept_land     (i_chunk.land),
      .i_accept_first    (i_chunk.first),
      .i_accept_iv       (i_chunk_params.iv),
      .i_accept_job      (accept_job),
      .i_accept_tag      (accept_tag),
      .i_issue           (issue),
      .i_land_rd_data    (i_land_rd_data),
      .i_feedback_valid  (feedback_valid),
      .i_feedback_stream (feedback_stream),
      .i_feedback_block  (feedback_block),
      .o_tweak_rd_valid  (tweak_rd_valid),
      .o_tweak_rd_stream (tweak_rd_stream),
      .i_tweak           (tweak),
      .o_pipe_slot       (o_pipe_slot),
      .o_pipe_block      (o_pipe_block),
      .o_pipe_side       (o_pipe_side),
      .o_land_free_valid (o_land_free_valid),
      .o_land_free_slot  (o_land_free_slot),
      .o_land_free_tenant(o_land_free_tenant)
  );

  // exit stage, where the tag stage has its RAM data and the hash subkey
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exit_slot_r <= '0;
    end else begin
      exit_slot_r <= i_pipe_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    exit_block_r <= i_pipe_block;
    exit_side_r  <= i_pipe_side;
  end

  vb_mode_gcm #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_gcm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pipe_slot (i_pipe_slot),
      .i_pipe_job  (gcm_job_t'(i_pipe_side[$bits(gcm_job_t)-1:0])),
      .i_exit_slot (exit_slot_r),
      .i_exit_block(exit_block_r),
      .i_exit_side (exit_side_r),
      .o_h_rd_entry(o_h_rd_entry),
      .i_h         (i_h),
      .o_hold      (hold),
      .o_tag_write (tag_write),
      .o_tag_data  (tag_data),
      .o_tag_bytes (tag_bytes),
      .o_auth_fail (auth_fail)
  );

  vb_mode_post #(
      .NUM_OUT_SLOTS(INLINE != 0 ? 1 << OUT_W : OUT_SLOTS)
  ) u_post (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_end_valid     (issue.valid && issue.chunk_last),
      .i_end_slot      (issue.out_slot),
      .i_end_status    (issue.status),
      .i_end_first     (issue.chunk_first),
      .i_claim_valid   (o_out_claim),
      .i_claim_slot    (i_out_slot),
      .i_claim_express (claim_express),
      .i_pipe_slot     (exit_slot_r),
      .i_pipe_block    (exit_block_r),
      .i_pipe_side     (exit_side_r),
      .i_hold          (hold),
      .i_tag_write     (tag_write),
      .i_tag_data      (tag_data),
      .i_tag_bytes     (tag_bytes),
      .i_auth_fail     (auth_fail),
      .o_out_wr_valid  (o_out_wr_valid),
      .o_out_wr_slot   (o_out_wr_slot),
      .o_out_wr_block  (o_out_wr_block),
      .o_out_wr_data   (o_out_wr_data),
      .o_out_done_valid(o_out_done_valid),
      .o_out_done      (o_out_done),
      .o_unpin_valid   (o_unpin_valid),
      .o_unpin_entry   (o_unpin_entry),
      .o_exit_valid    (exit_valid),
      .o_exit_tenant   (exit_tenant)
  );

  // tenant busy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        land_held_r[t] <= '0;
        out_held_r[t]  <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        land_held_r[t] <= land_held_r[t] + held_t'(accept && (i_chunk.tenant == tenant_t'(t))) -
            held_t'(o_land_free_valid && (o_land_free_tenant == tenant_t'(t)));
        out_held_r[t] <= out_held_r[t] + held_t'(accept && (i_chunk.tenant == tenant_t'(t))) -
            held_t'(o_out_done_valid && (o_out_done.tenant == tenant_t'(t)));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      o_tenant_busy[t] = pipe_busy[t] || tweak_busy[t] || (land_held_r[t] != '0) ||
          (out_held_r[t] != '0);
    end
  end

`ifndef SYNTHESIS
  // output slot bookkeeping for the end-marker checks
  localparam int unsigned ALL_OUT_SLOTS = 1 << OUT_W;

  logic [ALL_OUT_SLOTS-1:0] out_claimed_r;
  logic [ALL_OUT_SLOTS-1:0] out_ended_r;
  logic [LAND_SLOTS-1:0] land_in_use_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_claimed_r <= '0;
      out_ended_r   <= '0;
      land_in_use_r <= '0;
    end else begin
      if (o_out_done_valid) begin
        out_claimed_r[o_out_done.slot] <= 1'b0;
        out_ended_r[o_out_done.slot]   <= 1'b0;
      end
      if (issue.valid && issue.chunk_last) begin
        out_ended_r[issue.out_slot] <= 1'b1;
      end
      if (o_out_claim) begin
        out_claimed_r[i_out_slot] <= 1'b1;
      end
      if (own_claim) begin
        out_claimed_r[own_slot] <= 1'b1;
      end
      if (o_land_free_valid) begin
        land_in_use_r[o_land_free_slot] <= 1'b0;
      end
      if (accept) begin
        land_in_use_r[i_chunk.land] <= 1'b1;
      end
    end
  end

  a_claim_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_claim |-> !out_claimed_r[i_out_slot]);
  a_one_end_per_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue.valid && issue.chunk_last |-> out_claimed_r[issue.out_slot] &&
      !out_ended_r[issue.out_slot]);
  a_done_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_done_valid |-> out_claimed_r[o_out_done.slot] && out_ended_r[o_out_done.slot]);
  a_write_held_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_wr_valid |-> out_claimed_r[o_out_wr_slot]);
  a_read_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_land_rd_valid |-> u_chunks.landed_r[o_land_rd_slot] && land_in_use_r[o_land_rd_slot]);
  a_free_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_land_free_valid |-> land_in_use_r[o_land_free_slot]);
  a_accept_free_land :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !land_in_use_r[i_chunk.land]);
  a_out_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_wr_valid |-> 32'(o_out_wr_block) < OUT_SLOT_BLOCKS);
  a_claim_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_claim |-> i_out_avail);
  a_tweak_read_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tk_rd_valid |-> o_tk_pending != '0);
  a_tweak_answer_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tk_answer |-> o_tk_pending != '0);
  a_tweak_read_tenant_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tk_rd_valid |-> o_tenant_busy[o_tk_rd_tenant]);
  a_own_claim_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_claim |-> !out_claimed_r[own_slot] && 32'(own_slot) >= OUT_SLOTS &&
      !(o_out_claim && i_out_slot == own_slot));
  if (INLINE == 0) begin : g_no_inline
    a_no_inline_chunk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_chunk_inline);
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_held_checks
    a_land_held_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_land_free_valid && (o_land_free_tenant == tenant_t'(t)) |-> land_held_r[t] != '0);
    a_out_held_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_out_done_valid && (o_out_done.tenant == tenant_t'(t)) |-> out_held_r[t] != '0);
  end
`endif

endmodule
