module tb_vb_desc #(
    parameter int NUM_QUEUES = 16,
    parameter int NUM_JOBS = 64,
    parameter int CYCLE_LIMIT = 400000
);
  import vb_pkg::*;

  localparam int TB_QUEUES = 15;
  localparam longint SQ_AREA = 64'h1000_0000;
  localparam longint CQ_AREA = 64'h2000_0000;
  localparam longint BUF_AREA = 64'h4000_0000;
  localparam longint TABLE_AREA = 64'h6000_0000;
  localparam int ALLOW_OK = 1 << ST_OK;
  localparam int ALLOW_ABORTED = 1 << ST_ABORTED;

  // one job as software and the checkers see it
  class job_c;
    int     queue;
    int     index;
    longint cookie;
    int     mode;
    bit     decrypt;
    int     tag_len;
    int     du_size;
    longint length;
    longint aad_len;
    bit     src_sgl;
    bit     dst_sgl;
    longint src;
    longint dst;
    int     src_count;
    int     dst_count;
    int     key_slot;
    int     ctrl_extra;
    // expected streams
    longint src_total;
    longint dst_total;
    longint src_addr      [$];
    longint src_len       [$];
    longint dst_addr      [$];
    longint dst_len       [$];
    int     allowed;
    bit     admitted;
    bit     src_cut_short;
    bit     dst_cut_short;
    int     retire_status;
    // progress
    bit     bound;
    bit     got_last;
    longint src_pos;
    longint dst_pos;
    bit     dst_failed;
    int     chunks;
  endclass

  typedef struct {
    job_c   job;
    chunk_t chunk;
    int     out_bytes;
    longint due;
  } work_t;

  typedef struct {
    int     tag;
    longint addr;
    int     beats;
    int     next;
    longint due;
  } read_t;

  typedef struct {
    int     tag;
    longint addr;
    int     beats;
    int     got;
    longint due;
    int     resp;
    longint byte_addr[$];
    byte    byte_data[$];
  } write_t;

  typedef struct {
    longint due;
    job_c   job;
    int     id;
    int     status;
    bit     last;
  } retire_item_t;

  logic                                          clk;
  logic                                          rst_n;
  longint                                        cycle;
  int                                            errors;

  // dut ports
  queue_cfg_t                                    queue_cfg        [ NUM_QUEUES];
  tenant_cfg_t                                   tenant_cfg       [NUM_TENANTS];
  logic        [ NUM_QUEUES-1:0]                 queue_enable;
  ring_base_t  [ NUM_QUEUES-1:0]                 queue_sq_base;
  ring_base_t  [ NUM_QUEUES-1:0]                 queue_cq_base;
  ring_log2_t  [ NUM_QUEUES-1:0]                 queue_sq_log2;
  ring_log2_t  [ NUM_QUEUES-1:0]                 queue_cq_log2;
  ring_idx_t   [ NUM_QUEUES-1:0]                 queue_sq_tail;
  ring_idx_t   [ NUM_QUEUES-1:0]                 queue_cq_head;
  tenant_t     [ NUM_QUEUES-1:0]                 queue_tenant;
  logic        [NUM_TENANTS-1:0][CAP_JOBS_W-1:0] tenant_cap_jobs;
  logic                                          engine_enable;
  logic        [ NUM_QUEUES-1:0]                 abort_req;
  logic        [ NUM_QUEUES-1:0]                 queue_discard;
  logic        [ NUM_QUEUES-1:0]                 queue_clear;
  ring_idx_t                                     sq_head          [ NUM_QUEUES];
  ring_idx_t                                     cq_tail          [ NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0]                 queue_idle;
  logic        [ NUM_QUEUES-1:0]                 queue_error;
  logic        [ NUM_QUEUES-1:0]                 abort_done;
  logic                                          cq_post_valid;
  queue_t                                        cq_post_queue;
  logic        [            4:0]                 cq_post_count;
  logic        [NUM_TENANTS-1:0]                 tenant_busy;
  offer_t                                        offer            [ NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0]                 backlog;
  grant_t                                        grant;
  logic                                          chunk_valid;
  chunk_t                                        chunk;
  job_params_t                                   chunk_params;
  logic                                          adm_valid;
  key_slot_t                                     adm_slot;
  tenant_t                                       adm_tenant;
  logic                                          adm_rsp_valid;
  logic                                          adm_rsp_ok;
  logic                                          free_query_valid;
  key_slot_t                                     free_query_slot;
  logic                                          free_busy;
  logic                                          dst_req_valid;
  logic                                          dst_req_ready;
  dst_req_t                                      dst_req;
  logic        [ NUM_QUEUES-1:0]                 dst_queue_ready;
  logic        [      QUEUE_W:0]                 dst_park_count;
  int                                            dst_slot_count;
  logic                                          dst_seg_valid;
  logic                                          dst_seg_ready;
  dst_seg_t                                      dst_seg;
  logic                                          retire_valid;
  retire_t                                       retire;
  logic                                          cr_req_valid;
  logic                                          cr_req_ready;
  ctrl_tag_t                                     cr_req_tag;
  addr_t                                         cr_req_addr;
  logic        [            3:0]                 cr_req_beats;
  logic                                          cr_rsp_valid;
  ctrl_tag_t                                     cr_rsp_tag;
  beat_t                                         cr_rsp_data;
  logic                                          cr_rsp_last;
  axi_resp_e                                     cr_rsp_resp;
  logic                                          cw_req_valid;
  logic                                          cw_req_ready;
  ctrl_tag_t                                     cw_req_tag;
  addr_t                                         cw_req_addr;
  logic        [            3:0]                 cw_req_beats;
  logic                                          cw_data_valid;
  logic                                          cw_data_ready;
  beat_t                                         cw_data;
  strb_t                                         cw_strb;
  logic                                          cw_data_last;
  logic                                          cw_rsp_valid;
  ctrl_tag_t                                     cw_rsp_tag;
  axi_resp_e                                     cw_rsp_resp;
  logic                                          log_valid;
  log_event_t                                    log_event;

  // configuration fields the engine reads
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_cfg
    assign queue_enable[q]  = queue_cfg[q].enable;
    assign queue_sq_base[q] = queue_cfg[q].sq_base[ADDR_W-1:RING_ALIGN_W];
    assign queue_cq_base[q] = queue_cfg[q].cq_base[ADDR_W-1:RING_ALIGN_W];
    assign queue_sq_log2[q] = queue_cfg[q].sq_log2;
    assign queue_cq_log2[q] = queue_cfg[q].cq_log2;
    assign queue_sq_tail[q] = queue_cfg[q].sq_tail;
    assign queue_cq_head[q] = queue_cfg[q].cq_head;
    assign queue_tenant[q]  = queue_cfg[q].tenant;
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_cfg
    assign tenant_cap_jobs[t] = tenant_cfg[t].cap_jobs;
  end

  vb_desc #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PIPES (2),
      .NUM_JOBS  (NUM_JOBS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_queue_enable    (queue_enable),
      .i_queue_sq_base   (queue_sq_base),
      .i_queue_cq_base   (queue_cq_base),
      .i_queue_sq_log2   (queue_sq_log2),
      .i_queue_cq_log2   (queue_cq_log2),
      .i_queue_sq_tail   (queue_sq_tail),
      .i_queue_cq_head   (queue_cq_head),
      .i_queue_tenant    (queue_tenant),
      .i_tenant_cap_jobs (tenant_cap_jobs),
      .i_engine_enable   (engine_enable),
      .i_abort_req       (abort_req),
      .i_queue_discard   (queue_discard),
      .i_queue_clear     (queue_clear),
      .o_sq_head         (sq_head),
      .o_cq_tail         (cq_tail),
      .o_queue_idle      (queue_idle),
      .o_queue_error     (queue_error),
      .o_abort_done      (abort_done),
      .o_cq_post_valid   (cq_post_valid),
      .o_cq_post_queue   (cq_post_queue),
      .o_cq_post_count   (cq_post_count),
      .o_tenant_busy     (tenant_busy),
      .o_offer           (offer),
      .o_backlog         (backlog),
      .i_grant           (grant),
      .o_chunk_valid     (chunk_valid),
      .o_chunk           (chunk),
      .o_chunk_params    (chunk_params),
      .o_adm_valid       (adm_valid),
      .o_adm_slot        (adm_slot),
      .o_adm_tenant      (adm_tenant),
      .i_adm_rsp_valid   (adm_rsp_valid),
      .i_adm_rsp_ok      (adm_rsp_ok),
      .i_free_query_valid(free_query_valid),
      .i_free_query_slot (free_query_slot),
      .o_free_busy       (free_busy),
      .i_dst_req_valid   (dst_req_valid),
      .o_dst_req_ready   (dst_req_ready),
      .i_dst_req         (dst_req),
      .o_dst_queue_ready (dst_queue_ready),
      .o_dst_park_count  (dst_park_count),
      .i_dst_queue_hold  ('0),
      .i_write_wait      ('0),
      .o_dst_seg_valid   (dst_seg_valid),
      .i_dst_seg_ready   (dst_seg_ready),
      .o_dst_seg         (dst_seg),
      .i_retire_valid    (retire_valid),
      .i_retire          (retire),
      .o_cr_req_valid    (cr_req_valid),
      .i_cr_req_ready    (cr_req_ready),
      .o_cr_req_tag      (cr_req_tag),
      .o_cr_req_addr     (cr_req_addr),
      .o_cr_req_beats    (cr_req_beats),
      .i_cr_rsp_valid    (cr_rsp_valid),
      .i_cr_rsp_tag      (cr_rsp_tag),
      .i_cr_rsp_data     (cr_rsp_data),
      .i_cr_rsp_last     (cr_rsp_last),
      .i_cr_rsp_resp     (cr_rsp_resp),
      .o_cw_req_valid    (cw_req_valid),
      .i_cw_req_ready    (cw_req_ready),
      .o_cw_req_tag      (cw_req_tag),
      .o_cw_req_addr     (cw_req_addr),
      .o_cw_req_beats    (cw_req_beats),
      .o_cw_data_valid   (cw_data_valid),
      .i_cw_data_ready   (cw_data_ready),
      .o_cw_data         (cw_data),
      .o_cw_strb         (cw_strb),
      .o_cw_data_last    (cw_data_last),
      .i_cw_rsp_valid    (cw_rsp_valid),
      .i_cw_rsp_tag      (cw_rsp_tag),
      .i_cw_rsp_resp     (cw_rsp_resp),
      .o_log_valid       (log_valid),
      .o_log             (log_event)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED: cycle limit");
      $fatal(1, "cycle limit reached");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("%0t ERROR: %s", $time, message);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1, "too many errors");
    end
  endtask

  // memory
  byte unsigned mem[longint];
  longint err_lo[$];
  longint err_hi[$];
  int err_resp[$];

  function automatic byte unsigned mem_rd(input longint addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic void mem_wr(input longint addr, input longint value, input int bytes);
    for (int i = 0; i < bytes; i++) begin
      mem[addr+i] = byte'(value >> (8 * i));
    end
  endfunction

  function automatic longint mem_rd_word(input longint addr, input int bytes);
    longint value;
    value = 0;
    for (int i = bytes - 1; i >= 0; i--) begin
      value = (value << 8) | longint'(mem_rd(addr + i));
    end
    return value;
  endfunction

  function automatic int range_resp(input longint lo, input longint hi);
    for (int i = 0; i < err_lo.size(); i++) begin
      if (lo < err_hi[i] && err_lo[i] < hi) return err_resp[i];
    end
    return 0;
  endfunction

  // control reads, interleaved across tags
  read_t reads[$];
  int read_current;

  always @(posedge clk) begin
    if (!rst_n) begin
      cr_req_ready <= 1'b0;
      cr_rsp_valid <= 1'b0;
      reads.delete();
      read_current = -1;
    end else begin
      cr_rsp_valid <= 1'b0;
      if (cr_req_valid && cr_req_ready) begin
        read_t r;
        r.tag   = int'(cr_req_tag);
        r.addr  = longint'(cr_req_addr);
        r.beats = int'(cr_req_beats);
        r.next  = 0;
        r.due   = cycle + 4 + longint'($urandom_range(0, 60));
        foreach (reads[i]) begin
          if (reads[i].tag == r.tag) fail($sformatf("control read tag %0d reused", r.tag));
        end
        if (r.beats < 1 || r.beats > 8) fail("control read length");
        if (((r.addr & 64'hFFF) + 32 * r.beats) > 4096 + (r.addr & 31))
          fail("control read crosses 4 KiB");
        reads.push_back(r);
      end
      cr_req_ready <= ($urandom_range(0, 99) < 75);
      if (read_current < 0 || read_current >= reads.size() || ($urandom_range(0, 99) < 30)) begin
        read_current = -1;
        if (reads.size() != 0) begin
          int start;
          start = $urandom_range(0, reads.size() - 1);
          for (int k = 0; k < reads.size(); k++) begin
            int i;
            i = (start + k) % reads.size();
            if (reads[i].due <= cycle) begin
              read_current = i;
              break;
            end
          end
        end
      end
      if (read_current >= 0 && reads[read_current].due <= cycle) begin
        read_t  r;
        longint base;
        longint lo;
        beat_t  data;
        r = reads[read_current];
        base = (r.addr & ~longint'(31)) + 32 * r.next;
        lo = (r.next == 0) ? r.addr : base;
        for (int k = 0; k < 32; k++) data[8*k+:8] = mem_rd(base + k);
        cr_rsp_valid <= 1'b1;
        cr_rsp_tag   <= ctrl_tag_t'(r.tag);
        cr_rsp_data  <= data;
        cr_rsp_resp  <= axi_resp_e'(range_resp(lo, base + 32));
        cr_rsp_last  <= (r.next == r.beats - 1);
        reads[read_current].next++;
        if (reads[read_current].next == r.beats) begin
          reads.delete(read_current);
          read_current = -1;
        end
      end
    end
  end

  // control writes, applied when the response is sent
  write_t writes[$];
  longint quiet_after[NUM_QUEUES];
  int cq_tail_seen[NUM_QUEUES];
  bit cw_stall;

  // every completion entry at the expected tail of its own ring, never on the entry before CQ_HEAD
  task automatic check_entry(input longint addr);
    int q;
    int size;
    longint entry;
    if (addr < CQ_AREA || addr >= CQ_AREA + 64'h10000 * NUM_QUEUES) begin
      fail($sformatf("completion entry written at %h", addr));
      return;
    end
    q = int'((addr - CQ_AREA) / 64'h10000);
    size = 1 << queue_cfg[q].cq_log2;
    entry = (addr - CQ_AREA - 64'h10000 * q) / 16;
    if (entry >= size) begin
      fail($sformatf("q%0d: completion entry %0d outside a ring of %0d", q, entry, size));
    end else if (entry != cq_tail_seen[q]) begin
      fail($sformatf("q%0d: completion entry %0d, tail %0d", q, entry, cq_tail_seen[q]));
    end else if ((entry + 1) % size == int'(queue_cfg[q].cq_head)) begin
      fail($sformatf("q%0d: completion entry %0d with CQ_HEAD %0d", q, entry, queue_cfg[q].cq_head
           ));
    end
    cq_tail_seen[q] = (cq_tail_seen[q] + 1) % size;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cw_req_ready  <= 1'b0;
      cw_data_ready <= 1'b0;
      cw_rsp_valid  <= 1'b0;
      writes.delete();
      foreach (cq_tail_seen[q]) cq_tail_seen[q] = 0;
    end else begin
      cw_rsp_valid <= 1'b0;
      if (cw_req_valid && cw_req_ready) begin
        write_t w;
        w.tag   = int'(cw_req_tag);
        w.addr  = longint'(cw_req_addr);
        w.beats = int'(cw_req_beats);
        w.got   = 0;
        w.due   = -1;
        w.resp  = 0;
        foreach (writes[i]) begin
          if (writes[i].tag == w.tag) fail($sformatf("control write tag %0d reused", w.tag));
        end
        if ((w.addr & 64'hFFF) + 32 * w.beats > 4096) fail("completion write crosses 4 KiB");
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (quiet_after[q] >= 0 && cycle > quiet_after[q] && w.addr >= CQ_AREA + 64'h10000 * q
              && w.addr < CQ_AREA + 64'h10000 * (q + 1))
            fail($sformatf("completion written for queue %0d in tenant reset", q));
        end
        writes.push_back(w);
      end
      if (cw_data_valid && cw_data_ready) begin
        int i;
        i = -1;
        foreach (writes[k]) begin
          if (i < 0 && writes[k].got < writes[k].beats) i = k;
        end
        if (i < 0) begin
          fail("completion data without address");
        end else begin
          longint base;
          base = writes[i].addr + 32 * writes[i].got;
          for (int l = 0; l < 2; l++) begin
            if (cw_strb[16*l+:16] != '0 && cw_strb[16*l+:16] != '1)
              fail("completion strobes cover part of an entry");
            if (cw_strb[16*l]) check_entry(base + 16 * l);
          end
          for (int b = 0; b < 32; b++) begin
            if (cw_strb[b]) begin
              writes[i].byte_addr.push_back(base + b);
              writes[i].byte_data.push_back(cw_data[8*b+:8]);
              if (range_resp(base + b, base + b + 1) != 0)
                writes[i].resp = range_resp(base + b, base + b + 1);
            end
          end
          writes[i].got++;
          if (cw_data_last != (writes[i].got == writes[i].beats))
            fail("completion write last flag");
          if (writes[i].got == writes[i].beats) writes[i].due = cycle + 3 + $urandom_range(0, 40);
        end
      end
      cw_req_ready  <= !cw_stall && ($urandom_range(0, 99) < 70);
      cw_data_ready <= ($urandom_range(0, 99) < 70);
      foreach (writes[i]) begin
        if (writes[i].due >= 0 && writes[i].due <= cycle) begin
          if (writes[i].resp == 0) begin
            foreach (writes[i].byte_addr[k]) mem[writes[i].byte_addr[k]] = writes[i].byte_data[k];
          end
          cw_rsp_valid <= 1'b1;
          cw_rsp_tag   <= ctrl_tag_t'(writes[i].tag);
          cw_rsp_resp  <= axi_resp_e'(writes[i].resp);
          writes.delete(i);
          break;
        end
      end
    end
  end

  // key store: slot owners, answered two cycles after the request
  int key_owner[int];
  logic adm_stage_valid;
  logic adm_stage_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      adm_stage_valid <= 1'b0;
      adm_rsp_valid   <= 1'b0;
    end else begin
      adm_stage_valid <= adm_valid;
      adm_stage_ok <= key_owner.exists(
          int'(adm_slot)
      ) && (key_owner[int'(adm_slot)] == int'(adm_tenant));
      adm_rsp_valid <= adm_stage_valid;
      adm_rsp_ok <= adm_stage_ok;
    end
  end

  // scheduler: one grant per cycle at most, never within three cycles of the last one of a queue
  // like the landing slots of the real scheduler, a bound on chunks granted and not retired
  localparam int MAX_OUTSTANDING = 96;
  longint last_grant[NUM_QUEUES];
  offer_t granted_offer[$];
  grant_t granted[$];
  int grants;
  int retired;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant <= '0;
      foreach (last_grant[q]) last_grant[q] = -10;
      granted.delete();
      granted_offer.delete();
      grants  = 0;
      retired = 0;
    end else begin
      grant <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (offer[q].valid && !backlog[q]) fail($sformatf("queue %0d offers without backlog", q));
        if (offer[q].valid && cycle - last_grant[q] >= 1 && cycle - last_grant[q] <= 2)
          fail($sformatf("queue %0d offer hazard", q));
      end
      if ($urandom_range(0, 99) < 60 && grants - retired < MAX_OUTSTANDING) begin
        int start;
        start = $urandom_range(0, NUM_QUEUES - 1);
        for (int k = 0; k < NUM_QUEUES; k++) begin
          int q;
          q = (start + k) % NUM_QUEUES;
          if (offer[q].valid && !queue_discard[q] && cycle - last_grant[q] >= 3) begin
            grant_t g;
            g.valid = 1'b1;
            g.queue = queue_t'(q);
            g.pipe = pipe_t'($urandom_range(0, 1));
            g.has_tag = !offer[q].zero;
            g.tag = read_tag_t'($urandom_range(0, 63));
            g.land = land_t'($urandom_range(0, 63));
            g.entry = entry_t'($urandom_range(0, 15));
            grant <= g;
            granted.push_back(g);
            granted_offer.push_back(offer[q]);
            last_grant[q] = cycle + 1;
            grants++;
            break;
          end
        end
      end
    end
  end

  // chunk checks
  job_c jobs_by_id[int];
  job_c producers[NUM_QUEUES][$];
  work_t work[$];
  int chunks_seen;

  function automatic int section_of(input job_c j, input longint offset);
    if (offset < j.aad_len) return SEC_AAD;
    if (offset < j.aad_len + j.length) return SEC_PAYLOAD;
    return SEC_TAG;
  endfunction

  function automatic longint section_end(input job_c j, input int section);
    if (section == SEC_AAD) return j.aad_len;
    if (section == SEC_PAYLOAD) return j.aad_len + j.length;
    return j.src_total;
  endfunction

  // address of a stream offset and the bytes left in its element
  function automatic void map_offset(input longint addr_list[$], input longint len_list[$],
                                     input longint offset, output longint addr, output longint left,
                                     output bit found);
    longint start;
    start = 0;
    found = 0;
    addr  = 0;
    left  = 0;
    foreach (len_list[i]) begin
      if (offset < start + len_list[i]) begin
        addr  = addr_list[i] + (offset - start);
        left  = start + len_list[i] - offset;
        found = 1;
        return;
      end
      start += len_list[i];
    end
  endfunction

  task automatic check_chunk(input chunk_t c, input job_params_t p);
    job_c   j;
    longint addr;
    longint left;
    bit     found;
    int     q;
    q = int'(c.queue);
    if (c.first) begin
      if (producers[q].size() == 0) begin
        fail($sformatf("queue %0d: first chunk with no job expected", q));
        return;
      end
      j = producers[q].pop_front();
      jobs_by_id[int'(c.job)] = j;
      j.bound = 1;
      if (p.mode != mode_e'(j.mode) || p.decrypt != j.decrypt || p.length != 32'(j.length)
          || p.aad_len != 32'((j.mode == MODE_GCM) ? j.aad_len : 0))
        fail($sformatf("queue %0d job %0d: parameters", q, j.index));
    end
    if (!jobs_by_id.exists(int'(c.job)) || jobs_by_id[int'(c.job)] == null) begin
      fail($sformatf("chunk for unknown job %0d", c.job));
      return;
    end
    j = jobs_by_id[int'(c.job)];
    j.chunks++;
    chunks_seen++;
    if (j.queue != q) fail("chunk queue");
    if (c.len == 0) begin
      if (!(c.first && c.last && j.src_total == 0))
        fail($sformatf("q%0d j%0d: zero chunk", q, j.index));
      j.got_last = 1;
      return;
    end
    if (c.first != (j.src_pos == 0)) fail($sformatf("q%0d j%0d: first flag", q, j.index));
    map_offset(j.src_addr, j.src_len, j.src_pos, addr, left, found);
    if (!found) begin
      fail($sformatf("q%0d j%0d: chunk past the source", q, j.index));
      return;
    end
    if (longint'(c.addr) != addr)
      fail($sformatf(
           "q%0d j%0d: chunk address %h expected %h at %0d", q, j.index, c.addr, addr, j.src_pos));
    if (c.len > left) fail($sformatf("q%0d j%0d: chunk crosses an element", q, j.index));
    if (c.len > 256 || (c.addr % 32) + c.len > 256) fail("chunk too long");
    if ((c.addr % 4096) + c.len > 4096) fail("chunk crosses 4 KiB");
    if (int'(c.section) != section_of(j, j.src_pos))
      fail($sformatf("q%0d j%0d: section", q, j.index));
    if (j.src_pos + c.len > section_end(j, int'(c.section))) fail("chunk crosses a section");
    if (c.section_last != (j.src_pos + c.len == section_end(j, int'(c.section))))
      fail($sformatf("q%0d j%0d: section_last", q, j.index));
    if (c.last != (j.src_pos + c.len == j.src_total))
      fail($sformatf("q%0d j%0d: last flag", q, j.index));
    j.src_pos += c.len;
    if (c.last) j.got_last = 1;
  endtask

  always @(posedge clk) begin
    if (rst_n && chunk_valid) begin
      job_c   j;
      work_t  w;
      grant_t g;
      offer_t o;
      if (granted.size() == 0) begin
        fail("chunk without a grant");
      end else begin
        g = granted.pop_front();
        o = granted_offer.pop_front();
        if (chunk.queue != g.queue || chunk.pipe != g.pipe || chunk.has_tag != g.has_tag
            || chunk.tag != g.tag || chunk.land != g.land || chunk.entry != g.entry)
          fail("chunk does not carry its grant");
        if (chunk.len != o.len || chunk.first != o.first || (chunk.len == 0) != o.zero
            || chunk.key_slot != o.key_slot)
          fail("chunk does not match its offer");
      end
      if (chunk.key_slot != key_slot_t'(10 + int'(queue_cfg[chunk.queue].tenant)))
        fail("chunk key slot");
      check_chunk(chunk, chunk_params);
      if (jobs_by_id.exists(int'(chunk.job))) begin
        j = jobs_by_id[int'(chunk.job)];
        w.job = j;
        w.chunk = chunk;
        w.out_bytes = (chunk.section == SEC_PAYLOAD) ? int'(chunk.len) : 0;
        if (chunk.last && j.mode == MODE_GCM && !j.decrypt) w.out_bytes += j.tag_len;
        w.due = cycle + 2 + $urandom_range(0, 30);
        work.push_back(w);
      end
    end
  end

  // write engine: destination segments per chunk in grant order, then the retire
  typedef enum int {
    WE_IDLE,
    WE_REQ,
    WE_SEG
  } we_state_e;
  we_state_e we_state;
  work_t we_work;
  int we_left;
  int we_status;
  retire_item_t retires[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      we_state <= WE_IDLE;
      dst_req_valid <= 1'b0;
      dst_seg_ready <= 1'b0;
      dst_slot_count <= 0;
      retire_valid <= 1'b0;
      work.delete();
      retires.delete();
    end else begin
      retire_valid  <= 1'b0;
      dst_seg_ready <= ($urandom_range(0, 99) < 70);
      case (we_state)
        WE_IDLE: begin
          if (work.size() != 0 && work[0].due <= cycle &&
              dst_queue_ready[int'(work[0].chunk.queue)]) begin
            retire_item_t r;
            we_work   = work.pop_front();
            we_status = ST_OK;
            if (we_work.out_bytes > 0 && !queue_discard[we_work.job.queue]
                && !we_work.job.dst_failed) begin
              // a running slot number, so a segment of the wrong request shows
              dst_req_valid <= 1'b1;
              dst_req.queue <= we_work.chunk.queue;
              dst_req.job <= we_work.chunk.job;
              dst_req.bytes <= OUT_LEN_W'(we_work.out_bytes);
              dst_req.slot <= out_ref_t'(dst_slot_count);
              dst_slot_count <= dst_slot_count + 1;
              we_left = we_work.out_bytes;
              we_state <= WE_REQ;
            end else begin
              r.due = cycle + $urandom_range(0, 20);
              r.job = we_work.job;
              r.id = int'(we_work.chunk.job);
              r.status = (we_work.chunk.first && we_work.job.retire_status != 0)
                  ? we_work.job.retire_status : ST_OK;
              r.last = we_work.chunk.last;
              retires.push_back(r);
            end
          end
        end
        WE_REQ: begin
          if (dst_req_ready) begin
            dst_req_valid <= 1'b0;
            we_state <= WE_SEG;
          end
        end
        default: begin
          if (dst_seg_valid && dst_seg_ready) begin
            job_c   j;
            longint addr;
            longint left;
            bit     found;
            j = we_work.job;
            if (dst_seg.slot != dst_req.slot) begin
              fail($sformatf(
                   "q%0d j%0d: segment of slot %0d, request of slot %0d",
                   j.queue,
                   j.index,
                   dst_seg.slot,
                   dst_req.slot
                   ));
            end
            if (dst_seg.error) begin
              we_status = int'(dst_seg.status);
              j.dst_failed = 1;
              if (!dst_seg.last) fail("error segment without last");
              if (((1 << int'(dst_seg.status)) & j.allowed) == 0)
                fail($sformatf("q%0d j%0d: destination error %0d", j.queue, j.index, dst_seg.status
                     ));
            end else begin
              map_offset(j.dst_addr, j.dst_len, j.dst_pos, addr, left, found);
              if (!found)
                fail($sformatf("q%0d j%0d: segment past the destination", j.queue, j.index));
              else if (longint'(dst_seg.addr) != addr)
                fail($sformatf(
                     "q%0d j%0d: segment address %h expected %h",
                     j.queue,
                     j.index,
                     dst_seg.addr,
                     addr
                     ));
              if (dst_seg.len > left) fail("segment crosses an element");
              if ((dst_seg.addr % 4096) + dst_seg.len > 4096) fail("segment crosses 4 KiB");
              if (dst_seg.len == 0 || dst_seg.len > we_left) fail("segment length");
              we_left -= dst_seg.len;
              j.dst_pos += dst_seg.len;
              if (dst_seg.last != (we_left == 0)) fail("segment last flag");
            end
            if (dst_seg.last) begin
              retire_item_t r;
              r.due = cycle + $urandom_range(0, 20);
              r.job = j;
              r.id = int'(we_work.chunk.job);
              r.status = we_status;
              if (we_status == ST_OK && we_work.chunk.first && j.retire_status != 0)
                r.status = j.retire_status;
              r.last = we_work.chunk.last;
              retires.push_back(r);
              we_state <= WE_IDLE;
            end
          end
        end
      endcase
      foreach (retires[i]) begin
        if (retires[i].due <= cycle) begin
          retire_valid <= 1'b1;
          retired++;
          retire.job <= job_t'(retires[i].id);
          retire.queue <= queue_t'(retires[i].job.queue);
          retire.tenant <= queue_cfg[retires[i].job.queue].tenant;
          retire.status <= status_e'(retires[i].status);
          retire.last <= retires[i].last;
          retires.delete(i);
          break;
        end
      end
    end
  end

  // software: submission and completion rings
  job_c to_submit[NUM_QUEUES][$];
  job_c to_complete[NUM_QUEUES][$];
  int sq_tail_sw[NUM_QUEUES];
  int cq_head_sw[NUM_QUEUES];
  int completed[NUM_QUEUES];
  int cmpl_consumed;
  int status_seen[16];
  bit consume_paused[NUM_QUEUES];

  function automatic int sq_size(input int q);
    return 1 << queue_cfg[q].sq_log2;
  endfunction

  function automatic int cq_size(input int q);
    return 1 << queue_cfg[q].cq_log2;
  endfunction

  function automatic void write_descriptor(input job_c j);
    longint a;
    a = longint'(queue_cfg[j.queue].sq_base) + 64 * j.index;
    mem_wr(a + 0,
           longint'(j.mode) | (longint'(j.decrypt) << 4) | (longint'(j.src_sgl) << 5)
        | (longint'(j.dst_sgl) << 6) | (longint'(j.tag_len) << 8) | (longint'(j.du_size) << 16)
        | longint'(j.ctrl_extra),
           4);
    mem_wr(a + 4, j.key_slot, 2);
    mem_wr(a + 6, 16'hA5A5, 2);
    mem_wr(a + 8, j.cookie, 8);
    mem_wr(a + 16, j.src, 8);
    mem_wr(a + 24, j.dst, 8);
    mem_wr(a + 32, j.length, 4);
    mem_wr(a + 36, j.aad_len, 4);
    mem_wr(a + 40, j.src_count, 2);
    mem_wr(a + 42, j.dst_count, 2);
    mem_wr(a + 44, 32'hDEAD_BEEF, 4);
    mem_wr(a + 48, 64'h0706_0504_0302_0100, 8);
    mem_wr(a + 56, 64'h0F0E_0D0C_0B0A_0908, 8);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < TB_QUEUES; q++) begin
        // submit a batch of descriptors behind one doorbell
        if (to_submit[q].size() != 0 && queue_cfg[q].enable && $urandom_range(0, 99) < 30) begin
          int batch;
          batch = $urandom_range(1, 6);
          while (batch > 0 && to_submit[q].size() != 0 && ((sq_tail_sw[q] + 1) % sq_size(
              q
          )) != int'(sq_head[q])) begin
            job_c j;
            j = to_submit[q].pop_front();
            j.index = sq_tail_sw[q];
            write_descriptor(j);
            if (j.admitted) producers[q].push_back(j);
            to_complete[q].push_back(j);
            sq_tail_sw[q] = (sq_tail_sw[q] + 1) % sq_size(q);
            batch--;
          end
          queue_cfg[q].sq_tail <= ring_idx_t'(sq_tail_sw[q]);
        end
        // consume completions
        if (!consume_paused[q] && $urandom_range(0, 99) < 40) begin
          longint a;
          int phase;
          a = longint'(queue_cfg[q].cq_base) + 16 * cq_head_sw[q];
          phase = 1 ^ ((completed[q] / cq_size(q)) & 1);
          if ((mem_rd_word(a + 14, 2) & 1) == phase) begin
            check_completion(q, a, phase);
            completed[q]++;
            cmpl_consumed++;
            cq_head_sw[q] = (cq_head_sw[q] + 1) % cq_size(q);
            queue_cfg[q].cq_head <= ring_idx_t'(cq_head_sw[q]);
          end
        end
      end
    end
  end

  task automatic check_completion(input int q, input longint a, input int phase);
    job_c j;
    longint cookie;
    int status;
    if (to_complete[q].size() == 0) begin
      fail($sformatf("queue %0d: unexpected completion", q));
      return;
    end
    j = to_complete[q].pop_front();
    cookie = mem_rd_word(a, 8);
    status = int'(mem_rd_word(a + 8, 2));
    status_seen[status&15]++;
    if (cookie != j.cookie)
      fail($sformatf("q%0d j%0d: cookie %h expected %h", q, j.index, cookie, j.cookie));
    if (((1 << status) & j.allowed) == 0)
      fail($sformatf("q%0d j%0d: status %0d, allowed %b", q, j.index, status, j.allowed));
    if (mem_rd_word(a + 10, 2) != longint'((j.index + 1) % sq_size(q)))
      fail($sformatf("q%0d j%0d: sq_head %0d", q, j.index, mem_rd_word(a + 10, 2)));
    if (mem_rd_word(a + 12, 2) != longint'(q)) fail($sformatf("q%0d: queue field", q));
    if (mem_rd_word(a + 14, 2) != longint'(phase)) fail($sformatf("q%0d: flags", q));
    if (j.admitted && status == ST_OK && !j.got_last)
      fail($sformatf("q%0d j%0d: ok before last chunk", q, j.index));
    if (status == ST_OK && j.dst_pos != j.dst_total && j.admitted)
      fail($sformatf(
           "q%0d j%0d: ok with %0d of %0d destination bytes", q, j.index, j.dst_pos, j.dst_total));
  endtask

  // every valid and ready output is low once reset has been sampled
  logic rst_seen;

  always @(posedge clk) begin
    rst_seen <= !rst_n;
    if (rst_seen && !rst_n) begin
      if (cr_req_valid || cw_req_valid || cw_data_valid || chunk_valid || dst_req_ready
          || dst_seg_valid || adm_valid || log_valid || cq_post_valid || abort_done != '0)
        fail("valid or ready output high in reset");
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (offer[q].valid) fail("offer valid in reset");
      end
    end
  end

  // posts and logs
  int posted_count[NUM_QUEUES];
  int log_read[NUM_QUEUES];
  int log_write[NUM_QUEUES];
  int abort_pulses[NUM_QUEUES];

  always @(posedge clk) begin
    if (rst_n) begin
      if (cq_post_valid) posted_count[int'(cq_post_queue)] += int'(cq_post_count);
      if (log_valid) begin
        if (log_event.code == LOG_DESC_READ) log_read[int'(log_event.queue)]++;
        else if (log_event.code == LOG_CMPL_WRITE) log_write[int'(log_event.queue)]++;
        else fail("unexpected log code");
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (abort_done[q]) abort_pulses[q]++;
      end
    end
  end

  // job construction
  longint buf_next;
  longint table_next;
  longint cookie_next;

  function automatic longint alloc_buffer(input longint bytes, input int align_mod);
    longint a;
    a = (buf_next + 4095) & ~longint'(4095);
    a += align_mod;
    buf_next = a + bytes + 64;
    return a;
  endfunction

  // a table of elements covering want bytes, with the chosen element sizes
  function automatic void build_sgl(input job_c j, input bit is_dst, input longint want,
                                    input int kind, input int short_by, input bit odd_table);
    longint tbl;
    longint covered;
    int count;
    longint addr_list[$];
    longint len_list[$];
    tbl = ((table_next + 63) & ~longint'(63)) + (odd_table ? 16 : 0);
    covered = 0;
    count = 0;
    while (covered < want - short_by) begin
      longint len;
      longint a;
      case (kind)
        0: len = $urandom_range(1, 15);
        1: len = 100;
        2: len = (count % 3 == 1) ? 0 : $urandom_range(1, 700);
        default: len = $urandom_range(200, 5000);
      endcase
      if (covered + len > want - short_by && short_by == 0)
        len = want - covered + $urandom_range(0, 1) * 7;
      if (short_by != 0 && covered + len > want - short_by) len = want - short_by - covered;
      a = alloc_buffer(len, $urandom_range(0, 4095));
      mem_wr(tbl + 16 * count, a, 8);
      mem_wr(tbl + 16 * count + 8, len, 4);
      mem_wr(tbl + 16 * count + 12, 32'hFFFF_FFFF, 4);
      addr_list.push_back(a);
      len_list.push_back(len);
      covered += len;
      count++;
    end
    // trailing entries that must never be used
    for (int k = 0; k < 3; k++) begin
      mem_wr(tbl + 16 * (count + k), 64'hBAD0_0000_0000, 8);
      mem_wr(tbl + 16 * (count + k) + 8, 64, 4);
    end
    table_next = tbl + 16 * (count + 4);
    if (is_dst) begin
      j.dst = tbl;
      j.dst_count = count;
      j.dst_addr = addr_list;
      j.dst_len = len_list;
    end else begin
      j.src = tbl;
      j.src_count = count;
      j.src_addr = addr_list;
      j.src_len = len_list;
    end
  endfunction

  function automatic job_c new_job(input int q, input int mode, input bit decrypt,
                                   input longint length, input longint aad, input int tag_len,
                                   input int src_kind, input int dst_kind);
    job_c j;
    j = new();
    j.queue = q;
    j.cookie = cookie_next++;
    j.mode = mode;
    j.decrypt = decrypt;
    j.tag_len = tag_len;
    j.du_size = 0;
    j.length = length;
    j.aad_len = aad;
    j.key_slot = 10 + int'(queue_cfg[q].tenant);
    j.allowed = ALLOW_OK;
    j.admitted = 1;
    j.src_total = (mode == MODE_GCM) ? aad + length + (decrypt ? tag_len : 0) : length;
    j.dst_total = length + ((mode == MODE_GCM && !decrypt) ? tag_len : 0);
    j.src_sgl = (src_kind >= 0);
    j.dst_sgl = (dst_kind >= 0);
    if (j.src_sgl) begin
      build_sgl(j, 0, j.src_total, src_kind, 0, $urandom_range(0, 1));
    end else begin
      j.src = alloc_buffer(j.src_total, $urandom_range(0, 4095));
      if (j.src_total != 0) begin
        j.src_addr.push_back(j.src);
        j.src_len.push_back(j.src_total);
      end
    end
    if (j.dst_sgl) begin
      build_sgl(j, 1, j.dst_total, dst_kind, 0, $urandom_range(0, 1));
    end else begin
      j.dst = alloc_buffer(j.dst_total, $urandom_range(0, 4095));
      if (j.dst_total != 0) begin
        j.dst_addr.push_back(j.dst);
        j.dst_len.push_back(j.dst_total);
      end
    end
    if (j.src_total == 0 && j.src_sgl) j.src_count = $urandom_range(0, 1);
    if (j.dst_total == 0 && j.dst_sgl) j.dst_count = $urandom_range(0, 1);
    return j;
  endfunction

  function automatic job_c bad_job(input int q, input int mode, input longint length,
                                   input longint aad, input int tag_len, input int du_size);
    job_c j;
    j = new_job(q, MODE_CTR, 0, 32, 0, 0, -1, -1);
    j.mode = mode;
    j.length = length;
    j.aad_len = aad;
    j.tag_len = tag_len;
    j.du_size = du_size;
    j.allowed = 1 << ST_BAD_DESCRIPTOR;
    j.admitted = 0;
    return j;
  endfunction

  function automatic job_c random_job(input int q);
    int mode;
    bit dec;
    longint length;
    longint aad;
    int tag_len;
    int src_kind;
    int dst_kind;
    mode = $urandom_range(0, 4);
    dec = $urandom_range(0, 1);
    length = $urandom_range(0, 3000);
    aad = 0;
    tag_len = 0;
    if (mode <= 1) length = length & ~longint'(15);
    if (mode == MODE_XTS && length < 16) length = 16;
    if (mode == MODE_GCM) begin
      aad = $urandom_range(0, 40);
      tag_len = $urandom_range(4, 16);
    end
    src_kind = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 3) : -1;
    dst_kind = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 3) : -1;
    return new_job(q, mode, dec, length, aad, tag_len, src_kind, dst_kind);
  endfunction

  // queue setup as the register block would do it
  task automatic enable_queue(input int q, input int sq_log2, input int cq_log2, input int tenant);
    queue_cfg[q].enable <= 1'b0;
    @(posedge clk);
    // odd queues start their ring 0xE00 into a page, so reads split at the page end
    queue_cfg[q].sq_base <= addr_t'(SQ_AREA + 64'h10000 * q + ((q % 2 == 1) ? 64'hE00 : 64'h0));
    queue_cfg[q].cq_base <= addr_t'(CQ_AREA + 64'h10000 * q);
    queue_cfg[q].sq_log2 <= 4'(sq_log2);
    queue_cfg[q].cq_log2 <= 4'(cq_log2);
    queue_cfg[q].tenant  <= tenant_t'(tenant);
    queue_cfg[q].sq_tail <= '0;
    queue_cfg[q].cq_head <= '0;
    consume_paused[q] = 0;
    sq_tail_sw[q] = 0;
    cq_head_sw[q] = 0;
    cq_tail_seen[q] = 0;
    completed[q] = 0;
    for (int i = 0; i < (1 << cq_log2) * 16; i += 8) mem_wr(CQ_AREA + 64'h10000 * q + i, 0, 8);
    @(posedge clk);
    queue_cfg[q].enable <= 1'b1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // tenant reset of the tenant of one queue, done within 3,000 cycles, then the queue cleared
  task automatic treset_queue(input int q);
    int start;
    queue_discard[q] <= 1'b1;
    quiet_after[q] = cycle + 30;
    start = int'(cycle);
    while ((tenant_busy[int'(queue_cfg[q].tenant)] || !queue_idle[q] || int'(cycle) - start < 2)
        && int'(cycle) - start < 3000)
      @(posedge clk);
    if (tenant_busy[int'(queue_cfg[q].tenant)] || !queue_idle[q])
      fail($sformatf("tenant reset of queue %0d not done in 3,000 cycles", q));
    repeat (5) @(posedge clk);
    queue_clear[q] <= 1'b1;
    queue_cfg[q].enable <= 1'b0;
    @(posedge clk);
    queue_clear[q]   <= 1'b0;
    queue_discard[q] <= 1'b0;
    repeat (3) @(posedge clk);
    if (cq_tail[q] != 0 || sq_head[q] != 0) fail("queue pointers not cleared");
    to_complete[q].delete();
    producers[q].delete();
    quiet_after[q] = -1;
  endtask

  task automatic wait_queues(input int first, input int last, input int limit);
    int start;
    start = int'(cycle);
    forever begin
      bit done;
      done = 1;
      for (int q = first; q <= last; q++) begin
        if (to_submit[q].size() != 0 || to_complete[q].size() != 0 || !queue_idle[q]) done = 0;
      end
      if (done) break;
      if (int'(cycle) - start > limit) begin
        for (int q = first; q <= last; q++) begin
          $display("queue %0d: submit %0d complete %0d idle %0d sq_head %0d cq_tail %0d", q,
                   to_submit[q].size(), to_complete[q].size(), queue_idle[q], sq_head[q],
                   cq_tail[q]);
        end
        fail($sformatf("queues %0d to %0d did not finish", first, last));
        break;
      end
      @(posedge clk);
    end
  endtask

  // scenario
  initial begin
    job_c j;
    errors = 0;
    cycle = 0;
    grants = 0;
    retired = 0;
    chunks_seen = 0;
    cmpl_consumed = 0;
    buf_next = BUF_AREA;
    table_next = TABLE_AREA;
    cookie_next = 64'h1000_0000_0000_0001;
    rst_n = 1'b0;
    rst_seen = 1'b0;
    engine_enable = 1'b0;
    abort_req = '0;
    queue_discard = '0;
    queue_clear = '0;
    free_query_valid = 1'b0;
    free_query_slot = '0;
    cw_stall = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cfg[q] = '0;
      queue_cfg[q].sq_log2 = 4'd1;
      queue_cfg[q].cq_log2 = 4'd1;
      consume_paused[q] = 0;
      quiet_after[q] = -1;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_cfg[t]   = '0;
      key_owner[10+t] = t;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    engine_enable <= 1'b1;

    // basic jobs on one queue, small rings that wrap
    enable_queue(0, 4, 3, 0);
    to_submit[0].push_back(new_job(0, MODE_ECB, 0, 64, 0, 0, -1, -1));
    to_submit[0].push_back(new_job(0, MODE_CBC, 1, 4096, 0, 0, -1, -1));
    to_submit[0].push_back(new_job(0, MODE_CTR, 0, 1000, 0, 0, -1, -1));
    to_submit[0].push_back(new_job(0, MODE_GCM, 0, 100, 20, 16, -1, -1));
    to_submit[0].push_back(new_job(0, MODE_GCM, 0, 0, 0, 16, -1, -1));
    to_submit[0].push_back(new_job(0, MODE_CTR, 0, 0, 0, 0, -1, -1));
    j = new_job(0, MODE_XTS, 1, 1536, 0, 0, -1, -1);
    j.du_size = 1;
    to_submit[0].push_back(j);
    to_submit[0].push_back(new_job(0, MODE_GCM, 1, 300, 33, 12, -1, -1));
    to_submit[0].push_back(new_job(0, MODE_GCM, 1, 0, 0, 4, -1, -1));
    for (int k = 0; k < 30; k++) to_submit[0].push_back(new_job(0, MODE_ECB, 0, 16, 0, 0, -1, -1));
    wait_queues(0, 0, 60000);
    $display("basic: %0d completions, %0d chunks", completed[0], chunks_seen);

    // scatter-gather sources and destinations
    enable_queue(1, 3, 2, 1);
    for (int k = 0; k < 4; k++) begin
      to_submit[1].push_back(new_job(1, MODE_CTR, 0, 700, 0, 0, k, 3 - k));
      to_submit[1].push_back(new_job(1, MODE_GCM, 1, 260, 20, 16, k, k));
    end
    to_submit[1].push_back(new_job(1, MODE_GCM, 0, 0, 0, 16, 2, 2));
    to_submit[1].push_back(new_job(1, MODE_CTR, 0, 0, 0, 0, 2, 2));
    wait_queues(1, 1, 80000);
    $display("sgl: %0d completions", completed[1]);

    // descriptor and run-time errors between good jobs
    enable_queue(2, 5, 5, 2);
    to_submit[2].push_back(bad_job(2, 7, 32, 0, 0, 0));
    to_submit[2].push_back(bad_job(2, MODE_ECB, 17, 0, 0, 0));
    to_submit[2].push_back(new_job(2, MODE_CTR, 0, 50, 0, 0, -1, -1));
    to_submit[2].push_back(bad_job(2, MODE_CTR, 32, 5, 0, 0));
    to_submit[2].push_back(bad_job(2, MODE_GCM, 32, 0, 3, 0));
    to_submit[2].push_back(bad_job(2, MODE_GCM, 32, 0, 17, 0));
    to_submit[2].push_back(bad_job(2, MODE_XTS, 8, 0, 0, 0));
    to_submit[2].push_back(bad_job(2, MODE_XTS, 32, 0, 0, 3));
    to_submit[2].push_back(bad_job(2, MODE_XTS, 520, 0, 0, 1));
    to_submit[2].push_back(bad_job(2, MODE_XTS, 4100, 0, 0, 2));
    j = new_job(2, MODE_XTS, 0, 528, 0, 0, -1, -1);
    j.du_size = 1;
    to_submit[2].push_back(j);
    j = new_job(2, MODE_CTR, 0, 64, 0, 0, 1, -1);
    j.src_count = 0;
    j.allowed = 1 << ST_BAD_DESCRIPTOR;
    j.admitted = 0;
    to_submit[2].push_back(j);
    j = new_job(2, MODE_CTR, 0, 64, 0, 0, -1, 1);
    j.dst_count = 0;
    j.allowed = 1 << ST_BAD_DESCRIPTOR;
    j.admitted = 0;
    to_submit[2].push_back(j);
    j = new_job(2, MODE_CTR, 0, 64, 0, 0, -1, -1);
    j.key_slot = 9;
    j.allowed = 1 << ST_KEY_ERROR;
    j.admitted = 0;
    to_submit[2].push_back(j);
    j = new_job(2, MODE_CTR, 0, 64, 0, 0, -1, -1);
    j.key_slot = 10 + 5;
    j.allowed = 1 << ST_KEY_ERROR;
    j.admitted = 0;
    to_submit[2].push_back(j);
    j = new_job(2, MODE_CTR, 0, 64, 0, 0, -1, -1);
    j.key_slot = 16'h040C;
    j.allowed = 1 << ST_KEY_ERROR;
    j.admitted = 0;
    to_submit[2].push_back(j);
    j = new_job(2, MODE_CTR, 0, 64, 0, 0, -1, -1);
    j.ctrl_extra = 32'hFFF8_E080;
    to_submit[2].push_back(j);
    to_submit[2].push_back(new_job(2, MODE_ECB, 1, 512, 0, 0, -1, -1));
    // source list that ends early
    j = new_job(2, MODE_CTR, 0, 500, 0, 0, -1, -1);
    j.src_addr.delete();
    j.src_len.delete();
    build_sgl(j, 0, 500, 1, 150, 0);
    j.src_sgl = 1;
    j.src_cut_short = 1;
    j.allowed = 1 << ST_BAD_DESCRIPTOR;
    to_submit[2].push_back(j);
    // destination list that ends early
    j = new_job(2, MODE_CTR, 0, 500, 0, 0, -1, -1);
    j.dst_addr.delete();
    j.dst_len.delete();
    build_sgl(j, 1, 500, 1, 150, 0);
    j.dst_sgl = 1;
    j.dst_cut_short = 1;
    j.allowed = 1 << ST_BAD_DESCRIPTOR;
    to_submit[2].push_back(j);
    // error response on the third source table beat
    j = new_job(2, MODE_CTR, 0, 900, 0, 0, 1, -1);
    err_lo.push_back(j.src + 64);
    err_hi.push_back(j.src + 80);
    err_resp.push_back(RESP_SLVERR);
    j.src_cut_short = 1;
    j.allowed = 1 << ST_READ_SLVERR;
    to_submit[2].push_back(j);
    // error response on a destination table beat
    j = new_job(2, MODE_CTR, 0, 900, 0, 0, -1, 1);
    err_lo.push_back(j.dst + 80);
    err_hi.push_back(j.dst + 96);
    err_resp.push_back(RESP_DECERR);
    j.allowed = 1 << ST_READ_DECERR;
    to_submit[2].push_back(j);
    // write error reported by the write engine
    j = new_job(2, MODE_CBC, 0, 1024, 0, 0, -1, -1);
    j.retire_status = ST_WRITE_SLVERR;
    j.allowed = 1 << ST_WRITE_SLVERR;
    to_submit[2].push_back(j);
    to_submit[2].push_back(new_job(2, MODE_CTR, 0, 77, 0, 0, -1, -1));
    wait_queues(2, 2, 80000);
    $display("errors: %0d completions", completed[2]);

    // many queues at once, with a job cap on tenant 4 and a key free query
    tenant_cfg[4].cap_jobs <= 9'd1;
    for (int q = 3; q < 8; q++) enable_queue(q, 3 + q % 3, 2 + q % 4, (q < 5) ? 4 : q);
    for (int k = 0; k < 12; k++) begin
      for (int q = 3; q < 8; q++) to_submit[q].push_back(random_job(q));
    end
    repeat (300) @(posedge clk);
    free_query_valid <= 1'b1;
    free_query_slot  <= key_slot_t'(10 + 4);
    repeat (3) @(posedge clk);
    if (!free_busy) fail("free query of a slot in use is not busy");
    free_query_slot <= key_slot_t'(200);
    repeat (3) @(posedge clk);
    if (free_busy) fail("free query of an unused slot is busy");
    free_query_valid <= 1'b0;
    wait_queues(3, 7, 200000);
    $display("parallel: %0d completions in total", cmpl_consumed);

    // abort while jobs run
    enable_queue(8, 4, 4, 8);
    for (int k = 0; k < 6; k++)
    to_submit[8].push_back(new_job(8, MODE_CTR, 0, 6000 + 100 * k, 0, 0, -1, -1));
    while (to_submit[8].size() != 0 || chunks_seen == 0) @(posedge clk);
    repeat (200) @(posedge clk);
    foreach (to_complete[8][k]) to_complete[8][k].allowed |= ALLOW_ABORTED;
    abort_req[8] <= 1'b1;
    queue_discard[8] <= 1'b1;
    begin
      int start;
      start = int'(cycle);
      while (abort_pulses[8] == 0 && int'(cycle) - start < 20000) @(posedge clk);
    end
    if (abort_pulses[8] != 1) fail("abort done did not pulse");
    if (!queue_idle[8]) fail("queue not idle at abort done");
    repeat (5) @(posedge clk);
    abort_req[8] <= 1'b0;
    queue_discard[8] <= 1'b0;
    queue_cfg[8].enable <= 1'b0;
    repeat (200) @(posedge clk);
    if (to_complete[8].size() != 0)
      fail($sformatf("aborted queue misses %0d completions", to_complete[8].size()));
    if (abort_pulses[8] != 1) fail("abort done pulsed more than once");

    // tenant reset: no completions, entries freed
    enable_queue(9, 4, 4, 9);
    for (int k = 0; k < 5; k++) to_submit[9].push_back(new_job(9, MODE_CTR, 0, 5000, 0, 0, 1, -1));
    while (to_submit[9].size() != 0) @(posedge clk);
    repeat (300) @(posedge clk);
    consume_paused[9] = 1;
    queue_discard[9] <= 1'b1;
    quiet_after[9] = cycle + 30;
    begin
      int start;
      start = int'(cycle);
      while ((tenant_busy[9] || !queue_idle[9]) && int'(cycle) - start < 20000) @(posedge clk);
    end
    if (tenant_busy[9]) fail("tenant 9 still busy after reset");
    repeat (5) @(posedge clk);
    queue_clear[9] <= 1'b1;
    queue_cfg[9].enable <= 1'b0;
    @(posedge clk);
    queue_clear[9]   <= 1'b0;
    queue_discard[9] <= 1'b0;
    repeat (3) @(posedge clk);
    if (cq_tail[9] != 0 || sq_head[9] != 0) fail("queue pointers not cleared");
    to_complete[9].delete();
    producers[9].delete();
    quiet_after[9] = -1;

    // descriptor read error
    enable_queue(10, 4, 4, 10);
    err_lo.push_back(SQ_AREA + 64'h10000 * 10 + 64 * 2 + 32);
    err_hi.push_back(SQ_AREA + 64'h10000 * 10 + 64 * 2 + 40);
    err_resp.push_back(RESP_SLVERR);
    for (int k = 0; k < 4; k++) begin
      j = new_job(10, MODE_CTR, 0, 300, 0, 0, -1, -1);
      if (k == 2) begin
        j.admitted = 0;
        j.allowed  = 1 << ST_READ_SLVERR;
      end
      to_submit[10].push_back(j);
    end
    begin
      int start;
      start = int'(cycle);
      while (!queue_error[10] && int'(cycle) - start < 20000) @(posedge clk);
      while (!queue_idle[10] && int'(cycle) - start < 40000) @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (!queue_error[10]) fail("descriptor read error did not stop the queue");
    if (log_read[10] != 1) fail($sformatf("descriptor read error logged %0d times", log_read[10]));
    if (!queue_idle[10]) fail("queue with a read error did not drain");
    to_complete[10].delete();
    producers[10].delete();

    // completion write error
    enable_queue(11, 4, 4, 11);
    err_lo.push_back(CQ_AREA + 64'h10000 * 11 + 16 * 3);
    err_hi.push_back(CQ_AREA + 64'h10000 * 11 + 16 * 4);
    err_resp.push_back(RESP_SLVERR);
    consume_paused[11] = 1;
    for (int k = 0; k < 8; k++) to_submit[11].push_back(new_job(11, MODE_CTR, 0, 40, 0, 0, -1, -1));
    begin
      int start;
      start = int'(cycle);
      while ((to_submit[11].size() != 0 || !queue_error[11] || !queue_idle[11])
          && int'(cycle) - start < 40000)
      @(posedge clk);
    end
    if (!queue_error[11]) fail("completion write error did not stop the queue");
    if (log_write[11] != 1)
      fail($sformatf("completion write error logged %0d times", log_write[11]));
    if (!queue_idle[11]) fail("queue with a write error did not drain");
    if (posted_count[11] >= 8) fail("failed completion write was posted");
    to_complete[11].delete();
    producers[11].delete();

    // re-enable after the error clears the error state
    enable_queue(10, 4, 4, 10);
    err_lo.delete();
    err_hi.delete();
    err_resp.delete();
    if (queue_error[10]) fail("enable did not clear the error");
    for (int k = 0; k < 6; k++) to_submit[10].push_back(random_job(10));
    wait_queues(10, 10, 60000);

    // completions dropped beside a full ring: queue 13 keeps four entries unconsumed while
    // tenant 14 is reset, then its run after the dropping runs must stop at CQ_HEAD
    enable_queue(13, 4, 2, 13);
    consume_paused[13] = 1;
    for (int k = 0; k < 8; k++) to_submit[13].push_back(new_job(13, MODE_ECB, 0, 16, 0, 0, -1, -1));
    enable_queue(14, 4, 4, 14);
    for (int k = 0; k < 4; k++)
    to_submit[14].push_back(new_job(14, MODE_CTR, 0, 20000, 0, 0, -1, -1));
    begin
      int start;
      start = int'(cycle);
      while ((to_submit[13].size() != 0 || to_submit[14].size() != 0 || cq_tail_seen[13] != 3)
          && int'(cycle) - start < 20000)
      @(posedge clk);
    end
    if (cq_tail_seen[13] != 3) fail($sformatf("queue 13 wrote %0d completions", cq_tail_seen[13]));
    repeat ($urandom_range(20, 200)) @(posedge clk);
    treset_queue(14);
    consume_paused[13] = 0;
    wait_queues(13, 13, 20000);
    $display("dropped beside a full ring: %0d completions", completed[13]);

    // a dropping run whose ring has no room, after a writing run of another queue
    enable_queue(14, 4, 2, 14);
    consume_paused[14] = 1;
    for (int k = 0; k < 8; k++) to_submit[14].push_back(new_job(14, MODE_ECB, 0, 16, 0, 0, -1, -1));
    begin
      int start;
      start = int'(cycle);
      while ((to_submit[14].size() != 0 || cq_tail_seen[14] != 3) && int'(cycle) - start < 20000)
      @(posedge clk);
    end
    repeat (300) @(posedge clk);
    for (int k = 0; k < 40; k++)
    to_submit[13].push_back(new_job(13, MODE_ECB, 0, 32, 0, 0, -1, -1));
    // hold a completion write of queue 13, so the reset lands inside its run
    cw_stall = 1'b1;
    begin
      int start;
      start = int'(cycle);
      while (!(cw_req_valid && cw_req_addr >= CQ_AREA + 64'h10000 * 13
          && cw_req_addr < CQ_AREA + 64'h10000 * 14) && int'(cycle) - start < 20000)
      @(posedge clk);
    end
    if (!cw_req_valid) fail("no completion write of queue 13 to hold");
    fork
      begin
        repeat (12) @(posedge clk);
        cw_stall = 1'b0;
      end
    join_none
    treset_queue(14);
    wait_queues(13, 13, 20000);
    $display("dropped with no room: %0d completions", completed[13]);

    // reset in the middle of traffic, then the same queue runs again
    enable_queue(12, 4, 4, 12);
    for (int k = 0; k < 6; k++) to_submit[12].push_back(new_job(12, MODE_CTR, 0, 3000, 0, 0, 0, 0));
    while (to_submit[12].size() > 3) @(posedge clk);
    repeat (150) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      to_submit[q].delete();
      to_complete[q].delete();
      producers[q].delete();
      queue_cfg[q].enable <= 1'b0;
      posted_count[q] = 0;
      completed[q] = 0;
      consume_paused[q] = 1;
    end
    jobs_by_id.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    for (int k = 0; k < 5; k++) to_submit[12].push_back(random_job(12));
    enable_queue(12, 4, 4, 12);
    wait_queues(12, 12, 60000);

    repeat (100) @(posedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!queue_idle[q]) fail($sformatf("queue %0d not idle at the end", q));
      if (posted_count[q] != completed[q])
        fail($sformatf("queue %0d posted %0d, consumed %0d", q, posted_count[q], completed[q]));
    end
    if (tenant_busy != '0) fail("tenants busy at the end");
    $display("grants %0d, chunks %0d, completions %0d", grants, chunks_seen, cmpl_consumed);
    for (int s = 0; s < 9; s++) $display("status %0d: %0d completions", s, status_seen[s]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
