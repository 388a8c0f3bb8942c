module fv_ownership
  import vb_pkg::*;
#(
    parameter int unsigned CACHE_ENTRIES = 4,
    parameter int unsigned HANDLES       = 3,
    parameter int unsigned KEY_SLOT_W    = 2,
    parameter int unsigned OWNER_W       = 1,
    parameter int unsigned HOLD_CYCLES   = 4,
    parameter int unsigned SECTORS       = 2,
    localparam int unsigned HANDLE_W     = (HANDLES > 1) ? $clog2(HANDLES) : 1,
    localparam int unsigned SECTOR_W     = (SECTORS > 1) ? $clog2(SECTORS) : 1,
    localparam int unsigned OWNERS       = 2 ** OWNER_W
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    // admissions, pin requests and dropped chunks
    input logic                   i_start_valid,
    input logic [   HANDLE_W-1:0] i_start_handle,
    input logic [ KEY_SLOT_W-1:0] i_start_slot,
    input logic                   i_req_valid,
    input logic [   HANDLE_W-1:0] i_req_handle,
    input logic                   i_commit,
    input logic                   i_drop_valid,
    input logic [   HANDLE_W-1:0] i_drop_handle,
    // inline sectors, their parts and the port's tenant
    input logic [    OWNER_W-1:0] i_inline_tenant,
    input logic                   i_sector_start,
    input logic [   SECTOR_W-1:0] i_sector_index,
    input logic [ KEY_SLOT_W-1:0] i_sector_slot,
    input logic                   i_sector_end,
    input logic [   SECTOR_W-1:0] i_sector_end_index,
    input logic                   i_part_valid,
    input logic [   SECTOR_W-1:0] i_part_sector,
    input logic [   HANDLE_W-1:0] i_part_handle,
    // pipe input
    input logic                   i_issue_valid,
    input logic [   HANDLE_W-1:0] i_issue_handle,
    input logic                   i_issue_last,
    input logic                   i_issue_decrypt,
    // key store
    input logic                   i_free_valid,
    input logic [ KEY_SLOT_W-1:0] i_free_slot,
    input logic [    OWNER_W-1:0] i_free_owner,
    input logic                   i_key_rd_ready,
    input logic                   i_key_data_valid,
    // tweak key requests of chunk handles, and their key reads
    input logic                   i_tw_take,
    input logic [   HANDLE_W-1:0] i_tw_handle,
    input logic                   i_tw_read,
    input logic [CAP_CACHE_W-1:0] i_cap            [OWNERS]
);

  localparam int unsigned INDEX_W = (CACHE_ENTRIES > 1) ? $clog2(CACHE_ENTRIES) : 1;
  localparam int unsigned KEY_SLOTS = 2 ** KEY_SLOT_W;
  localparam int unsigned WAIT_CYCLES = 2;
  localparam int unsigned DRAIN_CYCLES = 1;
  localparam int unsigned PAIRS = (CACHE_ENTRIES > 1) ? CACHE_ENTRIES * (CACHE_ENTRIES - 1) / 2 : 1;

  typedef enum logic [1:0] {
    CHUNK_IDLE,
    CHUNK_WANT,
    CHUNK_PINNED,
    CHUNK_LAST
  } chunk_state_e;

  typedef enum logic [1:0] {
    SECTOR_IDLE,
    SECTOR_OPEN,
    SECTOR_ENDED
  } sector_state_e;

  typedef enum logic [2:0] {
    FREE_IDLE,
    FREE_WAIT,
    FREE_QUERY,
    FREE_ZERO,
    FREE_DRAIN,
    FREE_INVAL,
    FREE_SETTLE
  } free_state_e;

  // chunk handles and the owner map
  chunk_state_e                      chunk_state_r   [HANDLES];
  logic         [  KEY_SLOT_W-1:0]   chunk_slot_r    [HANDLES];
  logic         [     OWNER_W-1:0]   chunk_owner_r   [HANDLES];
  entry_t                            chunk_entry_r   [HANDLES];
  logic         [      HANDLES-1:0]  chunk_inline_r;
  logic         [     SECTOR_W-1:0]  chunk_sector_r  [HANDLES];
  logic         [     OWNER_W-1:0]   owner_r         [KEY_SLOTS];

  // inline sector records
  sector_state_e                     sector_state_r  [SECTORS];
  logic         [  KEY_SLOT_W-1:0]   sector_slot_r   [SECTORS];
  logic         [     OWNER_W-1:0]   sector_owner_r  [SECTORS];
  logic         [      SECTORS-1:0]  sector_parts;
  logic                              sector_start;
  logic                              sector_end;
  logic                              part_start;
  logic                              inline_match;
  logic                              inline_busy_r;

  // key store model
  free_state_e                       free_state_r;
  logic         [  KEY_SLOT_W-1:0]   free_slot_r;
  logic         [     OWNER_W-1:0]   free_owner_r;
  logic                              free_count_r;
  logic                              quiet_r;
  logic                              desc_busy_r;
  logic                              key_pending_r;
  logic                              key_refused_r;
  logic                              settle_r;

  // tweak requester
  logic                              tw_pending_r;
  logic         [  KEY_SLOT_W-1:0]   tw_slot_r;
  logic         [     OWNER_W-1:0]   tw_owner_r;
  logic         [    HANDLE_W-1:0]   tw_handle_r;
  logic                              tweak_handle_live_r;
  logic                              tw_take;
  logic                              tw_read;
  logic                              tweak_ok;
  logic                              fill_ok;
  logic                              lemma_tweak;

  // cache and pipe connections
  logic [NUM_TENANTS-1:0][CAP_CACHE_W-1:0] tenant_cap_cache;
  logic                              pin_req_valid;
  key_slot_t                         pin_req_slot;
  tenant_t                           pin_req_tenant;
  logic                              pin_ack;
  entry_t                            pin_entry;
  logic                              pin_commit;
  logic         [               0:0] unpin_valid;
  entry_t                            unpin_entry     [1];
  logic         [CACHE_ENTRIES-1:0]  entry_ready;
  logic         [  NUM_TENANTS-1:0]  cache_tenant_busy;
  entry_t                            rk_entry        [1]            [ROUNDS];
  logic                              rk_decrypt      [1]            [ROUNDS];
  word_t                             rk              [1]            [ROUNDS];
  entry_t                            h_rd_entry      [1];
  block_t                            h               [1];
  logic                              key_rd_valid;
  key_slot_t                         key_rd_slot;
  tenant_t                           key_rd_tenant;
  logic         [CACHE_ENTRIES-1:0]  entry_refused;
  logic                              free_query_valid;
  key_slot_t                         free_query_slot;
  logic                              free_busy;
  logic                              inval_valid;
  key_slot_t                         inval_slot;
  logic                              inval_done;
  slot_t                             pipe_in;
  slot_t                             pipe_out;
  block_t                            pipe_block;
  block_t                            pipe_side;

  // events of this cycle
  logic                              start;
  logic                              commit;
  logic                              drop;
  logic                              issue;
  logic                              exit_last;
  logic         [    HANDLE_W-1:0]   exit_handle;
  logic                              slot_freeing;
  logic                              desc_match;
  logic                              free_done;

  // slots in the pipe registers
  slot_t                             stage           [SM4_PIPE_LATENCY];

  // key store and cache views for the checks
  logic         [CACHE_ENTRIES-1:0]  entry_valid;
  logic         [CACHE_ENTRIES-1:0]  entry_filled;
  logic         [CACHE_ENTRIES-1:0]  entry_pending;
  logic         [CACHE_ENTRIES-1:0]  entry_filling;
  logic         [CACHE_ENTRIES-1:0]  entry_draining;
  logic         [CACHE_ENTRIES-1:0]  entry_zero;
  key_slot_t                         entry_tag       [CACHE_ENTRIES];
  tenant_t                           entry_owner     [CACHE_ENTRIES];
  key_slot_t                         entry_reserve_slot[CACHE_ENTRIES];
  tenant_t                           entry_reserve_tenant[CACHE_ENTRIES];
  logic         [               7:0] entry_pins      [CACHE_ENTRIES];
  logic                              cache_inval_pending;
  logic                              cache_inval_done;
  logic                              cache_fill_idle;
  logic                              cache_fill_run;
  entry_t                            cache_fill_entry;
  key_slot_t                         cache_fill_slot;
  tenant_t                           cache_fill_tenant;
  logic                              cache_fill_refused;
  logic                              iter_running;
  int unsigned                       iter_step;
  logic         [PAIRS-1:0]          order;
  logic                              query_prev_r;
  logic                              exit_ok;
  logic         [       ROUNDS-1:0]  read_ok;
  logic         [SM4_PIPE_LATENCY-1:0] lemma_stage;
  logic         [      HANDLES-1:0]  lemma_chunk;
  logic         [CACHE_ENTRIES-1:0]  lemma_entry;
  logic                              lemma_order;
  logic                              lemma_fill;
  logic                              lemma_free;
  logic         [      SECTORS-1:0]  lemma_sector;

  function automatic logic [INDEX_W-1:0] position(input entry_t entry);
    return INDEX_W'(entry);
  endfunction

  function automatic logic in_range(input entry_t entry);
    return 32'(entry) < CACHE_ENTRIES;
  endfunction

  function automatic logic handle_in_range(input logic [HANDLE_W-1:0] handle);
    return 32'(handle) < HANDLES;
  endfunction

  function automatic logic sector_in_range(input logic [SECTOR_W-1:0] sector);
    return 32'(sector) < SECTORS;
  endfunction

  // two tenants of the owner map with arbitrary caps
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_cap_cache[t] = '0;
      if (t < OWNERS) begin
        tenant_cap_cache[t] = i_cap[t];
      end
    end
  end

  // chunk events
  assign slot_freeing = (free_state_r != FREE_IDLE) && (free_slot_r == i_start_slot);
  assign start = i_start_valid && handle_in_range(i_start_handle) &&
      chunk_state_r[i_start_handle] == CHUNK_IDLE && !slot_freeing;

  assign pin_req_valid = i_req_valid && handle_in_range(i_req_handle) &&
      chunk_state_r[i_req_handle] == CHUNK_WANT;
  assign pin_req_slot = key_slot_t'(chunk_slot_r[i_req_handle]);
  assign pin_req_tenant = tenant_t'(chunk_owner_r[i_req_handle]);
  assign pin_commit = pin_req_valid && i_commit && pin_ack;
  assign commit = pin_commit;

  assign drop = i_drop_valid && handle_in_range(i_drop_handle) &&
      chunk_state_r[i_drop_handle] == CHUNK_WANT && !(commit && i_req_handle == i_drop_handle);

  // An inline sector is admitted on its first beat when the key check of the
  // slot passes for the port's tenant of that moment. Its parts then start as
  // chunks with that latched tenant and never look at the slot's owner again.
  assign sector_start = i_sector_start && sector_in_range(i_sector_index) &&
      sector_state_r[i_sector_index] == SECTOR_IDLE &&
      !((free_state_r != FREE_IDLE) && (free_slot_r == i_sector_slot)) &&
      owner_r[i_sector_slot] == i_inline_tenant;
  assign sector_end = i_sector_end && sector_in_range(i_sector_end_index) &&
      sector_state_r[i_sector_end_index] == SECTOR_OPEN;
  assign part_start = i_part_valid && sector_in_range(i_part_sector) &&
      handle_in_range(i_part_handle) && sector_state_r[i_part_sector] == SECTOR_OPEN &&
      chunk_state_r[i_part_handle] == CHUNK_IDLE && !(start && i_start_handle == i_part_handle);

  always_comb begin
    for (int r = 0; r < SECTORS; r++) begin
      sector_parts[r] = 1'b0;
      for (int c = 0; c < HANDLES; c++) begin
        if (chunk_state_r[c] != CHUNK_IDLE && chunk_inline_r[c] &&
            chunk_sector_r[c] == SECTOR_W'(r)) begin
          sector_parts[r] = 1'b1;
        end
      end
    end
  end

  // A record holds its slot against a free until its input has ended and no
  // part of it is left, as the port's busy answer does.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < SECTORS; r++) begin
        sector_state_r[r] <= SECTOR_IDLE;
      end
    end else begin
      for (int r = 0; r < SECTORS; r++) begin
        if (sector_state_r[r] == SECTOR_ENDED && !sector_parts[r]) begin
          sector_state_r[r] <= SECTOR_IDLE;
        end
        if (sector_end && i_sector_end_index == SECTOR_W'(r)) begin
          sector_state_r[r] <= SECTOR_ENDED;
        end
        if (sector_start && i_sector_index == SECTOR_W'(r)) begin
          sector_state_r[r] <= SECTOR_OPEN;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sector_start) begin
      sector_slot_r[i_sector_index]  <= i_sector_slot;
      sector_owner_r[i_sector_index] <= i_inline_tenant;
    end
  end

  always_comb begin
    inline_match = 1'b0;
    for (int r = 0; r < SECTORS; r++) begin
      if (sector_state_r[r] != SECTOR_IDLE && sector_slot_r[r] == free_slot_r) begin
        inline_match = 1'b1;
      end
    end
  end

  assign issue = i_issue_valid && handle_in_range(i_issue_handle) &&
      chunk_state_r[i_issue_handle] == CHUNK_PINNED && in_range(chunk_entry_r[i_issue_handle]) &&
      entry_ready[position(chunk_entry_r[i_issue_handle])];

  assign exit_last = pipe_out.valid && pipe_out.chunk_last;
  assign exit_handle = HANDLE_W'(pipe_out.job);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < HANDLES; c++) begin
        chunk_state_r[c] <= CHUNK_IDLE;
      end
    end else begin
      for (int c = 0; c < HANDLES; c++) begin
        if ((start && i_start_handle == HANDLE_W'(c)) ||
            (part_start && i_part_handle == HANDLE_W'(c))) begin
          chunk_state_r[c] <= CHUNK_WANT;
        end
        if (commit && i_req_handle == HANDLE_W'(c)) begin
          chunk_state_r[c] <= CHUNK_PINNED;
        end
        if (drop && i_drop_handle == HANDLE_W'(c)) begin
          chunk_state_r[c] <= CHUNK_IDLE;
        end
        if (issue && i_issue_last && i_issue_handle == HANDLE_W'(c)) begin
          chunk_state_r[c] <= CHUNK_LAST;
        end
        if (exit_last && exit_handle == HANDLE_W'(c)) begin
          chunk_state_r[c] <= CHUNK_IDLE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < HANDLES; c++) begin
      if (start && i_start_handle == HANDLE_W'(c)) begin
        chunk_slot_r[c]   <= i_start_slot;
        chunk_owner_r[c]  <= owner_r[i_start_slot];
        chunk_inline_r[c] <= 1'b0;
      end
      if (part_start && i_part_handle == HANDLE_W'(c)) begin
        chunk_slot_r[c]   <= sector_slot_r[i_part_sector];
        chunk_owner_r[c]  <= sector_owner_r[i_part_sector];
        chunk_inline_r[c] <= 1'b1;
        chunk_sector_r[c] <= i_part_sector;
      end
      if (commit && i_req_handle == HANDLE_W'(c)) begin
        chunk_entry_r[c] <= pin_entry;
      end
    end
  end

  // Key store free sequence, with its timing. The owner changes when the
  // cache entries of the slot are gone, as a later LOAD by another tenant would.
  assign free_query_valid = (free_state_r == FREE_QUERY);
  assign free_query_slot = key_slot_t'(free_slot_r);
  assign inval_slot = key_slot_t'(free_slot_r);
  assign free_done = (free_state_r == FREE_INVAL) && inval_done;

  // Host chunks are held by the descriptor side's busy answer, inline parts
  // only by their sector record.
  always_comb begin
    desc_match = 1'b0;
    for (int c = 0; c < HANDLES; c++) begin
      if (chunk_state_r[c] != CHUNK_IDLE && !chunk_inline_r[c] && chunk_slot_r[c] == free_slot_r) begin
        desc_match = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_state_r <= FREE_IDLE;
      free_count_r <= 1'b0;
      quiet_r <= 1'b0;
      desc_busy_r <= 1'b0;
      inline_busy_r <= 1'b0;
      settle_r <= 1'b0;
      inval_valid <= 1'b0;
      for (int s = 0; s < KEY_SLOTS; s++) begin
        owner_r[s] <= '0;
      end
    end else begin
      desc_busy_r <= free_query_valid && desc_match;
      inline_busy_r <= free_query_valid && inline_match;
      quiet_r <= 1'b0;
      unique case (free_state_r)
        FREE_IDLE: begin
          if (i_free_valid) begin
            free_state_r <= FREE_WAIT;
            free_slot_r  <= i_free_slot;
            free_owner_r <= i_free_owner;
            free_count_r <= 1'b0;
          end
        end
        FREE_WAIT: begin
          free_count_r <= 1'b1;
          if (free_count_r == 1'(WAIT_CYCLES - 1)) begin
            free_state_r <= FREE_QUERY;
          end
        end
        FREE_QUERY: begin
          quiet_r <= !(desc_busy_r || inline_busy_r || free_busy);
          if (quiet_r && !(desc_busy_r || inline_busy_r || free_busy)) begin
            free_state_r <= FREE_SETTLE;
            settle_r <= tw_pending_r && !tw_read;
          end
        end
        FREE_SETTLE: begin
          if (!settle_r) begin
            free_state_r <= FREE_ZERO;
          end
          if (tw_read) begin
            settle_r <= 1'b0;
          end
        end
        FREE_ZERO: begin
          free_state_r <= FREE_DRAIN;
          free_count_r <= 1'b0;
        end
        FREE_DRAIN: begin
          if (free_count_r == 1'(DRAIN_CYCLES - 1)) begin
            free_state_r <= FREE_INVAL;
            inval_valid  <= 1'b1;
          end
          free_count_r <= 1'b1;
        end
        default: begin
          if (inval_done) begin
            free_state_r <= FREE_IDLE;
            inval_valid <= 1'b0;
            owner_r[free_slot_r] <= free_owner_r;
          end
        end
      endcase
    end
  end

  // Key reads, answered after any delay. The key store refuses a read for a
  // tenant that does not own the slot, or of a slot that is being zeroed.
  function automatic logic read_allowed(input key_slot_t key_slot, input tenant_t tenant);
    return owned_slot(key_slot, tenant) && !(free_state_r inside {FREE_ZERO, FREE_DRAIN, FREE_INVAL} &&
                                             key_slot == key_slot_t'(free_slot_r));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_pending_r <= 1'b0;
      key_refused_r <= 1'b0;
    end else if (key_pending_r) begin
      key_pending_r <= !i_key_data_valid;
    end else begin
      key_pending_r <= key_rd_valid && i_key_rd_ready;
      key_refused_r <= !read_allowed(key_rd_slot, key_rd_tenant);
    end
  end

  assign fill_ok = !(key_rd_valid && i_key_rd_ready && !key_pending_r) ||
      read_allowed(key_rd_slot, key_rd_tenant);

  // One tweak request at a time. It takes the slot and owner of a chunk that
  // is not idle, and the chunk may end or be dropped while the request waits.
  assign tw_take = i_tw_take && !tw_pending_r && handle_in_range(i_tw_handle) &&
      chunk_state_r[i_tw_handle] != CHUNK_IDLE;
  assign tw_read = i_tw_read && tw_pending_r;
  assign tweak_ok = !tw_read || read_allowed(key_slot_t'(tw_slot_r), tenant_t'(tw_owner_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tw_pending_r <= 1'b0;
    end else if (tw_take) begin
      tw_pending_r <= 1'b1;
      tw_slot_r <= chunk_slot_r[i_tw_handle];
      tw_owner_r <= chunk_owner_r[i_tw_handle];
    end else if (tw_read) begin
      tw_pending_r <= 1'b0;
    end
  end

  // whether the chunk of the request is still the one that took it
  always_ff @(posedge i_clk) begin
    if (tw_take) begin
      tw_handle_r <= i_tw_handle;
      tweak_handle_live_r <= 1'b1;
    end else if ((drop && i_drop_handle == tw_handle_r) ||
                 (exit_last && exit_handle == tw_handle_r)) begin
      tweak_handle_live_r <= 1'b0;
    end
  end

  // units
  assign unpin_valid[0] = exit_last;
  assign unpin_entry[0] = pipe_out.entry;
  assign h_rd_entry[0] = '0;

  vb_keycache #(
      .NUM_PIPES    (1),
      .CACHE_ENTRIES(CACHE_ENTRIES),
      .HOLD_CYCLES  (HOLD_CYCLES)
  ) u_cache (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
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
      .o_tenant_busy      (cache_tenant_busy),
      .i_rk_entry         (rk_entry),
      .i_rk_decrypt       (rk_decrypt),
      .o_rk               (rk),
      .i_h_rd_entry       (h_rd_entry),
      .o_h                (h),
      .o_key_rd_valid     (key_rd_valid),
      .i_key_rd_ready     (i_key_rd_ready && !key_pending_r),
      .o_key_rd_slot      (key_rd_slot),
      .o_key_rd_tenant    (key_rd_tenant),
      .i_key_rd_data_valid(key_pending_r && i_key_data_valid),
      .i_key_rd_data      ({KEY_W{1'b0}}),
      .i_key_rd_error     (key_pending_r && key_refused_r),
      .i_inval_valid      (inval_valid),
      .i_inval_slot       (inval_slot),
      .o_inval_done       (inval_done),
      .i_free_query_valid (free_query_valid),
      .i_free_query_slot  (free_query_slot),
      .o_free_busy        (free_busy)
  );

  always_comb begin
    pipe_in = '0;
    pipe_in.valid = issue;
    pipe_in.job = job_t'(i_issue_handle);
    pipe_in.key_slot = key_slot_t'(chunk_slot_r[i_issue_handle]);
    pipe_in.tenant = tenant_t'(chunk_owner_r[i_issue_handle]);
    pipe_in.entry = chunk_entry_r[i_issue_handle];
    pipe_in.decrypt = i_issue_decrypt;
    pipe_in.chunk_last = i_issue_last;
  end

  vb_sm4_pipe u_pipe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot      (pipe_in),
      .i_block     ('0),
      .i_side      ('0),
      .o_slot      (pipe_out),
      .o_block     (pipe_block),
      .o_side      (pipe_side),
      .o_rk_entry  (rk_entry[0]),
      .o_rk_decrypt(rk_decrypt[0]),
      .i_rk        (rk[0])
  );

  // Register k of the pipe holds the slot presented k + 1 cycles before.
  for (genvar k = 0; k < SM4_PIPE_LATENCY; k++) begin : g_stage_view
    assign stage[k] = u_pipe.stage_slot[k];
  end

  // The cache state is read through the hierarchy, the checks only look at it.
  for (genvar e = 0; e < CACHE_ENTRIES; e++) begin : g_entry_view
    assign entry_valid[e]          = u_cache.valid_r[e];
    assign entry_filled[e]         = u_cache.filled_r[e];
    assign entry_pending[e]        = u_cache.pending_r[e];
    assign entry_filling[e]        = u_cache.filling_r[e];
    assign entry_draining[e]       = u_cache.draining_r[e];
    assign entry_zero[e]           = u_cache.zero_r[e];
    assign entry_tag[e]            = u_cache.tag_r[e];
    assign entry_owner[e]          = u_cache.owner_r[e];
    assign entry_reserve_slot[e]   = u_cache.reserve_slot_r[e];
    assign entry_reserve_tenant[e] = u_cache.reserve_tenant_r[e];
    assign entry_pins[e]           = u_cache.pins_r[e];
  end

  assign cache_inval_pending = u_cache.inval_pending_r;
  assign cache_inval_done = u_cache.inval_done_r;
  // fill states in the cache's encoding
  assign cache_fill_idle = (2'(u_cache.u_fill.fill_state_r) == 2'd0);
  assign cache_fill_run = (2'(u_cache.u_fill.fill_state_r) == 2'd3);
  assign cache_fill_entry = u_cache.u_fill.fill_entry_r;
  assign cache_fill_slot = u_cache.u_fill.fill_slot_r;
  assign cache_fill_tenant = u_cache.u_fill.fill_tenant_r;
  assign cache_fill_refused = u_cache.u_fill.fill_refused_r;
  assign iter_running = u_cache.u_fill.u_iter.running_r;
  assign iter_step = 32'(u_cache.u_fill.u_iter.step_r);
  assign order = u_cache.u_lru.order_r;

  function automatic logic entry_holds(input slot_t slot);
    return in_range(slot.entry) && entry_valid[position(slot.entry)] &&
        entry_filled[position(slot.entry)] && entry_tag[position(slot.entry)] == slot.key_slot &&
        entry_owner[position(slot.entry)] == slot.tenant;
  endfunction

  // Round r reads its key word while its slot is in register r - 1, rounds 0 and 1 both from
  // register 0.
  always_comb begin
    int unsigned k;
    exit_ok = entry_holds(pipe_out);
    for (int r = 0; r < ROUNDS; r++) begin
      k = (r == 0) ? 0 : r - 1;
      read_ok[r] = !stage[k].valid || (rk_entry[0][r] == stage[k].entry && entry_holds(stage[k]));
    end
  end

  // Lemmas. Together with the checks above they are inductive, so the proof needs no deep
  // unrolling. They hold in simulation as well.
  function automatic logic active(input chunk_state_e state);
    return state == CHUNK_PINNED || state == CHUNK_LAST;
  endfunction

  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * CACHE_ENTRIES - (i * (i + 1)) / 2 + j - i - 1;
  endfunction

  function automatic logic older(input int unsigned i, input int unsigned j);
    if (i < j) begin
      return order[pair_index(i, j)];
    end
    return !order[pair_index(j, i)];
  endfunction

  function automatic logic owned_slot(input key_slot_t key_slot, input tenant_t tenant);
    return 32'(key_slot) < KEY_SLOTS && tenant == tenant_t'(owner_r[KEY_SLOT_W'(key_slot)]);
  endfunction

  always_comb begin
    logic [HANDLE_W-1:0] handle;
    int unsigned         pins;

    // slots in the pipe belong to pinned chunks, and nothing of a chunk follows its last slot
    for (int k = 0; k < SM4_PIPE_LATENCY; k++) begin
      handle = HANDLE_W'(stage[k].job);
      lemma_stage[k] = !stage[k].valid ||
          (32'(stage[k].job) < HANDLES && active(chunk_state_r[handle]) &&
           stage[k].entry == chunk_entry_r[handle] &&
           stage[k].key_slot == key_slot_t'(chunk_slot_r[handle]) &&
           stage[k].tenant == tenant_t'(chunk_owner_r[handle]) && entry_holds(stage[k]));
      if (stage[k].valid && stage[k].chunk_last) begin
        if (chunk_state_r[handle] != CHUNK_LAST) lemma_stage[k] = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (stage[j].valid && stage[j].job == stage[k].job) lemma_stage[k] = 1'b0;
        end
      end
    end

    // a chunk keys on the slot's owner, and a pinned chunk's entry holds its slot
    for (int c = 0; c < HANDLES; c++) begin
      lemma_chunk[c] = (chunk_state_r[c] == CHUNK_IDLE || !chunk_inline_r[c] ||
                        (sector_in_range(chunk_sector_r[c]) &&
                         sector_state_r[chunk_sector_r[c]] != SECTOR_IDLE &&
                         chunk_slot_r[c] == sector_slot_r[chunk_sector_r[c]] &&
                         chunk_owner_r[c] == sector_owner_r[chunk_sector_r[c]])) &&
          (chunk_state_r[c] == CHUNK_IDLE ||
                        chunk_owner_r[c] == owner_r[chunk_slot_r[c]]) &&
          (!active(chunk_state_r[c]) ||
           (in_range(chunk_entry_r[c]) && entry_valid[position(chunk_entry_r[c])] &&
            entry_tag[position(chunk_entry_r[c])] == key_slot_t'(chunk_slot_r[c]) &&
            entry_owner[position(chunk_entry_r[c])] == tenant_t'(chunk_owner_r[c])));
    end

    // pins count the pinned chunks, tags and reservations are unique and owned
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      pins = 0;
      for (int c = 0; c < HANDLES; c++) begin
        if (active(chunk_state_r[c]) && chunk_entry_r[c] == entry_t'(e)) pins++;
      end
      lemma_entry[e] = (32'(entry_pins[e]) == pins) &&
          (!entry_valid[e] || owned_slot(entry_tag[e], entry_owner[e])) &&
          (!entry_draining[e] || owned_slot(entry_reserve_slot[e], entry_reserve_tenant[e])) &&
          (!entry_zero[e] || pins == 0 || entry_pending[e]) &&
          !(entry_filled[e] && (entry_pending[e] || entry_filling[e])) &&
          (!(entry_filled[e] || entry_pending[e] || entry_filling[e]) || entry_valid[e]) &&
          !(entry_draining[e] && (entry_pending[e] || entry_filling[e])) &&
          !(entry_pending[e] && entry_filling[e]) && !(entry_zero[e] && entry_filling[e]) &&
          (!entry_zero[e] || cache_inval_pending);
      for (int j = 0; j < CACHE_ENTRIES; j++) begin
        if (j != e && entry_valid[e] && entry_valid[j] && entry_tag[e] == entry_tag[j]) begin
          lemma_entry[e] = 1'b0;
        end
        if (j != e && entry_draining[e] && entry_draining[j] &&
            entry_reserve_slot[e] == entry_reserve_slot[j]) begin
          lemma_entry[e] = 1'b0;
        end
        if (entry_draining[e] && entry_valid[j] && entry_reserve_slot[e] == entry_tag[j]) begin
          lemma_entry[e] = 1'b0;
        end
      end
    end

    // the replacement order is a total order
    lemma_order = 1'b1;
    for (int i = 0; i < CACHE_ENTRIES; i++) begin
      for (int j = 0; j < CACHE_ENTRIES; j++) begin
        for (int k = 0; k < CACHE_ENTRIES; k++) begin
          if (i != j && j != k && i != k && older(i, j) && older(j, k) && !older(i, k)) begin
            lemma_order = 1'b0;
          end
        end
      end
    end

    // one fill at a time, on the entry the fill engine holds
    lemma_fill = (cache_fill_idle == (entry_filling == '0)) &&
        (cache_fill_idle || (in_range(cache_fill_entry) &&
                             entry_filling == (CACHE_ENTRIES'(1) << position(cache_fill_entry)))) &&
        (iter_running == cache_fill_run) && (!iter_running || iter_step <= ROUNDS + 2) &&
        (cache_fill_idle || (in_range(cache_fill_entry) &&
                             cache_fill_slot == entry_tag[position(cache_fill_entry)] &&
                             cache_fill_tenant == entry_owner[position(cache_fill_entry)])) &&
        !cache_fill_refused && !(key_pending_r && key_refused_r);
  end

  // Past the quiet check of a free, nothing of the slot is in use and nothing can start using
  // it. The invalidation then takes every entry of the slot before the owner changes.
  always_comb begin
    logic clean;
    clean = 1'b1;
    for (int c = 0; c < HANDLES; c++) begin
      if (chunk_state_r[c] != CHUNK_IDLE && chunk_slot_r[c] == free_slot_r) clean = 1'b0;
    end
    for (int r = 0; r < SECTORS; r++) begin
      if (sector_state_r[r] != SECTOR_IDLE && sector_slot_r[r] == free_slot_r) clean = 1'b0;
    end
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (entry_valid[e] && entry_tag[e] == key_slot_t'(free_slot_r) &&
          (entry_pins[e] != '0 || entry_pending[e] || entry_filling[e])) begin
        clean = 1'b0;
      end
      if (entry_draining[e] && entry_reserve_slot[e] == key_slot_t'(free_slot_r)) clean = 1'b0;
    end

    lemma_free = (free_state_r inside {FREE_IDLE, FREE_WAIT, FREE_QUERY, FREE_SETTLE, FREE_ZERO,
                                       FREE_DRAIN, FREE_INVAL}) &&
        (!quiet_r || (query_prev_r && free_state_r inside {FREE_QUERY, FREE_SETTLE})) &&
        (!settle_r || free_state_r == FREE_SETTLE) && entry_refused == '0 &&
        (!inline_busy_r || query_prev_r) &&
        (!(cache_inval_pending || cache_inval_done) || free_state_r == FREE_INVAL) &&
        (inval_valid == (free_state_r == FREE_INVAL));
    if ((free_state_r == FREE_QUERY && query_prev_r && !desc_busy_r && !inline_busy_r &&
         !free_busy) ||
        free_state_r inside {FREE_SETTLE, FREE_ZERO, FREE_DRAIN, FREE_INVAL}) begin
      lemma_free = lemma_free && clean;
    end
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (free_state_r == FREE_INVAL && entry_valid[e] &&
          entry_tag[e] == key_slot_t'(free_slot_r)) begin
        if (cache_inval_pending && !(entry_zero[e] && !entry_pending[e])) lemma_free = 1'b0;
        if (cache_inval_done) lemma_free = 1'b0;
      end
    end
  end

  // a record keys on the owner of its slot while it holds the slot
  always_comb begin
    for (int r = 0; r < SECTORS; r++) begin
      lemma_sector[r] = sector_state_r[r] == SECTOR_IDLE ||
          (sector_state_r[r] inside {SECTOR_OPEN, SECTOR_ENDED} &&
           sector_owner_r[r] == owner_r[sector_slot_r[r]]);
    end
  end

  // A waiting tweak request reads a slot its owner still holds. Past the quiet
  // check of a free of its slot it is counted by the settle step.
  assign lemma_tweak = !tw_pending_r || (tw_owner_r == owner_r[tw_slot_r] &&
      !(free_state_r inside {FREE_ZERO, FREE_DRAIN, FREE_INVAL} && tw_slot_r == free_slot_r) &&
      !(free_state_r == FREE_SETTLE && tw_slot_r == free_slot_r && !settle_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_prev_r <= 1'b0;
    end else begin
      query_prev_r <= free_query_valid;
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
      a_exit_owned : assert (!pipe_out.valid || exit_ok);
      a_fill_owned : assert (fill_ok);
      a_tweak_owned : assert (tweak_ok);
      a_lemma_tweak : assert (lemma_tweak);
      a_reads_owned : assert (read_ok == '1);
      a_lemma_stage : assert (lemma_stage == '1);
      a_lemma_chunk : assert (lemma_chunk == '1);
      a_lemma_entry : assert (lemma_entry == '1);
      a_lemma_order : assert (lemma_order);
      a_lemma_fill : assert (lemma_fill);
      a_lemma_free : assert (lemma_free);
      a_lemma_sector : assert (lemma_sector == '1);
    end
  end
`else
  a_exit_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_out.valid |-> exit_ok);
  a_fill_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_ok);
  a_tweak_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tweak_ok);
  a_lemma_tweak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_tweak);
  a_reads_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ok == '1);
  a_lemma_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_stage == '1);
  a_lemma_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_chunk == '1);
  a_lemma_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_entry == '1);
  a_lemma_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_order);
  a_lemma_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_fill);
  a_lemma_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_free);
  a_lemma_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_sector == '1);
`endif

endmodule
