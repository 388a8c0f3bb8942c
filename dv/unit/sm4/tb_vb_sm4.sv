module tb_vb_sm4
  import vb_pkg::*;
#(
    parameter int NUM_PIPES = 2,
    parameter int CACHE_ENTRIES = 16,
    parameter int HOLD_CYCLES = 256,
    parameter int RANDOM_CHUNKS = 3000
);

  localparam int SLOTS = 40;
  localparam int TENANTS = 8;
  localparam int CHUNKS = 512;
  localparam int LATENCY = SM4_PIPE_LATENCY;
  localparam int VECTOR_WORDS = 8192;
  localparam logic [31:0] VECTOR_MAGIC = 32'h5653_4D34;
  localparam int PHASE_LIMIT = 200000;
  localparam int STALL_LIMIT = 20000;

  // GB/T 32907-2016 SM4 block cipher algorithm, appendix A, example 1
  localparam block_t EXAMPLE_KEY = 128'h0123456789abcdeffedcba9876543210;
  localparam block_t EXAMPLE_CIPHERTEXT = 128'h681edf34d206965e86b3e94f536e4246;

  typedef enum int {
    CHUNK_FREE,
    CHUNK_PENDING,
    CHUNK_ACTIVE,
    CHUNK_DONE
  } chunk_state_e;

  typedef struct {
    slot_t  slot;
    block_t block;
    block_t side;
    bit     check_block;
    longint cycle;
    int     chunk;
  } exit_t;

  // clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // design
  logic      [  NUM_TENANTS-1:0][CAP_CACHE_W-1:0] tenant_cap_cache;
  logic                                           pin_req_valid;
  key_slot_t                                      pin_req_slot;
  tenant_t                                        pin_req_tenant;
  logic                                           pin_ack;
  entry_t                                         pin_entry;
  logic                                           pin_commit;
  logic                                           commit_enable;
  logic      [    NUM_PIPES-1:0]                  unpin_valid;
  entry_t                                         unpin_entry       [NUM_PIPES];
  logic      [CACHE_ENTRIES-1:0]                  entry_ready;
  logic      [  NUM_TENANTS-1:0]                  tenant_busy;
  entry_t                                         rk_entry          [NUM_PIPES] [ROUNDS];
  logic                                           rk_decrypt        [NUM_PIPES] [ROUNDS];
  word_t                                          rk                [NUM_PIPES] [ROUNDS];
  entry_t                                         h_rd_entry        [NUM_PIPES];
  block_t                                         h                 [NUM_PIPES];
  logic                                           key_rd_valid;
  logic                                           key_rd_ready;
  key_slot_t                                      key_rd_slot;
  tenant_t                                        key_rd_tenant;
  logic                                           key_rd_data_valid;
  logic      [        KEY_W-1:0]                  key_rd_data;
  logic                                           key_rd_error;
  logic      [CACHE_ENTRIES-1:0]                  entry_refused;
  logic                                           inval_valid;
  key_slot_t                                      inval_slot;
  logic                                           inval_done;
  logic                                           free_query_valid;
  key_slot_t                                      free_query_slot;
  logic                                           free_busy;
  slot_t                                          pipe_in_slot      [NUM_PIPES];
  block_t                                         pipe_in_block     [NUM_PIPES];
  block_t                                         pipe_in_side      [NUM_PIPES];
  slot_t                                          pipe_out_slot     [NUM_PIPES];
  block_t                                         pipe_out_block    [NUM_PIPES];
  block_t                                         pipe_out_side     [NUM_PIPES];

  assign pin_commit = commit_enable && pin_ack;

  vb_keycache #(
      .NUM_PIPES    (NUM_PIPES),
      .CACHE_ENTRIES(CACHE_ENTRIES),
      .HOLD_CYCLES  (HOLD_CYCLES)
  ) u_keycache (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_tenant_cap_cache (tenant_cap_cache),
      .i_pin_req_valid    (pin_req_valid),
      .i_pin_req_slot     (pin_req_slot),
      .i_pin_req_tenant   (pin_req_tenant),
      .o_pin_ack          (pin_ack),
      .o_pin_entry        (pin_entry),
      .i_pin_commit       (pin_commit),
      .i_unpin_valid      (unpin_valid),
      .i_unpin_entry      (unpin_entry),
      .o_entry_ready      (entry_ready),
      .o_entry_refused    (entry_refused),
      .o_tenant_busy      (tenant_busy),
      .i_rk_entry         (rk_entry),
      .i_rk_decrypt       (rk_decrypt),
      .o_rk               (rk),
      .i_h_rd_entry       (h_rd_entry),
      .o_h                (h),
      .o_key_rd_valid     (key_rd_valid),
      .i_key_rd_ready     (key_rd_ready),
      .o_key_rd_slot      (key_rd_slot),
      .o_key_rd_tenant    (key_rd_tenant),
      .i_key_rd_data_valid(key_rd_data_valid),
      .i_key_rd_data      (key_rd_data),
      .i_key_rd_error     (key_rd_error),
      .i_inval_valid      (inval_valid),
      .i_inval_slot       (inval_slot),
      .o_inval_done       (inval_done),
      .i_free_query_valid (free_query_valid),
      .i_free_query_slot  (free_query_slot),
      .o_free_busy        (free_busy)
  );

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    vb_sm4_pipe u_pipe (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_slot      (pipe_in_slot[p]),
        .i_block     (pipe_in_block[p]),
        .i_side      (pipe_in_side[p]),
        .o_slot      (pipe_out_slot[p]),
        .o_block     (pipe_out_block[p]),
        .o_side      (pipe_out_side[p]),
        .o_rk_entry  (rk_entry[p]),
        .o_rk_decrypt(rk_decrypt[p]),
        .i_rk        (rk[p])
    );
  end

  // vectors from the cryptography package
  block_t vectors            [VECTOR_WORDS];
  int     vector_keys;
  int     vector_blocks;
  int     vector_zero_blocks;

  function automatic int key_base(input int key);
    return 1 + key * (2 + 3 * vector_blocks);
  endfunction

  function automatic block_t vector_key(input int key);
    return vectors[key_base(key)];
  endfunction

  function automatic block_t vector_h(input int key);
    return vectors[key_base(key)+1];
  endfunction

  function automatic block_t vector_input(input int key, input int index);
    return vectors[key_base(key)+2+3*index];
  endfunction

  function automatic block_t vector_output(input int key, input int index, input bit decrypt);
    return vectors[key_base(key)+2+3*index+(decrypt?2 : 1)];
  endfunction

  function automatic block_t vector_zero_keys(input int index);
    return vectors[key_base(vector_keys)+index];
  endfunction

  // bookkeeping
  longint cycle;
  int     errors;
  int     phase_errors;
  string  phase_name;
  int     blocks_checked;
  int     marks_checked;
  int     idles_checked;
  int     h_checked;
  int     grants;
  int     fills_served;
  int     invalidations;
  int     resets;

  function automatic void fail(input string message);
    errors++;
    phase_errors++;
    $display("FAIL %s: cycle %0d: %s", phase_name, cycle, message);
  endfunction

  // key store model
  int           slot_key          [        SLOTS];
  int           slot_tenant       [        SLOTS];
  bit           slot_freeing      [        SLOTS];
  int           next_key;
  int           key_delay;
  bit           key_busy;
  int           key_slot_read;
  bit           key_refused;
  int           key_refusals;
  bit           refusals_expected;
  int           key_reads;

  // chunks
  chunk_state_e chunk_state       [       CHUNKS];
  int           chunk_tenant      [       CHUNKS];
  int           chunk_slot        [       CHUNKS];
  int           chunk_key         [       CHUNKS];
  bit           chunk_decrypt     [       CHUNKS];
  int           chunk_blocks      [       CHUNKS];
  int           chunk_pipe        [       CHUNKS];
  int           chunk_entry       [       CHUNKS];
  int           chunk_issued      [       CHUNKS];
  bit           chunk_hold        [       CHUNKS];
  longint       chunk_release     [       CHUNKS];
  longint       chunk_granted     [       CHUNKS];
  int           chunks_done;
  int           chunks_created;

  // what the testbench knows of each entry from its own pins
  int           entry_pins        [CACHE_ENTRIES];
  int           entry_slot        [CACHE_ENTRIES];
  int           entry_key         [CACHE_ENTRIES];
  int           entry_tenant      [CACHE_ENTRIES];

  // pipe traffic
  exit_t        expect_q          [    NUM_PIPES] [$];
  exit_t        inject_q          [    NUM_PIPES] [$];
  block_t       inject_block_q    [    NUM_PIPES] [$];
  int           unpin_q           [    NUM_PIPES] [$];
  int           h_pending_entry   [    NUM_PIPES];
  int           h_pending_key     [    NUM_PIPES];
  bit           h_pending_zero    [    NUM_PIPES];
  int           h_check_entry     [    NUM_PIPES];
  int           h_check_key       [    NUM_PIPES];
  bit           h_check_zero      [    NUM_PIPES];
  bit           h_seen            [CACHE_ENTRIES];

  // requests, slots, queries and H reads of the directed phases, taken by the drivers
  int           manual_request;
  bit           manual_commit;
  int           manual_query_slot;
  int           manual_inval_slot;
  bit           inval_hold;
  key_slot_t    inval_hold_slot;
  int           h_zero_entry;

  // stimulus controls
  bit           auto_schedule;
  bit           auto_modes;
  int           commit_percent;
  int           idle_percent;
  int           hold_percent;
  int           hold_cycles_max;
  int           request_percent;
  int           tenant_cap        [  NUM_TENANTS];
  bit           cap_checked;
  int           last_request;
  bit           observed_ack;
  int           observed_entry;
  bit           observed_commit;
  longint       last_progress;

  // free sequence
  typedef enum int {
    FREE_IDLE,
    FREE_WAIT_JOBS,
    FREE_QUERY,
    FREE_INVAL,
    FREE_WAIT_DONE
  } free_state_e;

  free_state_e free_state;
  int          free_slot;
  int          free_quiet;
  longint      free_started;
  bit          auto_free;
  int          free_percent;
  int          query_cycles;

  function automatic int tenant_of_slot(input int slot);
    return slot % TENANTS;
  endfunction

  function automatic int new_key_index(input int avoid);
    int key;
    key = next_key;
    next_key = (next_key + 1) % vector_keys;
    if (next_key == 0) next_key = 1;
    if (key == avoid) return new_key_index(avoid);
    return key;
  endfunction

  function automatic void reset_model();
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_state[c] = CHUNK_FREE;
    end
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      entry_pins[e] = 0;
      entry_slot[e] = -1;
      entry_key[e] = -1;
      entry_tenant[e] = -1;
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      expect_q[p].delete();
      inject_q[p].delete();
      inject_block_q[p].delete();
      unpin_q[p].delete();
      h_pending_entry[p] = -1;
      h_pending_zero[p] = 1'b0;
      h_check_entry[p] = -1;
      h_check_zero[p] = 1'b0;
    end
    manual_request = -1;
    manual_query_slot = -1;
    manual_inval_slot = -1;
    h_zero_entry = -1;
    for (int s = 0; s < SLOTS; s++) begin
      slot_freeing[s] = 1'b0;
    end
    key_busy = 1'b0;
    free_state = FREE_IDLE;
    last_request = -1;
  endfunction

  function automatic int create_chunk(input int slot, input bit decrypt, input int blocks,
                                      input int pipe, input bit hold);
    for (int c = 0; c < CHUNKS; c++) begin
      if (chunk_state[c] == CHUNK_FREE || chunk_state[c] == CHUNK_DONE) begin
        chunk_state[c] = CHUNK_PENDING;
        chunk_slot[c] = slot;
        chunk_tenant[c] = slot_tenant[slot];
        chunk_key[c] = -1;
        chunk_decrypt[c] = decrypt;
        chunk_blocks[c] = blocks;
        chunk_pipe[c] = pipe;
        chunk_entry[c] = -1;
        chunk_issued[c] = 0;
        chunk_hold[c] = hold;
        chunk_release[c] = 0;
        chunks_created++;
        return c;
      end
    end
    return -1;
  endfunction

  function automatic int count_state(input chunk_state_e state);
    int count;
    count = 0;
    for (int c = 0; c < CHUNKS; c++) begin
      if (chunk_state[c] == state) count++;
    end
    return count;
  endfunction

  function automatic int slot_chunks(input int slot);
    int count;
    count = 0;
    for (int c = 0; c < CHUNKS; c++) begin
      if ((chunk_state[c] == CHUNK_PENDING || chunk_state[c] == CHUNK_ACTIVE) &&
          chunk_slot[c] == slot) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit slot_pinned(input int slot);
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (entry_pins[e] > 0 && entry_slot[e] == slot && !entry_refused[e]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic slot_t random_slot_tags();
    slot_t tags;
    tags.valid = 1'b0;
    tags.job = job_t'($urandom);
    tags.queue = queue_t'($urandom);
    tags.tenant = tenant_t'($urandom);
    tags.key_slot = key_slot_t'($urandom);
    tags.entry = entry_t'($urandom);
    tags.decrypt = 1'($urandom);
    tags.stream = stream_t'($urandom);
    tags.kind = kind_e'($urandom_range(6, 0));
    tags.mode = mode_e'($urandom_range(4, 0));
    tags.bytes = 5'($urandom);
    tags.out_slot = out_t'($urandom);
    tags.out_block = OUT_BLOCK_W'($urandom);
    tags.chunk_last = 1'($urandom);
    tags.job_last = 1'($urandom);
    tags.discard = 1'($urandom);
    tags.aux = 4'($urandom);
    return tags;
  endfunction

  function automatic block_t random_block();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Scheduler side, driven at the falling edge. The request is registered like the
  // scheduler's, and the commit follows the acknowledge in the same cycle.
  function automatic void drive_scheduler();
    int candidates[$];
    pin_req_valid  = 1'b0;
    pin_req_slot   = key_slot_t'($urandom);
    pin_req_tenant = tenant_t'($urandom);
    commit_enable  = 1'b0;
    last_request   = -1;
    if (manual_request >= 0) begin
      last_request   = manual_request;
      pin_req_valid  = 1'b1;
      pin_req_slot   = key_slot_t'(chunk_slot[last_request]);
      pin_req_tenant = tenant_t'(chunk_tenant[last_request]);
      commit_enable  = manual_commit;
      manual_request = -1;
      return;
    end
    if (!auto_schedule || $urandom_range(99) >= request_percent) return;
    for (int c = 0; c < CHUNKS; c++) begin
      if (chunk_state[c] == CHUNK_PENDING) candidates.push_back(c);
    end
    if (candidates.size() == 0) return;
    last_request   = candidates[$urandom_range(candidates.size()-1)];
    pin_req_valid  = 1'b1;
    pin_req_slot   = key_slot_t'(chunk_slot[last_request]);
    pin_req_tenant = tenant_t'(chunk_tenant[last_request]);
    commit_enable  = ($urandom_range(99) < commit_percent);
  endfunction

  function automatic void drive_modes();
    for (int p = 0; p < NUM_PIPES; p++) begin
      int     candidates[$];
      int     c;
      slot_t  tags;
      block_t block;
      exit_t  item;
      tags = random_slot_tags();
      block = random_block();
      pipe_in_side[p] = random_block();
      if (auto_modes && $urandom_range(99) >= idle_percent) begin
        for (int k = 0; k < CHUNKS; k++) begin
          if (chunk_state[k] == CHUNK_ACTIVE && chunk_pipe[k] == p && !chunk_hold[k] &&
              chunk_issued[k] < ((chunk_blocks[k] == 0) ? 1 : chunk_blocks[k]) &&
              entry_ready[chunk_entry[k]]) begin
            candidates.push_back(k);
          end
        end
      end
      item.check_block = 1'b0;
      item.chunk = -1;
      if (inject_q[p].size() != 0) begin
        item  = inject_q[p].pop_front();
        tags  = item.slot;
        block = inject_block_q[p].pop_front();
      end else if (candidates.size() != 0) begin
        int index;
        c = candidates[$urandom_range(candidates.size()-1)];
        index = $urandom_range(vector_blocks - 1);
        tags.valid = 1'b1;
        tags.tenant = tenant_t'(chunk_tenant[c]);
        tags.key_slot = key_slot_t'(chunk_slot[c]);
        tags.entry = entry_t'(chunk_entry[c]);
        tags.decrypt = chunk_decrypt[c];
        if (chunk_blocks[c] == 0) begin
          tags.kind = KIND_MARK;
          tags.chunk_last = 1'b1;
        end else begin
          tags.kind = ($urandom_range(3) == 0) ? kind_e'($urandom_range(4, 1)) : KIND_DATA;
          if ($urandom_range(7) == 0) tags.kind = KIND_TWEAK;
          tags.chunk_last = (chunk_issued[c] == chunk_blocks[c] - 1);
          block = vector_input(chunk_key[c], index);
          item.block = vector_output(chunk_key[c], index, chunk_decrypt[c]);
          item.check_block = 1'b1;
        end
        chunk_issued[c]++;
        item.chunk = c;
      end else if (auto_modes && $urandom_range(7) == 0) begin
        // a mark of no chunk passes with its tags
        tags.valid = 1'b1;
        tags.kind  = KIND_MARK;
      end
      pipe_in_slot[p] = tags;
      pipe_in_block[p] = block;
      item.slot = tags;
      if (item.chunk < 0 && item.check_block) pipe_in_side[p] = item.side;
      item.side  = pipe_in_side[p];
      item.cycle = cycle + LATENCY;
      if (tags.valid) expect_q[p].push_back(item);
    end
  endfunction

  function automatic void drive_unpins();
    for (int p = 0; p < NUM_PIPES; p++) begin
      unpin_valid[p] = 1'b0;
      unpin_entry[p] = entry_t'($urandom);
      if (unpin_q[p].size() != 0 && $urandom_range(3) != 0) begin
        unpin_valid[p] = 1'b1;
        unpin_entry[p] = entry_t'(unpin_q[p].pop_front());
      end
    end
  endfunction

  function automatic void drive_h_reads();
    for (int p = 0; p < NUM_PIPES; p++) begin
      int e;
      e = $urandom_range(CACHE_ENTRIES - 1);
      h_pending_entry[p] = -1;
      h_pending_zero[p] = 1'b0;
      if (p == 0 && h_zero_entry >= 0) begin
        e = h_zero_entry;
        h_pending_zero[p] = 1'b1;
      end else if (entry_ready[e] && entry_pins[e] > 0) begin
        h_pending_entry[p] = e;
        h_pending_key[p]   = entry_key[e];
      end
      h_rd_entry[p] = entry_t'(e);
    end
  endfunction

  function automatic void drive_key_store();
    key_rd_ready = ($urandom_range(3) != 0) && !key_busy;
    key_rd_data_valid = 1'b0;
    key_rd_data = {random_block(), random_block()};
    key_rd_error = 1'b0;
    if (key_busy) begin
      if (key_delay == 0) begin
        key_rd_data_valid = 1'b1;
        key_rd_data[BLOCK_W-1:0] = vector_key(slot_key[key_slot_read]);
        if (key_refused) begin
          key_rd_data  = '0;
          key_rd_error = 1'b1;
        end
        key_busy = 1'b0;
      end else begin
        key_delay--;
      end
    end
  endfunction

  function automatic void drive_free();
    free_query_valid = 1'b0;
    free_query_slot = key_slot_t'($urandom);
    inval_valid = 1'b0;
    inval_slot = key_slot_t'($urandom);

    // the key store holds an invalidation until done
    if (inval_hold) begin
      if (inval_done) begin
        inval_hold = 1'b0;
      end else begin
        inval_valid = 1'b1;
        inval_slot  = inval_hold_slot;
      end
    end
    if (manual_query_slot >= 0) begin
      free_query_valid = 1'b1;
      free_query_slot  = key_slot_t'(manual_query_slot);
    end
    if (manual_inval_slot >= 0) begin
      inval_valid = 1'b1;
      inval_slot = key_slot_t'(manual_inval_slot);
      inval_hold = 1'b1;
      inval_hold_slot = inval_slot;
      manual_inval_slot = -1;
    end
    case (free_state)
      FREE_IDLE: begin
        if (auto_free && $urandom_range(999) < free_percent) begin
          free_slot = $urandom_range(SLOTS - 1);
          slot_freeing[free_slot] = 1'b1;
          free_state = FREE_WAIT_JOBS;
          free_started = cycle;
        end
      end
      FREE_WAIT_JOBS: begin
        if (slot_chunks(free_slot) == 0) begin
          free_state = FREE_QUERY;
          free_quiet = 0;
        end
      end
      FREE_QUERY: begin
        free_query_valid = 1'b1;
        free_query_slot  = key_slot_t'(free_slot);
        if (free_quiet >= 2) begin
          free_query_valid = 1'b0;
          inval_valid = 1'b1;
          inval_slot = key_slot_t'(free_slot);
          inval_hold = 1'b1;
          inval_hold_slot = inval_slot;
          free_state = FREE_WAIT_DONE;
        end
      end
      default: ;
    endcase
    if (free_state != FREE_IDLE && cycle - free_started > 20000) begin
      fail($sformatf("free of slot %0d did not finish", free_slot));
      free_state = FREE_IDLE;
      slot_freeing[free_slot] = 1'b0;
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      drive_key_store();
      drive_free();
      drive_scheduler();
      drive_modes();
      drive_unpins();
      drive_h_reads();
    end else begin
      pin_req_valid = 1'b0;
      commit_enable = 1'b0;
      key_rd_ready = 1'b0;
      key_rd_data_valid = 1'b0;
      inval_valid = 1'b0;
      inval_hold = 1'b0;
      free_query_valid = 1'b0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        pipe_in_slot[p] = random_slot_tags();
        pipe_in_block[p] = random_block();
        pipe_in_side[p] = random_block();
        unpin_valid[p] = 1'b0;
        h_rd_entry[p] = '0;
      end
    end
  end

  // checks at the rising edge, on the values of the cycle that ends
  function automatic void check_grant();
    int c;
    int e;
    observed_ack = pin_ack;
    observed_entry = int'(pin_entry);
    observed_commit = pin_commit;
    if (!pin_req_valid) begin
      if (pin_ack) fail("acknowledge without a request");
      return;
    end
    if (!pin_commit) return;
    e = int'(pin_entry);
    if (e >= CACHE_ENTRIES) begin
      fail($sformatf("pin entry %0d out of range", e));
      return;
    end
    c = last_request;
    if (entry_pins[e] > 0 && entry_slot[e] != int'(pin_req_slot)) begin
      fail($sformatf(
           "entry %0d pinned for slot %0d was given to slot %0d", e, entry_slot[e], pin_req_slot));
    end
    for (int j = 0; j < CACHE_ENTRIES; j++) begin
      if (j != e && entry_pins[j] > 0 && entry_slot[j] == int'(pin_req_slot) &&
          !entry_refused[j]) begin
        fail($sformatf("slot %0d pinned in entry %0d was given entry %0d", pin_req_slot, j, e));
      end
    end
    if (slot_freeing[pin_req_slot] && free_state >= FREE_INVAL) begin
      fail($sformatf("pin of slot %0d while it is invalidated", pin_req_slot));
    end
    if (entry_pins[e] == 0) begin
      entry_slot[e] = int'(pin_req_slot);
      entry_key[e] = slot_key[pin_req_slot];
      entry_tenant[e] = int'(pin_req_tenant);
    end
    entry_pins[e]++;
    grants++;
    if (c >= 0) begin
      chunk_state[c] = CHUNK_ACTIVE;
      chunk_entry[c] = e;
      chunk_key[c] = entry_key[e];
      chunk_granted[c] = cycle;
      if (chunk_hold[c] && hold_cycles_max > 0) begin
        chunk_release[c] = cycle + $urandom_range(hold_cycles_max, 1);
      end
    end
    // pinned entries of a tenant never exceed its cap
    if (cap_checked && tenant_cap[pin_req_tenant] != 0) begin
      int pinned;
      pinned = 0;
      for (int j = 0; j < CACHE_ENTRIES; j++) begin
        if (entry_pins[j] > 0 && entry_tenant[j] == int'(pin_req_tenant)) pinned++;
      end
      if (pinned > tenant_cap[pin_req_tenant]) begin
        fail($sformatf(
             "tenant %0d holds %0d pinned entries over its cap of %0d",
             pin_req_tenant,
             pinned,
             tenant_cap[pin_req_tenant]
             ));
      end
    end
  endfunction

  function automatic void check_exits();
    for (int p = 0; p < NUM_PIPES; p++) begin
      exit_t item;
      if (expect_q[p].size() != 0 && expect_q[p][0].cycle < cycle) begin
        fail($sformatf("pipe %0d lost the slot due in cycle %0d", p, expect_q[p][0].cycle));
        void'(expect_q[p].pop_front());
      end
      if (!pipe_out_slot[p].valid) begin
        if (expect_q[p].size() != 0 && expect_q[p][0].cycle == cycle) begin
          fail($sformatf("pipe %0d: no slot where one was due", p));
          void'(expect_q[p].pop_front());
        end else begin
          idles_checked++;
        end
        continue;
      end
      if (expect_q[p].size() == 0 || expect_q[p][0].cycle != cycle) begin
        fail($sformatf("pipe %0d: unexpected slot at the exit", p));
        continue;
      end
      item = expect_q[p].pop_front();
      if (pipe_out_slot[p] != item.slot) begin
        fail($sformatf("pipe %0d: slot tags %p, expected %p", p, pipe_out_slot[p], item.slot));
      end
      if (pipe_out_side[p] != item.side) begin
        fail($sformatf("pipe %0d: side word %h, expected %h", p, pipe_out_side[p], item.side));
      end
      if (item.check_block) begin
        blocks_checked++;
        if (pipe_out_block[p] != item.block) begin
          fail($sformatf(
               "pipe %0d: block %h, expected %h (chunk %0d slot %0d %s)",
               p,
               pipe_out_block[p],
               item.block,
               item.chunk,
               item.slot.key_slot,
               item.slot.decrypt ? "decrypt" : "encrypt"
               ));
        end
      end else begin
        marks_checked++;
      end
      if (item.chunk >= 0 && item.slot.chunk_last) begin
        unpin_q[p].push_back(chunk_entry[item.chunk]);
        chunk_state[item.chunk] = CHUNK_DONE;
        chunks_done++;
        last_progress = cycle;
      end
    end
  endfunction

  function automatic void check_unpins();
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (unpin_valid[p]) begin
        int e;
        e = int'(unpin_entry[p]);
        if (entry_pins[e] == 0) fail($sformatf("testbench unpinned entry %0d with no pins", e));
        else entry_pins[e]--;
      end
    end
  endfunction

  // o_h shows the entry asked for in the cycle before
  function automatic void check_h();
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (h_check_entry[p] >= 0) begin
        h_checked++;
        h_seen[h_check_entry[p]] = 1'b1;
        if (h[p] != vector_h(h_check_key[p])) begin
          fail($sformatf(
               "H of entry %0d is %h, expected %h", h_check_entry[p], h[p], vector_h(h_check_key[p])
               ));
        end
      end
      if (h_check_zero[p]) begin
        h_checked++;
        if (h[p] != '0) fail($sformatf("H is %h after invalidation", h[p]));
      end
      h_check_entry[p] = h_pending_entry[p];
      h_check_key[p]   = h_pending_key[p];
      h_check_zero[p]  = h_pending_zero[p];
    end
  endfunction

  function automatic void check_busy();
    logic [NUM_TENANTS-1:0] expected;
    expected = '0;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (entry_pins[e] > 0) expected[entry_tenant[e]] = 1'b1;
    end
    if (tenant_busy != expected) begin
      fail($sformatf("tenant busy %h, pins held by %h", tenant_busy, expected));
    end
  endfunction

  function automatic void sample_key_store();
    if (key_rd_valid && key_rd_ready) begin
      if (int'(key_rd_slot) >= SLOTS) begin
        fail($sformatf("key read of slot %0d out of range", key_rd_slot));
      end else begin
        if (slot_freeing[key_rd_slot] && free_state >= FREE_INVAL) begin
          fail($sformatf("key read of slot %0d during its invalidation", key_rd_slot));
        end
        key_busy = 1'b1;
        key_delay = $urandom_range(2);
        key_slot_read = int'(key_rd_slot);
        key_reads++;
        // the key store answers only the slot's owner
        key_refused = key_rd_tenant != tenant_t'(slot_tenant[key_rd_slot]);
        if (key_refused) begin
          key_refusals++;
          if (!refusals_expected) begin
            fail(
                $sformatf(
                "fill of slot %0d for tenant %0d, which does not own it", key_rd_slot, key_rd_tenant
                ));
          end
        end
      end
    end
  endfunction

  function automatic void sample_free();
    if (free_query_valid && manual_query_slot >= 0) begin
      if (query_cycles > 0 && !free_busy) begin
        fail($sformatf("free busy low while slot %0d is pinned", manual_query_slot));
      end
      query_cycles++;
    end else if (free_query_valid) begin
      free_quiet = free_busy ? 0 : free_quiet + 1;
    end
    if (inval_valid) begin
      invalidations++;
      free_state = FREE_WAIT_DONE;
    end else if (free_state == FREE_WAIT_DONE && inval_done) begin
      slot_key[free_slot] = new_key_index(slot_key[free_slot]);
      slot_freeing[free_slot] = 1'b0;
      free_state = FREE_IDLE;
    end else if (inval_done) begin
      fail("invalidation done without a request");
    end
  endfunction

  function automatic void release_holds();
    for (int c = 0; c < CHUNKS; c++) begin
      if (chunk_state[c] == CHUNK_ACTIVE && chunk_hold[c] && chunk_release[c] != 0 &&
          cycle >= chunk_release[c]) begin
        chunk_hold[c] = 1'b0;
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      check_busy();
      check_grant();
      check_exits();
      check_unpins();
      check_h();
      sample_key_store();
      sample_free();
      release_holds();
    end
  end

  // phase helpers
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic begin_phase(input string name);
    phase_name = name;
    phase_errors = 0;
    last_progress = cycle;
  endtask

  task automatic end_phase(input string detail);
    if (phase_errors == 0) $display("PASS %s: %s", phase_name, detail);
    else $display("FAIL %s: %0d errors", phase_name, phase_errors);
  endtask

  // waits until every chunk has left the pipes and every pin is returned
  task automatic drain_traffic();
    longint start;
    start = cycle;
    forever begin
      bit busy;
      @(negedge clk);
      busy = (count_state(CHUNK_PENDING) != 0) || (count_state(CHUNK_ACTIVE) != 0);
      for (int p = 0; p < NUM_PIPES; p++) begin
        busy = busy || unpin_q[p].size() != 0 || inject_q[p].size() != 0;
        foreach (expect_q[p][i]) begin
          busy = busy || expect_q[p][i].chunk >= 0 || expect_q[p][i].check_block;
        end
      end
      for (int e = 0; e < CACHE_ENTRIES; e++) begin
        busy = busy || entry_pins[e] != 0;
      end
      busy = busy || free_state != FREE_IDLE;
      if (!busy) break;
      if (cycle - last_progress > STALL_LIMIT || cycle - start > PHASE_LIMIT) begin
        fail($sformatf(
             "no progress: %0d pending, %0d active chunks, free state %s",
             count_state(
                 CHUNK_PENDING
             ),
             count_state(
                 CHUNK_ACTIVE
             ),
             free_state.name()
             ));
        for (int p = 0; p < NUM_PIPES; p++) begin
          $display("  pipe %0d: %0d expected, %0d unpins, %0d injected", p, expect_q[p].size(),
                   unpin_q[p].size(), inject_q[p].size());
        end
        for (int e = 0; e < CACHE_ENTRIES; e++) begin
          if (entry_pins[e] != 0) $display("  entry %0d: %0d pins", e, entry_pins[e]);
        end
        for (int c = 0; c < CHUNKS; c++) begin
          if (chunk_state[c] == CHUNK_PENDING || chunk_state[c] == CHUNK_ACTIVE) begin
            $display("  chunk %0d state %s slot %0d tenant %0d entry %0d hold %0d", c,
                     chunk_state[c].name(), chunk_slot[c], chunk_tenant[c], chunk_entry[c],
                     chunk_hold[c]);
          end
        end
        break;
      end
    end
    wait_cycles(4);
    if (tenant_busy != '0) fail($sformatf("tenant busy %h with no pins", tenant_busy));
  endtask

  // one request driven by the phase itself, with the scheduler model off
  task automatic request_pin(input int c, input bit commit, output bit acked, output int entry);
    @(posedge clk);
    #1;
    manual_request = c;
    manual_commit  = commit;
    @(posedge clk);
    #1;
    acked = observed_ack;
    entry = observed_entry;
  endtask

  task automatic inject(input int p, input slot_t tags, input block_t block,
                        input block_t expected);
    exit_t item;
    item.slot = tags;
    item.block = expected;
    item.check_block = 1'b1;
    item.chunk = -1;
    item.side = '0;
    inject_q[p].push_back(item);
    inject_block_q[p].push_back(block);
  endtask

  task automatic pin_until_acked(input int c, input int limit, output int entry);
    bit acked;
    for (int i = 0; i < limit; i++) begin
      request_pin(c, 1'b1, acked, entry);
      if (acked) return;
    end
    fail($sformatf("chunk %0d of slot %0d not acknowledged in %0d cycles", c, chunk_slot[c], limit
         ));
    entry = -1;
  endtask

  task automatic wait_ready(input int entry, input int limit);
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (entry_ready[entry]) return;
    end
    fail($sformatf("entry %0d not ready after %0d cycles", entry, limit));
  endtask

  task automatic set_caps(input bit random_caps);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      int choice;
      choice = $urandom_range(5);
      tenant_cap[t] = 0;
      if (random_caps) begin
        case (choice)
          0: tenant_cap[t] = 1;
          1: tenant_cap[t] = 2;
          2: tenant_cap[t] = 3;
          3: tenant_cap[t] = 8;
          default: tenant_cap[t] = 0;
        endcase
      end
      tenant_cap_cache[t] = CAP_CACHE_W'(tenant_cap[t]);
    end
  endtask

  task automatic manual_mode();
    auto_schedule = 1'b0;
    auto_free = 1'b0;
    auto_modes = 1'b1;
    idle_percent = 10;
    hold_cycles_max = 0;
  endtask

  // The reset changes just after a rising edge, so the drivers see it settled.
  task automatic do_reset(input int length);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    reset_model();
    repeat (length) @(posedge clk);
    #1;
    rst_n = 1'b1;
    resets++;
  endtask

  // phases
  task automatic phase_first_access();
    int     c_encrypt;
    int     c_decrypt;
    int     entry;
    longint start;
    longint fill_time;
    begin_phase("first_access_after_reset");
    manual_mode();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(posedge clk);
    #1;
    // the request is in the first cycle after the reset
    c_encrypt = create_chunk(0, 1'b0, 2, 0, 1'b0);
    c_decrypt = create_chunk(0, 1'b1, 2, NUM_PIPES - 1, 1'b0);
    rst_n = 1'b1;
    resets++;
    manual_request = c_encrypt;
    manual_commit  = 1'b1;
    @(posedge clk);
    #1;
    if (!observed_ack) fail("no acknowledge for the first request after reset");
    entry = observed_entry;
    start = cycle;
    pin_until_acked(c_decrypt, 10, entry);
    wait_ready(entry, 100);
    fill_time = cycle - start;
    if (fill_time > 50) fail($sformatf("fill took %0d cycles", fill_time));
    drain_traffic();
    end_phase($sformatf(
              "first request acknowledged, entry %0d ready %0d cycles later", entry, fill_time));
  endtask

  // the standard's example, the ciphertext typed in from the standard
  task automatic phase_standard_example();
    int    entry;
    int    c;
    int    blocks_before;
    slot_t tags;
    begin_phase("standard_example");
    manual_mode();
    auto_modes = 1'b0;
    if (vector_key(slot_key[0]) != EXAMPLE_KEY) fail("slot 0 does not hold the example key");
    c = create_chunk(0, 1'b0, 1, 0, 1'b0);
    pin_until_acked(c, 10, entry);
    wait_ready(entry, 100);
    blocks_before = blocks_checked;
    for (int p = 0; p < NUM_PIPES; p++) begin
      tags = '0;
      tags.valid = 1'b1;
      tags.entry = entry_t'(entry);
      tags.kind = KIND_DATA;
      inject(p, tags, EXAMPLE_KEY, EXAMPLE_CIPHERTEXT);
      tags.decrypt = 1'b1;
      tags.chunk_last = 1'b1;
      inject(p, tags, EXAMPLE_CIPHERTEXT, EXAMPLE_KEY);
    end
    wait_cycles(LATENCY + 4);
    if (blocks_checked - blocks_before != 2 * NUM_PIPES)
      fail("example blocks did not leave the pipes");
    unpin_q[0].push_back(entry);
    chunk_state[c] = CHUNK_DONE;
    auto_modes = 1'b1;
    drain_traffic();
    end_phase($sformatf("%h encrypts to %h and back on every pipe", EXAMPLE_KEY, EXAMPLE_CIPHERTEXT
              ));
  endtask

  // a second request for a key whose fill runs hits the filling entry
  task automatic phase_fill_race();
    int first;
    int second;
    int entry;
    int again;
    bit acked;
    int raced;
    begin_phase("fill_racing_pins");
    manual_mode();
    raced = 0;
    for (int round = 0; round < 6; round++) begin
      int slot;
      slot   = 1 + round;
      first  = create_chunk(slot, round[0], 3, round % NUM_PIPES, 1'b0);
      second = create_chunk(slot, !round[0], 3, (round + 1) % NUM_PIPES, 1'b0);
      pin_until_acked(first, 40, entry);
      request_pin(second, 1'b1, acked, again);
      if (!acked) fail("second request for a filling key not acknowledged");
      if (acked && again != entry) begin
        fail($sformatf("second request got entry %0d, not %0d", again, entry));
      end
      if (acked && !entry_ready[entry]) raced++;
      drain_traffic();
    end
    if (raced == 0) fail("no request met a filling entry");
    end_phase($sformatf("%0d requests met a filling entry and shared it", raced));
  endtask

  // every entry pinned by its own key, H checked, then a drain for one more key
  task automatic phase_draining();
    int held    [CACHE_ENTRIES];
    int entries [CACHE_ENTRIES];
    int extra;
    int again;
    int other;
    int entry;
    int seen;
    bit acked;
    int drained;
    begin_phase("draining_victim");
    manual_mode();
    do_reset(2);
    for (int i = 0; i < CACHE_ENTRIES; i++) begin
      held[i] = create_chunk(8 + i, i[0], 2, i % NUM_PIPES, 1'b1);
      pin_until_acked(held[i], 20, entries[i]);
    end
    for (int i = 0; i < CACHE_ENTRIES; i++) begin
      for (int j = 0; j < i; j++) begin
        if (entries[i] == entries[j]) begin
          fail($sformatf("keys %0d and %0d share entry %0d", i, j, entries[i]));
        end
      end
      wait_ready(entries[i], 40 * CACHE_ENTRIES);
    end

    // H of every entry through the random reads of both ports
    for (int e = 0; e < CACHE_ENTRIES; e++) h_seen[e] = 1'b0;
    wait_cycles(40 * CACHE_ENTRIES);
    seen = 0;
    for (int e = 0; e < CACHE_ENTRIES; e++) seen += h_seen[e];
    if (seen != CACHE_ENTRIES) fail($sformatf("H read for %0d entries only", seen));

    // one key more than entries: refused, and the oldest entry starts to drain
    extra = create_chunk(8 + CACHE_ENTRIES, 1'b0, 2, 0, 1'b0);
    request_pin(extra, 1'b1, acked, entry);
    if (acked) fail("a key was acknowledged with every entry pinned");
    again = create_chunk(8, 1'b1, 1, 0, 1'b0);
    other = create_chunk(9, 1'b0, 1, NUM_PIPES - 1, 1'b0);
    for (int i = 0; i < 20; i++) begin
      request_pin(again, 1'b1, acked, entry);
      if (acked) fail("the draining entry's old key was acknowledged");
    end
    request_pin(other, 1'b1, acked, entry);
    if (!acked || entry != entries[1]) fail("a pinned key that does not drain was refused");

    // the drained entry goes to the waiting key
    chunk_hold[held[0]] = 1'b0;
    pin_until_acked(extra, 400, drained);
    if (drained != entries[0]) begin
      fail($sformatf("waiting key got entry %0d, the drained entry is %0d", drained, entries[0]));
    end
    for (int i = 1; i < CACHE_ENTRIES; i++) chunk_hold[held[i]] = 1'b0;
    auto_schedule   = 1'b1;
    request_percent = 100;
    commit_percent  = 100;
    drain_traffic();
    end_phase($sformatf(
              "H of %0d entries checked, the waiting key took drained entry %0d", seen, drained));
  endtask

  // A tenant at cap 1 with two keys. The other key waits for the drain, and once it is
  // abandoned the hold on the entry lapses.
  task automatic phase_tenant_cap();
    int     t;
    int     first;
    int     second;
    int     third;
    int     entry;
    int     other_entry;
    bit     acked;
    longint start;
    longint lapsed;
    begin_phase("tenant_cache_cap");
    manual_mode();
    do_reset(2);
    set_caps(1'b0);
    t = tenant_of_slot(3);
    tenant_cap[t] = 1;
    tenant_cap_cache[t] = 1;
    cap_checked = 1'b1;
    wait_cycles(2);
    first = create_chunk(3, 1'b0, 2, 0, 1'b1);
    pin_until_acked(first, 40, entry);
    second = create_chunk(3 + TENANTS, 1'b1, 2, NUM_PIPES - 1, 1'b0);
    request_pin(second, 1'b1, acked, other_entry);
    if (acked) fail("a tenant at its cap got a second entry");
    chunk_hold[first] = 1'b0;
    pin_until_acked(second, 400, other_entry);
    if (other_entry != entry) begin
      fail($sformatf("tenant moved from entry %0d to %0d under cap 1", entry, other_entry));
    end
    drain_traffic();

    // the entry is held for a key that asks no more, then released
    first = create_chunk(3, 1'b0, 1, 0, 1'b1);
    pin_until_acked(first, 400, entry);
    wait_ready(entry, 100);
    second = create_chunk(3 + TENANTS, 1'b0, 1, 0, 1'b0);
    request_pin(second, 1'b1, acked, other_entry);
    if (acked) fail("a tenant at its cap got a second entry");
    chunk_state[second] = CHUNK_FREE;
    chunk_hold[first]   = 1'b0;
    drain_traffic();
    third = create_chunk(3, 1'b1, 1, 0, 1'b0);
    start = cycle;
    pin_until_acked(third, 3 * HOLD_CYCLES + 200, other_entry);
    lapsed = cycle - start;
    if (lapsed < HOLD_CYCLES / 2) fail("an entry held for its reserved key was taken early");
    drain_traffic();

    // random traffic with every tenant capped
    set_caps(1'b1);
    for (int k = 0; k < TENANTS; k++) begin
      if (tenant_cap[k] == 0) begin
        tenant_cap[k] = 1 + k % 2;
        tenant_cap_cache[k] = CAP_CACHE_W'(tenant_cap[k]);
      end
    end
    wait_cycles(2);
    auto_schedule   = 1'b1;
    request_percent = 90;
    commit_percent  = 90;
    hold_cycles_max = 150;
    for (int i = 0; i < 400; i++) begin
      while (count_state(
          CHUNK_PENDING
      ) + count_state(
          CHUNK_ACTIVE
      ) >= 24) begin
        @(negedge clk);
        if (cycle - last_progress > STALL_LIMIT) break;
      end
      void'(create_chunk(
          $urandom_range(
              SLOTS - 1
          ),
          1'($urandom),
          $urandom_range(
              6
          ),
          $urandom_range(
              NUM_PIPES - 1
          ),
          $urandom_range(
              99) < 30
      ));
    end
    drain_traffic();
    cap_checked = 1'b0;
    set_caps(1'b0);
    end_phase($sformatf("cap 1 kept, an abandoned hold lapsed after %0d cycles", lapsed));
  endtask

  // an invalidated entry is zeroed: not ready, H zero, and all round keys zero
  task automatic phase_invalidation();
    int    c;
    int    entry;
    int    slot;
    int    blocks_before;
    slot_t tags;
    begin_phase("invalidation");
    manual_mode();
    slot = 5;

    // free busy while the slot is pinned
    c = create_chunk(slot, 1'b0, 2, 0, 1'b1);
    pin_until_acked(c, 40, entry);
    query_cycles = 0;
    manual_query_slot = slot;
    wait_cycles(40);
    manual_query_slot = -1;
    chunk_hold[c] = 1'b0;
    drain_traffic();

    // free sequence and zero checks
    free_slot = slot;
    slot_freeing[slot] = 1'b1;
    free_started = cycle;
    free_quiet = 0;
    free_state = FREE_QUERY;
    while (free_state != FREE_IDLE) begin
      @(negedge clk);
      if (cycle - free_started > 2000) begin
        fail("invalidation did not complete");
        break;
      end
    end
    auto_modes = 1'b0;
    if (entry_ready[entry]) fail($sformatf("entry %0d still ready after invalidation", entry));
    h_zero_entry  = entry;
    blocks_before = blocks_checked;
    for (int d = 0; d < 2; d++) begin
      tags = '0;
      tags.valid = 1'b1;
      tags.entry = entry_t'(entry);
      tags.decrypt = 1'(d);
      tags.kind = KIND_DATA;
      inject(0, tags, vector_input(0, d), vector_zero_keys(d));
    end
    wait_cycles(LATENCY + 4);
    h_zero_entry = -1;
    if (blocks_checked - blocks_before != 2) fail("zero-key blocks did not leave the pipe");
    auto_modes = 1'b1;

    // the slot now holds another key
    c = create_chunk(slot, 1'b1, 4, NUM_PIPES - 1, 1'b0);
    pin_until_acked(c, 40, entry);
    drain_traffic();
    end_phase($sformatf(
              "busy for %0d query cycles, entry %0d zeroed, new key used", query_cycles, entry));
  endtask

  // the freed slot's idle entry is the victim of a miss in the cycle the invalidation arrives
  // A fill for a tenant that does not own the slot is refused. The entry drops
  // its tag, keeps its pin until the chunk's end marker, and the owner's next
  // pin of the slot misses and fills under the owner.
  task automatic phase_refused_fill();
    int    c_wrong;
    int    c_owner;
    int    entry;
    int    entry_owner;
    int    slot;
    int    blocks_before;
    exit_t item;
    begin_phase("refused fill");
    manual_mode();
    refusals_expected = 1'b1;

    // a slot the cache does not hold, so the wrong tenant's pin misses
    slot = -1;
    for (int s = 0; s < SLOTS && slot < 0; s++) begin
      bit cached;
      cached = 1'b0;
      for (int e = 0; e < CACHE_ENTRIES; e++) begin
        if ((u_keycache.valid_r[e] && int'(u_keycache.tag_r[e]) == s) ||
            (u_keycache.draining_r[e] && int'(u_keycache.reserve_slot_r[e]) == s)) begin
          cached = 1'b1;
        end
      end
      if (!cached) slot = s;
    end
    if (slot < 0) fail("no slot outside the cache");
    c_wrong = create_chunk(slot, 1'b0, 2, 0, 1'b1);
    chunk_tenant[c_wrong] = (slot_tenant[slot] + 1) % NUM_TENANTS;
    pin_until_acked(c_wrong, 40, entry);
    for (int i = 0; i < 200 && !entry_refused[entry]; i++) @(negedge clk);
    if (!entry_refused[entry] || entry_ready[entry]) begin
      fail($sformatf(
           "refused fill left entry %0d refused %0b ready %0b",
           entry,
           entry_refused[entry],
           entry_ready[entry]
           ));
    end
    if (u_keycache.valid_r[entry]) fail("refused entry kept its tag");

    // the owner misses and fills its own entry
    c_owner = create_chunk(slot, 1'b1, 3, NUM_PIPES - 1, 1'b0);
    blocks_before = blocks_checked;
    pin_until_acked(c_owner, 40, entry_owner);
    if (entry_owner == entry) fail("the owner's pin hit the refused entry");
    wait_ready(entry_owner, 200);
    if (entry_refused[entry_owner]) fail("the owner's entry is refused");

    // the refused chunk ends with its marker alone
    item = '{default: '0};
    item.slot.valid = 1'b1;
    item.slot.kind = KIND_MARK;
    item.slot.chunk_last = 1'b1;
    item.slot.entry = entry_t'(entry);
    item.slot.key_slot = key_slot_t'(slot);
    item.slot.tenant = tenant_t'(chunk_tenant[c_wrong]);
    item.chunk = c_wrong;
    item.check_block = 1'b0;
    inject_q[0].push_back(item);
    inject_block_q[0].push_back('0);
    drain_traffic();
    if (blocks_checked - blocks_before < 3) fail("the owner's blocks did not leave the pipe");
    if (!entry_refused[entry]) fail("refused bit cleared before the entry was taken again");
    refusals_expected = 1'b0;
    end_phase($sformatf("entry %0d refused, owner filled entry %0d", entry, entry_owner));
  endtask

  task automatic phase_invalidation_race();
    int held   [CACHE_ENTRIES];
    int entries[CACHE_ENTRIES];
    int c;
    int entry;
    bit acked;
    begin_phase("invalidation_racing_victim");
    manual_mode();
    do_reset(2);
    for (int i = 0; i < CACHE_ENTRIES; i++) begin
      held[i] = create_chunk(16 + i, i[0], 1, i % NUM_PIPES, 1'b0);
      pin_until_acked(held[i], 40, entries[i]);
      drain_traffic();
    end
    free_slot = 16;
    slot_freeing[16] = 1'b1;
    free_started = cycle;
    free_state = FREE_WAIT_DONE;
    c = create_chunk(16 + CACHE_ENTRIES, 1'b1, 3, 0, 1'b0);
    @(posedge clk);
    #1;
    manual_inval_slot = 16;
    manual_request = c;
    manual_commit = 1'b1;
    @(posedge clk);
    #1;
    acked = observed_ack;
    entry = observed_entry;
    if (!acked || entry != entries[0]) begin
      fail($sformatf("the miss was not given the freed slot's entry %0d", entries[0]));
    end
    while (free_state != FREE_IDLE) begin
      @(negedge clk);
      if (cycle - free_started > 2000) begin
        fail("invalidation did not complete");
        break;
      end
    end
    drain_traffic();
    // the freed slot with its new key, and the new key of the victim, on both pipes
    for (int i = 0; i < 4; i++) begin
      void'(create_chunk(16, 1'(i), 2, i % NUM_PIPES, 1'b0));
      void'(create_chunk(16 + CACHE_ENTRIES, 1'(i), 2, (i + 1) % NUM_PIPES, 1'b0));
    end
    auto_schedule   = 1'b1;
    request_percent = 100;
    commit_percent  = 100;
    drain_traffic();
    end_phase($sformatf("entry %0d taken and zeroed in the same cycle, then filled", entry));
  endtask

  task automatic random_traffic(input int count, input bit with_reset);
    int reset_at;
    reset_at = with_reset ? $urandom_range(count * 3 / 4, count / 4) : -1;
    auto_schedule = 1'b1;
    auto_modes = 1'b1;
    auto_free = 1'b1;
    free_percent = 3;
    for (int i = 0; i < count; i++) begin
      int slot;
      int limit;
      if (i % 500 == 0) begin
        idle_percent = $urandom_range(30);
        request_percent = 50 + $urandom_range(50);
        commit_percent = 70 + $urandom_range(30);
        hold_percent = $urandom_range(40);
        hold_cycles_max = 20 + $urandom_range(300);
      end
      limit = 8 + $urandom_range(40);
      while (count_state(
          CHUNK_PENDING
      ) + count_state(
          CHUNK_ACTIVE
      ) >= limit) begin
        @(negedge clk);
        if (cycle - last_progress > STALL_LIMIT) begin
          fail("random traffic stalled");
          return;
        end
      end
      if (i == reset_at) begin
        do_reset($urandom_range(5, 1));
        // first access right after the reset
        auto_schedule = 1'b1;
        last_progress = cycle;
      end
      slot = $urandom_range(SLOTS - 1);
      if (slot_freeing[slot]) continue;
      void'(create_chunk(
          slot,
          1'($urandom),
          $urandom_range(
              16
          ),
          $urandom_range(
              NUM_PIPES - 1
          ),
          $urandom_range(
              99) < hold_percent
      ));
    end
    auto_free = 1'b0;
    drain_traffic();
  endtask

  task automatic phase_random();
    int blocks_before;
    begin_phase("random_traffic");
    set_caps(1'b0);
    blocks_before = blocks_checked;
    random_traffic(RANDOM_CHUNKS, 1'b0);
    end_phase($sformatf(
              "%0d chunks, %0d blocks checked", RANDOM_CHUNKS, blocks_checked - blocks_before));
  endtask

  task automatic phase_random_caps_reset();
    int blocks_before;
    begin_phase("reset_in_traffic");
    // caps apply to entries taken from now on, so the cache starts empty
    do_reset(3);
    set_caps(1'b1);
    cap_checked   = 1'b1;
    blocks_before = blocks_checked;
    random_traffic(RANDOM_CHUNKS / 2, 1'b1);
    cap_checked = 1'b0;
    set_caps(1'b0);
    end_phase($sformatf("reset in traffic, %0d blocks checked", blocks_checked - blocks_before));
  endtask

  initial begin
    string path;
    errors = 0;
    cycle = 0;
    blocks_checked = 0;
    marks_checked = 0;
    idles_checked = 0;
    h_checked = 0;
    grants = 0;
    invalidations = 0;
    resets = 0;
    key_reads = 0;
    chunks_done = 0;
    chunks_created = 0;
    phase_name = "setup";
    rst_n = 1'b0;
    pin_req_valid = 1'b0;
    commit_enable = 1'b0;
    key_rd_ready = 1'b0;
    key_rd_data_valid = 1'b0;
    key_rd_error = 1'b0;
    key_refusals = 0;
    refusals_expected = 1'b0;
    inval_valid = 1'b0;
    free_query_valid = 1'b0;
    auto_schedule = 1'b0;
    auto_modes = 1'b0;
    auto_free = 1'b0;
    cap_checked = 1'b0;
    request_percent = 100;
    commit_percent = 100;
    idle_percent = 10;
    hold_percent = 0;
    hold_cycles_max = 100;
    free_percent = 0;
    next_key = 1;
    for (int p = 0; p < NUM_PIPES; p++) begin
      pipe_in_slot[p] = '0;
      pipe_in_block[p] = '0;
      pipe_in_side[p] = '0;
      unpin_valid[p] = 1'b0;
      unpin_entry[p] = '0;
      h_rd_entry[p] = '0;
    end
    set_caps(1'b0);
    reset_model();

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL setup: no +vectors=<file>");
      $display("TEST FAILED");
      $finish;
    end
    for (int i = 0; i < VECTOR_WORDS; i++) vectors[i] = 'x;
    $readmemh(path, vectors);
    vector_keys = int'(vectors[0][95:64]);
    vector_blocks = int'(vectors[0][63:32]);
    vector_zero_blocks = int'(vectors[0][31:0]);
    if (vectors[0][127:96] != VECTOR_MAGIC || vector_keys < SLOTS + 8 || vector_blocks < 2 ||
        vector_zero_blocks < 2 || key_base(
            vector_keys
        ) + vector_zero_blocks > VECTOR_WORDS || $isunknown(
            vectors[key_base(vector_keys)+vector_zero_blocks-1]
        )) begin
      $display("FAIL setup: vector file %s is missing or malformed", path);
      $display("TEST FAILED");
      $finish;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_key[s] = s;
      slot_tenant[s] = tenant_of_slot(s);
    end
    next_key = SLOTS;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    phase_first_access();
    phase_standard_example();
    phase_fill_race();
    phase_draining();
    phase_tenant_cap();
    phase_invalidation();
    phase_refused_fill();
    phase_invalidation_race();
    phase_random();
    phase_random_caps_reset();

    $display(
        "summary: %0d blocks, %0d marks, %0d idle exits, %0d H reads, %0d grants, %0d key reads, %0d invalidations, %0d resets, %0d cycles",
        blocks_checked, marks_checked, idles_checked, h_checked, grants, key_reads, invalidations,
        resets, cycle);
    if (errors == 0 && blocks_checked > 0 && h_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
