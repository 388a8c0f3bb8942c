module tb_vb_mode;
  import vb_pkg::*;

  localparam int unsigned NUM_QUEUES = 64;
  localparam int unsigned PIPE_INDEX = 0;
  localparam int unsigned CACHE_ENTRIES = 16;
  localparam int unsigned SLOT_BYTES = 256;
  // inputs are driven one cycle after the sample, so the delay line is one short
  localparam int unsigned PIPE_DEPTH = SM4_PIPE_LATENCY - 1;
  localparam longint HANG_CYCLES = 20000;
  localparam longint DRAIN_CYCLES = 60;
  // a queue discard stops data slots of the queue within this many cycles
  localparam longint DISCARD_CYCLES = 8;
  localparam int unsigned MODE_CTR_ID = 2;
  localparam int unsigned MODE_GCM_ID = 3;
  localparam int unsigned MODE_XTS_ID = 4;
  localparam int unsigned TWEAK_KEY_READY_RATE = 70;

  typedef logic [ENTRY_W+1+BLOCK_W-1:0] pipe_key_t;

  // job and chunk records from the vector file
  typedef class chunk_c;

  class job_c;
    chunk_c chunks[$];
    int queue;
    int id;
    int mode;
    int decrypt;
    int entry;
    int key_slot;
    block_t iv;
    int length;
    int chunk_count;
    int aad_len;
    int tag_len;
    int du_size;
    int tenant;
    bit discarded;
    bit express;
  endclass

  class chunk_c;
    job_c job;
    int index;
    bit first;
    bit last;
    int offset;
    int len;
    int section;
    bit section_last;
    int land_status;
    bit dropped;
    int exp_bytes;
    int exp_status;
    // 2: discard, or for a chunk of a refused job without output an end with OK
    int exp_discard;
    byte unsigned in_data[];
    byte unsigned out_data[];
    // progress
    int land;
    bit landed;
    bit freed;
    bit done;
    bit saw_discard;
    bit pipe_ended;
    bit unpinned;
    bit out_discard;
    int pipe_blocks;
    int out_slot;
    longint granted_at;
    bit read_map[];
  endclass

  class stream_c;
    int queue;
    int tenant;
    job_c jobs[$];
    int job_index;
    int chunk_index;
    chunk_c granted[$];
    int pipe_pos;
  endclass

  // clock, reset and DUT ports
  logic                                            clk;
  logic                                            rst_n = 1'b0;
  logic        [  NUM_TENANTS-1:0][CAP_PIPE_W-1:0] tenant_cap_pipe_slots;
  logic        [   NUM_QUEUES-1:0]                 queue_discard = '0;
  logic        [  NUM_TENANTS-1:0]                 tenant_busy;
  logic                                            chunk_valid = 1'b0;
  chunk_t                                          chunk = '0;
  job_params_t                                     chunk_params = '0;
  logic                                            land_valid = 1'b0;
  land_t                                           land_slot = '0;
  status_e                                         land_status = ST_OK;
  logic                                            land_rd_valid;
  land_t                                           land_rd_slot;
  logic        [              7:0]                 land_rd_offset;
  block_t                                          land_rd_data = '0;
  logic                                            land_free_valid;
  land_t                                           land_free_slot;
  tenant_t                                         land_free_tenant;
  logic                                            out_avail = 1'b0;
  logic                                            out_unreserved = 1'b0;
  out_t                                            out_slot = '0;
  logic                                            out_claim;
  logic                                            out_wr_valid;
  out_t                                            out_wr_slot;
  logic        [  OUT_BLOCK_W-1:0]                 out_wr_block;
  block_t                                          out_wr_data;
  logic                                            out_done_valid;
  out_done_t                                       out_done;
  logic        [CACHE_ENTRIES-1:0]                 entry_ready = '0;
  logic                                            unpin_valid;
  entry_t                                          unpin_entry;
  entry_t                                          h_rd_entry;
  block_t                                          h = '0;
  slot_t                                           pipe_in_slot;
  block_t                                          pipe_in_block;
  block_t                                          pipe_in_side;
  slot_t                                           pipe_out_slot = '0;
  block_t                                          pipe_out_block = '0;
  block_t                                          pipe_out_side = '0;
  logic                                            tk_rd_valid;
  logic                                            tk_rd_ready = 1'b0;
  key_slot_t                                       tk_rd_slot;
  tenant_t                                         tk_rd_tenant;
  logic                                            tk_rd_data_valid = 1'b0;
  block_t                                          tk_rd_data = '0;
  logic                                            tk_rd_error = 1'b0;
  tk_count_t                                       tk_pending;
  logic                                            tk_answer;
  logic        [CACHE_ENTRIES-1:0]                 entry_refused = '0;

  vb_mode #(
      .NUM_QUEUES   (NUM_QUEUES),
      .PIPE_INDEX   (PIPE_INDEX),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_tenant_cap_pipe_slots(tenant_cap_pipe_slots),
      .i_queue_discard        (queue_discard),
      .i_inline_discard       (1'b0),
      .i_chunk_inline         (1'b0),
      .i_chunk_out            ('0),
      .o_tenant_busy          (tenant_busy),
      .i_chunk_valid          (chunk_valid),
      .i_chunk                (chunk),
      .i_chunk_params         (chunk_params),
      .i_land_valid           (land_valid),
      .i_land_slot            (land_slot),
      .i_land_status          (land_status),
      .o_land_rd_valid        (land_rd_valid),
      .o_land_rd_slot         (land_rd_slot),
      .o_land_rd_offset       (land_rd_offset),
      .i_land_rd_data         (land_rd_data),
      .o_land_free_valid      (land_free_valid),
      .o_land_free_slot       (land_free_slot),
      .o_land_free_tenant     (land_free_tenant),
      .i_out_avail            (out_avail),
      .i_out_unreserved       (out_unreserved),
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
      .i_entry_ready          (entry_ready),
      .i_entry_refused        (entry_refused),
      .o_unpin_valid          (unpin_valid),
      .o_unpin_entry          (unpin_entry),
      .o_h_rd_entry           (h_rd_entry),
      .i_h                    (h),
      .o_pipe_slot            (pipe_in_slot),
      .o_pipe_block           (pipe_in_block),
      .o_pipe_side            (pipe_in_side),
      .i_pipe_slot            (pipe_out_slot),
      .i_pipe_block           (pipe_out_block),
      .i_pipe_side            (pipe_out_side),
      .o_tk_rd_valid          (tk_rd_valid),
      .i_tk_rd_ready          (tk_rd_ready),
      .o_tk_rd_slot           (tk_rd_slot),
      .o_tk_rd_tenant         (tk_rd_tenant),
      .i_tk_rd_data_valid     (tk_rd_data_valid),
      .i_tk_rd_data           (tk_rd_data),
      .i_tk_rd_error          (tk_rd_error),
      .o_tk_pending           (tk_pending),
      .o_tk_answer            (tk_answer)
  );

  // test configuration
  int           cfg_grant_rate = 60;
  int           cfg_land_min = 4;
  int           cfg_land_max = 100;
  int           cfg_out_avail_rate = 100;
  int           cfg_out_return_max = 20;
  int           cfg_land_return_max = 10;
  int           cfg_entry_fill_max = 0;
  int           cfg_entry_refill_rate = 0;
  int           cfg_other_pipe_rate = 0;
  int           cfg_zero_land_pulse = 50;
  int           cfg_min_occupancy = 0;
  int           cfg_measure_occupancy = 0;
  int           cfg_max_ahead = 0;
  int           cfg_xts_steal_all = 0;
  int           cfg_refused_entry = -1;
  int           cfg_express_rate = 0;
  longint       cfg_refused_at = 0;
  int           caps                      [  NUM_TENANTS];
  longint       discard_since             [   NUM_QUEUES];
  longint       discard_start             [            $];
  longint       discard_cycles            [            $];
  int           discard_queue             [            $];
  longint       reset_start               [            $];
  int           reset_cycles              [            $];

  block_t       pipe_table                [   pipe_key_t];
  block_t       hash_keys                 [CACHE_ENTRIES];
  block_t       tweak_keys                [int];
  int           xts_slot_open             [int];
  int           xts_tenant_open           [int];
  bit           tweak_refused_slots       [int];
  bit           tweak_key_stage;
  block_t       tweak_key_staged;
  bit           tweak_key_refused;
  int           tweak_key_reads;
  int           tweak_key_refusals;
  int           tweak_answers;
  int           refused_entry_chunks;
  int           steal_slots;
  int           steal_lengths             [            2] [    BLOCK_BYTES];
  stream_c      streams                   [   NUM_QUEUES];
  int           active_queues             [            $];

  // models
  byte unsigned land_buffer               [   LAND_SLOTS] [     SLOT_BYTES];
  chunk_c       land_owner                [   LAND_SLOTS];
  int           land_free_list            [            $];
  int           land_return_slot          [            $];
  longint       land_return_at            [            $];
  chunk_c       landing_chunk             [            $];
  longint       landing_at                [            $];
  block_t       read_stage;
  block_t       out_buffer                [    OUT_SLOTS] [OUT_SLOT_BLOCKS];
  int           out_writes                [    OUT_SLOTS] [OUT_SLOT_BLOCKS];
  bit           out_held                  [    OUT_SLOTS];
  int           out_free_list             [            $];
  int           out_return_slot           [            $];
  longint       out_return_at             [            $];
  slot_t        pipe_slots                [   PIPE_DEPTH];
  block_t       pipe_blocks               [   PIPE_DEPTH];
  block_t       pipe_sides                [   PIPE_DEPTH];
  int           pipe_pointer;
  chunk_c       pipe_records              [   PIPE_DEPTH];
  int           expected_unpins           [            $];
  chunk_c       unpin_records             [            $];
  int           pins                      [CACHE_ENTRIES];
  longint       entry_ready_at            [CACHE_ENTRIES];

  // bookkeeping
  longint       cycle;
  longint       hang_limit;
  longint       drain_limit;
  longint       last_progress;
  int           errors;
  int           reset_left;
  int           chunks_granted;
  int           chunks_done;
  int           chunks_checked;
  int           chunks_discarded;
  int           chunks_queue_discarded;
  int           blocks_checked;
  int           bytes_checked;
  int           pipe_data_slots;
  int           pipe_marks;
  int           land_reads;
  int           other_pipe_chunks;
  int           resets_done;
  int           cap_peak                  [  NUM_TENANTS];
  longint       occupancy_start;
  longint       occupancy_end;
  int           occupancy_slots;
  bit           finished;
  bit           land_driven;
  int           previous_read_queue       [            2];
  int           reads_back_to_back;
  int           gcm_tags_checked;
  int           gcm_passes_checked;
  int           gcm_fails_checked;
  int           express_done;
  int           reserve_cycles;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // vector file
  function automatic void parse_bytes(input string text, ref byte unsigned data[]);
    if (text == "-") begin
      data = new[0];
      return;
    end
    data = new[text.len() / 2];
    for (int i = 0; i < data.size(); i++) begin
      data[i] = 8'(text.substr(2 * i, 2 * i + 1).atohex());
    end
  endfunction

  task automatic read_vectors(input string path);
    int fd;
    string word;
    string name;
    string text;
    int value;
    int a;
    int b;
    int c;
    longint start;
    longint length;
    stream_c stream;
    job_c job;
    chunk_c record;
    logic [BLOCK_W-1:0] in_block;
    logic [BLOCK_W-1:0] out_block;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open vector file %s", path);
    end
    forever begin
      if ($fscanf(fd, "%s", word) != 1) begin
        $fatal(1, "vector file %s ends without its end line", path);
      end
      if (word == "end") break;
      case (word)
        "cfg": begin
          void'($fscanf(fd, "%s %d", name, value));
          case (name)
            "grant_rate": cfg_grant_rate = value;
            "land_min": cfg_land_min = value;
            "land_max": cfg_land_max = value;
            "out_avail_rate": cfg_out_avail_rate = value;
            "out_return_max": cfg_out_return_max = value;
            "land_return_max": cfg_land_return_max = value;
            "entry_fill_max": cfg_entry_fill_max = value;
            "entry_refill_rate": cfg_entry_refill_rate = value;
            "other_pipe_rate": cfg_other_pipe_rate = value;
            "zero_land_pulse": cfg_zero_land_pulse = value;
            "min_occupancy": cfg_min_occupancy = value;
            "measure_occupancy": cfg_measure_occupancy = value;
            "max_ahead": cfg_max_ahead = value;
            "xts_steal_all": cfg_xts_steal_all = value;
            "express_rate": cfg_express_rate = value;
            "streams": ;
            default: $fatal(1, "unknown setting %s", name);
          endcase
        end
        "cap": begin
          void'($fscanf(fd, "%d %d", a, b));
          caps[a] = b;
        end
        "discard": begin
          void'($fscanf(fd, "%d %d %d", start, length, c));
          discard_start.push_back(start);
          discard_cycles.push_back(length);
          discard_queue.push_back(c);
        end
        "reset": begin
          void'($fscanf(fd, "%d %d", start, b));
          reset_start.push_back(start);
          reset_cycles.push_back(b);
        end
        "hkey": begin
          void'($fscanf(fd, "%d %h", a, in_block));
          hash_keys[a] = in_block;
        end
        "tkey": begin
          void'($fscanf(fd, "%d %h", a, in_block));
          tweak_keys[a] = in_block;
        end
        "tkey_refused": begin
          void'($fscanf(fd, "%d", a));
          tweak_refused_slots[a] = 1'b1;
        end
        "entry_refused": begin
          void'($fscanf(fd, "%d %d", a, start));
          cfg_refused_entry = a;
          cfg_refused_at = start;
        end
        "pipe": begin
          void'($fscanf(fd, "%d %d %h %h", a, b, in_block, out_block));
          pipe_table[{entry_t'(a), 1'(b), in_block}] = out_block;
        end
        "stream": begin
          void'($fscanf(fd, "%d %d %d", a, b, c));
          stream = new;
          stream.queue = a;
          stream.tenant = b;
          streams[a] = stream;
          active_queues.push_back(a);
        end
        "job": begin
          job = new;
          void'($fscanf(
              fd,
              "%d %d %d %d %d %d %h %d %d %d %d %d",
              job.queue,
              job.id,
              job.mode,
              job.decrypt,
              job.entry,
              job.key_slot,
              job.iv,
              job.length,
              job.chunk_count,
              job.aad_len,
              job.tag_len,
              job.du_size
          ));
          job.tenant = streams[job.queue].tenant;
          streams[job.queue].jobs.push_back(job);
        end
        "chunk": begin
          record = new;
          record.job = job;
          void'($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d",
              record.offset,
              record.len,
              record.section,
              record.land_status,
              record.dropped,
              record.exp_bytes,
              record.exp_status,
              record.exp_discard,
              record.section_last
          ));
          void'($fscanf(fd, "%s %s", word, text));
          parse_bytes(text, record.in_data);
          void'($fscanf(fd, "%s %s", word, text));
          parse_bytes(text, record.out_data);
          record.index = job.chunks.size();
          record.first = record.index == 0;
          record.last  = record.index == job.chunk_count - 1;
          if (record.in_data.size() != record.len || record.out_data.size() != record.exp_bytes) begin
            $fatal(1, "vector file: chunk sizes disagree");
          end
          job.chunks.push_back(record);
        end
        default: $fatal(1, "vector file: unknown record %s", word);
      endcase
    end
    $fclose(fd);
  endtask

  // stimulus helpers
  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < 32'(percent);
  endfunction

  function automatic chunk_c next_chunk(input stream_c stream);
    while (stream.job_index < stream.jobs.size()) begin
      if (stream.chunk_index < stream.jobs[stream.job_index].chunks.size() &&
          !stream.jobs[stream.job_index].chunks[stream.chunk_index].dropped) begin
        return stream.jobs[stream.job_index].chunks[stream.chunk_index];
      end
      stream.job_index++;
      stream.chunk_index = 0;
    end
    return null;
  endfunction

  function automatic bit work_left();
    foreach (active_queues[i]) begin
      if (next_chunk(
              streams[active_queues[i]]
          ) != null || streams[active_queues[i]].granted.size() != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int streams_with_work();
    int count = 0;
    foreach (active_queues[i]) begin
      if (next_chunk(
              streams[active_queues[i]]
          ) != null || streams[active_queues[i]].granted.size() != 0) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic block_t random_block();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // checks on the slots entering the pipe
  function automatic chunk_c check_pipe_input();
    stream_c stream;
    chunk_c record;
    pipe_key_t key;
    int occupancy;
    int expected_decrypt;

    if (!pipe_in_slot.valid) return null;
    if (pipe_in_slot.kind == KIND_DATA) pipe_data_slots++;
    else pipe_marks++;
    if (occupancy_start >= 0 && occupancy_end < 0 && pipe_in_slot.kind == KIND_DATA) begin
      occupancy_slots++;
    end

    stream = streams[pipe_in_slot.queue];
    if (stream == null || stream.pipe_pos >= stream.granted.size()) begin
      fail($sformatf("pipe slot of queue %0d without an open chunk", pipe_in_slot.queue));
      return null;
    end
    record = stream.granted[stream.pipe_pos];
    // ctr and gcm run the forward cipher in both directions
    expected_decrypt = (record.job.mode inside {MODE_CTR_ID, MODE_GCM_ID}) ? 0 : record.job.decrypt;
    if (pipe_in_slot.job != job_t'(record.job.id) ||
        pipe_in_slot.tenant != tenant_t'(record.job.tenant) ||
        pipe_in_slot.key_slot != key_slot_t'(record.job.key_slot) ||
        pipe_in_slot.entry != entry_t'(record.job.entry) ||
        pipe_in_slot.stream != stream_t'(pipe_in_slot.queue)) begin
      fail($sformatf("pipe slot tags of queue %0d do not match its chunk", pipe_in_slot.queue));
    end
    if (pipe_in_slot.mode != mode_e'(record.job.mode) ||
        32'(pipe_in_slot.decrypt) != expected_decrypt) begin
      fail($sformatf("pipe slot mode of queue %0d is wrong", pipe_in_slot.queue));
    end
    if (!out_held[pipe_in_slot.out_slot]) begin
      fail($sformatf("pipe slot names output slot %0d, which is not claimed", pipe_in_slot.out_slot
           ));
    end
    if (record.out_slot < 0) record.out_slot = int'(pipe_in_slot.out_slot);
    else if (record.out_slot != int'(pipe_in_slot.out_slot)) begin
      fail("a chunk's slots name different output slots");
    end

    // An xts data slot without bytes is the stolen block: it writes nothing and
    // the final partial block takes its output index.
    if (pipe_in_slot.kind == KIND_DATA || pipe_in_slot.kind == KIND_STEAL) begin
      if (int'(pipe_in_slot.out_block) != record.pipe_blocks) begin
        fail($sformatf(
             "queue %0d block index %0d, expected %0d",
             pipe_in_slot.queue,
             pipe_in_slot.out_block,
             record.pipe_blocks
             ));
      end
      if (pipe_in_slot.bytes != 0) record.pipe_blocks++;
      else if (record.job.mode != MODE_XTS_ID || pipe_in_slot.kind != KIND_DATA)
        fail("a slot without bytes that is not an xts stolen block");
    end
    if (pipe_in_slot.kind == KIND_STEAL) begin
      steal_slots++;
      steal_lengths[pipe_in_slot.decrypt][pipe_in_slot.bytes%BLOCK_BYTES]++;
      if (record.job.mode != MODE_XTS_ID || !pipe_in_slot.chunk_last || !record.last ||
          pipe_in_slot.bytes == 0 || pipe_in_slot.bytes >= BLOCK_BYTES ||
          32'(pipe_in_slot.bytes) != 32'(record.job.length % BLOCK_BYTES)) begin
        fail(
            $sformatf(
            "steal slot of queue %0d is not the end of an xts job with stealing", pipe_in_slot.queue
            ));
      end
      if (pipe_in_slot.discard || record.job.discarded || record.exp_discard)
        fail("steal slot for a discarded job");
    end else if (pipe_in_slot.kind == KIND_DATA) begin
      if (pipe_in_slot.discard) fail("data slot with discard");
      if (discard_since[pipe_in_slot.queue] >= 0 &&
          cycle - discard_since[pipe_in_slot.queue] > DISCARD_CYCLES) begin
        fail($sformatf("data slot of queue %0d during its queue discard", pipe_in_slot.queue));
      end
      if (record.job.discarded || record.exp_discard) begin
        fail($sformatf("data slot of queue %0d for a discarded job", pipe_in_slot.queue));
      end
      if (!entry_ready[pipe_in_slot.entry]) fail("data slot for an entry that is not ready");
      key = {pipe_in_slot.entry, pipe_in_slot.decrypt, pipe_in_block};
      if (!pipe_table.exists(key)) begin
        fail($sformatf(
             "queue %0d sent block %h (entry %0d, decrypt %0d) that no job needs",
             pipe_in_slot.queue,
             pipe_in_block,
             pipe_in_slot.entry,
             pipe_in_slot.decrypt
             ));
      end
    end else if (pipe_in_slot.kind == KIND_J0) begin
      if (record.job.mode != 3 || !record.first || record.pipe_blocks != 0 || pipe_in_slot.chunk_last)
        fail($sformatf("J0 slot of queue %0d out of place", pipe_in_slot.queue));
      key = {pipe_in_slot.entry, pipe_in_slot.decrypt, pipe_in_block};
      if (!pipe_table.exists(
              key
          ) || pipe_in_block[31:0] != 32'd1 || pipe_in_block[127:32] != record.job.iv[127:32]) begin
        fail($sformatf(
             "queue %0d sent J0 %h, not its IV and a counter of one",
             pipe_in_slot.queue,
             pipe_in_block
             ));
      end
    end else if (pipe_in_slot.kind inside {KIND_AAD, KIND_LEN, KIND_TAG}) begin
      if (record.job.mode != 3) fail("a gcm slot for a job that is not gcm");
      if (pipe_in_slot.kind == KIND_AAD && record.section != 1)
        fail("an additional data slot out of place");
      if (pipe_in_slot.kind == KIND_TAG && !record.last) fail("a tag slot before the last chunk");
    end else if (pipe_in_slot.kind != KIND_MARK || !pipe_in_slot.chunk_last) begin
      fail("a pipe slot that is neither data, a steal slot nor an end marker");
    end

    if (pipe_in_slot.chunk_last) begin
      if (pipe_in_slot.job_last != record.last) fail("job_last does not match the chunk");
      stream.pipe_pos++;
    end

    // tenant cap on pipeline slots
    occupancy = 1;
    foreach (pipe_slots[i]) begin
      if (pipe_slots[i].valid && pipe_slots[i].tenant == pipe_in_slot.tenant) occupancy++;
    end
    if (occupancy > cap_peak[pipe_in_slot.tenant]) cap_peak[pipe_in_slot.tenant] = occupancy;
    if (caps[pipe_in_slot.tenant] != 0 && occupancy > caps[pipe_in_slot.tenant]) begin
      fail($sformatf(
           "tenant %0d has %0d pipeline slots, cap %0d",
           pipe_in_slot.tenant,
           occupancy,
           caps[pipe_in_slot.tenant]
           ));
    end
    return record;
  endfunction

  // behavioral pipe, a delay line with the cipher looked up in the table
  task automatic step_pipe(input chunk_c record);
    slot_t slot;
    block_t result;
    pipe_key_t key;

    slot = pipe_slots[pipe_pointer];
    pipe_out_slot  <= slot;
    pipe_out_block <= pipe_blocks[pipe_pointer];
    pipe_out_side  <= pipe_sides[pipe_pointer];
    if (slot.valid && slot.chunk_last) begin
      expected_unpins.push_back(int'(slot.entry));
      if (pipe_records[pipe_pointer] != null) begin
        pipe_records[pipe_pointer].pipe_ended = 1'b1;
        unpin_records.push_back(pipe_records[pipe_pointer]);
      end
    end

    result = random_block();
    if (pipe_in_slot.valid && pipe_in_slot.kind inside {KIND_DATA, KIND_J0}) begin
      key = {pipe_in_slot.entry, pipe_in_slot.decrypt, pipe_in_block};
      if (pipe_table.exists(key)) result = pipe_table[key];
    end
    pipe_slots[pipe_pointer] = pipe_in_slot;
    pipe_records[pipe_pointer] = pipe_in_slot.chunk_last ? record : null;
    pipe_blocks[pipe_pointer] = result;
    pipe_sides[pipe_pointer] = pipe_in_side;
    pipe_pointer = (pipe_pointer + 1) % PIPE_DEPTH;

    // hash subkey of the cache, one cycle after its read
    h <= (int'(h_rd_entry) < CACHE_ENTRIES) ? hash_keys[h_rd_entry] : random_block();
  endtask

  // landing buffer
  task automatic step_landing_reads();
    chunk_c record;
    block_t data;
    int offset;

    land_rd_data <= read_stage;
    read_stage = random_block();
    previous_read_queue[1] = previous_read_queue[0];
    previous_read_queue[0] = -1;
    if (!land_rd_valid) return;
    land_reads++;
    record = land_owner[land_rd_slot];
    if (record != null) begin
      if (record.job.queue == previous_read_queue[1]) reads_back_to_back++;
      previous_read_queue[0] = record.job.queue;
    end
    if (record == null || !record.landed) begin
      fail($sformatf("landing read of slot %0d, which holds no landed chunk", land_rd_slot));
      return;
    end
    if (record.land_status != 0) fail("landing read of a chunk that landed with an error");
    offset = int'(land_rd_offset);
    if (offset < record.offset || offset >= record.offset + record.len) begin
      fail($sformatf(
           "landing read at offset %0d outside the chunk [%0d, %0d)",
           offset,
           record.offset,
           record.offset + record.len
           ));
    end
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      data[BLOCK_W-1-8*i-:8] = land_buffer[land_rd_slot][(offset+i)%SLOT_BYTES];
      if (offset + i >= record.offset && offset + i < record.offset + record.len) begin
        record.read_map[offset+i-record.offset] = 1'b1;
      end
    end
    read_stage = data;
  endtask

  function automatic void check_read_all(input chunk_c record);
    if (record.out_discard || record.exp_discard) return;
    foreach (record.read_map[i]) begin
      if (!record.read_map[i]) begin
        fail($sformatf(
             "queue %0d chunk %0d byte %0d was never read", record.job.queue, record.index, i));
        return;
      end
    end
  endfunction

  task automatic step_landing_free();
    chunk_c record;
    if (!land_free_valid) return;
    record = land_owner[land_free_slot];
    if (record == null) begin
      fail($sformatf("release of landing slot %0d, which is not held", land_free_slot));
      return;
    end
    if (land_free_tenant != tenant_t'(record.job.tenant)) fail("landing release tenant is wrong");
    if (!record.landed) fail("landing slot released before its data landed");
    record.freed = 1'b1;
    if (record.done) check_read_all(record);
    land_owner[land_free_slot] = null;
    land_return_slot.push_back(int'(land_free_slot));
    land_return_at.push_back(cycle + 64'($urandom_range(cfg_land_return_max, 0)));
  endtask

  task automatic step_landings();
    int pick;
    chunk_c record;
    land_valid <= 1'b0;
    land_driven = 1'b0;
    pick = -1;
    foreach (landing_at[i]) begin
      if (landing_at[i] <= cycle && (pick < 0 || landing_at[i] < landing_at[pick])) pick = i;
    end
    if (pick < 0) return;
    record = landing_chunk[pick];
    landing_chunk.delete(pick);
    landing_at.delete(pick);
    for (int i = 0; i < SLOT_BYTES; i++) land_buffer[record.land][i] = 8'($urandom);
    foreach (record.in_data[i]) land_buffer[record.land][record.offset+i] = record.in_data[i];
    record.landed = 1'b1;
    land_driven   = 1'b1;
    land_valid  <= 1'b1;
    land_slot   <= land_t'(record.land);
    land_status <= status_e'(record.land_status);
  endtask

  // Tweak key port of the key store: ready at random, data two cycles after the
  // handshake, and only for the slot of an xts job that has been granted and
  // is not finished.
  // A refused read returns zeros with the error flag. Every read names the
  // tenant of an open xts job of its slot, and that tenant is busy.
  task automatic step_tweak_keys();
    tk_rd_data_valid <= tweak_key_stage;
    tk_rd_data <= (tweak_key_stage && !tweak_key_refused) ? tweak_key_staged :
        (tweak_key_stage ? '0 : random_block());
    tk_rd_error <= tweak_key_stage ? tweak_key_refused : 1'(chance(50));
    tweak_key_stage = 1'b0;
    if (tk_rd_valid && !tenant_busy[tk_rd_tenant]) begin
      fail($sformatf("tweak key read for tenant %0d, which is not busy", tk_rd_tenant));
    end
    if (tk_rd_valid && tk_pending == '0) fail("tweak key read with no request pending");
    if (tk_answer) tweak_answers++;
    if (tk_answer && tk_pending == '0) fail("tweak request answered with none pending");
    if (tk_rd_valid && tk_rd_ready) begin
      tweak_key_reads++;
      tweak_key_stage   = 1'b1;
      tweak_key_refused = tweak_refused_slots.exists(int'(tk_rd_slot));
      if (tweak_key_refused) tweak_key_refusals++;
      if (!xts_tenant_open.exists(
              16 * int'(tk_rd_slot) + int'(tk_rd_tenant)
          ) || xts_tenant_open[16*int'(tk_rd_slot)+int'(tk_rd_tenant)] == 0) begin
        fail($sformatf(
             "tweak key read of slot %0d for tenant %0d, which has no open xts job on it",
             tk_rd_slot,
             tk_rd_tenant
             ));
      end
      if (!tweak_keys.exists(int'(tk_rd_slot))) begin
        fail($sformatf("tweak key read of slot %0d, which no xts job uses", tk_rd_slot));
        tweak_key_staged = random_block();
      end else begin
        tweak_key_staged = tweak_keys[int'(tk_rd_slot)];
        if (!xts_slot_open.exists(int'(tk_rd_slot)) || xts_slot_open[int'(tk_rd_slot)] == 0) begin
          fail($sformatf("tweak key read of slot %0d without an open xts job", tk_rd_slot));
        end
      end
    end
    tk_rd_ready <= chance(TWEAK_KEY_READY_RATE);
  endtask

  // output buffer
  task automatic step_output();
    stream_c stream;
    chunk_c record;
    int slot;
    int blocks;
    byte unsigned actual;

    if (out_claim) begin
      if (!out_avail || out_free_list.size() == 0 || int'(out_slot) != out_free_list[0]) begin
        fail("output claim without an offered slot");
      end else begin
        slot = out_free_list.pop_front();
        out_held[slot] = 1'b1;
        for (int b = 0; b < OUT_SLOT_BLOCKS; b++) out_writes[slot][b] = 0;
      end
    end

    if (out_wr_valid) begin
      if (!out_held[out_wr_slot])
        fail($sformatf("write to output slot %0d, not held", out_wr_slot));
      if (int'(out_wr_block) >= OUT_SLOT_BLOCKS) fail("output block index out of range");
      else begin
        out_buffer[out_wr_slot][out_wr_block] = out_wr_data;
        out_writes[out_wr_slot][out_wr_block]++;
      end
    end

    if (unpin_valid) begin
      if (expected_unpins.size() == 0) fail("unpin without an end marker");
      else if (expected_unpins.pop_front() != int'(unpin_entry)) fail("unpin of the wrong entry");
      if (unpin_records.size() != 0) begin
        record = unpin_records.pop_front();
        record.unpinned = 1'b1;
      end
      if (pins[unpin_entry] == 0)
        fail($sformatf("entry %0d unpinned more often than pinned", unpin_entry));
      else pins[unpin_entry]--;
    end

    if (!out_done_valid) return;
    last_progress = cycle;
    slot = int'(out_done.slot);
    stream = streams[out_done.queue];
    if (stream == null || stream.granted.size() == 0) begin
      fail($sformatf("hand-over for queue %0d without a chunk", out_done.queue));
      return;
    end
    record = stream.granted.pop_front();
    stream.pipe_pos--;
    record.done = 1'b1;
    if (record.job.mode == MODE_XTS_ID && record.last) begin
      xts_slot_open[record.job.key_slot]--;
      xts_tenant_open[16*record.job.key_slot+record.job.tenant]--;
    end
    chunks_done++;
    if (record.job.express) express_done++;
    if (!out_held[slot]) fail($sformatf("hand-over of output slot %0d, not held", slot));
    if (!record.pipe_ended || !record.unpinned)
      fail("hand-over before the end marker left the pipe");
    if (record.out_slot >= 0 && record.out_slot != slot) fail("hand-over names another slot");
    if (out_done.job != job_t'(record.job.id) || out_done.tenant != tenant_t'(record.job.tenant) ||
        out_done.first != record.first || out_done.last != record.last ||
        out_done.express != record.job.express) begin
      fail($sformatf(
           "hand-over fields of queue %0d chunk %0d are wrong", out_done.queue, record.index));
    end

    // A queue discard may reach a refused job before its refusal does, and a
    // chunk without output may end before it.
    if (record.exp_discard != 0) begin
      if (out_done.bytes != '0 ||
          !((out_done.discard && out_done.status == status_e'(record.exp_status)) ||
            (out_done.discard && record.exp_status == ST_KEY_ERROR && out_done.status == ST_OK &&
             (record.saw_discard || record.job.discarded)) ||
            (!out_done.discard && record.exp_discard == 2 && out_done.status == ST_OK))) begin
        fail($sformatf(
             "queue %0d chunk %0d: discard %0d status %0d bytes %0d, expected discard with status %0d",
             out_done.queue,
             record.index,
             out_done.discard,
             out_done.status,
             out_done.bytes,
             record.exp_status
             ));
      end
      // a chunk that ends without output writes no payload either
      for (int b = 0; b < OUT_SLOT_BLOCKS; b++) begin
        if (out_writes[slot][b] != 0) begin
          fail($sformatf(
               "queue %0d chunk %0d: discarded chunk wrote output block %0d",
               out_done.queue,
               record.index,
               b
               ));
        end
      end
      if (record.exp_status == ST_KEY_ERROR && record.job.entry == cfg_refused_entry) begin
        refused_entry_chunks++;
      end
      chunks_discarded++;
    end else if (out_done.discard) begin
      record.out_discard = 1'b1;
      chunks_discarded++;
      chunks_queue_discarded++;
      if (!record.saw_discard && !record.job.discarded) begin
        fail($sformatf(
             "queue %0d chunk %0d discarded without a queue discard", out_done.queue, record.index
             ));
      end
      if (out_done.status != ST_OK || out_done.bytes != '0) fail("discarded chunk status or bytes");
      record.job.discarded = 1'b1;
    end else begin
      if (record.job.discarded)
        fail("chunk written after an earlier chunk of its job was discarded");
      if (out_done.status != status_e'(record.exp_status)) begin
        fail($sformatf(
             "queue %0d job %0d chunk %0d: status %0d, expected %0d",
             out_done.queue,
             record.job.id,
             record.index,
             out_done.status,
             record.exp_status
             ));
      end
      if (int'(out_done.bytes) != record.exp_bytes) begin
        fail($sformatf(
             "queue %0d chunk %0d: %0d output bytes, expected %0d",
             out_done.queue,
             record.index,
             out_done.bytes,
             record.exp_bytes
             ));
      end else begin
        blocks = (record.exp_bytes + BLOCK_BYTES - 1) / BLOCK_BYTES;
        for (int b = 0; b < OUT_SLOT_BLOCKS; b++) begin
          if (out_writes[slot][b] != ((b < blocks) ? 1 : 0)) begin
            fail($sformatf(
                 "queue %0d chunk %0d: block %0d written %0d times",
                 out_done.queue,
                 record.index,
                 b,
                 out_writes[slot][b]
                 ));
          end
        end
        for (int i = 0; i < record.exp_bytes; i++) begin
          actual = out_buffer[slot][i/BLOCK_BYTES][BLOCK_W-1-8*(i%BLOCK_BYTES)-:8];
          if (actual != record.out_data[i]) begin
            fail($sformatf(
                 "queue %0d job %0d chunk %0d byte %0d is %h, expected %h",
                 out_done.queue,
                 record.job.id,
                 record.index,
                 i,
                 actual,
                 record.out_data[i]
                 ));
            break;
          end
        end
        chunks_checked++;
        if (record.job.mode == 3 && record.last) begin
          if (!record.job.decrypt) gcm_tags_checked++;
          else if (record.exp_status == ST_AUTH_FAIL) gcm_fails_checked++;
          else gcm_passes_checked++;
        end
        blocks_checked += blocks;
        bytes_checked += record.exp_bytes;
      end
    end
    if (record.freed) check_read_all(record);
    out_held[slot] = 1'b0;
    out_return_slot.push_back(slot);
    out_return_at.push_back(cycle + 64'($urandom_range(cfg_out_return_max, 0)));
  endtask

  // returns of released slots after a delay
  task automatic step_returns();
    bit offer;
    for (int i = land_return_at.size() - 1; i >= 0; i--) begin
      if (land_return_at[i] <= cycle) begin
        land_free_list.push_back(land_return_slot[i]);
        land_return_slot.delete(i);
        land_return_at.delete(i);
      end
    end
    for (int i = out_return_at.size() - 1; i >= 0; i--) begin
      if (out_return_at[i] <= cycle) begin
        out_free_list.push_back(out_return_slot[i]);
        out_return_slot.delete(i);
        out_return_at.delete(i);
      end
    end
    // the last OUT_EXPRESS_SLOTS free slots are offered to express chunks only
    offer = chance(cfg_out_avail_rate);
    out_avail <= out_free_list.size() != 0 && offer;
    out_unreserved <= out_free_list.size() > OUT_EXPRESS_SLOTS && offer;
    if (out_free_list.size() != 0 && out_free_list.size() <= OUT_EXPRESS_SLOTS) reserve_cycles++;
    out_slot <= out_t'(out_free_list.size() != 0 ? out_free_list[0] : 0);
  endtask

  // chunk broadcast
  task automatic step_grant();
    int candidates[$];
    stream_c stream;
    chunk_c record;
    job_c job;
    int pick;
    chunk_t broadcast;
    job_params_t params;

    chunk_valid <= 1'b0;
    broadcast = chunk_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    params = job_params_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    chunk <= broadcast;
    chunk_params <= params;

    if (chance(cfg_grant_rate) && land_free_list.size() != 0) begin
      foreach (active_queues[i]) begin
        if (next_chunk(
                streams[active_queues[i]]
            ) != null && (cfg_max_ahead == 0 ||
                          streams[active_queues[i]].granted.size() < cfg_max_ahead)) begin
          candidates.push_back(active_queues[i]);
        end
      end
    end
    if (candidates.size() == 0) begin
      // a chunk for the other pipe must be ignored
      if (chance(cfg_other_pipe_rate)) begin
        broadcast.pipe = pipe_t'(PIPE_INDEX + 1);
        chunk_valid <= 1'b1;
        chunk <= broadcast;
        other_pipe_chunks++;
      end
      return;
    end

    stream = streams[candidates[$urandom_range(candidates.size()-1, 0)]];
    record = next_chunk(stream);
    job = record.job;
    stream.chunk_index++;
    pick = $urandom_range(land_free_list.size() - 1, 0);
    record.land = land_free_list[pick];
    land_free_list.delete(pick);
    land_owner[record.land] = record;
    record.out_slot = -1;
    record.granted_at = cycle;
    if (record.first) job.express = chance(cfg_express_rate);
    record.read_map = new[record.len];
    stream.granted.push_back(record);
    pins[job.entry]++;
    chunks_granted++;
    if (job.mode == MODE_XTS_ID && record.first) begin
      if (!xts_slot_open.exists(job.key_slot)) xts_slot_open[job.key_slot] = 0;
      xts_slot_open[job.key_slot]++;
      if (!xts_tenant_open.exists(16 * job.key_slot + job.tenant)) begin
        xts_tenant_open[16*job.key_slot+job.tenant] = 0;
      end
      xts_tenant_open[16*job.key_slot+job.tenant]++;
    end
    last_progress = cycle;

    broadcast.job = job_t'(job.id);
    broadcast.queue = queue_t'(job.queue);
    broadcast.tenant = tenant_t'(job.tenant);
    broadcast.pipe = pipe_t'(PIPE_INDEX);
    broadcast.has_tag = record.len != 0;
    broadcast.land = land_t'(record.land);
    broadcast.entry = entry_t'(job.entry);
    broadcast.key_slot = key_slot_t'(job.key_slot);
    broadcast.addr[4:0] = 5'(record.offset);
    broadcast.len = chunk_len_t'(record.len);
    broadcast.section = section_e'(record.section);
    broadcast.section_last = record.section_last;
    broadcast.first = record.first;
    broadcast.last = record.last;
    broadcast.express = job.express;
    if (record.first) begin
      params.mode = mode_e'(job.mode);
      params.decrypt = 1'(job.decrypt);
      params.length = 32'(job.length);
      params.aad_len = 32'(job.aad_len);
      params.tag_len = 5'(job.tag_len);
      params.du_size = du_size_e'(job.du_size);
      params.iv = job.iv;
    end
    chunk_valid <= 1'b1;
    chunk <= broadcast;
    chunk_params <= params;

    if (record.len == 0) begin
      record.landed = 1'b1;
      if (!land_driven && chance(cfg_zero_land_pulse)) begin
        land_valid  <= 1'b1;
        land_slot   <= land_t'(record.land);
        land_status <= status_e'(record.land_status);
      end
    end else begin
      landing_chunk.push_back(record);
      landing_at.push_back(cycle + 64'($urandom_range(cfg_land_max, cfg_land_min)));
    end
  endtask

  // cache entries and queue discards
  task automatic step_controls();
    logic [NUM_QUEUES-1:0] discard;
    // the refused entry is never ready, and is marked refused from its cycle on
    if (cfg_refused_entry >= 0) entry_refused[cfg_refused_entry] <= cycle >= cfg_refused_at;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (e == cfg_refused_entry) continue;
      if (entry_ready[e] && pins[e] == 0 && cfg_entry_refill_rate != 0 && $urandom_range(
              999, 0
          ) < cfg_entry_refill_rate) begin
        entry_ready_at[e] = cycle + 64'($urandom_range(cfg_entry_fill_max, 1));
        entry_ready[e] <= 1'b0;
      end else if (!entry_ready[e] && entry_ready_at[e] <= cycle) begin
        entry_ready[e] <= 1'b1;
      end
    end

    discard = '0;
    foreach (discard_start[i]) begin
      if (cycle >= discard_start[i] && cycle < discard_start[i] + discard_cycles[i]) begin
        discard[discard_queue[i]] = 1'b1;
      end
    end
    queue_discard <= discard;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!discard[q]) discard_since[q] = -1;
      else if (discard_since[q] < 0) discard_since[q] = cycle;
    end
    foreach (active_queues[i]) begin
      if (queue_discard[active_queues[i]]) begin
        foreach (streams[active_queues[i]].granted[j]) begin
          streams[active_queues[i]].granted[j].saw_discard = 1'b1;
        end
      end
    end
  endtask

  // a tenant is busy while the unit holds any of its chunks
  function automatic void check_busy();
    bit [NUM_TENANTS-1:0] holding;
    holding = '0;
    foreach (active_queues[i]) begin
      foreach (streams[active_queues[i]].granted[j]) begin
        if (streams[active_queues[i]].granted[j].granted_at + 2 <= cycle) begin
          holding[streams[active_queues[i]].tenant] = 1'b1;
        end
      end
    end
    foreach (land_owner[i]) begin
      if (land_owner[i] != null && land_owner[i].granted_at + 2 <= cycle) begin
        holding[land_owner[i].job.tenant] = 1'b1;
      end
    end
    if ((holding & ~tenant_busy) != '0) begin
      fail($sformatf("tenants %h hold chunks but are not busy", holding & ~tenant_busy));
    end
  endfunction

  // reset in the middle of traffic: the models drop what is in flight
  task automatic start_reset(input int cycles);
    stream_c stream;
    resets_done++;
    reset_left = cycles;
    rst_n <= 1'b0;
    chunk_valid <= 1'b0;
    land_valid <= 1'b0;
    foreach (active_queues[i]) begin
      stream = streams[active_queues[i]];
      stream.granted.delete();
      stream.pipe_pos = 0;
      if (stream.chunk_index != 0) begin
        stream.job_index++;
        stream.chunk_index = 0;
      end
    end
    landing_chunk.delete();
    landing_at.delete();
    land_return_slot.delete();
    land_return_at.delete();
    out_return_slot.delete();
    out_return_at.delete();
    land_free_list.delete();
    out_free_list.delete();
    for (int i = 0; i < LAND_SLOTS; i++) begin
      land_owner[i] = null;
      land_free_list.push_back(i);
    end
    for (int i = 0; i < OUT_SLOTS; i++) begin
      out_held[i] = 1'b0;
      out_free_list.push_back(i);
    end
    out_free_list.shuffle();
    foreach (pipe_slots[i]) begin
      pipe_slots[i]   = '0;
      pipe_records[i] = null;
    end
    pipe_out_slot <= '0;
    out_avail <= 1'b0;
    out_unreserved <= 1'b0;
    expected_unpins.delete();
    unpin_records.delete();
    foreach (pins[e]) pins[e] = 0;
    xts_slot_open.delete();
    xts_tenant_open.delete();
    tweak_key_stage = 1'b0;
    tk_rd_ready <= 1'b0;
    tk_rd_data_valid <= 1'b0;
  endtask

  task automatic finish_test();
    int streams_total;
    finished = 1'b1;
    foreach (pins[e]) if (pins[e] != 0) fail($sformatf("entry %0d still has %0d pins", e, pins[e]));
    if (tenant_busy != '0) fail($sformatf("tenant busy %h after the drain", tenant_busy));
    foreach (land_owner[i])
      if (land_owner[i] != null) fail($sformatf("landing slot %0d never released", i));
    foreach (out_held[i]) if (out_held[i]) fail($sformatf("output slot %0d never handed over", i));
    if (expected_unpins.size() != 0) fail("end markers without unpins");
    streams_total = active_queues.size();
    $display(
        "chunks granted %0d, handed over %0d, checked %0d (%0d blocks, %0d bytes), discarded %0d",
        chunks_granted, chunks_done, chunks_checked, blocks_checked, bytes_checked,
        chunks_discarded);
    $display(
        "pipe data slots %0d, end markers %0d, landing reads %0d (%0d right after a read of the same stream)",
        pipe_data_slots, pipe_marks, land_reads, reads_back_to_back);
    $display("other-pipe chunks %0d, queue discards %0d, resets %0d, cycles %0d",
             other_pipe_chunks, chunks_queue_discarded, resets_done, cycle);
    $display("gcm jobs ended: encryption tags %0d, decryption passes %0d, AUTH_FAIL %0d",
             gcm_tags_checked, gcm_passes_checked, gcm_fails_checked);
    $display("xts tweak key reads %0d (%0d refused), steal slots %0d", tweak_key_reads,
             tweak_key_refusals, steal_slots);
    if (cfg_express_rate != 0) begin
      $display("express chunks handed over %0d, cycles with only the reserve free %0d",
               express_done, reserve_cycles);
      if (express_done == 0 || reserve_cycles == 0) fail("the express reserve was not reached");
    end
    if (tweak_refused_slots.size() != 0 && tweak_key_refusals == 0)
      fail("no tweak key read refused");
    if (cfg_refused_entry >= 0 && refused_entry_chunks == 0) fail("no chunk met the refused entry");
    foreach (caps[t]) begin
      if (caps[t] != 0)
        $display("tenant %0d pipeline slot cap %0d, peak %0d", t, caps[t], cap_peak[t]);
    end
    if (cfg_measure_occupancy != 0) begin
      if (occupancy_end <= occupancy_start) fail("occupancy window is empty");
      else begin
        $display("pipe occupancy with %0d streams: %0.1f%% (%0d data slots in %0d cycles)",
                 streams_total, 100.0 * occupancy_slots / (occupancy_end - occupancy_start),
                 occupancy_slots, occupancy_end - occupancy_start);
        if (100 * occupancy_slots < cfg_min_occupancy * (occupancy_end - occupancy_start)) begin
          fail($sformatf("pipe occupancy below %0d%%", cfg_min_occupancy));
        end
      end
    end
    if (cfg_xts_steal_all != 0) begin
      for (int d = 0; d < 2; d++) begin
        for (int b = 1; b < BLOCK_BYTES; b++) begin
          if (steal_lengths[d][b] == 0)
            fail($sformatf("no xts stealing with a %0d-byte final block, decrypt %0d", b, d));
        end
      end
    end
    if (chunks_checked == 0) fail("no chunk was checked");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "vb_mode unit test failed");
    end
    $finish;
  endtask

  // main loop
  always @(posedge clk) begin
    if (!finished) begin
      cycle++;
      if (cycle == 1) begin
        start_reset(4);
        resets_done = 0;
      end else if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n <= 1'b1;
      end else if (reset_start.size() != 0 && cycle == reset_start[0]) begin
        void'(reset_start.pop_front());
        start_reset(reset_cycles.pop_front());
      end else begin
        check_busy();
        step_pipe(check_pipe_input());
        step_tweak_keys();
        step_landing_reads();
        step_landing_free();
        step_output();
        step_returns();
        step_landings();
        step_grant();
        step_controls();

        if (cfg_measure_occupancy != 0) begin
          if (occupancy_start < 0 && pipe_data_slots != 0) occupancy_start = cycle;
          if (occupancy_start >= 0 && occupancy_end < 0 &&
              streams_with_work() < active_queues.size()) begin
            occupancy_end = cycle;
          end
        end

        if (!work_left() && landing_at.size() == 0) begin
          if (cycle - last_progress > DRAIN_CYCLES) finish_test();
        end else if (cycle - last_progress > HANG_CYCLES) begin
          fail($sformatf("no progress for %0d cycles", HANG_CYCLES));
          finish_test();
        end
      end
    end
  end

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=<file>");
    foreach (caps[t]) caps[t] = 0;
    foreach (discard_since[q]) discard_since[q] = -1;
    read_vectors(path);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_cap_pipe_slots[t] = CAP_PIPE_W'(caps[t]);
    end
    cycle = 0;
    errors = 0;
    occupancy_start = -1;
    occupancy_end = -1;
    pipe_pointer = 0;
    read_stage = '0;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      entry_ready_at[e] = (cfg_entry_fill_max != 0) ?
          longint'($urandom_range(cfg_entry_fill_max, 1)) : 0;
    end
  end

endmodule
