module vb_desc_ctrl_rd
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // tags for descriptor reads
    output logic                          o_prio_tag_avail,
    output ctrl_tag_t                     o_prio_tag,
    output logic                          o_shared_tag_avail,
    output ctrl_tag_t                     o_shared_tag,
    input  logic                          i_claim_valid,
    input  ctrl_tag_t                     i_claim_tag,
    input  queue_t                        i_claim_queue,
    input  tenant_t                       i_claim_tenant,
    output logic        [ NUM_QUEUES-1:0] o_queue_reads_ok,
    output logic        [NUM_TENANTS-1:0] o_tenant_reads_ok,
    // descriptor read request on a claimed tag
    input  logic                          i_desc_req_valid,
    output logic                          o_desc_req_ready,
    input  ctrl_tag_t                     i_desc_req_tag,
    input  addr_t                         i_desc_req_addr,
    input  logic        [            2:0] i_desc_req_count,
    input  tenant_t                       i_desc_req_tenant,
    input  job_t                          i_desc_req_jobs   [DESC_PER_FETCH],
    // scatter-gather reads
    input  logic                          i_src_req_valid,
    output logic                          o_src_req_ready,
    input  sgl_req_t                      i_src_req,
    input  logic                          i_dst_req_valid,
    output logic                          o_dst_req_ready,
    input  sgl_req_t                      i_dst_req,
    // control read port
    output logic                          o_cr_req_valid,
    input  logic                          i_cr_req_ready,
    output ctrl_tag_t                     o_cr_req_tag,
    output addr_t                         o_cr_req_addr,
    output logic        [            3:0] o_cr_req_beats,
    input  logic                          i_cr_rsp_valid,
    input  ctrl_tag_t                     i_cr_rsp_tag,
    input  beat_t                         i_cr_rsp_data,
    input  logic                          i_cr_rsp_last,
    input  axi_resp_e                     i_cr_rsp_resp,
    // descriptor beats
    output logic                          o_wr_valid,
    output logic                          o_wr_half,
    output job_t                          o_wr_job,
    output desc_half_t                    o_wr_data,
    output logic                          o_adm_valid,
    output job_t                          o_adm_job,
    output queue_t                        o_adm_queue,
    output tenant_t                       o_adm_tenant,
    output adm_fields_t                   o_adm_fields,
    output status_e                       o_adm_read_status,
    // scatter-gather beats
    output logic                          o_sgl_valid,
    output logic                          o_sgl_dst,
    output queue_t                        o_sgl_queue,
    output logic        [            1:0] o_sgl_lanes,
    output sgl_pair_t                     o_sgl_pair,
    output status_e                       o_sgl_status,
    // descriptors landed, in fetch order per queue
    output logic                          o_head_valid,
    output queue_t                        o_head_queue,
    output logic        [            2:0] o_head_count,
    // queue state
    output logic        [ NUM_QUEUES-1:0] o_desc_err,
    output logic        [ NUM_QUEUES-1:0] o_queue_busy
);

  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned TAGS = CTRL_READ_TAGS;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_DESC = 0;
  localparam int unsigned SRC_SGL_SRC = 1;
  localparam int unsigned SRC_SGL_DST = 2;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned QUEUE_READS_W = $clog2(CTRL_READS_QUEUE + 1);
  localparam int unsigned TENANT_READS_W = $clog2(CTRL_READS_TENANT + 1);

  // tag records
  logic       [          TAGS-1:0] busy_r;
  logic                            sgl_r         [       TAGS];
  logic                            dst_r         [       TAGS];
  queue_t                          queue_r       [       TAGS];
  tenant_t                         tenant_r      [       TAGS];
  job_t                            jobs_r        [       TAGS] [DESC_PER_FETCH];
  logic       [               2:0] beat_r        [       TAGS];
  logic       [               1:0] lanes_r       [       TAGS];
  logic       [               2:0] count_r       [       TAGS];
  logic       [          TAGS-1:0] done_r;
  logic       [          TAGS-1:0] err_logged_r;
  tenant_t                         owner_r       [       TAGS];
  logic       [          TAGS-1:0] pred_r        [       TAGS];
  desc_ctrl_t                      ctrl_r        [       TAGS];
  logic       [              15:0] key_slot_r    [       TAGS];
  status_e                         lo_status_r   [       TAGS];

  // tag pool
  logic       [          TAGS-1:0] shared_mask;
  logic       [          TAGS-1:0] prio_free;
  logic       [          TAGS-1:0] shared_free;
  ctrl_tag_t                       low_free;
  ctrl_tag_t                       high_free;
  logic                            two_free;
  logic                            sgl_waiting;
  logic                            sgl_tag_ok;

  // request register
  logic                            req_valid_r;
  ctrl_tag_t                       req_tag_r;
  addr_t                           req_addr_r;
  logic       [               3:0] req_beats_r;
  logic                            req_load;
  logic                            desc_empty;
  logic       [       SOURCES-1:0] source_req;
  logic       [       SOURCES-1:0] source_grant;
  logic       [      SOURCE_W-1:0] source_index;
  logic                            source_valid;
  sgl_req_t                        sgl_pick;
  logic                            sgl_pick_dst;

  // shared descriptor reads per queue and tenant
  logic       [ QUEUE_READS_W-1:0] queue_reads_r [ NUM_QUEUES];
  logic       [TENANT_READS_W-1:0] tenant_reads_r[NUM_TENANTS];
  logic                            reads_inc;
  logic                            reads_dec;

  // in-order landing
  logic       [          TAGS-1:0] same_queue;
  logic       [          TAGS-1:0] can_retire;
  logic       [          TAGS-1:0] retire_pick;
  logic                            retire_any;
  ctrl_tag_t                       retire_tag;

  // response register
  logic                            rsp_valid_r;
  ctrl_tag_t                       rsp_tag_r;
  beat_t                           rsp_data_r;
  logic                            rsp_last_r;
  axi_resp_e                       rsp_resp_r;
  logic       [               2:0] rsp_beat;
  logic                            rsp_half;
  job_t                            rsp_job;
  status_e                         rsp_status;
  /* verilator lint_off UNUSEDSIGNAL */
  // each beat fills one half of the view
  desc_t                           rsp_lo;
  desc_t                           rsp_hi;
  /* verilator lint_on UNUSEDSIGNAL */

  // The low tags serve only queues with no job in the table, so queues rung
  // together fetch their first descriptors in parallel and the shared pool
  // keeps its size. In the shared pool descriptor reads take the lowest and
  // scatter-gather reads the highest free tag.
  for (genvar t = 0; t < TAGS; t++) begin : g_tag_pool
    assign shared_mask[t] = t >= CTRL_PRIO_TAGS;
  end

  assign shared_free = ~busy_r & shared_mask;
  assign prio_free = ~busy_r & ~shared_mask;
  assign o_prio_tag_avail = (prio_free != '0);

  always_comb begin
    o_prio_tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (prio_free[t]) begin
        o_prio_tag = ctrl_tag_t'(t);
      end
    end
  end

  always_comb begin
    low_free  = '0;
    high_free = '0;
    for (int t = TAGS - 1; t >= int'(CTRL_PRIO_TAGS); t--) begin
      if (shared_free[t]) begin
        low_free = ctrl_tag_t'(t);
      end
    end
    for (int t = CTRL_PRIO_TAGS; t < TAGS; t++) begin
      if (shared_free[t]) begin
        high_free = ctrl_tag_t'(t);
      end
    end
  end

  assign two_free = (shared_free != '0) && (low_free != high_free);
  assign sgl_waiting = i_src_req_valid || i_dst_req_valid;

  // Scatter-gather reads have the last free tag, so descriptor reads cannot
  // starve the cursors of jobs already in the table. A descriptor claim in
  // the cycle of a waiting scatter-gather read needs two free tags, so the
  // read never looks at the claim, which keeps the fetch out of its ready.
  assign o_shared_tag_avail = (shared_free != '0) && (!sgl_waiting || two_free);
  assign o_shared_tag = low_free;
  assign sgl_tag_ok = (shared_free != '0);

  // request register
  assign req_load = !req_valid_r || i_cr_req_ready;
  // A fetch whose count came out zero reads nothing. Its tag is done at once
  // and retires in order like any other descriptor read.
  assign desc_empty = i_desc_req_valid && (i_desc_req_count == '0);
  assign source_req[SRC_DESC] = i_desc_req_valid && !desc_empty;
  assign source_req[SRC_SGL_SRC] = i_src_req_valid && sgl_tag_ok;
  assign source_req[SRC_SGL_DST] = i_dst_req_valid && sgl_tag_ok;

  vb_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (source_req),
      .i_advance    (req_load),
      .o_grant      (source_grant),
      .o_grant_index(source_index),
      .o_valid      (source_valid)
  );

  assign o_desc_req_ready = desc_empty || (req_load && source_grant[SRC_DESC]);
  assign o_src_req_ready = req_load && source_grant[SRC_SGL_SRC];
  assign o_dst_req_ready = req_load && source_grant[SRC_SGL_DST];
  assign sgl_pick_dst = source_grant[SRC_SGL_DST];
  assign sgl_pick = sgl_pick_dst ? i_dst_req : i_src_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_load) begin
      req_valid_r <= source_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load && source_valid) begin
      if (source_index == SOURCE_W'(SRC_DESC)) begin
        req_tag_r   <= i_desc_req_tag;
        req_addr_r  <= i_desc_req_addr;
        req_beats_r <= {i_desc_req_count, 1'b0};
      end else begin
        req_tag_r   <= high_free;
        req_addr_r  <= sgl_pick.addr;
        req_beats_r <= 4'd1;
      end
    end
  end

  assign o_cr_req_valid = req_valid_r;
  assign o_cr_req_tag   = req_tag_r;
  assign o_cr_req_addr  = req_addr_r;
  assign o_cr_req_beats = req_beats_r;

  // response register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_cr_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cr_rsp_valid) begin
      rsp_tag_r  <= i_cr_rsp_tag;
      rsp_data_r <= i_cr_rsp_data;
      rsp_last_r <= i_cr_rsp_last;
      rsp_resp_r <= i_cr_rsp_resp;
    end
  end

  assign rsp_beat = beat_r[rsp_tag_r];
  assign rsp_half = rsp_beat[0];
  assign rsp_lo = desc_from_halves(rsp_data_r, '0);
  assign rsp_hi = desc_from_halves('0, rsp_data_r);
  assign rsp_job = jobs_r[rsp_tag_r][rsp_beat[2:1]];
  assign rsp_status = read_status(rsp_resp_r);

  // A descriptor read keeps its tag until every earlier read of its queue has
  // landed, so the SQ head only passes descriptors that are in the table.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      can_retire[t] = busy_r[t] && !sgl_r[t] && done_r[t] && (pred_r[t] == '0);
    end
  end

  assign retire_pick = can_retire & ~(can_retire - 1'b1);

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      same_queue[t] = busy_r[t] && !sgl_r[t] && (queue_r[t] == i_claim_queue) && !retire_pick[t];
    end
    retire_tag = '0;
    for (int t = 0; t < TAGS; t++) begin
      if (retire_pick[t]) begin
        retire_tag = ctrl_tag_t'(t);
      end
    end
  end

  assign retire_any = (can_retire != '0);
  assign o_head_valid = retire_any;
  assign o_head_queue = queue_r[retire_tag];
  assign o_head_count = count_r[retire_tag];

  // Descriptor reads on shared tags are limited per queue and per tenant.
  // Scatter-gather reads are not counted, because a queue has at most one
  // outstanding in each direction.
  assign reads_inc = i_claim_valid && shared_mask[i_claim_tag];
  assign reads_dec = retire_any && shared_mask[retire_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_reads_r[q] <= '0;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tenant_reads_r[t] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (reads_inc && (i_claim_queue == queue_t'(q))) begin
          if (!(reads_dec && (queue_r[retire_tag] == queue_t'(q)))) begin
            queue_reads_r[q] <= queue_reads_r[q] + 1'b1;
          end
        end else if (reads_dec && (queue_r[retire_tag] == queue_t'(q))) begin
          queue_reads_r[q] <= queue_reads_r[q] - 1'b1;
        end
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (reads_inc && (i_claim_tenant == tenant_t'(t))) begin
          if (!(reads_dec && (owner_r[retire_tag] == tenant_t'(t)))) begin
            tenant_reads_r[t] <= tenant_reads_r[t] + 1'b1;
          end
        end else if (reads_dec && (owner_r[retire_tag] == tenant_t'(t))) begin
          tenant_reads_r[t] <= tenant_reads_r[t] - 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_reads
    assign o_queue_reads_ok[q] = queue_reads_r[q] < QUEUE_READS_W'(CTRL_READS_QUEUE);
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_reads
    assign o_tenant_reads_ok[t] = tenant_reads_r[t] < TENANT_READS_W'(CTRL_READS_TENANT);
  end

  // tag records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      done_r <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (rsp_valid_r && rsp_last_r && (rsp_tag_r == ctrl_tag_t'(t))) begin
          if (sgl_r[t]) begin
            busy_r[t] <= 1'b0;
          end else begin
            done_r[t] <= 1'b1;
          end
        end
        if (desc_empty && (i_desc_req_tag == ctrl_tag_t'(t))) begin
          done_r[t] <= 1'b1;
        end
        if (retire_pick[t]) begin
          busy_r[t] <= 1'b0;
          done_r[t] <= 1'b0;
        end
        if ((i_claim_valid && (i_claim_tag == ctrl_tag_t'(t)))
            || (req_load && source_valid && (source_index != SOURCE_W'(SRC_DESC))
            && (high_free == ctrl_tag_t'(t)))) begin
          busy_r[t] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TAGS; t++) begin
      pred_r[t] <= pred_r[t] & ~retire_pick;
      if (i_claim_valid && (i_claim_tag == ctrl_tag_t'(t))) begin
        sgl_r[t]   <= 1'b0;
        queue_r[t] <= i_claim_queue;
        owner_r[t] <= i_claim_tenant;
        pred_r[t]  <= same_queue;
      end
      if (o_desc_req_ready && (i_desc_req_tag == ctrl_tag_t'(t))) begin
        count_r[t]  <= i_desc_req_count;
        tenant_r[t] <= i_desc_req_tenant;
        jobs_r[t]   <= i_desc_req_jobs;
        beat_r[t]   <= '0;
      end
      if (req_load && source_valid && (source_index != SOURCE_W'(SRC_DESC)) && (high_free == ctrl_tag_t'(t))) begin
        sgl_r[t]   <= 1'b1;
        dst_r[t]   <= sgl_pick_dst;
        queue_r[t] <= sgl_pick.queue;
        lanes_r[t] <= sgl_pick.lanes;
      end
      if (rsp_valid_r && !sgl_r[t] && (rsp_tag_r == ctrl_tag_t'(t))) begin
        beat_r[t] <= beat_r[t] + 1'b1;
        if (!rsp_half) begin
          ctrl_r[t] <= rsp_lo.ctrl;
          key_slot_r[t] <= rsp_lo.key_slot;
          lo_status_r[t] <= rsp_status;
        end
      end
    end
  end

  // descriptor beats go to the store, second halves to admission
  assign o_wr_valid = rsp_valid_r && !sgl_r[rsp_tag_r];
  assign o_wr_half = rsp_half;
  assign o_wr_job = rsp_job;
  assign o_wr_data = rsp_data_r;

  assign o_adm_valid = o_wr_valid && rsp_half;
  assign o_adm_job = rsp_job;
  assign o_adm_queue = queue_r[rsp_tag_r];
  assign o_adm_tenant = tenant_r[rsp_tag_r];
  assign o_adm_fields.ctrl = ctrl_r[rsp_tag_r];
  assign o_adm_fields.key_slot = key_slot_r[rsp_tag_r];
  assign o_adm_fields.length = rsp_hi.length;
  assign o_adm_fields.aad_len = rsp_hi.aad_len;
  assign o_adm_fields.src_count = rsp_hi.src_count;
  assign o_adm_fields.dst_count = rsp_hi.dst_count;
  assign o_adm_read_status = (lo_status_r[rsp_tag_r] != ST_OK) ? lo_status_r[rsp_tag_r]
      : rsp_status;

  // scatter-gather beats
  assign o_sgl_valid = rsp_valid_r && sgl_r[rsp_tag_r];
  assign o_sgl_dst = dst_r[rsp_tag_r];
  assign o_sgl_queue = queue_r[rsp_tag_r];
  assign o_sgl_lanes = lanes_r[rsp_tag_r];
  assign o_sgl_pair = sgl_pair_from_beat(rsp_data_r);
  assign o_sgl_status = rsp_status;

  // A read that fails on several beats is logged once, on its first failing beat.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_logged_r <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (i_claim_valid && (i_claim_tag == ctrl_tag_t'(t))) begin
          err_logged_r[t] <= 1'b0;
        end else if (o_wr_valid && (rsp_status != ST_OK) && (rsp_tag_r == ctrl_tag_t'(t))) begin
          err_logged_r[t] <= 1'b1;
        end
      end
    end
  end

  // queue state
  always_comb begin
    o_desc_err   = '0;
    o_queue_busy = '0;
    if (o_wr_valid && (rsp_status != ST_OK) && !err_logged_r[rsp_tag_r]) begin
      o_desc_err[o_adm_queue[QIDX_W-1:0]] = 1'b1;
    end
    for (int t = 0; t < TAGS; t++) begin
      if (busy_r[t]) begin
        o_queue_busy[queue_r[t][QIDX_W-1:0]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r |-> busy_r[rsp_tag_r]);
  a_no_beat_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r |-> !done_r[rsp_tag_r]);
  a_pred_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_valid |-> !same_queue[i_claim_tag]);
  a_sgl_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sgl_valid |-> rsp_last_r);
  a_desc_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> rsp_last_r == ({1'b0, rsp_beat} == {count_r[rsp_tag_r], 1'b0} - 1'b1));
  a_claim_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_valid |-> !busy_r[i_claim_tag]);
  a_desc_tag_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_req_valid |-> busy_r[i_desc_req_tag] && !sgl_r[i_desc_req_tag]);
  a_sgl_tag_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_load && source_valid && (source_index != SOURCE_W'(SRC_DESC)) && i_claim_valid
      |-> i_claim_tag != high_free);
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cr_req_valid && !i_cr_req_ready |=> o_cr_req_valid && $stable(
      o_cr_req_tag
  ) && $stable(
      o_cr_req_addr
  ));
  a_queue_reads_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reads_inc |-> o_queue_reads_ok[i_claim_queue[QIDX_W-1:0]] && o_tenant_reads_ok[i_claim_tenant]);
  a_reads_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reads_dec |-> queue_reads_r[queue_r[retire_tag][QIDX_W-1:0]] != '0
      && tenant_reads_r[owner_r[retire_tag]] != '0);
  a_beats_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cr_req_valid |-> o_cr_req_beats != '0);
  a_empty_fetch_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_empty |=> done_r[$past(
      i_desc_req_tag
  )] && (count_r[$past(
      i_desc_req_tag
  )] == '0));
  a_beats_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cr_req_valid |-> 13'(o_cr_req_addr[11:5]) * 13'd32 + 13'(o_cr_req_beats) * 13'd32
      <= 13'(PAGE_BYTES));
`endif

endmodule
