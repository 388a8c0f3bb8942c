module vb_dma_tb_ctrl
  import vb_pkg::*;
  import vb_dma_tb_pkg::*;
(
    input  logic                      i_step,
    input  logic                      i_rst_n,
    output logic                      o_idle,
    // control reads
    output logic                      o_cr_req_valid,
    input  logic                      i_cr_req_ready,
    output ctrl_tag_t                 o_cr_req_tag,
    output addr_t                     o_cr_req_addr,
    output logic      [          3:0] o_cr_req_beats,
    input  logic                      i_cr_rsp_valid,
    input  ctrl_tag_t                 i_cr_rsp_tag,
    input  beat_t                     i_cr_rsp_data,
    input  logic                      i_cr_rsp_last,
    input  axi_resp_e                 i_cr_rsp_resp,
    // control writes
    output logic                      o_cw_req_valid,
    input  logic                      i_cw_req_ready,
    output ctrl_tag_t                 o_cw_req_tag,
    output addr_t                     o_cw_req_addr,
    output logic      [          3:0] o_cw_req_beats,
    output logic                      o_cw_data_valid,
    input  logic                      i_cw_data_ready,
    output beat_t                     o_cw_data,
    output strb_t                     o_cw_strb,
    output logic                      o_cw_data_last,
    input  logic                      i_cw_rsp_valid,
    input  ctrl_tag_t                 i_cw_rsp_tag,
    input  axi_resp_e                 i_cw_rsp_resp,
    // bus monitor
    input  logic                      i_arvalid,
    input  logic                      i_arready,
    input  logic      [ AXI_ID_W-1:0] i_arid,
    input  addr_t                     i_araddr,
    input  logic      [AXI_LEN_W-1:0] i_arlen,
    input  logic                      i_awvalid,
    input  logic                      i_awready,
    input  logic      [ AXI_ID_W-1:0] i_awid,
    input  addr_t                     i_awaddr,
    input  logic      [AXI_LEN_W-1:0] i_awlen
);

  class ctrl_read_item;
    int unsigned tag;
    u64_t        addr;
    int unsigned beats;
    int unsigned beat;
    bit          ar_seen;
  endclass

  class ctrl_write_item;
    int unsigned tag;
    u64_t        addr;
    int unsigned beats;
    int unsigned sent;
    beat_t       data    [$];
    strb_t       strb    [$];
    bit          aw_seen;
  endclass

  u64_t           rng;
  u64_t           noise_rng;
  ctrl_read_item  reads        [ CTRL_READ_TAGS];
  ctrl_read_item  read_driven;
  bit             read_fired;
  ctrl_write_item writes       [CTRL_WRITE_TAGS];
  ctrl_write_item write_driven;
  bit             write_fired;
  ctrl_write_item data_queue   [              $];
  bit             data_fired;
  bit             data_valid;
  u64_t           write_cursor [              3];
  int unsigned    reads_made;
  int unsigned    writes_made;

  function automatic int unsigned pick(input int unsigned bound);
    return (bound == 0) ? 0 : next_random(rng) % bound;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (next_random(rng) % 100) < percent;
  endfunction

  function automatic void clear();
    rng = seed_state(seed, 4);
    for (int t = 0; t < CTRL_READ_TAGS; t++) begin
      reads[t] = null;
    end
    for (int t = 0; t < CTRL_WRITE_TAGS; t++) begin
      writes[t] = null;
    end
    read_driven  = null;
    read_fired   = 1'b0;
    write_driven = null;
    write_fired  = 1'b0;
    data_queue.delete();
    data_fired = 1'b0;
    reads_made = 0;
    writes_made = 0;
    write_cursor[0] = CTRL_WRITE_BASE;
    write_cursor[1] = WRITE_SLVERR_BASE + 64'h8000_0000;
    write_cursor[2] = WRITE_DECERR_BASE + 64'h8000_0000;
    o_cr_req_valid = 1'b0;
    o_cr_req_tag = '0;
    o_cr_req_addr = '0;
    o_cr_req_beats = '0;
    o_cw_req_valid = 1'b0;
    o_cw_req_tag = '0;
    o_cw_req_addr = '0;
    o_cw_req_beats = '0;
    o_cw_data_valid = 1'b0;
    data_valid = 1'b0;
    o_cw_data = '0;
    o_cw_strb = '0;
    o_cw_data_last = 1'b0;
  endfunction

  function automatic ctrl_read_item make_read(input int unsigned tag);
    ctrl_read_item r;
    u64_t          page;
    int unsigned   lane;
    r = new();
    r.tag = tag;
    r.beats = 1 + pick(8);
    if (read_errors && chance(15)) begin
      page = (chance(50) ? READ_MIXED_BASE : READ_SLVERR_BASE) +
          u64_t'(4096 * pick(READ_ERROR_PAGES));
    end else begin
      page = READ_BASE + u64_t'(4096 * pick(READ_PAGES));
    end
    lane   = chance(50) ? 0 : 16;
    r.addr = page + u64_t'(32 * pick(128 - r.beats + 1)) + u64_t'(lane);
    return r;
  endfunction

  // data and strobes are fixed at the request, the expected image with them
  function automatic ctrl_write_item make_write(input int unsigned tag);
    ctrl_write_item w;
    int unsigned    region;
    int unsigned    lane;
    u64_t           line;
    strb_t          strb;
    beat_t          data;
    w = new();
    w.tag = tag;
    w.beats = 1 + pick(8);
    region = (write_errors && chance(12)) ? 1 + pick(2) : 0;
    lane = chance(50) ? 0 : 16;
    if (((write_cursor[region] & 64'hfff) + u64_t'(32 * w.beats)) > 4096) begin
      write_cursor[region] = (write_cursor[region] | 64'hfff) + 1;
    end
    w.addr = write_cursor[region] + u64_t'(lane);
    write_cursor[region] += u64_t'(32 * w.beats);
    for (int k = 0; k < int'(w.beats); k++) begin
      strb = chance(70) ? '1 : strb_t'(next_random(rng));
      if (k == 0) begin
        strb = strb & ('1 << lane);
      end
      for (int i = 0; i < DATA_W / 32; i++) begin
        data[32*i+:32] = next_random(rng);
      end
      w.strb.push_back(strb);
      w.data.push_back(data);
      line = (w.addr & ~u64_t'(31)) + u64_t'(32 * k);
      if (region == 0) begin
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (strb[i]) begin
            expected_data[line+u64_t'(i)] = data[8*i+:8];
          end
        end
      end
    end
    return w;
  endfunction

  function automatic void drive();
    int unsigned tag;

    // read requests, held until taken
    if (read_fired) begin
      read_driven = null;
      read_fired  = 1'b0;
    end
    if (read_driven == null && reads_made < ctrl_read_target && (first_cycle_after_reset || chance(
            30
        ))) begin
      tag = pick(CTRL_READ_TAGS);
      if (reads[tag] == null && !ctrl_read_reserved[tag]) begin
        reads[tag]  = make_read(tag);
        read_driven = reads[tag];
        reads_made++;
      end
    end
    o_cr_req_valid = read_driven != null;
    if (read_driven != null) begin
      o_cr_req_tag = ctrl_tag_t'(read_driven.tag);
      o_cr_req_addr = read_driven.addr;
      o_cr_req_beats = 4'(read_driven.beats);
      read_fired = i_cr_req_ready;
    end

    // write requests
    if (write_fired) begin
      data_queue.push_back(write_driven);
      write_driven = null;
      write_fired  = 1'b0;
    end
    if (write_driven == null && writes_made < ctrl_write_target &&
        (first_cycle_after_reset || chance(
            30
        ))) begin
      tag = pick(CTRL_WRITE_TAGS);
      if (writes[tag] == null && !ctrl_write_reserved[tag]) begin
        writes[tag]  = make_write(tag);
        write_driven = writes[tag];
        writes_made++;
      end
    end
    o_cw_req_valid = write_driven != null;
    if (write_driven != null) begin
      o_cw_req_tag = ctrl_tag_t'(write_driven.tag);
      o_cw_req_addr = write_driven.addr;
      o_cw_req_beats = 4'(write_driven.beats);
      write_fired = i_cw_req_ready;
    end

    // write data in request order, held until taken
    if (data_fired) begin
      data_queue[0].sent++;
      if (data_queue[0].sent == data_queue[0].beats) begin
        void'(data_queue.pop_front());
      end
    end
    if (!data_valid || data_fired) begin
      data_valid = data_queue.size() != 0 && chance(cw_data_pct);
    end
    data_fired = 1'b0;
    o_cw_data_valid = data_valid;
    if (data_valid) begin
      o_cw_data = data_queue[0].data[data_queue[0].sent];
      o_cw_strb = data_queue[0].strb[data_queue[0].sent];
      o_cw_data_last = data_queue[0].sent + 1 == data_queue[0].beats;
      data_fired = i_cw_data_ready;
    end
  endfunction

  function automatic void monitor_bus();
    ctrl_read_item  r;
    ctrl_write_item w;
    if (i_arvalid && i_arready && i_arid >= 7'd64 && i_arid < 7'd64 + 7'(CTRL_READ_TAGS)) begin
      r = reads[int'(i_arid)-64];
      check(r != null && !r.ar_seen, $sformatf("control read address for idle tag %0d", i_arid - 64
            ));
      if (r != null) begin
        r.ar_seen = 1'b1;
        check(u64_t'(i_araddr) == r.addr && int'(i_arlen) + 1 == r.beats, $sformatf(
              "control read %0d address %h beats %0d", r.tag, i_araddr, i_arlen + 1));
      end
    end
    if (i_awvalid && i_awready && i_awid >= 7'd64 && i_awid < 7'd64 + 7'(CTRL_WRITE_TAGS)) begin
      w = writes[int'(i_awid)-64];
      check(w != null && !w.aw_seen, $sformatf("control write address for idle tag %0d", i_awid - 64
            ));
      if (w != null) begin
        w.aw_seen = 1'b1;
        check(u64_t'(i_awaddr) == w.addr && int'(i_awlen) + 1 == w.beats, $sformatf(
              "control write %0d address %h beats %0d", w.tag, i_awaddr, i_awlen + 1));
      end
    end
  endfunction

  // every read beat with the memory line and its response, writes by response
  function automatic void observe();
    ctrl_read_item  r;
    ctrl_write_item w;
    u64_t           line;
    beat_t          expected;
    if (i_cr_rsp_valid) begin
      r = reads[i_cr_rsp_tag];
      check(r != null && r.ar_seen, $sformatf("control read data for idle tag %0d", i_cr_rsp_tag));
      if (r != null) begin
        line = (r.addr & ~u64_t'(31)) + u64_t'(32 * r.beat);
        for (int i = 0; i < BEAT_BYTES; i++) begin
          expected[8*i+:8] = mem_read(line + u64_t'(i));
        end
        check(i_cr_rsp_data == expected, $sformatf("control read %0d beat %0d data", r.tag, r.beat
              ));
        check(i_cr_rsp_resp == axi_resp_e'(read_response(line)), $sformatf(
              "control read %0d beat %0d response %s", r.tag, r.beat, i_cr_rsp_resp.name()));
        check(i_cr_rsp_last == (r.beat + 1 == r.beats), $sformatf(
              "control read %0d last flag on beat %0d", r.tag, r.beat));
        r.beat++;
        if (i_cr_rsp_last) begin
          reads[r.tag] = null;
          ctrl_reads_done++;
        end
      end
    end
    if (i_cw_rsp_valid) begin
      w = (int'(i_cw_rsp_tag) < CTRL_WRITE_TAGS) ? writes[CTRL_WRITE_TAG_W'(i_cw_rsp_tag)] : null;
      check(w != null && w.aw_seen && w.sent == w.beats, $sformatf(
            "control write response for tag %0d", i_cw_rsp_tag));
      if (w != null) begin
        check(i_cw_rsp_resp == axi_resp_e'(write_response(w.addr)), $sformatf(
              "control write %0d response %s", w.tag, i_cw_rsp_resp.name()));
        writes[w.tag] = null;
        ctrl_writes_done++;
      end
    end
  endfunction

  // unexpected responses on idle control tags
  function automatic void drive_strays();
    int unsigned tag;
    if (stray_made >= stray_target || !chance(1)) begin
      return;
    end
    if (chance(50)) begin
      tag = pick(CTRL_READ_TAGS);
      if (reads[tag] == null && !ctrl_read_reserved[tag] && read_driven == null) begin
        ctrl_read_reserved[tag] = 1'b1;
        expect_stray(1'b1, 64 + tag);
      end
    end else begin
      tag = pick(CTRL_WRITE_TAGS);
      if (writes[tag] == null && !ctrl_write_reserved[tag] && write_driven == null) begin
        ctrl_write_reserved[tag] = 1'b1;
        expect_stray(1'b0, 64 + tag);
      end
    end
  endfunction

  // Inputs toggle at random in reset, where the data mover must take nothing.
  function automatic void drive_reset_noise();
    int unsigned page;
    if (noise_rng == 0) begin
      noise_rng = seed_state(seed, 14);
    end
    o_cr_req_valid = next_random(noise_rng) % 2 == 0;
    o_cr_req_tag = ctrl_tag_t'(next_random(noise_rng));
    page = next_random(noise_rng) % 1024;
    o_cr_req_addr = READ_BASE + u64_t'(4096 * page);
    o_cr_req_beats = 4'(1 + next_random(noise_rng) % 8);
    o_cw_req_valid = next_random(noise_rng) % 2 == 0;
    o_cw_req_tag = ctrl_tag_t'(next_random(noise_rng));
    page = next_random(noise_rng) % 1024;
    o_cw_req_addr = CTRL_WRITE_BASE + u64_t'(4096 * page);
    o_cw_req_beats = 4'(1 + next_random(noise_rng) % 8);
    o_cw_data_valid = next_random(noise_rng) % 2 == 0;
    o_cw_data = {8{next_random(noise_rng)}};
    o_cw_strb = strb_t'(next_random(noise_rng));
    o_cw_data_last = next_random(noise_rng) % 2 == 0;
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
      observe();
      drive();
      drive_strays();
    end
    o_idle = reads_made == ctrl_read_target && ctrl_reads_done == ctrl_read_target &&
        writes_made == ctrl_write_target && ctrl_writes_done == ctrl_write_target;
  end

endmodule
