module vb_mode_gcm
  import vb_pkg::*;
  import vb_mode_pkg::*;
  import vb_ghash_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS    = 64,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // pipe exit, for the RAM reads and the job record of a j0 slot
    // only the valid, stream, kind, mode and entry are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                    i_pipe_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gcm_job_t                 i_pipe_job,
    // exit stage, one cycle later
    // key slot, job and aux are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                    i_exit_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  block_t                   i_exit_block,
    input  block_t                   i_exit_side,
    // hash subkey of the exiting slot's cache entry, one cycle later
    output entry_t                   o_h_rd_entry,
    input  block_t                   i_h,
    // to the output writes of the exit stage
    output logic                     o_hold,
    output logic                     o_tag_write,
    output block_t                   o_tag_data,
    output logic     [OUT_LEN_W-1:0] o_tag_bytes,
    output logic                     o_auth_fail
);

  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;

  // tag of a stream and whether its check failed
  typedef struct packed {
    logic   fail;
    block_t tag;
  } tag_record_t;

  localparam int unsigned GCM_JOB_W = $bits(gcm_job_t);
  localparam int unsigned TAG_RECORD_W = $bits(tag_record_t);

  // reads at the pipe exit
  logic                             pipe_gcm;
  logic                             job_write;
  stream_index_t                    pipe_index;
  logic          [   GCM_JOB_W-1:0] job_rdata;
  logic          [TAG_RECORD_W-1:0] tag_rdata;
  logic          [     CARRY_W-1:0] tail_rdata;

  // exit stage
  logic                             gcm;
  stream_index_t                    exit_index;
  gcm_job_t                         job;
  tag_record_t                      tag_record;
  block_t                           keep;
  block_t                           ciphertext;
  logic                             is_j0;
  logic                             is_aad;
  logic                             is_data;
  logic                             is_len;
  logic                             is_tag;
  logic                             tail_write;
  byte_count_t                      tag_offset;
  byte_count_t                      tag_shift;
  logic          [     TAG_LEN_W:0] tag_end;
  logic                             second;
  out_block_t                       first_block;

  // hash input
  logic                             hash_valid;
  kind_e                            hash_kind;
  block_t                           hash_block;
  logic                             tag_valid;
  // the streams of one mode unit fit the index
  /* verilator lint_off UNUSEDSIGNAL */
  stream_t                          tag_stream;
  /* verilator lint_on UNUSEDSIGNAL */
  // the direction is in the job record
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             tag_decrypt;
  /* verilator lint_on UNUSEDSIGNAL */
  block_t                           tag;
  logic                             tag_fail;

  // pipe exit
  assign pipe_gcm = i_pipe_slot.valid && (i_pipe_slot.mode == MODE_GCM);
  assign pipe_index = stream_index_t'(i_pipe_slot.stream);
  assign job_write = pipe_gcm && (i_pipe_slot.kind == KIND_J0) && i_rst_n;
  assign o_h_rd_entry = i_pipe_slot.entry;

  // per-stream storage
  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(GCM_JOB_W)
  ) u_job_ram (
      .i_clk  (i_clk),
      .i_we   (job_write && i_rst_n),
      .i_waddr(pipe_index),
      .i_wdata(i_pipe_job),
      .i_re   (pipe_gcm && i_rst_n),
      .i_raddr(pipe_index),
      .o_rdata(job_rdata)
  );

  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(TAG_RECORD_W)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_we   (tag_valid && i_rst_n),
      .i_waddr(stream_index_t'(tag_stream)),
      .i_wdata({tag_fail, tag}),
      .i_re   (pipe_gcm && (i_pipe_slot.kind == KIND_TAG) && i_rst_n),
      .i_raddr(pipe_index),
      .o_rdata(tag_rdata)
  );

  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(CARRY_W)
  ) u_tail_ram (
      .i_clk  (i_clk),
      .i_we   (tail_write && i_rst_n),
      .i_waddr(exit_index),
      .i_wdata(ciphertext[BLOCK_W-1-:CARRY_W]),
      .i_re   (pipe_gcm && (i_pipe_slot.kind == KIND_TAG) && i_rst_n),
      .i_raddr(pipe_index),
      .o_rdata(tail_rdata)
  );

  // exit stage: the j0 slot brings its own job record
  assign gcm = i_exit_slot.valid && (i_exit_slot.mode == MODE_GCM);
  assign exit_index = stream_index_t'(i_exit_slot.stream);
  assign is_j0 = gcm && (i_exit_slot.kind == KIND_J0);
  assign is_aad = gcm && (i_exit_slot.kind == KIND_AAD);
  assign is_data = gcm && (i_exit_slot.kind == KIND_DATA);
  assign is_len = gcm && (i_exit_slot.kind == KIND_LEN);
  assign is_tag = gcm && (i_exit_slot.kind == KIND_TAG);
  assign job = is_j0 ? gcm_job_t'(i_exit_side[GCM_JOB_W-1:0]) : gcm_job_t'(job_rdata);
  assign tag_record = tag_record_t'(tag_rdata);

  // ciphertext is the result on encryption and the source on decryption
  assign keep = byte_mask(i_exit_slot.bytes);
  assign ciphertext = (job.decrypt ? i_exit_side : i_exit_block ^ i_exit_side) & keep;

  // The partial last block of an encryption is written with the tag, so it
  // waits in the tail RAM.
  assign tail_write = is_data && !job.decrypt && (i_exit_slot.bytes != block_bytes_t'(BLOCK_BYTES));
  assign o_hold = tail_write;

  // The j0 slot starts the hash with a zero block, which leaves it unchanged
  // and brings E_K(J0) and H.
  always_comb begin
    hash_valid = is_j0 || is_aad || is_data || is_len;
    hash_kind  = KIND_DATA;
    hash_block = ciphertext;
    if (is_j0) begin
      hash_kind  = KIND_AAD;
      hash_block = '0;
    end else if (is_aad) begin
      hash_kind  = KIND_AAD;
      hash_block = i_exit_side & keep;
    end else if (is_len) begin
      hash_kind  = KIND_LEN;
      hash_block = {64'(job.aad_len) << 3, 64'(job.length) << 3};
    end
  end

  vb_ghash #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_ghash (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (hash_valid),
      .i_stream      (i_exit_slot.stream),
      .i_kind        (hash_kind),
      .i_block       (hash_block),
      .i_start       (is_j0),
      .i_h           (i_h),
      .i_ek_j0       (i_exit_block),
      .i_end         (is_len),
      .i_decrypt     (job.decrypt),
      .i_tag_len     (job.tag_len),
      .i_expected_tag(i_exit_side),
      .o_tag_valid   (tag_valid),
      .o_tag_stream  (tag_stream),
      .o_tag_decrypt (tag_decrypt),
      .o_tag         (tag),
      .o_tag_fail    (tag_fail)
  );

  // tag writes: the head block with the partial payload block, then the rest
  assign tag_offset = i_exit_slot.bytes[BYTE_COUNT_W-1:0];
  assign tag_shift = byte_count_t'(BLOCK_BYTES) - tag_offset;
  assign tag_end = (TAG_LEN_W + 1)'(tag_offset) + (TAG_LEN_W + 1)'(job.tag_len);
  assign second = i_exit_slot.chunk_last && (tag_end > (TAG_LEN_W + 1)'(BLOCK_BYTES));
  assign first_block = i_exit_slot.out_block - out_block_t'(second);

  assign o_tag_write = is_tag && !job.decrypt;
  assign o_tag_data = second ? tag_record.tag << {tag_shift, 3'b000} : tag_head(
      {tail_rdata, 8'h00}, tag_record.tag, tag_offset
  );
  assign o_tag_bytes = {first_block, 4'h0} + OUT_LEN_W'(tag_end);
  assign o_auth_fail = is_tag && job.decrypt && tag_record.fail;

`ifndef SYNTHESIS
  // a stream's tag is in the tag RAM from its result to its next j0 slot
  logic [NUM_STREAMS-1:0] tag_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_ready_r <= '0;
    end else begin
      if (is_j0) begin
        tag_ready_r[exit_index] <= 1'b0;
      end
      if (tag_valid) begin
        tag_ready_r[stream_index_t'(tag_stream)] <= 1'b1;
      end
    end
  end

  a_stream_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pipe_slot.valid |-> 32'(i_pipe_slot.stream) < NUM_STREAMS);
  a_tag_before_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_tag |-> tag_ready_r[exit_index]);
  a_tag_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_tag |-> !job.decrypt || (tag_offset == '0));
  a_hold_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> !i_exit_slot.chunk_last);
  a_tag_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tag_write |-> 32'(i_exit_slot.out_block) < OUT_SLOT_BLOCKS);
  a_no_discarded_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hash_valid |-> !i_exit_slot.discard);
`endif

endmodule
