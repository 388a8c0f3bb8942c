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
    // register read, selected by queue in the top
    input  queue_reg_e                   i_rd_reg,
    output word_t                        o_rd_data,
    // state from the descriptor engine and the reset controller
    input  logic                         i_idle,
    input  logic                         i_error,
    input  ring_idx_t                    i_sq_head,
    input  ring_idx_t                    i_cq_tail,
    input  logic                         i_abort_done,
    input  logic                         i_queue_clear,
    input  logic                         i_resetting,
    // completions written for this queue, zero when none
    input  logic       [            4:0] i_post_count,
    // outputs
    output queue_cfg_t                   o_cfg,
    output logic                         o_abort_req,
    output logic                         o_irq
);

  localparam int unsigned BASE_LOW_BITS = 8;
  localparam int unsigned BASE_W = ADDR_W - BASE_LOW_BITS;
  localparam int unsigned BASE_LOW_W = LITE_DATA_W - BASE_LOW_BITS;
  localparam int unsigned COAL_COUNT_W = 9;
  localparam int unsigned TIMER_W = 16;

  // clock gates of the configuration, one per written byte
  localparam int unsigned BASE_BYTES = BASE_W / 8;
  localparam int unsigned BASE_LOW_BYTES = BASE_LOW_W / 8;
  localparam int unsigned GATE_SQ_BASE = 0;
  localparam int unsigned GATE_CQ_BASE = GATE_SQ_BASE + BASE_BYTES;
  localparam int unsigned GATE_SQ_SIZE = GATE_CQ_BASE + BASE_BYTES;
  localparam int unsigned GATE_CQ_SIZE = GATE_SQ_SIZE + 1;
  localparam int unsigned GATE_TENANT = GATE_CQ_SIZE + 1;
  localparam int unsigned GATE_WEIGHT = GATE_TENANT + 1;
  localparam int unsigned GATE_THRESHOLD = GATE_WEIGHT + 1;
  localparam int unsigned GATE_TIMEOUT = GATE_THRESHOLD + 1;
  localparam int unsigned GATES = GATE_TIMEOUT + TIMER_W / 8;

  // registers written only while the queue is disabled and idle
  localparam logic [QUEUE_WORDS-1:0] CFG_WORDS = QUEUE_WORDS'(
      (1 << QREG_SQ_BASE_LO) | (1 << QREG_SQ_BASE_HI) | (1 << QREG_CQ_BASE_LO) |
      (1 << QREG_CQ_BASE_HI) | (1 << QREG_RING_SIZE) | (1 << QREG_TENANT));

  // configuration
  logic      [       GATES-1:0] gate_enable;
  logic      [      BASE_W-1:0] sq_base_r;
  logic      [      BASE_W-1:0] cq_base_r;
  logic      [             3:0] sq_log2_r;
  logic      [             3:0] cq_log2_r;
  tenant_t                      tenant_r;
  logic      [    WEIGHT_W-1:0] weight_r;
  logic      [             7:0] coal_threshold_r;
  logic      [     TIMER_W-1:0] coal_timeout_r;

  // control and doorbells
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
  logic      [ QUEUE_WORDS-1:0] word_write;
  logic      [ QUEUE_WORDS-1:0] word_read;
  word_t                        load_data;
  word_t                        words              [QUEUE_WORDS];
  logic                         enable_written;
  logic                         irq_enable_written;
  ring_idx_t                    sq_tail_written;
  ring_idx_t                    cq_head_written;
  logic                         cfg_writable;
  logic                         enable_rising;
  logic                         ctrl_refused;
  logic      [             3:0] sq_log2_written;
  logic      [             3:0] cq_log2_written;
  logic      [             3:0] sq_log2_next;
  logic      [             3:0] cq_log2_next;
  logic                         post;
  logic      [COAL_COUNT_W-1:0] coal_sum;
  logic      [COAL_COUNT_W-1:0] coal_target;
  logic                         count_fire;
  logic                         timer_fire;
  ring_idx_t                    sq_mask;
  ring_idx_t                    cq_mask;

  function automatic ring_idx_t ring_mask(input logic [3:0] log2);
    return ring_idx_t'((17'd1 << log2) - 17'd1);
  endfunction

  always_comb begin
    for (int w = 0; w < QUEUE_WORDS; w++) begin
      word_write[w] = i_wr_valid && i_wr_reg == queue_reg_e'(w);
      word_read[w]  = i_rd_reg == queue_reg_e'(w);
    end
  end

  assign cfg_writable = !enable_r && i_idle;
  assign sq_mask = ring_mask(sq_log2_r);
  assign cq_mask = ring_mask(cq_log2_r);

  // A rising enable is refused unless the queue is idle and no abort is
  // pending, because the descriptor engine zeroes its pointers on that edge.
  assign enable_written = i_wr_strb[0] ? i_wr_data[0] : enable_r;
  assign irq_enable_written = i_wr_strb[0] ? i_wr_data[1] : irq_enable_r;
  assign sq_tail_written = ring_idx_t'(apply_strobe(words[QREG_SQ_TAIL], i_wr_data, i_wr_strb));
  assign cq_head_written = ring_idx_t'(apply_strobe(words[QREG_CQ_HEAD], i_wr_data, i_wr_strb));
  assign enable_rising = enable_written && !enable_r;
  assign ctrl_refused = enable_rising && !(i_idle && !abort_r);

  always_comb begin
    o_wr_ignored = 1'b0;
    if ((word_write & CFG_WORDS) != '0) begin
      o_wr_ignored = !cfg_writable;
    end
    if (word_write[QREG_CTRL]) begin
      o_wr_ignored = ctrl_refused;
    end
  end

  // clock gate enables
  always_comb begin
    gate_enable = '0;
    for (int b = 0; b < BASE_LOW_BYTES; b++) begin
      gate_enable[GATE_SQ_BASE+b] = word_write[QREG_SQ_BASE_LO] && i_wr_strb[b+1] && cfg_writable;
      gate_enable[GATE_CQ_BASE+b] = word_write[QREG_CQ_BASE_LO] && i_wr_strb[b+1] && cfg_writable;
    end
    for (int b = 0; b < LITE_STRB_W; b++) begin
      gate_enable[GATE_SQ_BASE+BASE_LOW_BYTES+b] = word_write[QREG_SQ_BASE_HI] && i_wr_strb[b] &&
          cfg_writable;
      gate_enable[GATE_CQ_BASE+BASE_LOW_BYTES+b] = word_write[QREG_CQ_BASE_HI] && i_wr_strb[b] &&
          cfg_writable;
    end
    gate_enable[GATE_SQ_SIZE] = word_write[QREG_RING_SIZE] && i_wr_strb[0] && cfg_writable;
    gate_enable[GATE_CQ_SIZE] = word_write[QREG_RING_SIZE] && i_wr_strb[1] && cfg_writable;
    gate_enable[GATE_TENANT] = word_write[QREG_TENANT] && i_wr_strb[0] && cfg_writable;
    gate_enable[GATE_WEIGHT] = word_write[QREG_WEIGHT] && i_wr_strb[0];
    gate_enable[GATE_THRESHOLD] = word_write[QREG_IRQ_COAL] && i_wr_strb[0];
    gate_enable[GATE_TIMEOUT] = word_write[QREG_IRQ_COAL] && i_wr_strb[2];
    gate_enable[GATE_TIMEOUT+1] = word_write[QREG_IRQ_COAL] && i_wr_strb[3];
    gate_enable = gate_enable | {GATES{!i_rst_n}};
  end

  // Gated registers load this data, which is zero in reset while every gate
  // is open, so most reset values need no term of their own. A size written
  // as zero is kept as one, which is also the reset value of the sizes.
  assign load_data = i_rst_n ? i_wr_data : '0;
  assign sq_log2_written = (load_data[3:0] == '0) ? 4'd1 : load_data[3:0];
  assign cq_log2_written = (load_data[11:8] == '0) ? 4'd1 : load_data[11:8];

  // base byte b is bits [8*b+15:8*b+8] of the ring address
  for (genvar b = 0; b < BASE_BYTES; b++) begin : g_base
    localparam int unsigned LANE = (b < BASE_LOW_BYTES) ? b + 1 : b - BASE_LOW_BYTES;

    vb_csr_gated_reg u_sq_byte (
        .i_clk (i_clk),
        .i_en  (gate_enable[GATE_SQ_BASE+b]),
        .i_data(load_data[8*LANE+:8]),
        .o_data(sq_base_r[8*b+:8])
    );

    vb_csr_gated_reg u_cq_byte (
        .i_clk (i_clk),
        .i_en  (gate_enable[GATE_CQ_BASE+b]),
        .i_data(load_data[8*LANE+:8]),
        .o_data(cq_base_r[8*b+:8])
    );
  end

  vb_csr_gated_reg #(
      .WIDTH($bits(sq_log2_r))
  ) u_sq_log2 (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_SQ_SIZE]),
      .i_data(sq_log2_written),
      .o_data(sq_log2_r)
  );

  vb_csr_gated_reg #(
      .WIDTH($bits(cq_log2_r))
  ) u_cq_log2 (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_CQ_SIZE]),
      .i_data(cq_log2_written),
      .o_data(cq_log2_r)
  );

  vb_csr_gated_reg #(
      .WIDTH(TENANT_W)
  ) u_tenant (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_TENANT]),
      .i_data(load_data[TENANT_W-1:0]),
      .o_data(tenant_r)
  );

  // weight resets to one
  vb_csr_gated_reg #(
      .WIDTH(WEIGHT_W)
  ) u_weight (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_WEIGHT]),
      .i_data({load_data[WEIGHT_W-1:1], load_data[0] || !i_rst_n}),
      .o_data(weight_r)
  );

  vb_csr_gated_reg u_threshold (
      .i_clk (i_clk),
      .i_en  (gate_enable[GATE_THRESHOLD]),
      .i_data(load_data[7:0]),
      .o_data(coal_threshold_r)
  );

  for (genvar b = 0; b < TIMER_W / 8; b++) begin : g_timeout
    vb_csr_gated_reg u_timeout_byte (
        .i_clk (i_clk),
        .i_en  (gate_enable[GATE_TIMEOUT+b]),
        .i_data(load_data[16+8*b+:8]),
        .o_data(coal_timeout_r[8*b+:8])
    );
  end

  // sizes after this write, for cutting the stored doorbells
  assign sq_log2_next = gate_enable[GATE_SQ_SIZE] ? sq_log2_written : sq_log2_r;
  assign cq_log2_next = gate_enable[GATE_CQ_SIZE] ? cq_log2_written : cq_log2_r;

  // coalescing
  assign post = enable_r && (i_post_count != '0);
  assign coal_sum = coal_count_r + COAL_COUNT_W'(i_post_count);
  assign coal_target = (coal_threshold_r == '0) ? COAL_COUNT_W'(1) : COAL_COUNT_W'(coal_threshold_r);
  assign count_fire = post && (coal_sum >= coal_target);
  assign timer_fire = timer_run_r && (coal_timeout_r != '0) && (timer_r >= coal_timeout_r);

  // next state
  always_comb begin
    enable_nxt = enable_r;
    irq_enable_nxt = irq_enable_r;
    abort_nxt = abort_r;
    sq_tail_nxt = sq_tail_r;
    cq_head_nxt = cq_head_r;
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
    if (word_write[QREG_RING_SIZE] && cfg_writable) begin
      sq_tail_nxt = sq_tail_r & ring_mask(sq_log2_next);
      cq_head_nxt = cq_head_r & ring_mask(cq_log2_next);
    end
    if (word_write[QREG_CTRL] && !ctrl_refused) begin
      enable_nxt = enable_written;
      irq_enable_nxt = irq_enable_written;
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
    if (word_write[QREG_SQ_TAIL]) begin
      sq_tail_nxt = sq_tail_written & sq_mask;
    end
    if (word_write[QREG_CQ_HEAD]) begin
      cq_head_nxt = cq_head_written & cq_mask;
    end
    if (word_write[QREG_IRQ_STATUS] && i_wr_strb[0] && i_wr_data[0] &&
        !(count_fire || timer_fire)) begin
      pending_nxt = 1'b0;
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
      enable_r <= 1'b0;
      irq_enable_r <= 1'b0;
      abort_r <= 1'b0;
      sq_tail_r <= '0;
      cq_head_r <= '0;
      pending_r <= 1'b0;
      coal_count_r <= '0;
      timer_run_r <= 1'b0;
      timer_r <= '0;
    end else begin
      enable_r <= enable_nxt;
      irq_enable_r <= irq_enable_nxt;
      abort_r <= abort_nxt;
      sq_tail_r <= sq_tail_nxt;
      cq_head_r <= cq_head_nxt;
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

  // register words
  always_comb begin
    for (int w = 0; w < QUEUE_WORDS; w++) begin
      words[w] = '0;
    end
    words[QREG_SQ_BASE_LO] = {sq_base_r[BASE_LOW_W-1:0], BASE_LOW_BITS'(0)};
    words[QREG_SQ_BASE_HI] = sq_base_r[BASE_W-1-:LITE_DATA_W];
    words[QREG_CQ_BASE_LO] = {cq_base_r[BASE_LOW_W-1:0], BASE_LOW_BITS'(0)};
    words[QREG_CQ_BASE_HI] = cq_base_r[BASE_W-1-:LITE_DATA_W];
    words[QREG_RING_SIZE][3:0] = sq_log2_r;
    words[QREG_RING_SIZE][11:8] = cq_log2_r;
    words[QREG_TENANT][TENANT_W-1:0] = tenant_r;
    words[QREG_WEIGHT][WEIGHT_W-1:0] = weight_r;
    words[QREG_CTRL][2:0] = {abort_r, irq_enable_r, enable_r};
    words[QREG_STATUS][4:0] = {i_resetting, abort_r, i_error, i_idle, enable_r};
    words[QREG_SQ_TAIL][RING_IDX_W-1:0] = sq_tail_r;
    words[QREG_SQ_HEAD][RING_IDX_W-1:0] = i_sq_head;
    words[QREG_CQ_HEAD][RING_IDX_W-1:0] = cq_head_r;
    words[QREG_CQ_TAIL][RING_IDX_W-1:0] = i_cq_tail;
    words[QREG_IRQ_COAL] = {coal_timeout_r, 8'd0, coal_threshold_r};
    words[QREG_IRQ_STATUS][0] = pending_r;
  end

  // read select, an and-or over the one-hot word
  always_comb begin
    o_rd_data = '0;
    for (int w = 0; w < QUEUE_WORDS; w++) begin
      o_rd_data = o_rd_data | (words[w] & {LITE_DATA_W{word_read[w]}});
    end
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
  a_no_write_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_wr_valid);
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_wr_valid, i_abort_done, i_queue_clear, i_idle}
  ));
`endif

endmodule
