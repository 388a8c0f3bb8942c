module vb_csr
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_KEY_SLOTS = 1024,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned NUM_JOBS = 256,
    parameter int unsigned CACHE_ENTRIES = 16
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // host axi4-lite slave
    input  logic                            i_host_awvalid,
    output logic                            o_host_awready,
    input  logic        [  LITE_ADDR_W-1:0] i_host_awaddr,
    input  logic        [              2:0] i_host_awprot,
    input  logic                            i_host_wvalid,
    output logic                            o_host_wready,
    input  logic        [  LITE_DATA_W-1:0] i_host_wdata,
    input  logic        [LITE_DATA_W/8-1:0] i_host_wstrb,
    output logic                            o_host_bvalid,
    input  logic                            i_host_bready,
    output logic        [              1:0] o_host_bresp,
    input  logic                            i_host_arvalid,
    output logic                            o_host_arready,
    input  logic        [  LITE_ADDR_W-1:0] i_host_araddr,
    input  logic        [              2:0] i_host_arprot,
    output logic                            o_host_rvalid,
    input  logic                            i_host_rready,
    output logic        [  LITE_DATA_W-1:0] o_host_rdata,
    output logic        [              1:0] o_host_rresp,
    // configuration out
    output queue_cfg_t                      o_queue_cfg      [ NUM_QUEUES],
    output tenant_cfg_t                     o_tenant_cfg     [NUM_TENANTS],
    output logic                            o_engine_enable,
    output logic        [   NUM_QUEUES-1:0] o_abort_req,
    output logic        [  NUM_TENANTS-1:0] o_treset_start,
    output logic        [     WEIGHT_W-1:0] o_inline_weight,
    output tenant_t                         o_inline_tenant,
    // state in
    input  ring_idx_t                       i_sq_head        [ NUM_QUEUES],
    input  ring_idx_t                       i_cq_tail        [ NUM_QUEUES],
    input  logic        [   NUM_QUEUES-1:0] i_queue_idle,
    input  logic                            i_inline_idle,
    input  logic        [   NUM_QUEUES-1:0] i_queue_error,
    input  logic        [   NUM_QUEUES-1:0] i_abort_done,
    input  logic                            i_cq_post_valid,
    input  queue_t                          i_cq_post_queue,
    input  logic        [              4:0] i_cq_post_count,
    input  logic        [  NUM_TENANTS-1:0] i_treset_active,
    input  logic        [  NUM_TENANTS-1:0] i_treset_done,
    input  logic        [   NUM_QUEUES-1:0] i_queue_clear,
    input  logic                            i_log_valid,
    input  log_event_t                      i_log,
    input  logic        [   NUM_QUEUES-1:0] i_log_drop_queues,
    // interrupts
    output logic        [   NUM_QUEUES-1:0] o_irq,
    output logic                            o_err_irq
);

  import vb_axil_pkg::*;
  import vb_csr_pkg::*;

  localparam int unsigned QUEUE_ERROR_W = 2 * LITE_DATA_W;

  // register side of the slave
  logic                            wr_valid;
  logic        [  LITE_ADDR_W-1:0] wr_addr;
  word_t                           wr_data;
  logic        [  LITE_STRB_W-1:0] wr_strb;
  logic                            wr_error;
  logic                            rd_valid;
  logic        [  LITE_ADDR_W-1:0] rd_addr;
  word_t                           rd_data;
  logic                            rd_error;
  csr_decode_t                     wr_decode;
  csr_decode_t                     rd_decode;

  // per-queue and per-tenant ports
  word_t                           queue_rd_data     [  NUM_QUEUES];
  word_t                           tenant_rd_data    [ NUM_TENANTS];
  word_t                           global_words      [GLOBAL_WORDS];
  logic        [   NUM_QUEUES-1:0] queue_rd_select;
  logic        [  NUM_TENANTS-1:0] tenant_rd_select;
  word_t                           queue_rd_merged;
  word_t                           tenant_rd_merged;
  logic        [   NUM_QUEUES-1:0] queue_ignored;
  logic        [              4:0] queue_post_count  [  NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0] queue_resetting;

  // global registers
  logic                            engine_enable_r;
  logic                            engine_enable_nxt;
  logic        [     IRQ_BITS-1:0] irq_status_r;
  logic        [     IRQ_BITS-1:0] irq_status_nxt;
  logic        [     IRQ_BITS-1:0] irq_set;
  logic        [     IRQ_BITS-1:0] irq_enable_r;
  logic        [     IRQ_BITS-1:0] irq_enable_nxt;
  logic        [  NUM_TENANTS-1:0] treset_done_r;
  logic        [  NUM_TENANTS-1:0] treset_done_nxt;
  logic        [     WEIGHT_W-1:0] inline_weight_r;
  logic        [     WEIGHT_W-1:0] inline_weight_nxt;
  tenant_t                         inline_tenant_r;
  tenant_t                         inline_tenant_nxt;
  logic                            overflow_r;
  logic                            overflow_nxt;
  logic        [QUEUE_ERROR_W-1:0] queue_error_bits;
  logic        [   NUM_QUEUES-1:0] error_logged;
  logic        [   NUM_QUEUES-1:0] error_logged_r;
  logic        [   NUM_QUEUES-1:0] error_logged_nxt;
  logic        [   NUM_QUEUES-1:0] error_view;

  // error log
  logic                            ignored_valid_r;
  log_event_t                      ignored_event_r;
  logic                            log_push_valid    [           2];
  log_event_t                      log_push          [           2];
  logic                            log_drop;
  logic                            log_pop;
  log_event_t                      log_head;
  logic        [  LOG_COUNT_W-1:0] log_count;
  logic                            status_read;
  logic                            overflow_event;

  // host port
  vb_axil_slave #(
      .ADDR_WIDTH(LITE_ADDR_W)
  ) u_slave (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_awvalid (i_host_awvalid),
      .o_awready (o_host_awready),
      .i_awaddr  (i_host_awaddr),
      .i_wvalid  (i_host_wvalid),
      .o_wready  (o_host_wready),
      .i_wdata   (i_host_wdata),
      .i_wstrb   (i_host_wstrb),
      .o_bvalid  (o_host_bvalid),
      .i_bready  (i_host_bready),
      .o_bresp   (o_host_bresp),
      .i_arvalid (i_host_arvalid),
      .o_arready (o_host_arready),
      .i_araddr  (i_host_araddr),
      .o_rvalid  (o_host_rvalid),
      .i_rready  (i_host_rready),
      .o_rdata   (o_host_rdata),
      .o_rresp   (o_host_rresp),
      .o_wr_valid(wr_valid),
      .o_wr_addr (wr_addr),
      .o_wr_data (wr_data),
      .o_wr_strb (wr_strb),
      .i_wr_error(wr_error),
      .o_rd_valid(rd_valid),
      .o_rd_addr (rd_addr),
      .i_rd_data (rd_data),
      .i_rd_error(rd_error)
  );

  // protection bits carry no meaning for this block, and the two low address
  // bits are ignored
  logic unused_bits;
  assign unused_bits = ^{i_host_awprot, i_host_arprot, wr_addr[1:0], rd_addr[1:0]};

  // decode
  assign wr_decode = decode_address(wr_addr[LITE_ADDR_W-1:2], NUM_QUEUES);
  assign rd_decode = decode_address(rd_addr[LITE_ADDR_W-1:2], NUM_QUEUES);
  assign wr_error = !(wr_decode.global_hit || wr_decode.queue_hit || wr_decode.tenant_hit);
  assign rd_error = !(rd_decode.global_hit || rd_decode.queue_hit || rd_decode.tenant_hit);

  // completion counts steered to their queue, and the reset state of each
  // queue's tenant
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_post_count[q] = '0;
      if (i_cq_post_valid && i_cq_post_queue == queue_t'(q)) begin
        queue_post_count[q] = i_cq_post_count;
      end
      queue_resetting[q] = i_treset_active[o_queue_cfg[q].tenant];
    end
  end

  // queues
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    vb_csr_queue u_queue (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_wr_valid   (wr_valid && wr_decode.queue_hit && wr_decode.queue == queue_t'(q)),
        .i_wr_reg     (wr_decode.queue_reg),
        .i_wr_data    (wr_data),
        .i_wr_strb    (wr_strb),
        .o_wr_ignored (queue_ignored[q]),
        .i_rd_reg     (rd_decode.queue_reg),
        .o_rd_data    (queue_rd_data[q]),
        .i_idle       (i_queue_idle[q]),
        .i_error      (error_view[q]),
        .i_sq_head    (i_sq_head[q]),
        .i_cq_tail    (i_cq_tail[q]),
        .i_abort_done (i_abort_done[q]),
        .i_queue_clear(i_queue_clear[q]),
        .i_resetting  (queue_resetting[q]),
        .i_post_count (queue_post_count[q]),
        .o_cfg        (o_queue_cfg[q]),
        .o_abort_req  (o_abort_req[q]),
        .o_irq        (o_irq[q])
    );
  end

  // tenants
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    vb_csr_tenant #(
        .NUM_QUEUES   (NUM_QUEUES),
        .NUM_PIPES    (NUM_PIPES),
        .NUM_JOBS     (NUM_JOBS),
        .CACHE_ENTRIES(CACHE_ENTRIES)
    ) u_tenant (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_wr_valid     (wr_valid && wr_decode.tenant_hit && wr_decode.tenant == tenant_t'(t)),
        .i_wr_reg       (wr_decode.tenant_reg),
        .i_wr_data      (wr_data[BUF_BYTES_W-1:0]),
        .i_wr_strb      (wr_strb),
        .i_rd_reg       (rd_decode.tenant_reg),
        .o_rd_data      (tenant_rd_data[t]),
        .i_treset_active(i_treset_active[t]),
        .o_treset_start (o_treset_start[t]),
        .o_cfg          (o_tenant_cfg[t])
    );
  end

  // dropped configuration writes, logged one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ignored_valid_r <= 1'b0;
      ignored_event_r <= '0;
    end else begin
      ignored_valid_r <= wr_valid && wr_decode.queue_hit && (queue_ignored != '0);
      ignored_event_r.code <= LOG_CFG_IGNORED;
      ignored_event_r.queue <= wr_decode.queue;
      ignored_event_r.detail <= 16'({wr_decode.queue_reg, 2'b00});
    end
  end

  // error log, a LOG_NONE event only reports a drop upstream
  assign log_push_valid[0] = i_log_valid && (i_log.code != LOG_NONE);
  assign log_push[0] = i_log;
  assign log_push_valid[1] = ignored_valid_r;
  assign log_push[1] = ignored_event_r;
  assign log_pop = rd_valid && rd_decode.global_hit && (rd_decode.global_reg == GREG_LOG_POP);
  assign status_read = rd_valid && rd_decode.global_hit &&
      (rd_decode.global_reg == GREG_LOG_STATUS);
  assign overflow_event = log_drop || (i_log_valid && (i_log.code == LOG_NONE));

  vb_csr_log u_log (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(log_push_valid),
      .i_push      (log_push),
      .o_drop      (log_drop),
      .i_pop       (log_pop),
      .o_head      (log_head),
      .o_count     (log_count)
  );

  // The error state goes to the registers only once the log has taken the
  // event that set it or counted it as lost, so software that sees the error
  // finds its entry. The engine has stopped the queue already.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      error_logged[q] = 1'b0;
      if (i_log_valid && (i_log.code == LOG_DESC_READ || i_log.code == LOG_CMPL_WRITE)) begin
        error_logged[q] = i_log.queue == queue_t'(q);
      end
      if (i_log_valid && (i_log.code == LOG_NONE)) begin
        error_logged[q] = i_log_drop_queues[q];
      end
    end
  end

  assign error_logged_nxt = i_queue_error & (error_logged_r | error_logged);
  assign error_view = i_queue_error & error_logged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_logged_r <= '0;
    end else begin
      error_logged_r <= error_logged_nxt;
    end
  end

  // interrupt sources
  always_comb begin
    irq_set = '0;
    if (i_log_valid && (i_log.code == LOG_NONE) && (i_log_drop_queues != '0)) begin
      irq_set[IRQ_QUEUE_ERROR] = 1'b1;
    end
    if (i_log_valid) begin
      unique case (i_log.code)
        LOG_DESC_READ, LOG_CMPL_WRITE: irq_set[IRQ_QUEUE_ERROR] = 1'b1;
        LOG_UNEXPECTED_R, LOG_UNEXPECTED_B: irq_set[IRQ_UNEXPECTED_ID] = 1'b1;
        LOG_CFG_IGNORED: irq_set[IRQ_CFG_IGNORED] = 1'b1;
        default: begin
        end
      endcase
    end
    if (ignored_valid_r) begin
      irq_set[IRQ_CFG_IGNORED] = 1'b1;
    end
    if (i_treset_done != '0) begin
      irq_set[IRQ_TENANT_RESET_DONE] = 1'b1;
    end
    if (overflow_event) begin
      irq_set[IRQ_LOG_OVERFLOW] = 1'b1;
    end
  end

  // global registers, hardware sets win over software clears
  always_comb begin
    // only the fields of the written register are used
    /* verilator lint_off UNUSEDSIGNAL */
    word_t merged;
    word_t clear_mask;
    /* verilator lint_on UNUSEDSIGNAL */
    merged = apply_strobe(global_words[wr_decode.global_reg], wr_data, wr_strb);
    clear_mask = wr_data & strobe_mask(wr_strb);
    engine_enable_nxt = engine_enable_r;
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    treset_done_nxt = treset_done_r;
    inline_weight_nxt = inline_weight_r;
    inline_tenant_nxt = inline_tenant_r;
    overflow_nxt = overflow_r;

    if (wr_valid && wr_decode.global_hit) begin
      unique case (wr_decode.global_reg)
        GREG_CTRL: engine_enable_nxt = merged[0];
        GREG_IRQ_STATUS: irq_status_nxt = irq_status_r & ~clear_mask[IRQ_BITS-1:0];
        GREG_IRQ_ENABLE: irq_enable_nxt = merged[IRQ_BITS-1:0];
        GREG_TRESET_DONE: treset_done_nxt = treset_done_r & ~clear_mask[NUM_TENANTS-1:0];
        GREG_INLINE_CFG: begin
          inline_weight_nxt = merged[WEIGHT_W-1:0];
          inline_tenant_nxt = merged[16+:TENANT_W];
        end
        default: begin
        end
      endcase
    end
    if (status_read) begin
      overflow_nxt = 1'b0;
    end

    irq_status_nxt  = irq_status_nxt | irq_set;
    treset_done_nxt = treset_done_nxt | i_treset_done;
    if (overflow_event) begin
      overflow_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_enable_r <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      treset_done_r <= '0;
      inline_weight_r <= '0;
      inline_tenant_r <= '0;
      overflow_r <= 1'b0;
    end else begin
      engine_enable_r <= engine_enable_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      treset_done_r <= treset_done_nxt;
      inline_weight_r <= inline_weight_nxt;
      inline_tenant_r <= inline_tenant_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  assign o_engine_enable = engine_enable_r;
  assign o_inline_weight = inline_weight_r;
  assign o_inline_tenant = inline_tenant_r;
  assign o_err_irq = (irq_status_r & irq_enable_r) != '0;

  // global read view
  assign queue_error_bits = QUEUE_ERROR_W'(error_view);

  always_comb begin
    for (int w = 0; w < GLOBAL_WORDS; w++) begin
      global_words[w] = '0;
    end
    global_words[GREG_ID] = CSR_ID_VALUE;
    global_words[GREG_PARAMS][7:0] = 8'(NUM_QUEUES);
    global_words[GREG_PARAMS][11:8] = 4'(NUM_PIPES);
    global_words[GREG_PARAMS][26:16] = 11'(NUM_KEY_SLOTS);
    global_words[GREG_CTRL][0] = engine_enable_r;
    global_words[GREG_STATUS][0] = &i_queue_idle;
    global_words[GREG_IRQ_STATUS][IRQ_BITS-1:0] = irq_status_r;
    global_words[GREG_IRQ_ENABLE][IRQ_BITS-1:0] = irq_enable_r;
    global_words[GREG_LOG_STATUS][LOG_COUNT_W-1:0] = log_count;
    global_words[GREG_LOG_STATUS][8] = overflow_r;
    global_words[GREG_LOG_POP] = {log_head.detail, 2'b00, log_head.queue, log_head.code};
    global_words[GREG_QUEUE_ERROR_LO] = queue_error_bits[0+:LITE_DATA_W];
    global_words[GREG_QUEUE_ERROR_HI] = queue_error_bits[LITE_DATA_W+:LITE_DATA_W];
    global_words[GREG_TRESET_DONE][NUM_TENANTS-1:0] = treset_done_r;
    global_words[GREG_INLINE_CFG][WEIGHT_W-1:0] = inline_weight_r;
    global_words[GREG_INLINE_CFG][16+:TENANT_W] = inline_tenant_r;
    global_words[GREG_INLINE_STATUS][0] = i_inline_idle;
  end

  // read mux, the word in every queue and tenant and then the block
  always_comb begin
    queue_rd_merged = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_rd_select[q] = rd_decode.queue_hit && rd_decode.queue == queue_t'(q);
      queue_rd_merged = queue_rd_merged | (queue_rd_data[q] & {LITE_DATA_W{queue_rd_select[q]}});
    end
    tenant_rd_merged = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_rd_select[t] = rd_decode.tenant_hit && rd_decode.tenant == tenant_t'(t);
      tenant_rd_merged = tenant_rd_merged |
          (tenant_rd_data[t] & {LITE_DATA_W{tenant_rd_select[t]}});
    end

    rd_data = queue_rd_merged | tenant_rd_merged;
    if (rd_decode.global_hit) begin
      rd_data = global_words[rd_decode.global_reg];
    end
  end

`ifndef SYNTHESIS
  a_overflow_sets_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      overflow_event |=> irq_status_r[IRQ_LOG_OVERFLOW] && overflow_r);
  a_ignored_only_on_queue_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_ignored != '0 |-> wr_valid && wr_decode.queue_hit && $onehot(
      queue_ignored
  ));
  a_treset_done_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_treset_done != '0 |=> (treset_done_r & $past(
      i_treset_done
  )) == $past(
      i_treset_done
  ) && irq_status_r[IRQ_TENANT_RESET_DONE]);
  a_err_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_irq == ((irq_status_r & irq_enable_r) != '0));
  a_log_event_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_log_valid |-> !$isunknown(i_log));
  a_post_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cq_post_valid |-> 32'(i_cq_post_queue) < NUM_QUEUES && i_cq_post_count <= 5'd16);
  // a queue error shows only with its entry in the log or counted as lost
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_error_view
    logic queue_event;
    logic queue_event_r;

    assign queue_event = i_log_valid && ((i_log.code == LOG_NONE) ? i_log_drop_queues[q] :
        (i_log.code == LOG_DESC_READ || i_log.code == LOG_CMPL_WRITE) &&
        (i_log.queue == queue_t'(q)));

    always_ff @(posedge i_clk) begin
      queue_event_r <= queue_event;
    end

    a_error_view_after_log :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        error_view[q]
    ) |-> queue_event_r && irq_status_r[IRQ_QUEUE_ERROR] && (overflow_r || (log_count != '0)));
  end
  a_error_view_within_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (error_view & ~i_queue_error) == '0);
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_cq_post_valid, i_log_valid, i_treset_done, i_abort_done, i_queue_clear}
  ));
`endif

endmodule
