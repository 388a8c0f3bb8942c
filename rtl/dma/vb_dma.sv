module vb_dma
  import vb_pkg::*;
  import vb_dma_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES  = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // axi4 master
    output logic                         o_m_awvalid,
    input  logic                         i_m_awready,
    output logic       [   AXI_ID_W-1:0] o_m_awid,
    output addr_t                        o_m_awaddr,
    output logic       [  AXI_LEN_W-1:0] o_m_awlen,
    output logic       [            2:0] o_m_awsize,
    output logic       [            1:0] o_m_awburst,
    output logic       [            3:0] o_m_awcache,
    output logic       [            2:0] o_m_awprot,
    output logic                         o_m_wvalid,
    input  logic                         i_m_wready,
    output beat_t                        o_m_wdata,
    output strb_t                        o_m_wstrb,
    output logic                         o_m_wlast,
    input  logic                         i_m_bvalid,
    output logic                         o_m_bready,
    input  logic       [   AXI_ID_W-1:0] i_m_bid,
    input  logic       [            1:0] i_m_bresp,
    output logic                         o_m_arvalid,
    input  logic                         i_m_arready,
    output logic       [   AXI_ID_W-1:0] o_m_arid,
    output addr_t                        o_m_araddr,
    output logic       [  AXI_LEN_W-1:0] o_m_arlen,
    output logic       [            2:0] o_m_arsize,
    output logic       [            1:0] o_m_arburst,
    output logic       [            3:0] o_m_arcache,
    output logic       [            2:0] o_m_arprot,
    input  logic                         i_m_rvalid,
    output logic                         o_m_rready,
    input  logic       [   AXI_ID_W-1:0] i_m_rid,
    input  beat_t                        i_m_rdata,
    input  logic       [            1:0] i_m_rresp,
    input  logic                         i_m_rlast,
    // allocation
    output logic       [  NUM_PIPES-1:0] o_tag_avail,
    output read_tag_t                    o_tag_id         [NUM_PIPES],
    output logic       [  NUM_PIPES-1:0] o_land_avail,
    output land_t                        o_land_id        [NUM_PIPES],
    output logic       [  NUM_PIPES-1:0] o_tag_avail_keep,
    output logic       [  NUM_PIPES-1:0] o_tag_avail_pop,
    output logic       [  NUM_PIPES-1:0] o_land_avail_keep,
    output logic       [  NUM_PIPES-1:0] o_land_avail_pop,
    input  logic       [  NUM_PIPES-1:0] i_alloc,
    input  logic       [  NUM_PIPES-1:0] i_alloc_has_tag,
    // chunk reads
    input  logic                         i_chunk_valid,
    input  chunk_t                       i_chunk,
    output logic       [  NUM_PIPES-1:0] o_land_valid,
    output land_t                        o_land_slot      [NUM_PIPES],
    output status_e                      o_land_status    [NUM_PIPES],
    output logic                         o_tag_free_valid,
    output tenant_t                      o_tag_free_tenant,
    // landing buffer
    input  logic       [  NUM_PIPES-1:0] i_land_rd_valid,
    input  land_t                        i_land_rd_slot   [NUM_PIPES],
    input  logic       [            7:0] i_land_rd_offset [NUM_PIPES],
    output block_t                       o_land_rd_data   [NUM_PIPES],
    input  logic       [  NUM_PIPES-1:0] i_land_free_valid,
    input  land_t                        i_land_free_slot [NUM_PIPES],
    // output buffer
    output logic       [  NUM_PIPES-1:0] o_out_avail,
    output logic       [  NUM_PIPES-1:0] o_out_unreserved,
    output logic       [  NUM_PIPES-1:0] o_out_spare,
    output logic       [NUM_TENANTS-1:0] o_out_many       [NUM_PIPES],
    output out_t                         o_out_slot       [NUM_PIPES],
    input  logic       [  NUM_PIPES-1:0] i_out_claim,
    input  tenant_t                      i_claim_tenant   [NUM_PIPES],
    input  logic       [  NUM_PIPES-1:0] i_out_wr_valid,
    input  out_t                         i_out_wr_slot    [NUM_PIPES],
    input  logic       [OUT_BLOCK_W-1:0] i_out_wr_block   [NUM_PIPES],
    input  block_t                       i_out_wr_data    [NUM_PIPES],
    input  logic       [  NUM_PIPES-1:0] i_out_done_valid,
    input  out_done_t                    i_out_done       [NUM_PIPES],
    // tenant resets in progress
    input  logic       [NUM_TENANTS-1:0] i_treset_active,
    // destination mapping
    output logic                         o_dst_req_valid,
    input  logic                         i_dst_req_ready,
    output dst_req_t                     o_dst_req,
    input  logic       [ NUM_QUEUES-1:0] i_dst_queue_ready,
    input  logic       [      QUEUE_W:0] i_dst_park_count,
    output logic       [ NUM_QUEUES-1:0] o_dst_queue_hold,
    output logic       [ NUM_QUEUES-1:0] o_write_wait,
    output logic       [NUM_TENANTS-1:0] o_tenant_wait,
    output logic       [NUM_TENANTS-1:0] o_tenant_slow,
    input  logic                         i_dst_seg_valid,
    output logic                         o_dst_seg_ready,
    input  dst_seg_t                     i_dst_seg,
    // retirement
    output logic                         o_retire_valid,
    output retire_t                      o_retire,
    // control reads
    input  logic                         i_cr_req_valid,
    output logic                         o_cr_req_ready,
    input  ctrl_tag_t                    i_cr_req_tag,
    input  addr_t                        i_cr_req_addr,
    input  logic       [            3:0] i_cr_req_beats,
    output logic                         o_cr_rsp_valid,
    output ctrl_tag_t                    o_cr_rsp_tag,
    output beat_t                        o_cr_rsp_data,
    output logic                         o_cr_rsp_last,
    output axi_resp_e                    o_cr_rsp_resp,
    // control writes
    input  logic                         i_cw_req_valid,
    output logic                         o_cw_req_ready,
    input  ctrl_tag_t                    i_cw_req_tag,
    input  addr_t                        i_cw_req_addr,
    input  logic       [            3:0] i_cw_req_beats,
    input  logic                         i_cw_data_valid,
    output logic                         o_cw_data_ready,
    input  beat_t                        i_cw_data,
    input  strb_t                        i_cw_strb,
    input  logic                         i_cw_data_last,
    output logic                         o_cw_rsp_valid,
    output ctrl_tag_t                    o_cw_rsp_tag,
    output axi_resp_e                    o_cw_rsp_resp,
    // status
    output logic       [NUM_TENANTS-1:0] o_tenant_busy,
    output logic                         o_log_valid,
    output log_event_t                   o_log
);

  localparam int unsigned TAGS_PER_PIPE = DATA_READ_TAGS / NUM_PIPES;
  localparam int unsigned PIPE_SHIFT = $clog2(TAGS_PER_PIPE);
  localparam logic [2:0] BEAT_SIZE = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_SLOTS + 1);
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  // read engine
  logic         [     NUM_PIPES-1:0] land_wr_valid;
  land_t                             land_wr_slot;
  logic         [   LAND_WORD_W-1:0] land_wr_word;
  beat_t                             land_wr_data;
  logic                              tag_free_valid;
  read_tag_t                         tag_free_id;
  logic                              read_room;
  logic                              read_room_d;
  logic         [     NUM_PIPES-1:0] tag_list_avail;
  logic                              rd_log_valid;
  log_event_t                        rd_log;

  // write engine
  logic         [    MAX_QUEUES-1:0] dst_queue_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // queues past the build
  logic         [    MAX_QUEUES-1:0] dst_queue_hold;
  logic         [    MAX_QUEUES-1:0] write_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              burst_valid;
  logic                              burst_ready;
  write_burst_t                      burst;
  logic                              desc_valid;
  logic                              desc_ready;
  write_desc_t                       desc;
  logic                              skip_free_valid;
  pipe_t                             skip_free_pipe;
  out_t                              skip_free_slot;
  logic                              sent_free_valid;
  pipe_t                             sent_free_pipe;
  out_t                              sent_free_slot;
  logic         [     NUM_PIPES-1:0] buf_rd_valid;
  out_t                              buf_rd_slot;
  logic signed  [WINDOW_BLOCK_W-1:0] buf_rd_block;
  logic         [     4*BLOCK_W-1:0] buf_rd_window   [NUM_PIPES];
  logic                              beat_valid;
  logic                              beat_ready;
  write_beat_t                       beat;
  logic                              data_done_valid;
  write_tag_t                        data_done_tag;
  logic                              wr_log_valid;
  log_event_t                        wr_log;

  // log merge
  localparam int unsigned LOG_DEPTH = 4;

  logic       [                    1:0] log_waiting;
  logic       [                    1:0] log_ready;
  log_event_t                           log_head              [2];
  logic       [                    1:0] log_grant;
  logic                                 log_any;
  logic                                 log_grant_index;
  logic                                 log_valid_r;
  log_event_t                           log_r;
  logic       [                    1:0] unused_log_push_ready;
  logic       [$clog2(LOG_DEPTH+1)-1:0] unused_log_count      [2];

  // bus constants
  assign o_m_awsize  = BEAT_SIZE;
  assign o_m_awburst = BURST_INCR;
  assign o_m_awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign o_m_awprot  = '0;
  assign o_m_arsize  = BEAT_SIZE;
  assign o_m_arburst = BURST_INCR;
  assign o_m_arcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign o_m_arprot  = '0;

  // per-pipe free lists and buffers
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    logic      [                        1:0] out_push;
    tenant_t                                 out_tenant_r    [  OUT_SLOTS];
    logic      [            OUT_COUNT_W-1:0] out_held_r      [NUM_TENANTS];
    logic      [            OUT_COUNT_W-1:0] out_held_nxt    [NUM_TENANTS];
    logic      [            NUM_TENANTS-1:0] out_many_r;
    logic                                    out_spare_r;
    logic                                    claim_r;
    tenant_t                                 claim_tenant_r;
    out_t                                    claim_slot_r;
    out_t                                    out_push_id     [          2];
    land_t                                   land_push_id    [          1];
    read_tag_t                               tag_push_id     [          1];
    logic      [$clog2(TAGS_PER_PIPE+1)-1:0] tag_free_count;
    logic      [   $clog2(LAND_SLOTS+1)-1:0] land_free_count;
    logic      [    $clog2(OUT_SLOTS+1)-1:0] out_free_count;
    logic                                    tag_push;
    logic                                    tag_push_r;
    logic                                    land_push_r;
    logic      [                        1:0] out_push_r;
    logic      [                       31:0] out_free_next;
    logic                                    unreserved_nxt;
    logic                                    unreserved_r;

    assign tag_push_id[0] = tag_free_id;
    assign tag_push = tag_free_valid && (pipe_t'({1'b0, tag_free_id} >> PIPE_SHIFT) == pipe_t'(p));

    // next avail without and with a pop
    // The scheduler selects between the two with its own allocation, so its
    // copy of the avail flags comes from registers here. A free list shows
    // a push one cycle after it, hence the copies of the push valids.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tag_push_r  <= 1'b0;
        land_push_r <= 1'b0;
      end else begin
        tag_push_r  <= tag_push;
        land_push_r <= i_land_free_valid[p];
      end
    end

    assign o_tag_avail_keep[p]  = (tag_free_count != '0 || tag_push_r) && read_room;
    assign o_tag_avail_pop[p]   = (tag_free_count > 1 || tag_push_r) && read_room;
    assign o_land_avail_keep[p] = land_free_count != '0 || land_push_r;
    assign o_land_avail_pop[p]  = land_free_count > 1 || land_push_r;

    vb_dma_free_list #(
        .COUNT (TAGS_PER_PIPE),
        .ID_W  (READ_TAG_W),
        .BASE  (p * TAGS_PER_PIPE),
        .PUSHES(1)
    ) u_tag_free (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .o_avail     (tag_list_avail[p]),
        .o_id        (o_tag_id[p]),
        .i_pop       (i_alloc[p] && i_alloc_has_tag[p]),
        .i_push      (tag_push),
        .i_push_id   (tag_push_id),
        .o_free_count(tag_free_count)
    );

    // a tag is offered only while the payload reads in flight leave room
    assign o_tag_avail[p]  = tag_list_avail[p] && read_room_d;

    assign land_push_id[0] = i_land_free_slot[p];

    vb_dma_free_list #(
        .COUNT (LAND_SLOTS),
        .ID_W  (LAND_W),
        .BASE  (0),
        .PUSHES(1)
    ) u_land_free (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .o_avail     (o_land_avail[p]),
        .o_id        (o_land_id[p]),
        .i_pop       (i_alloc[p]),
        .i_push      (i_land_free_valid[p]),
        .i_push_id   (land_push_id),
        .o_free_count(land_free_count)
    );

    assign out_push[0] = skip_free_valid && (skip_free_pipe == pipe_t'(p));
    assign out_push[1] = sent_free_valid && (sent_free_pipe == pipe_t'(p));
    assign out_push_id[0] = skip_free_slot;
    assign out_push_id[1] = sent_free_slot;

    vb_dma_free_list #(
        .COUNT (OUT_SLOTS),
        .ID_W  (OUT_W),
        .BASE  (0),
        .PUSHES(2)
    ) u_out_free (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .o_avail     (o_out_avail[p]),
        .o_id        (o_out_slot[p]),
        .i_pop       (i_out_claim[p]),
        .i_push      (out_push),
        .i_push_id   (out_push_id),
        .o_free_count(out_free_count)
    );

    // Normal claims leave OUT_EXPRESS_SLOTS free for express chunks. The
    // flag compares the free list's next count with and without the claim,
    // so it is exact in every cycle and the late claim only selects.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_push_r <= '0;
      end else begin
        out_push_r <= out_push;
      end
    end

    assign out_free_next = 32'(out_free_count) + 32'(out_push_r[0]) + 32'(out_push_r[1]);
    assign unreserved_nxt = i_out_claim[p] ? out_free_next > OUT_EXPRESS_SLOTS + 1 :
        out_free_next > OUT_EXPRESS_SLOTS;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        unreserved_r <= 1'b1;
      end else begin
        unreserved_r <= unreserved_nxt;
      end
    end

    assign o_out_unreserved[p] = unreserved_r && i_rst_n;

    // Output slots held per tenant, from the claim to the release by either
    // free port. The claim is registered first, because it is late in its
    // cycle, so the flags trail the claims by two cycles.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        claim_r <= 1'b0;
      end else begin
        claim_r <= i_out_claim[p];
      end
    end

    always_ff @(posedge i_clk) begin
      claim_tenant_r <= i_claim_tenant[p];
      claim_slot_r   <= o_out_slot[p];
      if (claim_r) begin
        out_tenant_r[claim_slot_r] <= claim_tenant_r;
      end
    end

    always_comb begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        out_held_nxt[t] = out_held_r[t] +
            OUT_COUNT_W'(claim_r && (claim_tenant_r == tenant_t'(t))) -
            OUT_COUNT_W'(out_push[0] && (out_tenant_r[out_push_id[0]] == tenant_t'(t))) -
            OUT_COUNT_W'(out_push[1] && (out_tenant_r[out_push_id[1]] == tenant_t'(t)));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_spare_r <= 1'b1;
        out_many_r  <= '0;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          out_held_r[t] <= '0;
        end
      end else begin
        out_spare_r <= out_free_next > OUT_SPARE_SLOTS;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          out_held_r[t] <= out_held_nxt[t];
          out_many_r[t] <= 32'(out_held_nxt[t]) >= OUT_TENANT_SLOTS;
        end
      end
    end

    assign o_out_spare[p] = out_spare_r;
    assign o_out_many[p]  = out_many_r;

    vb_dma_land_buf u_land_buf (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_wr_valid (land_wr_valid[p]),
        .i_wr_slot  (land_wr_slot),
        .i_wr_word  (land_wr_word),
        .i_wr_data  (land_wr_data),
        .i_rd_valid (i_land_rd_valid[p]),
        .i_rd_slot  (i_land_rd_slot[p]),
        .i_rd_offset(i_land_rd_offset[p]),
        .o_rd_data  (o_land_rd_data[p])
    );

    vb_dma_out_buf u_out_buf (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_wr_valid (i_out_wr_valid[p]),
        .i_wr_slot  (i_out_wr_slot[p]),
        .i_wr_block (i_out_wr_block[p]),
        .i_wr_data  (i_out_wr_data[p]),
        .i_rd_valid (buf_rd_valid[p]),
        .i_rd_slot  (buf_rd_slot),
        .i_rd_block (buf_rd_block),
        .o_rd_window(buf_rd_window[p])
    );

