module vb_dma_tb_read
  import vb_pkg::*;
  import vb_dma_tb_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
) (
    input  logic                      i_step,
    input  logic                      i_rst_n,
    output logic                      o_idle,
    // allocation and chunks
    input  logic      [NUM_PIPES-1:0] i_tag_avail,
    input  read_tag_t                 i_tag_id         [NUM_PIPES],
    input  logic      [NUM_PIPES-1:0] i_land_avail,
    input  land_t                     i_land_id        [NUM_PIPES],
    output logic      [NUM_PIPES-1:0] o_alloc,
    output logic      [NUM_PIPES-1:0] o_alloc_has_tag,
    output logic                      o_chunk_valid,
    output chunk_t                    o_chunk,
    input  logic      [NUM_PIPES-1:0] i_land_valid,
    input  land_t                     i_land_slot      [NUM_PIPES],
    input  status_e                   i_land_status    [NUM_PIPES],
    input  logic                      i_tag_free_valid,
    input  tenant_t                   i_tag_free_tenant,
    // landing buffer
    output logic      [NUM_PIPES-1:0] o_land_rd_valid,
    output land_t                     o_land_rd_slot   [NUM_PIPES],
    output logic      [          7:0] o_land_rd_offset [NUM_PIPES],
    input  block_t                    i_land_rd_data   [NUM_PIPES],
    output logic      [NUM_PIPES-1:0] o_land_free_valid,
    output land_t                     o_land_free_slot [NUM_PIPES],
    // bus monitor
    input  logic                      i_arvalid,
    input  logic                      i_arready,
    input  logic      [ AXI_ID_W-1:0] i_arid,
    input  addr_t                     i_araddr,
    input  logic      [AXI_LEN_W-1:0] i_arlen,
    input  logic                      i_rvalid,
    input  logic                      i_rready,
    input  logic      [ AXI_ID_W-1:0] i_rid,
    input  logic                      i_rlast
);

  localparam int unsigned TAGS_PER_PIPE = DATA_READ_TAGS / NUM_PIPES;

  class chunk_item;
    int unsigned serial;
    int unsigned pipe;
    bit          has_tag;
    int unsigned tag;
    int unsigned land;
    int unsigned tenant;
    u64_t        addr;
    int unsigned len;
    status_e     status;
    bit          ar_seen;
    bit          bus_done;
    bit          landed;
    int unsigned offsets   [$];
    int unsigned reads_out;
  endclass

  class land_read;
    longint      due;
    chunk_item   chunk;
    int unsigned offset;
  endclass

  u64_t        rng;
  u64_t        noise_rng;
  chunk_item   land_owner         [     NUM_PIPES] [LAND_SLOTS];
  chunk_item   tag_owner          [DATA_READ_TAGS];
  chunk_item   pending_chunk;
  chunk_item   rlast_order        [             $];
  chunk_item   read_queue         [     NUM_PIPES] [         $];
  chunk_item   free_queue         [     NUM_PIPES] [         $];
  land_read    read_expect        [     NUM_PIPES] [         $];
  int unsigned chunks_in_flight   [     NUM_PIPES];
  int unsigned chunks_made;
  int unsigned chunks_freed;
  longint      bytes_landed;
  longint      window_start_cycle;
  longint      window_start_bytes;

  function automatic int unsigned pick(input int unsigned bound);
    return (bound == 0) ? 0 : next_random(rng) % bound;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (next_random(rng) % 100) < percent;
  endfunction

  function automatic void clear();
    rng = seed_state(seed, 2);
    for (int p = 0; p < NUM_PIPES; p++) begin
      for (int s = 0; s < LAND_SLOTS; s++) begin
        land_owner[p][s] = null;
      end
      read_queue[p].delete();
      free_queue[p].delete();
      read_expect[p].delete();
      chunks_in_flight[p] = 0;
    end
    for (int t = 0; t < DATA_READ_TAGS; t++) begin
      tag_owner[t] = null;
    end
    pending_chunk = null;
    rlast_order.delete();
    chunks_made = 0;
    chunks_freed = 0;
    bytes_landed = 0;
    window_start_cycle = -1;
    o_alloc = '0;
    o_alloc_has_tag = '0;
    o_chunk_valid = 1'b0;
    o_chunk = '0;
    o_land_rd_valid = '0;
    o_land_free_valid = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      o_land_rd_slot[p]   = '0;
      o_land_rd_offset[p] = '0;
      o_land_free_slot[p] = '0;
    end
  endfunction

  // a chunk within one page whose beats fit one landing slot
  function automatic chunk_item make_chunk(input int unsigned pipe, input bit zero);
    chunk_item         c;
    int unsigned       lane;
    int unsigned       kind;
    u64_t              page;
    int unsigned       lines;
    logic        [1:0] resp;
    c = new();
    c.serial = chunks_made;
    c.pipe = pipe;
    c.has_tag = !zero;
    c.tenant = pick(NUM_TENANTS);
    c.status = ST_OK;
    if (zero) begin
      c.len  = 0;
      c.addr = READ_BASE + u64_t'(pick(1 << 20));
      return c;
    end
    kind = aligned_only ? 0 : pick(10);
    if (kind < 4) begin
      lane  = 0;
      c.len = 256;
    end else if (kind < 7) begin
      lane  = pick(32);
      c.len = 1 + pick(256 - lane);
    end else begin
      lane  = pick(32);
      c.len = 1 + pick(48);
    end
    if (read_errors && chance(12)) begin
      case (pick(
          3
      ))
        0: page = READ_SLVERR_BASE;
        1: page = READ_DECERR_BASE;
        default: page = READ_MIXED_BASE;
      endcase
      page = page + u64_t'(4096 * pick(READ_ERROR_PAGES));
    end else begin
      page = READ_BASE + u64_t'(4096 * pick(READ_PAGES));
    end
    lines = (4096 - lane - c.len) / 32;
    if (!aligned_only && chance(10)) begin
      c.addr = page + u64_t'(32 * lines) + u64_t'(lane);
    end else begin
      c.addr = page + u64_t'(32 * pick(lines + 1)) + u64_t'(lane);
    end
    for (int k = 0; k < (int'(lane) + int'(c.len) + 31) / 32; k++) begin
      resp = read_response((c.addr & ~u64_t'(31)) + u64_t'(32 * k));
      if (resp[1] && c.status == ST_OK) begin
        c.status = read_status(resp);
      end
    end
    return c;
  endfunction

  // a grant takes the heads of the free lists, the chunk follows a cycle later
  function automatic void drive_chunks();
    int unsigned start;
    int unsigned p;
    bit          zero;
    chunk_item   c;
    o_alloc = '0;
    o_alloc_has_tag = '0;
    o_chunk_valid = 1'b0;
    if (pending_chunk != null) begin
      c = pending_chunk;
      pending_chunk = null;
      o_chunk_valid = 1'b1;
      o_chunk = '0;
      o_chunk.job = job_t'(pick(MAX_JOBS));
      o_chunk.queue = queue_t'(pick(64));
      o_chunk.tenant = tenant_t'(c.tenant);
      o_chunk.pipe = pipe_t'(c.pipe);
      o_chunk.has_tag = c.has_tag;
      o_chunk.tag = read_tag_t'(c.has_tag ? c.tag : pick(64));
      o_chunk.land = land_t'(c.land);
      o_chunk.entry = entry_t'(pick(16));
      o_chunk.key_slot = key_slot_t'(pick(1024));
      o_chunk.addr = c.addr;
      o_chunk.len = chunk_len_t'(c.len);
      o_chunk.section = SEC_PAYLOAD;
      o_chunk.first = chance(20);
      o_chunk.last = chance(20);
      // a zero-length chunk is landed at grant and is never reported
      if (!c.has_tag) begin
        c.landed = 1'b1;
        chunks_landed++;
        chunks_in_flight[c.pipe]--;
        free_queue[c.pipe].push_back(c);
      end
    end
    if (chunks_made >= chunk_target || !(first_cycle_after_reset || chance(grant_pct))) begin
      return;
    end
    zero  = chance(zero_chunk_pct);
    start = pick(NUM_PIPES);
    for (int i = 0; i < NUM_PIPES; i++) begin
      p = (start + i) % NUM_PIPES;
      if (!i_land_avail[p] || chunks_in_flight[p] >= chunk_limit) begin
        continue;
      end
      if (!zero && (!i_tag_avail[p] || read_tag_reserved[i_tag_id[p]])) begin
        continue;
      end
      check(land_owner[p][i_land_id[p]] == null, $sformatf(
            "landing slot %0d of pipe %0d offered while in use", i_land_id[p], p));
      if (!zero) begin
        check(32'(i_tag_id[p]) >= p * TAGS_PER_PIPE && 32'(i_tag_id[p]) < (p + 1) * TAGS_PER_PIPE,
              $sformatf("read tag %0d offered on pipe %0d", i_tag_id[p], p));
        check(tag_owner[i_tag_id[p]] == null, $sformatf(
              "read tag %0d offered while in use", i_tag_id[p]));
      end
      c = make_chunk(p, zero);
      c.land = 32'(i_land_id[p]);
      land_owner[p][c.land] = c;
      if (!zero) begin
        c.tag = 32'(i_tag_id[p]);
        tag_owner[c.tag] = c;
      end
      o_alloc[p] = 1'b1;
      o_alloc_has_tag[p] = !zero;
      pending_chunk = c;
      chunks_in_flight[p]++;
      chunks_made++;
      break;
    end
  endfunction

  function automatic void monitor_bus();
    chunk_item c;
    if (i_arvalid && i_arready && !i_arid[AXI_ID_W-1]) begin
      c = tag_owner[READ_TAG_W'(i_arid)];
      check(c != null && !c.ar_seen, $sformatf("read address for idle tag %0d", i_arid));
      if (c != null) begin
        c.ar_seen = 1'b1;
        check(u64_t'(i_araddr) == (c.addr & ~u64_t'(31)), $sformatf(
              "tag %0d read address %h for chunk at %h", i_arid, i_araddr, c.addr));
        check(int'(i_arlen) + 1 == (int'(c.addr[4:0]) + int'(c.len) + 31) / 32, $sformatf(
              "tag %0d read of %0d beats for %0d bytes at lane %0d",
              i_arid,
              i_arlen + 1,
              c.len,
              c.addr[4:0]
              ));
      end
    end
    if (i_rvalid && i_rready && !i_rid[AXI_ID_W-1] && i_rlast) begin
      c = tag_owner[READ_TAG_W'(i_rid)];
      if (c != null && c.ar_seen && !c.bus_done) begin
        c.bus_done = 1'b1;
        rlast_order.push_back(c);
      end
    end
  endfunction

  // landed chunks are checked window by window, then released
  function automatic void observe_landing();
    chunk_item   c;
    int unsigned lane;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (!i_land_valid[p]) begin
        continue;
      end
      c = land_owner[p][i_land_slot[p]];
      if (c != null && !c.has_tag) begin
        check(1'b0, $sformatf("zero-length chunk %0d reported landed on pipe %0d", c.serial, p));
        continue;
      end
      check(c != null && !c.landed, $sformatf("pipe %0d landed idle slot %0d", p, i_land_slot[p]));
      if (c == null || c.landed) begin
        continue;
      end
      check(!c.has_tag || c.bus_done, $sformatf("chunk %0d landed before its last beat", c.serial));
      check(i_land_status[p] == c.status, $sformatf(
            "chunk %0d landed with %s, expected %s",
            c.serial,
            i_land_status[p].name(),
            c.status.name()
            ));
      c.landed = 1'b1;
      chunks_landed++;
      bytes_landed += longint'(c.len);
      chunks_in_flight[p]--;
      if (measure_reads) begin
        if (chunks_landed == 256) begin
          window_start_cycle = cycle;
          window_start_bytes = bytes_landed;
        end
        if (window_start_cycle >= 0) begin
          read_window_cycles = cycle - window_start_cycle;
          read_window_bytes  = bytes_landed - window_start_bytes;
        end
      end
      lane = 32'(c.addr[4:0]);
      if (c.status == ST_OK && c.len != 0) begin
        if (full_reads) begin
          for (int o = lane; o < lane + c.len; o += 16) begin
            c.offsets.push_back(o);
          end
          c.offsets.push_back(pick(256));
          c.offsets.push_back(240 + pick(16));
        end else begin
          c.offsets.push_back(lane + pick(c.len));
        end
        read_queue[p].push_back(c);
      end else begin
        free_queue[p].push_back(c);
      end
    end
  endfunction

  // read tags come back in the order their bursts finished
  function automatic void observe_tag_free();
    chunk_item c;
    if (!i_tag_free_valid) begin
      return;
    end
    check(rlast_order.size() != 0, "read tag released without a finished burst");
    if (rlast_order.size() == 0) begin
      return;
    end
    c = rlast_order.pop_front();
    check(i_tag_free_tenant == tenant_t'(c.tenant), $sformatf(
          "tag %0d released for tenant %0d, chunk of tenant %0d", c.tag, i_tag_free_tenant, c.tenant
          ));
    tag_owner[c.tag] = null;
  endfunction

  // a window read returns two cycles later, bytes past the chunk are ignored
  function automatic void check_land_reads();
    land_read          e;
    int unsigned       slot_byte;
    int unsigned       lane;
    u64_t              base;
    logic        [7:0] got;
    for (int p = 0; p < NUM_PIPES; p++) begin
      while (read_expect[p].size() != 0 && read_expect[p][0].due <= cycle) begin
        e = read_expect[p].pop_front();
        check(e.due == cycle, "landing read result missed");
        lane = 32'(e.chunk.addr[4:0]);
        base = e.chunk.addr & ~u64_t'(31);
        for (int j = 0; j < BLOCK_BYTES; j++) begin
          slot_byte = e.offset + j;
          if (slot_byte < 256 && slot_byte >= lane && slot_byte < lane + e.chunk.len) begin
            got = i_land_rd_data[p][BLOCK_W-1-8*j-:8];
            bytes_checked++;
            check(got == mem_read(base + u64_t'(slot_byte)), $sformatf(
                  "chunk %0d slot byte %0d read %h, memory %h",
                  e.chunk.serial,
                  slot_byte,
                  got,
                  mem_read(
                      base + u64_t'(slot_byte)
                  )
                  ));
          end
        end
        e.chunk.reads_out--;
        if (e.chunk.reads_out == 0 && e.chunk.offsets.size() == 0) begin
          free_queue[p].push_back(e.chunk);
        end
      end
    end
  endfunction

  function automatic void drive_land_reads();
    chunk_item c;
    land_read  e;
    o_land_rd_valid   = '0;
    o_land_free_valid = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (read_queue[p].size() != 0 && chance(land_rd_pct)) begin
        c = read_queue[p][pick(read_queue[p].size())];
        e = new();
        e.due = cycle + 2;
        e.chunk = c;
        e.offset = c.offsets.pop_front();
        c.reads_out++;
        o_land_rd_valid[p]  = 1'b1;
        o_land_rd_slot[p]   = land_t'(c.land);
        o_land_rd_offset[p] = 8'(e.offset);
        read_expect[p].push_back(e);
        if (c.offsets.size() == 0) begin
          foreach (read_queue[p][i]) begin
            if (read_queue[p][i] == c) begin
              read_queue[p].delete(i);
              break;
            end
          end
        end
      end
      if (free_queue[p].size() != 0 && chance(land_free_pct)) begin
        c = free_queue[p].pop_front();
        o_land_free_valid[p] = 1'b1;
        o_land_free_slot[p] = land_t'(c.land);
        land_owner[p][c.land] = null;
        chunks_freed++;
      end
    end
  endfunction

  // unexpected read data on IDs with nothing outstanding
  function automatic void drive_strays();
    int unsigned id;
    if (stray_made >= stray_target || !chance(1)) begin
      return;
    end
    if (chance(50)) begin
      expect_stray(1'b1, 64 + CTRL_READ_TAGS + pick(64 - CTRL_READ_TAGS));
    end else begin
      id = pick(DATA_READ_TAGS);
      if (tag_owner[id] == null && !read_tag_reserved[id]) begin
        read_tag_reserved[id] = 1'b1;
        expect_stray(1'b1, id);
      end
    end
  endfunction

  // Inputs toggle at random in reset, where the data mover must take nothing.
  function automatic void drive_reset_noise();
    if (noise_rng == 0) begin
      noise_rng = seed_state(seed, 12);
    end
    o_alloc = NUM_PIPES'(next_random(noise_rng));
    o_alloc_has_tag = NUM_PIPES'(next_random(noise_rng));
    o_chunk_valid = next_random(noise_rng) % 2 == 0;
    o_chunk = $bits(chunk_t)'({4{next_random(noise_rng)}});
    o_chunk.pipe = pipe_t'(next_random(noise_rng) % NUM_PIPES);
    o_land_rd_valid = NUM_PIPES'(next_random(noise_rng));
    o_land_free_valid = NUM_PIPES'(next_random(noise_rng));
    for (int p = 0; p < NUM_PIPES; p++) begin
      o_land_rd_slot[p]   = land_t'(next_random(noise_rng));
      o_land_rd_offset[p] = 8'(next_random(noise_rng));
      o_land_free_slot[p] = land_t'(next_random(noise_rng));
    end
  endfunction

  initial begin
    noise_rng = 0;
    clear();
  end

  always @(i_step) begin
    if (!i_rst_n) begin
      clear();
      drive_reset_noise();
    end else begin
      monitor_bus();
      observe_landing();
      observe_tag_free();
      check_land_reads();
      drive_chunks();
      drive_land_reads();
      drive_strays();
    end
    o_idle = chunks_made == chunk_target && chunks_freed == chunk_target && pending_chunk == null;
  end

endmodule
