module fv_order
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES    = 4,
    parameter  int unsigned CACHE_ENTRIES = 2,
    parameter  int unsigned LAND_USED_W   = 2,
    parameter  int unsigned OUT_USED_W    = 2,
    parameter  int unsigned LEN_W         = 6,
    localparam int unsigned QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int unsigned ENTRY_INDEX_W = (CACHE_ENTRIES > 1) ? $clog2(CACHE_ENTRIES) : 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    // chunks
    input logic                     i_accept_valid,
    input logic [QUEUE_INDEX_W-1:0] i_accept_queue,
    input logic [  LAND_USED_W-1:0] i_accept_land,
    input logic [        LEN_W-1:0] i_accept_len,
    input logic                     i_accept_last,
    input logic [              1:0] i_accept_mode,
    input logic                     i_accept_decrypt,
    input logic                     i_accept_payload,
    input logic [BEAT_OFFSET_W-1:0] i_accept_offset,
    input logic [ENTRY_INDEX_W-1:0] i_accept_entry,
    // landing
    input logic                     i_land_valid,
    input logic [  LAND_USED_W-1:0] i_land_slot,
    input logic                     i_land_error,
    // output slots, keys and caps
    input logic                     i_out_avail,
    input logic [CACHE_ENTRIES-1:0] i_entry_ready,
    input logic [              1:0] i_cap            [2]
);

  localparam int unsigned LANDS = 2 ** LAND_USED_W;
  localparam int unsigned OUTS = 2 ** OUT_USED_W;
  localparam int unsigned SEQ_W = LAND_USED_W + 1;
  localparam int unsigned COUNT_W = 5;
  // the pipe, then the register the unit takes its exits into
  localparam int unsigned PIPE_STAGES = SM4_PIPE_LATENCY + 1;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [QUEUE_INDEX_W-1:0] queue_index_t;

  // chunks by landing slot
  typedef struct packed {
    logic              in_use;
    logic              landed;
    logic              error;
    logic              ended;
    queue_index_t      queue;
    seq_t              seq;
    logic [LEN_W-1:0]  len;
    logic              first;
    logic              last;
    mode_e             mode;
    logic              payload;
    entry_t            entry;
  } land_rec_t;

  // output slots bound to a chunk by its first pipe slot
  typedef struct packed {
    logic         claimed;
    logic         bound;
    logic         ended;
    queue_index_t queue;
    count_t       base;
    count_t       expected;
    count_t       written;
  } out_rec_t;

  land_rec_t                        land_r             [LANDS];
  out_rec_t                         out_r              [OUTS];

  // per queue, accept side
  seq_t                             accept_seq_r       [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0]  job_open_r;

  // per queue, pipe input side
  seq_t                             head_seq_r         [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0]  head_started_r;
  logic        [OUT_USED_W-1:0]     head_out_r         [NUM_QUEUES];
  count_t                           head_issued_r      [NUM_QUEUES];
  mode_e                            stream_mode_r      [NUM_QUEUES];
  logic        [              3:0]  carry_r            [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0]  bad_r;
  count_t                           issued_r           [NUM_QUEUES];
  count_t                           written_r          [NUM_QUEUES];

  // behavioral pipe, tags only
  logic        [     PIPE_STAGES-1:0] pipe_valid_r;
  slot_t                            pipe_tags_r        [PIPE_STAGES];
  logic                             exit_last_r;
  entry_t                           exit_entry_r;

  // unit connections
  logic [NUM_TENANTS-1:0][CAP_PIPE_W-1:0] tenant_cap_pipe_slots;
  chunk_t                           chunk;
  job_params_t                      chunk_params;
  logic                             land_valid;
  land_t                            land_slot;
  status_e                          land_status;
  logic                             land_rd_valid;
  land_t                            land_rd_slot;
  logic        [              7:0]  land_rd_offset;
  logic                             land_free_valid;
  land_t                            land_free_slot;
  tenant_t                          land_free_tenant;
  logic                             out_avail;
  out_t                             out_slot;
  logic                             out_claim;
  logic                             out_wr_valid;
  out_t                             out_wr_slot;
  logic        [  OUT_BLOCK_W-1:0]  out_wr_block;
  block_t                           out_wr_data;
  logic                             out_done_valid;
  out_done_t                        out_done;
  logic                             unpin_valid;
  entry_t                           unpin_entry;
  logic        [  NUM_TENANTS-1:0]  tenant_busy;
  slot_t                            pipe_in;
  block_t                           pipe_in_block;
  block_t                           pipe_in_side;
  slot_t                            pipe_out;
  slot_t                            pipe_exit;

  // events
  logic                             accept;
  logic                             land;
  logic        [   OUTS-1:0]        out_free;
  logic        [OUT_USED_W-1:0]     out_pick;

  // head chunks at the pipe input
  logic        [   NUM_QUEUES-1:0]  head_found;
  logic        [LAND_USED_W-1:0]    head_land          [NUM_QUEUES];
  land_rec_t                        head_rec           [NUM_QUEUES];
  mode_e                            head_mode          [NUM_QUEUES];
  logic        [              3:0]  head_carry         [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0]  head_skip;
  logic        [   NUM_QUEUES-1:0]  head_flush;
  count_t                           head_expected      [NUM_QUEUES];
  logic        [              3:0]  head_carry_next    [NUM_QUEUES];

  // pipe input view of the head chunk
  queue_index_t                     in_queue;
  logic                             in_head_found;
  logic        [LAND_USED_W-1:0]    in_head_land;
  land_rec_t                        in_head;
  logic                             in_first_slot;
  logic        [OUT_USED_W-1:0]     in_out;
  logic                             in_skip;
  logic                             in_flush;
  count_t                           in_expected;
  count_t                           in_issued;
  logic                             in_data;
  logic        [              3:0]  in_carry_next;

  // checks
  logic                             pipe_ok;
  logic        [              6:0]  pipe_part;
  logic                             write_ok;
  logic                             done_ok;
  logic                             unpin_ok;
  logic                             land_free_ok;

  function automatic logic [OUT_USED_W-1:0] out_index(input out_t slot);
    return OUT_USED_W'(slot);
  endfunction

  // environment
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_cap_pipe_slots[t] = '0;
      if (t < 2) begin
        tenant_cap_pipe_slots[t] = CAP_PIPE_W'(i_cap[t]);
      end
    end
  end

  // ECB, CBC and CTR, and the top code for a mode the unit rejects, because GCM and XTS need
  // their own sections, tags and tweaks
  mode_e accept_mode;

  assign accept_mode = (i_accept_mode == 2'd3) ? mode_e'(4'd15) : mode_e'({2'b00, i_accept_mode});

  // a chunk's beats fit one landing slot
  assign accept = i_accept_valid && !land_r[i_accept_land].in_use &&
      32'(i_accept_offset) + 32'(i_accept_len) <= CHUNK_MAX_BYTES;

  always_comb begin
    chunk = '0;
    chunk.job = job_t'(accept_seq_r[i_accept_queue]);
    chunk.queue = queue_t'(i_accept_queue);
    chunk.tenant = tenant_t'(i_accept_queue[0]);
    chunk.land = land_t'(i_accept_land);
    chunk.entry = entry_t'(i_accept_entry);
    chunk.key_slot = key_slot_t'(accept_seq_r[i_accept_queue]);
    chunk.addr = addr_t'(i_accept_offset);
    chunk.len = chunk_len_t'(i_accept_len);
    chunk.section = i_accept_payload ? SEC_PAYLOAD : SEC_AAD;
    chunk.first = !job_open_r[i_accept_queue];
    chunk.last = i_accept_last;
    chunk_params = '0;
    chunk_params.mode = accept_mode;
    chunk_params.decrypt = i_accept_decrypt;
  end

  assign land = i_land_valid && land_r[i_land_slot].in_use && !land_r[i_land_slot].landed;
  assign land_valid = land;
  assign land_slot = land_t'(i_land_slot);
  assign land_status = i_land_error ? ST_READ_SLVERR : ST_OK;

  always_comb begin
    out_pick = '0;
    for (int o = OUTS - 1; o >= 0; o--) begin
      out_free[o] = !out_r[o].claimed;
      if (out_free[o]) out_pick = OUT_USED_W'(o);
    end
  end

  assign out_avail = i_out_avail && (out_free != '0);
  assign out_slot = out_t'(out_pick);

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
      .o_tenant_busy          (tenant_busy),
      .i_chunk_valid          (accept),
      .i_chunk                (chunk),
      .i_chunk_params         (chunk_params),
      .i_land_valid           (land_valid),
      .i_land_slot            (land_slot),
      .i_land_status          (land_status),
      .o_land_rd_valid        (land_rd_valid),
      .o_land_rd_slot         (land_rd_slot),
      .o_land_rd_offset       (land_rd_offset),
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
      .o_out_wr_data          (out_wr_data),
      .o_out_done_valid       (out_done_valid),
      .o_out_done             (out_done),
      .i_entry_ready          (i_entry_ready),
      .i_entry_refused        ('0),
      .o_unpin_valid          (unpin_valid),
      .o_unpin_entry          (unpin_entry),
      .o_h_rd_entry           (),
      .i_h                    ('0),
      .o_pipe_slot            (pipe_in),
      .o_pipe_block           (pipe_in_block),
      .o_pipe_side            (pipe_in_side),
      .i_pipe_slot            (pipe_out),
      .i_pipe_block           ('0),
      .i_pipe_side            ('0),
      .o_tk_rd_valid          (),
      .i_tk_rd_ready          (1'b0),
      .o_tk_rd_slot           (),
      .i_tk_rd_data_valid     (1'b0),
      .o_tk_rd_tenant         (),
      .i_tk_rd_data           ('0),
      .i_tk_rd_error          (1'b0),
      .o_tk_pending           (),
      .o_tk_answer            ()
  );

  // The pipe is a fixed delay of the slot tags, its blocks are cut.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[PIPE_STAGES-2:0], pipe_in.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_tags_r[0] <= pipe_in;
    for (int k = 1; k < PIPE_STAGES; k++) begin
      pipe_tags_r[k] <= pipe_tags_r[k-1];
    end
  end

  always_comb begin
    pipe_out = pipe_tags_r[SM4_PIPE_LATENCY-1];
    pipe_out.valid = pipe_valid_r[SM4_PIPE_LATENCY-1];
    pipe_exit = pipe_tags_r[PIPE_STAGES-1];
    pipe_exit.valid = pipe_valid_r[PIPE_STAGES-1];
  end

  // Head chunk of each queue at the pipe input, and its block count worked out from the
  // chunk lengths, the carried tail and the job's mode.
  always_comb begin
    logic [LEN_W:0] total;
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
      head_rec[q] = land_r[head_land[q]];
      head_mode[q] = head_rec[q].first ? head_rec[q].mode : stream_mode_r[q];
      head_carry[q] = head_rec[q].first ? '0 : carry_r[q];
      total = (LEN_W + 1)'(head_rec[q].len) + (LEN_W + 1)'(head_carry[q]);
      head_skip[q] = !(head_mode[q] inside {MODE_ECB, MODE_CBC, MODE_CTR}) ||
          !head_rec[q].payload || head_rec[q].error || (!head_rec[q].first && bad_r[q]);
      head_flush[q] = head_rec[q].last && head_mode[q] == MODE_CTR && total[3:0] != '0;
      head_expected[q] = head_skip[q] ? '0 : COUNT_W'(total[LEN_W:4]) + COUNT_W'(head_flush[q]);
      head_carry_next[q] = (head_skip[q] || head_flush[q]) ? '0 : total[3:0];
    end
  end

  always_comb begin
    in_queue = queue_index_t'(pipe_in.queue);
    in_head_found = head_found[in_queue];
    in_head_land = head_land[in_queue];
    in_head = head_rec[in_queue];
    in_first_slot = !head_started_r[in_queue];
    in_out = in_first_slot ? out_index(pipe_in.out_slot) : head_out_r[in_queue];
    in_skip = head_skip[in_queue];
    in_flush = head_flush[in_queue];
    in_expected = head_expected[in_queue];
    in_issued = head_issued_r[in_queue];
    in_data = pipe_in.kind == KIND_DATA && !pipe_in.discard;
    in_carry_next = head_carry_next[in_queue];

    pipe_part = '1;
    pipe_part[0] = 32'(pipe_in.queue) < NUM_QUEUES && in_head_found && in_head.landed;
    pipe_part[1] = pipe_in.key_slot == key_slot_t'(in_head.seq) && pipe_in.entry == in_head.entry;
    pipe_part[2] = out_index(pipe_in.out_slot) == in_out && 32'(pipe_in.out_slot) < OUTS &&
        out_r[in_out].claimed;
    pipe_part[3] = in_first_slot ? !out_r[in_out].bound :
        out_r[in_out].bound && !out_r[in_out].ended;
    pipe_part[4] = pipe_in.discard == in_skip && (in_data || pipe_in.chunk_last);
    if (in_data) begin
      pipe_part[5] = in_issued < in_expected && COUNT_W'(pipe_in.out_block) == in_issued;
    end
    if (pipe_in.chunk_last) begin
      pipe_part[6] = (in_issued + COUNT_W'(in_data)) == in_expected;
    end
    pipe_ok = &pipe_part;
  end

  // output writes, hand-overs, unpins and landing releases
  always_comb begin
    out_rec_t write_rec;
    out_rec_t done_rec;
    write_rec = out_r[out_index(out_wr_slot)];
    done_rec = out_r[out_index(out_done.slot)];
    write_ok = 32'(out_wr_slot) < OUTS && write_rec.bound &&
        COUNT_W'(out_wr_block) == write_rec.written && write_rec.written < write_rec.expected &&
        write_rec.base + write_rec.written == written_r[write_rec.queue];
    done_ok = 32'(out_done.slot) < OUTS && done_rec.bound && done_rec.ended &&
        done_rec.written == done_rec.expected && out_done.queue == queue_t'(done_rec.queue);
    unpin_ok = unpin_valid == exit_last_r && (!unpin_valid || unpin_entry == exit_entry_r);
    land_free_ok = 32'(land_free_slot) < LANDS && land_r[LAND_USED_W'(land_free_slot)].in_use &&
        (land_r[LAND_USED_W'(land_free_slot)].ended ||
         (pipe_in.valid && pipe_in.chunk_last && in_head_land == LAND_USED_W'(land_free_slot)));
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
        accept_seq_r[q] <= '0;
        head_seq_r[q] <= '0;
        head_issued_r[q] <= '0;
        head_out_r[q] <= '0;
        stream_mode_r[q] <= MODE_ECB;
        carry_r[q] <= '0;
        issued_r[q] <= '0;
        written_r[q] <= '0;
      end
      job_open_r <= '0;
      head_started_r <= '0;
      bad_r <= '0;
      exit_last_r <= 1'b0;
      exit_entry_r <= '0;
    end else begin
      // accept side
      if (accept) begin
        land_r[i_accept_land] <= '{
            in_use: 1'b1,
            landed: i_accept_len == '0,
            error: 1'b0,
            ended: 1'b0,
            queue: i_accept_queue,
            seq: accept_seq_r[i_accept_queue],
            len: i_accept_len,
            first: !job_open_r[i_accept_queue],
            last: i_accept_last,
            mode: accept_mode,
            payload: i_accept_payload,
            entry: entry_t'(i_accept_entry)
        };
        accept_seq_r[i_accept_queue] <= accept_seq_r[i_accept_queue] + 1'b1;
        job_open_r[i_accept_queue] <= !i_accept_last;
      end
      if (land) begin
        land_r[i_land_slot].landed <= 1'b1;
        land_r[i_land_slot].error  <= i_land_error;
      end

      // pipe input side
      if (pipe_in.valid) begin
        head_started_r[in_queue] <= 1'b1;
        head_out_r[in_queue] <= in_out;
        if (in_data) begin
          head_issued_r[in_queue] <= in_issued + 1'b1;
          issued_r[in_queue] <= issued_r[in_queue] + 1'b1;
        end
        if (in_first_slot) begin
          out_r[in_out].bound <= 1'b1;
          out_r[in_out].ended <= 1'b0;
          out_r[in_out].queue <= in_queue;
          out_r[in_out].base <= issued_r[in_queue];
          out_r[in_out].expected <= in_expected;
          out_r[in_out].written <= '0;
        end
        if (pipe_in.chunk_last) begin
          land_r[in_head_land].ended <= 1'b1;
          head_started_r[in_queue] <= 1'b0;
          head_issued_r[in_queue] <= '0;
          head_seq_r[in_queue] <= head_seq_r[in_queue] + 1'b1;
          carry_r[in_queue] <= in_carry_next;
          bad_r[in_queue] <= in_skip;
          if (in_head.first) stream_mode_r[in_queue] <= in_head.mode;
        end
      end

      // pipe exit and output side
      exit_last_r  <= pipe_exit.valid && pipe_exit.chunk_last;
      exit_entry_r <= pipe_exit.entry;
      if (pipe_exit.valid && pipe_exit.chunk_last) begin
        out_r[out_index(pipe_exit.out_slot)].ended <= 1'b1;
      end
      if (out_wr_valid) begin
        out_r[out_index(out_wr_slot)].written <= out_r[out_index(out_wr_slot)].written + 1'b1;
        written_r[out_r[out_index(out_wr_slot)].queue] <=
            written_r[out_r[out_index(out_wr_slot)].queue] + 1'b1;
      end
      if (out_claim) begin
        out_r[out_pick].claimed <= 1'b1;
      end
      if (out_done_valid) begin
        out_r[out_index(out_done.slot)].claimed <= 1'b0;
        out_r[out_index(out_done.slot)].bound <= 1'b0;
      end
      if (land_free_valid) begin
        land_r[LAND_USED_W'(land_free_slot)].in_use <= 1'b0;
      end
    end
  end

  // Internal state of the mode unit, read through the hierarchy for the lemmas only.
  localparam int unsigned STAGES = 3;

  logic        [   NUM_QUEUES-1:0]  unit_loaded;
  logic        [   NUM_QUEUES-1:0]  unit_claimed;
  plan_t                            unit_plan          [NUM_QUEUES];
  issue_index_t                     unit_index         [NUM_QUEUES];
  out_t                             unit_out           [NUM_QUEUES];
  byte_count_t                      unit_carry         [NUM_QUEUES];
  mode_e                            unit_mode          [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0]  unit_split;
  logic        [   NUM_QUEUES-1:0]  unit_bad;
  logic        [   NUM_QUEUES-1:0]  list_valid;
  land_t                            list_head          [NUM_QUEUES];
  land_t                            list_tail          [NUM_QUEUES];
  land_t                            list_second        [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0]  list_single;
  logic        [   NUM_QUEUES-1:0]  list_head_landed;
  status_e                          list_head_status   [NUM_QUEUES];
  logic                             list_pop_valid;
  queue_index_t                     list_pop_stream;
  land_t                            list_next          [LANDS];
  chunk_info_t                      list_info          [LANDS];
  logic        [        LANDS-1:0]  list_landed;
  status_e                          list_status        [LANDS];
  chunk_tag_t                       tag_word           [LANDS];
  issue_t                           stage              [STAGES];
  logic                             pre_free_valid;
  land_t                            pre_free_slot;
  logic                             post_wr_valid;
  out_t                             post_wr_slot;
  logic                             post_done_stage_valid;
  out_t                             post_done_stage_slot;
  logic                             post_done_valid;
  out_t                             post_done_slot;
  queue_t                           post_done_stage_queue;
  chunk_tag_t                       pre_tag;
  queue_t                           post_done_queue;
  slot_t                            unit_exit;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_view
    assign unit_plan[q]        = u_mode.u_dispatch.plan_r[q];
    assign unit_index[q]       = u_mode.u_dispatch.index_r[q];
    assign unit_out[q]         = u_mode.u_dispatch.out_r[q];
    assign unit_carry[q]       = u_mode.u_dispatch.carry_r[q];
    assign unit_mode[q]        = u_mode.u_dispatch.mode_r[q];
    assign unit_split[q]       = u_mode.u_dispatch.split_r[q];
    assign list_head[q]        = u_mode.u_chunks.head_r[q];
    assign list_tail[q]        = u_mode.u_chunks.tail_r[q];
    assign list_second[q]      = u_mode.u_chunks.second_r[q];
    assign list_single[q]      = u_mode.u_chunks.single_r[q];
    assign list_head_status[q] = u_mode.u_chunks.head_status_r[q];
  end

  for (genvar l = 0; l < LANDS; l++) begin : g_land_view
    assign list_next[l]   = u_mode.u_chunks.next_r[l];
    assign list_info[l]   = u_mode.u_chunks.info_r[l];
    assign list_landed[l] = u_mode.u_chunks.landed_r[l];
    assign list_status[l] = u_mode.u_chunks.land_status_r[l];
`ifdef SYNTHESIS
    assign tag_word[l]    = u_mode.u_pre.u_tag_ram.g_flops.mem_r[l];
`else
    assign tag_word[l]    = u_mode.u_pre.u_tag_ram.mem_r[l];
`endif
  end

  assign unit_loaded = u_mode.u_dispatch.loaded_r;
  assign unit_claimed = u_mode.u_dispatch.claimed_r;
  assign unit_bad = u_mode.u_dispatch.bad_r;
  assign list_valid = u_mode.u_chunks.list_valid_r;
  assign list_head_landed = u_mode.u_chunks.head_landed_r;
  assign list_pop_valid = u_mode.u_chunks.pop_valid_r;
  assign list_pop_stream = queue_index_t'(u_mode.u_chunks.pop_stream_r);
  assign stage[0] = u_mode.u_dispatch.issue_r;
  assign stage[1] = u_mode.u_pre.read_r;
  assign stage[2] = u_mode.u_pre.data_r;
  assign pre_free_valid = u_mode.u_pre.free_valid_r;
  assign pre_free_slot = u_mode.u_pre.free_slot_r;
  assign post_wr_valid = u_mode.u_post.wr_valid_r;
  assign post_wr_slot = u_mode.u_post.wr_slot_r;
  assign post_done_stage_valid = u_mode.u_post.done_stage_valid_r;
  assign post_done_stage_slot = u_mode.u_post.done_stage_r.slot;
  assign post_done_valid = u_mode.u_post.done_valid_r;
  assign post_done_slot = u_mode.u_post.done_r.slot;
  assign post_done_stage_queue = u_mode.u_post.done_stage_r.queue;
  assign pre_tag = chunk_tag_t'(u_mode.u_pre.tag_rdata);
  assign post_done_queue = u_mode.u_post.done_r.queue;
  assign unit_exit = u_mode.exit_slot_r;

  function automatic status_e land_status_of(input land_rec_t rec);
    return rec.error ? ST_READ_SLVERR : ST_OK;
  endfunction

  function automatic logic info_matches(input chunk_info_t info, input land_rec_t rec);
    return info.tenant == tenant_t'(rec.queue[0]) && info.entry == rec.entry &&
        info.len == chunk_len_t'(rec.len) && info.first == rec.first && info.last == rec.last &&
        info.mode == rec.mode && info.section == (rec.payload ? SEC_PAYLOAD : SEC_AAD);
  endfunction

  function automatic logic in_flight(input issue_t issue, input int unsigned q);
    return issue.valid && issue.stream == queue_t'(q);
  endfunction

  function automatic logic is_data(input issue_t issue);
    return issue.slot_valid && issue.kind == KIND_DATA && !issue.discard;
  endfunction

  // data slots in the pipe, by queue and by output slot
  count_t queue_in_pipe[NUM_QUEUES];
  count_t out_in_pipe[OUTS];

  always_comb begin
    logic data;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_in_pipe[q] = '0;
    end
    for (int o = 0; o < OUTS; o++) begin
      out_in_pipe[o] = '0;
    end
    for (int k = 0; k < PIPE_STAGES; k++) begin
      data = pipe_valid_r[k] && pipe_tags_r[k].kind == KIND_DATA && !pipe_tags_r[k].discard;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (data && pipe_tags_r[k].queue == queue_t'(q)) queue_in_pipe[q] = queue_in_pipe[q] + 1'b1;
      end
      for (int o = 0; o < OUTS; o++) begin
        if (data && pipe_tags_r[k].out_slot == out_t'(o)) out_in_pipe[o] = out_in_pipe[o] + 1'b1;
      end
    end
  end

  // Lemmas, asserted with the checks in the proof and in simulation
  logic [   NUM_QUEUES-1:0] lemma_queue;
  logic [             16:0] lemma_queue_part[NUM_QUEUES];
  logic [        LANDS-1:0] lemma_land;
  logic [         OUTS-1:0] lemma_out;
  logic [              5:0] out_view[OUTS];
  logic [     PIPE_STAGES-1:0] lemma_pipe;
  logic [                  2:0] free_at[LANDS];
  logic [           STAGES-1:0] lemma_stage;
  logic                         lemma_post;

  always_comb begin
    count_t       flight_data;
    count_t       flight_slot;
    logic         flight_last;
    logic         flight_other;
    logic         listed;
    logic [16:0]  part;
    count_t       open_chunks;
    count_t       frees;
    count_t       later;
    logic         loaded_here;
    land_rec_t    rec;
    land_rec_t    head_list_rec;
    land_rec_t    tail_rec;
    seq_t         span;
    logic         cur;
    logic         done;
    logic         ahead;
    logic         popped;
    count_t       data_issued;
    count_t       slot_issued;
    issue_index_t index;
    plan_t        plan;
    byte_count_t  carry_after;
    logic         bad_after;
    mode_e        mode_after;

    for (int q = 0; q < NUM_QUEUES; q++) begin
      flight_data = '0;
      flight_slot = '0;
      flight_last = 1'b0;
      flight_other = 1'b0;
      for (int k = 0; k < STAGES; k++) begin
        if (in_flight(stage[k], q)) begin
          if (is_data(stage[k])) flight_data++;
          if (stage[k].slot_valid) flight_slot++;
          if (stage[k].slot_valid && stage[k].chunk_last) flight_last = 1'b1;
          if (!stage[k].slot_valid) flight_other = 1'b1;
        end
      end
      if (pipe_in.valid && pipe_in.queue == queue_t'(q)) begin
        if (pipe_in.kind == KIND_DATA && !pipe_in.discard) flight_data++;
        flight_slot++;
        if (pipe_in.chunk_last) flight_last = 1'b1;
      end
      plan = unit_plan[q];
      index = unit_index[q];
      rec = land_r[LAND_USED_W'(plan.land)];
      head_list_rec = land_r[LAND_USED_W'(list_head[q])];
      tail_rec = land_r[LAND_USED_W'(list_tail[q])];
      span = tail_rec.seq - head_list_rec.seq;

      // the chunk list and the dispatcher's head
      part = '1;
      part[0] = (list_valid[q] == (unit_loaded[q] ||
                                         (list_pop_valid && list_pop_stream == queue_index_t'(q)))) &&
          (!unit_claimed[q] || unit_loaded[q]);
      // the register copy of the second entry of the list
      part[1] = list_single[q] == (list_valid[q] && list_head[q] == list_tail[q]);
      if (list_valid[q] && !list_single[q]) begin
        part[1] = part[1] && 32'(list_head[q]) < LANDS &&
            list_second[q] == list_next[LAND_USED_W'(list_head[q])];
      end
      if (list_valid[q]) begin
        part[1] = part[1] && 32'(list_head[q]) < LANDS && 32'(list_tail[q]) < LANDS &&
            head_list_rec.in_use && head_list_rec.queue == queue_index_t'(q) && tail_rec.in_use &&
            tail_rec.queue == queue_index_t'(q) && tail_rec.seq == seq_t'(accept_seq_r[q] - 1'b1) &&
            32'(span) < LANDS;
      end
      if (unit_loaded[q]) begin
        part[2] = list_valid[q] && list_head[q] == plan.land &&
            !(list_pop_valid && list_pop_stream == queue_index_t'(q)) &&
            plan == plan_chunk(plan.land, list_info[LAND_USED_W'(plan.land)], unit_mode[q],
                               unit_split[q], unit_carry[q]) &&
            index <= plan.last_issue && (index == '0 || unit_claimed[q]) &&
            (!unit_claimed[q] || rec.landed) &&
            list_head_landed[q] == rec.landed &&
            (!rec.landed || list_head_status[q] == land_status_of(rec));
      end
      // Only the tail read may be left once the chunk's end is past the pipe input, and it
      // does not use the output slot, which may be handed over and claimed again by then.
      if (unit_claimed[q] && !rec.ended) begin
        part[3] = 32'(unit_out[q]) < OUTS && out_r[out_index(unit_out[q])].claimed &&
            (!out_r[out_index(unit_out[q])].bound ||
             (head_started_r[q] && head_out_r[q] == out_index(unit_out[q])));
        for (int j = 0; j < NUM_QUEUES; j++) begin
          if (j != q && unit_claimed[j] && !land_r[LAND_USED_W'(unit_plan[j].land)].ended &&
              unit_out[j] == unit_out[q]) begin
            part[3] = 1'b0;
          end
        end
      end

      // Where the dispatcher's head stands against the head at the pipe input: the same chunk,
      // the chunk after it while the head's end is in flight, or the chunk before it while
      // only its tail read is left.
      cur = unit_loaded[q] && head_found[q] && head_land[q] == LAND_USED_W'(plan.land);
      done = unit_loaded[q] && rec.ended;
      ahead = unit_loaded[q] && !rec.ended && rec.seq == seq_t'(head_seq_r[q] + 1'b1);
      listed = list_valid[q] &&
          32'(seq_t'(head_rec[q].seq - head_list_rec.seq)) <= 32'(span) &&
          !(list_pop_valid && list_pop_stream == queue_index_t'(q) &&
            list_head[q] == land_t'(head_land[q]));
      popped = head_found[q] && !cur && !listed;
      part[4] = (!unit_loaded[q] || cur || done || ahead);

      if (head_skip[q]) begin
        data_issued = '0;
        slot_issued = (index != '0) ? count_t'(1) : '0;
      end else begin
        data_issued = COUNT_W'((index < plan.blocks) ? index : plan.blocks) +
            COUNT_W'(plan.flush && index > plan.mark_issue);
        slot_issued = COUNT_W'((index <= plan.mark_issue) ? index : plan.mark_issue + 1'b1);
      end
      if (cur) begin
        part[5] = head_issued_r[q] + flight_data == data_issued &&
            flight_slot <= slot_issued && head_started_r[q] == (slot_issued > flight_slot) &&
            flight_last == (index > plan.mark_issue) && unit_carry[q] == carry_r[q] &&
            unit_bad[q] == ((index == '0) ? bad_r[q] : head_skip[q]) &&
            unit_mode[q] == head_mode[q] && (!head_started_r[q] ||
                                            head_out_r[q] == out_index(unit_out[q]));
      end
      if (done) begin
        part[6] = rec.seq == seq_t'(head_seq_r[q] - 1'b1) &&
            index > plan.mark_issue && flight_slot == '0 && !head_started_r[q] &&
            head_issued_r[q] == '0 && carry_r[q] == (plan.flush ? '0 : plan.tail) && !bad_r[q] &&
            !unit_bad[q] && unit_mode[q] == stream_mode_r[q];
      end
      if (popped) begin
        part[7] = flight_last &&
            head_issued_r[q] + flight_data == head_expected[q] &&
            (head_started_r[q] || flight_slot != '0);
      end
      if (ahead) begin
        part[8] = popped && index == '0;
      end

      // the stream state the dispatcher holds for the next chunk
      carry_after = popped ? head_carry_next[q] : carry_r[q];
      bad_after = popped ? head_skip[q] : bad_r[q];
      mode_after = popped ? head_mode[q] : stream_mode_r[q];
      if (!unit_loaded[q] || ahead) begin
        part[9] = unit_carry[q] == carry_after &&
            unit_bad[q] == bad_after &&
            unit_mode[q] == ((unit_loaded[q] && rec.first) ? rec.mode : mode_after);
      end
      if (!unit_loaded[q] && !head_found[q]) begin
        part[10] = flight_slot == '0 && !head_started_r[q] &&
            head_issued_r[q] == '0 && head_seq_r[q] == accept_seq_r[q];
      end

      // in-flight issues belong to the dispatcher's head or to the popped pipe-input head
      for (int k = 0; k < STAGES; k++) begin
        if (in_flight(stage[k], q)) begin
          if (stage[k].slot_valid && !(head_found[q] && head_rec[q].landed &&
                                       stage[k].land == land_t'(head_land[q]))) begin
            part[11] = 1'b0;
          end
          if (head_started_r[q] && stage[k].slot_valid &&
              out_index(stage[k].out_slot) != head_out_r[q]) begin
            part[11] = 1'b0;
          end
          if (!head_started_r[q] && stage[k].slot_valid &&
              out_r[out_index(stage[k].out_slot)].bound) begin
            part[11] = 1'b0;
          end
          if (stage[k].slot_valid && (32'(stage[k].out_slot) >= OUTS ||
                                      !out_r[out_index(stage[k].out_slot)].claimed)) begin
            part[11] = 1'b0;
          end
        end
      end
      // every data slot of the queue that entered the pipe is written or on its way
      part[12] = issued_r[q] == written_r[q] + queue_in_pipe[q] +
          count_t'(post_wr_valid && out_r[out_index(post_wr_slot)].queue == queue_index_t'(q));
      // the output slot of a started head is bound to it
      part[13] = head_started_r[q] ? (head_found[q] && out_r[head_out_r[q]].claimed &&
                                      out_r[head_out_r[q]].bound && !out_r[head_out_r[q]].ended &&
                                      out_r[head_out_r[q]].queue == queue_index_t'(q)) :
                                     head_issued_r[q] == '0;
      // every chunk from the head to the last accepted one holds a landing slot
      open_chunks = '0;
      for (int l = 0; l < LANDS; l++) begin
        if (land_r[l].in_use && !land_r[l].ended && land_r[l].queue == queue_index_t'(q)) begin
          open_chunks++;
        end
      end
      part[14] = open_chunks == count_t'(seq_t'(accept_seq_r[q] - head_seq_r[q]));
      // A head still on the list is the list head, or the chunk after it once the list head's
      // end is past while its tail read waits. Nothing of that chunk has been issued yet.
      if (listed && head_rec[q].seq != head_list_rec.seq) begin
        part[15] = head_list_rec.ended && head_rec[q].seq == seq_t'(head_list_rec.seq + 1'b1) &&
            !head_started_r[q] && head_issued_r[q] == '0 && flight_slot == '0;
      end
      // slots on their way with the output slot the dispatcher holds are of its own chunk
      if (unit_claimed[q] && !rec.ended) begin
        for (int k = 0; k < STAGES; k++) begin
          if (stage[k].valid && stage[k].slot_valid && stage[k].out_slot == unit_out[q] &&
              (stage[k].stream != queue_t'(q) || stage[k].land != plan.land)) begin
            part[16] = 1'b0;
          end
        end
        if (pipe_in.valid && pipe_in.out_slot == unit_out[q] &&
            !(pipe_in.queue == queue_t'(q) && head_found[q] &&
              head_land[q] == LAND_USED_W'(plan.land))) begin
          part[16] = 1'b0;
        end
      end
      lemma_queue_part[q] = part;
      lemma_queue[q] = &part;
    end

    // where the release of each landing slot travels, 4 at the oldest stage, 0 for none
    for (int l = 0; l < LANDS; l++) begin
      free_at[l] = '0;
      if (pre_free_valid && pre_free_slot == land_t'(l)) free_at[l] = 3'd4;
      for (int k = 0; k < STAGES; k++) begin
        if (stage[k].valid && stage[k].free && stage[k].land == land_t'(l) &&
            free_at[l] == '0) begin
          free_at[l] = 3'(k + 1);
        end
      end
    end

    // chunk records, the chunk list links, the tag RAM, and landing releases on their way
    for (int l = 0; l < LANDS; l++) begin
      rec = land_r[l];
      frees = '0;
      for (int k = 0; k < STAGES; k++) begin
        if (stage[k].valid && stage[k].free && stage[k].land == land_t'(l)) frees++;
      end
      if (pre_free_valid && pre_free_slot == land_t'(l)) frees++;
      loaded_here = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (unit_loaded[q] && unit_plan[q].land == land_t'(l)) loaded_here = 1'b1;
      end
      head_list_rec = land_r[LAND_USED_W'(list_head[rec.queue])];
      tail_rec = land_r[LAND_USED_W'(list_tail[rec.queue])];
      lemma_land[l] = rec.in_use ? (frees <= count_t'(1) && !(loaded_here && frees != '0)) :
          (frees == '0 && !loaded_here);
      if (rec.in_use) begin
        lemma_land[l] = lemma_land[l] && 32'(rec.queue) < NUM_QUEUES &&
            32'(seq_t'(accept_seq_r[rec.queue] - rec.seq)) >= 1 &&
            32'(seq_t'(accept_seq_r[rec.queue] - rec.seq)) <= LANDS &&
            (rec.ended ? (32'(seq_t'(head_seq_r[rec.queue] - rec.seq)) >= 1 &&
                          32'(seq_t'(head_seq_r[rec.queue] - rec.seq)) <= LANDS) :
                         32'(seq_t'(rec.seq - head_seq_r[rec.queue])) < LANDS) &&
            (!rec.ended || rec.landed) &&
            tag_word[l] == chunk_tag_t'({job_t'(rec.seq), key_slot_t'(rec.seq)});
        // a chunk off the list, or ended, has its release on the way unless it is the list head
        if (free_at[l] == '0 && !(list_valid[rec.queue] && list_head[rec.queue] == land_t'(l)) &&
            (rec.ended || !(list_valid[rec.queue] &&
                            32'(seq_t'(rec.seq - head_list_rec.seq)) <=
                            32'(seq_t'(tail_rec.seq - head_list_rec.seq))))) begin
          lemma_land[l] = 1'b0;
        end
        // releases on their way leave in chunk order
        if (free_at[l] != '0) begin
          for (int j = 0; j < LANDS; j++) begin
            if (j != l && land_r[j].in_use && land_r[j].queue == rec.queue &&
                32'(seq_t'(rec.seq - land_r[j].seq)) < LANDS && free_at[j] <= free_at[l]) begin
              lemma_land[l] = 1'b0;
            end
          end
        end
        // every later chunk of the queue holds its landing slot too
        later = '0;
        for (int j = 0; j < LANDS; j++) begin
          if (land_r[j].in_use && land_r[j].queue == rec.queue &&
              seq_t'(land_r[j].seq - rec.seq) < seq_t'(accept_seq_r[rec.queue] - rec.seq)) begin
            later++;
          end
        end
        lemma_land[l] = lemma_land[l] &&
            later == count_t'(seq_t'(accept_seq_r[rec.queue] - rec.seq));
        for (int j = 0; j < LANDS; j++) begin
          if (j != l && land_r[j].in_use && land_r[j].queue == rec.queue &&
              land_r[j].seq == rec.seq) begin
            lemma_land[l] = 1'b0;
          end
        end
        if (list_valid[rec.queue] &&
            32'(seq_t'(rec.seq - head_list_rec.seq)) <= 32'(seq_t'(tail_rec.seq - head_list_rec.seq))) begin
          lemma_land[l] = lemma_land[l] && info_matches(list_info[l], rec) &&
              (!rec.ended || rec.seq == head_list_rec.seq) &&
              list_landed[l] == rec.landed &&
              (!rec.landed || list_status[l] == land_status_of(rec)) &&
              (rec.seq == tail_rec.seq || (32'(list_next[l]) < LANDS &&
                                           land_r[LAND_USED_W'(list_next[l])].in_use &&
                                           land_r[LAND_USED_W'(list_next[l])].queue == rec.queue &&
                                           land_r[LAND_USED_W'(list_next[l])].seq ==
                                           seq_t'(rec.seq + 1'b1)));
        end else if (!rec.ended) begin
          // off the list and not ended: the pipe-input head, its end in flight
          lemma_land[l] = lemma_land[l] && head_found[rec.queue] &&
              head_land[rec.queue] == LAND_USED_W'(l);
        end
      end
    end
  end

  // Issues on their way belong to a queue of the harness, follow no end of their chunk, and
  // number their data blocks on from the blocks of the head already at the pipe input.
  always_comb begin
    count_t older_data;
    logic   older_last;
    logic   older_out;
    queue_index_t q;
    for (int k = 0; k < STAGES; k++) begin
      q = queue_index_t'(stage[k].stream);
      older_data = '0;
      older_last = 1'b0;
      older_out = 1'b1;
      if (pipe_in.valid && pipe_in.queue == stage[k].stream) begin
        if (pipe_in.kind == KIND_DATA && !pipe_in.discard) older_data++;
        if (pipe_in.chunk_last) older_last = 1'b1;
        if (pipe_in.out_slot != stage[k].out_slot) older_out = 1'b0;
      end
      if (pipe_in.valid && pipe_in.queue != stage[k].stream &&
          pipe_in.out_slot == stage[k].out_slot) begin
        older_out = 1'b0;
      end
      for (int j = k + 1; j < STAGES; j++) begin
        if (stage[j].valid && stage[j].stream == stage[k].stream && stage[j].slot_valid) begin
          if (is_data(stage[j])) older_data++;
          if (stage[j].chunk_last) older_last = 1'b1;
          if (stage[j].out_slot != stage[k].out_slot) older_out = 1'b0;
        end
        // other queues' slots on their way use other output slots
        if (stage[j].valid && stage[j].stream != stage[k].stream && stage[j].slot_valid &&
            stage[j].out_slot == stage[k].out_slot) begin
          older_out = 1'b0;
        end
      end
      lemma_stage[k] = !stage[k].valid || 32'(stage[k].stream) < NUM_QUEUES;
      // a landing release follows the end of its chunk or travels with it
      if (stage[k].valid && stage[k].free) begin
        lemma_stage[k] = lemma_stage[k] && 32'(stage[k].land) < LANDS &&
            land_r[LAND_USED_W'(stage[k].land)].in_use &&
            land_r[LAND_USED_W'(stage[k].land)].queue == q &&
            (land_r[LAND_USED_W'(stage[k].land)].ended ||
             (head_found[q] && head_land[q] == LAND_USED_W'(stage[k].land) &&
              (older_last || (stage[k].slot_valid && stage[k].chunk_last))));
      end
      if (stage[k].valid && stage[k].slot_valid) begin
        lemma_stage[k] = lemma_stage[k] && !older_last && older_out &&
            32'(stage[k].land) < LANDS && land_r[LAND_USED_W'(stage[k].land)].in_use &&
            stage[k].entry == land_r[LAND_USED_W'(stage[k].land)].entry &&
            stage[k].discard == head_skip[q] && (is_data(stage[k]) || stage[k].chunk_last) &&
            (stage[k].mode inside {MODE_ECB, MODE_CBC, MODE_CTR, mode_e'(4'd15)}) &&
            stage[k].kind inside {KIND_DATA, KIND_MARK};
        // the tag read for the data stage
        if (k == STAGES - 1) begin
          lemma_stage[k] = lemma_stage[k] && pre_tag == chunk_tag_t'({
              job_t'(land_r[LAND_USED_W'(stage[k].land)].seq),
              key_slot_t'(land_r[LAND_USED_W'(stage[k].land)].seq)});
        end
        if (is_data(stage[k])) begin
          lemma_stage[k] = lemma_stage[k] &&
              COUNT_W'(stage[k].out_block) == head_issued_r[q] + older_data;
        end
      end
    end
  end

  // writes and hand-overs after the pipe name real output slots,
  // and a list pop is the release issue in the first stage
  assign lemma_post = (!post_wr_valid || 32'(post_wr_slot) < OUTS) &&
      (!post_done_stage_valid || 32'(post_done_stage_slot) < OUTS) &&
      (!post_done_valid || 32'(post_done_slot) < OUTS) &&
      (list_pop_valid == (stage[0].valid && stage[0].free)) &&
      (!list_pop_valid || (stage[0].stream == queue_t'(list_pop_stream) &&
                           stage[0].land == list_head[list_pop_stream]));

  // chunk records and stream modes hold only what the accept side offers
  logic lemma_mode;

  always_comb begin
    lemma_mode = 1'b1;
    for (int l = 0; l < LANDS; l++) begin
      if (land_r[l].in_use && (!(land_r[l].mode inside {MODE_ECB, MODE_CBC, MODE_CTR, mode_e'(4'd15)}) ||
                               (land_r[l].len == '0 && !land_r[l].landed) ||
                               (land_r[l].error && !land_r[l].landed))) begin
        lemma_mode = 1'b0;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!(stream_mode_r[q] inside {MODE_ECB, MODE_CBC, MODE_CTR, mode_e'(4'd15)})) begin
        lemma_mode = 1'b0;
      end
    end
    if (pipe_in.valid && (!(pipe_in.mode inside {MODE_ECB, MODE_CBC, MODE_CTR, mode_e'(4'd15)}) ||
                          !(pipe_in.kind inside {KIND_DATA, KIND_MARK}))) begin
      lemma_mode = 1'b0;
    end
  end

  // A claim request a cycle old is for a head chunk that has landed. A skipped chunk leaves with
  // its first issue, so a head past its first issue is not bad.
  logic [NUM_QUEUES-1:0] unit_claim_req;
  logic                  lemma_claim;

  assign unit_claim_req = u_mode.u_dispatch.claim_req_r;

  always_comb begin
    lemma_claim = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (unit_claim_req[q] && unit_loaded[q] && !unit_claimed[q] &&
          !(list_head_landed[q] && land_r[LAND_USED_W'(unit_plan[q].land)].landed)) begin
        lemma_claim = 1'b0;
      end
      if (unit_loaded[q] && unit_index[q] != '0 && unit_bad[q]) lemma_claim = 1'b0;
      // slots of the dispatcher's own chunk on their way carry the output slot it holds
      if (unit_loaded[q] && unit_claimed[q]) begin
        for (int k = 0; k < STAGES; k++) begin
          if (in_flight(stage[k], q) && stage[k].slot_valid && stage[k].land == unit_plan[q].land &&
              stage[k].out_slot != unit_out[q]) begin
            lemma_claim = 1'b0;
          end
        end
        if (pipe_in.valid && pipe_in.queue == queue_t'(q) && head_found[q] &&
            head_land[q] == LAND_USED_W'(unit_plan[q].land) && pipe_in.out_slot != unit_out[q]) begin
          lemma_claim = 1'b0;
        end
      end
    end
  end

  // While the end of the pipe-input head is on its way, the chunk after it is loaded no sooner
  // than the end's second stage, asks for an output slot from the third and holds one only once
  // the end is at the pipe input.
  logic [NUM_QUEUES-1:0] lemma_ahead;

  always_comb begin
    logic [2:0] end_at;
    land_rec_t  rec;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      end_at = 3'd4;
      if (pipe_in.valid && pipe_in.queue == queue_t'(q) && pipe_in.chunk_last) end_at = 3'd3;
      for (int k = 0; k < STAGES; k++) begin
        if (in_flight(stage[k], q) && stage[k].slot_valid && stage[k].chunk_last) end_at = 3'(k);
      end
      rec = land_r[LAND_USED_W'(unit_plan[q].land)];
      lemma_ahead[q] = 1'b1;
      if (unit_loaded[q] && !rec.ended && rec.seq == seq_t'(head_seq_r[q] + 1'b1)) begin
        lemma_ahead[q] = end_at >= 3'd1 &&
            (!unit_claim_req[q] || unit_claimed[q] || end_at >= 3'd2) &&
            (!unit_claimed[q] || end_at >= 3'd3);
      end
    end
  end

  // The tweak front end and engines stay idle and the dispatcher keeps no refusal, discard or
  // tweak state, because the harness offers no XTS chunk, refuses no entry and discards nothing.
  logic lemma_idle;

  assign lemma_idle = u_mode.u_tweak.front_r == '0 &&
      u_mode.u_tweak.engine_busy == '0 && !u_mode.u_dispatch.tw_req_valid_r &&
      u_mode.u_dispatch.tw_pend_r == '0 && u_mode.u_dispatch.tw_fail_r == '0 &&
      u_mode.u_dispatch.tw_none_r == '0 && u_mode.u_dispatch.entry_refused_r == '0 &&
      u_mode.u_dispatch.discard_r == '0;

  // Block counts stay within one chunk's blocks, so no sum of them wraps.
  localparam int unsigned MAX_BLOCKS = (2 ** LEN_W + 14) / 16 + 1;

  logic lemma_count;

  always_comb begin
    lemma_count = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (32'(head_issued_r[q]) > MAX_BLOCKS) lemma_count = 1'b0;
    end
    for (int o = 0; o < OUTS; o++) begin
      if (out_r[o].claimed && out_r[o].bound &&
          (32'(out_r[o].expected) > MAX_BLOCKS || out_r[o].written > out_r[o].expected ||
           out_in_pipe[o] > out_r[o].expected)) begin
        lemma_count = 1'b0;
      end
    end
  end

  // the unit's exit register holds the slot leaving the modeled pipe
  logic lemma_exit;

  assign lemma_exit = unit_exit.valid == pipe_exit.valid && (!pipe_exit.valid || unit_exit == pipe_exit);

  // output slots and the slots in the pipe
  always_comb begin
    count_t ahead_slot;
    count_t ahead_queue;
    logic   held;
    logic   flight;
    logic   last_in_pipe;
    logic   any_in_pipe;
    logic   pending_write;
    logic   pending_done;

    for (int o = 0; o < OUTS; o++) begin
      held = 1'b0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (unit_claimed[q] && !land_r[LAND_USED_W'(unit_plan[q].land)].ended &&
            out_index(unit_out[q]) == OUT_USED_W'(o) && 32'(unit_out[q]) < OUTS) begin
          held = 1'b1;
        end
      end
      flight = 1'b0;
      for (int k = 0; k < STAGES; k++) begin
        if (stage[k].valid && stage[k].slot_valid && stage[k].out_slot == out_t'(o)) flight = 1'b1;
      end
      if (pipe_in.valid && pipe_in.out_slot == out_t'(o)) flight = 1'b1;
      last_in_pipe = 1'b0;
      any_in_pipe = 1'b0;
      for (int k = 0; k < PIPE_STAGES; k++) begin
        if (pipe_valid_r[k] && pipe_tags_r[k].out_slot == out_t'(o)) begin
          any_in_pipe = 1'b1;
          if (pipe_tags_r[k].chunk_last) last_in_pipe = 1'b1;
        end
      end
      pending_write = post_wr_valid && post_wr_slot == out_t'(o);
      pending_done = (post_done_stage_valid && post_done_stage_slot == out_t'(o)) ||
          (post_done_valid && post_done_slot == out_t'(o));
      out_view[o] = {held, flight, any_in_pipe, last_in_pipe, pending_write, pending_done};

      lemma_out[o] = 1'b1;
      if (!out_r[o].claimed) begin
        lemma_out[o] = !out_r[o].bound && !held && !flight && !any_in_pipe && !pending_write &&
            !pending_done;
      end else if (!out_r[o].bound) begin
        lemma_out[o] = (held || flight) && !any_in_pipe && !pending_write && !pending_done;
      end else if (!out_r[o].ended) begin
        lemma_out[o] = 32'(out_r[o].queue) < NUM_QUEUES && !pending_done &&
            (last_in_pipe != (head_started_r[out_r[o].queue] &&
                              head_out_r[out_r[o].queue] == OUT_USED_W'(o)));
        if (last_in_pipe) begin
          lemma_out[o] = lemma_out[o] && out_r[o].written + count_t'(pending_write) +
              out_in_pipe[o] == out_r[o].expected;
        end else begin
          lemma_out[o] = lemma_out[o] && out_r[o].written + count_t'(pending_write) +
              out_in_pipe[o] == head_issued_r[out_r[o].queue] &&
              out_r[o].base + head_issued_r[out_r[o].queue] == issued_r[out_r[o].queue] &&
              out_r[o].expected == head_expected[out_r[o].queue];
        end
      end else begin
        lemma_out[o] = !held && !flight && !any_in_pipe && pending_done &&
            out_r[o].written + count_t'(pending_write) == out_r[o].expected;
        // the hand-over leaves one cycle after the last write, with the slot's queue
        if (post_done_stage_valid && post_done_stage_slot == out_t'(o)) begin
          lemma_out[o] = lemma_out[o] && !(post_done_valid && post_done_slot == out_t'(o)) &&
              post_done_stage_queue == queue_t'(out_r[o].queue);
        end
        if (post_done_valid && post_done_slot == out_t'(o)) begin
          lemma_out[o] = lemma_out[o] && !pending_write &&
              post_done_queue == queue_t'(out_r[o].queue);
        end
      end
    end

    for (int k = 0; k < PIPE_STAGES; k++) begin
      lemma_pipe[k] = 1'b1;
      if (pipe_valid_r[k]) begin
        ahead_slot = '0;
        ahead_queue = '0;
        for (int j = k + 1; j < PIPE_STAGES; j++) begin
          if (pipe_valid_r[j] && pipe_tags_r[j].kind == KIND_DATA && !pipe_tags_r[j].discard) begin
            if (pipe_tags_r[j].out_slot == pipe_tags_r[k].out_slot) ahead_slot++;
            if (pipe_tags_r[j].queue == pipe_tags_r[k].queue) ahead_queue++;
          end
        end
        if (post_wr_valid && post_wr_slot == pipe_tags_r[k].out_slot) ahead_slot++;
        if (post_wr_valid && out_r[out_index(post_wr_slot)].queue ==
            queue_index_t'(pipe_tags_r[k].queue)) begin
          ahead_queue++;
        end
        lemma_pipe[k] = 32'(pipe_tags_r[k].queue) < NUM_QUEUES &&
            32'(pipe_tags_r[k].out_slot) < OUTS && out_r[out_index(pipe_tags_r[k].out_slot)].bound &&
            !out_r[out_index(pipe_tags_r[k].out_slot)].ended &&
            out_r[out_index(pipe_tags_r[k].out_slot)].queue ==
            queue_index_t'(pipe_tags_r[k].queue) &&
            (pipe_tags_r[k].kind == KIND_DATA && !pipe_tags_r[k].discard ||
             pipe_tags_r[k].chunk_last) &&
            (pipe_tags_r[k].mode inside {MODE_ECB, MODE_CBC, MODE_CTR, mode_e'(4'd15)}) &&
            pipe_tags_r[k].kind inside {KIND_DATA, KIND_MARK};
        if (pipe_tags_r[k].kind == KIND_DATA && !pipe_tags_r[k].discard) begin
          lemma_pipe[k] = lemma_pipe[k] &&
              COUNT_W'(pipe_tags_r[k].out_block) ==
              out_r[out_index(pipe_tags_r[k].out_slot)].written + ahead_slot &&
              COUNT_W'(pipe_tags_r[k].out_block) <
              out_r[out_index(pipe_tags_r[k].out_slot)].expected &&
              out_r[out_index(pipe_tags_r[k].out_slot)].base + COUNT_W'(pipe_tags_r[k].out_block) ==
              written_r[queue_index_t'(pipe_tags_r[k].queue)] + ahead_queue;
        end
        if (pipe_tags_r[k].chunk_last) begin
          lemma_pipe[k] = lemma_pipe[k] &&
              out_r[out_index(pipe_tags_r[k].out_slot)].written + ahead_slot +
              count_t'(pipe_tags_r[k].kind == KIND_DATA && !pipe_tags_r[k].discard) ==
              out_r[out_index(pipe_tags_r[k].out_slot)].expected;
          for (int j = 0; j < k; j++) begin
            if (pipe_valid_r[j] && pipe_tags_r[j].out_slot == pipe_tags_r[k].out_slot) begin
              lemma_pipe[k] = 1'b0;
            end
          end
        end
      end
    end
  end

  // whole jobs handed over per queue, for the depth of the bounded proof
  logic [1:0] jobs_done_r[NUM_QUEUES];
  logic       two_jobs;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!i_rst_n) begin
        jobs_done_r[q] <= '0;
      end else if (out_done_valid && out_done.last && out_done.queue == queue_t'(q) &&
                   jobs_done_r[q] != 2'd3) begin
        jobs_done_r[q] <= jobs_done_r[q] + 1'b1;
      end
    end
  end

  always_comb begin
    two_jobs = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (jobs_done_r[q] < 2'd2) two_jobs = 1'b0;
    end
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
      a_pipe_order : assert (!pipe_in.valid || pipe_ok);
      a_write_order : assert (!out_wr_valid || write_ok);
      a_done_once : assert (!out_done_valid || done_ok);
      a_unpin_at_end : assert (unpin_ok);
      a_land_free_after_end : assert (!land_free_valid || land_free_ok);
      a_lemma_queue : assert (lemma_queue == '1);
      a_lemma_land : assert (lemma_land == '1);
      a_lemma_out : assert (lemma_out == '1);
      a_lemma_pipe : assert (lemma_pipe == '1);
      a_lemma_stage : assert (lemma_stage == '1);
      a_lemma_post : assert (lemma_post);
      a_lemma_exit : assert (lemma_exit);
      a_lemma_mode : assert (lemma_mode);
      a_lemma_claim : assert (lemma_claim);
      a_lemma_ahead : assert (lemma_ahead == '1);
      a_lemma_idle : assert (lemma_idle);
      a_lemma_count : assert (lemma_count);
      c_two_jobs : cover (two_jobs);
    end
  end
`else
  a_pipe_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_in.valid |-> pipe_ok);
  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_wr_valid |-> write_ok);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_done_valid |-> done_ok);
  a_unpin_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpin_ok);
  a_land_free_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_free_valid |-> land_free_ok);
  a_lemma_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_queue == '1)
  else $error("queue lemma parts %p", lemma_queue_part);
  a_lemma_land :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_land == '1)
  else $error("land lemma %b", lemma_land);
  a_lemma_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_out == '1)
  else $error("output slot lemma %b, records %p, held flight in_pipe last write done %p",
              lemma_out, out_r, out_view);
  a_lemma_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_pipe == '1)
  else $error("pipe lemma %b", lemma_pipe);
  a_lemma_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_stage == '1)
  else $error("stage lemma %b", lemma_stage);
  a_lemma_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_post);
  a_lemma_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_exit);
  a_lemma_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_mode);
  a_lemma_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_claim);
  a_lemma_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_ahead == '1);
  a_lemma_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_idle);
  a_lemma_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_count);
  c_two_jobs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) two_jobs);
`endif

endmodule