`ifndef SYNTHESIS
    // cycles since the reset, for the checks that look back
    int unsigned up_cycles;

    vb_up_cycles #(
        .LOOK_BACK(1)
    ) u_up_cycles (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .o_up_cycles(up_cycles)
    );

    a_tag_avail_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tag_list_avail[p] == (tag_free_count != '0));
    a_land_avail_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_land_avail[p] == (land_free_count != '0));
    a_out_avail_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_out_avail[p] == (out_free_count != '0));
    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_out_held_check
      a_out_held_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          32'(out_held_nxt[t]) <= OUT_SLOTS && out_held_r[t] <= OUT_COUNT_W'(OUT_SLOTS));
    end
    a_out_unreserved_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_out_unreserved[p] == (32'(out_free_count) > OUT_EXPRESS_SLOTS));
    a_tag_avail_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up_cycles >= 1 |-> o_tag_avail[p] == $past(
        i_alloc_has_tag[p] ? o_tag_avail_pop[p] : o_tag_avail_keep[p]
    ));
    a_land_avail_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up_cycles >= 1 |-> o_land_avail[p] == $past(
        i_alloc[p] ? o_land_avail_pop[p] : o_land_avail_keep[p]
    ));
`endif
  end

  // read engine
  vb_dma_rd #(
      .NUM_PIPES(NUM_PIPES)
  ) u_rd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_chunk_valid    (i_chunk_valid),
      .i_chunk          (i_chunk),
      .i_cr_req_valid   (i_cr_req_valid),
      .o_cr_req_ready   (o_cr_req_ready),
      .i_cr_req_tag     (i_cr_req_tag),
      .i_cr_req_addr    (i_cr_req_addr),
      .i_cr_req_beats   (i_cr_req_beats),
      .o_cr_rsp_valid   (o_cr_rsp_valid),
      .o_cr_rsp_tag     (o_cr_rsp_tag),
      .o_cr_rsp_data    (o_cr_rsp_data),
      .o_cr_rsp_last    (o_cr_rsp_last),
      .o_cr_rsp_resp    (o_cr_rsp_resp),
      .o_m_arvalid      (o_m_arvalid),
      .i_m_arready      (i_m_arready),
      .o_m_arid         (o_m_arid),
      .o_m_araddr       (o_m_araddr),
      .o_m_arlen        (o_m_arlen),
      .i_m_rvalid       (i_m_rvalid),
      .o_m_rready       (o_m_rready),
      .i_m_rid          (i_m_rid),
      .i_m_rdata        (i_m_rdata),
      .i_m_rresp        (i_m_rresp),
      .i_m_rlast        (i_m_rlast),
      .o_land_wr_valid  (land_wr_valid),
      .o_land_wr_slot   (land_wr_slot),
      .o_land_wr_word   (land_wr_word),
      .o_land_wr_data   (land_wr_data),
      .o_land_valid     (o_land_valid),
      .o_land_slot      (o_land_slot),
      .o_land_status    (o_land_status),
      .o_read_room      (read_room),
      .o_tag_free_valid (tag_free_valid),
      .o_tag_free_tenant(o_tag_free_tenant),
      .o_tag_free_id    (tag_free_id),
      .o_log_valid      (rd_log_valid),
      .o_log            (rd_log)
  );

  assign o_tag_free_valid = tag_free_valid;

  // The tag offer takes the read room a cycle late, so that the scheduler's
  // next-cycle room flags can include it from a register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_room_d <= 1'b1;
    end else begin
      read_room_d <= read_room;
    end
  end

  // write engine, queues past the build never ready
  assign dst_queue_ready = MAX_QUEUES'(i_dst_queue_ready);

  vb_dma_wr_ctrl #(
      .NUM_PIPES(NUM_PIPES)
  ) u_wr_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_out_done_valid (i_out_done_valid),
      .i_out_done       (i_out_done),
      .i_treset_active  (i_treset_active),
      .o_dst_req_valid  (o_dst_req_valid),
      .i_dst_req_ready  (i_dst_req_ready),
      .o_dst_req        (o_dst_req),
      .i_dst_queue_ready(dst_queue_ready),
      .i_dst_park_count (i_dst_park_count),
      .o_dst_queue_hold (dst_queue_hold),
      .o_tenant_wait    (o_tenant_wait),
      .o_tenant_slow    (o_tenant_slow),
      .i_dst_seg_valid  (i_dst_seg_valid),
      .o_dst_seg_ready  (o_dst_seg_ready),
      .i_dst_seg        (i_dst_seg),
      .o_burst_valid    (burst_valid),
      .i_burst_ready    (burst_ready),
      .o_burst          (burst),
      .o_desc_valid     (desc_valid),
      .i_desc_ready     (desc_ready),
      .o_desc           (desc),
      .o_slot_free_valid(skip_free_valid),
      .o_slot_free_pipe (skip_free_pipe),
      .o_slot_free_slot (skip_free_slot),
      .i_aw_fire        (o_m_awvalid && i_m_awready),
      .i_aw_id          (o_m_awid),
      .i_data_done_valid(data_done_valid),
      .i_data_done_tag  (data_done_tag),
      .i_m_bvalid       (i_m_bvalid),
      .o_m_bready       (o_m_bready),
      .i_m_bid          (i_m_bid),
      .i_m_bresp        (i_m_bresp),
      .o_retire_valid   (o_retire_valid),
      .o_retire         (o_retire),
      .o_cw_rsp_valid   (o_cw_rsp_valid),
      .o_cw_rsp_tag     (o_cw_rsp_tag),
      .o_cw_rsp_resp    (o_cw_rsp_resp),
      .o_write_wait     (write_wait),
      .o_tenant_busy    (o_tenant_busy),
      .o_log_valid      (wr_log_valid),
      .o_log            (wr_log)
  );

  assign o_dst_queue_hold = dst_queue_hold[NUM_QUEUES-1:0];
  assign o_write_wait = write_wait[NUM_QUEUES-1:0];

  vb_dma_wr_data #(
      .NUM_PIPES(NUM_PIPES)
  ) u_wr_data (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_desc_valid     (desc_valid),
      .o_desc_ready     (desc_ready),
      .i_desc           (desc),
      .o_buf_rd_valid   (buf_rd_valid),
      .o_buf_rd_slot    (buf_rd_slot),
      .o_buf_rd_block   (buf_rd_block),
      .i_buf_rd_window  (buf_rd_window),
      .o_beat_valid     (beat_valid),
      .i_beat_ready     (beat_ready),
      .o_beat           (beat),
      .o_slot_free_valid(sent_free_valid),
      .o_slot_free_pipe (sent_free_pipe),
      .o_slot_free_slot (sent_free_slot)
  );

  vb_dma_axi_wr u_axi_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_burst_valid    (burst_valid),
      .o_burst_ready    (burst_ready),
      .i_burst          (burst),
      .i_beat_valid     (beat_valid),
      .o_beat_ready     (beat_ready),
      .i_beat           (beat),
      .i_cw_req_valid   (i_cw_req_valid),
      .o_cw_req_ready   (o_cw_req_ready),
      .i_cw_req_tag     (i_cw_req_tag),
      .i_cw_req_addr    (i_cw_req_addr),
      .i_cw_req_beats   (i_cw_req_beats),
      .i_cw_data_valid  (i_cw_data_valid),
      .o_cw_data_ready  (o_cw_data_ready),
      .i_cw_data        (i_cw_data),
      .i_cw_strb        (i_cw_strb),
      .i_cw_data_last   (i_cw_data_last),
      .o_m_awvalid      (o_m_awvalid),
      .i_m_awready      (i_m_awready),
      .o_m_awid         (o_m_awid),
      .o_m_awaddr       (o_m_awaddr),
      .o_m_awlen        (o_m_awlen),
      .o_m_wvalid       (o_m_wvalid),
      .i_m_wready       (i_m_wready),
      .o_m_wdata        (o_m_wdata),
      .o_m_wstrb        (o_m_wstrb),
      .o_m_wlast        (o_m_wlast),
      .o_data_done_valid(data_done_valid),
      .o_data_done_tag  (data_done_tag)
  );

  // Log merge. Each source queues a few events and the queues take turns.
  // Events that find their queue full are dropped, which only a slave
  // sending a run of unexpected responses can cause.
  for (genvar k = 0; k < 2; k++) begin : g_log
    vb_fifo #(
        .DEPTH(LOG_DEPTH),
        .WIDTH($bits(log_event_t))
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid((k == 0) ? rd_log_valid : wr_log_valid),
        .o_ready(unused_log_push_ready[k]),
        .i_data ((k == 0) ? rd_log : wr_log),
        .o_valid(log_waiting[k]),
        .i_ready(log_ready[k]),
        .o_data (log_head[k]),
        .o_count(unused_log_count[k])
    );

    assign log_ready[k] = log_grant[k];
  end

  vb_rr_arb #(
      .N(2)
  ) u_log_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (log_waiting),
      .i_advance    (1'b1),
      .o_grant      (log_grant),
      .o_grant_index(log_grant_index),
      .o_valid      (log_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
    end else begin
      log_valid_r <= log_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_any) begin
      log_r <= log_head[log_grant_index];
    end
  end

  assign o_log_valid = log_valid_r && i_rst_n;
  assign o_log = log_r;

`ifndef SYNTHESIS
  localparam int unsigned SHADOW = 16;

  // Data may lead its address on the bus, so the beats of each write burst
  // are counted and matched with the burst lengths in address order.
  logic [AXI_LEN_W-1:0] aw_len_q[SHADOW];
  logic [AXI_LEN_W:0] w_len_q[SHADOW];
  logic [3:0] aw_head_r;
  logic [3:0] aw_tail_r;
  logic [4:0] aw_count_r;
  logic [3:0] w_head_r;
  logic [3:0] w_tail_r;
  logic [4:0] w_count_r;
  logic [AXI_LEN_W:0] w_beats_r;
  logic aw_fire;
  logic w_fire;
  logic match;

  assign aw_fire = o_m_awvalid && i_m_awready;
  assign w_fire  = o_m_wvalid && i_m_wready;
  assign match   = (aw_count_r != '0) && (w_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_head_r  <= '0;
      aw_tail_r  <= '0;
      aw_count_r <= '0;
      w_head_r   <= '0;
      w_tail_r   <= '0;
      w_count_r  <= '0;
      w_beats_r  <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_q[aw_tail_r] <= o_m_awlen;
        aw_tail_r <= aw_tail_r + 1'b1;
      end
      if (w_fire) begin
        w_beats_r <= o_m_wlast ? '0 : w_beats_r + 1'b1;
        if (o_m_wlast) begin
          w_len_q[w_tail_r] <= w_beats_r;
          w_tail_r <= w_tail_r + 1'b1;
        end
      end
      if (match) begin
        aw_head_r <= aw_head_r + 1'b1;
        w_head_r  <= w_head_r + 1'b1;
      end
      aw_count_r <= aw_count_r + 5'(aw_fire) - 5'(match);
      w_count_r  <= w_count_r + 5'(w_fire && o_m_wlast) - 5'(match);
    end
  end

  // landing slot uses, each reported landed exactly once
  logic [LAND_SLOTS-1:0] land_used_r  [NUM_PIPES];
  logic [LAND_SLOTS-1:0] land_landed_r[NUM_PIPES];

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_land_check
    logic [LAND_SLOTS-1:0] alloc_bit;
    logic [LAND_SLOTS-1:0] land_bit;
    logic [LAND_SLOTS-1:0] free_bit;

    assign alloc_bit = i_alloc[p] ? LAND_SLOTS'(1) << o_land_id[p] : '0;
    assign land_bit  = o_land_valid[p] ? LAND_SLOTS'(1) << o_land_slot[p] : '0;
    assign free_bit  = i_land_free_valid[p] ? LAND_SLOTS'(1) << i_land_free_slot[p] : '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        land_used_r[p]   <= '0;
        land_landed_r[p] <= '0;
      end else begin
        land_used_r[p] <= (land_used_r[p] | alloc_bit) & ~free_bit;
        land_landed_r[p] <= (land_landed_r[p] | land_bit |
            (i_alloc_has_tag[p] ? '0 : alloc_bit)) & ~free_bit;
      end
    end

    a_land_alloc_unused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc[p] |-> !land_used_r[p][o_land_id[p]]);
    a_land_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_land_valid[p] |-> land_used_r[p][o_land_slot[p]] && !land_landed_r[p][o_land_slot[p]]);
    a_land_free_landed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_land_free_valid[p] |-> land_used_r[p][i_land_free_slot[p]] &&
        (land_landed_r[p][i_land_free_slot[p]] || land_bit[i_land_free_slot[p]]));
  end

  // handshakes hold
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      {o_m_arid, o_m_araddr, o_m_arlen, o_m_arsize, o_m_arburst, o_m_arcache, o_m_arprot}
  ));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      {o_m_awid, o_m_awaddr, o_m_awlen, o_m_awsize, o_m_awburst, o_m_awcache, o_m_awprot}
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      {o_m_wdata, o_m_wstrb, o_m_wlast}
  ));
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_rvalid && !o_m_rready |=> i_m_rvalid && $stable(
      {i_m_rid, i_m_rdata, i_m_rresp, i_m_rlast}
  ));
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_bvalid && !o_m_bready |=> i_m_bvalid && $stable(
      {i_m_bid, i_m_bresp}
  ));

  // burst shape
  a_ar_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid |-> 32'(o_m_araddr[11:BEAT_SHIFT]) + 32'(o_m_arlen) < PAGE_BYTES / BEAT_BYTES);
  a_aw_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid |-> 32'(o_m_awaddr[11:BEAT_SHIFT]) + 32'(o_m_awlen) < PAGE_BYTES / BEAT_BYTES);
  a_ar_data_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !o_m_arid[AXI_ID_W-1] |-> o_m_araddr[BEAT_SHIFT-1:0] == '0);
  a_ar_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid |-> 32'(o_m_arid) < DATA_READ_TAGS ||
      (o_m_arid >= CTRL_ID_BASE && 32'(o_m_arid) < 32'(CTRL_ID_BASE) + CTRL_READ_TAGS));
  a_aw_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid |-> 32'(o_m_awid) < DATA_WRITE_TAGS ||
      (o_m_awid >= CTRL_ID_BASE && 32'(o_m_awid) < 32'(CTRL_ID_BASE) + CTRL_WRITE_TAGS));

  // WLAST on the last beat of each burst
  a_wlast_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      match |-> w_len_q[w_head_r] == (AXI_LEN_W + 1)'(aw_len_q[aw_head_r]));
  a_wlast_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_fire && !o_m_wlast |-> w_beats_r < (AXI_LEN_W + 1)'(WRITE_BEATS_MAX - 1));
  a_shadow_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_count_r < 5'(SHADOW) && w_count_r < 5'(SHADOW));

  // nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !(o_m_awvalid || o_m_wvalid || o_m_arvalid || o_m_rready || o_m_bready ||
                     o_tag_avail != '0 || o_land_avail != '0 || o_out_avail != '0 ||
                     o_out_unreserved != '0 ||
                     o_land_valid != '0 || o_tag_free_valid || o_dst_req_valid ||
                     o_dst_seg_ready || o_retire_valid || o_cr_req_ready || o_cr_rsp_valid ||
                     o_cw_req_ready || o_cw_data_ready || o_cw_rsp_valid || o_log_valid ||
                     o_tenant_busy != '0));
  a_ready_out_of_reset :
  assert property (@(posedge i_clk) i_rst_n |-> o_m_rready && o_m_bready);
  a_alloc_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_alloc, i_alloc_has_tag, i_out_claim, i_land_free_valid}
  ));
  a_alloc_tag_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_alloc & i_alloc_has_tag) == (i_alloc & i_alloc_has_tag & o_tag_avail));
`endif

endmodule
