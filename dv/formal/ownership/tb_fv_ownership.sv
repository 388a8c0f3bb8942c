module tb_fv_ownership;
  import vb_pkg::*;

  parameter int unsigned CACHE_ENTRIES = 4;
  parameter int unsigned HANDLES = 3;
  parameter int unsigned KEY_SLOT_W = 2;
  parameter int unsigned OWNER_W = 1;
  parameter int unsigned HOLD_CYCLES = 4;
  parameter int unsigned SECTORS = 2;
  parameter int unsigned CYCLES = 200000;

  localparam int unsigned HANDLE_W = (HANDLES > 1) ? $clog2(HANDLES) : 1;
  localparam int unsigned OWNERS = 2 ** OWNER_W;
  localparam int unsigned SECTOR_W = (SECTORS > 1) ? $clog2(SECTORS) : 1;

  logic                   clk;
  logic                   rst_n;
  logic                   start_valid;
  logic [   HANDLE_W-1:0] start_handle;
  logic [ KEY_SLOT_W-1:0] start_slot;
  logic                   req_valid;
  logic [   HANDLE_W-1:0] req_handle;
  logic                   commit;
  logic                   drop_valid;
  logic [   HANDLE_W-1:0] drop_handle;
  logic [    OWNER_W-1:0] inline_tenant;
  logic                   sector_start;
  logic [   SECTOR_W-1:0] sector_index;
  logic [ KEY_SLOT_W-1:0] sector_slot;
  logic                   sector_end;
  logic [   SECTOR_W-1:0] sector_end_index;
  logic                   part_valid;
  logic [   SECTOR_W-1:0] part_sector;
  logic [   HANDLE_W-1:0] part_handle;
  logic                   issue_valid;
  logic [   HANDLE_W-1:0] issue_handle;
  logic                   issue_last;
  logic                   issue_decrypt;
  logic                   free_valid;
  logic [ KEY_SLOT_W-1:0] free_slot;
  logic [    OWNER_W-1:0] free_owner;
  logic                   key_rd_ready;
  logic                   key_data_valid;
  logic                   tw_take;
  logic [   HANDLE_W-1:0] tw_handle;
  logic                   tw_read;
  logic [CAP_CACHE_W-1:0] cap             [OWNERS];

  // event counts, so that a run that never reaches the checked cases fails
  longint unsigned        exits;
  longint unsigned        reads;
  longint unsigned        commits;
  longint unsigned        misses;
  longint unsigned        reserves;
  longint unsigned        frees;
  longint unsigned        owner_changes;
  longint unsigned        tweak_reads;
  longint unsigned        stale_tweak_reads;
  longint unsigned        inline_commits;
  longint unsigned        inline_exits;
  longint unsigned        latched_commits;
  longint unsigned        sector_frees;

  fv_ownership #(
      .CACHE_ENTRIES(CACHE_ENTRIES),
      .HANDLES      (HANDLES),
      .KEY_SLOT_W   (KEY_SLOT_W),
      .OWNER_W      (OWNER_W),
      .HOLD_CYCLES  (HOLD_CYCLES),
      .SECTORS      (SECTORS)
  ) u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start_valid   (start_valid),
      .i_start_handle  (start_handle),
      .i_start_slot    (start_slot),
      .i_req_valid     (req_valid),
      .i_req_handle    (req_handle),
      .i_commit        (commit),
      .i_drop_valid    (drop_valid),
      .i_drop_handle   (drop_handle),
      .i_inline_tenant (inline_tenant),
      .i_sector_start  (sector_start),
      .i_sector_index  (sector_index),
      .i_sector_slot   (sector_slot),
      .i_sector_end    (sector_end),
      .i_sector_end_index(sector_end_index),
      .i_part_valid    (part_valid),
      .i_part_sector   (part_sector),
      .i_part_handle   (part_handle),
      .i_issue_valid   (issue_valid),
      .i_issue_handle  (issue_handle),
      .i_issue_last    (issue_last),
      .i_issue_decrypt (issue_decrypt),
      .i_free_valid    (free_valid),
      .i_free_slot     (free_slot),
      .i_free_owner    (free_owner),
      .i_key_rd_ready  (key_rd_ready),
      .i_key_data_valid(key_data_valid),
      .i_tw_take       (tw_take),
      .i_tw_handle     (tw_handle),
      .i_tw_read       (tw_read),
      .i_cap           (cap)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // clock and reset
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Inputs change after each rising edge. Caps stay for long stretches so
  // that both the global and the per-owner victim choices are reached.
  task automatic drive();
    start_valid = chance(30);
    start_handle = HANDLE_W'($urandom);
    start_slot = KEY_SLOT_W'($urandom);
    req_valid = chance(70);
    req_handle = HANDLE_W'($urandom);
    commit = chance(80);
    drop_valid = chance(2);
    drop_handle = HANDLE_W'($urandom);
    if (chance(2)) begin
      inline_tenant = OWNER_W'($urandom);
    end
    sector_start = chance(10);
    sector_index = SECTOR_W'($urandom);
    sector_slot = KEY_SLOT_W'($urandom);
    sector_end = chance(5);
    sector_end_index = SECTOR_W'($urandom);
    part_valid = chance(30);
    part_sector = SECTOR_W'($urandom);
    part_handle = HANDLE_W'($urandom);
    issue_valid = chance(60);
    issue_handle = HANDLE_W'($urandom);
    issue_last = chance(15);
    issue_decrypt = chance(50);
    free_valid = chance(3);
    free_slot = KEY_SLOT_W'($urandom);
    free_owner = OWNER_W'($urandom);
    key_rd_ready = chance(60);
    key_data_valid = chance(50);
    tw_take = chance(20);
    tw_handle = HANDLE_W'($urandom);
    tw_read = chance(10);
    if (chance(1)) begin
      for (int t = 0; t < OWNERS; t++) begin
        cap[t] = chance(50) ? '0 : CAP_CACHE_W'(1 + $urandom % CACHE_ENTRIES);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    inline_tenant = '0;
    for (int t = 0; t < OWNERS; t++) begin
      cap[t] = '0;
    end
    drive();
    exits = 0;
    reads = 0;
    commits = 0;
    misses = 0;
    reserves = 0;
    frees = 0;
    owner_changes = 0;
    tweak_reads = 0;
    stale_tweak_reads = 0;
    inline_commits = 0;
    inline_exits = 0;
    latched_commits = 0;
    sector_frees = 0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      @(posedge clk);
      #0.5 drive();
    end
    $display("exits %0d reads %0d commits %0d misses %0d reserves %0d frees %0d owner changes %0d",
             exits, reads, commits, misses, reserves, frees, owner_changes);
    $display("tweak key reads %0d, of a chunk that had ended %0d", tweak_reads, stale_tweak_reads);
    $display("inline pins %0d, after a tenant change %0d, inline exits %0d, free queries held by a sector %0d",
             inline_commits, latched_commits, inline_exits, sector_frees);
    if (exits < CYCLES / 20 || commits < CYCLES / 100 || misses < CYCLES / 1000 ||
        reserves == 0 || frees < CYCLES / 2000 || owner_changes == 0 ||
        stale_tweak_reads == 0 || inline_commits < CYCLES / 1000 || latched_commits == 0 ||
        inline_exits == 0 || sector_frees == 0) begin
      $fatal(1, "stimulus did not reach the checked cases");
    end
    $display("TEST PASSED");
    $finish;
  end

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.pipe_out.valid) exits++;
      for (int k = 0; k < SM4_PIPE_LATENCY - 1; k++) begin
        if (u_harness.stage[k].valid) reads++;
      end
      if (u_harness.commit) begin
        commits++;
        if (u_harness.chunk_inline_r[u_harness.i_req_handle]) begin
          inline_commits++;
          if (u_harness.pin_req_tenant != tenant_t'(inline_tenant)) latched_commits++;
        end
      end
      if (u_harness.exit_last && u_harness.chunk_inline_r[u_harness.exit_handle]) inline_exits++;
      if (u_harness.inline_busy_r) sector_frees++;
      if (u_harness.tw_read) begin
        tweak_reads++;
        if (!u_harness.tweak_handle_live_r) stale_tweak_reads++;
      end
      if (u_harness.u_cache.commit_miss) misses++;
      if (u_harness.u_cache.reserve) reserves++;
      if (u_harness.free_done) begin
        frees++;
        if (u_harness.owner_r[u_harness.free_slot_r] != u_harness.free_owner_r) owner_changes++;
      end
    end
  end

endmodule
