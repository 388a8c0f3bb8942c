module vb_mode_pre
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS    = 64,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // accepted chunks
    input  logic                            i_accept_valid,
    input  land_t                           i_accept_land,
    input  logic                            i_accept_first,
    input  block_t                          i_accept_iv,
    input  gcm_job_t                        i_accept_job,
    input  chunk_tag_t                      i_accept_tag,
    // issue in its landing read cycle
    input  issue_t                          i_issue,
    input  block_t                          i_land_rd_data,
    // cbc encryption results
    input  logic                            i_feedback_valid,
    input  logic       [STREAM_INDEX_W-1:0] i_feedback_stream,
    input  block_t                          i_feedback_block,
    // xts unit tweaks, data in the next cycle
    output logic                            o_tweak_rd_valid,
    output logic       [STREAM_INDEX_W-1:0] o_tweak_rd_stream,
    input  block_t                          i_tweak,
    // pipe
    output slot_t                           o_pipe_slot,
    output block_t                          o_pipe_block,
    output block_t                          o_pipe_side,
    // landing slot release
    output logic                            o_land_free_valid,
    output land_t                           o_land_free_slot,
    output tenant_t                         o_land_free_tenant
);

  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;

  localparam int unsigned TAG_W = $bits(chunk_tag_t);
  localparam int unsigned GCM_JOB_W = $bits(gcm_job_t);
  localparam int unsigned START_W = BLOCK_W + GCM_JOB_W;

  issue_t                      read_r;
  // the landing read and end record fields were used one stage earlier
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t                      data_r;
  /* verilator lint_on UNUSEDSIGNAL */
  context_t                    stored_context;
  block_t                      iv;
  gcm_job_t                    job;
  logic          [START_W-1:0] start_rdata;
  block_t                      chain_rdata;
  logic          [  TAG_W-1:0] tag_rdata;
  chunk_tag_t                  tag;

  context_t                    context_now;
  context_t                    context_new;
  block_t                      merged;
  block_t                      chain;
  logic                        cbc;
  logic                        ctr;
  logic                        gcm;
  logic                        count;
  logic                        is_data;
  logic                        context_write;
  logic                        xts;
  logic                        xts_block;
  logic                        xts_flush;
  logic                        xts_steal;
  logic                        steal_head;
  block_t                      tweak;
  block_t                      tweak_next;
  block_t                      tweak_used;
  block_t                      whitened;
  logic          [        4:0] slot_bytes;
  slot_t                       slot_nxt;
  block_t                      block_nxt;
  block_t                      side_nxt;

  logic                        returned_valid_r;
  stream_index_t               returned_stream_r;
  block_t                      returned_block_r;

  slot_t                       slot_r;
  block_t                      block_r;
  block_t                      side_r;
  logic                        free_valid_r;
  land_t                       free_slot_r;
  tenant_t                     free_tenant_r;

  // stages after the landing read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
      data_r <= '0;
    end else begin
      read_r <= i_issue;
      data_r <= read_r;
    end
  end

  // state reads, one cycle ahead of the landing data
  vb_mode_ctx #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_ctx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (read_r.valid),
      .i_rd_stream (stream_index_t'(read_r.stream)),
      .o_rd_context(stored_context),
      .i_wr_valid  (context_write),
      .i_wr_stream (stream_index_t'(data_r.stream)),
      .i_wr_context(context_new)
  );

  vb_ram_1r1w #(
      .DEPTH(LAND_SLOTS),
      .WIDTH(START_W)
  ) u_iv_ram (
      .i_clk  (i_clk),
      .i_we   (i_accept_valid && i_accept_first),
      .i_waddr(i_accept_land),
      .i_wdata({i_accept_iv, i_accept_job}),
      .i_re   (read_r.valid && read_r.job_start),
      .i_raddr(read_r.land),
      .o_rdata(start_rdata)
  );

  assign iv = start_rdata[START_W-1-:BLOCK_W];
  assign job = gcm_job_t'(start_rdata[GCM_JOB_W-1:0]);

  // unit tweak of a block that starts a data unit
  assign o_tweak_rd_valid = read_r.valid && read_r.tweak_load;
  assign o_tweak_rd_stream = stream_index_t'(read_r.stream);

  vb_ram_1r1w #(
      .DEPTH(LAND_SLOTS),
      .WIDTH(TAG_W)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_we   (i_accept_valid),
      .i_waddr(i_accept_land),
      .i_wdata(i_accept_tag),
      .i_re   (read_r.valid),
      .i_raddr(read_r.land),
      .o_rdata(tag_rdata)
  );

  // The next block of a stream reaches its data stage in the cycle its previous
  // result returns or later. The RAM has the result two cycles after its
  // return, and the data stage takes it from the pipe or from the last return
  // before that.
  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(BLOCK_W)
  ) u_chain_ram (
      .i_clk  (i_clk),
      .i_we   (i_feedback_valid && i_rst_n),
      .i_waddr(i_feedback_stream),
      .i_wdata(i_feedback_block),
      .i_re   (read_r.valid && !read_r.job_block && i_rst_n),
      .i_raddr(stream_index_t'(read_r.stream)),
      .o_rdata(chain_rdata)
  );

  assign tag = chunk_tag_t'(tag_rdata);

  // block assembly and mode pre-processing
  always_comb begin
    cbc = data_r.mode == MODE_CBC;
    ctr = data_r.mode == MODE_CTR;
    gcm = data_r.mode == MODE_GCM;

    // a gcm job counts from J0, the 96-bit IV and a counter of one
    if (data_r.job_start) begin
      context_now.counter = gcm ? {iv[BLOCK_W-1:CTR_W], CTR_W'(1)} : iv;
      context_now.chain   = iv;
      context_now.carry   = '0;
      context_now.left    = job.length;
    end else begin
      context_now = stored_context;
    end

    merged = merge_block(context_now.carry, i_land_rd_data, data_r.merge);
    is_data = data_r.slot_valid && (data_r.kind == KIND_DATA);
    count = (ctr && is_data) ||
        (gcm && data_r.slot_valid && (data_r.kind inside {KIND_DATA, KIND_J0}));
    if (data_r.job_block) begin
      chain = context_now.chain;
    end else if (i_feedback_valid && (i_feedback_stream == stream_index_t'(data_r.stream))) begin
      chain = i_feedback_block;
    end else if (returned_valid_r && (returned_stream_r == stream_index_t'(data_r.stream))) begin
      chain = returned_block_r;
    end else begin
      chain = chain_rdata;
    end

    // Xts stealing. The last full block of the job is the stolen block. Its
    // result returns by the feedback and is not written. The final partial
    // block is completed from the tail of that result and written in its place,
    // and the stolen head follows as a steal slot carrying the result in its
    // side word. Decryption swaps the two tweaks.
    xts = data_r.mode == MODE_XTS;
    xts_block = xts && is_data && (data_r.bytes == block_bytes_t'(BLOCK_BYTES));
    xts_flush = xts && is_data && (data_r.bytes != block_bytes_t'(BLOCK_BYTES));
    xts_steal = xts_block && (context_now.left[JOB_LEN_W-1:BYTE_COUNT_W+1] == '0) &&
        context_now.left[BYTE_COUNT_W] && (context_now.left[BYTE_COUNT_W-1:0] != '0);
    steal_head = data_r.slot_valid && (data_r.kind == KIND_STEAL);
    tweak = data_r.tweak_load ? i_tweak : context_now.counter;
    tweak_next = xts_alpha(tweak);
    tweak_used = (xts_steal && data_r.decrypt) ? tweak_next : tweak;
    whitened = xts_flush ?
        ((merged & byte_mask(data_r.bytes)) | (chain & ~byte_mask(data_r.bytes))) : merged;

    if (gcm && (data_r.kind == KIND_J0)) begin
      block_nxt = context_now.counter;
      side_nxt  = BLOCK_W'(job);
    end else if (xts) begin
      block_nxt = whitened ^ tweak_used;
      side_nxt  = steal_head ? chain : tweak_used;
    end else if (ctr || gcm) begin
      block_nxt = context_now.counter;
      side_nxt  = merged;
    end else if (cbc && !data_r.decrypt) begin
      block_nxt = merged ^ chain;
      side_nxt  = context_now.chain;
    end else begin
      block_nxt = merged;
      side_nxt  = context_now.chain;
    end

    context_new = context_now;
    if (count) begin
      context_new.counter = increment32(context_now.counter);
    end
    if (is_data && cbc && data_r.decrypt) begin
      context_new.chain = merged;
    end
    if (xts_block) begin
      context_new.counter = (xts_steal && data_r.decrypt) ? tweak : tweak_next;
      context_new.left = context_now.left - JOB_LEN_W'(BLOCK_BYTES);
    end
    if (data_r.to_carry) begin
      context_new.carry = merged[BLOCK_W-1-:CARRY_W];
    end
    context_write = data_r.valid && (is_data || count || data_r.to_carry || data_r.job_start);
  end

  // pipe slot, an xts stolen block writes nothing and the final partial block
  // writes a whole block
  always_comb begin
    if (xts_steal) begin
      slot_bytes = '0;
    end else if (xts_flush) begin
      slot_bytes = 5'(BLOCK_BYTES);
    end else begin
      slot_bytes = data_r.bytes;
    end

    slot_nxt.valid = data_r.valid && data_r.slot_valid;
    slot_nxt.job = tag.job;
    slot_nxt.queue = queue_t'(data_r.stream);
    slot_nxt.tenant = data_r.tenant;
    slot_nxt.key_slot = tag.key_slot;
    slot_nxt.entry = data_r.entry;
    slot_nxt.decrypt = data_r.decrypt;
    slot_nxt.stream = stream_t'(data_r.stream);
    slot_nxt.kind = data_r.kind;
    slot_nxt.mode = data_r.mode;
    slot_nxt.bytes = slot_bytes;
    slot_nxt.out_slot = data_r.out_slot;
    slot_nxt.out_block = data_r.out_block;
    slot_nxt.chunk_last = data_r.chunk_last;
    slot_nxt.job_last = data_r.job_last;
    slot_nxt.discard = data_r.discard;
    slot_nxt.aux = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      free_valid_r <= 1'b0;
      free_slot_r <= '0;
      free_tenant_r <= '0;
    end else begin
      slot_r <= slot_nxt;
      free_valid_r <= data_r.valid && data_r.free;
      free_slot_r <= data_r.land;
      free_tenant_r <= data_r.tenant;
    end
  end

  always_ff @(posedge i_clk) begin
    block_r <= block_nxt;
    side_r  <= side_nxt;
  end

  // last cbc encryption result, until the RAM has it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_valid_r  <= 1'b0;
      returned_stream_r <= '0;
    end else begin
      returned_valid_r  <= i_feedback_valid;
      returned_stream_r <= i_feedback_stream;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_feedback_valid) begin
      returned_block_r <= i_feedback_block;
    end
  end

  assign o_pipe_slot = slot_r;
  assign o_pipe_block = block_r;
  assign o_pipe_side = side_r;
  assign o_land_free_valid = free_valid_r;
  assign o_land_free_slot = free_slot_r;
  assign o_land_free_tenant = free_tenant_r;

`ifndef SYNTHESIS
  logic [NUM_STREAMS-1:0] chain_pending_r;
  logic                   cbc_encrypt_data;

  assign cbc_encrypt_data = data_r.valid && is_data && cbc && !data_r.decrypt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_pending_r <= '0;
    end else begin
      if (i_feedback_valid) begin
        chain_pending_r[i_feedback_stream] <= 1'b0;
      end
      if (cbc_encrypt_data || (data_r.valid && xts_steal)) begin
        chain_pending_r[stream_index_t'(data_r.stream)] <= 1'b1;
      end
    end
  end

  a_chain_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cbc_encrypt_data && !data_r.job_block |-> !chain_pending_r[stream_index_t'(data_r.stream)] ||
      (i_feedback_valid && (i_feedback_stream == stream_index_t'(data_r.stream))));
  a_stolen_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_r.valid && (xts_flush || steal_head) |->
      !chain_pending_r[stream_index_t'(data_r.stream)] ||
      (i_feedback_valid && (i_feedback_stream == stream_index_t'(data_r.stream))));
  a_flush_job_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_r.valid && xts_flush |-> context_now.left == JOB_LEN_W'(data_r.bytes));
  a_slot_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r.valid |-> 32'(slot_r.out_block) < OUT_SLOT_BLOCKS);
  a_data_bytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r.valid && (slot_r.kind == KIND_DATA) |->
      (slot_r.bytes != '0 || slot_r.mode == MODE_XTS) && 32'(slot_r.bytes) <= BLOCK_BYTES);
  a_steal_head_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r.valid && (slot_r.kind == KIND_STEAL) |->
      slot_r.mode == MODE_XTS && slot_r.bytes != '0 && 32'(slot_r.bytes) < BLOCK_BYTES &&
      slot_r.chunk_last);
  a_tweak_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_r.valid && xts_block |-> context_now.left >= JOB_LEN_W'(BLOCK_BYTES));
  a_mark_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_r.valid && slot_r.discard |-> slot_r.kind == KIND_MARK && slot_r.chunk_last);
`endif

endmodule
