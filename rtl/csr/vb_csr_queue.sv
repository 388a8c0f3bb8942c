module vb_csr_queue
  import vb_pkg::*;
  import vb_axil_pkg::*;
  import vb_csr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // register write, already decoded to this queue
    input  logic                         i_wr_valid,
    input  queue_reg_e                   i_wr_reg,
    input  word_t                        i_wr_data,
    input  logic       [LITE_STRB_W-1:0] i_wr_strb,
    output logic                         o_wr_ignored,
    // state from the descriptor engine and the reset controller
    input  logic                         i_idle,
    input  logic                         i_error,
    input  ring_idx_t                    i_sq_head,
    input  ring_idx_t                    i_cq_tail,
    input  logic                         i_abort_done,
    input  logic                         i_queue_clear,
    input  logic       [NUM_TENANTS-1:0] i_treset_active,
    input  logic                         i_post_valid,
    input  logic       [            4:0] i_post_count,
    // outputs
    output queue_cfg_t                   o_cfg,
    output logic                         o_abort_req,
    output logic                         o_irq,
    output word_t                        o_words        [QUEUE_WORDS]
);

  localparam int unsigned BASE_LOW_BITS = 8;
  localparam int unsigned BASE_W = ADDR_W - BASE_LOW_BITS;
  localparam int unsigned COAL_COUNT_W = 9;
  localparam int unsigned TIMER_W = 16;

  // configuration
  logic      [      BASE_W-1:0] sq_base_r;
  logic      [      BASE_W-1:0] sq_base_nxt;
  logic      [      BASE_W-1:0] cq_base_r;
  logic      [      BASE_W-1:0] cq_base_nxt;
  logic      [             3:0] sq_log2_r;
  logic      [             3:0] sq_log2_nxt;
  logic      [             3:0] cq_log2_r;
  logic      [             3:0] cq_log2_nxt;
  tenant_t                      tenant_r;
  tenant_t                      tenant_nxt;
  logic      [    WEIGHT_W-1:0] weight_r;
  logic      [    WEIGHT_W-1:0] weight_nxt;
  logic                         enable_r;
  logic                         enable_nxt;
  logic                         irq_enable_r;
  logic                         irq_enable_nxt;
  logic                         abort_r;
  logic                         abort_nxt;
  ring_idx_t                    sq_tail_r;
  ring_idx_t                    sq_tail_nxt;
  ring_idx_t                    cq_head_r;
  ring_idx_t                    cq_head_nxt;
  logic      [             7:0] coal_threshold_r;
  logic      [             7:0] coal_threshold_nxt;
  logic      [     TIMER_W-1:0] coal_timeout_r;
  logic      [     TIMER_W-1:0] coal_timeout_nxt;

  // interrupt state
  logic                         pending_r;
  logic                         pending_nxt;
  logic      [COAL_COUNT_W-1:0] coal_count_r;
  logic      [COAL_COUNT_W-1:0] coal_count_nxt;
  logic                         timer_run_r;
  logic                         timer_run_nxt;
  logic      [     TIMER_W-1:0] timer_r;
  logic      [     TIMER_W-1:0] timer_nxt;

  // write decode
  word_t                        merged             [QUEUE_WORDS];
  logic                         cfg_writable;
  logic                         enable_rising;
  logic                         ctrl_refused;
  logic                         post;
  logic      [COAL_COUNT_W-1:0] coal_sum;
  logic      [COAL_COUNT_W-1:0] coal_target;
  logic                         count_fire;
  logic                         timer_fire;
  ring_idx_t                    sq_mask;
  ring_idx_t                    cq_mask;

  assign cfg_writable = !enable_r && i_idle;
  function automatic ring_idx_t ring_mask(input logic [3:0] log2);
    return ring_idx_t'((17'd1 << log2) - 17'd1);
  endfunction

  assign sq_mask = ring_mask(sq_log2_r);
  assign cq_mask = ring_mask(cq_log2_r);
  for (genvar w = 0; w < QUEUE_WORDS; w++) begin : g_merge
    assign merged[w] = apply_strobe(o_words[w], i_wr_data, i_wr_strb);
  end

  // A rising enable is refused unless the queue is idle and no abort is
  // pending, because the descriptor engine zeroes its pointers on that edge.
  assign enable_rising = merged[QREG_CTRL][0] && !enable_r;
  assign ctrl_refused  = enable_rising && !(i_idle && !abort_r);

  always_comb begin
    o_wr_ignored = 1'b0;
    if (i_wr_valid) begin
      unique case (i_wr_reg)
        QREG_SQ_BASE_LO, QREG_SQ_BASE_HI, QREG_CQ_BASE_LO, QREG_CQ_BASE_HI, QREG_RING_SIZE,
            QREG_TENANT: begin
          o_wr_ignored = !cfg_writable;
        end
        QREG_CTRL: begin
          o_wr_ignored = ctrl_refused;
        end
        default: begin
          o_wr_ignored = 1'b0;
        end
      endcase
    end
  end

  // coalescing
  assign post = i_post_valid && enable_r && (i_post_count != '0);
  assign coal_sum = coal_count_r + COAL_COUNT_W'(i_post_count);
  assign coal_target = (coal_threshold_r == '0) ? COAL_COUNT_W'(1) : COAL_COUNT_W'(coal_threshold_r);
  assign count_fire = post && (coal_sum >= coal_target);
  assign timer_fire = timer_run_r && (coal_timeout_r != '0) && (timer_r >= coal_timeout_r);

  // next state
  always_comb begin
    sq_base_nxt = sq_base_r;
    cq_base_nxt = cq_base_r;
    sq_log2_nxt = sq_log2_r;
    cq_log2_nxt = cq_log2_r;
    tenant_nxt = tenant_r;
    weight_nxt = weight_r;
    enable_nxt = enable_r;
    irq_enable_nxt = irq_enable_r;
    abort_nxt = abort_r;
    sq_tail_nxt = sq_tail_r;
    cq_head_nxt = cq_head_r;
    coal_threshold_nxt = coal_threshold_r;
    coal_timeout_nxt = coal_timeout_r;
    pending_nxt = pending_r;
    coal_count_nxt = coal_count_r;
    timer_run_nxt = timer_run_r;
    timer_nxt = timer_r;

    // interrupt count and timer
    if (count_fire || timer_fire) begin
      pending_nxt = 1'b1;
      coal_count_nxt = '0;
      timer_run_nxt = 1'b0;
      timer_nxt = '0;
    end else begin
      if (post) begin
        coal_count_nxt = coal_sum;
      end
      if (timer_run_r) begin
        if (coal_timeout_r == '0) begin
          timer_run_nxt = 1'b0;
          timer_nxt = '0;
        end else begin
          timer_nxt = timer_r + 1'b1;
        end
      end else if (post && coal_timeout_r != '0) begin
        timer_run_nxt = 1'b1;
        timer_nxt = TIMER_W'(1);
      end
    end

    // software write
    if (i_wr_valid && !o_wr_ignored) begin
      unique case (i_wr_reg)
        QREG_SQ_BASE_LO:
        sq_base_nxt[31-BASE_LOW_BITS:0] = merged[QREG_SQ_BASE_LO][31:BASE_LOW_BITS];
        QREG_SQ_BASE_HI: sq_base_nxt[BASE_W-1-:32] = merged[QREG_SQ_BASE_HI];
        QREG_CQ_BASE_LO:
        cq_base_nxt[31-BASE_LOW_BITS:0] = merged[QREG_CQ_BASE_LO][31:BASE_LOW_BITS];
        QREG_CQ_BASE_HI: cq_base_nxt[BASE_W-1-:32] = merged[QREG_CQ_BASE_HI];
        QREG_RING_SIZE: begin
          // Sizes run from 1 to 15, so a written zero is kept as one. The
          // stored doorbells are cut to the new size.
          sq_log2_nxt = (merged[QREG_RING_SIZE][3:0] == '0) ? 4'd1 : merged[QREG_RING_SIZE][3:0];
          cq_log2_nxt = (merged[QREG_RING_SIZE][11:8] == '0) ? 4'd1 : merged[QREG_RING_SIZE][11:8];
          sq_tail_nxt = sq_tail_r & ring_mask(sq_log2_nxt);
          cq_head_nxt = cq_head_r & ring_mask(cq_log2_nxt);
        end
        QREG_TENANT: tenant_nxt = merged[QREG_TENANT][TENANT_W-1:0];
        QREG_WEIGHT: weight_nxt = merged[QREG_WEIGHT][WEIGHT_W-1:0];
        QREG_CTRL: begin
          enable_nxt = merged[QREG_CTRL][0];
          irq_enable_nxt = merged[QREG_CTRL][1];
          if (i_wr_strb[0] && i_wr_data[2]) begin
            abort_nxt = 1'b1;
          end
          if (enable_rising) begin
            sq_tail_nxt = '0;
            cq_head_nxt = '0;
            coal_count_nxt = '0;
            timer_run_nxt = 1'b0;
            timer_nxt = '0;
          end
        end
        QREG_SQ_TAIL: sq_tail_nxt = merged[QREG_SQ_TAIL][RING_IDX_W-1:0] & sq_mask;
        QREG_CQ_HEAD: cq_head_nxt = merged[QREG_CQ_HEAD][RING_IDX_W-1:0] & cq_mask;
        QREG_IRQ_COAL: begin
          coal_threshold_nxt = merged[QREG_IRQ_COAL][7:0];
          coal_timeout_nxt   = merged[QREG_IRQ_COAL][31:16];
        end
        QREG_IRQ_STATUS: begin
          if (i_wr_strb[0] && i_wr_data[0] && !(count_fire || timer_fire)) begin
            pending_nxt = 1'b0;
          end
        end
        default: begin
        end
      endcase
    end

    // abort end and tenant reset end
    if (i_abort_done) begin
      abort_nxt  = 1'b0;
      enable_nxt = 1'b0;
    end
    if (i_queue_clear) begin
      enable_nxt = 1'b0;
      abort_nxt = 1'b0;
      sq_tail_nxt = '0;
      cq_head_nxt = '0;
      coal_count_nxt = '0;
      timer_run_nxt = 1'b0;
      timer_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_base_r <= '0;
      cq_base_r <= '0;
      sq_log2_r <= 4'd1;
      cq_log2_r <= 4'd1;
      tenant_r <= '0;
      weight_r <= WEIGHT_W'(1);
      enable_r <= 1'b0;
      irq_enable_r <= 1'b0;
      abort_r <= 1'b0;
      sq_tail_r <= '0;
      cq_head_r <= '0;
      coal_threshold_r <= '0;
      coal_timeout_r <= '0;
      pending_r <= 1'b0;
      coal_count_r <= '0;
      timer_run_r <= 1'b0;
      timer_r <= '0;
    end else begin
      sq_base_r <= sq_base_nxt;
      cq_base_r <= cq_base_nxt;
      sq_log2_r <= sq_log2_nxt;
      cq_log2_r <= cq_log2_nxt;
      tenant_r <= tenant_nxt;
      weight_r <= weight_nxt;
      enable_r <= enable_nxt;
      irq_enable_r <= irq_enable_nxt;
      abort_r <= abort_nxt;
      sq_tail_r <= sq_tail_nxt;
      cq_head_r <= cq_head_nxt;
      coal_threshold_r <= coal_threshold_nxt;
      coal_timeout_r <= coal_timeout_nxt;
      pending_r <= pending_nxt;
      coal_count_r <= coal_count_nxt;
      timer_run_r <= timer_run_nxt;
      timer_r <= timer_nxt;
    end
  end

  // configuration out, a zero weight counts as one
  always_comb begin
    o_cfg = '0;
    o_cfg.enable = enable_r;
    o_cfg.irq_enable = irq_enable_r;
    o_cfg.sq_base = {sq_base_r, BASE_LOW_BITS'(0)};
    o_cfg.cq_base = {cq_base_r, BASE_LOW_BITS'(0)};
    o_cfg.sq_log2 = sq_log2_r;
    o_cfg.cq_log2 = cq_log2_r;
    o_cfg.tenant = tenant_r;
    o_cfg.weight = (weight_r == '0) ? WEIGHT_W'(1) : weight_r;
    o_cfg.sq_tail = sq_tail_r;
    o_cfg.cq_head = cq_head_r;
  end

  assign o_abort_req = abort_r;
  assign o_irq = pending_r && irq_enable_r;

  // read view
  always_comb begin
    for (int w = 0; w < QUEUE_WORDS; w++) begin
      o_words[w] = '0;
    end
    o_words[QREG_SQ_BASE_LO] = {sq_base_r[31-BASE_LOW_BITS:0], BASE_LOW_BITS'(0)};
    o_words[QREG_SQ_BASE_HI] = sq_base_r[BASE_W-1-:32];
    o_words[QREG_CQ_BASE_LO] = {cq_base_r[31-BASE_LOW_BITS:0], BASE_LOW_BITS'(0)};
    o_words[QREG_CQ_BASE_HI] = cq_base_r[BASE_W-1-:32];
    o_words[QREG_RING_SIZE][3:0] = sq_log2_r;
    o_words[QREG_RING_SIZE][11:8] = cq_log2_r;
    o_words[QREG_TENANT][TENANT_W-1:0] = tenant_r;
    o_words[QREG_WEIGHT][WEIGHT_W-1:0] = weight_r;
    o_words[QREG_CTRL][2:0] = {abort_r, irq_enable_r, enable_r};
    o_words[QREG_STATUS][4:0] = {i_treset_active[tenant_r], abort_r, i_error, i_idle, enable_r};
    o_words[QREG_SQ_TAIL][RING_IDX_W-1:0] = sq_tail_r;
    o_words[QREG_SQ_HEAD][RING_IDX_W-1:0] = i_sq_head;
    o_words[QREG_CQ_HEAD][RING_IDX_W-1:0] = cq_head_r;
    o_words[QREG_CQ_TAIL][RING_IDX_W-1:0] = i_cq_tail;
    o_words[QREG_IRQ_COAL] = {coal_timeout_r, 8'd0, coal_threshold_r};
    o_words[QREG_IRQ_STATUS][0] = pending_r;
  end

`ifndef SYNTHESIS
  a_sizes_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_log2_r != '0 && cq_log2_r != '0);
  a_doorbells_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sq_tail_r & ~sq_mask) == '0 && (cq_head_r & ~cq_mask) == '0);
  a_config_held_while_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(!enable_r && i_idle) |=> $stable(
      {sq_base_r, cq_base_r, sq_log2_r, cq_log2_r, tenant_r}
  ));
  a_enable_rise_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !enable_r && enable_nxt |-> i_idle && !abort_r);
  a_enable_rise_zeroes_doorbells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !enable_r && enable_nxt |=> sq_tail_r == '0 && cq_head_r == '0);
  a_coal_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coal_count_r < COAL_COUNT_W'(256));
  a_timer_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timer_run_r |-> timer_r <= coal_timeout_r || $changed(
      coal_timeout_r
  ));
  a_abort_clear_disables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort_done |=> !enable_r && !abort_r);
  a_queue_clear_zeroes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_queue_clear |=> !enable_r && sq_tail_r == '0 && cq_head_r == '0);
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_wr_valid, i_abort_done, i_queue_clear, i_post_valid, i_idle}
  ));
`endif

endmodule
