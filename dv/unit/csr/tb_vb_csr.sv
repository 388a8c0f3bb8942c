module tb_vb_csr #(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_KEY_SLOTS = 1024,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned NUM_JOBS = 256,
    parameter int unsigned CACHE_ENTRIES = 16,
    parameter int RANDOM_ACCESSES = 3000,
    parameter int WATCHDOG_CYCLES = 400000
);

  import vb_pkg::*;
  import tb_axil_pkg::*;

  localparam logic [15:0] QUEUE_BASE = 16'h1000;
  localparam logic [15:0] TENANT_BASE = 16'h3000;

  // cap reset values of the specification, three quarters of each pool
  localparam int unsigned RESET_READ_TAGS = 48;
  localparam int unsigned RESET_BUF_BYTES = NUM_PIPES * 21504;
  localparam int unsigned RESET_JOBS = (3 * (NUM_JOBS - NUM_QUEUES) / 4 == 0) ? 1 :
      3 * (NUM_JOBS - NUM_QUEUES) / 4;
  localparam int unsigned RESET_CACHE = 3 * CACHE_ENTRIES / 4;

  // global registers
  localparam logic [15:0] G_ID = 16'h0000;
  localparam logic [15:0] G_PARAMS = 16'h0004;
  localparam logic [15:0] G_STATUS = 16'h000C;
  localparam logic [15:0] G_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] G_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] G_LOG_STATUS = 16'h0018;
  localparam logic [15:0] G_LOG_POP = 16'h001C;
  localparam logic [15:0] G_QUEUE_ERROR_LO = 16'h0020;
  localparam logic [15:0] G_QUEUE_ERROR_HI = 16'h0024;
  localparam logic [15:0] G_TRESET_DONE = 16'h0028;
  localparam logic [15:0] G_INLINE_CFG = 16'h002C;

  // queue registers
  localparam logic [5:0] Q_SQ_BASE_LO = 6'h00;
  localparam logic [5:0] Q_SQ_BASE_HI = 6'h04;
  localparam logic [5:0] Q_RING_SIZE = 6'h10;
  localparam logic [5:0] Q_TENANT = 6'h14;
  localparam logic [5:0] Q_WEIGHT = 6'h18;
  localparam logic [5:0] Q_CTRL = 6'h1C;
  localparam logic [5:0] Q_STATUS = 6'h20;
  localparam logic [5:0] Q_SQ_TAIL = 6'h24;
  localparam logic [5:0] Q_CQ_HEAD = 6'h2C;
  localparam logic [5:0] Q_IRQ_COAL = 6'h34;
  localparam logic [5:0] Q_IRQ_STATUS = 6'h38;

  // tenant registers
  localparam logic [4:0] T_RESET = 5'h18;

  logic                          clk;
  logic                          rst_n;

  // engine side of the register block
  queue_cfg_t                    queue_cfg       [ NUM_QUEUES];
  tenant_cfg_t                   tenant_cfg      [NUM_TENANTS];
  logic                          engine_enable;
  logic        [ NUM_QUEUES-1:0] abort_req;
  logic        [NUM_TENANTS-1:0] treset_start;
  logic        [   WEIGHT_W-1:0] inline_weight;
  tenant_t                       inline_tenant;
  logic                          inline_idle;
  ring_idx_t                     sq_head         [ NUM_QUEUES];
  ring_idx_t                     cq_tail         [ NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0] queue_idle;
  logic        [ NUM_QUEUES-1:0] queue_error;
  logic        [ NUM_QUEUES-1:0] abort_done;
  logic                          cq_post_valid;
  queue_t                        cq_post_queue;
  logic        [            4:0] cq_post_count;
  logic        [NUM_TENANTS-1:0] treset_active;
  logic        [NUM_TENANTS-1:0] treset_done;
  logic        [ NUM_QUEUES-1:0] queue_clear;
  logic                          log_valid;
  log_event_t                    log_in;
  logic        [ NUM_QUEUES-1:0] log_drop_queues;
  logic        [ NUM_QUEUES-1:0] irq;
  logic                          err_irq;

  tb_axil_if host_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  axil_master master;

  vb_csr #(
      .NUM_QUEUES   (NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES),
      .NUM_JOBS     (NUM_JOBS),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_host_awvalid   (host_bus.awvalid),
      .o_host_awready   (host_bus.awready),
      .i_host_awaddr    (host_bus.awaddr),
      .i_host_awprot    (host_bus.awprot),
      .i_host_wvalid    (host_bus.wvalid),
      .o_host_wready    (host_bus.wready),
      .i_host_wdata     (host_bus.wdata),
      .i_host_wstrb     (host_bus.wstrb),
      .o_host_bvalid    (host_bus.bvalid),
      .i_host_bready    (host_bus.bready),
      .o_host_bresp     (host_bus.bresp),
      .i_host_arvalid   (host_bus.arvalid),
      .o_host_arready   (host_bus.arready),
      .i_host_araddr    (host_bus.araddr),
      .i_host_arprot    (host_bus.arprot),
      .o_host_rvalid    (host_bus.rvalid),
      .i_host_rready    (host_bus.rready),
      .o_host_rdata     (host_bus.rdata),
      .o_host_rresp     (host_bus.rresp),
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
      .i_log            (log_in),
      .i_log_drop_queues(log_drop_queues),
      .o_irq            (irq),
      .o_err_irq        (err_irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // register model, written from the register tables
  typedef struct {
    logic [63:0] sq_base;
    logic [63:0] cq_base;
    logic [3:0]  sq_log2;
    logic [3:0]  cq_log2;
    logic [3:0]  tenant;
    logic [7:0]  weight;
    bit          enable;
    bit          irq_enable;
    bit          abort;
    logic [15:0] sq_tail;
    logic [15:0] cq_head;
    logic [7:0]  coal_count;
    logic [15:0] coal_timer;
    bit          pending;
    int          counted;
    bit          timer_running;
    int          timer;
  } queue_model_t;

  typedef struct {
    logic [7:0]  weight;
    logic [7:0]  cap_pipe;
    logic [6:0]  cap_tags;
    logic [19:0] cap_bytes;
    logic [8:0]  cap_jobs;
    logic [4:0]  cap_cache;
    bit          start;
  } tenant_model_t;

  queue_model_t                   queues              [ MAX_QUEUES];
  tenant_model_t                  tenants             [NUM_TENANTS];
  bit                             engine_enable_model;
  logic          [           4:0] irq_status_model;
  logic          [           4:0] irq_enable_model;
  logic          [          15:0] treset_done_model;
  logic          [           7:0] inline_weight_model;
  logic          [           3:0] inline_tenant_model;
  bit                             overflow_model;
  log_event_t                     log_model           [          $];
  bit                             ignored_pending;
  log_event_t                     ignored_event;
  bit                             ignored_pending_now;
  log_event_t                     ignored_event_now;
  bit                             start_next          [NUM_TENANTS];

  // A queue's error state shows once the log has taken or counted the event
  // that set it, and is forgotten when the error state ends.
  logic          [NUM_QUEUES-1:0] error_logged_model;

  // stubs of the descriptor engine and the reset controller
  int                             abort_countdown     [ NUM_QUEUES];
  int                             reset_countdown     [NUM_TENANTS];
  int                             idle_rate;
  int                             post_rate;
  int                             log_rate;
  int                             abort_delay_min;
  int                             abort_delay_max;
  int                             reset_delay_max;
  int                             cycle;
  int                             reset_delay_min;
  bit                             force_log_valid;
  log_event_t                     force_log;
  logic          [NUM_QUEUES-1:0] force_drop_queues;
  bit                             force_post_valid;
  queue_t                         force_post_queue;
  logic          [           4:0] force_post_count;

  // statistics
  int                             errors;
  int                             ignored_seen;
  int                             dropped_seen;
  int                             pops_seen;
  int                             count_fires;
  int                             timer_fires;
  int                             aborts_done;
  int                             resets_done;
  int                             resets;
  int                             slverr_seen;

  function automatic void fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    return result;
  endfunction

  function automatic logic [31:0] strobe_bits(input logic [31:0] data, input logic [3:0] strobe);
    return merge(32'd0, data, strobe);
  endfunction

  task automatic reset_model();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queues[q] = '{
          sq_base: '0,
          cq_base: '0,
          sq_log2: 4'd1,
          cq_log2: 4'd1,
          tenant: '0,
          weight: 8'd1,
          enable: 0,
          irq_enable: 0,
          abort: 0,
          sq_tail: '0,
          cq_head: '0,
          coal_count: '0,
          coal_timer: '0,
          pending: 0,
          counted: 0,
          timer_running: 0,
          timer: 0
      };
      abort_countdown[q] = -1;
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenants[t] = '{
          weight: 8'd1,
          cap_pipe: '0,
          cap_tags: 7'(RESET_READ_TAGS),
          cap_bytes: 20'(RESET_BUF_BYTES),
          cap_jobs: 9'(RESET_JOBS),
          cap_cache: 5'(RESET_CACHE),
          start: 0
      };
      reset_countdown[t] = -1;
    end
    engine_enable_model = 0;
    irq_status_model = '0;
    irq_enable_model = '0;
    treset_done_model = '0;
    inline_weight_model = '0;
    inline_tenant_model = '0;
    overflow_model = 0;
    error_logged_model = '0;
    log_model.delete();
    ignored_pending = 0;
    ignored_pending_now = 0;
    master.read_expected.delete();
    master.write_expected.delete();
  endtask

  // address decode of the map
  function automatic bit in_map(input logic [15:2] addr, output int kind, output logic [5:0] index,
                                output int offset);
    kind   = -1;
    index  = 0;
    offset = 0;
    if (addr[15:12] == 4'h0) begin
      kind   = 0;
      offset = int'(addr[11:2]) * 4;
      return offset <= 16'h30;
    end
    if (addr[15:12] == 4'h1) begin
      kind   = 1;
      index  = addr[11:6];
      offset = int'(addr[5:2]) * 4;
      return int'(index) < NUM_QUEUES && offset <= 16'h38;
    end
    if (addr[15:12] == 4'h3 && addr[11:9] == 3'd0) begin
      kind   = 2;
      index  = {2'b00, addr[8:5]};
      offset = int'(addr[4:2]) * 4;
      return offset <= 16'h18;
    end
    return 0;
  endfunction

  function automatic bit error_view_model(input queue_t q);
    return queue_error[int'(q)] && error_logged_model[int'(q)];
  endfunction

  function automatic logic [31:0] queue_read(input queue_t q, input int offset);
    queue_model_t m;
    m = queues[q];
    case (offset)
      'h00: return {m.sq_base[31:8], 8'd0};
      'h04: return m.sq_base[63:32];
      'h08: return {m.cq_base[31:8], 8'd0};
      'h0C: return m.cq_base[63:32];
      'h10: return {20'd0, m.cq_log2, 4'd0, m.sq_log2};
      'h14: return {28'd0, m.tenant};
      'h18: return {24'd0, m.weight};
      'h1C: return {29'd0, m.abort, m.irq_enable, m.enable};
      'h20:
      return {
        27'd0, treset_active[m.tenant], m.abort, error_view_model(q), queue_idle[int'(q)], m.enable
      };
      'h24: return {16'd0, m.sq_tail};
      'h28: return {16'd0, sq_head[int'(q)]};
      'h2C: return {16'd0, m.cq_head};
      'h30: return {16'd0, cq_tail[int'(q)]};
      'h34: return {m.coal_timer, 8'd0, m.coal_count};
      'h38: return {31'd0, m.pending};
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] tenant_read(input tenant_t t, input int offset);
    tenant_model_t m;
    m = tenants[t];
    case (offset)
      'h00: return {24'd0, m.weight};
      'h04: return {24'd0, m.cap_pipe};
      'h08: return {25'd0, m.cap_tags};
      'h0C: return {12'd0, m.cap_bytes};
      'h10: return {23'd0, m.cap_jobs};
      'h14: return {27'd0, m.cap_cache};
      'h18: return {31'd0, treset_active[t] || m.start};
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] global_read(input int offset);
    logic [63:0] errors_all;
    errors_all = 64'(queue_error & error_logged_model);
    case (offset)
      'h00: return 32'h5642_0100;
      'h04: return {5'd0, 11'(NUM_KEY_SLOTS), 4'd0, 4'(NUM_PIPES), 8'(NUM_QUEUES)};
      'h08: return {31'd0, engine_enable_model};
      'h0C: return {31'd0, &queue_idle};
      'h10: return {27'd0, irq_status_model};
      'h14: return {27'd0, irq_enable_model};
      'h18: return {23'd0, overflow_model, 3'd0, 5'(log_model.size())};
      'h1C: begin
        if (log_model.size() == 0) return '0;
        return {log_model[0].detail, 2'd0, log_model[0].queue, log_model[0].code};
      end
      'h20: return errors_all[31:0];
      'h24: return errors_all[63:32];
      'h28: return {16'd0, treset_done_model};
      'h2C: return {12'd0, inline_tenant_model, 8'd0, inline_weight_model};
      'h30: return {31'd0, inline_idle};
      default: return '0;
    endcase
  endfunction

  // a host read in the cycle the register block handles it
  task automatic model_read(input logic [15:2] addr, output bit popped, output bit status_read);
    response_t r;
    int kind;
    logic [5:0] index;
    int offset;
    popped = 0;
    status_read = 0;
    r.check_data = 1;
    r.resp = RESP_OKAY;
    r.data = '0;
    if (!in_map(addr, kind, index, offset)) begin
      r.resp = RESP_SLVERR;
    end else if (kind == 0) begin
      r.data = global_read(offset);
      popped = (offset == 'h1C);
      status_read = (offset == 'h18);
    end else if (kind == 1) begin
      r.data = queue_read(index, offset);
    end else begin
      r.data = tenant_read(index[3:0], offset);
    end
    master.read_expected.push_back(r);
  endtask

  // a host write in the cycle the register block handles it
  task automatic model_write(input logic [15:2] addr, input logic [31:0] data,
                             input logic [3:0] strb, inout logic [4:0] irq_clear,
                             inout logic [15:0] done_clear,
                             inout bit [NUM_QUEUES-1:0] pending_clear);
    int kind;
    logic [5:0] index;
    int offset;
    bit ok;
    logic [31:0] merged;
    ok = in_map(addr, kind, index, offset);
    master.write_expected.push_back('{data: '0, resp: ok ? RESP_OKAY : RESP_SLVERR,
                                    check_data: 1'b0});
    if (!ok) begin
      slverr_seen++;
      return;
    end

    if (kind == 0) begin
      merged = merge(global_read(offset), data, strb);
      case (offset)
        'h08: engine_enable_model = merged[0];
        'h10: irq_clear |= strobe_bits(data, strb) [4:0];
        'h14: irq_enable_model = merged[4:0];
        'h28: done_clear |= strobe_bits(data, strb) [15:0];
        'h2C: begin
          inline_weight_model = merged[7:0];
          inline_tenant_model = merged[19:16];
        end
        default: ;
      endcase
    end else if (kind == 1) begin
      queue_model_t m;
      bit writable;
      bit ignored;
      m = queues[index];
      merged = merge(queue_read(index, offset), data, strb);
      writable = !m.enable && queue_idle[int'(index)];
      ignored = 0;
      case (offset)
        'h00, 'h04, 'h08, 'h0C, 'h10, 'h14: begin
          if (!writable) begin
            ignored = 1;
          end else if (offset == 'h00) begin
            m.sq_base[31:8] = merged[31:8];
          end else if (offset == 'h04) begin
            m.sq_base[63:32] = merged;
          end else if (offset == 'h08) begin
            m.cq_base[31:8] = merged[31:8];
          end else if (offset == 'h0C) begin
            m.cq_base[63:32] = merged;
          end else if (offset == 'h10) begin
            m.sq_log2 = (merged[3:0] == 0) ? 4'd1 : merged[3:0];
            m.cq_log2 = (merged[11:8] == 0) ? 4'd1 : merged[11:8];
            m.sq_tail = m.sq_tail & ((16'd1 << m.sq_log2) - 16'd1);
            m.cq_head = m.cq_head & ((16'd1 << m.cq_log2) - 16'd1);
          end else begin
            m.tenant = merged[3:0];
          end
        end
        'h18: m.weight = merged[7:0];
        'h1C: begin
          if (merged[0] && !m.enable && !(queue_idle[int'(index)] && !m.abort)) begin
            ignored = 1;
          end else begin
            if (merged[0] && !m.enable) begin
              m.sq_tail = '0;
              m.cq_head = '0;
              m.counted = 0;
              m.timer_running = 0;
              m.timer = 0;
            end
            m.enable = merged[0];
            m.irq_enable = merged[1];
            if (strb[0] && data[2]) m.abort = 1;
          end
        end
        'h24: m.sq_tail = merged[15:0] & ((16'd1 << m.sq_log2) - 16'd1);
        'h2C: m.cq_head = merged[15:0] & ((16'd1 << m.cq_log2) - 16'd1);
        'h34: begin
          m.coal_count = merged[7:0];
          m.coal_timer = merged[31:16];
        end
        'h38: pending_clear[int'(index)] = strb[0] && data[0];
        default: ;
      endcase
      queues[index] = m;
      if (ignored) begin
        ignored_pending = 1;
        ignored_event   = '{code: LOG_CFG_IGNORED, queue: index, detail: 16'(offset)};
        ignored_seen++;
      end
    end else begin
      tenant_model_t m;
      m = tenants[index[3:0]];
      merged = merge(tenant_read(index[3:0], offset), data, strb);
      case (offset)
        'h00: m.weight = merged[7:0];
        'h04: m.cap_pipe = merged[7:0];
        'h08: m.cap_tags = merged[6:0];
        'h0C: m.cap_bytes = merged[19:0];
        'h10: m.cap_jobs = merged[8:0];
        'h14: m.cap_cache = merged[4:0];
        'h18: begin
          if (strb[0] && data[0] && !treset_active[index[3:0]] && !m.start)
            start_next[index[3:0]] = 1;
        end
        default: ;
      endcase
      tenants[index[3:0]] = m;
    end
  endtask

  // one cycle of the model, with the register block's view of this cycle
  task automatic model_cycle();
    logic [4:0] irq_clear;
    logic [4:0] irq_set;
    logic [15:0] done_clear;
    bit [NUM_QUEUES-1:0] pending_clear;
    bit popped;
    bit status_read;
    bit overflow_event;
    bit fired[NUM_QUEUES];
    int space;
    irq_clear = '0;
    irq_set = '0;
    done_clear = '0;
    pending_clear = '0;
    popped = 0;
    status_read = 0;
    for (int t = 0; t < NUM_TENANTS; t++) start_next[t] = 0;

    // reads see the registers of this cycle
    if (u_dut.rd_valid) model_read(u_dut.rd_addr[15:2], popped, status_read);

    // interrupt coalescing
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_model_t m;
      bit post;
      int target;
      bit count_fire;
      bit timer_fire;
      m = queues[q];
      post = cq_post_valid && int'(cq_post_queue) == q && m.enable && cq_post_count != 0;
      target = (m.coal_count == 0) ? 1 : int'(m.coal_count);
      count_fire = post && (m.counted + int'(cq_post_count) >= target);
      timer_fire = m.timer_running && m.coal_timer != 0 && m.timer >= int'(m.coal_timer);
      fired[q] = count_fire || timer_fire;
      if (count_fire || timer_fire) begin
        m.pending = 1;
        m.counted = 0;
        m.timer_running = 0;
        m.timer = 0;
        if (count_fire) count_fires++;
        else timer_fires++;
      end else begin
        if (post) m.counted += int'(cq_post_count);
        if (m.timer_running) begin
          if (m.coal_timer == 0) begin
            m.timer_running = 0;
            m.timer = 0;
          end else begin
            m.timer++;
          end
        end else if (post && m.coal_timer != 0) begin
          m.timer_running = 1;
          m.timer = 1;
        end
      end
      queues[q] = m;
    end

    // host write, then the events of the engine
    if (u_dut.wr_valid) begin
      model_write(u_dut.wr_addr[15:2], u_dut.wr_data, u_dut.wr_strb, irq_clear, done_clear,
                  pending_clear);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (pending_clear[q] && !fired[q]) queues[q].pending = 0;
      if (abort_done[q]) begin
        queues[q].abort  = 0;
        queues[q].enable = 0;
        aborts_done++;
      end
      if (queue_clear[q]) begin
        queues[q].enable = 0;
        queues[q].abort = 0;
        queues[q].sq_tail = '0;
        queues[q].cq_head = '0;
        queues[q].counted = 0;
        queues[q].timer_running = 0;
        queues[q].timer = 0;
      end
    end

    // error log, events see the space before this cycle's pop
    space = 16 - log_model.size();
    overflow_event = 0;
    if (popped && log_model.size() != 0) begin
      void'(log_model.pop_front());
      pops_seen++;
    end
    if (log_valid) begin
      case (log_in.code)
        LOG_NONE: begin
          overflow_event = 1;
          if (log_drop_queues != '0) irq_set[0] = 1;
        end
        LOG_DESC_READ, LOG_CMPL_WRITE: irq_set[0] = 1;
        LOG_UNEXPECTED_R, LOG_UNEXPECTED_B: irq_set[1] = 1;
        LOG_CFG_IGNORED: irq_set[2] = 1;
        default: ;
      endcase
      if (log_in.code != LOG_NONE) begin
        if (space > 0) begin
          log_model.push_back(log_in);
          space--;
        end else begin
          overflow_event = 1;
          dropped_seen++;
        end
      end
    end
    if (ignored_pending_now) begin
      irq_set[2] = 1;
      if (space > 0) begin
        log_model.push_back(ignored_event_now);
      end else begin
        overflow_event = 1;
        dropped_seen++;
      end
    end
    ignored_pending_now = ignored_pending;
    ignored_event_now = ignored_event;
    ignored_pending = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bit logged;
      logged = log_valid && (log_in.code == LOG_DESC_READ || log_in.code == LOG_CMPL_WRITE) &&
          int'(log_in.queue) == q;
      logged = logged || (log_valid && log_in.code == LOG_NONE && log_drop_queues[q]);
      error_logged_model[q] = queue_error[q] && (error_logged_model[q] || logged);
    end
    if (treset_done != '0) irq_set[3] = 1;
    if (overflow_event) irq_set[4] = 1;
    if (status_read) overflow_model = 0;
    if (overflow_event) overflow_model = 1;
    irq_status_model  = (irq_status_model & ~irq_clear) | irq_set;
    treset_done_model = (treset_done_model & ~done_clear) | 16'(treset_done);
    for (int t = 0; t < NUM_TENANTS; t++) tenants[t].start = start_next[t];
  endtask

  // outputs against the model, every cycle
  task automatic check_outputs();
    if (!rst_n) begin
      if (host_bus.awready || host_bus.wready || host_bus.arready || host_bus.bvalid ||
          host_bus.rvalid) begin
        fail("host port active in reset");
      end
      if (treset_start != '0) fail("tenant reset start in reset");
      return;
    end
    if (engine_enable !== engine_enable_model) fail("o_engine_enable differs");
    if (inline_weight !== inline_weight_model) fail("o_inline_weight differs");
    if (inline_tenant !== inline_tenant_model) fail("o_inline_tenant differs");
    if (err_irq !== ((irq_status_model & irq_enable_model) != 0)) fail("o_err_irq differs");
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_model_t m;
      queue_cfg_t   expected;
      m = queues[q];
      expected.enable = m.enable;
      expected.irq_enable = m.irq_enable;
      expected.sq_base = {m.sq_base[63:8], 8'd0};
      expected.cq_base = {m.cq_base[63:8], 8'd0};
      expected.sq_log2 = m.sq_log2;
      expected.cq_log2 = m.cq_log2;
      expected.tenant = m.tenant;
      expected.weight = (m.weight == 0) ? 8'd1 : m.weight;
      expected.sq_tail = m.sq_tail;
      expected.cq_head = m.cq_head;
      if (queue_cfg[q] !== expected) begin
        fail($sformatf("queue %0d configuration %p, expected %p", q, queue_cfg[q], expected));
      end
      if (abort_req[q] !== m.abort) fail($sformatf("o_abort_req[%0d] differs", q));
      if (irq[q] !== (m.pending && m.irq_enable)) fail($sformatf("o_irq[%0d] differs", q));
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      tenant_model_t m;
      tenant_cfg_t   expected;
      m = tenants[t];
      expected.weight = (m.weight == 0) ? 8'd1 : m.weight;
      expected.cap_pipe_slots = m.cap_pipe;
      expected.cap_read_tags = m.cap_tags;
      expected.cap_buf_bytes = m.cap_bytes;
      expected.cap_jobs = m.cap_jobs;
      expected.cap_cache = m.cap_cache;
      if (tenant_cfg[t] !== expected) fail($sformatf("tenant %0d configuration differs", t));
      if (treset_start[t] !== m.start) fail($sformatf("o_treset_start[%0d] differs", t));
    end
  endtask

  // stubs of the descriptor engine and the reset controller, at the falling edge
  int idle_force [NUM_QUEUES];
  int error_force[NUM_QUEUES];

  task automatic drive_stubs();
    if ($urandom_range(99) < idle_rate) inline_idle = ~inline_idle;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (idle_force[q] >= 0) begin
        queue_idle[q] = idle_force[q][0];
      end else if ($urandom_range(99) < idle_rate) begin
        queue_idle[q] = ~queue_idle[q];
      end
      if (error_force[q] >= 0) begin
        queue_error[q] = error_force[q][0];
      end else if ($urandom_range(999) == 0) begin
        queue_error[q] = ~queue_error[q];
      end
      if ($urandom_range(99) == 0) sq_head[q] = 16'($urandom);
      if ($urandom_range(99) == 0) cq_tail[q] = 16'($urandom);

      // abort answered after a random delay
      abort_done[q] = 1'b0;
      if (abort_req[q] && abort_countdown[q] == -1) begin
        abort_countdown[q] = $urandom_range(abort_delay_max, abort_delay_min);
      end
      if (abort_countdown[q] == 0) begin
        abort_done[q] = 1'b1;
        abort_countdown[q] = -2;
      end else if (abort_countdown[q] > 0) begin
        abort_countdown[q]--;
      end else if (abort_countdown[q] == -2 && !abort_req[q]) begin
        abort_countdown[q] = -1;
      end
    end

    // tenant reset: active from the cycle after the start, done after a delay
    treset_done = '0;
    queue_clear = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (reset_countdown[t] > 0) begin
        treset_active[t] = 1'b1;
        reset_countdown[t]--;
      end else if (reset_countdown[t] == 0) begin
        treset_active[t] = 1'b0;
        treset_done[t] = 1'b1;
        reset_countdown[t] = -1;
        resets_done++;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (queue_cfg[q].tenant == tenant_t'(t)) queue_clear[q] = 1'b1;
        end
      end
    end

    // completions and log events
    if (force_post_valid) begin
      cq_post_valid = 1'b1;
      cq_post_queue = force_post_queue;
      cq_post_count = force_post_count;
    end else begin
      cq_post_valid = ($urandom_range(99) < post_rate);
      cq_post_queue = queue_t'($urandom_range(NUM_QUEUES - 1));
      cq_post_count = 5'($urandom_range(16));
    end
    log_drop_queues = '0;
    if (force_log_valid) begin
      log_valid = 1'b1;
      log_in = force_log;
      if (force_log.code == LOG_NONE) log_drop_queues = force_drop_queues;
    end else begin
      log_valid = ($urandom_range(99) < log_rate);
      log_in = '{
          code: log_code_e'($urandom_range(7)),
          queue: queue_t'($urandom),
          detail: 16'($urandom)
      };
      if (log_valid && log_in.code == LOG_NONE && $urandom_range(1) == 1) begin
        log_drop_queues = NUM_QUEUES'({$urandom, $urandom});
      end
    end
  endtask

  task automatic clear_stubs();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      abort_countdown[q] = -1;
      idle_force[q] = -1;
      error_force[q] = -1;
    end
    for (int t = 0; t < NUM_TENANTS; t++) reset_countdown[t] = -1;
    treset_active = '0;
    treset_done = '0;
    queue_clear = '0;
    abort_done = '0;
  endtask

  task automatic observe();
    check_outputs();
    if (!rst_n) return;
    model_cycle();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (treset_start[t]) reset_countdown[t] = $urandom_range(reset_delay_max, reset_delay_min);
    end
  endtask

  initial begin
    int watchdog;
    watchdog = 0;
    forever begin
      @(negedge clk);
      cycle++;
      drive_stubs();
      #1;
      observe();
      if (++watchdog > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  // host access, checked against the model
  logic [31:0] read_data;

  task automatic host_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    master.checked_write(addr, data, strb);
  endtask

  task automatic host_read(input logic [15:0] addr);
    master.checked_read(addr, read_data);
  endtask

  function automatic logic [15:0] queue_addr(input int q, input logic [5:0] offset);
    return QUEUE_BASE + 16'(q * 64) + 16'(offset);
  endfunction

  function automatic logic [15:0] tenant_addr(input int t, input logic [4:0] offset);
    return TENANT_BASE + 16'(t * 32) + 16'(offset);
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic quiet_stubs();
    idle_rate = 0;
    post_rate = 0;
    log_rate = 0;
    abort_delay_min = 0;
    abort_delay_max = 5;
    reset_delay_min = 1;
    reset_delay_max = 20;
    force_log_valid = 0;
    force_drop_queues = '0;
    force_post_valid = 0;
  endtask

  // Forced stub values are set 2 ns after the falling edge, so the stub
  // picks them up at the next one.
  task automatic force_cycle();
    @(negedge clk);
    #2;
  endtask

  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    resets++;
    wait_cycles(length);
    reset_model();
    clear_stubs();
    rst_n = 1'b1;
  endtask

  // queues checked one by one in the smallest build, a sample in larger ones
  function automatic int sample_queue(input int i);
    if (NUM_QUEUES <= 8) return i % NUM_QUEUES;
    return (i * 37 + 5) % NUM_QUEUES;
  endfunction

  // Reset values straight from the register tables, then every register
  // written with ones and with zeros and read back.
  task automatic test_reset_values_and_access();
    int q;
    host_read(G_ID);
    if (read_data != 32'h5642_0100) fail("ID reset value");
    host_read(G_PARAMS);
    if (read_data != {5'd0, 11'(NUM_KEY_SLOTS), 4'd0, 4'(NUM_PIPES), 8'(NUM_QUEUES)}) begin
      fail("PARAMS value");
    end
    for (int offset = 'h08; offset <= 'h2C; offset += 4) begin
      host_read(16'(offset));
      if (offset != 'h0C && offset != 'h20 && offset != 'h24 && read_data != '0) begin
        fail($sformatf("global register %h not zero after reset", offset));
      end
    end
    for (int i = 0; i < 8; i++) begin
      q = sample_queue(i);
      for (int offset = 0; offset <= 'h38; offset += 4) begin
        host_read(queue_addr(q, 6'(offset)));
        case (offset)
          'h10: if (read_data != 32'h0000_0101) fail("RING_SIZE reset value");
          'h18: if (read_data != 32'h1) fail("queue WEIGHT reset value");
          'h20, 'h28, 'h30: ;
          default: if (read_data != '0) fail($sformatf("queue register %h not zero", offset));
        endcase
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      for (int offset = 0; offset <= 'h18; offset += 4) begin
        logic [31:0] expected;
        case (offset)
          'h00: expected = 32'h1;
          'h08: expected = 32'(RESET_READ_TAGS);
          'h0C: expected = 32'(RESET_BUF_BYTES);
          'h10: expected = 32'(RESET_JOBS);
          'h14: expected = 32'(RESET_CACHE);
          default: expected = '0;
        endcase
        host_read(tenant_addr(t, 5'(offset)));
        if (read_data != expected) begin
          fail($sformatf("tenant register %h not at reset value", offset));
        end
      end
    end

    // ones, then zeros, everywhere except the commands
    for (int pass = 0; pass < 2; pass++) begin
      logic [31:0] value;
      value = (pass == 0) ? 32'hFFFF_FFFF : 32'h0;
      for (int offset = 'h00; offset <= 'h2C; offset += 4) begin
        host_write(16'(offset), value);
        host_read(16'(offset));
      end
      for (int i = 0; i < 4; i++) begin
        q = sample_queue(i);
        for (int offset = 0; offset <= 'h38; offset += 4) begin
          if (offset == 'h1C) continue;
          host_write(queue_addr(q, 6'(offset)), value);
          host_read(queue_addr(q, 6'(offset)));
        end
      end
      for (int t = 0; t < NUM_TENANTS; t += 5) begin
        for (int offset = 0; offset < 'h18; offset += 4) begin
          host_write(tenant_addr(t, 5'(offset)), value);
          host_read(tenant_addr(t, 5'(offset)));
        end
      end
    end
    host_write(G_IRQ_STATUS, 32'hFFFF_FFFF);
    wait_cycles(3);
  endtask

  // addresses outside the map answer SLVERR and change nothing
  task automatic test_outside_map();
    logic [15:0] addresses[$];
    addresses = '{
        16'h0034,
        16'h0038,
        16'h0FFC,
        16'h0040,
        16'h103C,
        16'h107C,
        16'h2000,
        16'h2FFC,
        16'h301C,
        16'h303C,
        16'h3200,
        16'h31FC + 16'h4,
        16'h4000,
        16'h8000,
        16'hFFFC
    };
    if (NUM_QUEUES < 64) begin
      addresses.push_back(queue_addr(NUM_QUEUES, 6'h00));
      addresses.push_back(queue_addr(NUM_QUEUES, 6'h24));
      addresses.push_back(16'h1FC0);
    end
    foreach (addresses[i]) begin
      host_write(addresses[i], 32'hFFFF_FFFF);
      host_read(addresses[i]);
    end
    host_read(G_STATUS);
  endtask

  // byte strobes on RW, RW* and RW1C registers, and the low address bits
  task automatic test_strobes();
    int q;
    q = sample_queue(1);
    host_write(queue_addr(q, Q_SQ_BASE_LO), 32'h1234_5678, 4'b0010);
    host_write(queue_addr(q, Q_SQ_BASE_HI), 32'hAABB_CCDD, 4'b1001);
    host_write(queue_addr(q, Q_RING_SIZE), 32'h0000_0A07, 4'b0001);
    host_write(queue_addr(q, Q_RING_SIZE), 32'h0000_0000, 4'b0010);
    host_read(queue_addr(q, Q_RING_SIZE));
    if (read_data != 32'h0000_0107) fail("RING_SIZE strobe or zero size");
    host_write(queue_addr(q, Q_IRQ_COAL), 32'h5A5A_A5A5, 4'b1100);
    host_write(queue_addr(q, Q_SQ_TAIL) + 16'h2, 32'hFFFF_00FF, 4'b0001);
    host_read(queue_addr(q, Q_SQ_TAIL) + 16'h3);
    host_write(tenant_addr(3, 5'h0C), 32'hFFFF_FFFF, 4'b0100);
    host_write(G_IRQ_ENABLE, 32'h0000_001F, 4'b0000);
    host_write(G_INLINE_CFG, 32'h000F_00FF, 4'b0101);
    for (int offset = 0; offset <= 'h38; offset += 4) host_read(queue_addr(q, 6'(offset)));
    host_read(tenant_addr(3, 5'h0C));
    host_read(G_INLINE_CFG);
    host_read(G_IRQ_ENABLE);
  endtask

  // RW* writes while enabled or busy are dropped and logged
  task automatic test_config_dropped();
    int q;
    q = sample_queue(2);
    idle_force[q] = 1;
    host_write(queue_addr(q, Q_RING_SIZE), 32'h0000_0304);
    host_write(queue_addr(q, Q_SQ_TAIL), 32'h0000_0005);
    host_write(queue_addr(q, Q_CTRL), 32'h0000_0003);
    host_read(queue_addr(q, Q_SQ_TAIL));
    if (read_data != 0) fail("enable did not zero SQ_TAIL");
    for (int offset = 0; offset <= 'h14; offset += 4) begin
      host_write(queue_addr(q, 6'(offset)), 32'hDEAD_BEEF);
    end
    host_write(queue_addr(q, Q_WEIGHT), 32'h0000_0007);
    host_write(queue_addr(q, Q_SQ_TAIL), 32'h0000_0013);
    host_read(queue_addr(q, Q_SQ_TAIL));
    if (read_data != 32'h3) fail("SQ_TAIL not taken modulo the ring size");
    host_write(queue_addr(q, Q_CQ_HEAD), 32'h0000_FFFF);
    host_read(queue_addr(q, Q_CQ_HEAD));
    if (read_data != 32'h7) fail("CQ_HEAD not taken modulo the ring size");

    // disabled but busy
    host_write(queue_addr(q, Q_CTRL), 32'h0000_0000);
    idle_force[q] = 0;
    host_write(queue_addr(q, Q_TENANT), 32'h0000_0005);
    host_write(queue_addr(q, Q_CTRL), 32'h0000_0001);
    host_read(queue_addr(q, Q_CTRL));
    if (read_data[0]) fail("enable while busy accepted");
    idle_force[q] = 1;
    host_write(queue_addr(q, Q_TENANT), 32'h0000_0005);
    host_read(queue_addr(q, Q_TENANT));
    if (read_data != 5) fail("TENANT write while disabled and idle lost");
    idle_force[q] = -1;
    wait_cycles(3);
    host_read(G_LOG_STATUS);
    if (read_data[4:0] < 8) fail("dropped writes not logged");
    while (log_model.size() != 0) host_read(G_LOG_POP);
    host_read(G_IRQ_STATUS);
    if (!read_data[2]) fail("CFG_IGNORED not raised");
    host_write(G_IRQ_STATUS, 32'h0000_0004);
  endtask

  // log fill, overflow from the log and from upstream, pops in order
  task automatic test_log();
    host_read(G_LOG_STATUS);
    for (int i = 0; i < 20; i++) begin
      force_cycle();
      force_log_valid = 1;
      force_log = '{code: log_code_e'(1 + i % 6), queue: queue_t'(i), detail: 16'(i * 3)};
    end
    force_cycle();
    force_log_valid = 0;
    wait_cycles(3);
    host_read(G_LOG_STATUS);
    if (read_data != 32'h0000_0110) fail("full log with overflow expected");
    host_read(G_LOG_STATUS);
    if (read_data != 32'h0000_0010) fail("overflow not cleared by the status read");
    for (int i = 0; i < 17; i++) host_read(G_LOG_POP);
    if (read_data != 0) fail("empty log pop not zero");

    // an upstream drop sets the overflow bit only
    force_cycle();
    force_log_valid = 1;
    force_log = '{code: LOG_NONE, queue: '0, detail: 16'd3};
    force_cycle();
    force_log_valid = 0;
    wait_cycles(3);
    host_read(G_LOG_STATUS);
    if (read_data != 32'h0000_0100) fail("upstream overflow not reported");
    host_read(G_IRQ_STATUS);
    host_write(G_IRQ_ENABLE, 32'h0000_001F);
    host_write(G_IRQ_STATUS, 32'h0000_001F);
    host_write(G_IRQ_ENABLE, 32'h0000_0000);
  endtask

  // A queue's error state stays hidden while its log event waits behind
  // others, and shows with the entry in the log or counted as lost.
  task automatic test_error_after_log();
    int q;
    int other;
    bit found;
    logic [15:0] error_reg;
    q = sample_queue(6);
    other = (q + 1) % NUM_QUEUES;
    error_reg = (q < 32) ? G_QUEUE_ERROR_LO : G_QUEUE_ERROR_HI;
    while (log_model.size() != 0) host_read(G_LOG_POP);
    host_write(G_IRQ_STATUS, 32'h0000_001F);
    force_cycle();
    error_force[q] = 1;
    error_force[other] = 1;
    wait_cycles(3);

    // events of other sources and queues first
    for (int i = 0; i < 6; i++) begin
      force_cycle();
      force_log_valid = 1;
      force_log = '{
          code: (i % 2 == 0) ? LOG_CMPL_WRITE : LOG_UNEXPECTED_R,
          queue: queue_t'(other),
          detail: 16'(i)
      };
      force_cycle();
      force_log_valid = 0;
      host_read(error_reg);
      if (read_data[q%32]) fail("queue error shown before its log entry");
      host_read(queue_addr(q, Q_STATUS));
      if (read_data[2]) fail("queue STATUS.ERROR shown before its log entry");
    end
    host_read(G_IRQ_STATUS);

    // its own event, then the entry must be in the log
    force_cycle();
    force_log_valid = 1;
    force_log = '{code: LOG_DESC_READ, queue: queue_t'(q), detail: 16'd0};
    force_cycle();
    force_log_valid = 0;
    host_read(error_reg);
    if (!read_data[q%32]) fail("queue error not shown after its log entry");
    found = 0;
    for (int i = 0; i < 17 && !found; i++) begin
      host_read(G_LOG_POP);
      if (read_data == '0) break;
      found = (read_data[15:8] == 8'(q)) && (read_data[7:0] == 8'(LOG_DESC_READ));
    end
    if (!found) fail("queue error shown without its log entry");

    // an error state that ends forgets its entry, a drop marker counts
    force_cycle();
    error_force[q] = 0;
    wait_cycles(2);
    force_cycle();
    error_force[q] = 1;
    wait_cycles(3);
    host_read(error_reg);
    if (read_data[q%32]) fail("queue error shown on an old log entry");
    host_write(G_IRQ_STATUS, 32'h0000_001F);
    force_cycle();
    force_log_valid = 1;
    force_log = '{code: LOG_NONE, queue: '0, detail: 16'd1};
    force_drop_queues = '0;
    force_drop_queues[q] = 1'b1;
    force_cycle();
    force_log_valid = 0;
    host_read(error_reg);
    if (!read_data[q%32]) fail("queue error not shown after its drop was counted");
    host_read(G_IRQ_STATUS);
    if (read_data[4:0] != 5'b1_0001) fail("drop marker with a queue error not in IRQ_STATUS");
    host_read(G_LOG_STATUS);
    if (!read_data[8]) fail("drop marker not counted as overflow");

    force_cycle();
    error_force[q] = 0;
    error_force[other] = 0;
    wait_cycles(2);
    error_force[q] = -1;
    error_force[other] = -1;
    while (log_model.size() != 0) host_read(G_LOG_POP);
    host_write(G_IRQ_STATUS, 32'h0000_001F);
  endtask

  // completion counts and the timer raise PENDING
  task automatic test_coalescing();
    int q;
    q = sample_queue(3);
    idle_force[q] = 1;
    host_write(queue_addr(q, Q_CTRL), 32'h0000_0003);
    host_write(queue_addr(q, Q_IRQ_COAL), 32'h0000_0005);
    for (int i = 0; i < 40; i++) begin
      force_cycle();
      force_post_valid = ($urandom_range(3) != 0);
      force_post_queue = queue_t'(q);
      force_post_count = 5'($urandom_range(3));
    end
    force_cycle();
    force_post_valid = 0;
    wait_cycles(3);
    host_read(queue_addr(q, Q_IRQ_STATUS));
    host_write(queue_addr(q, Q_IRQ_STATUS), 32'h1);

    // single completions far apart, so the timer raises PENDING
    host_write(queue_addr(q, Q_IRQ_COAL), 32'h0020_00FF);
    for (int i = 0; i < 8; i++) begin
      force_cycle();
      force_post_valid = 1;
      force_post_queue = queue_t'(q);
      force_post_count = 5'd1;
      force_cycle();
      force_post_valid = 0;
      wait_cycles($urandom_range(60, 20));
      host_read(queue_addr(q, Q_IRQ_STATUS));
      host_write(queue_addr(q, Q_IRQ_STATUS), 32'h1);
    end
    host_write(queue_addr(q, Q_IRQ_COAL), 32'h0000_0000);
    idle_force[q] = -1;
  endtask

  // abort handshake, with a doorbell stored during the abort
  task automatic test_abort();
    int q;
    q = sample_queue(4);
    idle_force[q] = 1;
    host_write(queue_addr(q, Q_CTRL), 32'h0000_0001);
    abort_delay_min = 50;
    abort_delay_max = 60;
    host_write(queue_addr(q, Q_CTRL), 32'h0000_0005);
    host_read(queue_addr(q, Q_CTRL));
    host_read(queue_addr(q, Q_STATUS));
    host_write(queue_addr(q, Q_SQ_TAIL), 32'h0000_0001);
    host_write(queue_addr(q, Q_CTRL), 32'h0000_0001);
    wait_cycles(80);
    host_read(queue_addr(q, Q_CTRL));
    if (read_data[2:0] != 0) fail("abort did not clear ENABLE and ABORT");
    host_read(queue_addr(q, Q_SQ_TAIL));
    if (read_data != 1) fail("doorbell during abort not stored");
    abort_delay_min = 0;
    abort_delay_max = 5;
    idle_force[q]   = -1;
  endtask

  // tenant reset handshake, doorbells during it are lost
  task automatic test_tenant_reset();
    int q;
    int t;
    q = sample_queue(5);
    t = 6;
    idle_force[q] = 1;
    host_write(queue_addr(q, Q_TENANT), 32'(t));
    host_write(queue_addr(q, Q_RING_SIZE), 32'h0000_0808);
    host_write(queue_addr(q, Q_CTRL), 32'h0000_0001);
    host_write(queue_addr(q, Q_SQ_TAIL), 32'h0000_0021);
    reset_delay_min = 150;
    reset_delay_max = 200;
    host_write(tenant_addr(t, T_RESET), 32'h1);
    host_read(tenant_addr(t, T_RESET));
    if (read_data != 1) fail("RESET does not read 1 during the reset");
    host_write(tenant_addr(t, T_RESET), 32'h1);
    host_read(queue_addr(q, Q_STATUS));
    host_write(queue_addr(q, Q_SQ_TAIL), 32'h0000_0044);
    host_write(queue_addr(q, Q_CQ_HEAD), 32'h0000_0017);
    wait_cycles(250);
    host_read(tenant_addr(t, T_RESET));
    if (read_data != 0) fail("RESET still set");
    host_read(queue_addr(q, Q_SQ_TAIL));
    if (read_data != 0) fail("doorbell during tenant reset kept");
    host_read(queue_addr(q, Q_CTRL));
    if (read_data[0]) fail("queue still enabled after its tenant reset");
    host_read(G_TRESET_DONE);
    if (read_data != (32'h1 << t)) fail("TRESET_DONE not set");
    host_read(G_IRQ_STATUS);
    if (!read_data[3]) fail("TENANT_RESET_DONE not set");
    host_write(G_TRESET_DONE, 32'hFFFF);
    host_write(G_IRQ_STATUS, 32'h8);
    reset_delay_min = 1;
    reset_delay_max = 20;
    idle_force[q]   = -1;
  endtask

  // random accesses with every stub running
  task automatic test_random();
    idle_rate = 2;
    post_rate = 20;
    log_rate  = 3;
    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      logic [15:0] addr;
      int choice;
      int q;
      q = $urandom_range(NUM_QUEUES - 1);
      choice = $urandom_range(99);
      if (choice < 40) addr = queue_addr(q, 6'(4 * $urandom_range(15)));
      else if (choice < 55) addr = tenant_addr($urandom_range(15), 5'(4 * $urandom_range(7)));
      else if (choice < 85) addr = 16'(4 * $urandom_range(12));
      else addr = 16'($urandom) & 16'hFFFC;
      if ($urandom_range(1) == 1) begin
        logic [31:0] data;
        data = $urandom;
        // keep the coalescing settings small enough to fire
        if (addr[15:12] == 4'h1 && addr[5:0] == Q_IRQ_COAL) data = data & 32'h00FF_000F;
        if (addr[15:12] == 4'h1 && addr[5:0] == Q_CTRL) data = data & 32'h0000_0007;
        if (addr[15:12] == 4'h1 && addr[5:0] == Q_RING_SIZE) data = data & 32'h0000_0F0F;
        host_write(addr, data, 4'($urandom_range(15)));
      end else begin
        host_read(addr);
      end
      if (i % 500 == 250) begin
        apply_reset($urandom_range(3, 1));
        host_read(G_ID);
      end
    end
    quiet_stubs();
    wait_cycles(300);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    ignored_seen = 0;
    dropped_seen = 0;
    pops_seen = 0;
    count_fires = 0;
    timer_fires = 0;
    aborts_done = 0;
    resets_done = 0;
    resets = 0;
    slverr_seen = 0;
    master = new(host_bus);
    master.idle();
    quiet_stubs();
    reset_model();
    clear_stubs();
    queue_idle  = '1;
    inline_idle = 1'b1;
    queue_error = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      sq_head[q] = 16'($urandom);
      cq_tail[q] = 16'($urandom);
    end
    cq_post_valid = 1'b0;
    cq_post_queue = '0;
    cq_post_count = '0;
    log_valid = 1'b0;
    log_in = '0;
    log_drop_queues = '0;
    rst_n = 1'b0;
    resets++;
    wait_cycles(3);
    reset_model();
    rst_n = 1'b1;

    test_reset_values_and_access();
    test_outside_map();
    test_strobes();
    test_config_dropped();
    test_log();
    test_error_after_log();
    test_coalescing();
    test_abort();
    test_tenant_reset();
    test_random();

    errors += master.errors + host_bus.errors;
    $display("accesses: writes %0d reads %0d checked %0d, write orders %0d %0d %0d, slverr %0d",
             master.writes, master.reads, master.reads_checked, master.orders_used[0],
             master.orders_used[1], master.orders_used[2], slverr_seen);
    $display("dropped config %0d, log drops %0d, pops %0d, count fires %0d, timer fires %0d",
             ignored_seen, dropped_seen, pops_seen, count_fires, timer_fires);
    $display("aborts %0d, tenant resets %0d, resets %0d", aborts_done, resets_done, resets);
    if (ignored_seen < 10 || dropped_seen < 4 || pops_seen < 17 || count_fires < 10 ||
        timer_fires < 3 || aborts_done < 1 || resets_done < 2 || slverr_seen < 15 ||
        master.orders_used[0] == 0 || master.orders_used[1] == 0 ||
        master.orders_used[2] == 0) begin
      fail("stimulus did not reach its targets");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
