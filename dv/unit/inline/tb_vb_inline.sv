// The engine around the port is a stand-in: the key check accepts slots below
// GOOD_SLOTS, the scheduler grants every offer after a random delay, and pipe 0
// turns each landed part into its output by an XOR with a pattern of the LBA
// and the block number, so the expected output of every sector is known here.
module tb_vb_inline;
  import vb_pkg::*;
  import vb_inline_pkg::*;

  localparam int GOOD_SLOTS = 8;
  localparam int SECTORS = 400;
  localparam int TENANT = 3;
  localparam int PIPE_DELAY = 40;

  typedef byte unsigned byte_queue_t[$];

  typedef struct {
    int          beats_in;
    int          size;
    logic [63:0] lba;
    int          slot;
    bit          decrypt;
    byte_queue_t data;
  } sector_in_t;

  typedef struct {
    status_e     status;
    byte_queue_t data;
  } sector_out_t;

  logic clk;
  logic rst_n;
  int errors;
  longint cycle;

  logic [CAP_JOBS_W-1:0] cap_jobs;
  logic [NUM_TENANTS-1:0] treset_active;
  logic [NUM_TENANTS-1:0] tenant_busy;
  logic idle;
  logic engine_enable;

  logic in_tvalid;
  logic in_tready;
  beat_t in_tdata;
  logic in_tlast;
  logic [INLINE_USER_W-1:0] in_tuser;
  logic out_tvalid;
  logic out_tready;
  beat_t out_tdata;
  logic out_tlast;
  status_e out_tuser;

  logic adm_valid;
  key_slot_t adm_slot;
  tenant_t adm_tenant;
  logic [1:0] adm_pend;
  logic [1:0] adm_ok_pipe;
  logic free_query_valid;
  key_slot_t free_query_slot;
  logic free_busy;

  logic offer_valid;
  key_slot_t offer_slot;
  tenant_t offer_tenant;
  logic grant_valid;
  land_t grant_land;
  entry_t grant_entry;
  logic retire_valid;
  tenant_t retire_tenant;

  logic chunk_valid;
  chunk_t chunk;
  job_params_t chunk_params;
  out_t chunk_out;
  logic discard;

  logic dma_land_valid;
  logic land_valid;
  land_t land_slot;
  logic land_rd_valid;
  land_t land_rd_slot;
  logic [7:0] land_rd_offset;
  logic land_rd_mine;
  logic land_rd_data_mine;
  block_t land_rd_data;
  logic land_free_valid;
  land_t land_free_slot;

  logic out_wr_valid;
  out_t out_wr_slot;
  logic [OUT_BLOCK_W-1:0] out_wr_block;
  block_t out_wr_data;
  logic out_done_valid;
  out_done_t out_done;

  vb_inline u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_engine_enable    (engine_enable),
      .i_inline_tenant    (tenant_t'(TENANT)),
      .i_inline_cap_jobs  (cap_jobs),
      .i_treset_active    (treset_active),
      .o_tenant_busy      (tenant_busy),
      .o_idle             (idle),
      .i_in_tvalid        (in_tvalid),
      .o_in_tready        (in_tready),
      .i_in_tdata         (in_tdata),
      .i_in_tlast         (in_tlast),
      .i_in_tuser         (in_tuser),
      .o_out_tvalid       (out_tvalid),
      .i_out_tready       (out_tready),
      .o_out_tdata        (out_tdata),
      .o_out_tlast        (out_tlast),
      .o_out_tuser        (out_tuser),
      .o_adm_valid        (adm_valid),
      .o_adm_slot         (adm_slot),
      .o_adm_tenant       (adm_tenant),
      .i_adm_rsp_valid    (adm_pend[1]),
      .i_adm_rsp_ok       (adm_ok_pipe[1]),
      .i_free_query_valid (free_query_valid),
      .i_free_query_slot  (free_query_slot),
      .o_free_busy        (free_busy),
      .o_offer_valid      (offer_valid),
      .o_offer_slot       (offer_slot),
      .o_offer_tenant     (offer_tenant),
      .i_grant_valid      (grant_valid),
      .i_grant_land       (grant_land),
      .i_grant_entry      (grant_entry),
      .o_retire_valid     (retire_valid),
      .o_retire_tenant    (retire_tenant),
      .o_chunk_valid      (chunk_valid),
      .o_chunk            (chunk),
      .o_chunk_params     (chunk_params),
      .o_chunk_out        (chunk_out),
      .o_discard          (discard),
      .i_dma_land_valid   (dma_land_valid),
      .o_land_valid       (land_valid),
      .o_land_slot        (land_slot),
      .i_land_rd_valid    (land_rd_valid),
      .i_land_rd_slot     (land_rd_slot),
      .i_land_rd_offset   (land_rd_offset),
      .o_land_rd_mine     (land_rd_mine),
      .o_land_rd_data_mine(land_rd_data_mine),
      .o_land_rd_data     (land_rd_data),
      .i_land_free_valid  (land_free_valid),
      .i_land_free_slot   (land_free_slot),
      .i_out_wr_valid     (out_wr_valid),
      .i_out_wr_slot      (out_wr_slot),
      .i_out_wr_block     (out_wr_block),
      .i_out_wr_data      (out_wr_data),
      .i_out_done_valid   (out_done_valid),
      .i_out_done         (out_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // handshakes are sampled at the edge, because the inputs change at the falling edge
  bit in_taken;

  always @(posedge clk) in_taken <= rst_n && in_tvalid && in_tready;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // stand-in cipher: a pattern of the LBA and the block number of the sector
  function automatic block_t pattern(input logic [63:0] lba, input int block_index);
    return {lba, 32'(block_index), 32'h5a3c_0f96};
  endfunction

  // key check, two cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      adm_pend <= '0;
      adm_ok_pipe <= '0;
    end else begin
      adm_pend <= {adm_pend[0], adm_valid};
      adm_ok_pipe <= {
        adm_ok_pipe[0], adm_valid && int'(adm_slot) < GOOD_SLOTS && adm_tenant == tenant_t'(TENANT)
      };
    end
  end

  // scheduler: grants after a random delay, landing numbers from a free list
  // Like vb_sched, it commits an offer it selected a cycle before and rests
  // the port for the commit cycle and the two after a grant.
  int land_free_list[$];
  int grant_wait;
  int grant_rest;
  logic selected;
  key_slot_t selected_slot;
  int retired;
  int granted;

  initial begin
    for (int l = 0; l < LAND_SLOTS; l++) land_free_list.push_back(l);
  end

  // pipe 0 stand-in: chunks in order, each read, transformed and handed over
  typedef struct {
    chunk_t      chunk;
    logic [63:0] lba;
    int          part;
    out_t        out_slot;
    bit          landed;
    longint      ready_at;
  } pipe_chunk_t;

  pipe_chunk_t        pipe_chunks     [         $];
  logic        [63:0] stream_lba;
  int                 stream_part;
  bit                 land_seen       [LAND_SLOTS];
  int                 reading;
  int                 read_block;
  block_t             read_data       [        16];
  int                 rd_pending      [         $];
  bit                 pipe_busy;

  // drive everything at the falling edge
  sector_in_t         to_send         [         $];
  sector_out_t        expected        [         $];
  int                 send_beat;
  sector_in_t         current;
  bit                 sending;
  int                 reset_at;
  int                 reset_cycles;
  int                 out_beats;
  byte_queue_t        out_data;
  int                 sectors_out;
  int                 aborted;
  bit                 in_reset_window;
  int                 busy_since;

  function automatic sector_in_t make_sector(input int index);
    sector_in_t s;
    int kind;
    s.size = chance(30) ? 4096 : 512;
    s.lba = {$urandom, $urandom};
    s.slot = chance(10) ? GOOD_SLOTS + $urandom_range(7) : $urandom_range(GOOD_SLOTS - 1);
    s.decrypt = chance(50);
    kind = $urandom_range(99);
    if (kind < 6) s.beats_in = $urandom_range(s.size / BEAT_BYTES - 1, 1);
    else if (kind < 12) s.beats_in = s.size / BEAT_BYTES + $urandom_range(5, 1);
    else s.beats_in = s.size / BEAT_BYTES;
    s.data = {};
    for (int i = 0; i < s.beats_in * BEAT_BYTES; i++) s.data.push_back(8'($urandom));
    return s;
  endfunction

  function automatic sector_out_t expect_sector(input sector_in_t s);
    sector_out_t e;
    int beats = s.size / BEAT_BYTES;
    e.data = {};
    if (s.beats_in != beats) e.status = ST_FRAME_ERROR;
    else if (s.slot >= GOOD_SLOTS) e.status = ST_KEY_ERROR;
    else e.status = ST_OK;
    for (int b = 0; b < s.size / BLOCK_BYTES; b++) begin
      block_t p = pattern(s.lba, b);
      for (int i = 0; i < BLOCK_BYTES; i++) begin
        e.data.push_back(e.status == ST_OK ? s.data[BLOCK_BYTES*b+i] ^ p[BLOCK_W-1-8*i-:8] : 8'h00);
      end
    end
    return e;
  endfunction

  task automatic drive();
    inline_user_t user;
    // input
    if (in_taken) begin
      send_beat++;
      if (send_beat == current.beats_in) sending = 0;
      in_tvalid = 1'b0;
    end
    if (!sending && to_send.size() != 0) begin
      current   = to_send.pop_front();
      sending   = 1;
      send_beat = 0;
    end
    if (sending && !in_tvalid && !chance(20)) begin
      in_tvalid = 1'b1;
      for (int i = 0; i < BEAT_BYTES; i++) in_tdata[8*i+:8] = current.data[BEAT_BYTES*send_beat+i];
      in_tlast = send_beat == current.beats_in - 1;
      user = '0;
      if (send_beat == 0) begin
        user.lba = current.lba;
        user.key_slot = key_slot_t'(current.slot);
        user.decrypt = current.decrypt;
        user.sector_4k = current.size == 4096;
        user.reserved = 4'($urandom);
      end else begin
        user = inline_user_t'({$urandom, $urandom, $urandom});
      end
      in_tuser = user;
    end
    out_tready = !chance(cycle % 5000 < 1500 ? 70 : 10);
    dma_land_valid = chance(20);

    // scheduler
    grant_valid = 1'b0;
    if (grant_rest > 0) grant_rest--;
    if (selected && offer_valid && offer_slot == selected_slot && land_free_list.size() != 0) begin
      grant_valid = 1'b1;
      grant_land  = land_t'(land_free_list.pop_front());
      grant_entry = entry_t'($urandom);
      grant_wait  = $urandom_range(3);
      grant_rest  = 3;
      granted++;
    end
    selected = 1'b0;
    if (!grant_valid && offer_valid && grant_rest == 0 && land_free_list.size() != 0) begin
      if (grant_wait > 0) grant_wait--;
      else begin
        selected = 1'b1;
        selected_slot = offer_slot;
      end
    end
  endtask

  // pipe 0 stand-in
  task automatic pipe_step();
    land_rd_valid = 1'b0;
    land_free_valid = 1'b0;
    out_wr_valid = 1'b0;
    out_done_valid = 1'b0;
    if (pipe_chunks.size() != 0 && !pipe_busy && land_seen[pipe_chunks[0].chunk.land] &&
        cycle >= pipe_chunks[0].ready_at) begin
      pipe_busy = 1;
      reading = 0;
      read_block = 0;
    end
    if (pipe_busy) begin
      pipe_chunk_t c = pipe_chunks[0];
      if (discard && reading == 0) begin
        // a discarded chunk is skipped as the mode unit does
        land_free_valid = 1'b1;
        land_free_slot = c.chunk.land;
        land_seen[c.chunk.land] = 0;
        land_free_list.push_back(int'(c.chunk.land));
        out_done_valid = 1'b1;
        out_done = '0;
        out_done.slot = c.out_slot;
        out_done.tenant = c.chunk.tenant;
        out_done.discard = 1'b1;
        out_done.status = ST_ABORTED;
        void'(pipe_chunks.pop_front());
        pipe_busy = 0;
      end else if (reading < 16) begin
        land_rd_valid  = 1'b1;
        land_rd_slot   = c.chunk.land;
        land_rd_offset = 8'(16 * reading);
        reading++;
        if (reading == 16) begin
          // release with the last read, as the pre stage does
          land_free_valid = 1'b1;
          land_free_slot = c.chunk.land;
          land_seen[c.chunk.land] = 0;
          land_free_list.push_back(int'(c.chunk.land));
        end
      end else if (read_block == 16) begin
        out_done_valid = 1'b1;
        out_done = '0;
        out_done.slot = c.out_slot;
        out_done.tenant = c.chunk.tenant;
        out_done.bytes = OUT_LEN_W'(256);
        out_done.status = ST_OK;
        void'(pipe_chunks.pop_front());
        pipe_busy = 0;
      end
    end
  endtask

  // landing read data, two cycles after the request
  int rd_block_pipe[2];
  bit rd_valid_pipe[2];

  task automatic pipe_data();
    if (rd_valid_pipe[1]) begin
      pipe_chunk_t c = pipe_chunks[0];
      if (!land_rd_data_mine) fail("landing read answered by the data mover");
      out_wr_valid = 1'b1;
      out_wr_slot  = c.out_slot;
      out_wr_block = OUT_BLOCK_W'(rd_block_pipe[1]);
      out_wr_data  = land_rd_data ^ pattern(c.lba, 16 * c.part + rd_block_pipe[1]);
      read_block++;
    end
    rd_valid_pipe[1] = rd_valid_pipe[0];
    rd_block_pipe[1] = rd_block_pipe[0];
    rd_valid_pipe[0] = land_rd_valid;
    rd_block_pipe[0] = reading - 1;
  endtask

  // checks at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (chunk_valid) begin
        pipe_chunk_t c;
        c.chunk = chunk;
        if (chunk.first) begin
          stream_lba  = block_to_le(chunk_params.iv) [63:0];
          stream_part = 0;
          if (chunk_params.mode != MODE_XTS) fail("inline chunk not XTS");
        end
        c.lba  = stream_lba;
        c.part = stream_part;
        stream_part++;
        c.out_slot = chunk_out;
        c.ready_at = cycle + PIPE_DELAY;
        if (32'(chunk_out) < OUT_SLOTS) fail("inline chunk with a data mover output slot");
        if (chunk.len != 256) fail("inline chunk not 256 bytes");
        pipe_chunks.push_back(c);
      end
      if (in_tvalid && in_tready && treset_active[TENANT]) fail("beat accepted during the reset");
      if (land_rd_valid && !land_rd_mine) begin
        fail($sformatf("landing read of slot %0d not marked", land_rd_slot));
      end
      if (land_valid) begin
        if (dma_land_valid) fail("landed notice beside the data mover's");
        land_seen[land_slot] = 1;
      end
      if (out_tvalid && out_tready) begin
        for (int i = 0; i < BEAT_BYTES; i++) out_data.push_back(out_tdata[8*i+:8]);
        out_beats++;
        if (!out_tlast && out_tuser != ST_OK) fail("status on a beat before the last");
        if (out_tlast) begin
          sector_out_t e;
          if (expected.size() == 0) begin
            fail("output sector without an input sector");
          end else begin
            e = expected.pop_front();
            if (out_data.size() != e.data.size()) begin
              fail($sformatf(
                   "sector %0d: %0d bytes out, %0d expected",
                   sectors_out,
                   out_data.size(),
                   e.data.size()
                   ));
            end else if (out_tuser == ST_ABORTED) begin
              aborted++;
              foreach (out_data[i])
              if (out_data[i] != 0) begin
                fail($sformatf("sector %0d: aborted with data", sectors_out));
                break;
              end
              if (!in_reset_window)
                fail($sformatf("sector %0d: aborted outside a reset", sectors_out));
            end else begin
              if (out_tuser != e.status) begin
                fail($sformatf(
                     "sector %0d: status %0d, expected %0d", sectors_out, out_tuser, e.status));
              end
              foreach (out_data[i])
              if (out_data[i] != e.data[i]) begin
                fail($sformatf(
                     "sector %0d: byte %0d is %h, expected %h",
                     sectors_out,
                     i,
                     out_data[i],
                     e.data[i]
                     ));
                break;
              end
            end
          end
          sectors_out++;
          out_data  = {};
          out_beats = 0;
        end
      end
    end
  end

  // tenant resets, none while the port holds an unchecked sector from before
  task automatic reset_step();
    if (treset_active[TENANT]) begin
      if (!tenant_busy[TENANT]) reset_cycles++;
      else reset_cycles = 0;
      if (reset_cycles == 8) begin
        treset_active[TENANT] = 1'b0;
        reset_at = int'(cycle) + 2000 + $urandom_range(2000);
      end else if (cycle - busy_since > 500) begin
        fail("inline port busy 500 cycles into a tenant reset");
        treset_active[TENANT] = 1'b0;
      end
    end else if (int'(cycle) == reset_at) begin
      treset_active[TENANT] = 1'b1;
      in_reset_window = 1;
      reset_cycles = 0;
      busy_since = int'(cycle);
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    engine_enable = 1'b1;
    treset_active = '0;
    free_query_valid = 1'b0;
    free_query_slot = '0;
    in_tvalid = 1'b0;
    in_tdata = '0;
    in_tlast = 1'b0;
    in_tuser = '0;
    out_tready = 1'b0;
    grant_valid = 1'b0;
    grant_land = '0;
    grant_entry = '0;
    grant_wait = 0;
    grant_rest = 0;
    selected = 1'b0;
    selected_slot = '0;
    dma_land_valid = 1'b0;
    land_rd_valid = 1'b0;
    land_rd_slot = '0;
    land_rd_offset = '0;
    land_free_valid = 1'b0;
    land_free_slot = '0;
    out_wr_valid = 1'b0;
    out_wr_slot = '0;
    out_wr_block = '0;
    out_wr_data = '0;
    out_done_valid = 1'b0;
    out_done = '0;
    cap_jobs = '0;
    reset_at = $test$plusargs("treset") ? 3000 : -1;
    in_reset_window = 0;
    sending = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < SECTORS; i++) begin
      automatic sector_in_t s = make_sector(i);
      to_send.push_back(s);
      expected.push_back(expect_sector(s));
    end
    while (sectors_out < SECTORS && cycle < 2_000_000) begin
      @(negedge clk);
      reset_step();
      #1;
      drive();
      pipe_step();
      pipe_data();
      if (free_query_valid == 0 && chance(1)) begin
        free_query_valid = 1'b1;
        free_query_slot  = key_slot_t'($urandom_range(GOOD_SLOTS - 1));
      end else if (chance(5)) begin
        free_query_valid = 1'b0;
      end
    end
    repeat (10) @(negedge clk);
    if (sectors_out != SECTORS) fail($sformatf("%0d of %0d sectors out", sectors_out, SECTORS));
    if (!idle) fail("port not idle at the end");
    if (tenant_busy != '0) fail("tenant busy at the end");
    if (retired != granted) fail($sformatf("%0d parts granted, %0d retired", granted, retired));
    $display("INFO %0d sectors, %0d aborted, %0d parts, %0d cycles", sectors_out, aborted, granted,
             cycle);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "vb_inline unit test failed");
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && retire_valid) begin
      retired++;
      if (retire_tenant != tenant_t'(TENANT)) fail("retire of another tenant");
    end
  end

  // an idle port holds no key slot
  always @(posedge clk) begin
    if (rst_n && idle && $past(idle) && $past(idle, 2) && free_busy) fail("free busy while idle");
  end

  a_offer_tenant :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid |-> offer_tenant == tenant_t'(TENANT))
  else fail("offer of another tenant");

endmodule
