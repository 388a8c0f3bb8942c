module fv_order_jobs
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES    = 2,
    parameter  int unsigned CACHE_ENTRIES = 2,
    parameter  int unsigned LAND_USED_W   = 2,
    parameter  int unsigned OUT_USED_W    = 2,
    // output slots, keys and tweak keys may hold the unit back
    parameter  int unsigned STALLS        = 1,
    // chunks are offered and land at free times, else back to back and in order
    parameter  int unsigned FREE_TIMING   = 1,
    localparam int unsigned QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int unsigned ENTRY_INDEX_W = (CACHE_ENTRIES > 1) ? $clog2(CACHE_ENTRIES) : 1
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    // chunks, and the job a chunk starts
    input logic                          i_accept_valid,
    input logic [QUEUE_INDEX_W-1:0]      i_accept_queue,
    input logic [BEAT_OFFSET_W-1:0]      i_accept_offset,
    input logic [              2:0]      i_job_mode,
    input logic                          i_job_decrypt,
    input logic [              5:0]      i_job_length,
    input logic [              5:0]      i_job_aad_len,
    input logic [              4:0]      i_job_tag_len,
    input logic [              1:0]      i_job_du_size,
    input logic [ENTRY_INDEX_W-1:0]      i_job_entry,
    // landing
    input logic                          i_land_valid,
    input logic [  LAND_USED_W-1:0]      i_land_slot,
    input logic                          i_land_error,
    // output slots, keys, tweak keys and caps
    input logic                          i_out_avail,
    input logic [CACHE_ENTRIES-1:0]      i_entry_ready,
    input logic                          i_tk_ready,
    input logic                          i_tk_answer,
    input logic [              1:0][1:0] i_cap
);

  localparam int unsigned LANDS = 2 ** LAND_USED_W;
  localparam int unsigned OUTS = 2 ** OUT_USED_W;
  localparam int unsigned SEQ_W = LAND_USED_W + 1;
  localparam int unsigned JOB_ID_W = 3;
  localparam int unsigned WRITES_W = 3;
  // the pipe, then the exit register of the unit
  localparam int unsigned PIPE_STAGES = SM4_PIPE_LATENCY + 1;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [JOB_ID_W-1:0] job_id_t;
  typedef logic [WRITES_W-1:0] writes_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;
  typedef logic [LAND_USED_W-1:0] land_index_t;
  typedef logic [OUT_USED_W-1:0] out_index_t;

  // job parameters, lengths in bytes
  typedef struct packed {
    mode_e      mode;
    logic       decrypt;
    logic [5:0] length;
    logic [5:0] aad_len;
    logic [4:0] tag_len;
    du_size_e   du_size;
    entry_t     entry;
    job_id_t    id;
  } job_rec_t;

  // chunks by landing slot
  typedef struct packed {
    logic         in_use;
    logic         landed;
    logic         error;
    logic         ended;
    queue_index_t queue;
    seq_t         seq;
    logic         first;
    logic         last;
    job_id_t      job;
    entry_t       entry;
    writes_t      writes;
    gcm_job_t     gcm_job;
  } land_rec_t;

  // output slots, bound to a chunk by its first pipe slot
  typedef struct packed {
    logic         claimed;
    logic         bound;
    logic         ended;
    queue_index_t queue;
    seq_t         seq;
    job_id_t      job;
    logic         last;
    writes_t      expected;
    writes_t      written;
  } out_rec_t;

  land_rec_t                                        land_r                [           LANDS];
  out_rec_t                                         out_r                 [            OUTS];

  // per queue, accept side
  job_rec_t                                         job_r                 [      NUM_QUEUES];
  logic         [   NUM_QUEUES-1:0]                 job_open_r;
  section_e                                         section_r             [      NUM_QUEUES];
  seq_t                                             accept_seq_r          [      NUM_QUEUES];
  job_id_t                                          job_count_r           [      NUM_QUEUES];

  // per queue, pipe input and hand-over side
  seq_t                                             head_seq_r            [      NUM_QUEUES];
  logic         [   NUM_QUEUES-1:0]                 head_started_r;
  out_index_t                                       head_out_r            [      NUM_QUEUES];
  logic         [   NUM_QUEUES-1:0]                 bad_r;
  seq_t                                             done_seq_r            [      NUM_QUEUES];

  // pipe model, slot tags and the job record of a j0 slot
  logic         [  PIPE_STAGES-1:0]                 pipe_valid_r;
  slot_t                                            pipe_tags_r           [     PIPE_STAGES];
  gcm_job_t                                         pipe_job_r            [SM4_PIPE_LATENCY];
  logic                                             exit_last_r;
  entry_t                                           exit_entry_r;

  // tweak key reads
  logic                                             tk_pending_r;
  logic                                             tk_rd_valid;
  logic                                             tk_data_valid;

  // unit connections
  logic         [  NUM_TENANTS-1:0][CAP_PIPE_W-1:0] tenant_cap_pipe_slots;
  chunk_t                                           chunk;
  job_params_t                                      chunk_params;
  logic                                             land_valid;
  land_t                                            land_slot;
  status_e                                          land_status;
  logic                                             land_free_valid;
  land_t                                            land_free_slot;
  tenant_t                                          land_free_tenant;
  logic                                             out_avail;
  logic         [CACHE_ENTRIES-1:0]                 entry_ready;
  logic                                             tk_ready;
  out_t                                             out_slot;
  logic                                             out_claim;
  logic                                             out_wr_valid;
  out_t                                             out_wr_slot;
  logic         [  OUT_BLOCK_W-1:0]                 out_wr_block;
  logic                                             out_done_valid;
  out_done_t                                        out_done;
  logic                                             unpin_valid;
  entry_t                                           unpin_entry;
  slot_t                                            pipe_in;
  slot_t                                            pipe_out;
  block_t                                           pipe_out_side;
  slot_t                                            pipe_exit;

  // accept side
  logic                                             accept;
  logic                                             land;
  logic                                             land_next_r;
  land_index_t                                      land_next_slot_r;
  land_index_t                                      land_index;
  job_rec_t                                         new_job;
  logic                                             new_job_ok;
  job_rec_t                                         accept_job;
  section_e                                         accept_section;
  logic         [              5:0]                 accept_len;
  logic                                             accept_last;
  writes_t                                          accept_writes;
  logic         [        LANDS-1:0]                 land_free;
  land_index_t                                      land_pick;
  logic         [         OUTS-1:0]                 out_free;
  out_index_t                                       out_pick;

  // head chunk of each queue at the pipe input
  logic         [   NUM_QUEUES-1:0]                 head_found;
  land_index_t                                      head_land             [      NUM_QUEUES];

  // pipe input view
  queue_index_t                                     in_queue;
  land_rec_t                                        in_head;
  land_index_t                                      in_head_land;
  logic                                             in_first_slot;
  out_index_t                                       in_out;
  logic                                             in_bad;

  // checks
  logic         [              4:0]                 pipe_part;
  logic                                             pipe_ok;
  logic                                             write_ok;
  logic                                             done_ok;
  logic                                             unpin_ok;
  logic                                             land_free_ok;

  // environment
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_cap_pipe_slots[t] = '0;
      if (t < 2) begin
        tenant_cap_pipe_slots[t] = (STALLS == 0) ? '0 : CAP_PIPE_W'(i_cap[t]);
      end
    end
  end

  // A new job is taken only with parameters the descriptor checks pass, with a payload of one
  // to three blocks.
  always_comb begin
    new_job.mode = mode_e'({1'b0, i_job_mode});
    new_job.decrypt = i_job_decrypt;
    new_job.length = i_job_length;
    new_job.aad_len = (new_job.mode == MODE_GCM) ? i_job_aad_len : '0;
    new_job.tag_len = (new_job.mode == MODE_GCM) ? i_job_tag_len : 5'd16;
    new_job.du_size = (new_job.mode == MODE_XTS) ? du_size_e'(i_job_du_size) : DU_WHOLE;
    new_job.entry = entry_t'(i_job_entry);
    new_job.id = job_count_r[i_accept_queue];
    unique case (new_job.mode)
      MODE_ECB, MODE_CBC: begin
        new_job_ok = i_job_length[3:0] == '0 && i_job_length != '0 && i_job_length <= 6'd48;
      end
      MODE_CTR: begin
        new_job_ok = i_job_length != '0 && i_job_length <= 6'd48;
      end
      MODE_GCM: begin
        new_job_ok = i_job_length != '0 && i_job_length <= 6'd48 && i_job_aad_len <= 6'd32 &&
            i_job_tag_len >= 5'd4 && i_job_tag_len <= 5'd16;
      end
      MODE_XTS: begin
        new_job_ok = i_job_length >= 6'd16 && i_job_length <= 6'd48 && i_job_du_size != 2'd3;
      end
      default: new_job_ok = 1'b0;
    endcase
  end

  // Every section is one chunk: the additional data, the payload and the expected tag.
  always_comb begin
    logic [1:0] blocks;
    logic       partial;
    logic [4:0] tag_end;

    accept_job = job_open_r[i_accept_queue] ? job_r[i_accept_queue] : new_job;
    if (job_open_r[i_accept_queue]) begin
      accept_section = section_r[i_accept_queue];
    end else begin
      accept_section = (accept_job.aad_len != '0) ? SEC_AAD : SEC_PAYLOAD;
    end
    unique case (accept_section)
      SEC_AAD: accept_len = accept_job.aad_len;
      SEC_TAG: accept_len = 6'(accept_job.tag_len);
      default: accept_len = accept_job.length;
    endcase
    accept_last = (accept_section == SEC_TAG) ||
        (accept_section == SEC_PAYLOAD && !(accept_job.mode == MODE_GCM && accept_job.decrypt));

    // Blocks written from the chunk: full blocks, a final partial block, and for a gcm
    // encryption the tag, beside the partial block and in a second block where it does not fit.
    blocks = accept_len[5:4];
    partial = accept_len[3:0] != '0;
    tag_end = 5'(accept_len[3:0]) + accept_job.tag_len;
    if (accept_section != SEC_PAYLOAD) begin
      accept_writes = '0;
    end else begin
      unique case (accept_job.mode)
        MODE_CTR, MODE_XTS: accept_writes = WRITES_W'(blocks) + WRITES_W'(partial);
        MODE_GCM: begin
          if (accept_job.decrypt) begin
            accept_writes = WRITES_W'(blocks) + WRITES_W'(partial);
          end else begin
            accept_writes = WRITES_W'(blocks) + 1'b1 + WRITES_W'(tag_end > 5'd16);
          end
        end
        default: accept_writes = WRITES_W'(blocks);
      endcase
    end
  end

  always_comb begin
    land_pick = '0;
    for (int l = LANDS - 1; l >= 0; l--) begin
      land_free[l] = !land_r[l].in_use;
      if (land_free[l]) land_pick = LAND_USED_W'(l);
    end
  end

  assign accept = (i_accept_valid || FREE_TIMING == 0) && 32'(i_accept_queue) < NUM_QUEUES &&
      (land_free != '0) &&
      (job_open_r[i_accept_queue] || new_job_ok);

  always_comb begin
    chunk = '0;
    chunk.job = job_t'(accept_job.id);
    chunk.queue = queue_t'(i_accept_queue);
    chunk.tenant = tenant_t'(i_accept_queue);
    chunk.land = land_t'(land_pick);
    chunk.entry = accept_job.entry;
    chunk.key_slot = key_slot_t'(accept_job.id);
    chunk.addr = addr_t'(i_accept_offset);
    chunk.len = chunk_len_t'(accept_len);
    chunk.section = accept_section;
    chunk.section_last = 1'b1;
    chunk.first = !job_open_r[i_accept_queue];
    chunk.last = accept_last;
    chunk_params = '0;
    chunk_params.mode = accept_job.mode;
    chunk_params.decrypt = accept_job.decrypt;
    chunk_params.tag_len = accept_job.tag_len;
    chunk_params.du_size = accept_job.du_size;
    chunk_params.length = 32'(accept_job.length);
    chunk_params.aad_len = 32'(accept_job.aad_len);
  end

  // without free timing a chunk lands in the cycle after its acceptance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_next_r <= 1'b0;
      land_next_slot_r <= '0;
    end else begin
      land_next_r <= accept && FREE_TIMING == 0;
      land_next_slot_r <= land_pick;
    end
  end

  assign land_index = (FREE_TIMING == 0) ? land_next_slot_r : i_land_slot;
  assign land = (FREE_TIMING == 0) ? land_next_r :
      i_land_valid && land_r[i_land_slot].in_use && !land_r[i_land_slot].landed;
  assign land_valid = land;
  assign land_slot = land_t'(land_index);
  assign land_status = i_land_error ? ST_READ_SLVERR : ST_OK;

  always_comb begin
    out_pick = '0;
    for (int o = OUTS - 1; o >= 0; o--) begin
      out_free[o] = !out_r[o].claimed;
      if (out_free[o]) out_pick = OUT_USED_W'(o);
    end
  end

  assign out_avail = (i_out_avail || STALLS == 0) && (out_free != '0);
  assign entry_ready = (STALLS == 0) ? '1 : i_entry_ready;
  assign tk_ready = i_tk_ready || STALLS == 0;
  assign out_slot = out_t'(out_pick);

  // one tweak key read at a time, answered a free number of cycles later
  assign tk_data_valid = tk_pending_r && (i_tk_answer || STALLS == 0);

  // unit under test
  vb_mode #(
      .NUM_QUEUES   (NUM_QUEUES),
      .PIPE_INDEX   (0),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_mode (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_tenant_cap_pipe_slots(tenant_cap_pipe_slots),
      .i_queue_discard        ('0),
      .i_inline_discard       (1'b0),
      .i_chunk_inline         (1'b0),
      .i_chunk_out            ('0),
      .o_tenant_busy          (),
      .i_chunk_valid          (accept),
      .i_chunk                (chunk),
      .i_chunk_params         (chunk_params),
      .i_land_valid           (land_valid),
      .i_land_slot            (land_slot),
      .i_land_status          (land_status),
      .o_land_rd_valid        (),
      .o_land_rd_slot         (),
      .o_land_rd_offset       (),
      .i_land_rd_data         ('0),
      .o_land_free_valid      (land_free_valid),
      .o_land_free_slot       (land_free_slot),
      .o_land_free_tenant     (land_free_tenant),
      .i_out_avail            (out_avail),
      .i_out_unreserved       (out_avail),
      .i_tenant_write_wait    ('0),
      .i_out_spare            (1'b1),
      .i_tenant_out_many      ('0),
      .i_out_slot             (out_slot),
      .o_out_claim            (out_claim),
      .o_out_wr_valid         (out_wr_valid),
      .o_out_wr_slot          (out_wr_slot),
      .o_out_wr_block         (out_wr_block),
      .o_out_wr_data          (),
      .o_out_done_valid       (out_done_valid),
      .o_out_done             (out_done),
      .i_entry_ready          (entry_ready),
      .i_entry_refused        ('0),
      .o_unpin_valid          (unpin_valid),
      .o_unpin_entry          (unpin_entry),
      .o_h_rd_entry           (),
      .i_h                    ('0),
      .o_pipe_slot            (pipe_in),
      .o_pipe_block           (),
      .o_pipe_side            (),
      .i_pipe_slot            (pipe_out),
      .i_pipe_block           ('0),
      .i_pipe_side            (pipe_out_side),
      .o_tk_rd_valid          (tk_rd_valid),
      .i_tk_rd_ready          (tk_ready),
      .o_tk_rd_slot           (),
      .i_tk_rd_data_valid     (tk_data_valid),
      .o_tk_rd_tenant         (),
      .i_tk_rd_data           ('0),
      .i_tk_rd_error          (1'b0),
      .o_tk_pending           (),
      .o_tk_answer            ()
  );

  // The pipe is a fixed delay of the slot tags. Its blocks are cut, and its side word is zero
  // except in a j0 slot, which brings back the job record of its chunk, because the gcm tag
  // writes depend on it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[PIPE_STAGES-2:0], pipe_in.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_tags_r[0] <= pipe_in;
    pipe_job_r[0]  <= (pipe_in.kind == KIND_J0) ? in_head.gcm_job : '0;
    for (int k = 1; k < PIPE_STAGES; k++) begin
      pipe_tags_r[k] <= pipe_tags_r[k-1];
    end
    for (int k = 1; k < SM4_PIPE_LATENCY; k++) begin
      pipe_job_r[k] <= pipe_job_r[k-1];
    end
  end

  always_comb begin
    pipe_out = pipe_tags_r[SM4_PIPE_LATENCY-1];
    pipe_out.valid = pipe_valid_r[SM4_PIPE_LATENCY-1];
    pipe_out_side = block_t'(pipe_job_r[SM4_PIPE_LATENCY-1]);
    pipe_exit = pipe_tags_r[PIPE_STAGES-1];
    pipe_exit.valid = pipe_valid_r[PIPE_STAGES-1];
  end

  // head chunk of each queue at the pipe input
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_found[q] = 1'b0;
      head_land[q]  = '0;
      for (int l = 0; l < LANDS; l++) begin
        if (land_r[l].in_use && !land_r[l].ended && land_r[l].queue == queue_index_t'(q) &&
            land_r[l].seq == head_seq_r[q]) begin
          head_found[q] = 1'b1;
          head_land[q]  = LAND_USED_W'(l);
        end
      end
    end
  end

  // Every pipe slot belongs to the head chunk of its queue, which has landed, and the chunk
  // keeps the output slot its first slot brought.
  always_comb begin
    in_queue = queue_index_t'(pipe_in.queue);
    in_head_land = head_land[in_queue];
    in_head = land_r[in_head_land];
    in_first_slot = !head_started_r[in_queue];
    in_out = in_first_slot ? out_index_t'(pipe_in.out_slot) : head_out_r[in_queue];
    in_bad = in_head.error || (!in_head.first && bad_r[in_queue]);

    pipe_part = '1;
    pipe_part[0] = 32'(pipe_in.queue) < NUM_QUEUES && head_found[in_queue] && in_head.landed;
    pipe_part[1] = pipe_in.job == job_t'(in_head.job) && pipe_in.entry == in_head.entry &&
        pipe_in.key_slot == key_slot_t'(in_head.job);
    pipe_part[2] = 32'(pipe_in.out_slot) < OUTS && out_index_t'(pipe_in.out_slot) == in_out &&
        out_r[in_out].claimed;
    pipe_part[3] = in_first_slot ? !out_r[in_out].bound :
        out_r[in_out].bound && !out_r[in_out].ended;
    pipe_part[4] = !pipe_in.discard || in_bad;
    pipe_ok = &pipe_part;
  end

  // Writes of a slot go to its blocks in order, and a queue writes a chunk only once every
  // chunk bound before it has all its blocks written.
  always_comb begin
    out_rec_t write_rec;
    out_rec_t done_rec;
    write_rec = out_r[out_index_t'(out_wr_slot)];
    done_rec = out_r[out_index_t'(out_done.slot)];
    write_ok = 32'(out_wr_slot) < OUTS && write_rec.bound &&
        WRITES_W'(out_wr_block) == write_rec.written && 32'(out_wr_block) < 2 ** WRITES_W &&
        write_rec.written < write_rec.expected;
    for (int o = 0; o < OUTS; o++) begin
      if (out_r[o].bound && out_r[o].queue == write_rec.queue &&
          seq_t'(out_r[o].seq - done_seq_r[write_rec.queue]) <
          seq_t'(write_rec.seq - done_seq_r[write_rec.queue]) &&
          out_r[o].written != out_r[o].expected) begin
        write_ok = 1'b0;
      end
    end
    done_ok = 32'(out_done.slot) < OUTS && done_rec.bound && done_rec.ended &&
        done_rec.written == done_rec.expected && out_done.queue == queue_t'(done_rec.queue) &&
        out_done.job == job_t'(done_rec.job) && out_done.last == done_rec.last &&
        done_rec.seq == done_seq_r[done_rec.queue];
    unpin_ok = unpin_valid == exit_last_r && (!unpin_valid || unpin_entry == exit_entry_r);
    land_free_ok = 32'(land_free_slot) < LANDS && land_r[land_index_t'(land_free_slot)].in_use &&
        land_free_tenant == tenant_t'(land_r[land_index_t'(land_free_slot)].queue) &&
        (land_r[land_index_t'(land_free_slot)].ended ||
         (pipe_in.valid && pipe_in.chunk_last &&
          in_head_land == land_index_t'(land_free_slot)));
  end

  // bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LANDS; l++) begin
        land_r[l].in_use <= 1'b0;
      end
      for (int o = 0; o < OUTS; o++) begin
        out_r[o].claimed <= 1'b0;
        out_r[o].bound   <= 1'b0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        section_r[q] <= SEC_PAYLOAD;
        accept_seq_r[q] <= '0;
        job_count_r[q] <= '0;
        head_seq_r[q] <= '0;
        head_out_r[q] <= '0;
        done_seq_r[q] <= '0;
      end
      job_open_r <= '0;
      head_started_r <= '0;
      bad_r <= '0;
      exit_last_r <= 1'b0;
      exit_entry_r <= '0;
      tk_pending_r <= 1'b0;
    end else begin
      // accept side
      if (accept) begin
        land_r[land_pick] <= '{
            in_use: 1'b1,
            landed: 1'b0,
            error: 1'b0,
            ended: 1'b0,
            queue: i_accept_queue,
            seq: accept_seq_r[i_accept_queue],
            first: !job_open_r[i_accept_queue],
            last: accept_last,
            job: accept_job.id,
            entry: accept_job.entry,
            writes: accept_writes,
            gcm_job: '{
                aad_len: 32'(accept_job.aad_len),
                length: 32'(accept_job.length),
                tag_len: accept_job.tag_len,
                decrypt: accept_job.decrypt
            }
        };
        accept_seq_r[i_accept_queue] <= accept_seq_r[i_accept_queue] + 1'b1;
        job_r[i_accept_queue] <= accept_job;
        job_open_r[i_accept_queue] <= !accept_last;
        section_r[i_accept_queue] <= (accept_section == SEC_AAD) ? SEC_PAYLOAD : SEC_TAG;
        if (accept_last) job_count_r[i_accept_queue] <= job_count_r[i_accept_queue] + 1'b1;
      end
      if (land) begin
        land_r[land_index].landed <= 1'b1;
        land_r[land_index].error  <= i_land_error;
      end

      // pipe input side
      if (pipe_in.valid) begin
        head_started_r[in_queue] <= 1'b1;
        head_out_r[in_queue] <= in_out;
        if (in_first_slot) begin
          out_r[in_out].bound <= 1'b1;
          out_r[in_out].ended <= 1'b0;
          out_r[in_out].queue <= in_queue;
          out_r[in_out].seq <= in_head.seq;
          out_r[in_out].job <= in_head.job;
          out_r[in_out].last <= in_head.last;
          out_r[in_out].expected <= in_bad ? '0 : in_head.writes;
          out_r[in_out].written <= '0;
        end
        if (pipe_in.chunk_last) begin
          land_r[in_head_land].ended <= 1'b1;
          head_started_r[in_queue] <= 1'b0;
          head_seq_r[in_queue] <= head_seq_r[in_queue] + 1'b1;
          bad_r[in_queue] <= in_bad && !in_head.last;
        end
      end

      // pipe exit and output side
      exit_last_r  <= pipe_exit.valid && pipe_exit.chunk_last;
      exit_entry_r <= pipe_exit.entry;
      if (pipe_exit.valid && pipe_exit.chunk_last) begin
        out_r[out_index_t'(pipe_exit.out_slot)].ended <= 1'b1;
      end
      if (out_wr_valid) begin
        out_r[out_index_t'(out_wr_slot)].written <= out_r[out_index_t'(out_wr_slot)].written + 1'b1;
      end
      if (out_claim) begin
        out_r[out_pick].claimed <= 1'b1;
      end
      if (out_done_valid) begin
        out_r[out_index_t'(out_done.slot)].claimed <= 1'b0;
        out_r[out_index_t'(out_done.slot)].bound <= 1'b0;
        done_seq_r[out_r[out_index_t'(out_done.slot)].queue] <=
            done_seq_r[out_r[out_index_t'(out_done.slot)].queue] + 1'b1;
      end
      if (land_free_valid) begin
        land_r[land_index_t'(land_free_slot)].in_use <= 1'b0;
      end

      // tweak key reads
      if (tk_rd_valid && tk_ready) begin
        tk_pending_r <= 1'b1;
      end else if (tk_data_valid) begin
        tk_pending_r <= 1'b0;
      end
    end
  end

  // Jobs handed over per queue, and the gcm encryptions with a tag block of their own and the
  // xts jobs with stealing among them, for the covers that fix the depth of the bounded proof.
  logic [1:0] jobs_done_r      [NUM_QUEUES];
  logic       gcm_split_r;
  logic       xts_steal_r;
  logic [1:0] write_mode_r     [      OUTS];
  logic       first_done_r;
  logic       one_job;
  logic       two_jobs;
  logic       two_jobs_gcm_xts;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        jobs_done_r[q] <= '0;
      end
      for (int o = 0; o < OUTS; o++) begin
        write_mode_r[o] <= '0;
      end
      gcm_split_r  <= 1'b0;
      xts_steal_r  <= 1'b0;
      first_done_r <= 1'b0;
    end else begin
      if (out_done_valid) first_done_r <= 1'b1;
      if (pipe_in.valid && pipe_in.mode == MODE_GCM && pipe_in.kind == KIND_TAG &&
          !pipe_in.chunk_last) begin
        write_mode_r[out_index_t'(pipe_in.out_slot)][0] <= 1'b1;
      end
      if (pipe_in.valid && pipe_in.kind == KIND_STEAL) begin
        write_mode_r[out_index_t'(pipe_in.out_slot)][1] <= 1'b1;
      end
      if (out_done_valid) begin
        write_mode_r[out_index_t'(out_done.slot)] <= '0;
        if (write_mode_r[out_index_t'(out_done.slot)][0]) gcm_split_r <= 1'b1;
        if (write_mode_r[out_index_t'(out_done.slot)][1]) xts_steal_r <= 1'b1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (out_done_valid && out_done.last && out_done.queue == queue_t'(q) &&
            jobs_done_r[q] != 2'd3) begin
          jobs_done_r[q] <= jobs_done_r[q] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    one_job  = 1'b1;
    two_jobs = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (jobs_done_r[q] < 2'd1) one_job = 1'b0;
      if (jobs_done_r[q] < 2'd2) two_jobs = 1'b0;
    end
    two_jobs_gcm_xts = two_jobs && gcm_split_r && xts_steal_r;
  end

`ifdef FORMAL
  logic [1:0] reset_count_r = '0;

  always_ff @(posedge i_clk) begin
    if (reset_count_r != 2'd3) reset_count_r <= reset_count_r + 2'd1;
  end

  always_comb begin
    assume (i_rst_n == (reset_count_r >= 2'd2));
  end

  always_comb begin
    if (i_rst_n) begin
      // The pipe input checks are the hard part of a bounded run, so the output checks can
      // run alone to a greater depth.
`ifndef ORDER_OUTPUT_ONLY
      a_jobs_pipe_order : assert (!pipe_in.valid || pipe_ok);
      a_jobs_land_free_after_end : assert (!land_free_valid || land_free_ok);
`endif
      a_jobs_write_order : assert (!out_wr_valid || write_ok);
      a_jobs_done_once : assert (!out_done_valid || done_ok);
      a_jobs_unpin_at_end : assert (unpin_ok);
`ifdef ORDER_COVER
      c_first_done : cover (first_done_r);
      c_one_job : cover (one_job);
      c_two_jobs : cover (two_jobs);
`endif
    end
  end
`else
  a_jobs_pipe_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_in.valid |-> pipe_ok)
  else $error("pipe slot parts %b", pipe_part);
  a_jobs_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_wr_valid |-> write_ok);
  a_jobs_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_done_valid |-> done_ok);
  a_jobs_unpin_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpin_ok);
  a_jobs_land_free_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_free_valid |-> land_free_ok);
  c_two_jobs_gcm_xts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) two_jobs_gcm_xts);
`endif

endmodule
