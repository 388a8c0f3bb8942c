module tb_axi_memory
  import vb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic  [ AXI_ID_W-1:0] i_awid,
    input  addr_t                 i_awaddr,
    input  logic  [AXI_LEN_W-1:0] i_awlen,
    input  logic  [          2:0] i_awsize,
    input  logic  [          1:0] i_awburst,
    input  logic  [          3:0] i_awcache,
    input  logic  [          2:0] i_awprot,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  beat_t                 i_wdata,
    input  strb_t                 i_wstrb,
    input  logic                  i_wlast,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic  [ AXI_ID_W-1:0] o_bid,
    output logic  [          1:0] o_bresp,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic  [ AXI_ID_W-1:0] i_arid,
    input  addr_t                 i_araddr,
    input  logic  [AXI_LEN_W-1:0] i_arlen,
    input  logic  [          2:0] i_arsize,
    input  logic  [          1:0] i_arburst,
    input  logic  [          3:0] i_arcache,
    input  logic  [          2:0] i_arprot,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic  [ AXI_ID_W-1:0] o_rid,
    output beat_t                 o_rdata,
    output logic  [          1:0] o_rresp,
    output logic                  o_rlast
);

  import tb_pkg::*;
  import tb_coverage_pkg::collector;

  localparam int unsigned PAYLOAD_READ_IDS = 64;
  localparam int unsigned PAYLOAD_WRITE_IDS = 64;
  localparam int unsigned CONTROL_ID_LOW = 64;
  localparam int unsigned CONTROL_READ_ID_HIGH = 96;
  localparam int unsigned CONTROL_WRITE_ID_HIGH = 72;
  localparam logic [2:0] BEAT_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  read_txn     read_queue         [AXI_IDS]      [$];
  write_txn    write_queue        [AXI_IDS]      [$];
  write_txn    write_pairing      [      $];
  int          read_current;
  read_txn     r_txn;
  write_txn    b_txn;
  bit          in_reset;

  // port rule counts
  int unsigned read_beats_out;
  int unsigned read_beats_peak;
  int unsigned tenant_reads       [int unsigned];
  int unsigned tenant_read_peak   [int unsigned];
  int unsigned tenant_writes      [int unsigned];
  int unsigned tenant_write_peak  [int unsigned];
  int unsigned tenant_stalled_peak[int unsigned];
  int unsigned stall_base         [int unsigned];
  bit          stalled            [int unsigned];
  int unsigned tenant_jobs        [int unsigned];
  int unsigned tenant_job_peak    [int unsigned];
  bit          trace_control;

  // stray beat, an R or B with an ID that has nothing outstanding
  bit          stray_armed;
  bit          stray_write;
  int          stray_id;
  int unsigned stray_response;
  bit          stray_after_end;
  bit          stray_r_out;
  bit          stray_b_out;
  int unsigned strays_sent;

  function automatic address_t beat_base(input address_t address);
    return address & ~64'h1F;
  endfunction

  function automatic void clear();
    foreach (read_queue[id]) read_queue[id].delete();
    foreach (write_queue[id]) write_queue[id].delete();
    write_pairing.delete();
    read_beats_out = 0;
    tenant_reads.delete();
    tenant_writes.delete();
    stall_base.delete();
    stalled.delete();
    tenant_jobs.delete();
    read_current = -1;
    stray_armed  = 1'b0;
    stray_r_out  = 1'b0;
    stray_b_out  = 1'b0;
    r_txn        = null;
    b_txn        = null;
    o_awready    = 1'b0;
    o_wready     = 1'b0;
    o_arready    = 1'b0;
    o_rvalid     = 1'b0;
    o_rid        = '0;
    o_rdata      = '0;
    o_rresp      = '0;
    o_rlast      = 1'b0;
    o_bvalid     = 1'b0;
    o_bid        = '0;
    o_bresp      = '0;
  endfunction

  typedef struct {
    address_t    low;
    address_t    high;
    int unsigned read_min;
    int unsigned read_max;
    int unsigned write_min;
    int unsigned write_max;
  } latency_range_t;

  // the first range an access touches sets its latency, the lat command the rest
  latency_range_t latency_ranges[$];

  function automatic void add_latency_range(
      input address_t low, input address_t high, input int unsigned read_min,
      input int unsigned read_max, input int unsigned write_min, input int unsigned write_max);
    latency_range_t range;
    // a range given again takes the new latencies
    foreach (latency_ranges[i]) begin
      if (latency_ranges[i].low == low && latency_ranges[i].high == high) begin
        latency_ranges[i].read_min  = read_min;
        latency_ranges[i].read_max  = read_max;
        latency_ranges[i].write_min = write_min;
        latency_ranges[i].write_max = write_max;
        return;
      end
    end
    range.low       = low;
    range.high      = high;
    range.read_min  = read_min;
    range.read_max  = read_max;
    range.write_min = write_min;
    range.write_max = write_max;
    latency_ranges.push_back(range);
  endfunction

  function automatic int unsigned latency(input bit is_write, input address_t low,
                                          input address_t high);
    foreach (latency_ranges[i]) begin
      if (low < latency_ranges[i].high && latency_ranges[i].low < high) begin
        if (is_write) return draw(latency_ranges[i].write_min, latency_ranges[i].write_max);
        return draw(latency_ranges[i].read_min, latency_ranges[i].read_max);
      end
    end
    if (is_write) return draw(write_latency_min, write_latency_max);
    return draw(read_latency_min, read_latency_max);
  endfunction

  // address phase rules shared by AR and AW
  function automatic void check_request(input string channel, input int id, input bit is_write,
                                        input address_t address, input int unsigned beats,
                                        input logic [2:0] size, input logic [1:0] burst,
                                        input logic [3:0] cache, input logic [2:0] prot);
    address_t last = beat_base(address) + 64'(MEMORY_BEAT_BYTES * beats) - 1;
    bit in_plan = (id >= CONTROL_ID_LOW &&
                   id < (is_write ? CONTROL_WRITE_ID_HIGH : CONTROL_READ_ID_HIGH)) ||
        (id < (is_write ? PAYLOAD_WRITE_IDS : PAYLOAD_READ_IDS));
    if (size != BEAT_SIZE) fail($sformatf("%s id %0d: AxSIZE %0d, not 5", channel, id, size));
    if (burst != BURST_INCR)
      fail($sformatf("%s id %0d: AxBURST %0d, not INCR", channel, id, burst));
    if (cache != CACHE_MODIFIABLE_BUFFERABLE) begin
      fail($sformatf("%s id %0d: AxCACHE %b, not 0011", channel, id, cache));
    end
    if (prot != 3'b000) fail($sformatf("%s id %0d: AxPROT %b, not 000", channel, id, prot));
    if (((address ^ last) >> 12) != 0) begin
      fail($sformatf(
           "%s id %0d: burst at %h of %0d beats crosses a 4 KiB boundary",
           channel,
           id,
           address,
           beats
           ));
    end
    if (!in_plan) fail($sformatf("%s id %0d is outside the AXI ID plan", channel, id));
  endfunction

  function automatic void accept_read();
    read_txn txn = new;
    int id = int'(i_arid);
    check_request("AR", id, 1'b0, i_araddr, int'(i_arlen) + 1, i_arsize, i_arburst, i_arcache,
                  i_arprot);
    if (id < PAYLOAD_READ_IDS && read_queue[id].size() != 0) begin
      fail($sformatf("AR id %0d: payload read ID reused while a read with it is outstanding", id));
    end
    txn.id = i_arid;
    txn.address = i_araddr;
    txn.beats = int'(i_arlen) + 1;
    txn.next_beat = 0;
    txn.taken_cycle = cycle;
    txn.ready_cycle = cycle + longint'(latency(1'b0, beat_base(i_araddr), beat_base(i_araddr) +
                                               64'(MEMORY_BEAT_BYTES * txn.beats)));
    txn.response = access_response(beat_base(i_araddr),
                                   beat_base(i_araddr) + 64'(MEMORY_BEAT_BYTES * txn.beats));
    read_queue[id].push_back(txn);
    collector.burst(1'b0, txn.beats, txn.address, txn.response);
    if (id < PAYLOAD_READ_IDS) begin
      read_issued(beat_base(i_araddr), beat_base(i_araddr) + 64'(MEMORY_BEAT_BYTES * txn.beats),
                  cycle + 1);
      count_read(txn);
    end else begin
      count_descriptors(txn);
    end
  endfunction

  // job entries per tenant
  // A write whose data came before its address may be a completion not yet
  // counted, so each such write raises the bound by one.
  function automatic void count_descriptors(input read_txn txn);
    int unsigned slack = 0;
    foreach (job_rings[i]) begin
      int unsigned tenant = job_rings[i].tenant;
      if (txn.address < job_rings[i].sq_low || txn.address >= job_rings[i].sq_high) continue;
      tenant_jobs[tenant] = (tenant_jobs.exists(tenant) ? tenant_jobs[tenant] : 0) + txn.beats / 2;
      if (!tenant_job_peak.exists(tenant) || tenant_jobs[tenant] > tenant_job_peak[tenant]) begin
        tenant_job_peak[tenant] = tenant_jobs[tenant];
      end
      foreach (write_pairing[j]) slack += int'(!write_pairing[j].has_address);
      if (job_caps.exists(tenant) && tenant_jobs[tenant] > job_caps[tenant] + slack) begin
        fail($sformatf(
             "AR id %0d: tenant %0d holds %0d job entries, more than %0d",
             txn.id,
             tenant,
             tenant_jobs[tenant],
             job_caps[tenant] + slack
             ));
      end
      break;
    end
  endfunction

  function automatic void release_job(input address_t entry);
    foreach (job_rings[i]) begin
      if (entry >= job_rings[i].cq_low && entry < job_rings[i].cq_high && tenant_jobs.exists(
              job_rings[i].tenant
          ) && tenant_jobs[job_rings[i].tenant] != 0) begin
        tenant_jobs[job_rings[i].tenant]--;
        break;
      end
    end
  endfunction

  // payload read beats in flight and reads per tenant, from AR to the last R beat
  function automatic void count_read(input read_txn txn);
    int unsigned tenant;
    read_beats_out += txn.beats;
    if (read_beats_out > read_beats_peak) read_beats_peak = read_beats_out;
    if (read_beats_limit != 0 && read_beats_out > read_beats_limit) begin
      fail($sformatf(
           "AR id %0d: %0d payload read beats outstanding, more than %0d",
           txn.id,
           read_beats_out,
           read_beats_limit
           ));
    end
    if (!read_tracked_beats.exists(txn.address >> 5)) return;
    tenant = read_tracked_beats[txn.address>>5];
    txn.tenant = int'(tenant);
    tenant_reads[tenant] = (tenant_reads.exists(tenant) ? tenant_reads[tenant] : 0) + 1;
    if (!tenant_read_peak.exists(tenant) || tenant_reads[tenant] > tenant_read_peak[tenant]) begin
      tenant_read_peak[tenant] = tenant_reads[tenant];
    end
    if (read_caps.exists(tenant) && tenant_reads[tenant] > read_caps[tenant]) begin
      fail($sformatf(
           "AR id %0d: tenant %0d has %0d payload reads outstanding, above its cap of %0d",
           txn.id,
           tenant,
           tenant_reads[tenant],
           read_caps[tenant]
           ));
    end
  endfunction

  function automatic void count_read_beat(input read_txn txn, input bit last);
    read_beats_out--;
    if (last && txn.tenant >= 0) tenant_reads[txn.tenant]--;
  endfunction

  // completion entry against its job's output
  // The memory stores a write only when its B response is taken, so an entry
  // written before a B of its job finds old bytes in the destination.
  function automatic void check_completion_beat(input write_txn txn, input int beat);
    address_t address = beat_base(txn.address) + 64'(MEMORY_BEAT_BYTES * beat);
    for (int entry = 0; entry < 2; entry++) begin
      address_t entry_address = address + 64'(16 * entry);
      if (txn.strobes[beat][16*entry+:16] != 16'hFFFF) continue;
      guard_completion(entry_address);
      release_job(entry_address);
      if (!completion_data.exists(entry_address)) continue;
      foreach (completion_data[entry_address][i]) begin
        completion_data_t check = completion_data[entry_address][i];
        foreach (check.data[j]) begin
          if (memory_read(check.destination + 64'(j)) != check.data[j]) begin
            fail($sformatf(
                 "line %0d: completion entry %h written while byte %h of its destination holds %h, not %h",
                 check.line,
                 entry_address,
                 check.destination + 64'(j),
                 memory_read(
                     check.destination + 64'(j)
                 ),
                 check.data[j]
                 ));
            break;
          end
        end
        completion_data_checked++;
      end
      completion_data.delete(entry_address);
    end
  endfunction

  // payload write IDs held per tracked tenant, from AW to B
  function automatic void count_write(input write_txn txn);
    int unsigned tenant;
    if (!tracked_beats.exists(txn.address >> 5)) return;
    tenant = tracked_beats[txn.address>>5];
    txn.tenant = int'(tenant);
    tenant_writes[tenant] = (tenant_writes.exists(tenant) ? tenant_writes[tenant] : 0) + 1;
    if (!tenant_write_peak.exists(
            tenant
        ) || tenant_writes[tenant] > tenant_write_peak[tenant]) begin
      tenant_write_peak[tenant] = tenant_writes[tenant];
    end
  endfunction

  // write IDs per tenant against the flowing and stalled limits
  function automatic void check_write_ids();
    bit now_stalled[int unsigned];
    foreach (write_queue[id]) begin
      if (id >= int'(PAYLOAD_WRITE_IDS)) continue;
      foreach (write_queue[id][i]) begin
        write_txn txn = write_queue[id][i];
        if (txn.tenant >= 0 && cycle >= txn.beat_cycles[txn.beat_cycles.size()-1] +
            longint'(write_ids_stall_cycles)) begin
          now_stalled[txn.tenant] = 1'b1;
        end
      end
    end
    foreach (tenant_writes[tenant]) begin
      int unsigned count = tenant_writes[tenant];
      int unsigned bound = write_ids_limit + write_ids_carry;
      if (now_stalled.exists(tenant)) begin
        if (!stalled.exists(tenant) || !stalled[tenant]) begin
          stall_base[tenant] = count > write_ids_stalled ? count : write_ids_stalled;
        end
        stalled[tenant] = 1'b1;
        bound = stall_base[tenant] + write_ids_carry;
        if (!tenant_stalled_peak.exists(tenant) || count > tenant_stalled_peak[tenant]) begin
          tenant_stalled_peak[tenant] = count;
        end
      end else begin
        stalled[tenant] = 1'b0;
      end
      if (count > bound) begin
        fail($sformatf(
             "tenant %0d holds %0d payload write IDs, more than %0d%s",
             tenant,
             count,
             bound,
             stalled[tenant] ? " while stalled" : ""
             ));
      end
    end
  endfunction

  function automatic void report_port_checks();
    if (read_beats_limit != 0) begin
      $display("PORT read_beats peak=%0d limit=%0d", read_beats_peak, read_beats_limit);
    end
    foreach (tenant_read_peak[tenant]) begin
      $display("PORT reads tenant=%0d peak=%0d cap=%0d", tenant, tenant_read_peak[tenant],
               read_caps.exists(tenant) ? read_caps[tenant] : 0);
    end
    if (write_ids_checked) begin
      foreach (tenant_write_peak[tenant]) begin
        $display("PORT write_ids tenant=%0d peak=%0d stalled_peak=%0d", tenant,
                 tenant_write_peak[tenant], tenant_stalled_peak.exists(tenant
                 ) ? tenant_stalled_peak[tenant] : 0);
      end
    end
    foreach (tenant_job_peak[tenant]) begin
      if (job_caps.exists(tenant)) begin
        $display("PORT jobs tenant=%0d peak=%0d limit=%0d", tenant, tenant_job_peak[tenant],
                 job_caps[tenant]);
      end
    end
    if (completion_data_checked != 0 || completion_data.size() != 0) begin
      $display("PORT completion_data checked=%0d", completion_data_checked);
    end
    foreach (completion_data[address]) begin
      fail($sformatf(
           "line %0d: completion entry %h was never written",
           completion_data[address][0].line,
           address
           ));
    end
  endfunction

  // Handshakes are judged before the rising edge that carries them, so they
  // are stamped with the count that edge gives.
  function automatic void record_write(input write_txn txn);
    for (int beat = 0; beat < txn.beats; beat++) begin
      address_t address = beat_base(txn.address) + 64'(MEMORY_BEAT_BYTES * beat);
      longint unsigned taken = txn.beat_cycles[beat] > txn.address_cycle ?
          txn.beat_cycles[beat] : txn.address_cycle;
      if (int'(txn.id) < PAYLOAD_WRITE_IDS && tracked_beats.exists(address >> 5)) begin
        share_beat_t share;
        share.tenant = tracked_beats[address>>5];
        share.bytes  = $countones(txn.strobes[beat]);
        share.cycle  = taken;
        share_beats.push_back(share);
      end
      if (int'(txn.id) >= CONTROL_ID_LOW) begin
        for (int entry = 0; entry < 2; entry++) begin
          if (txn.strobes[beat][16*entry+:16] == 16'hFFFF) begin
            completion_cycles[address+64'(16*entry)].push_back(taken);
          end
        end
      end
    end
  endfunction

  // a read taken before a cycle that has not sent its last beat, touching [low, high)
  function automatic bit read_outstanding(input address_t low, input address_t high,
                                          input longint unsigned taken_before);
    foreach (read_queue[id]) begin
      foreach (read_queue[id][i]) begin
        read_txn  txn = read_queue[id][i];
        address_t last = beat_base(txn.address) + 64'(MEMORY_BEAT_BYTES * txn.beats);
        if (txn.taken_cycle < taken_before && txn.address < high && last > low) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // write data may come before its address, so AW and W are paired in order
  function automatic void complete_writes();
    while (write_pairing.size() != 0 && write_pairing[0].has_address &&
           write_pairing[0].data_done) begin
      write_txn txn = write_pairing.pop_front();
      logic [31:0] below = 32'hFFFF_FFFF >> (32 - int'(txn.address[4:0]));
      if (txn.address[4:0] != 5'd0 && (txn.strobes[0] & below) != 0) begin
        fail($sformatf(
             "AW id %0d: WSTRB %h sets bytes below AWADDR %h", txn.id, txn.strobes[0], txn.address
             ));
      end
      record_write(txn);
      txn.ready_cycle = cycle +
          longint'(latency(1'b1, beat_base(txn.address),
                           beat_base(txn.address) + 64'(MEMORY_BEAT_BYTES * txn.beats)));
      txn.response = access_response(beat_base(txn.address),
                                     beat_base(txn.address) + 64'(MEMORY_BEAT_BYTES * txn.beats));
      if (trace_control && int'(txn.id) >= CONTROL_ID_LOW) begin
        $display("TRACE cycle %0d control write id %0d address %h beats %0d response %0d", cycle,
                 txn.id, txn.address, txn.beats, txn.response);
      end
      write_queue[int'(txn.id)].push_back(txn);
      collector.burst(1'b1, txn.beats, txn.address, txn.response);
    end
  endfunction

  function automatic void accept_write_address();
    write_txn txn = null;
    foreach (write_pairing[i]) begin
      if (!write_pairing[i].has_address) begin
        txn = write_pairing[i];
        break;
      end
    end
    if (txn == null) begin
      txn = new;
      write_pairing.push_back(txn);
    end
    check_request("AW", int'(i_awid), 1'b1, i_awaddr, int'(i_awlen) + 1, i_awsize, i_awburst,
                  i_awcache, i_awprot);
    txn.has_address   = 1'b1;
    txn.address_cycle = cycle + 1;
    txn.id            = i_awid;
    txn.address       = i_awaddr;
    txn.beats         = int'(i_awlen) + 1;
    if (int'(txn.id) < PAYLOAD_WRITE_IDS) count_write(txn);
    if (int'(txn.id) >= CONTROL_ID_LOW) begin
      foreach (txn.data[beat]) check_completion_beat(txn, beat);
    end
    if (txn.data.size() > txn.beats || (txn.data_done && txn.data.size() != txn.beats)) begin
      fail($sformatf(
           "AW id %0d: %0d beats, WLAST came on beat %0d", txn.id, txn.beats, txn.data.size()));
    end
    complete_writes();
  endfunction

  function automatic void accept_write_beat();
    write_txn txn = null;
    foreach (write_pairing[i]) begin
      if (!write_pairing[i].data_done) begin
        txn = write_pairing[i];
        break;
      end
    end
    if (txn == null) begin
      txn = new;
      write_pairing.push_back(txn);
    end
    txn.data.push_back(i_wdata);
    txn.strobes.push_back(i_wstrb);
    txn.beat_cycles.push_back(cycle + 1);
    if (txn.has_address && i_wlast != (txn.data.size() == txn.beats)) begin
      fail($sformatf(
           "W for AW id %0d: beat %0d of %0d has WLAST %0d",
           txn.id,
           txn.data.size(),
           txn.beats,
           i_wlast
           ));
    end
    if (!txn.has_address && txn.data.size() > 256) begin
      fail("W: more than 256 beats without WLAST");
    end
    if (txn.has_address && int'(txn.id) >= CONTROL_ID_LOW) begin
      check_completion_beat(txn, txn.data.size() - 1);
    end
    if (i_wlast) txn.data_done = 1'b1;
    complete_writes();
  endfunction

  // a write takes effect when its B response is taken
  function automatic void apply_write(input write_txn txn);
    address_t base = beat_base(txn.address);
    bit open = 1'b0;
    range_t run;
    for (int beat = 0; beat < txn.beats; beat++) begin
      for (int lane = 0; lane < 32; lane++) begin
        address_t address = base + 64'(32 * beat + lane);
        if (txn.strobes[beat][lane]) begin
          if (txn.response == 2'b00) memory_write(address, txn.data[beat][8*lane+:8]);
          if (!open) run.low = address;
          run.high = address + 1;
          open     = 1'b1;
        end else if (open) begin
          written_ranges.push_back(run);
          open = 1'b0;
        end
      end
    end
    if (open) written_ranges.push_back(run);
    if (int'(txn.id) >= CONTROL_ID_LOW && txn.response == 2'b00) begin
      for (int beat = 0; beat < txn.beats; beat++) begin
        for (int entry = 0; entry < 2; entry++) begin
          if (txn.strobes[beat][16*entry+:16] == 16'hFFFF) begin
            byte_queue_t bytes;
            for (int i = 0; i < 16; i++) bytes.push_back(txn.data[beat][128*entry+8*i+:8]);
            collector.completion_write(bytes);
          end
        end
      end
    end
  endfunction

  // The burst in progress is finished first. Otherwise the response that
  // became ready first is sent, and of two ready in one cycle the one taken
  // first, so no response waits for one that became ready after it.
  function automatic int oldest(input bit is_write, input int candidates[$], input int current);
    int best = -1;
    longint unsigned best_ready = 0;
    longint unsigned best_taken = 0;
    if (!is_write && current >= 0 && read_queue[current].size() != 0 &&
        read_queue[current][0].next_beat != 0)
      return current;
    foreach (candidates[i]) begin
      longint unsigned ready;
      longint unsigned taken;
      if (is_write) begin
        ready = write_queue[candidates[i]][0].ready_cycle;
        taken = write_queue[candidates[i]][0].address_cycle;
      end else begin
        ready = read_queue[candidates[i]][0].ready_cycle;
        taken = read_queue[candidates[i]][0].taken_cycle;
      end
      if (best < 0 || ready < best_ready || (ready == best_ready && taken < best_taken)) begin
        best = candidates[i];
        best_ready = ready;
        best_taken = taken;
      end
    end
    return best;
  endfunction

  function automatic int pick(input bit is_write, input int current,
                              input int unsigned switch_percent);
    int candidates[$];
    for (int id = 0; id < int'(AXI_IDS); id++) begin
      if (is_write) begin
        if (write_queue[id].size() != 0 && write_queue[id][0].ready_cycle <= cycle) begin
          candidates.push_back(id);
        end
      end else if (read_queue[id].size() != 0 && read_queue[id][0].ready_cycle <= cycle) begin
        candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) return -1;
    if (oldest_first) return oldest(is_write, candidates, current);
    if (current >= 0 && read_queue[current].size() != 0 && read_queue[current][0].next_beat != 0) begin
      if (candidates.size() == 1 || !chance(switch_percent)) return current;
      foreach (candidates[i]) begin
        if (candidates[i] == current) begin
          candidates.delete(i);
          break;
        end
      end
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // With after_end the beat waits for the end of the next transaction with the ID.
  function automatic void arm_stray(input bit is_write, input int id, input logic [1:0] response,
                                    input bit after_end);
    stray_armed     = 1'b1;
    stray_write     = is_write;
    stray_id        = id;
    stray_response  = int'(response);
    stray_after_end = after_end;
  endfunction

  // Nothing is outstanding on the ID and no request with it is offered in this
  // cycle, so the beat cannot be taken for the answer to a request.
  function automatic bit stray_ready(input bit is_write);
    if (!stray_armed || stray_write != is_write || stray_after_end) return 1'b0;
    if (!is_write)
      return read_queue[stray_id].size() == 0 && !(i_arvalid && int'(i_arid) == stray_id);
    foreach (write_pairing[i]) begin
      if (write_pairing[i].has_address && int'(write_pairing[i].id) == stray_id) return 1'b0;
    end
    return write_queue[stray_id].size() == 0 && !(i_awvalid && int'(i_awid) == stray_id);
  endfunction

  function automatic void present_read();
    int id;
    address_t address;
    if (chance(stall_r)) return;
    id = pick(1'b0, read_current, interleave);
    if (id < 0) return;
    read_current = id;
    r_txn = read_queue[id][0];
    address = beat_base(r_txn.address) + 64'(MEMORY_BEAT_BYTES * r_txn.next_beat);
    for (int lane = 0; lane < 32; lane++) begin
      o_rdata[8*lane+:8] = r_txn.response == 2'b00 ? memory_read(address + 64'(lane)) : 8'h00;
    end
    o_rvalid = 1'b1;
    o_rid    = r_txn.id;
    o_rresp  = r_txn.response;
    o_rlast  = r_txn.next_beat + 1 == r_txn.beats;
  endfunction

  function automatic void present_write_response();
    int id;
    if (chance(stall_b)) return;
    id = pick(1'b1, -1, 0);
    if (id < 0) return;
    b_txn    = write_queue[id][0];
    o_bvalid = 1'b1;
    o_bid    = b_txn.id;
    o_bresp  = b_txn.response;
  endfunction

  // Outputs change just after the falling edge. Handshakes are judged one time
  // unit later and take effect at the next falling edge, after the rising edge
  // that carried them.
  initial begin
    clear();
    in_reset = 1'b1;
    trace_control = $test$plusargs("trace_control");
    forever begin
      @(negedge i_clk);
      if (!in_reset) begin
        o_arready = !chance(stall_ar);
        o_awready = !chance(stall_aw);
        o_wready  = !chance(stall_w);
        if (r_txn == null && !stray_r_out) begin
          o_rvalid = 1'b0;
          o_rlast  = 1'b0;
          if (stray_ready(1'b0)) begin
            o_rvalid    = 1'b1;
            o_rid       = AXI_ID_W'(stray_id);
            o_rdata     = {(MEMORY_BEAT_BYTES / 4) {32'h5A5A_C3C3}};
            o_rresp     = stray_response[1:0];
            o_rlast     = 1'b1;
            stray_r_out = 1'b1;
          end else begin
            present_read();
          end
        end
        if (b_txn == null && !stray_b_out) begin
          o_bvalid = 1'b0;
          if (stray_ready(1'b1)) begin
            o_bvalid    = 1'b1;
            o_bid       = AXI_ID_W'(stray_id);
            o_bresp     = stray_response[1:0];
            stray_b_out = 1'b1;
          end else begin
            present_write_response();
          end
        end
      end
      #1;
      in_reset = !i_rst_n;
      if (in_reset) begin
        clear();
      end else begin
        if (i_arvalid && o_arready) accept_read();
        if (i_awvalid && o_awready) accept_write_address();
        if (i_wvalid && o_wready) accept_write_beat();
        if (o_rvalid && i_rready && stray_r_out) begin
          stray_r_out = 1'b0;
          stray_armed = 1'b0;
          strays_sent++;
          $display("STRAY cycle %0d r id %0h response %0d", cycle + 1, stray_id, stray_response);
        end else if (o_rvalid && i_rready) begin
          if (int'(r_txn.id) >= CONTROL_ID_LOW) begin
            collector.control_read_beat(beat_base(r_txn.address
                                        ) + 64'(MEMORY_BEAT_BYTES * r_txn.next_beat), o_rdata);
          end
          r_txn.next_beat++;
          if (int'(r_txn.id) < PAYLOAD_READ_IDS) begin
            count_read_beat(r_txn, r_txn.next_beat == r_txn.beats);
          end
          if (r_txn.next_beat == r_txn.beats) begin
            void'(read_queue[int'(r_txn.id)].pop_front());
            if (stray_armed && !stray_write && stray_id == int'(r_txn.id)) stray_after_end = 1'b0;
          end
          r_txn = null;
        end
        if (o_bvalid && i_bready && stray_b_out) begin
          stray_b_out = 1'b0;
          stray_armed = 1'b0;
          strays_sent++;
          $display("STRAY cycle %0d b id %0h response %0d", cycle + 1, stray_id, stray_response);
        end else if (o_bvalid && i_bready) begin
          apply_write(b_txn);
          if (int'(b_txn.id) < PAYLOAD_WRITE_IDS && b_txn.tenant >= 0) begin
            tenant_writes[b_txn.tenant]--;
          end
          void'(write_queue[int'(b_txn.id)].pop_front());
          if (stray_armed && stray_write && stray_id == int'(b_txn.id)) stray_after_end = 1'b0;
          b_txn = null;
        end
        if (write_ids_checked) check_write_ids();
      end
    end
  end

  // the master holds each request until it is taken
  property p_held(logic valid, logic ready, logic [511:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_held :
  assert property (p_held(
      i_arvalid,
      o_arready,
      512'({
        i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot
      })
  ))
  else fail("AR: ARVALID or the request changed before ARREADY");

  a_aw_held :
  assert property (p_held(
      i_awvalid,
      o_awready,
      512'({
        i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot
      })
  ))
  else fail("AW: AWVALID or the request changed before AWREADY");

  a_w_held :
  assert property (p_held(i_wvalid, o_wready, {223'd0, i_wlast, i_wstrb, i_wdata}))
  else fail("W: WVALID or the beat changed before WREADY");

endmodule
