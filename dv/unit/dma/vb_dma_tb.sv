module vb_dma_tb;
  import vb_pkg::*;
  import vb_dma_tb_pkg::*;

  parameter int unsigned NUM_PIPES = 2;

  localparam int unsigned TAGS_PER_PIPE = DATA_READ_TAGS / NUM_PIPES;

  // clock, reset, dut
  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #1 clk = !clk;

  logic                         m_awvalid;
  logic                         m_awready;
  logic       [   AXI_ID_W-1:0] m_awid;
  addr_t                        m_awaddr;
  logic       [  AXI_LEN_W-1:0] m_awlen;
  logic       [            2:0] m_awsize;
  logic       [            1:0] m_awburst;
  logic       [            3:0] m_awcache;
  logic       [            2:0] m_awprot;
  logic                         m_wvalid;
  logic                         m_wready;
  beat_t                        m_wdata;
  strb_t                        m_wstrb;
  logic                         m_wlast;
  logic                         m_bvalid;
  logic                         m_bready;
  logic       [   AXI_ID_W-1:0] m_bid;
  logic       [            1:0] m_bresp;
  logic                         m_arvalid;
  logic                         m_arready;
  logic       [   AXI_ID_W-1:0] m_arid;
  addr_t                        m_araddr;
  logic       [  AXI_LEN_W-1:0] m_arlen;
  logic       [            2:0] m_arsize;
  logic       [            1:0] m_arburst;
  logic       [            3:0] m_arcache;
  logic       [            2:0] m_arprot;
  logic                         m_rvalid;
  logic                         m_rready;
  logic       [   AXI_ID_W-1:0] m_rid;
  beat_t                        m_rdata;
  logic       [            1:0] m_rresp;
  logic                         m_rlast;
  logic       [  NUM_PIPES-1:0] tag_avail;
  logic       [  NUM_PIPES-1:0] tag_avail_keep;
  logic       [  NUM_PIPES-1:0] tag_avail_pop;
  logic       [  NUM_PIPES-1:0] land_avail_keep;
  logic       [  NUM_PIPES-1:0] land_avail_pop;
  read_tag_t                    tag_id          [NUM_PIPES];
  logic       [  NUM_PIPES-1:0] land_avail;
  land_t                        land_id         [NUM_PIPES];
  logic       [  NUM_PIPES-1:0] alloc;
  logic       [  NUM_PIPES-1:0] alloc_has_tag;
  logic                         chunk_valid;
  chunk_t                       chunk;
  logic       [  NUM_PIPES-1:0] land_valid;
  land_t                        land_slot       [NUM_PIPES];
  status_e                      land_status     [NUM_PIPES];
  logic                         tag_free_valid;
  tenant_t                      tag_free_tenant;
  logic       [  NUM_PIPES-1:0] land_rd_valid;
  land_t                        land_rd_slot    [NUM_PIPES];
  logic       [            7:0] land_rd_offset  [NUM_PIPES];
  block_t                       land_rd_data    [NUM_PIPES];
  logic       [  NUM_PIPES-1:0] land_free_valid;
  land_t                        land_free_slot  [NUM_PIPES];
  logic       [  NUM_PIPES-1:0] out_avail;
  out_t                         out_slot        [NUM_PIPES];
  logic       [  NUM_PIPES-1:0] out_claim;
  logic       [  NUM_PIPES-1:0] out_wr_valid;
  out_t                         out_wr_slot     [NUM_PIPES];
  logic       [OUT_BLOCK_W-1:0] out_wr_block    [NUM_PIPES];
  block_t                       out_wr_data     [NUM_PIPES];
  logic       [  NUM_PIPES-1:0] out_done_valid;
  out_done_t                    out_done        [NUM_PIPES];
  logic                         dst_req_valid;
  logic                         dst_req_ready;
  dst_req_t                     dst_req;
  logic       [ MAX_QUEUES-1:0] dst_queue_ready;
  logic       [ MAX_QUEUES-1:0] dst_queue_hold;
  logic       [ MAX_QUEUES-1:0] write_wait;
  logic                         dst_seg_valid;
  logic                         dst_seg_ready;
  dst_seg_t                     dst_seg;
  logic                         retire_valid;
  retire_t                      retire;
  logic                         cr_req_valid;
  logic                         cr_req_ready;
  ctrl_tag_t                    cr_req_tag;
  addr_t                        cr_req_addr;
  logic       [            3:0] cr_req_beats;
  logic                         cr_rsp_valid;
  ctrl_tag_t                    cr_rsp_tag;
  beat_t                        cr_rsp_data;
  logic                         cr_rsp_last;
  axi_resp_e                    cr_rsp_resp;
  logic                         cw_req_valid;
  logic                         cw_req_ready;
  ctrl_tag_t                    cw_req_tag;
  addr_t                        cw_req_addr;
  logic       [            3:0] cw_req_beats;
  logic                         cw_data_valid;
  logic                         cw_data_ready;
  beat_t                        cw_data;
  strb_t                        cw_strb;
  logic                         cw_data_last;
  logic                         cw_rsp_valid;
  ctrl_tag_t                    cw_rsp_tag;
  axi_resp_e                    cw_rsp_resp;
  logic       [NUM_TENANTS-1:0] tenant_busy;
  logic       [NUM_TENANTS-1:0] treset_active;
  logic                         log_valid;
  log_event_t                   log_event;

  vb_dma #(
      .NUM_PIPES(NUM_PIPES)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_m_awvalid      (m_awvalid),
      .i_m_awready      (m_awready),
      .o_m_awid         (m_awid),
      .o_m_awaddr       (m_awaddr),
      .o_m_awlen        (m_awlen),
      .o_m_awsize       (m_awsize),
      .o_m_awburst      (m_awburst),
      .o_m_awcache      (m_awcache),
      .o_m_awprot       (m_awprot),
      .o_m_wvalid       (m_wvalid),
      .i_m_wready       (m_wready),
      .o_m_wdata        (m_wdata),
      .o_m_wstrb        (m_wstrb),
      .o_m_wlast        (m_wlast),
      .i_m_bvalid       (m_bvalid),
      .o_m_bready       (m_bready),
      .i_m_bid          (m_bid),
      .i_m_bresp        (m_bresp),
      .o_m_arvalid      (m_arvalid),
      .i_m_arready      (m_arready),
      .o_m_arid         (m_arid),
      .o_m_araddr       (m_araddr),
      .o_m_arlen        (m_arlen),
      .o_m_arsize       (m_arsize),
      .o_m_arburst      (m_arburst),
      .o_m_arcache      (m_arcache),
      .o_m_arprot       (m_arprot),
      .i_m_rvalid       (m_rvalid),
      .o_m_rready       (m_rready),
      .i_m_rid          (m_rid),
      .i_m_rdata        (m_rdata),
      .i_m_rresp        (m_rresp),
      .i_m_rlast        (m_rlast),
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
      .i_land_rd_valid  (land_rd_valid),
      .i_land_rd_slot   (land_rd_slot),
      .i_land_rd_offset (land_rd_offset),
      .o_land_rd_data   (land_rd_data),
      .i_land_free_valid(land_free_valid),
      .i_land_free_slot (land_free_slot),
      .o_out_avail      (out_avail),
      .o_out_slot       (out_slot),
      .i_out_claim      (out_claim),
      .i_out_wr_valid   (out_wr_valid),
      .i_out_wr_slot    (out_wr_slot),
      .i_out_wr_block   (out_wr_block),
      .i_out_wr_data    (out_wr_data),
      .i_out_done_valid (out_done_valid),
      .i_out_done       (out_done),
      .i_treset_active  (treset_active),
      .o_dst_req_valid  (dst_req_valid),
      .i_dst_req_ready  (dst_req_ready),
      .o_dst_req        (dst_req),
      .i_dst_queue_ready(dst_queue_ready),
      .i_dst_park_count ('0),
      .o_dst_queue_hold (dst_queue_hold),
      .o_write_wait     (write_wait),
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
      .o_tenant_busy    (tenant_busy),
      .o_log_valid      (log_valid),
      .o_log            (log_event)
  );

  vb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(m_awvalid),
      .o_awready(m_awready),
      .i_awid   (m_awid),
      .i_awaddr (m_awaddr),
      .i_awlen  (m_awlen),
      .i_awsize (m_awsize),
      .i_awburst(m_awburst),
      .i_awcache(m_awcache),
      .i_awprot (m_awprot),
      .i_wvalid (m_wvalid),
      .o_wready (m_wready),
      .i_wdata  (m_wdata),
      .i_wstrb  (m_wstrb),
      .i_wlast  (m_wlast),
      .o_bvalid (m_bvalid),
      .i_bready (m_bready),
      .o_bid    (m_bid),
      .o_bresp  (m_bresp),
      .i_arvalid(m_arvalid),
      .o_arready(m_arready),
      .i_arid   (m_arid),
      .i_araddr (m_araddr),
      .i_arlen  (m_arlen),
      .i_arsize (m_arsize),
      .i_arburst(m_arburst),
      .i_arcache(m_arcache),
      .i_arprot (m_arprot),
      .o_rvalid (m_rvalid),
      .i_rready (m_rready),
      .o_rid    (m_rid),
      .o_rdata  (m_rdata),
      .o_rresp  (m_rresp),
      .o_rlast  (m_rlast)
  );

  // models of the units around the data mover, stepped once per cycle
  logic step;
  logic read_idle;
  logic write_idle;
  logic ctrl_idle;

  vb_dma_tb_read #(
      .NUM_PIPES(NUM_PIPES)
  ) u_read (
      .i_step           (step),
      .i_rst_n          (rst_n),
      .o_idle           (read_idle),
      .i_tag_avail      (tag_avail),
      .i_tag_id         (tag_id),
      .i_land_avail     (land_avail),
      .i_land_id        (land_id),
      .o_alloc          (alloc),
      .o_alloc_has_tag  (alloc_has_tag),
      .o_chunk_valid    (chunk_valid),
      .o_chunk          (chunk),
      .i_land_valid     (land_valid),
      .i_land_slot      (land_slot),
      .i_land_status    (land_status),
      .i_tag_free_valid (tag_free_valid),
      .i_tag_free_tenant(tag_free_tenant),
      .o_land_rd_valid  (land_rd_valid),
      .o_land_rd_slot   (land_rd_slot),
      .o_land_rd_offset (land_rd_offset),
      .i_land_rd_data   (land_rd_data),
      .o_land_free_valid(land_free_valid),
      .o_land_free_slot (land_free_slot),
      .i_arvalid        (m_arvalid),
      .i_arready        (m_arready),
      .i_arid           (m_arid),
      .i_araddr         (m_araddr),
      .i_arlen          (m_arlen),
      .i_rvalid         (m_rvalid),
      .i_rready         (m_rready),
      .i_rid            (m_rid),
      .i_rlast          (m_rlast)
  );

  vb_dma_tb_write #(
      .NUM_PIPES(NUM_PIPES)
  ) u_write (
      .i_step           (step),
      .i_rst_n          (rst_n),
      .o_idle           (write_idle),
      .i_out_avail      (out_avail),
      .i_out_slot       (out_slot),
      .o_out_claim      (out_claim),
      .o_out_wr_valid   (out_wr_valid),
      .o_out_wr_slot    (out_wr_slot),
      .o_out_wr_block   (out_wr_block),
      .o_out_wr_data    (out_wr_data),
      .o_out_done_valid (out_done_valid),
      .o_out_done       (out_done),
      .i_dst_req_valid  (dst_req_valid),
      .o_dst_req_ready  (dst_req_ready),
      .i_dst_req        (dst_req),
      .o_dst_queue_ready(dst_queue_ready),
      .i_dst_queue_hold (dst_queue_hold),
      .i_write_wait     (write_wait),
      .o_dst_seg_valid  (dst_seg_valid),
      .i_dst_seg_ready  (dst_seg_ready),
      .o_dst_seg        (dst_seg),
      .i_retire_valid   (retire_valid),
      .i_retire         (retire),
      .i_tenant_busy    (tenant_busy),
      .i_awvalid        (m_awvalid),
      .i_awready        (m_awready),
      .i_awid           (m_awid),
      .i_awaddr         (m_awaddr),
      .i_awlen          (m_awlen),
      .i_wvalid         (m_wvalid),
      .i_wready         (m_wready),
      .i_wdata          (m_wdata),
      .i_wstrb          (m_wstrb),
      .i_wlast          (m_wlast),
      .i_bvalid         (m_bvalid),
      .i_bready         (m_bready),
      .i_bid            (m_bid),
      .i_bresp          (m_bresp)
  );

  vb_dma_tb_ctrl u_ctrl (
      .i_step         (step),
      .i_rst_n        (rst_n),
      .o_idle         (ctrl_idle),
      .o_cr_req_valid (cr_req_valid),
      .i_cr_req_ready (cr_req_ready),
      .o_cr_req_tag   (cr_req_tag),
      .o_cr_req_addr  (cr_req_addr),
      .o_cr_req_beats (cr_req_beats),
      .i_cr_rsp_valid (cr_rsp_valid),
      .i_cr_rsp_tag   (cr_rsp_tag),
      .i_cr_rsp_data  (cr_rsp_data),
      .i_cr_rsp_last  (cr_rsp_last),
      .i_cr_rsp_resp  (cr_rsp_resp),
      .o_cw_req_valid (cw_req_valid),
      .i_cw_req_ready (cw_req_ready),
      .o_cw_req_tag   (cw_req_tag),
      .o_cw_req_addr  (cw_req_addr),
      .o_cw_req_beats (cw_req_beats),
      .o_cw_data_valid(cw_data_valid),
      .i_cw_data_ready(cw_data_ready),
      .o_cw_data      (cw_data),
      .o_cw_strb      (cw_strb),
      .o_cw_data_last (cw_data_last),
      .i_cw_rsp_valid (cw_rsp_valid),
      .i_cw_rsp_tag   (cw_rsp_tag),
      .i_cw_rsp_resp  (cw_rsp_resp),
      .i_arvalid      (m_arvalid),
      .i_arready      (m_arready),
      .i_arid         (m_arid),
      .i_araddr       (m_araddr),
      .i_arlen        (m_arlen),
      .i_awvalid      (m_awvalid),
      .i_awready      (m_awready),
      .i_awid         (m_awid),
      .i_awaddr       (m_awaddr),
      .i_awlen        (m_awlen)
  );

  // free list occupancy, read through the hierarchy
  int unsigned tag_free_count[NUM_PIPES];
  int unsigned land_free_count[NUM_PIPES];
  int unsigned out_free_count[NUM_PIPES];
  int unsigned write_tag_free_count;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_probe
    assign tag_free_count[p]  = 32'(dut.g_pipe[p].tag_free_count);
    assign land_free_count[p] = 32'(dut.g_pipe[p].land_free_count);
    assign out_free_count[p]  = 32'(dut.g_pipe[p].out_free_count);
  end

  assign write_tag_free_count = 32'(dut.u_wr_ctrl.tag_free_count);

  u64_t        rng;
  bit          running;
  bit          reset_test;
  bit          reset_done;
  longint      reset_at;
  longint      max_cycles;
  int unsigned reset_hold;

  function automatic int unsigned pick(input int unsigned bound);
    return (bound == 0) ? 0 : next_random(rng) % bound;
  endfunction

  // settings per test
  function automatic void configure();
    chunk_target = 0;
    record_target = 0;
    ctrl_read_target = 0;
    ctrl_write_target = 0;
    stray_target = 0;
    grant_pct = 60;
    treset_active = '0;
    zero_chunk_pct = 8;
    chunk_limit = 64;
    land_rd_pct = 85;
    land_free_pct = 70;
    record_open_max = 3;
    out_wr_pct = 85;
    dst_req_ready_pct = 70;
    dst_seg_valid_pct = 75;
    dst_park_pct = 0;
    dst_interleave = 1'b0;
    slow_small_segments = 1'b0;
    cw_data_pct = 80;
    read_errors = 1'b0;
    write_errors = 1'b0;
    seg_errors = 1'b0;
    record_errors = 1'b0;
    full_reads = 1'b1;
    aligned_only = 1'b0;
    measure_reads = 1'b0;
    measure_writes = 1'b0;
    reset_test = 1'b0;
    max_cycles = 400000;
    latency_min = 1;
    latency_max = 267;
    latency_beyond_pct = 10;
    latency_fixed = 0;
    arready_pct = 70;
    awready_pct = 70;
    wready_pct = 75;
    rgap_pct = 10;
    bgap_pct = 10;
    case (test_name)
      "smoke": begin
        chunk_target = 40;
        record_target = 40;
        ctrl_read_target = 8;
        ctrl_write_target = 8;
        latency_max = 30;
        latency_beyond_pct = 0;
        arready_pct = 100;
        awready_pct = 100;
        wready_pct = 100;
        rgap_pct = 0;
        bgap_pct = 0;
      end
      "read": begin
        chunk_target = 3000;
        read_errors  = 1'b1;
        stray_target = 40;
      end
      "write": begin
        record_target = 3000;
        write_errors  = 1'b1;
        seg_errors    = 1'b1;
        record_errors = 1'b1;
        stray_target  = 40;
      end
      "ctrl": begin
        ctrl_read_target = 600;
        ctrl_write_target = 600;
        read_errors = 1'b1;
        write_errors = 1'b1;
        stray_target = 20;
      end
      "park": begin
        record_target = 3000;
        record_open_max = 4;
        dst_park_pct = 20;
        dst_interleave = 1'b1;
        write_errors = 1'b1;
        seg_errors = 1'b1;
        record_errors = 1'b1;
      end
      "mixed", "reset": begin
        chunk_target = 2500;
        record_target = 2500;
        ctrl_read_target = 300;
        ctrl_write_target = 300;
        read_errors = 1'b1;
        write_errors = 1'b1;
        seg_errors = 1'b1;
        record_errors = 1'b1;
        stray_target = 40;
        dst_park_pct = 5;
        dst_interleave = 1'b1;
        reset_test = test_name == "reset";
      end
      "bw_read": begin
        chunk_target = 3000;
        grant_pct = 100;
        zero_chunk_pct = 0;
        chunk_limit = 16;
        land_rd_pct = 100;
        land_free_pct = 100;
        full_reads = 1'b0;
        aligned_only = 1'b1;
        measure_reads = 1'b1;
        latency_fixed = 267;
        arready_pct = 100;
        awready_pct = 100;
        wready_pct = 100;
        rgap_pct = 0;
        bgap_pct = 0;
      end
      "slowb": begin
        record_target = 1500;
        record_open_max = 4;
        out_wr_pct = 100;
        dst_req_ready_pct = 100;
        dst_seg_valid_pct = 100;
        aligned_only = 1'b1;
        latency_fixed = 100;
        slow_first_b = 4000;
        two_queues = 1'b1;
        arready_pct = 100;
        awready_pct = 100;
        wready_pct = 100;
        rgap_pct = 0;
        bgap_pct = 0;
      end
      "slowt", "slowseg": begin
        record_target = 2000;
        record_open_max = 4;
        out_wr_pct = 100;
        dst_req_ready_pct = 100;
        dst_seg_valid_pct = 100;
        aligned_only = 1'b1;
        latency_fixed = 100;
        slow_tenant_b = 3000;
        slow_tenant_pct = 15;
        slow_small_segments = test_name == "slowseg";
        dst_interleave = test_name == "slowseg";
        arready_pct = 100;
        awready_pct = 100;
        wready_pct = 100;
        rgap_pct = 0;
        bgap_pct = 0;
      end
      // Three slow tenants over small segments beside a fast tenant, and two
      // slow tenants that start together, both before any is stalled.
      // +fast_alone gives every job to the fast tenant.
      "reserve3", "reserve2": begin
        record_target = 600;
        record_open_max = 4;
        out_wr_pct = 100;
        dst_req_ready_pct = 100;
        dst_seg_valid_pct = 100;
        aligned_only = 1'b1;
        latency_fixed = 30;
        slow_tenant_b = 2665;
        slow_tenants = (test_name == "reserve3") ? 3 : 2;
        slow_tenant_pct = $test$plusargs("fast_alone") ? 0 : 75;
        reserve_mix = 1'b1;
        slow_small_segments = 1'b1;
        dst_interleave = 1'b1;
        arready_pct = 100;
        awready_pct = 100;
        wready_pct = 100;
        rgap_pct = 0;
        bgap_pct = 0;
      end
      "bw_write", "bw_write_short": begin
        record_target = 2000;
        record_open_max = 4;
        out_wr_pct = 100;
        dst_req_ready_pct = 100;
        dst_seg_valid_pct = 100;
        aligned_only = 1'b1;
        measure_writes = 1'b1;
        latency_fixed = (test_name == "bw_write") ? 267 : 20;
        arready_pct = 100;
        awready_pct = 100;
        wready_pct = 100;
        rgap_pct = 0;
        bgap_pct = 0;
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
  endfunction

  // every model, the memory and the log expectations start again
  function automatic void restart();
    memory_clear();
    strays_clear();
    results_clear();
  endfunction

  function automatic void apply_reset();
    $display("reset at cycle %0d", cycle);
    rst_n = 1'b0;
    reset_hold = 4 + pick(8);
    restart();
    chunk_target = chunk_target / 2;
    record_target = record_target / 2;
    ctrl_read_target = ctrl_read_target / 2;
    ctrl_write_target = ctrl_write_target / 2;
    stray_target = stray_target / 2;
    reset_done = 1'b1;
  endfunction

  // each unexpected response is logged once with its ID
  function automatic void observe_log();
    int unsigned id;
    if (!log_valid) begin
      return;
    end
    id = 32'(log_event.detail);
    if (log_event.code == LOG_UNEXPECTED_R && stray_r_expected.exists(id)) begin
      stray_r_expected[id]--;
      if (stray_r_expected[id] == 0) begin
        stray_r_expected.delete(id);
      end
      if (id < DATA_READ_TAGS) begin
        read_tag_reserved[id] = 1'b0;
      end else if (id >= 64 && id < 64 + CTRL_READ_TAGS) begin
        ctrl_read_reserved[id-64] = 1'b0;
      end
      strays_logged++;
      checks++;
    end else if (log_event.code == LOG_UNEXPECTED_B && stray_b_expected.exists(id)) begin
      stray_b_expected[id]--;
      if (stray_b_expected[id] == 0) begin
        stray_b_expected.delete(id);
      end
      if (id >= 64 && id < 64 + CTRL_WRITE_TAGS) begin
        ctrl_write_reserved[id-64] = 1'b0;
      end
      strays_logged++;
      checks++;
    end else begin
      fail($sformatf("log event %s with detail %0d", log_event.code.name(), id));
    end
  endfunction

  // IDs outside the data and control ranges never appear
  function automatic void check_ids();
    if (m_arvalid && !(m_arid < 7'(DATA_READ_TAGS) || (m_arid >= 7'd64 &&
                                                       m_arid < 7'd64 + 7'(CTRL_READ_TAGS)))) begin
      fail($sformatf("read with ID %0d", m_arid));
    end
    if (m_awvalid && !(m_awid < 7'(DATA_WRITE_TAGS) || (m_awid >= 7'd64 &&
                                                        m_awid < 7'd64 + 7'(CTRL_WRITE_TAGS)))) begin
      fail($sformatf("write with ID %0d", m_awid));
    end
  endfunction

  function automatic void check_quiet_in_reset();
    check(
        !(m_awvalid || m_wvalid || m_arvalid || m_rready || m_bready || tag_avail != '0 ||
            land_avail != '0 || out_avail != '0 || land_valid != '0 || tag_free_valid ||
            dst_req_valid || dst_seg_ready || retire_valid || cr_req_ready || cr_rsp_valid ||
            cw_req_ready || cw_data_ready || cw_rsp_valid || log_valid || tenant_busy != '0),
        "an output is active in reset");
  endfunction

  function automatic void check_lists_full(input string when);
    for (int p = 0; p < NUM_PIPES; p++) begin
      check(tag_free_count[p] == TAGS_PER_PIPE, $sformatf(
            "%s: pipe %0d has %0d free read tags", when, p, tag_free_count[p]));
      check(land_free_count[p] == LAND_SLOTS, $sformatf(
            "%s: pipe %0d has %0d free landing slots", when, p, land_free_count[p]));
      check(out_free_count[p] == OUT_SLOTS, $sformatf(
            "%s: pipe %0d has %0d free output slots", when, p, out_free_count[p]));
    end
    check(write_tag_free_count == DATA_WRITE_TAGS, $sformatf(
          "%s: %0d free write tags", when, write_tag_free_count));
  endfunction

  // every expected byte written once with its value, and nothing else
  function automatic void check_memory();
    longint compared;
    compared = 0;
    foreach (expected_data[addr]) begin
      compared++;
      if (!mem_writes.exists(addr)) begin
        fail($sformatf("byte %h never written", addr));
      end else if (mem_data[addr] != expected_data[addr]) begin
        fail($sformatf("byte %h is %h, expected %h", addr, mem_data[addr], expected_data[addr]));
      end
    end
    foreach (mem_writes[addr]) begin
      if (!expected_data.exists(addr)) begin
        fail($sformatf("byte %h written without a strobe expected", addr));
      end else if (mem_writes[addr] != 1) begin
        fail($sformatf("byte %h written %0d times", addr, mem_writes[addr]));
      end
    end
    checks += compared;
    $display("memory: %0d written bytes compared", compared);
  endfunction

  // reset and checks first, then the models for this cycle
  always @(negedge clk) begin
    cycle++;
    if (running) begin
      if (!rst_n) begin
        check_quiet_in_reset();
        reset_hold--;
        if (reset_hold == 0) begin
          // let the gated outputs settle before the first cycle is driven
          rst_n = 1'b1;
          first_cycle_after_reset = 1'b1;
          #0.1;
        end
      end else if (reset_test && !reset_done && cycle >= reset_at) begin
        apply_reset();
      end else begin
        first_cycle_after_reset = 1'b0;
      end
      if (rst_n) begin
        if (first_cycle_after_reset) begin
          check_lists_full("after reset");
          check(tag_avail == '1 && land_avail == '1 && out_avail == '1,
                "free lists not offered after reset");
        end
        check_ids();
        observe_log();
      end
      step = !step;
      if (cycle > max_cycles) begin
        fail("watchdog: test did not finish");
        $display("FAIL test=%s seed=%0d errors=%0d", test_name, seed, errors);
        $finish;
      end
    end
  end

  // longest wait of a fast segment for its write ID, a few W bursts
  localparam longint FAST_WAIT_MAX = 200;

  // While the slow write response is outstanding, tenant 1 must keep
  // retiring in every window. The W channel carries 125 records of 256 bytes
  // per window and tenant 0 keeps writing, so the bound is 80% of half of it.
  localparam int unsigned SLOW_WINDOW = 1000;
  localparam int unsigned SLOW_WINDOW_RECORDS = 50;
  bit          slow_seen;
  longint      slow_start;
  int unsigned slow_span;
  int unsigned slow_window_retired;
  int unsigned slow_windows;

  always @(posedge clk) begin
    if (rst_n && slow_first_b != 0) begin
      if (slow_used && !slow_seen) begin
        slow_seen = 1'b1;
        slow_start = cycle;
        slow_span = (slow_first_b / SLOW_WINDOW) * SLOW_WINDOW;
        slow_window_retired = 0;
      end
      if (slow_seen && cycle < slow_start + longint'(slow_span)) begin
        if (retire_valid && retire.tenant == tenant_t'(1)) begin
          slow_window_retired++;
        end
        if ((cycle - slow_start) % longint'(SLOW_WINDOW) == longint'(SLOW_WINDOW) - 1) begin
          $display("slow window %0d: tenant 1 retired %0d records", slow_windows,
                   slow_window_retired);
          check(slow_window_retired >= SLOW_WINDOW_RECORDS, $sformatf(
                "tenant 1 retired %0d records in window %0d of the slow response",
                slow_window_retired,
                slow_windows
                ));
          slow_windows++;
          slow_window_retired = 0;
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    trace = $test$plusargs("trace");
    cycle = 0;
    errors = 0;
    checks = 0;
    first_cycle_after_reset = 1'b0;
    rng = seed_state(seed, 1);
    memory_seed = seed;
    running = 1'b0;
    reset_done = 1'b0;
    step = 1'b0;
    configure();
    reset_at = 3000 + longint'(pick(4000));
    restart();
    reset_hold = 2;
    repeat (4) @(negedge clk);
    running = 1'b1;
    while (!(read_idle && write_idle && ctrl_idle && stray_made >= stray_target &&
             strays_logged == stray_made && rst_n && (!reset_test || reset_done))) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);

    // unexpected responses on data IDs once nothing is outstanding
    if (stray_target != 0) begin
      for (int i = 0; i < 4; i++) begin
        expect_stray(1'b1, pick(DATA_READ_TAGS));
        expect_stray(1'b0, pick(DATA_WRITE_TAGS));
      end
      repeat (40) @(negedge clk);
    end

    check(stray_r_expected.size() == 0 && stray_b_expected.size() == 0,
          "unexpected responses not logged");
    foreach (stray_r_expected[id]) begin
      $display("read ID %0d: %0d responses not logged", id, stray_r_expected[id]);
    end
    foreach (stray_b_expected[id]) begin
      $display("write ID %0d: %0d responses not logged", id, stray_b_expected[id]);
    end
    check_lists_full("end");
    if (slow_tenant_b != 0 && slow_tenant_pct != 0) begin
      $display("slow tenant: %0d payload writes outstanding at most, %0d late periods",
               u_write.tenant_writes_max[0], u_write.late_seen);
      check(u_write.late_seen != 0, "the slow tenant never had a late response");
    end
    if (reserve_mix) begin
      $display("fast tenant: %0d segments, %0d cycles from the segment skid to the address at most",
               fast_segments, fast_wait_max);
      $display("fast tenant: %0d cycles at most for a segment taken before cycle %0d",
               fast_start_wait_max, slow_tenant_b);
      check(fast_segments != 0, "the fast tenant wrote nothing");
      check(fast_start_wait_max <= FAST_WAIT_MAX, $sformatf(
            "a segment of the fast tenant taken before the first slow response waited %0d cycles",
            fast_start_wait_max
            ));
      check(fast_wait_max <= FAST_WAIT_MAX, $sformatf(
            "a segment of the fast tenant waited %0d cycles for its write ID", fast_wait_max));
    end
    check(tenant_busy == '0, "a tenant is busy at the end");
    check(!m_awvalid && !m_wvalid && !m_arvalid, "bus not idle at the end");
    check(u_mem.protocol_errors == 0, "memory model found protocol errors");
    if (slow_first_b != 0) begin
      check(slow_windows == slow_first_b / SLOW_WINDOW, $sformatf(
            "%0d of %0d slow response windows checked", slow_windows, slow_first_b / SLOW_WINDOW));
    end
    check_memory();
    $display("chunks %0d landed, %0d landing bytes compared", chunks_landed, bytes_checked);
    $display("records %0d retired, %0d written in %0d segments", records_retired,
             records_requested, segments_sent);
    $display("destination requests: %0d parked, %0d taken while one was parked", parks_made,
             requests_past_park);
    $display("destination segments: %0d cycles held for the write tag ceiling", hold_waits);
    if (slow_small_segments && slow_tenant_pct != 0) begin
      check(hold_waits != 0, "the slow tenant's requests were never held");
    end
    if (dst_park_pct != 0 && record_target >= 1000) begin
      check(parks_made != 0 && requests_past_park != 0,
            "no destination request was taken while another was parked");
    end
    $display("control reads %0d, control writes %0d, unexpected responses %0d logged",
             ctrl_reads_done, ctrl_writes_done, strays_logged);
    if (measure_reads) begin
      check(read_window_cycles > 0, "read bandwidth window empty");
      $display("read bandwidth: %0.2f bytes per cycle, read latency %0d cycles",
               real'(read_window_bytes) / real'(read_window_cycles), latency_fixed);
      $display("read bandwidth: %0d chunks of 256 bytes in flight per pipe, %0d pipes",
               chunk_limit, NUM_PIPES);
      check(real'(read_window_bytes) / real'(read_window_cycles) >= 23.5,
            "read bandwidth below 100 Gb/s at 533 MHz");
    end
    if (measure_writes) begin
      check(write_window_cycles > 0, "write window empty");
      $display("write data rate: %0.3f beats per cycle with %0d-cycle write latency",
               real'(write_window_beats) / real'(write_window_cycles), latency_fixed);
    end
    if (errors == 0) begin
      $display("PASS test=%s seed=%0d pipes=%0d checks=%0d cycles=%0d", test_name, seed, NUM_PIPES,
               checks, cycle);
    end else begin
      $display("FAIL test=%s seed=%0d errors=%0d", test_name, seed, errors);
    end
    $finish;
  end

endmodule
