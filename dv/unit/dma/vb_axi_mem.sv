module vb_axi_mem
  import vb_pkg::*;
  import vb_dma_tb_pkg::*;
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

  localparam int unsigned IDS = 1 << AXI_ID_W;

  class read_txn;
    int unsigned id;
    u64_t        addr;
    int unsigned len;
    int unsigned beat;
    longint      ready;
  endclass

  class write_txn;
    int unsigned       id;
    u64_t              addr;
    int unsigned       len;
    beat_t             data  [$];
    strb_t             strb  [$];
    logic        [1:0] resp;
    longint            ready;
  endclass

  class write_burst;
    beat_t data[$];
    strb_t strb[$];
  endclass

  u64_t                                            rng;
  longint                                          mem_cycle;
  read_txn                                         reads           [IDS] [$];
  write_txn                                        aw_queue        [  $];
  write_burst                                      w_queue         [  $];
  write_burst                                      w_open;
  write_txn                                        responses       [IDS] [$];
  logic                                            r_is_stray;
  int unsigned                                     protocol_errors;
  int unsigned                                     resets;

  // previous mem_cycle, for the master's hold rules
  logic                                            ar_wait_r;
  logic                                            aw_wait_r;
  logic                                            w_wait_r;
  logic        [AXI_ID_W+ADDR_W+AXI_LEN_W+3+2-1:0] ar_payload_r;
  logic        [AXI_ID_W+ADDR_W+AXI_LEN_W+3+2-1:0] aw_payload_r;
  logic        [                  DATA_W+STRB_W:0] w_payload_r;

  function automatic int unsigned pick(input int unsigned bound);
    return (bound == 0) ? 0 : next_random(rng) % bound;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (next_random(rng) % 100) < percent;
  endfunction

  function automatic longint latency();
    int unsigned span;
    if (latency_fixed != 0) begin
      return longint'(latency_fixed);
    end
    if (chance(latency_beyond_pct)) begin
      span = latency_max + latency_max / 5 * 6;
      return longint'(latency_max) + longint'(pick(span - latency_max + 1));
    end
    return longint'(latency_min) + longint'(pick(latency_max - latency_min + 1));
  endfunction

  function automatic void fail(input string message);
    protocol_errors++;
    $error("axi memory: %s", message);
  endfunction

  // burst rules shared by both address channels
  function automatic void check_address(input string channel, input addr_t addr,
                                        input logic [AXI_LEN_W-1:0] len, input logic [2:0] size,
                                        input logic [1:0] burst);
    u64_t first_line;
    u64_t last_byte;
    if (size != 3'd5) begin
      fail($sformatf("%s size %0d is not 32 bytes", channel, size));
    end
    if (burst != 2'b01) begin
      fail($sformatf("%s burst type %0d is not INCR", channel, burst));
    end
    first_line = u64_t'(addr) & ~u64_t'(31);
    last_byte  = first_line + (u64_t'(len) + 1) * 32 - 1;
    if ((first_line >> 12) != (last_byte >> 12)) begin
      fail($sformatf("%s burst at %h with %0d beats crosses 4 KiB", channel, addr, len + 1));
    end
  endfunction

  function automatic beat_t line_data(input u64_t line_addr);
    beat_t data;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      data[8*i+:8] = mem_read(line_addr + u64_t'(i));
    end
    return data;
  endfunction

  // Writes commit when their response is sent, so nothing shows in memory
  // before the master could know it is done.
  function automatic void commit(input write_txn txn);
    u64_t line_addr;
    if (txn.resp != RESP_OKAY) begin
      return;
    end
    for (int k = 0; k <= int'(txn.len); k++) begin
      line_addr = (txn.addr & ~u64_t'(31)) + u64_t'(32 * k);
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (txn.strb[k][i]) begin
          mem_data[line_addr+u64_t'(i)] = txn.data[k][8*i+:8];
          if (mem_writes.exists(line_addr + u64_t'(i))) begin
            mem_writes[line_addr+u64_t'(i)]++;
          end else begin
            mem_writes[line_addr+u64_t'(i)] = 1;
          end
        end
      end
    end
  endfunction

  initial begin
    rng = seed_state(memory_seed, 77);
    resets = 0;
    mem_cycle = 0;
    protocol_errors = 0;
    w_open = new();
  end

  always @(posedge i_clk) begin
    mem_cycle++;
    if (!i_rst_n) begin
      rng = seed_state(memory_seed, 77 + resets);
      for (int id = 0; id < IDS; id++) begin
        reads[id].delete();
        responses[id].delete();
      end
      aw_queue.delete();
      w_queue.delete();
      w_open = new();
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
      r_is_stray = 1'b0;
      ar_wait_r <= 1'b0;
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
      resets++;
    end else begin
      int unsigned candidates[$];
      read_txn rt;
      write_txn wt;
      write_burst wb;

      // the master holds valid and payload until accepted
      if (ar_wait_r && (!i_arvalid ||
          ar_payload_r != {i_arid, i_araddr, i_arlen, i_arsize, i_arburst})) begin
        fail("AR changed before it was accepted");
      end
      if (aw_wait_r && (!i_awvalid ||
          aw_payload_r != {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst})) begin
        fail("AW changed before it was accepted");
      end
      if (w_wait_r && (!i_wvalid || w_payload_r != {i_wdata, i_wstrb, i_wlast})) begin
        fail("W changed before it was accepted");
      end
      ar_wait_r <= i_arvalid && !o_arready;
      aw_wait_r <= i_awvalid && !o_awready;
      w_wait_r <= i_wvalid && !o_wready;
      ar_payload_r <= {i_arid, i_araddr, i_arlen, i_arsize, i_arburst};
      aw_payload_r <= {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst};
      w_payload_r <= {i_wdata, i_wstrb, i_wlast};
      if (i_arvalid && (i_arcache != 4'b0011 || i_arprot != 3'b000)) begin
        fail("AR cache or protection attributes");
      end
      if (i_awvalid && (i_awcache != 4'b0011 || i_awprot != 3'b000)) begin
        fail("AW cache or protection attributes");
      end

      // address handshakes
      if (i_arvalid && o_arready) begin
        check_address("AR", i_araddr, i_arlen, i_arsize, i_arburst);
        rt = new();
        rt.id = 32'(i_arid);
        rt.addr = i_araddr;
        rt.len = 32'(i_arlen);
        rt.beat = 0;
        rt.ready = mem_cycle + latency();
        reads[i_arid].push_back(rt);
      end
      if (i_awvalid && o_awready) begin
        check_address("AW", i_awaddr, i_awlen, i_awsize, i_awburst);
        wt = new();
        wt.id = 32'(i_awid);
        wt.addr = i_awaddr;
        wt.len = 32'(i_awlen);
        aw_queue.push_back(wt);
      end

      // write data, which may run ahead of its address
      if (i_wvalid && o_wready) begin
        w_open.data.push_back(i_wdata);
        w_open.strb.push_back(i_wstrb);
        if (i_wlast) begin
          w_queue.push_back(w_open);
          w_open = new();
        end else if (w_open.data.size() > 256) begin
          fail("W burst longer than 256 beats");
        end
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        wt = aw_queue.pop_front();
        wb = w_queue.pop_front();
        if (wb.data.size() != int'(wt.len) + 1) begin
          fail($sformatf(
               "WLAST after %0d beats for AW id %0d with %0d beats",
               wb.data.size(),
               wt.id,
               wt.len + 1
               ));
        end
        wt.data = wb.data;
        wt.strb = wb.strb;
        while (wt.data.size() < int'(wt.len) + 1) begin
          wt.data.push_back('0);
          wt.strb.push_back('0);
        end
        wt.resp  = write_response(wt.addr);
        wt.ready = mem_cycle + latency();
        if (slow_tenant_b != 0 && wt.addr >= addr_t'(WRITE_SLOW_BASE) &&
            wt.addr < addr_t'(WRITE_SLOW_BASE + WRITE_REGION_SIZE)) begin
          wt.ready = mem_cycle + longint'(slow_tenant_b);
        end
        if (slow_first_b != 0 && !slow_used) begin
          slow_used = 1;
          wt.ready  = mem_cycle + longint'(slow_first_b);
          $display("slow B for id %0d at mem cycle %0d", wt.id, mem_cycle);
        end
        responses[wt.id].push_back(wt);
      end

      // read data beats
      if (o_rvalid && i_rready) begin
        if (!r_is_stray) begin
          rt = reads[o_rid][0];
          rt.beat++;
          if (rt.beat > rt.len) begin
            void'(reads[o_rid].pop_front());
          end
        end
      end
      if (!o_rvalid || i_rready) begin
        r_is_stray = 1'b0;
        o_rvalid <= 1'b0;
        if (stray_r_ids.size() != 0) begin
          r_is_stray = 1'b1;
          o_rvalid <= 1'b1;
          o_rid <= AXI_ID_W'(stray_r_ids.pop_front());
          o_rdata <= {8{next_random(rng)}};
          o_rresp <= RESP_OKAY;
          o_rlast <= 1'b1;
        end else if (!chance(rgap_pct)) begin
          candidates.delete();
          for (int id = 0; id < IDS; id++) begin
            if (reads[id].size() != 0 && reads[id][0].ready <= mem_cycle) begin
              candidates.push_back(id);
            end
          end
          if (candidates.size() != 0) begin
            rt = reads[candidates[pick(candidates.size())]][0];
            o_rvalid <= 1'b1;
            o_rid <= AXI_ID_W'(rt.id);
            o_rdata <= line_data((rt.addr & ~u64_t'(31)) + u64_t'(32 * rt.beat));
            o_rresp <= read_response((rt.addr & ~u64_t'(31)) + u64_t'(32 * rt.beat));
            o_rlast <= rt.beat == rt.len;
          end
        end
      end

      // write responses
      if (o_bvalid && i_bready) begin
        o_bvalid <= 1'b0;
      end
      if (!o_bvalid || i_bready) begin
        o_bvalid <= 1'b0;
        if (stray_b_ids.size() != 0) begin
          o_bvalid <= 1'b1;
          o_bid <= AXI_ID_W'(stray_b_ids.pop_front());
          o_bresp <= RESP_OKAY;
        end else if (!chance(bgap_pct)) begin
          candidates.delete();
          for (int id = 0; id < IDS; id++) begin
            if (responses[id].size() != 0 && responses[id][0].ready <= mem_cycle) begin
              candidates.push_back(id);
            end
          end
          if (candidates.size() != 0) begin
            wt = responses[candidates[pick(candidates.size())]].pop_front();
            commit(wt);
            o_bvalid <= 1'b1;
            o_bid <= AXI_ID_W'(wt.id);
            o_bresp <= wt.resp;
          end
        end
      end

      o_arready <= chance(arready_pct);
      o_awready <= chance(awready_pct);
      o_wready  <= chance(wready_pct);
    end
  end

endmodule
