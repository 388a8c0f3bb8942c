module tb_top
  import vb_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_KEY_SLOTS = 1024,
    parameter int unsigned NUM_PIPES = 2
);

  localparam int unsigned RESET_CYCLES = 8;
  localparam longint unsigned DEFAULT_WATCHDOG = 2_000_000;
  localparam int unsigned ERR_IRQ_INDEX = 64;
  localparam logic [1:0] LITE_OKAY = 2'b00;
  localparam longint unsigned LATENCY_GRACE = 100_000;
  localparam logic [15:0] QUEUE_REGS = 16'h1000;
  localparam int unsigned QUEUE_STRIDE = 64;
  localparam logic [5:0] CQ_HEAD_OFFSET = 6'h2C;

  typedef struct {
    address_t address;
    byte_queue_t alternatives[$];
    int line;
  } expectation_t;

  typedef struct {
    address_t entry;
    longint unsigned doorbell;
    longint unsigned bytes;
  } timed_job_t;

  logic                                clk;
  logic                                rst_n;

  logic                                host_awvalid;
  logic                                host_awready;
  logic            [  LITE_ADDR_W-1:0] host_awaddr;
  logic            [              2:0] host_awprot;
  logic                                host_wvalid;
  logic                                host_wready;
  logic            [  LITE_DATA_W-1:0] host_wdata;
  logic            [LITE_DATA_W/8-1:0] host_wstrb;
  logic                                host_bvalid;
  logic                                host_bready;
  logic            [              1:0] host_bresp;
  logic                                host_arvalid;
  logic                                host_arready;
  logic            [  LITE_ADDR_W-1:0] host_araddr;
  logic            [              2:0] host_arprot;
  logic                                host_rvalid;
  logic                                host_rready;
  logic            [  LITE_DATA_W-1:0] host_rdata;
  logic            [              1:0] host_rresp;

  logic                                key_awvalid;
  logic                                key_awready;
  logic            [   KEY_ADDR_W-1:0] key_awaddr;
  logic            [              2:0] key_awprot;
  logic                                key_wvalid;
  logic                                key_wready;
  logic            [  LITE_DATA_W-1:0] key_wdata;
  logic            [LITE_DATA_W/8-1:0] key_wstrb;
  logic                                key_bvalid;
  logic                                key_bready;
  logic            [              1:0] key_bresp;
  logic                                key_arvalid;
  logic                                key_arready;
  logic            [   KEY_ADDR_W-1:0] key_araddr;
  logic            [              2:0] key_arprot;
  logic                                key_rvalid;
  logic                                key_rready;
  logic            [  LITE_DATA_W-1:0] key_rdata;
  logic            [              1:0] key_rresp;

  logic                                m_awvalid;
  logic                                m_awready;
  logic            [     AXI_ID_W-1:0] m_awid;
  addr_t                               m_awaddr;
  logic            [    AXI_LEN_W-1:0] m_awlen;
  logic            [              2:0] m_awsize;
  logic            [              1:0] m_awburst;
  logic            [              3:0] m_awcache;
  logic            [              2:0] m_awprot;
  logic                                m_wvalid;
  logic                                m_wready;
  beat_t                               m_wdata;
  strb_t                               m_wstrb;
  logic                                m_wlast;
  logic                                m_bvalid;
  logic                                m_bready;
  logic            [     AXI_ID_W-1:0] m_bid;
  logic            [              1:0] m_bresp;
  logic                                m_arvalid;
  logic                                m_arready;
  logic            [     AXI_ID_W-1:0] m_arid;
  addr_t                               m_araddr;
  logic            [    AXI_LEN_W-1:0] m_arlen;
  logic            [              2:0] m_arsize;
  logic            [              1:0] m_arburst;
  logic            [              3:0] m_arcache;
  logic            [              2:0] m_arprot;
  logic                                m_rvalid;
  logic                                m_rready;
  logic            [     AXI_ID_W-1:0] m_rid;
  beat_t                               m_rdata;
  logic            [              1:0] m_rresp;
  logic                                m_rlast;

  logic                                in_tvalid;
  logic                                in_tready;
  beat_t                               in_tdata;
  logic                                in_tlast;
  logic            [INLINE_USER_W-1:0] in_tuser;
  logic                                out_tvalid;
  logic                                out_tready;
  beat_t                               out_tdata;
  logic                                out_tlast;
  status_e                             out_tuser;

  logic            [   NUM_QUEUES-1:0] irq;
  logic                                err_irq;

  bit                                  reset_sampled;
  bit                                  trace;
  longint unsigned                     watchdog_limit;
  longint unsigned                     command_start;
  longint unsigned                     previous_start;
  int                                  command_line;
  int                                  last_line;
  int                                  previous_line;
  string                               command_name;
  expectation_t                        expectations   [$];
  expectation_t                        refusals       [$];
  longint unsigned                     measure_starts [string];
  int unsigned                         share_weights  [int unsigned];
  timed_job_t                          timed_jobs     [string]       [$];
  // a missed target fails the test at the end, after every other check has run
  string                               target_misses  [$];

  vb_top #(
      .NUM_QUEUES   (NUM_QUEUES),
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_host_awvalid(host_awvalid),
      .o_host_awready(host_awready),
      .i_host_awaddr (host_awaddr),
      .i_host_awprot (host_awprot),
      .i_host_wvalid (host_wvalid),
      .o_host_wready (host_wready),
      .i_host_wdata  (host_wdata),
      .i_host_wstrb  (host_wstrb),
      .o_host_bvalid (host_bvalid),
      .i_host_bready (host_bready),
      .o_host_bresp  (host_bresp),
      .i_host_arvalid(host_arvalid),
      .o_host_arready(host_arready),
      .i_host_araddr (host_araddr),
      .i_host_arprot (host_arprot),
      .o_host_rvalid (host_rvalid),
      .i_host_rready (host_rready),
      .o_host_rdata  (host_rdata),
      .o_host_rresp  (host_rresp),
      .i_key_awvalid (key_awvalid),
      .o_key_awready (key_awready),
      .i_key_awaddr  (key_awaddr),
      .i_key_awprot  (key_awprot),
      .i_key_wvalid  (key_wvalid),
      .o_key_wready  (key_wready),
      .i_key_wdata   (key_wdata),
      .i_key_wstrb   (key_wstrb),
      .o_key_bvalid  (key_bvalid),
      .i_key_bready  (key_bready),
      .o_key_bresp   (key_bresp),
      .i_key_arvalid (key_arvalid),
      .o_key_arready (key_arready),
      .i_key_araddr  (key_araddr),
      .i_key_arprot  (key_arprot),
      .o_key_rvalid  (key_rvalid),
      .i_key_rready  (key_rready),
      .o_key_rdata   (key_rdata),
      .o_key_rresp   (key_rresp),
      .o_m_awvalid   (m_awvalid),
      .i_m_awready   (m_awready),
      .o_m_awid      (m_awid),
      .o_m_awaddr    (m_awaddr),
      .o_m_awlen     (m_awlen),
      .o_m_awsize    (m_awsize),
      .o_m_awburst   (m_awburst),
      .o_m_awcache   (m_awcache),
      .o_m_awprot    (m_awprot),
      .o_m_wvalid    (m_wvalid),
      .i_m_wready    (m_wready),
      .o_m_wdata     (m_wdata),
      .o_m_wstrb     (m_wstrb),
      .o_m_wlast     (m_wlast),
      .i_m_bvalid    (m_bvalid),
      .o_m_bready    (m_bready),
      .i_m_bid       (m_bid),
      .i_m_bresp     (m_bresp),
      .o_m_arvalid   (m_arvalid),
      .i_m_arready   (m_arready),
      .o_m_arid      (m_arid),
      .o_m_araddr    (m_araddr),
      .o_m_arlen     (m_arlen),
      .o_m_arsize    (m_arsize),
      .o_m_arburst   (m_arburst),
      .o_m_arcache   (m_arcache),
      .o_m_arprot    (m_arprot),
      .i_m_rvalid    (m_rvalid),
      .o_m_rready    (m_rready),
      .i_m_rid       (m_rid),
      .i_m_rdata     (m_rdata),
      .i_m_rresp     (m_rresp),
      .i_m_rlast     (m_rlast),
      .i_in_tvalid   (in_tvalid),
      .o_in_tready   (in_tready),
      .i_in_tdata    (in_tdata),
      .i_in_tlast    (in_tlast),
      .i_in_tuser    (in_tuser),
      .o_out_tvalid  (out_tvalid),
      .i_out_tready  (out_tready),
      .o_out_tdata   (out_tdata),
      .o_out_tlast   (out_tlast),
      .o_out_tuser   (out_tuser),
      .o_irq         (irq),
      .o_err_irq     (err_irq)
  );

  tb_axil_master #(
      .ADDR_W(LITE_ADDR_W),
      .NAME  ("host")
  ) u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(host_awvalid),
      .i_awready(host_awready),
      .o_awaddr (host_awaddr),
      .o_awprot (host_awprot),
      .o_wvalid (host_wvalid),
      .i_wready (host_wready),
      .o_wdata  (host_wdata),
      .o_wstrb  (host_wstrb),
      .i_bvalid (host_bvalid),
      .o_bready (host_bready),
      .i_bresp  (host_bresp),
      .o_arvalid(host_arvalid),
      .i_arready(host_arready),
      .o_araddr (host_araddr),
      .o_arprot (host_arprot),
      .i_rvalid (host_rvalid),
      .o_rready (host_rready),
      .i_rdata  (host_rdata),
      .i_rresp  (host_rresp)
  );

  tb_axil_master #(
      .ADDR_W(KEY_ADDR_W),
      .NAME  ("key")
  ) u_key (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(key_awvalid),
      .i_awready(key_awready),
      .o_awaddr (key_awaddr),
      .o_awprot (key_awprot),
      .o_wvalid (key_wvalid),
      .i_wready (key_wready),
      .o_wdata  (key_wdata),
      .o_wstrb  (key_wstrb),
      .i_bvalid (key_bvalid),
      .o_bready (key_bready),
      .i_bresp  (key_bresp),
      .o_arvalid(key_arvalid),
      .i_arready(key_arready),
      .o_araddr (key_araddr),
      .o_arprot (key_arprot),
      .i_rvalid (key_rvalid),
      .o_rready (key_rready),
      .i_rdata  (key_rdata),
      .i_rresp  (key_rresp)
  );

  tb_axi_memory u_memory (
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

  tb_axis_source u_inline_in (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(in_tvalid),
      .i_tready(in_tready),
      .o_tdata (in_tdata),
      .o_tlast (in_tlast),
      .o_tuser (in_tuser)
  );

  tb_axis_sink u_inline_out (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(out_tvalid),
      .o_tready(out_tready),
      .i_tdata (out_tdata),
      .i_tlast (out_tlast),
      .i_tuser (out_tuser)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      reset_sampled = !rst_n;
    end
  end

  // port levels in and out of reset, judged before the next rising edge
  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (reset_sampled && !rst_n) begin
        if ({host_awready, host_wready, host_bvalid, host_arready, host_rvalid} != '0) begin
          fail("host port valid or ready high in reset");
        end
        if ({key_awready, key_wready, key_bvalid, key_arready, key_rvalid} != '0) begin
          fail("key port valid or ready high in reset");
        end
        if ({m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready} != '0) begin
          fail("AXI4 master valid or ready high in reset");
        end
        if ({in_tready, out_tvalid} != '0) fail("inline port valid or ready high in reset");
        if ({irq, err_irq} != '0) fail("interrupt high in reset");
      end else if (!reset_sampled && rst_n === 1'b1) begin
        if (m_rready !== 1'b1 || m_bready !== 1'b1)
          fail("o_m_rready or o_m_bready low outside reset");
      end
    end
  end

  // a command that runs too long ends the test
  always @(posedge clk) begin
    if (!test_failed && !test_passed && command_line > 0 && cycle - command_start > watchdog_limit) begin
      fail($sformatf(
           "watchdog: line %0d (%s) ran for %0d cycles", command_line, command_name, watchdog_limit
           ));
    end
  end

  final begin
    if (test_failed) $display("FAIL %s: %s", test_name, first_failure);
    else if (test_passed) $display("PASS %s", test_name);
    else $display("FAIL %s: the simulation ended before the end command", test_name);
  end

  // program helpers

  function automatic bit number(input string text, output logic [63:0] value);
    if (!parse_hex(text, value)) begin
      fail($sformatf("line %0d: %s is not a hex number", command_line, text));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit decimal(input string text, output longint unsigned value);
    if (!parse_decimal(text, value)) begin
      fail($sformatf("line %0d: %s is not a decimal number", command_line, text));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit bytes(input string text, output byte_queue_t data);
    if (!parse_bytes(text, data)) begin
      fail($sformatf("line %0d: %s is not a byte string", command_line, text));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int differences(input address_t address, input byte_queue_t expected,
                                     input bit print);
    int count = 0;
    foreach (expected[i]) begin
      bit [7:0] seen = memory_read(address + 64'(i));
      if (seen != expected[i]) begin
        if (print && count < DIFF_PRINT_LIMIT) begin
          $display("  %h: expected %02x, seen %02x", address + 64'(i), expected[i], seen);
        end
        count++;
      end
    end
    return count;
  endfunction

  function automatic void compare_memory(input string command, input address_t address,
                                         input byte_queue_t alternatives[$]);
    int best = -1;
    int best_count = 0;
    string note = "";
    foreach (alternatives[a]) begin
      int count = differences(address, alternatives[a], 1'b0);
      if (count == 0) return;
      if (best < 0 || count < best_count) begin
        best       = a;
        best_count = count;
      end
    end
    if (alternatives.size() > 1) note = " from the closest alternative";
    $display("%s at %h, line %0d: %0d of %0d bytes differ%s", command, address, command_line,
             best_count, alternatives[best].size(), note);
    void'(differences(address, alternatives[best], 1'b1));
    if (best_count > DIFF_PRINT_LIMIT) $display("  ...");
    fail($sformatf(
         "%s at %h (line %0d): %0d of %0d bytes differ",
         command,
         address,
         command_line,
         best_count,
         alternatives[best].size()
         ));
  endfunction

  // no whole 16-byte block may hold the refused bytes
  function automatic void check_refusal(input expectation_t refusal);
    byte_queue_t refused = refusal.alternatives[0];
    for (int block = 0; block + 16 <= refused.size(); block += 16) begin
      bit same = 1'b1;
      for (int i = block; i < block + 16; i++) begin
        if (memory_read(refusal.address + 64'(i)) != refused[i]) same = 1'b0;
      end
      if (same) begin
        fail($sformatf(
             "refuse at %h (line %0d): the block at %h holds the refused bytes",
             refusal.address,
             refusal.line,
             refusal.address + 64'(block)
             ));
      end
    end
  endfunction

  function automatic void check_writes();
    range_t merged[$];
    int reported = 0;
    foreach (written_ranges[i]) begin
      if (merged.size() != 0 && merged[$].high == written_ranges[i].low) begin
        merged[$].high = written_ranges[i].high;
      end else begin
        merged.push_back(written_ranges[i]);
      end
    end
    foreach (merged[i]) begin
      if (!allowed(merged[i].low, merged[i].high)) begin
        if (reported < DIFF_PRINT_LIMIT) begin
          $display("  write of [%h, %h) reaches outside the allowed ranges", merged[i].low,
                   merged[i].high);
        end
        reported++;
      end
    end
    if (reported != 0)
      fail($sformatf("%0d written ranges reach outside the allowed ranges", reported));
  endfunction

  // host and key port accesses

  task automatic port_write(input bit key_port, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, input logic [1:0] expected);
    logic [1:0] response;
    if (key_port) u_key.write(address[KEY_ADDR_W-1:0], data, strobe, response);
    else u_host.write(address, data, strobe, response);
    if (response != expected) begin
      fail($sformatf(
           "line %0d: %s write of %h to %h answered %0d, expected %0d",
           command_line,
           key_port ? "key" : "host",
           data,
           address,
           response,
           expected
           ));
    end else if (!key_port && response == LITE_OKAY && strobe == 4'hF) begin
      tb_coverage_pkg::collector.host_write(address, data);
    end
  endtask

  task automatic port_read(input bit key_port, input logic [15:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    if (key_port) u_key.read(address[KEY_ADDR_W-1:0], data, response);
    else u_host.read(address, data, response);
  endtask

  task automatic port_compare(input bit key_port, input logic [15:0] address,
                              input logic [31:0] expected, input logic [31:0] mask,
                              input logic [1:0] expected_response);
    logic [31:0] data;
    logic [ 1:0] response;
    port_read(key_port, address, data, response);
    if (response != expected_response) begin
      fail($sformatf(
           "line %0d: %s read of %h answered %0d, expected %0d",
           command_line,
           key_port ? "key" : "host",
           address,
           response,
           expected_response
           ));
    end else if ((data & mask) != (expected & mask)) begin
      fail($sformatf(
           "line %0d: %s read of %h gave %h, expected %h under mask %h",
           command_line,
           key_port ? "key" : "host",
           address,
           data,
           expected,
           mask
           ));
    end
  endtask

  task automatic port_poll(input bit key_port, input logic [15:0] address,
                           input logic [31:0] expected, input logic [31:0] mask,
                           input longint unsigned cycles);
    logic [31:0] data;
    logic [1:0] response;
    longint unsigned start = cycle;
    forever begin
      port_read(key_port, address, data, response);
      if (response != LITE_OKAY) begin
        fail($sformatf(
             "line %0d: %s poll of %h answered %0d",
             command_line,
             key_port ? "key" : "host",
             address,
             response
             ));
        break;
      end
      if ((data & mask) == (expected & mask)) break;
      if (cycle - start >= cycles) begin
        fail($sformatf(
             "line %0d: %s poll of %h still reads %h after %0d cycles, expected %h under mask %h",
             command_line,
             key_port ? "key" : "host",
             address,
             data,
             cycles,
             expected,
             mask
             ));
        break;
      end
    end
  endtask

  // commands

  function automatic bit arity_ok(input string name, input int arguments);
    case (name)
      "end", "busy_keep": return arguments == 0;
      "interleave", "order", "wait", "reset", "inline_stall", "inline_pause", "inline_drain", "inline_share",
          "read_beats_max", "busy":
      return arguments == 1;
      "read_cap", "job_cap": return arguments == 2;
      "cq_guard": return arguments == 3;
      "job_track": return arguments == 5;
      "cmpl_data", "rtrack": return arguments == 3;
      "write_id_limit": return arguments == 4;
      "mem", "allow", "csr_w", "key_w", "irq", "expect", "check", "share", "backlog", "inline_bp",
          "inline_rate":
      return arguments == 2;
      "config", "err", "csr_r", "key_r", "track", "fairness", "latency", "job", "inline_out_or":
      return arguments == 3;
      "refuse": return arguments == 2;
      // inline_out STATUS CYCLES BYTES waits for the sector
      "inline_out": return arguments == 2 || arguments == 3;
      "measure": return arguments == 3 || arguments == 4;
      "lat", "inline_in", "csr_w_resp", "key_w_resp", "csr_r_resp", "key_r_resp", "csr_poll", "key_poll":
      return arguments == 4;
      "stray", "stray_after": return arguments == 4;
      "bp": return arguments == 5;
      "lat_range": return arguments == 6;
      "compare": return arguments == 4;
      "window", "window_share": return arguments >= 4;
      "expect_any": return arguments >= 3;
      "outstanding": return arguments >= 2 && arguments % 2 == 0;
      default: return 1'b0;
    endcase
  endfunction

  // numbers of a command: hex by default, decimal where the format says so
  function automatic bit operands(input string words[$], input string kinds,
                                  output logic [63:0] values[6]);
    longint unsigned value;
    for (int i = 0; i < kinds.len(); i++) begin
      if (kinds[i] == "h" && !number(words[i+1], values[i])) return 1'b0;
      if (kinds[i] == "d") begin
        if (!decimal(words[i+1], value)) return 1'b0;
        values[i] = value;
      end
    end
    return 1'b1;
  endfunction

  task automatic run_command(input string words[$], output bit done);
    logic [63:0] values[6];
    byte_queue_t data;
    string name = words[0];
    int arguments = words.size() - 1;
    done = 1'b0;
    if (!arity_ok(name, arguments)) begin
      fail($sformatf("line %0d: unknown or malformed command %s", command_line, name));
      return;
    end

    case (name)
      "config": begin
        if (!operands(words, "ddd", values)) return;
        if (values[0] != 64'(NUM_QUEUES) || values[1] != 64'(NUM_KEY_SLOTS) || values[2] != 64'(NUM_PIPES)) begin
          fail($sformatf(
               "program needs config %0d %0d %0d, the testbench is built with %0d %0d %0d",
               values[0],
               values[1],
               values[2],
               NUM_QUEUES,
               NUM_KEY_SLOTS,
               NUM_PIPES
               ));
        end
      end
      "mem": begin
        if (!operands(words, "h", values) || !bytes(words[2], data)) return;
        foreach (data[i]) memory_write(values[0] + 64'(i), data[i]);
      end
      "lat": begin
        if (!operands(words, "dddd", values)) return;
        read_latency_min  = int'(values[0]);
        read_latency_max  = int'(values[1]);
        write_latency_min = int'(values[2]);
        write_latency_max = int'(values[3]);
      end
      "lat_range": begin
        if (!operands(words, "hhdddd", values)) return;
        u_memory.add_latency_range(values[0], values[1], int'(values[2]), int'(values[3]),
                                   int'(values[4]), int'(values[5]));
      end
      "bp": begin
        if (!operands(words, "ddddd", values)) return;
        stall_ar = int'(values[0]);
        stall_r  = int'(values[1]);
        stall_aw = int'(values[2]);
        stall_w  = int'(values[3]);
        stall_b  = int'(values[4]);
      end
      "interleave": begin
        if (!operands(words, "d", values)) return;
        interleave = int'(values[0]);
      end
      "order": begin
        if (words[1] != "oldest" && words[1] != "random") begin
          fail($sformatf("line %0d: order %s is neither oldest nor random", command_line, words[1]
               ));
          return;
        end
        oldest_first = words[1] == "oldest";
      end
      "err": begin
        error_range_t range;
        if (!operands(words, "hhh", values)) return;
        if (values[2] != 2 && values[2] != 3) begin
          fail($sformatf("line %0d: err response %0d is neither 2 nor 3", command_line, values[2]));
          return;
        end
        range.low      = values[0];
        range.high     = values[1];
        range.response = values[2][1:0];
        error_ranges.push_back(range);
      end
      "allow": begin
        range_t range;
        if (!operands(words, "hh", values)) return;
        range.low  = values[0];
        range.high = values[1];
        allow_ranges.push_back(range);
      end
      "csr_w", "key_w": begin
        if (!operands(words, "hh", values)) return;
        if (name == "csr_w" && values[0][15:0] >= QUEUE_REGS && values[0][15:0] < QUEUE_REGS +
            16'(QUEUE_STRIDE * NUM_QUEUES) && values[0][5:0] == CQ_HEAD_OFFSET) begin
          guard_head(int'((values[0][15:0] - QUEUE_REGS) / QUEUE_STRIDE), int'(values[1][15:0]));
        end
        port_write(name == "key_w", values[0][15:0], values[1][31:0], 4'hF, LITE_OKAY);
      end
      "csr_w_resp", "key_w_resp": begin
        if (!operands(words, "hhhh", values)) return;
        port_write(name == "key_w_resp", values[0][15:0], values[1][31:0], values[2][3:0],
                   values[3][1:0]);
      end
      "csr_r", "key_r": begin
        if (!operands(words, "hhh", values)) return;
        port_compare(name == "key_r", values[0][15:0], values[1][31:0], values[2][31:0], LITE_OKAY);
      end
      "csr_r_resp", "key_r_resp": begin
        if (!operands(words, "hhhh", values)) return;
        port_compare(name == "key_r_resp", values[0][15:0], values[1][31:0], values[2][31:0],
                     values[3][1:0]);
      end
      "csr_poll", "key_poll": begin
        if (!operands(words, "hhhd", values)) return;
        port_poll(name == "key_poll", values[0][15:0], values[1][31:0], values[2][31:0], values[3]);
      end
      "wait": begin
        if (!operands(words, "d", values)) return;
        repeat (int'(values[0])) @(negedge clk);
      end
      "reset": begin
        if (!operands(words, "d", values)) return;
        rst_n = 1'b0;
        u_inline_out.flush();
        repeat (values[0] == 0 ? 1 : int'(values[0])) @(negedge clk);
        rst_n = 1'b1;
        tb_coverage_pkg::collector.reset();
      end
      "stray", "stray_after": begin
        int unsigned sent = u_memory.strays_sent;
        longint unsigned start = cycle;
        if (words[1] != "r" && words[1] != "b") begin
          fail($sformatf("line %0d: stray channel %s is neither r nor b", command_line, words[1]));
          return;
        end
        if (!operands(words, "-hhd", values)) return;
        if (values[1] >= 64'(AXI_IDS) || values[2] > 3) begin
          fail($sformatf(
               "line %0d: no stray id %0h with response %0d", command_line, values[1], values[2]));
          return;
        end
        u_memory.arm_stray(words[1] == "b", int'(values[1]), values[2][1:0], name == "stray_after");
        while (u_memory.strays_sent == sent && cycle - start < values[3]) @(negedge clk);
        if (u_memory.strays_sent == sent) begin
          fail($sformatf(
               "line %0d: stray %s id %0h was not sent within %0d cycles",
               command_line,
               words[1],
               values[1],
               values[3]
               ));
        end
      end
      "irq": begin
        logic level;
        if (!operands(words, "dd", values)) return;
        if (values[1] > 1 || (values[0] >= 64'(NUM_QUEUES) && values[0] != 64'(ERR_IRQ_INDEX))) begin
          fail($sformatf(
               "line %0d: no interrupt %0d of level %0d", command_line, values[0], values[1]));
          return;
        end
        level = values[0] == 64'(ERR_IRQ_INDEX) ? err_irq : irq[values[0][5:0]];
        if (level !== values[1][0]) begin
          fail($sformatf(
               "line %0d: interrupt %0d is %b, expected %0d",
               command_line,
               values[0],
               level,
               values[1]
               ));
        end
      end
      "expect", "expect_any": begin
        expectation_t expectation;
        if (!operands(words, "h", values)) return;
        expectation.address = values[0];
        expectation.line    = command_line;
        for (int i = 2; i < words.size(); i++) begin
          if (!bytes(words[i], data)) return;
          if (i > 2 && data.size() != expectation.alternatives[0].size()) begin
            fail($sformatf("line %0d: expect_any strings differ in length", command_line));
            return;
          end
          expectation.alternatives.push_back(data);
        end
        expectations.push_back(expectation);
      end
      "outstanding": begin
        logic [63:0] low;
        logic [63:0] high;
        bit found = 1'b0;
        for (int i = 1; i < words.size(); i += 2) begin
          if (!number(words[i], low) || !number(words[i+1], high)) return;
          found |= u_memory.read_outstanding(low, high, previous_start);
        end
        if (!found) begin
          fail($sformatf(
               "line %0d: no read of the ranges was taken before line %0d and is still outstanding",
               command_line,
               previous_line
               ));
        end
      end
      "refuse": begin
        expectation_t refusal;
        if (!operands(words, "h", values) || !bytes(words[2], data)) return;
        refusal.address = values[0];
        refusal.line    = command_line;
        refusal.alternatives.push_back(data);
        refusals.push_back(refusal);
      end
      "check": begin
        byte_queue_t alternatives[$];
        if (!operands(words, "h", values) || !bytes(words[2], data)) return;
        alternatives.push_back(data);
        compare_memory("check", values[0], alternatives);
      end
      "measure": begin
        longint unsigned cycles;
        if (!operands(words, arguments == 4 ? "--dd" : "--d", values)) return;
        if (words[2] == "start") begin
          measure_starts[words[1]] = cycle;
        end else if (words[2] == "stop" && measure_starts.exists(words[1])) begin
          cycles = cycle - measure_starts[words[1]];
          $display("MEASURE %s cycles=%0d bytes=%0d gbps=%s%s", words[1], cycles, values[2],
                   gbps_text(values[2], cycles), arguments == 4 ? $sformatf(" minimum=%0d",
                                                                            values[3]) : "");
          if (arguments == 4 && real'(values[2]) * 8.0 * CLOCK_MHZ / 1000.0 <
              real'(values[3]) * real'(cycles)) begin
            fail($sformatf(
                 "%s: %s Gb/s is below %0d Gb/s", words[1], gbps_text(values[2], cycles), values[3]
                 ));
          end
        end else begin
          fail($sformatf("line %0d: measure %s %s without a start", command_line, words[1], words[2]
               ));
        end
      end
      "share": begin
        if (!operands(words, "dd", values)) return;
        share_weights[int'(values[0])] = int'(values[1]);
      end
      "track": begin
        if (!operands(words, "hhd", values)) return;
        track(values[0], values[1], int'(values[2]));
      end
      "rtrack": begin
        if (!operands(words, "hhd", values)) return;
        read_track(values[0], values[1], int'(values[2]));
      end
      "read_cap": begin
        if (!operands(words, "dd", values)) return;
        read_caps[int'(values[0])] = int'(values[1]);
      end
      "job_track": begin
        job_rings_t rings;
        if (!operands(words, "hhhhd", values)) return;
        rings.sq_low  = values[0];
        rings.sq_high = values[1];
        rings.cq_low  = values[2];
        rings.cq_high = values[3];
        rings.tenant  = int'(values[4]);
        job_rings.push_back(rings);
      end
      "cq_guard": begin
        cq_guard_t guard;
        if (!operands(words, "dhd", values)) return;
        if (values[2] == 0) begin
          fail($sformatf("line %0d: cq_guard of a ring without entries", command_line));
          return;
        end
        guard.queue   = int'(values[0]);
        guard.base    = values[1];
        guard.entries = int'(values[2]);
        guard.head    = 0;
        guard.tail    = 0;
        cq_guards.push_back(guard);
      end
      "job_cap": begin
        if (!operands(words, "dd", values)) return;
        job_caps[int'(values[0])] = int'(values[1]);
      end
      "read_beats_max": begin
        if (!operands(words, "d", values)) return;
        read_beats_limit = int'(values[0]);
      end
      "write_id_limit": begin
        if (!operands(words, "dddd", values)) return;
        write_ids_checked      = 1'b1;
        write_ids_limit        = int'(values[0]);
        write_ids_stalled      = int'(values[1]);
        write_ids_carry        = int'(values[2]);
        write_ids_stall_cycles = int'(values[3]);
      end
      "cmpl_data": begin
        completion_data_t check;
        if (!operands(words, "hh", values) || !bytes(words[3], data)) return;
        check.destination = values[1];
        check.data        = data;
        check.line        = command_line;
        completion_data[values[0]].push_back(check);
      end
      "busy": begin
        if (!operands(words, "h", values)) return;
        busy_marks.push_back(values[0]);
      end
      "busy_keep": busy_kept = 1'b1;
      "backlog": begin
        backlog_mark_t mark;
        if (!operands(words, "hd", values)) return;
        mark.address = values[0];
        mark.tenant  = int'(values[1]);
        backlog_marks.push_back(mark);
      end
      "fairness": begin
        if (!operands(words, "-dd", values)) return;
        check_fairness(words[1], values[1], values[2]);
      end
      "latency": begin
        if (!operands(words, "-hd", values)) return;
        wait_latency(words[1], values[1], values[2]);
      end
      "job": begin
        timed_job_t job;
        if (!operands(words, "-hd", values)) return;
        job.entry    = values[1];
        job.doorbell = u_host.write_taken_cycle;
        job.bytes    = values[2];
        timed_jobs[words[1]].push_back(job);
      end
      "compare": begin
        if (!operands(words, "--dd", values)) return;
        compare_groups(words[1], words[2], values[2], values[3]);
      end
      "window": begin
        string busy[$];
        if (!operands(words, "--dd", values)) return;
        for (int i = 5; i < words.size(); i++) busy.push_back(words[i]);
        compare_windows(words[1], words[2], values[2], values[3], 1'b0, busy);
      end
      "window_share": begin
        string busy[$];
        if (!operands(words, "--dd", values)) return;
        for (int i = 5; i < words.size(); i++) busy.push_back(words[i]);
        compare_windows(words[1], words[2], values[2], values[3], 1'b1, busy);
      end
      "inline_in": begin
        inline_user_t user;
        if (!operands(words, "hhh", values) || !bytes(words[4], data)) return;
        user           = '0;
        user.key_slot  = values[0][SLOT_W-1:0];
        user.lba       = values[1];
        user.decrypt   = values[2][0];
        user.sector_4k = values[2][1];
        u_inline_in.send(user, data);
      end
      "inline_out", "inline_out_or": begin
        bit waits = name == "inline_out" && arguments == 3;
        string kinds = waits ? "hd" : name == "inline_out" ? "h" : "h-h";
        int data_word = waits ? 3 : 2;
        if (!operands(words, kinds, values) || !bytes(words[data_word], data)) return;
        if (data.size() == 0 || data.size() % BEAT_BYTES != 0) begin
          fail($sformatf("line %0d: an inline sector is whole beats", command_line));
          return;
        end
        u_inline_out.expect_sector(status_e'(values[0][3:0]), data, name == "inline_out_or",
                                   status_e'(values[2][3:0]), command_line);
        if (waits) wait_inline(values[1]);
      end
      "inline_bp": begin
        if (!operands(words, "dd", values)) return;
        u_inline_in.valid_gap    = int'(values[0]);
        u_inline_out.ready_stall = int'(values[1]);
      end
      "inline_stall": begin
        if (!operands(words, "d", values)) return;
        u_inline_out.hold(values[0]);
      end
      "inline_pause": begin
        if (!operands(words, "d", values)) return;
        u_inline_in.pause(values[0]);
      end
      "inline_drain": begin
        if (!operands(words, "d", values)) return;
        wait_inline(values[0]);
      end
      "inline_rate": begin
        if (words[2] == "start") begin
          u_inline_in.restart_rate();
          u_inline_out.rate_bytes = 0;
        end else if (words[2] == "stop") begin
          inline_rate(words[1]);
        end else begin
          fail($sformatf(
               "line %0d: inline_rate %s is neither start nor stop", command_line, words[2]));
        end
      end
      "inline_share": begin
        if (!operands(words, "d", values)) return;
        share_weights[INLINE_SHARE_TENANT] = int'(values[0]);
        inline_tracked = 1'b1;
      end
      "end":   done = 1'b1;
      default: ;
    endcase
  endtask

  // Every window starts at a tracked payload beat and ends at the first beat that
  // brings it to WINDOW bytes. Only beats taken while every tenant with a share
  // was still backlogged are measured.
  function automatic void check_fairness(input string name, input longint unsigned window,
                                         input longint unsigned percent);
    longint unsigned span_end = '1;
    longint unsigned totals[int unsigned];
    longint unsigned window_bytes = 0;
    int unsigned weight_sum = 0;
    int last = -1;
    int span = 0;
    longint unsigned windows = 0;
    real low[int unsigned];
    real high[int unsigned];
    longint unsigned low_cycle[int unsigned];
    longint unsigned high_cycle[int unsigned];
    longint unsigned span_bytes = 0;
    longint unsigned span_totals[int unsigned];
    bit missed = 1'b0;

    if (inline_beats.size() != 0) merge_inline_beats();
    if (share_weights.size() == 0) begin
      fail($sformatf("line %0d: fairness %s without a share command", command_line, name));
      return;
    end
    foreach (share_weights[t]) begin
      weight_sum += share_weights[t];
      totals[t] = 0;
      low[t]    = 0.0;
      high[t]   = 0.0;
      low_cycle[t] = 0;
      high_cycle[t] = 0;
      span_totals[t] = 0;
      if (!backlog_ends.exists(t)) begin
        fail($sformatf("fairness %s: tenant %0d never read its last source byte", name, t));
        return;
      end
      if (backlog_ends[t] < span_end) span_end = backlog_ends[t];
    end
    while (span < share_beats.size() && share_beats[span].cycle <= span_end) begin
      span_bytes += share_beats[span].bytes;
      if (span_totals.exists(share_beats[span].tenant))
        span_totals[share_beats[span].tenant] += share_beats[span].bytes;
      span++;
    end

    for (int first = 0; first < span; first++) begin
      while (window_bytes < window && last + 1 < span) begin
        last++;
        window_bytes += share_beats[last].bytes;
        if (totals.exists(share_beats[last].tenant))
          totals[share_beats[last].tenant] += share_beats[last].bytes;
      end
      if (window_bytes < window) break;
      windows++;
      foreach (share_weights[t]) begin
        real deviation = real'(totals[t]) * real'(weight_sum) /
            (real'(window_bytes) * real'(share_weights[t])) - 1.0;
        if (windows == 1 || deviation < low[t]) begin
          low[t] = deviation;
          low_cycle[t] = share_beats[first].cycle;
        end
        if (windows == 1 || deviation > high[t]) begin
          high[t] = deviation;
          high_cycle[t] = share_beats[first].cycle;
        end
      end
      window_bytes -= share_beats[first].bytes;
      if (totals.exists(share_beats[first].tenant))
        totals[share_beats[first].tenant] -= share_beats[first].bytes;
    end

    $display("MEASURE %s windows=%0d window_bytes=%0d beats=%0d of %0d span_bytes=%0d", name,
             windows, window, span, share_beats.size(), span_bytes);
    $display("MEASURE %s span_start_cycle=%0d span_end_cycle=%0d", name,
             span > 0 ? share_beats[0].cycle : 0, span_end);
    // the windows of the lowest and highest deviation are named by their first beat
    foreach (share_weights[t]) begin
      real span_deviation = span_bytes == 0 ? 0.0 : real'(span_totals[t]) * real'(weight_sum) /
          (real'(span_bytes) * real'(share_weights[t])) - 1.0;
      $display("MEASURE %s tenant=%0d weight=%0d share=%0.2f%% span=%0.2f%% limit=%0d%%", name, t,
               share_weights[t], 100.0 * real'(share_weights[t]) / real'(weight_sum),
               100.0 * span_deviation, percent);
      $display("MEASURE %s tenant=%0d lowest=%0.2f%% at_cycle=%0d highest=%0.2f%% at_cycle=%0d",
               name, t, 100.0 * low[t], low_cycle[t], 100.0 * high[t], high_cycle[t]);
      if (-low[t] * 100.0 > real'(percent) || high[t] * 100.0 > real'(percent)) missed = 1'b1;
    end
    if (windows == 0) begin
      fail($sformatf(
           "fairness %s: %0d beats measured, not one window of %0d bytes", name, span, window));
    end else if (missed) begin
      target_misses.push_back(
          $sformatf("fairness %s: a tenant left its share by more than %0d%%", name, percent));
    end
  endfunction

  // sectors queued on the inline port, taken and expected out
  task automatic wait_inline(input longint unsigned limit);
    longint unsigned start = cycle;
    while (!(u_inline_in.idle() && u_inline_out.drained())) begin
      if (cycle - start > limit) begin
        fail($sformatf(
             "line %0d: inline port not drained after %0d cycles, %0d sectors still expected",
             command_line,
             limit,
             u_inline_out.expected.size()
             ));
        return;
      end
      @(negedge clk);
    end
  endtask

  // from the first input beat taken after the start to the last output beat taken
  function automatic void inline_rate(input string name);
    longint unsigned cycles;
    real per_cycle;
    if (!u_inline_in.first_taken_seen || u_inline_out.rate_bytes == 0) begin
      fail($sformatf("line %0d: inline_rate %s saw no traffic", command_line, name));
      return;
    end
    cycles = u_inline_out.last_beat_cycle - u_inline_in.first_taken_cycle + 1;
    per_cycle = real'(u_inline_out.rate_bytes) / real'(cycles);
    $display("MEASURE %s cycles=%0d bytes=%0d bytes_per_cycle=%0.2f of_pipe=%0.1f%% gbps=%s", name,
             cycles, u_inline_out.rate_bytes, per_cycle, 100.0 * per_cycle / real'(BLOCK_BYTES),
             gbps_text(u_inline_out.rate_bytes, cycles));
  endfunction

  // inline beats join the memory's beats in the order of their cycles
  function automatic void merge_inline_beats();
    share_beat_t merged[$];
    int next = 0;
    foreach (share_beats[i]) begin
      while (next < inline_beats.size() && inline_beats[next].cycle <= share_beats[i].cycle) begin
        merged.push_back(inline_beats[next]);
        next++;
      end
      merged.push_back(share_beats[i]);
    end
    while (next < inline_beats.size()) begin
      merged.push_back(inline_beats[next]);
      next++;
    end
    share_beats = merged;
    inline_beats.delete();
  endfunction

  // from the doorbell, the last host write, to the completion entry at address
  task automatic wait_latency(input string name, input address_t address,
                              input longint unsigned limit);
    longint unsigned start = u_host.write_taken_cycle;
    longint unsigned done = 0;
    bit seen = 1'b0;
    while (!seen && cycle - start <= limit + LATENCY_GRACE) begin
      if (completion_cycles.exists(address)) begin
        foreach (completion_cycles[address][i]) begin
          if (!seen && completion_cycles[address][i] >= start) begin
            done = completion_cycles[address][i];
            seen = 1'b1;
          end
        end
      end
      if (!seen) @(negedge clk);
    end
    if (!seen) begin
      fail($sformatf(
           "latency %s: no completion at %h within %0d cycles", name, address, limit + LATENCY_GRACE
           ));
      return;
    end
    $display("MEASURE %s cycles=%0d limit=%0d doorbell_cycle=%0d completion_cycle=%0d", name,
             done - start, limit, start, done);
    if (!busy_until(name, done)) return;
    if (done - start > limit) begin
      target_misses.push_back($sformatf(
                              "latency %s: %0d cycles, above %0d", name, done - start, limit));
    end
  endtask

  // Every queue marked busy must not have read its last source byte before the
  // timed job completed, or the job was not timed beside full queues.
  function automatic bit busy_until(input string name, input longint unsigned done);
    int early = 0;
    longint unsigned first_end = '1;
    foreach (busy_marks[i]) begin
      if (busy_ends.exists(i) && busy_ends[i] <= done) begin
        early++;
        if (busy_ends[i] < first_end) first_end = busy_ends[i];
      end
    end
    if (busy_marks.size() != 0) begin
      $display("MEASURE %s busy_queues=%0d ran_out=%0d", name, busy_marks.size(), early);
    end
    // kept marks are checked again at every later latency, since their reads are stamped once
    if (!busy_kept) begin
      busy_marks.delete();
      busy_ends.delete();
    end
    if (early != 0) begin
      fail($sformatf(
           "latency %s: %0d busy queues read their last source byte before the completion, the first in cycle %0d",
           name,
           early,
           first_end
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // the first completion of the job's entry at or after its doorbell
  function automatic bit job_completion(input timed_job_t job, output longint unsigned done);
    done = 0;
    if (completion_cycles.exists(job.entry)) begin
      foreach (completion_cycles[job.entry][c]) begin
        if (completion_cycles[job.entry][c] >= job.doorbell) begin
          done = completion_cycles[job.entry][c];
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Jobs of a group completed within the given cycles from the group's first
  // doorbell, and the longest time in the window without a completion. A group
  // with no job left after its window ran out of work, so its count is no rate.
  function automatic bit window_jobs(input string name, input longint unsigned cycles,
                                     output longint unsigned count,
                                     output longint unsigned longest_gap,
                                     output longint unsigned window_end);
    longint unsigned first = '1;
    longint unsigned previous;
    longint unsigned done;
    longint unsigned in_window[$];
    bit later = 1'b0;
    count = 0;
    longest_gap = 0;
    window_end = 0;
    if (!timed_jobs.exists(name)) begin
      fail($sformatf("line %0d: no job of group %s", command_line, name));
      return 1'b0;
    end
    foreach (timed_jobs[name][i]) begin
      if (timed_jobs[name][i].doorbell < first) first = timed_jobs[name][i].doorbell;
    end
    window_end = first + cycles;
    foreach (timed_jobs[name][i]) begin
      if (!job_completion(timed_jobs[name][i], done)) begin
        fail($sformatf(
             "group %s: no completion at %h after its doorbell", name, timed_jobs[name][i].entry));
        return 1'b0;
      end
      if (done <= window_end) in_window.push_back(done);
      else later = 1'b1;
    end
    if (!later) begin
      fail($sformatf(
           "window of %s: all %0d jobs completed within %0d cycles, so the group ran out of work",
           name,
           timed_jobs[name].size(),
           cycles
           ));
      return 1'b0;
    end
    in_window.sort();
    count = in_window.size();
    previous = first;
    foreach (in_window[i]) begin
      if (in_window[i] - previous > longest_gap) longest_gap = in_window[i] - previous;
      previous = in_window[i];
    end
    if (window_end - previous > longest_gap) longest_gap = window_end - previous;
    $display("MEASURE %s window_cycles=%0d jobs=%0d of %0d longest_gap=%0d first_doorbell=%0d",
             name, cycles, count, timed_jobs[name].size(), longest_gap, first);
    return 1'b1;
  endfunction

  // the jobs the second group completes in its window must be at least the given
  // percentage of those of the first, or with by_share at least the first's count
  // divided by the share and rounded down, and each busy group must still have a
  // job left after the second group's window
  function automatic void compare_windows(input string base, input string other,
                                          input longint unsigned cycles,
                                          input longint unsigned percent,
                                          input bit by_share,
                                          input string busy[$]);
    longint unsigned base_count;
    longint unsigned other_count;
    longint unsigned gap;
    longint unsigned base_end;
    longint unsigned other_end;
    if (!window_jobs(base, cycles, base_count, gap, base_end)) return;
    if (!window_jobs(other, cycles, other_count, gap, other_end)) return;
    foreach (busy[b]) begin
      longint unsigned last = 0;
      longint unsigned done;
      if (!timed_jobs.exists(busy[b])) begin
        fail($sformatf("line %0d: no job of group %s", command_line, busy[b]));
        return;
      end
      foreach (timed_jobs[busy[b]][i]) begin
        if (!job_completion(timed_jobs[busy[b]][i], done)) begin
          fail($sformatf(
               "group %s: no completion at %h after its doorbell", busy[b], timed_jobs[busy[b]][i].entry
               ));
          return;
        end
        if (done > last) last = done;
      end
      $display("MEASURE %s last_completion=%0d window_end=%0d", busy[b], last, other_end);
      if (last <= other_end) begin
        fail($sformatf("window of %s: group %s had no job left after cycle %0d", other, busy[b],
                       other_end));
        return;
      end
    end
    if (by_share) begin
      if (percent == 0) begin
        fail($sformatf("line %0d: window_share of %s with a share of 0", command_line, other));
        return;
      end
      $display("MEASURE %s against %s jobs=%0d of %0d kept=%0.1f%% share=1/%0d limit=%0d jobs",
               other, base, other_count, base_count,
               base_count == 0 ? 0.0 : 100.0 * real'(other_count) / real'(base_count), percent,
               base_count / percent);
    end else begin
      $display("MEASURE %s against %s jobs=%0d of %0d kept=%0.1f%% limit=%0d%%", other, base,
               other_count, base_count,
               base_count == 0 ? 0.0 : 100.0 * real'(other_count) / real'(base_count), percent);
    end
    if (base_count == 0) begin
      fail($sformatf("window of %s: no job completed in %0d cycles", base, cycles));
    end else if (by_share && other_count < base_count / percent) begin
      target_misses.push_back($sformatf(
                              "%s: %0d jobs in %0d cycles against %0d for %s, below its share of %0d (1 in %0d)",
                              other,
                              other_count,
                              cycles,
                              base_count,
                              base,
                              base_count / percent,
                              percent
                              ));
    end else if (!by_share && other_count * 100 < base_count * percent) begin
      target_misses.push_back($sformatf(
                              "%s: %0d jobs in %0d cycles against %0d for %s, below %0d%%",
                              other,
                              other_count,
                              cycles,
                              base_count,
                              base,
                              percent
                              ));
    end
  endfunction

  // throughput from the first doorbell to the last completion, and mean latency
  function automatic bit group_figures(input string name, output real gbps, output real latency);
    longint unsigned first = '1;
    longint unsigned last = 0;
    longint unsigned bytes = 0;
    longint unsigned total = 0;
    if (!timed_jobs.exists(name)) begin
      fail($sformatf("line %0d: no job of group %s", command_line, name));
      return 1'b0;
    end
    foreach (timed_jobs[name][i]) begin
      timed_job_t job = timed_jobs[name][i];
      longint unsigned done = 0;
      bit seen = 1'b0;
      if (completion_cycles.exists(job.entry)) begin
        foreach (completion_cycles[job.entry][c]) begin
          if (!seen && completion_cycles[job.entry][c] >= job.doorbell) begin
            done = completion_cycles[job.entry][c];
            seen = 1'b1;
          end
        end
      end
      if (!seen) begin
        fail($sformatf("group %s: no completion at %h after its doorbell", name, job.entry));
        return 1'b0;
      end
      if (job.doorbell < first) first = job.doorbell;
      if (done > last) last = done;
      bytes += job.bytes;
      total += done - job.doorbell;
    end
    gbps = real'(bytes) * 8.0 * CLOCK_MHZ / real'(last - first) / 1000.0;
    latency = real'(total) / real'(timed_jobs[name].size());
    $display("MEASURE %s jobs=%0d bytes=%0d cycles=%0d gbps=%0.3f mean_latency=%0.1f", name,
             timed_jobs[name].size(), bytes, last - first, gbps, latency);
    return 1'b1;
  endfunction

  // the second group may lose at most the given percentages against the first
  function automatic void compare_groups(input string base, input string other,
                                         input longint unsigned throughput_percent,
                                         input longint unsigned latency_percent);
    real base_gbps;
    real base_latency;
    real other_gbps;
    real other_latency;
    real throughput_change;
    real latency_change;
    if (!group_figures(base, base_gbps, base_latency)) return;
    if (!group_figures(other, other_gbps, other_latency)) return;
    throughput_change = 100.0 * (other_gbps / base_gbps - 1.0);
    latency_change = 100.0 * (other_latency / base_latency - 1.0);
    $display("MEASURE %s against %s throughput=%0.2f%% limit=-%0d%% latency=%0.2f%% limit=+%0d%%",
             other, base, throughput_change, throughput_percent, latency_change, latency_percent);
    if (-throughput_change > real'(throughput_percent)) begin
      target_misses.push_back($sformatf(
                              "%s: throughput %0.2f%% against %s, below -%0d%%",
                              other,
                              throughput_change,
                              base,
                              throughput_percent
                              ));
    end
    if (latency_change > real'(latency_percent)) begin
      target_misses.push_back($sformatf(
                              "%s: mean completion latency %0.2f%% against %s, above +%0d%%",
                              other,
                              latency_change,
                              base,
                              latency_percent
                              ));
    end
  endfunction

  // final checks of the end command
  task automatic end_checks();
    defer_finish = 1'b1;
    foreach (expectations[i]) begin
      command_line = expectations[i].line;
      compare_memory(expectations[i].alternatives.size() > 1 ? "expect_any" : "expect",
                     expectations[i].address, expectations[i].alternatives);
    end
    foreach (refusals[i]) check_refusal(refusals[i]);
    check_writes();
    u_memory.report_port_checks();
    if (!u_inline_in.idle())
      fail($sformatf("%0d inline sectors were never taken", u_inline_in.sectors.size()));
    if (!u_inline_out.drained()) begin
      fail($sformatf("%0d expected inline sectors never left", u_inline_out.expected.size()));
    end
    foreach (target_misses[i]) fail(target_misses[i]);
    tb_coverage_pkg::collector.finish();
    $display("INFO %0d cycles, %0d expectations, %0d written ranges", cycle, expectations.size(),
             written_ranges.size());
    if (!test_failed) begin
      test_passed = 1'b1;
      $display("TEST PASSED");
    end
    $finish;
  endtask

  // program interpreter
  initial begin
    string path;
    string line;
    string words[$];
    int file;
    bit done;
    rst_n          = 1'b0;
    reset_sampled  = 1'b1;
    command_line   = 0;
    command_start  = 0;
    previous_start = 0;
    previous_line  = 0;
    last_line      = 0;
    command_name   = "";
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = DEFAULT_WATCHDOG;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("program=%s", path)) path = "";
    if (!$value$plusargs("test=%s", test_name)) test_name = path.len() != 0 ? path : "tb_top";
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    file  = path.len() != 0 ? $fopen(path, "r") : 0;
    if (file == 0) begin
      fail($sformatf("cannot open the program \"%s\" (+program=PATH)", path));
    end else begin
      done = 1'b0;
      while (!done && !test_failed && $fgets(
          line, file
      ) != 0) begin
        command_line++;
        split_words(line, words);
        if (words.size() == 0 || words[0][0] == "#") continue;
        previous_start = command_start;
        previous_line  = last_line;
        last_line      = command_line;
        command_start  = cycle;
        command_name   = words[0];
        if (trace && command_name != "mem" && command_name != "expect") begin
          $display("TRACE cycle %0d line %0d: %s", cycle, command_line,
                   line[line.len()-1] == "\n" ? line.substr(0, line.len() - 2) : line);
        end
        run_command(words, done);
      end
      $fclose(file);
      if (test_failed) begin
        @(negedge clk);
      end else if (!done) begin
        fail("the program has no end command");
      end else begin
        end_checks();
      end
    end
  end

endmodule
