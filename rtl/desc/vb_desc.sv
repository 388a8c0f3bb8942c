module vb_desc
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    /* verilator lint_off UNUSEDPARAM */
    // pipes arrive with the grant and are only checked here
    parameter int unsigned NUM_PIPES  = 2,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_JOBS   = 256
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // configuration and control
    input  logic        [ NUM_QUEUES-1:0]                 i_queue_enable,
    input  ring_base_t  [ NUM_QUEUES-1:0]                 i_queue_sq_base,
    input  ring_base_t  [ NUM_QUEUES-1:0]                 i_queue_cq_base,
    input  ring_log2_t  [ NUM_QUEUES-1:0]                 i_queue_sq_log2,
    input  ring_log2_t  [ NUM_QUEUES-1:0]                 i_queue_cq_log2,
    input  ring_idx_t   [ NUM_QUEUES-1:0]                 i_queue_sq_tail,
    input  ring_idx_t   [ NUM_QUEUES-1:0]                 i_queue_cq_head,
    input  tenant_t     [ NUM_QUEUES-1:0]                 i_queue_tenant,
    input  logic        [NUM_TENANTS-1:0][CAP_JOBS_W-1:0] i_tenant_cap_jobs,
    input  logic                                          i_engine_enable,
    input  logic        [ NUM_QUEUES-1:0]                 i_abort_req,
    input  logic        [ NUM_QUEUES-1:0]                 i_queue_discard,
    input  logic        [ NUM_QUEUES-1:0]                 i_queue_clear,
    output ring_idx_t                                     o_sq_head         [NUM_QUEUES],
    output ring_idx_t                                     o_cq_tail         [NUM_QUEUES],
    output logic        [ NUM_QUEUES-1:0]                 o_queue_idle,
    output logic        [ NUM_QUEUES-1:0]                 o_queue_error,
    output logic        [ NUM_QUEUES-1:0]                 o_abort_done,
    output logic                                          o_cq_post_valid,
    output queue_t                                        o_cq_post_queue,
    output logic        [            4:0]                 o_cq_post_count,
    output logic        [NUM_TENANTS-1:0]                 o_tenant_busy,
    // scheduler
    output offer_t                                        o_offer           [NUM_QUEUES],
    output logic        [ NUM_QUEUES-1:0]                 o_backlog,
    input  grant_t                                        i_grant,
    // chunk broadcast
    output logic                                          o_chunk_valid,
    output chunk_t                                        o_chunk,
    output job_params_t                                   o_chunk_params,
    // key admission
    output logic                                          o_adm_valid,
    output key_slot_t                                     o_adm_slot,
    output tenant_t                                       o_adm_tenant,
    input  logic                                          i_adm_rsp_valid,
    input  logic                                          i_adm_rsp_ok,
    input  logic                                          i_free_query_valid,
    input  key_slot_t                                     i_free_query_slot,
    output logic                                          o_free_busy,
    // destination mapping
    input  logic                                          i_dst_req_valid,
    output logic                                          o_dst_req_ready,
    input  dst_req_t                                      i_dst_req,
    output logic        [ NUM_QUEUES-1:0]                 o_dst_queue_ready,
    output logic        [      QUEUE_W:0]                 o_dst_park_count,
    input  logic        [ NUM_QUEUES-1:0]                 i_dst_queue_hold,
    input  logic        [ NUM_QUEUES-1:0]                 i_write_wait,
    output logic                                          o_dst_seg_valid,
    input  logic                                          i_dst_seg_ready,
    output dst_seg_t                                      o_dst_seg,
    // retirement
    input  logic                                          i_retire_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the tenant of a retired chunk is known from its job entry
    input  retire_t                                       i_retire,
    /* verilator lint_on UNUSEDSIGNAL */
    // control reads
    output logic                                          o_cr_req_valid,
    input  logic                                          i_cr_req_ready,
    output ctrl_tag_t                                     o_cr_req_tag,
    output addr_t                                         o_cr_req_addr,
    output logic        [            3:0]                 o_cr_req_beats,
    input  logic                                          i_cr_rsp_valid,
    input  ctrl_tag_t                                     i_cr_rsp_tag,
    input  beat_t                                         i_cr_rsp_data,
    input  logic                                          i_cr_rsp_last,
    input  axi_resp_e                                     i_cr_rsp_resp,
    // control writes
    output logic                                          o_cw_req_valid,
    input  logic                                          i_cw_req_ready,
    output ctrl_tag_t                                     o_cw_req_tag,
    output addr_t                                         o_cw_req_addr,
    output logic        [            3:0]                 o_cw_req_beats,
    output logic                                          o_cw_data_valid,
    input  logic                                          i_cw_data_ready,
    output beat_t                                         o_cw_data,
    output strb_t                                         o_cw_strb,
    output logic                                          o_cw_data_last,
    input  logic                                          i_cw_rsp_valid,
    input  ctrl_tag_t                                     i_cw_rsp_tag,
    input  axi_resp_e                                     i_cw_rsp_resp,
    // log
    output logic                                          o_log_valid,
    output log_event_t                                    o_log
);

  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned COUNT_W = $clog2(NUM_JOBS + 1);
  localparam int unsigned TOUCHES = 4;
  // a grant may follow an offer sampled up to this many cycles before the discard
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // queue control
  logic        [   NUM_QUEUES-1:0] restart;
  logic        [   NUM_QUEUES-1:0] has_work;
  logic        [   NUM_QUEUES-1:0] queue_error;
  logic        [   NUM_QUEUES-1:0] error_set;
  logic        [   NUM_QUEUES-1:0] discard_settled;
  logic        [     SETTLE_W-1:0] settle_r           [    NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0] read_busy;
  logic                            express_start;
  logic        [   NUM_QUEUES-1:0] write_busy;
  logic        [   NUM_QUEUES-1:0] rd_queue_busy;
  logic        [   NUM_QUEUES-1:0] src_sgl_busy;
  logic        [   NUM_QUEUES-1:0] dst_sgl_busy;
  logic        [   NUM_QUEUES-1:0] dst_parked;
  logic        [   NUM_QUEUES-1:0] desc_err;
  logic                            head_valid;
  queue_t                          head_queue;
  logic        [              2:0] head_count;
  logic        [   NUM_QUEUES-1:0] write_err;
  logic        [   NUM_QUEUES-1:0] pending;
  logic        [   NUM_QUEUES-1:0] wake;
  logic        [   NUM_QUEUES-1:0] queue_idle_r;
  logic        [  NUM_TENANTS-1:0] tenant_busy_r;

  // job table
  logic                            alloc_valid;
  queue_t                          alloc_queue;
  tenant_t                         alloc_tenant;
  logic                            alloc_ready;
  job_t                            alloc_job;
  /* verilator lint_off UNUSEDSIGNAL */
  // queue of each entry, for the checks on incoming job ids
  queue_t                          job_queue          [      NUM_JOBS];
  /* verilator lint_on UNUSEDSIGNAL */
  tenant_t                         job_tenant         [      NUM_JOBS];
  key_slot_t                       job_key_slot       [      NUM_JOBS];
  status_e                         job_status         [      NUM_JOBS];
  job_t                            job_next           [      NUM_JOBS];
  logic        [     NUM_JOBS-1:0] job_adm_done;
  logic        [     NUM_JOBS-1:0] job_quiet;
  logic        [     NUM_JOBS-1:0] job_finished;
  job_t                            queue_head         [    NUM_QUEUES];
  job_t                            src_ptr            [    NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0] src_valid;
  logic        [      COUNT_W-1:0] queue_jobs         [    NUM_QUEUES];
  logic        [      COUNT_W-1:0] shared_free;
  logic        [      COUNT_W-1:0] shared_used        [   NUM_TENANTS];

  // work fetched ahead
  logic                            charge_valid;
  queue_t                          charge_queue;
  ahead_t                          charge_bytes;
  logic        [      CLASS_W-1:0] charge_class;
  logic                            release_valid;
  queue_t                          release_queue;
  ahead_t                          release_bytes;

  // control reads
  logic                            prio_tag_avail;
  ctrl_tag_t                       prio_tag;
  logic                            shared_tag_avail;
  ctrl_tag_t                       shared_tag;
  logic                            claim_valid;
  ctrl_tag_t                       claim_tag;
  queue_t                          claim_queue;
  tenant_t                         claim_tenant;
  logic        [   NUM_QUEUES-1:0] queue_reads_ok;
  logic        [  NUM_TENANTS-1:0] tenant_reads_ok;
  logic                            desc_req_valid;
  logic                            desc_req_ready;
  ctrl_tag_t                       desc_req_tag;
  addr_t                           desc_req_addr;
  logic        [              2:0] desc_req_count;
  tenant_t                         desc_req_tenant;
  job_t                            desc_req_jobs      [DESC_PER_FETCH];
  logic                            src_req_valid;
  logic                            src_req_ready;
  sgl_req_t                        src_req;
  logic                            dst_req_valid;
  logic                            dst_req_ready;
  sgl_req_t                        dst_req;
  logic                            wr_valid;
  logic                            wr_half;
  job_t                            wr_job;
  desc_half_t                      wr_data;
  logic                            adm_in_valid;
  job_t                            adm_in_job;
  queue_t                          adm_in_queue;
  tenant_t                         adm_in_tenant;
  adm_fields_t                     adm_in_fields;
  status_e                         adm_in_read_status;
  logic                            sgl_valid;
  logic                            sgl_dst;
  queue_t                          sgl_queue;
  logic        [              1:0] sgl_lanes;
  sgl_pair_t                       sgl_pair;
  status_e                         sgl_status;

  // admission
  logic                            chk_valid;
  job_t                            chk_job;
  queue_t                          chk_queue;
  status_e                         chk_status;
  key_slot_t                       chk_slot;
  logic                            chk_need_key;
  logic                            key_valid;
  job_t                            key_job;
  queue_t                          key_queue;
  logic                            key_ok;

  // store
  logic        [STORE_READERS-1:0] rd_req;
  logic        [STORE_READERS-1:0] rd_lo_only;
  job_t                            rd_job             [ STORE_READERS];
  logic        [STORE_READERS-1:0] rd_gnt;
  desc_half_t                      rd_lo;
  desc_half_t                      rd_hi;

  // cutter and offers
  logic                            set_valid;
  queue_t                          set_queue;
  pend_chunk_t                     set_chunk;
  logic                            params_valid;
  logic        [       QIDX_W-1:0] params_queue;
  job_params_t                     params;
  logic                            grant_valid;
  job_t                            grant_job;
  logic                            cut_valid;
  job_t                            cut_job;
  queue_t                          cut_queue;
  logic                            cut_stop;
  status_e                         cut_status;

  // destination and completions
  logic                            dst_err_valid;
  job_t                            dst_err_job;
  status_e                         dst_err_status;
  logic                            rel_valid;
  queue_t                          rel_queue;
  logic                            rel_two;
  job_t                            rel_job            [             2];
  job_touch_t                      touch              [       TOUCHES];

  // log
  logic        [   NUM_QUEUES-1:0] log_read_r;
  logic        [   NUM_QUEUES-1:0] log_write_r;
  logic        [   NUM_QUEUES-1:0] log_read_pick;
  logic        [   NUM_QUEUES-1:0] log_write_pick;
  logic        [       QIDX_W-1:0] log_read_index;
  logic        [       QIDX_W-1:0] log_write_index;
  logic                            log_read_any;
  logic                            log_write_any;
  logic                            log_valid_r;
  log_event_t                      log_r;

  assign error_set = desc_err | write_err;

  // discard settles a few cycles after it rises
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        settle_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!i_queue_discard[q]) begin
          settle_r[q] <= '0;
        end else if (settle_r[q] != SETTLE_W'(SETTLE_CYCLES)) begin
          settle_r[q] <= settle_r[q] + 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_settled
    assign discard_settled[q] = i_queue_discard[q] && (settle_r[q] == SETTLE_W'(SETTLE_CYCLES));
  end

  // fetch
  vb_desc_fetch #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_JOBS  (NUM_JOBS)
  ) u_fetch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_queue_enable    (i_queue_enable),
      .i_queue_sq_base   (i_queue_sq_base),
      .i_queue_sq_log2   (i_queue_sq_log2),
      .i_queue_sq_tail   (i_queue_sq_tail),
      .i_queue_tenant    (i_queue_tenant),
      .i_tenant_cap_jobs (i_tenant_cap_jobs),
      .i_engine_enable   (i_engine_enable),
      .i_queue_discard   (i_queue_discard),
      .i_queue_clear     (i_queue_clear),
      .i_error_set       (error_set),
      .i_head_valid      (head_valid),
      .i_head_queue      (head_queue),
      .i_head_count      (head_count),
      .o_sq_head         (o_sq_head),
      .o_queue_error     (queue_error),
      .o_restart         (restart),
      .o_has_work        (has_work),
      .i_jobs            (queue_jobs),
      .i_shared_free     (shared_free),
      .i_shared_used     (shared_used),
      .i_charge_valid    (charge_valid),
      .i_charge_queue    (charge_queue),
      .i_charge_bytes    (charge_bytes),
      .i_charge_class    (charge_class),
      .i_release_valid   (release_valid),
      .i_release_queue   (release_queue),
      .i_release_bytes   (release_bytes),
      .i_alloc_ready     (alloc_ready),
      .i_alloc_job       (alloc_job),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_queue     (alloc_queue),
      .o_alloc_tenant    (alloc_tenant),
      .i_queue_reads_ok  (queue_reads_ok),
      .i_tenant_reads_ok (tenant_reads_ok),
      .i_prio_tag_avail  (prio_tag_avail),
      .i_prio_tag        (prio_tag),
      .i_shared_tag_avail(shared_tag_avail),
      .i_shared_tag      (shared_tag),
      .o_claim_valid     (claim_valid),
      .o_claim_tag       (claim_tag),
      .o_claim_queue     (claim_queue),
      .o_claim_tenant    (claim_tenant),
      .o_req_valid       (desc_req_valid),
      .i_req_ready       (desc_req_ready),
      .o_req_tag         (desc_req_tag),
      .o_req_addr        (desc_req_addr),
      .o_req_count       (desc_req_count),
      .o_req_tenant      (desc_req_tenant),
      .o_req_jobs        (desc_req_jobs)
  );

  // control reads
  vb_desc_ctrl_rd #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_ctrl_rd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_prio_tag_avail  (prio_tag_avail),
      .o_prio_tag        (prio_tag),
      .o_shared_tag_avail(shared_tag_avail),
      .o_shared_tag      (shared_tag),
      .i_claim_valid     (claim_valid),
      .i_claim_tag       (claim_tag),
      .i_claim_queue     (claim_queue),
      .i_claim_tenant    (claim_tenant),
      .o_queue_reads_ok  (queue_reads_ok),
      .o_tenant_reads_ok (tenant_reads_ok),
      .i_desc_req_valid  (desc_req_valid),
      .o_desc_req_ready  (desc_req_ready),
      .i_desc_req_tag    (desc_req_tag),
      .i_desc_req_addr   (desc_req_addr),
      .i_desc_req_count  (desc_req_count),
      .i_desc_req_tenant (desc_req_tenant),
      .i_desc_req_jobs   (desc_req_jobs),
      .i_src_req_valid   (src_req_valid),
      .o_src_req_ready   (src_req_ready),
      .i_src_req         (src_req),
      .i_dst_req_valid   (dst_req_valid),
      .o_dst_req_ready   (dst_req_ready),
      .i_dst_req         (dst_req),
      .o_cr_req_valid    (o_cr_req_valid),
      .i_cr_req_ready    (i_cr_req_ready),
      .o_cr_req_tag      (o_cr_req_tag),
      .o_cr_req_addr     (o_cr_req_addr),
      .o_cr_req_beats    (o_cr_req_beats),
      .i_cr_rsp_valid    (i_cr_rsp_valid),
      .i_cr_rsp_tag      (i_cr_rsp_tag),
      .i_cr_rsp_data     (i_cr_rsp_data),
      .i_cr_rsp_last     (i_cr_rsp_last),
      .i_cr_rsp_resp     (i_cr_rsp_resp),
      .o_wr_valid        (wr_valid),
      .o_wr_half         (wr_half),
      .o_wr_job          (wr_job),
      .o_wr_data         (wr_data),
      .o_adm_valid       (adm_in_valid),
      .o_adm_job         (adm_in_job),
      .o_adm_queue       (adm_in_queue),
      .o_adm_tenant      (adm_in_tenant),
      .o_adm_fields      (adm_in_fields),
      .o_adm_read_status (adm_in_read_status),
      .o_sgl_valid       (sgl_valid),
      .o_sgl_dst         (sgl_dst),
      .o_sgl_queue       (sgl_queue),
      .o_sgl_lanes       (sgl_lanes),
      .o_sgl_pair        (sgl_pair),
      .o_sgl_status      (sgl_status),
      .o_head_valid      (head_valid),
      .o_head_queue      (head_queue),
      .o_head_count      (head_count),
      .o_desc_err        (desc_err),
      .o_queue_busy      (rd_queue_busy)
  );

  // descriptor store
  vb_desc_store #(
      .NUM_JOBS(NUM_JOBS)
  ) u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (wr_valid),
      .i_wr_half   (wr_half),
      .i_wr_job    (wr_job),
      .i_wr_data   (wr_data),
      .i_rd_req    (rd_req),
      .i_rd_lo_only(rd_lo_only),
      .i_rd_job    (rd_job),
      .o_rd_gnt    (rd_gnt),
      .o_rd_lo     (rd_lo),
      .o_rd_hi     (rd_hi)
  );

  assign rd_lo_only[READER_CUT]  = 1'b0;
  assign rd_lo_only[READER_DST]  = 1'b0;
  assign rd_lo_only[READER_CMPL] = 1'b1;

  // admission
  vb_desc_admit u_admit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (adm_in_valid),
      .i_job          (adm_in_job),
      .i_queue        (adm_in_queue),
      .i_tenant       (adm_in_tenant),
      .i_fields       (adm_in_fields),
      .i_read_status  (adm_in_read_status),
      .o_chk_valid    (chk_valid),
      .o_chk_job      (chk_job),
      .o_chk_queue    (chk_queue),
      .o_chk_status   (chk_status),
      .o_chk_slot     (chk_slot),
      .o_chk_need_key (chk_need_key),
      .o_adm_valid    (o_adm_valid),
      .o_adm_slot     (o_adm_slot),
      .o_adm_tenant   (o_adm_tenant),
      .i_adm_rsp_valid(i_adm_rsp_valid),
      .i_adm_rsp_ok   (i_adm_rsp_ok),
      .o_key_valid    (key_valid),
      .o_key_job      (key_job),
      .o_key_queue    (key_queue),
      .o_key_ok       (key_ok),
      .o_charge_valid (charge_valid),
      .o_charge_queue (charge_queue),
      .o_charge_bytes (charge_bytes),
      .o_charge_class (charge_class)
  );

  // job table
  vb_desc_jobs #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_JOBS  (NUM_JOBS)
  ) u_jobs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_queue_discard   (i_queue_discard),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_queue     (alloc_queue),
      .i_alloc_tenant    (alloc_tenant),
      .o_alloc_ready     (alloc_ready),
      .o_alloc_job       (alloc_job),
      .i_chk_valid       (chk_valid),
      .i_chk_job         (chk_job),
      .i_chk_status      (chk_status),
      .i_chk_slot        (chk_slot),
      .i_chk_need_key    (chk_need_key),
      .i_key_valid       (key_valid),
      .i_key_job         (key_job),
      .i_key_ok          (key_ok),
      .i_grant_valid     (grant_valid),
      .i_grant_job       (grant_job),
      .i_retire_valid    (i_retire_valid),
      .i_retire_job      (i_retire.job),
      .i_retire_queue    (i_retire.queue[QIDX_W-1:0]),
      .i_retire_status   (i_retire.status),
      .i_retire_last     (i_retire.last),
      .i_cut_valid       (cut_valid),
      .i_cut_job         (cut_job),
      .i_cut_queue       (cut_queue),
      .i_cut_stop        (cut_stop),
      .i_cut_status      (cut_status),
      .i_dst_err_valid   (dst_err_valid),
      .i_dst_err_job     (dst_err_job),
      .i_dst_err_status  (dst_err_status),
      .i_rel_valid       (rel_valid),
      .i_rel_queue       (rel_queue),
      .i_rel_two         (rel_two),
      .i_rel_job         (rel_job),
      .i_free_query_valid(i_free_query_valid),
      .i_free_query_slot (i_free_query_slot),
      .o_free_busy       (o_free_busy),
      .o_queue           (job_queue),
      .o_tenant          (job_tenant),
      .o_key_slot        (job_key_slot),
      .o_status          (job_status),
      .o_next            (job_next),
      .o_adm_done        (job_adm_done),
      .o_quiet           (job_quiet),
      .o_finished        (job_finished),
      .o_head            (queue_head),
      .o_src_ptr         (src_ptr),
      .o_src_valid       (src_valid),
      .o_jobs            (queue_jobs),
      .o_shared_free     (shared_free),
      .o_shared_used     (shared_used)
  );

  // cutter
  always_comb begin
    wake = '0;
    if (grant_valid) begin
      wake[i_grant.queue[QIDX_W-1:0]] = 1'b1;
    end
    if (chk_valid && !chk_need_key) begin
      wake[chk_queue[QIDX_W-1:0]] = 1'b1;
    end
    if (key_valid) begin
      wake[key_queue[QIDX_W-1:0]] = 1'b1;
    end
    if (alloc_valid && alloc_ready) begin
      wake[alloc_queue[QIDX_W-1:0]] = 1'b1;
    end
  end

  vb_desc_cut #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_JOBS  (NUM_JOBS)
  ) u_cut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_queue_discard  (i_queue_discard),
      .i_discard_settled(discard_settled),
      .i_restart        (restart),
      .i_wake           (wake),
      .i_dst_parked     (dst_parked),
      .i_write_wait     (i_write_wait),
      .i_src_ptr        (src_ptr),
      .i_src_valid      (src_valid),
      .i_adm_done       (job_adm_done),
      .i_status         (job_status),
      .i_key_slot       (job_key_slot),
      .i_tenant         (job_tenant),
      .o_rd_req         (rd_req[READER_CUT]),
      .o_rd_job         (rd_job[READER_CUT]),
      .i_rd_gnt         (rd_gnt[READER_CUT]),
      .i_rd_lo          (rd_lo),
      .i_rd_hi          (rd_hi),
      .i_sgl_valid      (sgl_valid && !sgl_dst),
      .i_sgl_queue      (sgl_queue),
      .i_sgl_lanes      (sgl_lanes),
      .i_sgl_pair       (sgl_pair),
      .i_sgl_status     (sgl_status),
      .o_sgl_req_valid  (src_req_valid),
      .i_sgl_req_ready  (src_req_ready),
      .o_sgl_req        (src_req),
      .o_sgl_busy       (src_sgl_busy),
      .i_pending        (pending),
      .o_set_valid      (set_valid),
      .o_set_queue      (set_queue),
      .o_set_chunk      (set_chunk),
      .o_params_valid   (params_valid),
      .o_params_queue   (params_queue),
      .o_params         (params),
      .o_cut_valid      (cut_valid),
      .o_cut_job        (cut_job),
      .o_cut_queue      (cut_queue),
      .o_cut_stop       (cut_stop),
      .o_cut_status     (cut_status),
      .o_release_valid  (release_valid),
      .o_release_queue  (release_queue),
      .o_release_bytes  (release_bytes)
  );

  vb_desc_offer #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_offer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_queue_discard  (i_queue_discard),
      .i_discard_settled(discard_settled),
      .i_restart        (restart),
      .i_set_valid      (set_valid),
      .i_set_queue      (set_queue),
      .i_set_chunk      (set_chunk),
      .i_params_valid   (params_valid),
      .i_params_queue   (params_queue),
      .i_params         (params),
      .o_offer          (o_offer),
      .o_pending        (pending),
      .i_grant          (i_grant),
      .o_grant_valid    (grant_valid),
      .o_grant_job      (grant_job),
      .o_chunk_valid    (o_chunk_valid),
      .o_chunk          (o_chunk),
      .o_chunk_params   (o_chunk_params)
  );

  // destination mapping
  vb_desc_dst #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_dst (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_restart        (restart),
      .i_rel_valid      (rel_valid),
      .i_rel_queue      (rel_queue),
      .i_rel_two        (rel_two),
      .i_rel_job        (rel_job),
      .i_dst_req_valid  (i_dst_req_valid),
      .o_dst_req_ready  (o_dst_req_ready),
      .i_dst_req        (i_dst_req),
      .o_dst_queue_ready(o_dst_queue_ready),
      .i_dst_queue_hold (i_dst_queue_hold),
      .o_dst_seg_valid  (o_dst_seg_valid),
      .i_dst_seg_ready  (i_dst_seg_ready),
      .o_dst_seg        (o_dst_seg),
      .o_rd_req         (rd_req[READER_DST]),
      .o_rd_job         (rd_job[READER_DST]),
      .i_rd_gnt         (rd_gnt[READER_DST]),
      .i_rd_lo          (rd_lo),
      .i_rd_hi          (rd_hi),
      .i_sgl_valid      (sgl_valid && sgl_dst),
      .i_sgl_queue      (sgl_queue),
      .i_sgl_lanes      (sgl_lanes),
      .i_sgl_pair       (sgl_pair),
      .i_sgl_status     (sgl_status),
      .o_sgl_req_valid  (dst_req_valid),
      .i_sgl_req_ready  (dst_req_ready),
      .o_sgl_req        (dst_req),
      .o_sgl_busy       (dst_sgl_busy),
      .o_parked         (dst_parked),
      .o_park_count     (o_dst_park_count),
      .o_err_valid      (dst_err_valid),
      .o_err_job        (dst_err_job),
      .o_err_status     (dst_err_status)
  );

  // completions
  assign touch[0]  = '{valid: i_retire_valid, job: i_retire.job, queue: i_retire.queue};
  assign touch[1]  = '{valid: cut_valid, job: cut_job, queue: cut_queue};
  assign touch[2]  = '{valid: chk_valid && !chk_need_key, job: chk_job, queue: chk_queue};
  assign touch[3]  = '{valid: key_valid, job: key_job, queue: key_queue};

  assign read_busy = rd_queue_busy | src_sgl_busy | dst_sgl_busy;
  assign express_start = o_chunk_valid && o_chunk.first && o_chunk.express;

  vb_desc_cmpl #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_JOBS  (NUM_JOBS),
      .TOUCHES   (TOUCHES)
  ) u_cmpl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_queue_cq_base  (i_queue_cq_base),
      .i_queue_sq_log2  (i_queue_sq_log2),
      .i_queue_cq_log2  (i_queue_cq_log2),
      .i_queue_cq_head  (i_queue_cq_head),
      .i_abort_req      (i_abort_req),
      .i_queue_discard  (i_queue_discard),
      .i_discard_settled(discard_settled),
      .i_restart        (restart),
      .i_queue_clear    (i_queue_clear),
      .i_queue_error    (queue_error),
      .i_read_busy      (read_busy),
      .i_head           (queue_head),
      .i_jobs           (queue_jobs),
      .i_quiet          (job_quiet),
      .i_finished       (job_finished),
      .i_status         (job_status),
      .i_next           (job_next),
      .i_touch          (touch),
      .i_express_valid  (express_start),
      .i_express_queue  (o_chunk.queue),
      .i_express_job    (o_chunk.job),
      .o_rd_req         (rd_req[READER_CMPL]),
      .o_rd_job         (rd_job[READER_CMPL]),
      .i_rd_gnt         (rd_gnt[READER_CMPL]),
      .i_rd_lo          (rd_lo),
      .o_rel_valid      (rel_valid),
      .o_rel_queue      (rel_queue),
      .o_rel_two        (rel_two),
      .o_rel_job        (rel_job),
      .o_cw_req_valid   (o_cw_req_valid),
      .i_cw_req_ready   (i_cw_req_ready),
      .o_cw_req_tag     (o_cw_req_tag),
      .o_cw_req_addr    (o_cw_req_addr),
      .o_cw_req_beats   (o_cw_req_beats),
      .o_cw_data_valid  (o_cw_data_valid),
      .i_cw_data_ready  (i_cw_data_ready),
      .o_cw_data        (o_cw_data),
      .o_cw_strb        (o_cw_strb),
      .o_cw_data_last   (o_cw_data_last),
      .i_cw_rsp_valid   (i_cw_rsp_valid),
      .i_cw_rsp_tag     (i_cw_rsp_tag),
      .i_cw_rsp_resp    (i_cw_rsp_resp),
      .o_cq_tail        (o_cq_tail),
      .o_cq_post_valid  (o_cq_post_valid),
      .o_cq_post_queue  (o_cq_post_queue),
      .o_cq_post_count  (o_cq_post_count),
      .o_abort_done     (o_abort_done),
      .o_write_err      (write_err),
      .o_write_busy     (write_busy)
  );

  // queue and tenant status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_idle_r  <= '1;
      tenant_busy_r <= '0;
    end else begin
      logic [NUM_TENANTS-1:0] busy;
      busy = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic active;
        active = (queue_jobs[q] != '0) || read_busy[q] || write_busy[q];
        queue_idle_r[q] <= !active;
        if (active) begin
          busy[i_queue_tenant[q]] = 1'b1;
        end
      end
      tenant_busy_r <= busy;
    end
  end

  assign o_queue_idle  = queue_idle_r;
  assign o_tenant_busy = tenant_busy_r;
  assign o_queue_error = queue_error;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_backlog
    assign o_backlog[q] = o_offer[q].valid
        || (!i_queue_discard[q] && (pending[q] || src_valid[q] || has_work[q]));
  end

  // log, one event per queue error
  always_comb begin
    log_read_pick   = log_read_r & ~(log_read_r - 1'b1);
    log_write_pick  = log_write_r & ~(log_write_r - 1'b1);
    log_read_index  = '0;
    log_write_index = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (log_read_pick[q]) begin
        log_read_index = QIDX_W'(q);
      end
      if (log_write_pick[q]) begin
        log_write_index = QIDX_W'(q);
      end
    end
  end

  assign log_read_any  = (log_read_r != '0);
  assign log_write_any = (log_write_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_read_r  <= '0;
      log_write_r <= '0;
      log_valid_r <= 1'b0;
    end else begin
      log_valid_r <= log_read_any || log_write_any;
      log_read_r <= (log_read_r & ~(log_read_any ? log_read_pick : '0)) | desc_err;
      log_write_r <= (log_write_r & ~((!log_read_any && log_write_any) ? log_write_pick : '0))
          | write_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_read_any) begin
      log_r.code   <= LOG_DESC_READ;
      log_r.queue  <= queue_t'(log_read_index);
      log_r.detail <= '0;
    end else if (log_write_any) begin
      log_r.code   <= LOG_CMPL_WRITE;
      log_r.queue  <= queue_t'(log_write_index);
      log_r.detail <= '0;
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log = log_r;

`ifndef SYNTHESIS
  a_grant_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant.valid |-> 32'(i_grant.queue) < NUM_QUEUES);
  a_retire_matches_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> job_queue[i_retire.job[$clog2(
      NUM_JOBS
  )-1:0]] == i_retire.queue);
  a_dst_request_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dst_req_valid |-> job_queue[i_dst_req.job[$clog2(
      NUM_JOBS
  )-1:0]] == i_dst_req.queue);
  a_pipes_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant.valid |-> 32'(i_grant.pipe) < NUM_PIPES);
`endif

endmodule
