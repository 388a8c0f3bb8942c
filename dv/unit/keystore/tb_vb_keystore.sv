module tb_vb_keystore #(
    parameter int unsigned NUM_KEY_SLOTS = 16,
    parameter int unsigned NUM_PIPES = 2,
    parameter int RANDOM_COMMANDS = 400,
    parameter int WATCHDOG_CYCLES = 400000
);

  import vb_pkg::*;
  import tb_axil_pkg::*;
  import tb_keystore_pkg::*;

  localparam int unsigned READERS = NUM_PIPES + 1;
  localparam logic [7:0] ADDR_DATA0 = 8'h00;
  localparam logic [7:0] ADDR_SLOT = 8'h20;
  localparam logic [7:0] ADDR_OWNER = 8'h24;
  localparam logic [7:0] ADDR_CMD = 8'h28;
  localparam logic [7:0] ADDR_STATUS = 8'h2C;
  localparam logic [7:0] ADDR_SLOT_STATE = 8'h30;
  localparam int LOAD_LIMIT = 16;

  logic                       clk;
  logic                       rst_n;

  // engine side
  logic                       adm_valid;
  key_slot_t                  adm_slot;
  tenant_t                    adm_tenant;
  logic                       adm_rsp_valid;
  logic                       adm_rsp_ok;
  logic                       inline_adm_rsp_valid;
  logic                       inline_adm_rsp_ok;
  logic                       key_rd_valid;
  logic                       key_rd_ready;
  key_slot_t                  key_rd_slot;
  tenant_t                    key_rd_tenant;
  logic                       key_rd_data_valid;
  logic       [    KEY_W-1:0] key_rd_data;
  logic                       key_rd_error;
  logic       [NUM_PIPES-1:0] tk_rd_valid;
  logic       [NUM_PIPES-1:0] tk_rd_ready;
  key_slot_t                  tk_rd_slot        [NUM_PIPES];
  tenant_t                    tk_rd_tenant      [NUM_PIPES];
  logic       [NUM_PIPES-1:0] tk_rd_data_valid;
  block_t                     tk_rd_data        [NUM_PIPES];
  logic       [NUM_PIPES-1:0] tk_rd_error;
  tk_count_t                  tk_pending        [NUM_PIPES];
  logic       [NUM_PIPES-1:0] tk_answer;
  logic                       free_query_valid;
  key_slot_t                  free_query_slot;
  logic                       busy_desc;
  logic                       busy_cache;
  logic                       busy_inline;
  logic                       inval_valid;
  key_slot_t                  inval_slot;
  logic                       inval_done;
  logic                       log_valid;
  log_event_t                 log_event;

  vb_keystore #(
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_key_awvalid      (key_bus.awvalid),
      .o_key_awready      (key_bus.awready),
      .i_key_awaddr       (key_bus.awaddr[7:0]),
      .i_key_awprot       (key_bus.awprot),
      .i_key_wvalid       (key_bus.wvalid),
      .o_key_wready       (key_bus.wready),
      .i_key_wdata        (key_bus.wdata),
      .i_key_wstrb        (key_bus.wstrb),
      .o_key_bvalid       (key_bus.bvalid),
      .i_key_bready       (key_bus.bready),
      .o_key_bresp        (key_bus.bresp),
      .i_key_arvalid      (key_bus.arvalid),
      .o_key_arready      (key_bus.arready),
      .i_key_araddr       (key_bus.araddr[7:0]),
      .i_key_arprot       (key_bus.arprot),
      .o_key_rvalid       (key_bus.rvalid),
      .i_key_rready       (key_bus.rready),
      .o_key_rdata        (key_bus.rdata),
      .o_key_rresp        (key_bus.rresp),
      .i_adm_valid        (adm_valid),
      .i_adm_slot         (adm_slot),
      .i_adm_tenant       (adm_tenant),
      .o_adm_rsp_valid    (adm_rsp_valid),
      .o_adm_rsp_ok       (adm_rsp_ok),
      .i_inline_adm_valid    (adm_valid),
      .i_inline_adm_slot     (adm_slot),
      .i_inline_adm_tenant   (adm_tenant),
      .o_inline_adm_rsp_valid(inline_adm_rsp_valid),
      .o_inline_adm_rsp_ok   (inline_adm_rsp_ok),
      .i_key_rd_valid     (key_rd_valid),
      .o_key_rd_ready     (key_rd_ready),
      .i_key_rd_slot      (key_rd_slot),
      .i_key_rd_tenant    (key_rd_tenant),
      .o_key_rd_data_valid(key_rd_data_valid),
      .o_key_rd_data      (key_rd_data),
      .o_key_rd_error     (key_rd_error),
      .i_tk_rd_valid      (tk_rd_valid),
      .o_tk_rd_ready      (tk_rd_ready),
      .i_tk_rd_slot       (tk_rd_slot),
      .i_tk_rd_tenant     (tk_rd_tenant),
      .o_tk_rd_data_valid (tk_rd_data_valid),
      .o_tk_rd_data       (tk_rd_data),
      .o_tk_rd_error      (tk_rd_error),
      .i_tk_pending       (tk_pending),
      .i_tk_answer        (tk_answer),
      .o_free_query_valid (free_query_valid),
      .o_free_query_slot  (free_query_slot),
      .i_free_busy_desc   (busy_desc),
      .i_free_busy_cache  (busy_cache),
      .i_free_busy_inline (busy_inline),
      .o_inval_valid      (inval_valid),
      .o_inval_slot       (inval_slot),
      .i_inval_done       (inval_done),
      .o_log_valid        (log_valid),
      .o_log              (log_event)
  );

  tb_axil_if key_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  key_port master;

  // the key port decodes eight address bits
  logic unused_address;
  assign unused_address = ^{key_bus.awaddr[15:8], key_bus.araddr[15:8]};

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference model of the key port
  typedef struct {
    slot_state_e      state;
    tenant_t          owner;
    logic [KEY_W-1:0] key;
  } slot_model_t;

  typedef struct {
    int due;
    int slot;
    bit ok;
    bit in_range;
  } admission_t;

  typedef struct {
    int      due;
    int      reader;
    int      slot;
    tenant_t tenant;
    bit      direct;
    bit      refused;
    bit      logged;
  } key_read_t;

  slot_model_t slots              [MAX_KEY_SLOTS];
  word_t       staging_model      [            8];
  key_slot_t   key_slot_model;
  tenant_t     key_owner_model;
  key_result_e result_model;
  bit          free_running;
  int          free_slot;
  int          free_cycle;
  int          last_command_cycle;
  int          pending_load;
  int          jobs               [MAX_KEY_SLOTS];
  int          pins               [MAX_KEY_SLOTS];
  int          adm_in_flight      [MAX_KEY_SLOTS];
  admission_t  adm_expected       [            $];
  key_read_t   read_expected      [            $];

  // agent controls
  int          adm_rate;
  int          adm_fixed_slot;
  int          adm_owner_rate;
  int          remove_rate;
  int          read_rate;
  int          noise_rate;
  int          inval_delay_max;
  bit          desc_registered;
  int          window_base;
  int          window_size;
  bit          hold_inval;
  bit          hold_cache_busy;
  bit          hold_inline_busy;

  // agent state
  int          cycle;
  bit          read_pending       [      READERS];
  int          read_slot          [      READERS];
  tenant_t     read_tenant        [      READERS];

  // a directed read on the first tweak reader, outside the job model, with
  // its expected outcome, and the tweak requests a free must wait for
  bit          direct_valid;
  key_slot_t   direct_slot;
  tenant_t     direct_tenant;
  bit          direct_refused;
  tk_count_t   pending_drive      [    NUM_PIPES];
  bit          answer_drive       [    NUM_PIPES];
  int          refusals_checked;
  logic        desc_busy_next;
  int          inval_countdown;
  bit          inval_seen;
  bit          zero_seen;
  int          first_query_cycle;

  word_t       read_data;

  // statistics
  int          errors;
  int          adm_ok_count;
  int          adm_refused_count;
  int          adm_log_cycle      [            $];
  bit          adm_log_ok         [            $];
  int          race_ok_before;
  int          race_refused_after;
  int          key_reads_checked;
  int          frees_done;
  int          loads_done;
  int          results_seen       [           16];
  int          resets;

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $time, message);
  endtask

  function automatic logic [KEY_W-1:0] staged_key();
    logic [KEY_W-1:0] key;
    for (int w = 0; w < 4; w++) begin
      key[127-32*w-:32] = staging_model[w];
      key[255-32*w-:32] = staging_model[4+w];
    end
    return key;
  endfunction

  function automatic logic [KEY_W-1:0] ram_word(input key_slot_t slot);
    return u_dut.u_sram.u_ram.mem_r[int'(slot)];
  endfunction

  // jobs and key reads in flight reference a slot
  function automatic bit slot_referenced(input key_slot_t slot);
    return jobs[slot] != 0 || pins[slot] != 0;
  endfunction

  function automatic word_t apply_strobe(input word_t old_value, input word_t data,
                                         input logic [3:0] strobe);
    word_t result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    return result;
  endfunction

  // expected read of a key-port register in the cycle it is handled
  function automatic response_t expected_read(input logic [5:0] word_index);
    response_t result;
    int word;
    bit settled;
    word = int'(word_index);
    settled = (cycle > last_command_cycle + 2);
    result.data = '0;
    result.resp = RESP_OKAY;
    result.check_data = 1'b1;
    if (word > 13) begin
      result.resp = RESP_SLVERR;
    end else if (word == 8) begin
      result.data = word_t'(key_slot_model);
    end else if (word == 9) begin
      result.data = word_t'(key_owner_model);
    end else if (word == 11) begin
      result.data = {20'd0, 4'(result_model), 7'd0, free_running};
      result.check_data = settled;
    end else if (word == 12) begin
      if (int'(key_slot_model) < NUM_KEY_SLOTS) begin
        result.data[1:0] = slots[key_slot_model].state;
        result.data[7:4] = slots[key_slot_model].owner;
      end
      result.check_data = settled;
    end else if (word == 13) begin
      result.data = word_t'(NUM_KEY_SLOTS);
    end
    return result;
  endfunction

  // Random slots come from a window of at most 32, so that admissions and
  // reads meet loaded keys in the largest build too.
  function automatic key_slot_t pick_slot();
    return key_slot_t'(window_base + $urandom_range(window_size - 1));
  endfunction

  task automatic clear_model();
    for (int s = 0; s < NUM_KEY_SLOTS; s++) begin
      slots[s].state = SLOT_EMPTY;
      slots[s].owner = '0;
      jobs[s] = 0;
      pins[s] = 0;
      adm_in_flight[s] = 0;
    end
    for (int w = 0; w < 8; w++) staging_model[w] = '0;
    key_slot_model = '0;
    key_owner_model = '0;
    result_model = KEY_RES_OK;
    free_running = 1'b0;
    free_slot = -1;
    pending_load = -1;
    last_command_cycle = -10;
    adm_expected.delete();
    read_expected.delete();
    master.read_expected.delete();
    master.write_expected.delete();
    for (int r = 0; r < READERS; r++) read_pending[r] = 1'b0;
    direct_valid = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      pending_drive[p] = '0;
      answer_drive[p]  = 1'b0;
    end
    desc_busy_next = 1'b0;
    inval_countdown = -1;
    inval_seen = 1'b0;
    zero_seen = 1'b0;
    first_query_cycle = -1;
  endtask

  // register-side events, seen in the cycle the key store handles them
  task automatic observe_register_side();
    if (u_dut.u_regs.rd_valid) begin
      master.read_expected.push_back(expected_read(u_dut.u_regs.rd_addr[7:2]));
    end
    if (u_dut.u_regs.wr_valid) begin
      int word;
      word = int'(u_dut.u_regs.wr_addr[7:2]);
      master.write_expected.push_back('{data: '0, resp: (word > 13) ? RESP_SLVERR : RESP_OKAY,
                                      check_data: 1'b0});
      if (word < 8) begin
        staging_model[word] = apply_strobe(staging_model[word], u_dut.u_regs.wr_data,
                                           u_dut.u_regs.wr_strb);
      end else if (word == 8) begin
        key_slot_model =
            SLOT_W'(apply_strobe(word_t'(key_slot_model), u_dut.u_regs.wr_data,
                                 u_dut.u_regs.wr_strb));
      end else if (word == 9) begin
        key_owner_model =
            TENANT_W'(apply_strobe(word_t'(key_owner_model), u_dut.u_regs.wr_data,
                                   u_dut.u_regs.wr_strb));
      end else if (word == 10 && u_dut.u_regs.wr_strb[0]) begin
        command(u_dut.u_regs.wr_data[1:0]);
      end
    end
  endtask

  task automatic command(input logic [1:0] code);
    key_slot_t slot;
    slot = key_slot_model;
    last_command_cycle = cycle;
    if (free_running) begin
      result_model = KEY_RES_BUSY;
    end else if (code == 2'd1) begin
      if (int'(slot) >= NUM_KEY_SLOTS) begin
        result_model = KEY_RES_RANGE;
      end else if (slots[slot].state != SLOT_EMPTY) begin
        result_model = KEY_RES_OCCUPIED;
      end else begin
        result_model = KEY_RES_OK;
        pending_load = int'(slot);
        slots[slot].key = staged_key();
        slots[slot].owner = key_owner_model;
        loads_done++;
      end
    end else if (code == 2'd2) begin
      if (int'(slot) >= NUM_KEY_SLOTS) begin
        result_model = KEY_RES_RANGE;
      end else if (slots[slot].state == SLOT_EMPTY) begin
        result_model = KEY_RES_EMPTY;
      end else begin
        result_model = KEY_RES_OK;
        slots[slot].state = SLOT_FREEING;
        free_running = 1'b1;
        free_slot = int'(slot);
        free_cycle = cycle;
        inval_seen = 1'b0;
        zero_seen = 1'b0;
        first_query_cycle = -1;
      end
    end else begin
      result_model = KEY_RES_BAD_CMD;
    end
    results_seen[result_model]++;
    for (int w = 0; w < 8; w++) staging_model[w] = '0;
  endtask

  // engine-side agents, driven at the falling edge
  task automatic drive_agents();
    // admissions
    adm_valid = ($urandom_range(99) < adm_rate);
    if (adm_fixed_slot >= 0) begin
      adm_slot = key_slot_t'(adm_fixed_slot);
    end else if ($urandom_range(9) == 0) begin
      adm_slot = key_slot_t'($urandom);
    end else begin
      adm_slot = pick_slot();
    end
    if (int'(adm_slot) < NUM_KEY_SLOTS && $urandom_range(99) < adm_owner_rate) begin
      adm_tenant = slots[adm_slot].owner;
    end else begin
      adm_tenant = tenant_t'($urandom);
    end

    // job removal, from the first slot with jobs at a random start
    if ($urandom_range(99) < remove_rate) begin
      int start;
      start = int'(pick_slot());
      for (int i = 0; i < NUM_KEY_SLOTS; i++) begin
        key_slot_t slot;
        slot = key_slot_t'((start + i) % NUM_KEY_SLOTS);
        if (jobs[slot] > 0) begin
          jobs[slot]--;
          break;
        end
      end
    end

    // key reads name a slot with a job, and hold it until the data is back
    for (int r = 0; r < READERS; r++) begin
      if (!read_pending[r] && $urandom_range(99) < read_rate) begin
        int start;
        start = int'(pick_slot());
        for (int i = 0; i < window_size; i++) begin
          key_slot_t slot;
          slot = key_slot_t'(window_base + (start - window_base + i) % window_size);
          if (jobs[slot] > 0) begin
            read_pending[r] = 1'b1;
            read_slot[r] = int'(slot);
            read_tenant[r] = slots[slot].owner;
            pins[slot]++;
            break;
          end
        end
      end
    end
    key_rd_valid  = read_pending[0];
    key_rd_slot   = key_slot_t'(read_pending[0] ? read_slot[0] : $urandom);
    key_rd_tenant = read_pending[0] ? read_tenant[0] : tenant_t'($urandom);
    for (int p = 0; p < NUM_PIPES; p++) begin
      tk_rd_valid[p]  = read_pending[1+p];
      tk_rd_slot[p]   = key_slot_t'(read_pending[1+p] ? read_slot[1+p] : $urandom);
      tk_rd_tenant[p] = read_pending[1+p] ? read_tenant[1+p] : tenant_t'($urandom);
      tk_pending[p]   = pending_drive[p];
      tk_answer[p]    = answer_drive[p];
    end
    if (direct_valid) begin
      tk_rd_valid[0]  = 1'b1;
      tk_rd_slot[0]   = direct_slot;
      tk_rd_tenant[0] = direct_tenant;
    end

    // busy inputs, the descriptor engine answers one cycle late
    begin
      logic pinned;
      pinned = free_query_valid && int'(free_query_slot) < NUM_KEY_SLOTS &&
          pins[free_query_slot] != 0;
      busy_desc = desc_registered ? desc_busy_next :
          (free_query_valid && int'(free_query_slot) < NUM_KEY_SLOTS &&
           (jobs[free_query_slot] != 0 || adm_in_flight[free_query_slot] != 0));
      busy_desc = busy_desc || ($urandom_range(99) < noise_rate);
      busy_cache = pinned || hold_cache_busy || ($urandom_range(99) < noise_rate);
      busy_inline = hold_inline_busy || ($urandom_range(99) < noise_rate);
    end

    // invalidation responder
    inval_done = 1'b0;
    if (inval_valid && !hold_inval) begin
      if (inval_countdown < 0) inval_countdown = $urandom_range(inval_delay_max);
      if (inval_countdown == 0) begin
        inval_done = 1'b1;
        inval_countdown = -1;
      end else begin
        inval_countdown--;
      end
    end else begin
      inval_countdown = -1;
    end
  endtask

  // checks and model updates, 1 ns after the falling edge
  task automatic observe();
    if (!rst_n) begin
      if (key_bus.awready || key_bus.wready || key_bus.arready || key_bus.bvalid || key_bus.rvalid) begin
        fail("key port active in reset");
      end
      if (key_rd_ready || tk_rd_ready != '0 || key_rd_data_valid || tk_rd_data_valid != '0) begin
        fail("key read port active in reset");
      end
      if (adm_rsp_valid || free_query_valid || inval_valid || log_valid) begin
        fail("valid output high in reset");
      end
      return;
    end

    // every refused read is logged once, in its stage cycle
    if (log_valid) begin
      int index;
      index = -1;
      foreach (read_expected[i]) begin
        if (index < 0 && read_expected[i].due == cycle + 1 && read_expected[i].refused) index = i;
      end
      if (index < 0) begin
        fail($sformatf("unexpected log event %p", log_event));
      end else begin
        read_expected[index].logged = 1'b1;
        if (log_event.code != LOG_KEY_REFUSED || log_event.queue != '0 ||
            log_event.detail != {read_expected[index].tenant, 2'b00,
                                 key_slot_t'(read_expected[index].slot)}) begin
          fail($sformatf("refused read logged as %p", log_event));
        end
      end
    end

    observe_register_side();

    // the inline port's key check mirrors the admission port on the same requests
    if (inline_adm_rsp_valid !== adm_rsp_valid || inline_adm_rsp_ok !== adm_rsp_ok) begin
      fail("inline key check differs from the admission answer");
    end

    // admission requests see the state of their own cycle
    if (adm_valid) begin
      admission_t a;
      a.due = cycle + 2;
      a.slot = int'(adm_slot);
      a.in_range = int'(adm_slot) < NUM_KEY_SLOTS;
      a.ok = a.in_range && slots[adm_slot].state == SLOT_VALID &&
          slots[adm_slot].owner == adm_tenant;
      if (a.in_range) adm_in_flight[a.slot]++;
      adm_expected.push_back(a);
    end

    if (pending_load >= 0) begin
      slots[pending_load].state = SLOT_VALID;
      pending_load = -1;
    end

    // admission responses
    if (adm_rsp_valid) begin
      admission_t a;
      if (adm_expected.size() == 0 || adm_expected[0].due != cycle) begin
        fail("admission response at the wrong cycle");
      end else begin
        a = adm_expected.pop_front();
        if (a.in_range) adm_in_flight[a.slot]--;
        if (adm_rsp_ok !== a.ok) begin
          fail($sformatf(
               "admission of slot %0d answered %0b, expected %0b", a.slot, adm_rsp_ok, a.ok));
        end
        adm_log_cycle.push_back(a.due - 2);
        adm_log_ok.push_back(adm_rsp_ok);
        if (adm_rsp_ok) begin
          jobs[a.slot]++;
          adm_ok_count++;
        end else begin
          adm_refused_count++;
        end
      end
    end else if (adm_expected.size() != 0 && adm_expected[0].due <= cycle) begin
      fail("admission response missing");
      void'(adm_expected.pop_front());
    end

    // key read handshakes and returned data
    for (int r = 0; r < READERS; r++) begin
      logic valid;
      logic ready;
      valid = (r == 0) ? key_rd_valid : tk_rd_valid[r-1];
      ready = (r == 0) ? key_rd_ready : tk_rd_ready[r-1];
      if (valid && ready && r == 1 && direct_valid) begin
        read_expected.push_back('{due: cycle + 2, reader: r, slot: int'(direct_slot),
                                tenant: direct_tenant, direct: 1'b1, refused: direct_refused,
                                logged: 1'b0});
        direct_valid = 1'b0;
      end else if (valid && ready) begin
        read_expected.push_back('{due: cycle + 2, reader: r, slot: read_slot[r],
                                tenant: read_tenant[r], direct: 1'b0, refused: 1'b0,
                                logged: 1'b0});
        read_pending[r] = 1'b0;
      end
    end
    for (int r = 0; r < READERS; r++) begin
      logic data_valid;
      data_valid = (r == 0) ? key_rd_data_valid : tk_rd_data_valid[r-1];
      if (data_valid) begin
        int index;
        index = -1;
        foreach (read_expected[i]) begin
          if (index < 0 && read_expected[i].reader == r) index = i;
        end
        if (index < 0 || read_expected[index].due != cycle) begin
          fail($sformatf("key read data for reader %0d at the wrong cycle", r));
        end else begin
          key_read_t e;
          e = read_expected[index];
          read_expected.delete(index);
          if (e.refused) begin
            if (tk_rd_error[r-1] !== 1'b1 || tk_rd_data[r-1] !== '0 || !e.logged) begin
              fail($sformatf("read of slot %0d for tenant %0d not refused", e.slot, e.tenant));
            end
            refusals_checked++;
          end else if (((r == 0) ? key_rd_error : tk_rd_error[r-1]) !== 1'b0) begin
            fail($sformatf("read of slot %0d for tenant %0d refused", e.slot, e.tenant));
          end else if (r == 0 && key_rd_data !== slots[e.slot].key) begin
            fail($sformatf(
                 "fill read of slot %0d returned %h, expected %h",
                 e.slot,
                 key_rd_data,
                 slots[e.slot].key
                 ));
          end
          if (r > 0 && !e.refused && tk_rd_data[r-1] !== slots[e.slot].key[255:128]) begin
            fail($sformatf(
                 "tweak read of slot %0d returned %h, expected %h",
                 e.slot,
                 tk_rd_data[r-1],
                 slots[e.slot].key[255:128]
                 ));
          end
          if (!e.direct) pins[e.slot]--;
          key_reads_checked++;
        end
      end
    end
    foreach (read_expected[i]) begin
      if (read_expected[i].due < cycle) fail("key read data missing");
    end

    // A referenced slot keeps its key.
    for (int s = 0; s < NUM_KEY_SLOTS; s++) begin
      if (slot_referenced(
              key_slot_t'(s)
          ) && slots[s].state != SLOT_EMPTY && ram_word(
              key_slot_t'(s)
          ) !== slots[s].key) begin
        fail($sformatf("slot %0d rewritten while referenced", s));
      end
    end

    // the descriptor engine's answer for the next cycle
    desc_busy_next = free_query_valid && int'(free_query_slot) < NUM_KEY_SLOTS &&
        (jobs[free_query_slot] != 0 || adm_in_flight[free_query_slot] != 0);

    // free sequence
    if (free_query_valid) begin
      if (!free_running || int'(free_query_slot) != free_slot) fail("unexpected free query");
      if (first_query_cycle < 0) begin
        first_query_cycle = cycle;
        if (cycle < free_cycle + 3) fail("free query before the two-cycle wait");
      end
    end
    if (free_running && !zero_seen && ram_word(
            key_slot_t'(free_slot)
        ) == '0 && slots[free_slot].key != '0) begin
      zero_seen = 1'b1;
      if (slot_referenced(key_slot_t'(free_slot))) fail("slot zeroed while referenced");
    end
    if (inval_valid) begin
      if (!free_running || int'(inval_slot) != free_slot) fail("unexpected invalidation");
      if (!inval_seen) begin
        inval_seen = 1'b1;
        if (ram_word(key_slot_t'(free_slot)) != '0) fail("invalidation before the slot was zeroed");
        if (slot_referenced(key_slot_t'(free_slot)))
          fail("invalidation while the slot is referenced");
      end
      if (inval_done) begin
        slots[free_slot].state = SLOT_EMPTY;
        slots[free_slot].owner = '0;
        slots[free_slot].key = '0;
        free_running = 1'b0;
        frees_done++;
      end
    end
  endtask

  initial begin
    int watchdog;
    watchdog = 0;
    forever begin
      @(negedge clk);
      cycle++;
      drive_agents();
      #1;
      observe();
      if (++watchdog > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
      end
    end
  end

  // key-port access with the response checked against the model, the data
  // of a read is left in read_data
  task automatic key_write(input logic [7:0] addr, input word_t data,
                           input logic [3:0] strb = 4'hF);
    master.checked_write(16'(addr), data, strb);
  endtask

  task automatic key_read(input logic [7:0] addr);
    master.read_reg(16'(addr));
    read_data = master.read_data;
  endtask

  task automatic stage(input logic [KEY_W-1:0] key);
    master.stage(key);
  endtask

  task automatic run_command(input int slot, input tenant_t owner, input key_cmd_e code,
                             input key_result_e expected, input int limit = 5000);
    master.run(slot, owner, code, expected, limit);
  endtask

  task automatic load_key(input int slot, input tenant_t owner, input logic [KEY_W-1:0] key,
                          input key_result_e expected = KEY_RES_OK);
    stage(key);
    run_command(slot, owner, KEY_CMD_LOAD, expected, LOAD_LIMIT);
  endtask

  function automatic logic [KEY_W-1:0] random_key();
    logic [KEY_W-1:0] key;
    for (int w = 0; w < 8; w++) key[32*w+:32] = $urandom;
    return key;
  endfunction

  task automatic quiet_agents();
    adm_rate = 0;
    adm_fixed_slot = -1;
    adm_owner_rate = 80;
    remove_rate = 0;
    read_rate = 0;
    noise_rate = 0;
    inval_delay_max = 3;
    hold_inval = 1'b0;
    hold_cache_busy = 1'b0;
    hold_inline_busy = 1'b0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drain_jobs();
    remove_rate = 100;
    for (int wait_count = 0; wait_count < 20000; wait_count++) begin
      bit any;
      any = 1'b0;
      for (int s = 0; s < NUM_KEY_SLOTS; s++) any |= slot_referenced(key_slot_t'(s));
      if (!any && adm_expected.size() == 0) break;
      @(negedge clk);
    end
    remove_rate = 0;
  endtask

  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    resets++;
    wait_cycles(length);
    clear_model();
    rst_n = 1'b1;
  endtask

  // every register and a few addresses past the map
  task automatic check_register_map();
    for (int word = 0; word < 64; word += (word < 16) ? 1 : 7) begin
      key_read(8'(4 * word));
    end
  endtask

  // tests
  task automatic test_first_access_and_reset_values();
    word_t data;
    // The first cycle out of reset carries a write, and the channels must
    // already be ready.
    fork
      key_write(ADDR_SLOT, 32'h0000_0003);
      begin
        #1;
        if (!key_bus.awready || !key_bus.wready || !key_bus.arready) begin
          fail("not ready in the first cycle after reset");
        end
      end
    join
    key_read(ADDR_SLOT);
    data = read_data;
    if (data != 32'h3) fail("first write after reset lost");
    key_write(ADDR_SLOT, 32'h0);
    check_register_map();
    for (int s = 0; s < NUM_KEY_SLOTS; s++) begin
      key_write(ADDR_SLOT, word_t'(s));
      key_read(ADDR_SLOT_STATE);
    end
  endtask

  task automatic test_load_layout_and_strobes();
    logic [KEY_W-1:0] key;
    for (int s = 0; s < 3; s++) begin
      key = random_key();
      load_key(s, tenant_t'(s + 1), key);
      if (ram_word(key_slot_t'(s)) !== key) begin
        fail($sformatf("slot %0d holds %h, expected %h", s, ram_word(key_slot_t'(s)), key));
      end
    end

    // byte strobes on staging words and KEY_SLOT
    key = random_key();
    stage(key);
    key_write(ADDR_DATA0 + 8'h4, 32'hA1B2_C3D4, 4'b0101);
    key_write(ADDR_DATA0 + 8'h18, 32'h1122_3344, 4'b1000);
    key_write(ADDR_SLOT, 32'hFFFF_FF00, 4'b0001);
    key_write(ADDR_SLOT, 32'h0000_0003, 4'b0001);
    key_write(ADDR_SLOT, 32'hFFFF_FFFF, 4'b1110);
    key_read(ADDR_SLOT);
    key_write(ADDR_SLOT, 32'h0000_0003, 4'b0011);
    key_write(ADDR_OWNER, 32'h0000_0007);
    key_write(ADDR_CMD, 32'h0000_0001, 4'b0010);
    key_read(ADDR_STATUS);
    begin
      key_result_e result;
      int start;
      start = key_bus.cycles;
      key_write(ADDR_CMD, 32'h0000_0001);
      master.wait_idle(start, LOAD_LIMIT + 8, result);
      if (result != KEY_RES_OK) fail("strobed load refused");
    end
    if (ram_word(key_slot_t'(3)) !== slots[3].key) fail("strobed load stored the wrong key");
    if (slots[3].key[95:64] !== {key[95:88], 8'hB2, key[79:72], 8'hD4}) begin
      fail("model of the strobed word is wrong");
    end
    check_register_map();
  endtask

  // every command clears the staging words, whatever its result
  task automatic test_refusals_clear_staging();
    logic [KEY_W-1:0] key;
    key = random_key();
    load_key(0, 4'd1, key, KEY_RES_OCCUPIED);
    if (ram_word(key_slot_t'(0)) === key) fail("occupied slot was overwritten");
    run_command(5, 4'd2, KEY_CMD_LOAD, KEY_RES_OK, LOAD_LIMIT);
    if (ram_word(key_slot_t'(5)) !== '0) fail("load after a refused load did not load zeros");

    load_key(4, 4'd2, random_key());
    run_command(14, 4'd2, KEY_CMD_LOAD, KEY_RES_OK, LOAD_LIMIT);
    if (ram_word(key_slot_t'(14)) !== '0) fail("load after a load did not load zeros");

    stage(random_key());
    run_command(15, 4'd1, KEY_CMD_FREE, KEY_RES_EMPTY);
    run_command(15, 4'd3, KEY_CMD_LOAD, KEY_RES_OK, LOAD_LIMIT);
    if (ram_word(key_slot_t'(15)) !== '0) fail("load after an empty free did not load zeros");

    stage(random_key());
    run_command(6, 4'd1, KEY_CMD_NONE, KEY_RES_BAD_CMD);
    stage(random_key());
    run_command(6, 4'd1, key_cmd_e'(2'd3), KEY_RES_BAD_CMD);
    run_command(6, 4'd3, KEY_CMD_LOAD, KEY_RES_OK, LOAD_LIMIT);
    if (ram_word(key_slot_t'(6)) !== '0) fail("load after a bad command did not load zeros");

    // KEY_SLOT has ten bits, so only builds below 1024 slots have a range error
    if (NUM_KEY_SLOTS < 1024) begin
      stage(random_key());
      run_command(NUM_KEY_SLOTS, 4'd1, KEY_CMD_LOAD, KEY_RES_RANGE);
      run_command(7, 4'd3, KEY_CMD_LOAD, KEY_RES_OK, LOAD_LIMIT);
      if (ram_word(key_slot_t'(7)) !== '0) fail("load after a range error did not load zeros");
      stage(random_key());
      run_command(1023, 4'd1, KEY_CMD_FREE, KEY_RES_RANGE);
      run_command(1023, 4'd1, KEY_CMD_LOAD, KEY_RES_RANGE);
      run_command(13, 4'd3, KEY_CMD_LOAD, KEY_RES_OK, LOAD_LIMIT);
      if (ram_word(key_slot_t'(13)) !== '0) fail("load after a range error did not load zeros");
      run_command(13, 4'd3, KEY_CMD_FREE, KEY_RES_OK);
      run_command(7, 4'd3, KEY_CMD_FREE, KEY_RES_OK);
    end
    run_command(5, 4'd3, KEY_CMD_FREE, KEY_RES_OK);
    run_command(6, 4'd3, KEY_CMD_FREE, KEY_RES_OK);
    run_command(14, 4'd3, KEY_CMD_FREE, KEY_RES_OK);
    run_command(15, 4'd3, KEY_CMD_FREE, KEY_RES_OK);
  endtask

  // a read on the first tweak reader with its expected outcome, left to finish
  task automatic direct_read(input int slot, input tenant_t tenant, input bit refused);
    direct_slot = key_slot_t'(slot);
    direct_tenant = tenant;
    direct_refused = refused;
    direct_valid = 1'b1;
    while (direct_valid) @(negedge clk);
    wait_cycles(3);
  endtask

  // reads are checked against the owner, the slot state and the free sequence
  task automatic test_key_read_checks();
    logic [KEY_W-1:0] key;
    int slot;
    int guard;
    slot = 0;
    while (slots[slot].state != SLOT_EMPTY || slots[slot+1].state != SLOT_EMPTY) slot++;
    key = random_key();
    refusals_checked = 0;
    load_key(slot, 4'd3, key);
    direct_read(slot, 4'd3, 1'b0);
    direct_read(slot, 4'd5, 1'b1);
    direct_read(slot, 4'd0, 1'b1);
    direct_read(slot + 1, 4'd0, 1'b1);
    if (NUM_KEY_SLOTS < MAX_KEY_SLOTS) direct_read(NUM_KEY_SLOTS, 4'd0, 1'b1);

    // a freeing slot answers its owner until the zero step
    jobs[slot]++;
    key_write(ADDR_SLOT, word_t'(slot));
    key_write(ADDR_CMD, word_t'(KEY_CMD_FREE));
    wait_cycles(20);
    direct_read(slot, 4'd3, 1'b0);
    direct_read(slot, 4'd4, 1'b1);

    // the zero step waits for the tweak requests outstanding at the quiet check
    pending_drive[0] = 2'd2;
    jobs[slot]--;
    wait_cycles(40);
    if (u_dut.free_state_r != vb_keystore_pkg::FREE_SETTLE || ram_word(
            key_slot_t'(slot)
        ) !== key) begin
      fail("free did not wait for outstanding tweak requests");
    end
    direct_read(slot, 4'd3, 1'b0);
    answer_drive[0] = 1'b1;
    @(negedge clk);
    answer_drive[0]  = 1'b0;
    pending_drive[0] = 2'd1;
    wait_cycles(20);
    if (u_dut.free_state_r != vb_keystore_pkg::FREE_SETTLE)
      fail("free did not wait for the second request");

    // A read granted in the last cycle before the zero step is refused.
    hold_inval = 1'b1;
    answer_drive[0] = 1'b1;
    @(negedge clk);
    answer_drive[0] = 1'b0;
    pending_drive[0] = 2'd0;
    guard = 0;
    while (!(u_dut.free_state_r == vb_keystore_pkg::FREE_SETTLE && u_dut.settled) &&
    guard++
    < 10) begin
      @(negedge clk);
    end
    direct_slot = key_slot_t'(slot);
    direct_tenant = 4'd3;
    direct_refused = 1'b1;
    direct_valid = 1'b1;
    @(negedge clk);
    if (direct_valid) fail("read before the zero step was not granted at once");
    while (direct_valid) @(negedge clk);
    wait_cycles(3);

    // zeroed and invalidating slot
    if (u_dut.free_state_r != vb_keystore_pkg::FREE_INVAL)
      fail("free did not reach the invalidation");
    direct_read(slot, 4'd3, 1'b1);
    direct_read(slot, 4'd0, 1'b1);
    hold_inval = 1'b0;
    while (free_running) @(negedge clk);
    direct_read(slot, 4'd3, 1'b1);

    // loaded again for the same tenant, the new key is returned
    key = random_key();
    load_key(slot, 4'd3, key);
    direct_read(slot, 4'd3, 1'b0);
    run_command(slot, 4'd3, KEY_CMD_FREE, KEY_RES_OK);
    while (free_running) @(negedge clk);
    if (refusals_checked != ((NUM_KEY_SLOTS < MAX_KEY_SLOTS) ? 9 : 8)) begin
      fail($sformatf("%0d refused reads checked", refusals_checked));
    end
  endtask

  // jobs are admitted, then a FREE waits for all of them
  task automatic test_free_waits_for_references();
    logic [KEY_W-1:0] key;
    int slot;
    slot = 8;
    key  = random_key();
    load_key(slot, 4'd9, key);
    adm_fixed_slot = slot;
    adm_owner_rate = 100;
    adm_rate = 100;
    read_rate = 40;
    wait_cycles(20);
    adm_rate = 0;
    wait_cycles(4);
    if (jobs[slot] < 10) fail("admissions did not take");

    key_write(ADDR_SLOT, word_t'(slot));
    key_write(ADDR_CMD, word_t'(KEY_CMD_FREE));
    wait_cycles(300);
    if (!free_running) fail("free finished while jobs were in the table");
    if (ram_word(key_slot_t'(slot)) !== key) fail("key changed while jobs were in the table");
    if (!free_query_valid) fail("free query not presented");

    read_rate = 100;
    while (jobs[slot] > 1) begin
      jobs[slot]--;
      wait_cycles($urandom_range(20, 1));
      if (!free_running) fail("free finished early");
    end
    read_rate = 0;
    wait_cycles(10);

    // cache pins and inline sectors hold the free by themselves
    hold_cache_busy = 1'b1;
    jobs[slot]--;
    wait_cycles(100);
    if (!free_running || ram_word(key_slot_t'(slot)) !== key)
      fail("free did not wait for the cache");
    hold_inline_busy = 1'b1;
    hold_cache_busy  = 1'b0;
    wait_cycles(100);
    if (!free_running || ram_word(key_slot_t'(slot)) !== key)
      fail("free did not wait for inline sectors");
    hold_inline_busy = 1'b0;
    inval_delay_max  = 20;
    wait_cycles(100);
    inval_delay_max = 3;
    if (free_running) fail("free did not finish after the jobs drained");
    if (ram_word(key_slot_t'(slot)) !== '0) fail("freed slot not zeroed");
    if (!inval_seen || !zero_seen) fail("zeroization or invalidation not observed");
    check_register_map();
  endtask

  // Admissions in every cycle while the FREE is written. Those made before
  // the cycle the key store takes the command are accepted, later ones are
  // refused.
  task automatic test_free_races_admission();
    int slot;
    int command_cycle;
    slot = 9;
    load_key(slot, 4'd4, random_key());
    adm_fixed_slot = slot;
    adm_owner_rate = 100;
    adm_rate = 100;
    key_write(ADDR_SLOT, word_t'(slot));
    wait_cycles(3);
    adm_log_cycle.delete();
    adm_log_ok.delete();
    key_write(ADDR_CMD, word_t'(KEY_CMD_FREE));
    command_cycle = last_command_cycle;
    wait_cycles(6);
    adm_rate = 0;
    wait_cycles(4);
    foreach (adm_log_cycle[i]) begin
      if (adm_log_cycle[i] < command_cycle) begin
        if (!adm_log_ok[i]) fail("admission before the free refused");
        race_ok_before++;
      end else begin
        if (adm_log_ok[i]) fail("admission at or after the free accepted");
        race_refused_after++;
      end
    end
    drain_jobs();
    wait_cycles(40);
    if (free_running) fail("raced free did not finish");
  endtask

  // BUSY refusals while a FREE is held by a job
  task automatic test_busy();
    logic [KEY_W-1:0] key;
    word_t data;
    int slot;
    slot = 10;
    key  = random_key();
    load_key(slot, 4'd2, key);
    adm_fixed_slot = slot;
    adm_owner_rate = 100;
    adm_rate = 100;
    wait_cycles(3);
    adm_rate = 0;
    wait_cycles(4);
    key_write(ADDR_SLOT, word_t'(slot));
    key_write(ADDR_CMD, word_t'(KEY_CMD_FREE));
    wait_cycles(10);
    stage(random_key());
    key_write(ADDR_SLOT, word_t'(11));
    key_write(ADDR_CMD, word_t'(KEY_CMD_LOAD));
    key_read(ADDR_STATUS);
    data = read_data;
    if (data != {20'd0, 4'(KEY_RES_BUSY), 8'd1}) fail("load during a free not refused");
    key_write(ADDR_SLOT, word_t'(slot));
    key_write(ADDR_CMD, word_t'(KEY_CMD_FREE));
    key_read(ADDR_STATUS);
    data = read_data;
    if (data != {20'd0, 4'(KEY_RES_BUSY), 8'd1}) fail("free during a free not refused");
    key_read(ADDR_SLOT_STATE);
    data = read_data;
    if (data != {24'd0, 4'd2, 2'd0, 2'(SLOT_FREEING)}) fail("slot not freeing");
    drain_jobs();
    wait_cycles(40);
    if (free_running) fail("free did not finish");
    run_command(11, 4'd1, KEY_CMD_LOAD, KEY_RES_OK, LOAD_LIMIT);
    if (ram_word(key_slot_t'(11)) !== '0) fail("load after a busy refusal did not load zeros");
  endtask

  // reset while a FREE waits, and while it invalidates
  task automatic test_reset_mid_command();
    for (int phase = 0; phase < 2; phase++) begin
      int slot;
      slot = 12 + phase;
      load_key(slot, 4'd5, random_key());
      adm_fixed_slot = slot;
      adm_owner_rate = 100;
      adm_rate = 100;
      wait_cycles(3);
      adm_rate = 0;
      wait_cycles(4);
      if (phase == 1) begin
        jobs[slot] = 0;
        hold_inval = 1'b1;
      end
      key_write(ADDR_SLOT, word_t'(slot));
      key_write(ADDR_CMD, word_t'(KEY_CMD_FREE));
      wait_cycles(20);
      if (phase == 1 && !inval_valid) fail("free did not reach the invalidation");
      apply_reset($urandom_range(3, 1));
      hold_inval = 1'b0;
      #1;
      if (inval_valid || free_query_valid) fail("free sequence survived reset");
      @(negedge clk);
      load_key(slot, 4'd6, random_key());
      check_register_map();
      for (int s = 0; s < NUM_KEY_SLOTS; s++) begin
        key_write(ADDR_SLOT, word_t'(s));
        key_read(ADDR_SLOT_STATE);
      end
    end
  endtask

  // random commands under random admissions, reads and busy noise
  task automatic test_random();
    adm_fixed_slot = -1;
    adm_owner_rate = 70;
    adm_rate = 20;
    remove_rate = 30;
    read_rate = 20;
    noise_rate = 5;
    inval_delay_max = 6;
    for (int i = 0; i < RANDOM_COMMANDS; i++) begin
      int choice;
      int slot;
      key_result_e result;
      slot   = ($urandom_range(19) == 0) ? $urandom_range(1023) : int'(pick_slot());
      choice = $urandom_range(9);
      if (choice < 5) begin
        stage(random_key());
        key_write(ADDR_SLOT, word_t'(slot));
        key_write(ADDR_OWNER, word_t'($urandom_range(3)));
        key_write(ADDR_CMD, word_t'(KEY_CMD_LOAD));
      end else if (choice < 9) begin
        key_write(ADDR_SLOT, word_t'(slot));
        key_write(ADDR_CMD, word_t'(KEY_CMD_FREE));
      end else begin
        key_write(ADDR_CMD, word_t'($urandom_range(3)));
      end
      if ($urandom_range(3) != 0) begin
        master.wait_idle(key_bus.cycles, 20000, result);
        if (result !== result_model) fail("random command result differs from the model");
      end
      if ($urandom_range(7) == 0) check_register_map();
    end
    quiet_agents();
    drain_jobs();
    wait_cycles(50);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    adm_ok_count = 0;
    adm_refused_count = 0;
    key_reads_checked = 0;
    frees_done = 0;
    loads_done = 0;
    resets = 0;
    race_ok_before = 0;
    race_refused_after = 0;
    results_seen = '{default: 0};
    master = new(key_bus);
    master.idle();
    desc_registered = 1'b1;
    window_size = (NUM_KEY_SLOTS < 32) ? NUM_KEY_SLOTS : 32;
    window_base = NUM_KEY_SLOTS - window_size;
    quiet_agents();
    clear_model();
    adm_valid = 1'b0;
    key_rd_valid = 1'b0;
    tk_rd_valid = '0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      tk_pending[p] = '0;
    end
    tk_answer = '0;
    inval_done = 1'b0;
    rst_n = 1'b0;
    resets++;
    wait_cycles(3);
    clear_model();
    rst_n = 1'b1;

    test_first_access_and_reset_values();
    test_load_layout_and_strobes();
    test_refusals_clear_staging();
    test_key_read_checks();
    test_free_waits_for_references();
    desc_registered = 1'b0;
    test_free_races_admission();
    desc_registered = 1'b1;
    test_free_races_admission();
    test_busy();
    test_reset_mid_command();
    test_random();

    $display("loads %0d frees %0d admissions ok %0d refused %0d key reads %0d register reads %0d",
             loads_done, frees_done, adm_ok_count, adm_refused_count, key_reads_checked,
             master.reads_checked);
    $display("race accepted before %0d refused after %0d", race_ok_before, race_refused_after);
    $display("results ok %0d range %0d occupied %0d empty %0d busy %0d bad %0d resets %0d",
             results_seen[0], results_seen[1], results_seen[2], results_seen[3], results_seen[4],
             results_seen[5], resets);
    errors += master.errors + key_bus.errors;
    if (frees_done < 10 || adm_ok_count < 100 || adm_refused_count < 100 ||
        key_reads_checked < 100 || results_seen[KEY_RES_BUSY] == 0 ||
        results_seen[KEY_RES_OCCUPIED] == 0 || results_seen[KEY_RES_EMPTY] == 0 ||
        (NUM_KEY_SLOTS < 1024 && results_seen[KEY_RES_RANGE] == 0) ||
        results_seen[KEY_RES_BAD_CMD] == 0 || race_ok_before < 2 || race_refused_after < 2 ||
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
