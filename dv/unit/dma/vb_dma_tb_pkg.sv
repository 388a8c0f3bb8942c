package vb_dma_tb_pkg;
  import vb_pkg::*;

  typedef longint unsigned u64_t;

  // address map of the test memory
  localparam u64_t READ_BASE = 64'h0000_1234_0000_0000;
  localparam int unsigned READ_PAGES = 4096;
  localparam u64_t READ_SLVERR_BASE = READ_BASE + 64'h0080_0000;
  localparam u64_t READ_DECERR_BASE = READ_BASE + 64'h0090_0000;
  localparam u64_t READ_MIXED_BASE = READ_BASE + 64'h00a0_0000;
  localparam u64_t READ_ERROR_SIZE = 64'h0001_0000;
  localparam int unsigned READ_ERROR_PAGES = 16;
  localparam u64_t WRITE_BASE = 64'h0000_5678_0000_0000;
  localparam u64_t WRITE_SLVERR_BASE = 64'h0000_5679_0000_0000;
  localparam u64_t WRITE_DECERR_BASE = 64'h0000_567a_0000_0000;
  localparam u64_t WRITE_SLOW_BASE = 64'h0000_567b_0000_0000;
  localparam u64_t WRITE_REGION_SIZE = 64'h0000_0001_0000_0000;
  localparam u64_t CTRL_WRITE_BASE = 64'h0000_9000_0000_0000;

  // memory timing and backpressure, percentages are per cycle
  int unsigned memory_seed = 1;
  int unsigned latency_min = 1;
  int unsigned latency_max = 267;
  int unsigned latency_beyond_pct = 10;
  int unsigned latency_fixed = 0;
  int unsigned slow_first_b = 0;
  // B latency of every write of tenant 0, which the write agent places in the
  // slow region, and the share of jobs given to tenant 0
  int unsigned slow_tenant_b = 0;
  int unsigned slow_tenant_pct = 0;
  // Slow tenants are 0 to slow_tenants - 1. With reserve_mix every job
  // belongs to a slow tenant or to the fast tenant slow_tenants.
  int unsigned slow_tenants = 1;
  bit reserve_mix = 0;
  bit slow_used;
  bit two_queues = 0;
  int unsigned arready_pct = 100;
  int unsigned awready_pct = 100;
  int unsigned wready_pct = 100;
  int unsigned rgap_pct = 0;
  int unsigned bgap_pct = 0;

  // responses with IDs that have nothing outstanding, sent by the memory
  int unsigned stray_r_ids[$];
  int unsigned stray_b_ids[$];

  // sparse memory and the expected image of written bytes
  logic [7:0] mem_data[u64_t];
  int unsigned mem_writes[u64_t];
  logic [7:0] expected_data[u64_t];

  // run state and results shared by the models
  string test_name;
  int unsigned seed;
  bit trace;
  longint cycle;
  int unsigned errors;
  longint checks;
  bit first_cycle_after_reset;
  localparam int unsigned MAX_ERRORS = 20;

  // test settings
  int unsigned chunk_target;
  int unsigned record_target;
  int unsigned ctrl_read_target;
  int unsigned ctrl_write_target;
  int unsigned stray_target;
  int unsigned grant_pct;
  int unsigned zero_chunk_pct;
  int unsigned chunk_limit;
  int unsigned land_rd_pct;
  int unsigned land_free_pct;
  int unsigned record_open_max;
  int unsigned out_wr_pct;
  int unsigned dst_req_ready_pct;
  int unsigned dst_seg_valid_pct;
  int unsigned dst_park_pct;
  bit dst_interleave;
  int unsigned cw_data_pct;
  bit read_errors;
  bit write_errors;
  bit seg_errors;
  bit record_errors;
  bit full_reads;
  bit aligned_only;
  // segments of 16 to 48 bytes for the slow tenant
  bit slow_small_segments;
  bit measure_reads;
  bit measure_writes;

  // unexpected responses waiting for their log event, and the IDs they hold
  int unsigned stray_made;
  int unsigned strays_logged;
  int unsigned stray_r_expected[int unsigned];
  int unsigned stray_b_expected[int unsigned];
  bit read_tag_reserved[DATA_READ_TAGS];
  bit ctrl_read_reserved[CTRL_READ_TAGS];
  bit ctrl_write_reserved[CTRL_WRITE_TAGS];

  // results
  int unsigned chunks_landed;
  longint bytes_checked;
  int unsigned records_retired;
  int unsigned records_requested;
  int unsigned segments_sent;
  int unsigned parks_made;
  int unsigned requests_past_park;
  int unsigned hold_waits;
  int unsigned ctrl_reads_done;
  int unsigned ctrl_writes_done;
  longint read_window_cycles;
  longint read_window_bytes;
  longint write_window_cycles;
  longint write_window_beats;
  // cycles from the segment skid to the write address of the fast tenant
  longint fast_wait_max;
  longint fast_segments;
  // the same for segments taken before the first slow response is due
  longint fast_start_wait_max;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL test=%s seed=%0d errors=%0d (stopped)", test_name, seed, errors);
      $finish;
    end
  endfunction

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic void expect_stray(input bit is_read, input int unsigned id);
    if (is_read) begin
      stray_r_ids.push_back(id);
      stray_r_expected[id] = stray_r_expected.exists(id) ? stray_r_expected[id] + 1 : 1;
    end else begin
      stray_b_ids.push_back(id);
      stray_b_expected[id] = stray_b_expected.exists(id) ? stray_b_expected[id] + 1 : 1;
    end
    stray_made++;
  endfunction

  function automatic void strays_clear();
    stray_r_ids.delete();
    stray_b_ids.delete();
    stray_r_expected.delete();
    stray_b_expected.delete();
    for (int t = 0; t < DATA_READ_TAGS; t++) begin
      read_tag_reserved[t] = 1'b0;
    end
    for (int t = 0; t < CTRL_READ_TAGS; t++) begin
      ctrl_read_reserved[t] = 1'b0;
    end
    for (int t = 0; t < CTRL_WRITE_TAGS; t++) begin
      ctrl_write_reserved[t] = 1'b0;
    end
    stray_made = 0;
    strays_logged = 0;
  endfunction

  function automatic void results_clear();
    chunks_landed = 0;
    bytes_checked = 0;
    records_retired = 0;
    records_requested = 0;
    segments_sent = 0;
    parks_made = 0;
    requests_past_park = 0;
    hold_waits = 0;
    ctrl_reads_done = 0;
    ctrl_writes_done = 0;
    read_window_cycles = 0;
    read_window_bytes = 0;
    write_window_cycles = 0;
    write_window_beats = 0;
    fast_wait_max = 0;
    fast_segments = 0;
    fast_start_wait_max = 0;
  endfunction

  // xorshift generators, one state per user
  function automatic int unsigned next_random(inout u64_t state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return int'(state >> 32);
  endfunction

  function automatic u64_t seed_state(input int unsigned run_seed, input int unsigned stream);
    u64_t state;
    state = 64'h9e37_79b9_7f4a_7c15 ^ (u64_t'(run_seed) << 20) ^ u64_t'(stream);
    if (state == 0) begin
      state = 64'h1;
    end
    for (int i = 0; i < 8; i++) begin
      void'(next_random(state));
    end
    return state;
  endfunction

  // background content of bytes never written
  function automatic logic [7:0] background(input u64_t addr);
    u64_t mixed;
    mixed = addr * 64'h9e37_79b9_7f4a_7c15;
    mixed = mixed ^ (mixed >> 29);
    return mixed[7:0] ^ mixed[23:16];
  endfunction

  function automatic logic [7:0] mem_read(input u64_t addr);
    if (mem_data.exists(addr)) begin
      return mem_data[addr];
    end
    return background(addr);
  endfunction

  // response of a read beat by the 32-byte line it covers
  function automatic logic [1:0] read_response(input u64_t line_addr);
    u64_t index;
    if (line_addr >= READ_SLVERR_BASE && line_addr < READ_SLVERR_BASE + READ_ERROR_SIZE) begin
      return RESP_SLVERR;
    end
    if (line_addr >= READ_DECERR_BASE && line_addr < READ_DECERR_BASE + READ_ERROR_SIZE) begin
      return RESP_DECERR;
    end
    if (line_addr >= READ_MIXED_BASE && line_addr < READ_MIXED_BASE + READ_ERROR_SIZE) begin
      index = (line_addr - READ_MIXED_BASE) >> 5;
      if (index % 7 == 3) begin
        return RESP_SLVERR;
      end
      if (index % 11 == 5) begin
        return RESP_DECERR;
      end
    end
    return RESP_OKAY;
  endfunction

  // response of a write burst by its address
  function automatic logic [1:0] write_response(input u64_t addr);
    if (addr >= WRITE_SLVERR_BASE && addr < WRITE_SLVERR_BASE + WRITE_REGION_SIZE) begin
      return RESP_SLVERR;
    end
    if (addr >= WRITE_DECERR_BASE && addr < WRITE_DECERR_BASE + WRITE_REGION_SIZE) begin
      return RESP_DECERR;
    end
    return RESP_OKAY;
  endfunction

  function automatic status_e read_status(input logic [1:0] resp);
    return (resp == RESP_DECERR) ? ST_READ_DECERR : ST_READ_SLVERR;
  endfunction

  function automatic status_e write_status(input logic [1:0] resp);
    return (resp == RESP_DECERR) ? ST_WRITE_DECERR : ST_WRITE_SLVERR;
  endfunction

  function automatic void memory_clear();
    mem_data.delete();
    mem_writes.delete();
    expected_data.delete();
  endfunction

endpackage
