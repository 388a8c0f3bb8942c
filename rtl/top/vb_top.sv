module vb_top
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_KEY_SLOTS = 1024,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned NUM_JOBS = 256,
    parameter int unsigned CACHE_ENTRIES = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // host axi4-lite slave
    input  logic                        i_host_awvalid,
    output logic                        o_host_awready,
    input  logic    [  LITE_ADDR_W-1:0] i_host_awaddr,
    input  logic    [              2:0] i_host_awprot,
    input  logic                        i_host_wvalid,
    output logic                        o_host_wready,
    input  logic    [  LITE_DATA_W-1:0] i_host_wdata,
    input  logic    [LITE_DATA_W/8-1:0] i_host_wstrb,
    output logic                        o_host_bvalid,
    input  logic                        i_host_bready,
    output logic    [              1:0] o_host_bresp,
    input  logic                        i_host_arvalid,
    output logic                        o_host_arready,
    input  logic    [  LITE_ADDR_W-1:0] i_host_araddr,
    input  logic    [              2:0] i_host_arprot,
    output logic                        o_host_rvalid,
    input  logic                        i_host_rready,
    output logic    [  LITE_DATA_W-1:0] o_host_rdata,
    output logic    [              1:0] o_host_rresp,
    // key-port axi4-lite slave
    input  logic                        i_key_awvalid,
    output logic                        o_key_awready,
    input  logic    [   KEY_ADDR_W-1:0] i_key_awaddr,
    input  logic    [              2:0] i_key_awprot,
    input  logic                        i_key_wvalid,
    output logic                        o_key_wready,
    input  logic    [  LITE_DATA_W-1:0] i_key_wdata,
    input  logic    [LITE_DATA_W/8-1:0] i_key_wstrb,
    output logic                        o_key_bvalid,
    input  logic                        i_key_bready,
    output logic    [              1:0] o_key_bresp,
    input  logic                        i_key_arvalid,
    output logic                        o_key_arready,
    input  logic    [   KEY_ADDR_W-1:0] i_key_araddr,
    input  logic    [              2:0] i_key_arprot,
    output logic                        o_key_rvalid,
    input  logic                        i_key_rready,
    output logic    [  LITE_DATA_W-1:0] o_key_rdata,
    output logic    [              1:0] o_key_rresp,
    // axi4 master
    output logic                        o_m_awvalid,
    input  logic                        i_m_awready,
    output logic    [     AXI_ID_W-1:0] o_m_awid,
    output addr_t                       o_m_awaddr,
    output logic    [    AXI_LEN_W-1:0] o_m_awlen,
    output logic    [              2:0] o_m_awsize,
    output logic    [              1:0] o_m_awburst,
    output logic    [              3:0] o_m_awcache,
    output logic    [              2:0] o_m_awprot,
    output logic                        o_m_wvalid,
    input  logic                        i_m_wready,
    output beat_t                       o_m_wdata,
    output strb_t                       o_m_wstrb,
    output logic                        o_m_wlast,
    input  logic                        i_m_bvalid,
    output logic                        o_m_bready,
    input  logic    [     AXI_ID_W-1:0] i_m_bid,
    input  logic    [              1:0] i_m_bresp,
    output logic                        o_m_arvalid,
    input  logic                        i_m_arready,
    output logic    [     AXI_ID_W-1:0] o_m_arid,
    output addr_t                       o_m_araddr,
    output logic    [    AXI_LEN_W-1:0] o_m_arlen,
    output logic    [              2:0] o_m_arsize,
    output logic    [              1:0] o_m_arburst,
    output logic    [              3:0] o_m_arcache,
    output logic    [              2:0] o_m_arprot,
    input  logic                        i_m_rvalid,
    output logic                        o_m_rready,
    input  logic    [     AXI_ID_W-1:0] i_m_rid,
    input  beat_t                       i_m_rdata,
    input  logic    [              1:0] i_m_rresp,
    input  logic                        i_m_rlast,
    // inline sectors in
    input  logic                        i_in_tvalid,
    output logic                        o_in_tready,
    input  beat_t                       i_in_tdata,
    input  logic                        i_in_tlast,
    input  logic    [INLINE_USER_W-1:0] i_in_tuser,
    // inline sectors out
    output logic                        o_out_tvalid,
    input  logic                        i_out_tready,
    output beat_t                       o_out_tdata,
    output logic                        o_out_tlast,
    output status_e                     o_out_tuser,
    // interrupts
    output logic    [   NUM_QUEUES-1:0] o_irq,
    output logic                        o_err_irq
);

  // register block signals
  queue_cfg_t                                       queue_cfg             [ NUM_QUEUES];
  tenant_t                                          queue_tenant          [ NUM_QUEUES];
  tenant_cfg_t                                      tenant_cfg            [NUM_TENANTS];
  logic                                             engine_enable;
  logic        [   NUM_QUEUES-1:0]                  abort_req;
  logic        [  NUM_TENANTS-1:0]                  treset_start;
  logic        [     WEIGHT_W-1:0]                  inline_weight;
  tenant_t                                          inline_tenant;
  logic        [   CAP_JOBS_W-1:0]                  inline_cap_jobs;
  logic                                             inline_idle;

  // configuration fields
  logic        [   NUM_QUEUES-1:0]                  queue_enable;
  ring_base_t  [   NUM_QUEUES-1:0]                  queue_sq_base;
  ring_base_t  [   NUM_QUEUES-1:0]                  queue_cq_base;
  ring_log2_t  [   NUM_QUEUES-1:0]                  queue_sq_log2;
  ring_log2_t  [   NUM_QUEUES-1:0]                  queue_cq_log2;
  ring_idx_t   [   NUM_QUEUES-1:0]                  queue_sq_tail;
  ring_idx_t   [   NUM_QUEUES-1:0]                  queue_cq_head;
  tenant_t     [   NUM_QUEUES-1:0]                  desc_queue_tenant;
  logic        [  NUM_TENANTS-1:0][ CAP_PIPE_W-1:0] tenant_cap_pipe_slots;
  logic        [  NUM_TENANTS-1:0][ CAP_JOBS_W-1:0] tenant_cap_jobs;
  logic        [  NUM_TENANTS-1:0][CAP_CACHE_W-1:0] tenant_cap_cache;

  // error and reset controller signals
  logic        [   NUM_QUEUES-1:0]                  queue_discard;
  logic        [  NUM_TENANTS-1:0]                  treset_active;
  logic        [  NUM_TENANTS-1:0]                  treset_done;
  logic        [   NUM_QUEUES-1:0]                  queue_clear;
  logic        [  NUM_TENANTS-1:0]                  tenant_clear;
  logic                                             log_valid;
  log_event_t                                       log_event;
  logic        [   NUM_QUEUES-1:0]                  log_drop_queues;

  // busy vectors
  logic        [  NUM_TENANTS-1:0]                  busy_desc;
  logic        [  NUM_TENANTS-1:0]                  busy_sched;
  logic        [  NUM_TENANTS-1:0]                  busy_keycache;
  logic        [  NUM_TENANTS-1:0]                  busy_dma;
  logic        [  NUM_TENANTS-1:0]                  busy_mode             [  NUM_PIPES];
  logic        [  NUM_TENANTS-1:0]                  busy_inline;

  // descriptor engine signals
  ring_idx_t                                        sq_head               [ NUM_QUEUES];
  ring_idx_t                                        cq_tail               [ NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0]                  queue_idle;
  logic        [   NUM_QUEUES-1:0]                  queue_error;
  logic        [   NUM_QUEUES-1:0]                  abort_done;
  logic                                             cq_post_valid;
  queue_t                                           cq_post_queue;
  logic        [              4:0]                  cq_post_count;
  offer_t                                           offer                 [ NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0]                  backlog;
  logic                                             chunk_valid;
  chunk_t                                           chunk;
  job_params_t                                      chunk_params;
  logic                                             desc_log_valid;
  log_event_t                                       desc_log;

  // admission and free interlock
  logic                                             adm_valid;
  key_slot_t                                        adm_slot;
  tenant_t                                          adm_tenant;
  logic                                             adm_rsp_valid;
  logic                                             adm_rsp_ok;
  logic                                             free_query_valid;
  key_slot_t                                        free_query_slot;
  logic                                             free_busy_desc;
  logic                                             free_busy_cache;
  logic                                             free_busy_inline;
  logic                                             inval_valid;
  key_slot_t                                        inval_slot;
  logic                                             inval_done;
  logic                                             key_log_valid;
  log_event_t                                       key_log;

  // scheduler signals
  grant_t                                           grant;
  logic        [    NUM_PIPES-1:0]                  alloc;
  logic        [    NUM_PIPES-1:0]                  alloc_has_tag;
  logic                                             pin_req_valid;
  key_slot_t                                        pin_req_slot;
  tenant_t                                          pin_req_tenant;
  logic                                             pin_ack;
  entry_t                                           pin_entry;
  logic                                             pin_commit;

  // round-key cache signals
  logic        [    NUM_PIPES-1:0]                  unpin_valid;
  entry_t                                           unpin_entry           [  NUM_PIPES];
  logic        [CACHE_ENTRIES-1:0]                  entry_ready;
  logic        [CACHE_ENTRIES-1:0]                  entry_refused;
  entry_t                                           rk_entry              [  NUM_PIPES] [ROUNDS];
  logic                                             rk_decrypt            [  NUM_PIPES] [ROUNDS];
  word_t                                            rk                    [  NUM_PIPES] [ROUNDS];
  entry_t                                           h_rd_entry            [  NUM_PIPES];
  block_t                                           h_subkey              [  NUM_PIPES];
  logic                                             key_rd_valid;
  logic                                             key_rd_ready;
  key_slot_t                                        key_rd_slot;
  tenant_t                                          key_rd_tenant;
  logic                                             key_rd_data_valid;
  logic        [        KEY_W-1:0]                  key_rd_data;
  logic                                             key_rd_error;

  // tweak key reads
  logic        [    NUM_PIPES-1:0]                  tk_rd_valid;
  logic        [    NUM_PIPES-1:0]                  tk_rd_ready;
  key_slot_t                                        tk_rd_slot            [  NUM_PIPES];
  tenant_t                                          tk_rd_tenant          [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  tk_rd_data_valid;
  block_t                                           tk_rd_data            [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  tk_rd_error;
  tk_count_t                                        tk_pending            [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  tk_answer;

  // data mover signals
  logic        [    NUM_PIPES-1:0]                  tag_avail;
  read_tag_t                                        tag_id                [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  land_avail;
  land_t                                            land_id               [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  tag_avail_keep;
  logic        [    NUM_PIPES-1:0]                  tag_avail_pop;
  logic        [    NUM_PIPES-1:0]                  land_avail_keep;
  logic        [    NUM_PIPES-1:0]                  land_avail_pop;
  logic        [    NUM_PIPES-1:0]                  land_valid;
  land_t                                            land_slot             [  NUM_PIPES];
  status_e                                          land_status           [  NUM_PIPES];
  logic                                             tag_free_valid;
  tenant_t                                          tag_free_tenant;
  logic        [    NUM_PIPES-1:0]                  land_rd_valid;
  land_t                                            land_rd_slot          [  NUM_PIPES];
  logic        [              7:0]                  land_rd_offset        [  NUM_PIPES];
  block_t                                           land_rd_data          [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  land_free_valid;
  land_t                                            land_free_slot        [  NUM_PIPES];
  tenant_t                                          land_free_tenant      [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  out_avail;
  logic        [    NUM_PIPES-1:0]                  out_unreserved;
  logic        [    NUM_PIPES-1:0]                  out_spare;
  tenant_t                                          out_claim_tenant      [  NUM_PIPES];
  logic        [  NUM_TENANTS-1:0]                  out_many              [  NUM_PIPES];
  logic        [  NUM_TENANTS-1:0]                  tenant_wait;
  logic        [  NUM_TENANTS-1:0]                  tenant_slow;
  out_t                                             out_slot              [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  out_claim;
  logic        [    NUM_PIPES-1:0]                  out_wr_valid;
  out_t                                             out_wr_slot           [  NUM_PIPES];
  logic        [  OUT_BLOCK_W-1:0]                  out_wr_block          [  NUM_PIPES];
  block_t                                           out_wr_data           [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  out_done_valid;
  out_done_t                                        out_done              [  NUM_PIPES];
  logic                                             dst_req_valid;
  logic                                             dst_req_ready;
  dst_req_t                                         dst_req;
  logic        [   NUM_QUEUES-1:0]                  dst_queue_ready;
  logic        [        QUEUE_W:0]                  dst_park_count;
  logic        [   NUM_QUEUES-1:0]                  dst_queue_hold;
  logic        [   NUM_QUEUES-1:0]                  write_wait;
  logic                                             dst_seg_valid;
  logic                                             dst_seg_ready;
  dst_seg_t                                         dst_seg;
  logic                                             retire_valid;
  retire_t                                          retire;
  logic                                             dma_log_valid;
  log_event_t                                       dma_log;

  // control transfers
  logic                                             cr_req_valid;
  logic                                             cr_req_ready;
  ctrl_tag_t                                        cr_req_tag;
  addr_t                                            cr_req_addr;
  logic        [              3:0]                  cr_req_beats;
  logic                                             cr_rsp_valid;
  ctrl_tag_t                                        cr_rsp_tag;
  beat_t                                            cr_rsp_data;
  logic                                             cr_rsp_last;
  axi_resp_e                                        cr_rsp_resp;
  logic                                             cw_req_valid;
  logic                                             cw_req_ready;
  ctrl_tag_t                                        cw_req_tag;
  addr_t                                            cw_req_addr;
  logic        [              3:0]                  cw_req_beats;
  logic                                             cw_data_valid;
  logic                                             cw_data_ready;
  beat_t                                            cw_data;
  strb_t                                            cw_strb;
  logic                                             cw_data_last;
  logic                                             cw_rsp_valid;
  ctrl_tag_t                                        cw_rsp_tag;
  axi_resp_e                                        cw_rsp_resp;

  // inline port signals
  logic                                             inline_adm_valid;
  key_slot_t                                        inline_adm_slot;
  tenant_t                                          inline_adm_tenant;
  logic                                             inline_adm_rsp_valid;
  logic                                             inline_adm_rsp_ok;
  logic                                             inline_offer_valid;
  key_slot_t                                        inline_offer_slot;
  tenant_t                                          inline_offer_tenant;
  logic                                             inline_grant;
  logic                                             inline_retire_valid;
  tenant_t                                          inline_retire_tenant;
  logic                                             inline_chunk_valid;
  chunk_t                                           inline_chunk;
  job_params_t                                      inline_chunk_params;
  out_t                                             inline_chunk_out;
  logic                                             inline_discard;
  logic                                             inline_land_valid;
  land_t                                            inline_land_slot;
  logic                                             inline_rd_mine;
  logic                                             inline_rd_data_mine;
  block_t                                           inline_rd_data;

  // pipe-side views, pipe 0 shared with the inline port
  logic        [    NUM_PIPES-1:0]                  mode_chunk_valid;
  chunk_t                                           mode_chunk            [  NUM_PIPES];
  job_params_t                                      mode_chunk_params     [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  mode_chunk_inline;
  out_t                                             mode_chunk_out        [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  mode_land_valid;
  land_t                                            mode_land_slot        [  NUM_PIPES];
  status_e                                          mode_land_status      [  NUM_PIPES];
  block_t                                           mode_land_rd_data     [  NUM_PIPES];
  logic        [    NUM_PIPES-1:0]                  dma_land_rd_valid;
  logic        [    NUM_PIPES-1:0]                  out_wr_inline;
  logic        [    NUM_PIPES-1:0]                  out_done_inline;
  logic        [    NUM_PIPES-1:0]                  dma_out_wr_valid;
  logic        [    NUM_PIPES-1:0]                  dma_out_done_valid;

  // pipeline signals
  slot_t                                            pipe_in_slot          [  NUM_PIPES];
  block_t                                           pipe_in_block         [  NUM_PIPES];
  block_t                                           pipe_in_side          [  NUM_PIPES];
  slot_t                                            pipe_out_slot         [  NUM_PIPES];
  block_t                                           pipe_out_block        [  NUM_PIPES];
  block_t                                           pipe_out_side         [  NUM_PIPES];

  vb_csr #(
      .NUM_QUEUES   (NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES),
      .NUM_JOBS     (NUM_JOBS),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_host_awvalid   (i_host_awvalid),
      .o_host_awready   (o_host_awready),
      .i_host_awaddr    (i_host_awaddr),
      .i_host_awprot    (i_host_awprot),
      .i_host_wvalid    (i_host_wvalid),
      .o_host_wready    (o_host_wready),
      .i_host_wdata     (i_host_wdata),
      .i_host_wstrb     (i_host_wstrb),
      .o_host_bvalid    (o_host_bvalid),
      .i_host_bready    (i_host_bready),
      .o_host_bresp     (o_host_bresp),
      .i_host_arvalid   (i_host_arvalid),
      .o_host_arready   (o_host_arready),
      .i_host_araddr    (i_host_araddr),
      .i_host_arprot    (i_host_arprot),
      .o_host_rvalid    (o_host_rvalid),
      .i_host_rready    (i_host_rready),
      .o_host_rdata     (o_host_rdata),
      .o_host_rresp     (o_host_rresp),
      .o_queue_cfg      (queue_cfg),
      .o_tenant_cfg     (tenant_cfg),
      .o_engine_enable  (engine_enable),
      .o_abort_req      (abort_req),
      .o_treset_start   (treset_start),
      .o_inline_weight  (inline_weight),
      .o_inline_tenant  (inline_tenant),
      .i_sq_head        (sq_head),
      .i_cq_tail        (cq_tail),
      .i_queue_idle     (queue_idle),
      .i_inline_idle    (inline_idle),
      .i_queue_error    (queue_error),
      .i_abort_done     (abort_done),
      .i_cq_post_valid  (cq_post_valid),
      .i_cq_post_queue  (cq_post_queue),
      .i_cq_post_count  (cq_post_count),
      .i_treset_active  (treset_active),
      .i_treset_done    (treset_done),
      .i_queue_clear    (queue_clear),
      .i_log_valid      (log_valid),
      .i_log            (log_event),
      .i_log_drop_queues(log_drop_queues),
      .o_irq            (o_irq),
      .o_err_irq        (o_err_irq)
  );

  // configuration fields, each to the units that read it
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_tenant
    assign queue_tenant[q] = queue_cfg[q].tenant;
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_ring
    assign queue_enable[q]      = queue_cfg[q].enable;
    assign queue_sq_base[q]     = queue_cfg[q].sq_base[ADDR_W-1:RING_ALIGN_W];
    assign queue_cq_base[q]     = queue_cfg[q].cq_base[ADDR_W-1:RING_ALIGN_W];
    assign queue_sq_log2[q]     = queue_cfg[q].sq_log2;
    assign queue_cq_log2[q]     = queue_cfg[q].cq_log2;
    assign queue_sq_tail[q]     = queue_cfg[q].sq_tail;
    assign queue_cq_head[q]     = queue_cfg[q].cq_head;
    assign desc_queue_tenant[q] = queue_cfg[q].tenant;
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_caps
    assign tenant_cap_pipe_slots[t] = tenant_cfg[t].cap_pipe_slots;
    assign tenant_cap_jobs[t]       = tenant_cfg[t].cap_jobs;
    assign tenant_cap_cache[t]      = tenant_cfg[t].cap_cache;
  end

  assign inline_cap_jobs = tenant_cap_jobs[inline_tenant];

  vb_err #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PIPES (NUM_PIPES)
  ) u_err (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_queue_tenant   (queue_tenant),
      .i_abort_req      (abort_req),
      .i_treset_start   (treset_start),
      .i_busy_desc      (busy_desc),
      .i_busy_sched     (busy_sched),
      .i_busy_keycache  (busy_keycache),
      .i_busy_dma       (busy_dma),
      .i_busy_inline    (busy_inline),
      .i_busy_mode      (busy_mode),
      .o_queue_discard  (queue_discard),
      .o_treset_active  (treset_active),
      .o_treset_done    (treset_done),
      .o_queue_clear    (queue_clear),
      .o_tenant_clear   (tenant_clear),
      .i_desc_log_valid (desc_log_valid),
      .i_desc_log       (desc_log),
      .i_dma_log_valid  (dma_log_valid),
      .i_dma_log        (dma_log),
      .i_key_log_valid  (key_log_valid),
      .i_key_log        (key_log),
      .o_log_valid      (log_valid),
      .o_log            (log_event),
      .o_log_drop_queues(log_drop_queues)
  );


  vb_desc #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PIPES (NUM_PIPES),
      .NUM_JOBS  (NUM_JOBS)
  ) u_desc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_queue_enable    (queue_enable),
      .i_queue_sq_base   (queue_sq_base),
      .i_queue_cq_base   (queue_cq_base),
      .i_queue_sq_log2   (queue_sq_log2),
      .i_queue_cq_log2   (queue_cq_log2),
      .i_queue_sq_tail   (queue_sq_tail),
      .i_queue_cq_head   (queue_cq_head),
      .i_queue_tenant    (desc_queue_tenant),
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
      .o_tenant_busy     (busy_desc),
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
      .o_free_busy       (free_busy_desc),
      .i_dst_req_valid   (dst_req_valid),
      .o_dst_req_ready   (dst_req_ready),
      .i_dst_req         (dst_req),
      .o_dst_queue_ready (dst_queue_ready),
      .o_dst_park_count  (dst_park_count),
      .i_dst_queue_hold  (dst_queue_hold),
      .i_write_wait      (write_wait),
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
      .o_log_valid       (desc_log_valid),
      .o_log             (desc_log)
  );

  // scheduler configuration fields
  tenant_t [ NUM_QUEUES-1:0]                  sched_queue_tenant;
  logic    [ NUM_QUEUES-1:0][   WEIGHT_W-1:0] sched_queue_weight;
  logic    [NUM_TENANTS-1:0][   WEIGHT_W-1:0] sched_tenant_weight;
  logic    [NUM_TENANTS-1:0][ CAP_TAGS_W-1:0] sched_cap_read_tags;
  logic    [NUM_TENANTS-1:0][BUF_BYTES_W-1:0] sched_cap_buf_bytes;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sched_queue
    assign sched_queue_tenant[q] = queue_cfg[q].tenant;
    assign sched_queue_weight[q] = queue_cfg[q].weight;
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_sched_tenant
    assign sched_tenant_weight[t] = tenant_cfg[t].weight;
    assign sched_cap_read_tags[t] = tenant_cfg[t].cap_read_tags;
  end

  // A tenant with slow payload writes is held to LATE_BUF_BYTES of landing
  // and output slots whatever its cap, because the chunks of slow tenants
  // would otherwise fill the output slots while they wait for write IDs. The
  // cap is registered, since it feeds the scheduler's cap compare, and a
  // change of it starts the scheduler's cap settle like a register write.
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_sched_buf_cap
    logic late_cap;

    assign late_cap = tenant_slow[t] && ((tenant_cfg[t].cap_buf_bytes == '0) ||
        (32'(tenant_cfg[t].cap_buf_bytes) > LATE_BUF_BYTES));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sched_cap_buf_bytes[t] <= '0;
      end else begin
        sched_cap_buf_bytes[t] <= late_cap ? BUF_BYTES_W'(LATE_BUF_BYTES) :
            tenant_cfg[t].cap_buf_bytes;
      end
    end
  end

  vb_sched #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PIPES (NUM_PIPES)
  ) u_sched (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_queue_tenant        (sched_queue_tenant),
      .i_queue_weight        (sched_queue_weight),
      .i_tenant_weight       (sched_tenant_weight),
      .i_tenant_cap_read_tags(sched_cap_read_tags),
      .i_tenant_cap_buf_bytes(sched_cap_buf_bytes),
      .i_queue_discard       (queue_discard),
      .i_tenant_clear        (tenant_clear),
      .i_offer               (offer),
      .i_backlog             (backlog),
      .o_grant               (grant),
      .i_tag_avail           (tag_avail),
      .i_tag_id              (tag_id),
      .i_land_avail          (land_avail),
      .i_land_id             (land_id),
      .i_tag_avail_keep      (tag_avail_keep),
      .i_tag_avail_pop       (tag_avail_pop),
      .i_land_avail_keep     (land_avail_keep),
      .i_land_avail_pop      (land_avail_pop),
      .o_alloc               (alloc),
      .o_alloc_has_tag       (alloc_has_tag),
      .o_pin_req_valid       (pin_req_valid),
      .o_pin_req_slot        (pin_req_slot),
      .o_pin_req_tenant      (pin_req_tenant),
      .i_pin_ack             (pin_ack),
      .i_pin_entry           (pin_entry),
      .o_pin_commit          (pin_commit),
      .i_tag_free_valid      (tag_free_valid),
      .i_tag_free_tenant     (tag_free_tenant),
      .i_land_free_valid     (land_free_valid),
      .i_land_free_tenant    (land_free_tenant),
      .i_retire_valid        (retire_valid),
      .i_retire_queue        (retire.queue),
      .i_retire_tenant       (retire.tenant),
      .i_inline_tenant       (inline_tenant),
      .i_inline_weight       (inline_weight),
      .i_inline_offer_valid  (inline_offer_valid),
      .i_inline_offer_slot   (inline_offer_slot),
      .i_inline_offer_tenant (inline_offer_tenant),
      .o_inline_grant        (inline_grant),
      .i_inline_retire_valid (inline_retire_valid),
      .i_inline_retire_tenant(inline_retire_tenant),
      .o_tenant_busy         (busy_sched)
  );

  vb_keystore #(
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES)
  ) u_keystore (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_key_awvalid         (i_key_awvalid),
      .o_key_awready         (o_key_awready),
      .i_key_awaddr          (i_key_awaddr),
      .i_key_awprot          (i_key_awprot),
      .i_key_wvalid          (i_key_wvalid),
      .o_key_wready          (o_key_wready),
      .i_key_wdata           (i_key_wdata),
      .i_key_wstrb           (i_key_wstrb),
      .o_key_bvalid          (o_key_bvalid),
      .i_key_bready          (i_key_bready),
      .o_key_bresp           (o_key_bresp),
      .i_key_arvalid         (i_key_arvalid),
      .o_key_arready         (o_key_arready),
      .i_key_araddr          (i_key_araddr),
      .i_key_arprot          (i_key_arprot),
      .o_key_rvalid          (o_key_rvalid),
      .i_key_rready          (i_key_rready),
      .o_key_rdata           (o_key_rdata),
      .o_key_rresp           (o_key_rresp),
      .i_adm_valid           (adm_valid),
      .i_adm_slot            (adm_slot),
      .i_adm_tenant          (adm_tenant),
      .o_adm_rsp_valid       (adm_rsp_valid),
      .o_adm_rsp_ok          (adm_rsp_ok),
      .i_inline_adm_valid    (inline_adm_valid),
      .i_inline_adm_slot     (inline_adm_slot),
      .i_inline_adm_tenant   (inline_adm_tenant),
      .o_inline_adm_rsp_valid(inline_adm_rsp_valid),
      .o_inline_adm_rsp_ok   (inline_adm_rsp_ok),
      .i_key_rd_valid        (key_rd_valid),
      .o_key_rd_ready        (key_rd_ready),
      .i_key_rd_slot         (key_rd_slot),
      .i_key_rd_tenant       (key_rd_tenant),
      .o_key_rd_data_valid   (key_rd_data_valid),
      .o_key_rd_data         (key_rd_data),
      .o_key_rd_error        (key_rd_error),
      .i_tk_rd_valid         (tk_rd_valid),
      .o_tk_rd_ready         (tk_rd_ready),
      .i_tk_rd_slot          (tk_rd_slot),
      .i_tk_rd_tenant        (tk_rd_tenant),
      .o_tk_rd_data_valid    (tk_rd_data_valid),
      .o_tk_rd_data          (tk_rd_data),
      .o_tk_rd_error         (tk_rd_error),
      .i_tk_pending          (tk_pending),
      .i_tk_answer           (tk_answer),
      .o_free_query_valid    (free_query_valid),
      .o_free_query_slot     (free_query_slot),
      .i_free_busy_desc      (free_busy_desc),
      .i_free_busy_cache     (free_busy_cache),
      .i_free_busy_inline    (free_busy_inline),
      .o_inval_valid         (inval_valid),
      .o_inval_slot          (inval_slot),
      .i_inval_done          (inval_done),
      .o_log_valid           (key_log_valid),
      .o_log                 (key_log)
  );

  vb_keycache #(
      .NUM_PIPES    (NUM_PIPES),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_keycache (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tenant_cap_cache (tenant_cap_cache),
      .i_pin_req_valid    (pin_req_valid),
      .i_pin_req_slot     (pin_req_slot),
      .i_pin_req_tenant   (pin_req_tenant),
      .o_pin_ack          (pin_ack),
      .o_pin_entry        (pin_entry),
      .i_pin_commit       (pin_commit),
      .i_unpin_valid      (unpin_valid),
      .i_unpin_entry      (unpin_entry),
      .o_entry_ready      (entry_ready),
      .o_entry_refused    (entry_refused),
      .o_tenant_busy      (busy_keycache),
      .i_rk_entry         (rk_entry),
      .i_rk_decrypt       (rk_decrypt),
      .o_rk               (rk),
      .i_h_rd_entry       (h_rd_entry),
      .o_h                (h_subkey),
      .o_key_rd_valid     (key_rd_valid),
      .i_key_rd_ready     (key_rd_ready),
      .o_key_rd_slot      (key_rd_slot),
      .o_key_rd_tenant    (key_rd_tenant),
      .i_key_rd_data_valid(key_rd_data_valid),
      .i_key_rd_data      (key_rd_data),
      .i_key_rd_error     (key_rd_error),
      .i_inval_valid      (inval_valid),
      .i_inval_slot       (inval_slot),
      .o_inval_done       (inval_done),
      .i_free_query_valid (free_query_valid),
      .i_free_query_slot  (free_query_slot),
      .o_free_busy        (free_busy_cache)
  );

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    // Slots 48 and above of pipe 0 are the inline port's. Its chunks never meet
    // a chunk of the descriptor engine, because each follows a grant of its own.
    if (p == 0) begin : g_inline_mux
      assign mode_chunk_valid[p] = chunk_valid || inline_chunk_valid;
      assign mode_chunk[p] = inline_chunk_valid ? inline_chunk : chunk;
      assign mode_chunk_params[p] = inline_chunk_valid ? inline_chunk_params : chunk_params;
      assign mode_chunk_inline[p] = inline_chunk_valid;
      assign mode_chunk_out[p] = inline_chunk_out;
      assign mode_land_valid[p] = land_valid[p] || inline_land_valid;
      assign mode_land_slot[p] = land_valid[p] ? land_slot[p] : inline_land_slot;
      assign mode_land_status[p] = land_valid[p] ? land_status[p] : ST_OK;
      assign mode_land_rd_data[p] = inline_rd_data_mine ? inline_rd_data : land_rd_data[p];
      assign dma_land_rd_valid[p] = land_rd_valid[p] && !inline_rd_mine;
      assign out_wr_inline[p] = out_wr_valid[p] && (32'(out_wr_slot[p]) >= OUT_SLOTS);
      assign out_done_inline[p] = out_done_valid[p] && (32'(out_done[p].slot) >= OUT_SLOTS);
    end else begin : g_host_only
      assign mode_chunk_valid[p] = chunk_valid;
      assign mode_chunk[p] = chunk;
      assign mode_chunk_params[p] = chunk_params;
      assign mode_chunk_inline[p] = 1'b0;
      assign mode_chunk_out[p] = '0;
      assign mode_land_valid[p] = land_valid[p];
      assign mode_land_slot[p] = land_slot[p];
      assign mode_land_status[p] = land_status[p];
      assign mode_land_rd_data[p] = land_rd_data[p];
      assign dma_land_rd_valid[p] = land_rd_valid[p];
      assign out_wr_inline[p] = 1'b0;
      assign out_done_inline[p] = 1'b0;
    end

    assign dma_out_wr_valid[p]   = out_wr_valid[p] && !out_wr_inline[p];
    assign dma_out_done_valid[p] = out_done_valid[p] && !out_done_inline[p];

    vb_mode #(
        .NUM_QUEUES   (NUM_QUEUES),
        .PIPE_INDEX   (p),
        .CACHE_ENTRIES(CACHE_ENTRIES),
        .INLINE       (p == 0 ? 1 : 0)
    ) u_mode (
        .i_clk                  (i_clk),
        .i_rst_n                (i_rst_n),
        .i_tenant_cap_pipe_slots(tenant_cap_pipe_slots),
        .i_queue_discard        (queue_discard),
        .i_inline_discard       (inline_discard),
        .o_tenant_busy          (busy_mode[p]),
        .i_chunk_valid          (mode_chunk_valid[p]),
        .i_chunk                (mode_chunk[p]),
        .i_chunk_params         (mode_chunk_params[p]),
        .i_chunk_inline         (mode_chunk_inline[p]),
        .i_chunk_out            (mode_chunk_out[p]),
        .i_land_valid           (mode_land_valid[p]),
        .i_land_slot            (mode_land_slot[p]),
        .i_land_status          (mode_land_status[p]),
        .o_land_rd_valid        (land_rd_valid[p]),
        .o_land_rd_slot         (land_rd_slot[p]),
        .o_land_rd_offset       (land_rd_offset[p]),
        .i_land_rd_data         (mode_land_rd_data[p]),
        .o_land_free_valid      (land_free_valid[p]),
        .o_land_free_slot       (land_free_slot[p]),
        .o_land_free_tenant     (land_free_tenant[p]),
        .i_out_avail            (out_avail[p]),
        .i_out_unreserved       (out_unreserved[p]),
        .i_tenant_write_wait    (tenant_wait),
        .i_out_spare            (out_spare[p]),
        .i_tenant_out_many      (out_many[p]),
        .o_out_claim_tenant     (out_claim_tenant[p]),
        .i_out_slot             (out_slot[p]),
        .o_out_claim            (out_claim[p]),
        .o_out_wr_valid         (out_wr_valid[p]),
        .o_out_wr_slot          (out_wr_slot[p]),
        .o_out_wr_block         (out_wr_block[p]),
        .o_out_wr_data          (out_wr_data[p]),
        .o_out_done_valid       (out_done_valid[p]),
        .o_out_done             (out_done[p]),
        .i_entry_ready          (entry_ready),
        .i_entry_refused        (entry_refused),
        .o_unpin_valid          (unpin_valid[p]),
        .o_unpin_entry          (unpin_entry[p]),
        .o_h_rd_entry           (h_rd_entry[p]),
        .i_h                    (h_subkey[p]),
        .o_pipe_slot            (pipe_in_slot[p]),
        .o_pipe_block           (pipe_in_block[p]),
        .o_pipe_side            (pipe_in_side[p]),
        .i_pipe_slot            (pipe_out_slot[p]),
        .i_pipe_block           (pipe_out_block[p]),
        .i_pipe_side            (pipe_out_side[p]),
        .o_tk_rd_valid          (tk_rd_valid[p]),
        .i_tk_rd_ready          (tk_rd_ready[p]),
        .o_tk_rd_slot           (tk_rd_slot[p]),
        .o_tk_rd_tenant         (tk_rd_tenant[p]),
        .i_tk_rd_data_valid     (tk_rd_data_valid[p]),
        .i_tk_rd_data           (tk_rd_data[p]),
        .i_tk_rd_error          (tk_rd_error[p]),
        .o_tk_pending           (tk_pending[p]),
        .o_tk_answer            (tk_answer[p])
    );

    vb_sm4_pipe u_pipe (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_slot      (pipe_in_slot[p]),
        .i_block     (pipe_in_block[p]),
        .i_side      (pipe_in_side[p]),
        .o_slot      (pipe_out_slot[p]),
        .o_block     (pipe_out_block[p]),
        .o_side      (pipe_out_side[p]),
        .o_rk_entry  (rk_entry[p]),
        .o_rk_decrypt(rk_decrypt[p]),
        .i_rk        (rk[p])
    );

  end

  vb_dma #(
      .NUM_QUEUES(NUM_QUEUES),
      .NUM_PIPES (NUM_PIPES)
  ) u_dma (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_m_awvalid      (o_m_awvalid),
      .i_m_awready      (i_m_awready),
      .o_m_awid         (o_m_awid),
      .o_m_awaddr       (o_m_awaddr),
      .o_m_awlen        (o_m_awlen),
      .o_m_awsize       (o_m_awsize),
      .o_m_awburst      (o_m_awburst),
      .o_m_awcache      (o_m_awcache),
      .o_m_awprot       (o_m_awprot),
      .o_m_wvalid       (o_m_wvalid),
      .i_m_wready       (i_m_wready),
      .o_m_wdata        (o_m_wdata),
      .o_m_wstrb        (o_m_wstrb),
      .o_m_wlast        (o_m_wlast),
      .i_m_bvalid       (i_m_bvalid),
      .o_m_bready       (o_m_bready),
      .i_m_bid          (i_m_bid),
      .i_m_bresp        (i_m_bresp),
      .o_m_arvalid      (o_m_arvalid),
      .i_m_arready      (i_m_arready),
      .o_m_arid         (o_m_arid),
      .o_m_araddr       (o_m_araddr),
      .o_m_arlen        (o_m_arlen),
      .o_m_arsize       (o_m_arsize),
      .o_m_arburst      (o_m_arburst),
      .o_m_arcache      (o_m_arcache),
      .o_m_arprot       (o_m_arprot),
      .i_m_rvalid       (i_m_rvalid),
      .o_m_rready       (o_m_rready),
      .i_m_rid          (i_m_rid),
      .i_m_rdata        (i_m_rdata),
      .i_m_rresp        (i_m_rresp),
      .i_m_rlast        (i_m_rlast),
      .o_tag_avail      (tag_avail),
      .o_tag_id         (tag_id),
      .o_land_avail     (land_avail),
      .o_land_id        (land_id),
      .o_tag_avail_keep (tag_avail_keep),
      .o_tag_avail_pop  (tag_avail_pop),
      .o_land_avail_keep(land_avail_keep),
      .o_land_avail_pop (land_avail_pop),
      .i_alloc          (alloc),
      .i_alloc_has_tag  (alloc_has_tag),
      .i_chunk_valid    (chunk_valid),
      .i_chunk          (chunk),
      .o_land_valid     (land_valid),
      .o_land_slot      (land_slot),
      .o_land_status    (land_status),
      .o_tag_free_valid (tag_free_valid),
      .o_tag_free_tenant(tag_free_tenant),
      .i_land_rd_valid  (dma_land_rd_valid),
      .i_land_rd_slot   (land_rd_slot),
      .i_land_rd_offset (land_rd_offset),
      .o_land_rd_data   (land_rd_data),
      .i_land_free_valid(land_free_valid),
      .i_land_free_slot (land_free_slot),
      .o_out_avail      (out_avail),
      .o_out_unreserved (out_unreserved),
      .o_out_spare      (out_spare),
      .o_out_many       (out_many),
      .o_out_slot       (out_slot),
      .i_out_claim      (out_claim),
      .i_claim_tenant   (out_claim_tenant),
      .i_out_wr_valid   (dma_out_wr_valid),
      .i_out_wr_slot    (out_wr_slot),
      .i_out_wr_block   (out_wr_block),
      .i_out_wr_data    (out_wr_data),
      .i_out_done_valid (dma_out_done_valid),
      .i_out_done       (out_done),
      .i_treset_active  (treset_active),
      .o_dst_req_valid  (dst_req_valid),
      .i_dst_req_ready  (dst_req_ready),
      .o_dst_req        (dst_req),
      .i_dst_queue_ready(dst_queue_ready),
      .i_dst_park_count (dst_park_count),
      .o_dst_queue_hold (dst_queue_hold),
      .o_write_wait     (write_wait),
      .o_tenant_wait    (tenant_wait),
      .o_tenant_slow    (tenant_slow),
      .i_dst_seg_valid  (dst_seg_valid),
      .o_dst_seg_ready  (dst_seg_ready),
      .i_dst_seg        (dst_seg),
      .o_retire_valid   (retire_valid),
      .o_retire         (retire),
      .i_cr_req_valid   (cr_req_valid),
      .o_cr_req_ready   (cr_req_ready),
      .i_cr_req_tag     (cr_req_tag),
      .i_cr_req_addr    (cr_req_addr),
      .i_cr_req_beats   (cr_req_beats),
      .o_cr_rsp_valid   (cr_rsp_valid),
      .o_cr_rsp_tag     (cr_rsp_tag),
      .o_cr_rsp_data    (cr_rsp_data),
      .o_cr_rsp_last    (cr_rsp_last),
      .o_cr_rsp_resp    (cr_rsp_resp),
      .i_cw_req_valid   (cw_req_valid),
      .o_cw_req_ready   (cw_req_ready),
      .i_cw_req_tag     (cw_req_tag),
      .i_cw_req_addr    (cw_req_addr),
      .i_cw_req_beats   (cw_req_beats),
      .i_cw_data_valid  (cw_data_valid),
      .o_cw_data_ready  (cw_data_ready),
      .i_cw_data        (cw_data),
      .i_cw_strb        (cw_strb),
      .i_cw_data_last   (cw_data_last),
      .o_cw_rsp_valid   (cw_rsp_valid),
      .o_cw_rsp_tag     (cw_rsp_tag),
      .o_cw_rsp_resp    (cw_rsp_resp),
      .o_tenant_busy    (busy_dma),
      .o_log_valid      (dma_log_valid),
      .o_log            (dma_log)
  );

  vb_inline u_inline (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_engine_enable    (engine_enable),
      .i_inline_tenant    (inline_tenant),
      .i_inline_cap_jobs  (inline_cap_jobs),
      .i_treset_active    (treset_active),
      .o_tenant_busy      (busy_inline),
      .o_idle             (inline_idle),
      .i_in_tvalid        (i_in_tvalid),
      .o_in_tready        (o_in_tready),
      .i_in_tdata         (i_in_tdata),
      .i_in_tlast         (i_in_tlast),
      .i_in_tuser         (i_in_tuser),
      .o_out_tvalid       (o_out_tvalid),
      .i_out_tready       (i_out_tready),
      .o_out_tdata        (o_out_tdata),
      .o_out_tlast        (o_out_tlast),
      .o_out_tuser        (o_out_tuser),
      .o_adm_valid        (inline_adm_valid),
      .o_adm_slot         (inline_adm_slot),
      .o_adm_tenant       (inline_adm_tenant),
      .i_adm_rsp_valid    (inline_adm_rsp_valid),
      .i_adm_rsp_ok       (inline_adm_rsp_ok),
      .i_free_query_valid (free_query_valid),
      .i_free_query_slot  (free_query_slot),
      .o_free_busy        (free_busy_inline),
      .o_offer_valid      (inline_offer_valid),
      .o_offer_slot       (inline_offer_slot),
      .o_offer_tenant     (inline_offer_tenant),
      .i_grant_valid      (inline_grant),
      .i_grant_land       (grant.land),
      .i_grant_entry      (grant.entry),
      .o_retire_valid     (inline_retire_valid),
      .o_retire_tenant    (inline_retire_tenant),
      .o_chunk_valid      (inline_chunk_valid),
      .o_chunk            (inline_chunk),
      .o_chunk_params     (inline_chunk_params),
      .o_chunk_out        (inline_chunk_out),
      .o_discard          (inline_discard),
      .i_dma_land_valid   (land_valid[0]),
      .o_land_valid       (inline_land_valid),
      .o_land_slot        (inline_land_slot),
      .i_land_rd_valid    (land_rd_valid[0]),
      .i_land_rd_slot     (land_rd_slot[0]),
      .i_land_rd_offset   (land_rd_offset[0]),
      .o_land_rd_mine     (inline_rd_mine),
      .o_land_rd_data_mine(inline_rd_data_mine),
      .o_land_rd_data     (inline_rd_data),
      .i_land_free_valid  (land_free_valid[0]),
      .i_land_free_slot   (land_free_slot[0]),
      .i_out_wr_valid     (out_wr_inline[0]),
      .i_out_wr_slot      (out_wr_slot[0]),
      .i_out_wr_block     (out_wr_block[0]),
      .i_out_wr_data      (out_wr_data[0]),
      .i_out_done_valid   (out_done_inline[0]),
      .i_out_done         (out_done[0])
  );

`ifndef SYNTHESIS
  a_inline_chunk_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(chunk_valid && inline_chunk_valid));
  a_inline_land_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(land_valid[0] && inline_land_valid));
`endif

`ifndef SYNTHESIS
  // The free interlock and the settle step keep every key read of the engine
  // inside the owner check, so no read is refused through the ports.
  a_fill_not_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(key_rd_data_valid && key_rd_error));
  a_tweak_not_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tk_rd_data_valid & tk_rd_error) == '0);
`endif

`ifndef SYNTHESIS
  // vb_desc takes the ring bases without the low bits that vb_csr holds at zero
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_base_check
    a_ring_base_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_cfg[q].sq_base[RING_ALIGN_W-1:0] == '0
        && queue_cfg[q].cq_base[RING_ALIGN_W-1:0] == '0);
  end
`endif

endmodule
