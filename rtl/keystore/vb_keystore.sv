module vb_keystore
  import vb_pkg::*;
#(
    parameter int unsigned NUM_KEY_SLOTS = 1024,
    parameter int unsigned NUM_PIPES     = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // key-port axi4-lite slave
    input  logic                           i_key_awvalid,
    output logic                           o_key_awready,
    input  logic       [   KEY_ADDR_W-1:0] i_key_awaddr,
    input  logic       [              2:0] i_key_awprot,
    input  logic                           i_key_wvalid,
    output logic                           o_key_wready,
    input  logic       [  LITE_DATA_W-1:0] i_key_wdata,
    input  logic       [LITE_DATA_W/8-1:0] i_key_wstrb,
    output logic                           o_key_bvalid,
    input  logic                           i_key_bready,
    output logic       [              1:0] o_key_bresp,
    input  logic                           i_key_arvalid,
    output logic                           o_key_arready,
    input  logic       [   KEY_ADDR_W-1:0] i_key_araddr,
    input  logic       [              2:0] i_key_arprot,
    output logic                           o_key_rvalid,
    input  logic                           i_key_rready,
    output logic       [  LITE_DATA_W-1:0] o_key_rdata,
    output logic       [              1:0] o_key_rresp,
    // admission
    input  logic                           i_adm_valid,
    input  key_slot_t                      i_adm_slot,
    input  tenant_t                        i_adm_tenant,
    output logic                           o_adm_rsp_valid,
    output logic                           o_adm_rsp_ok,
    input  logic                           i_inline_adm_valid,
    input  key_slot_t                      i_inline_adm_slot,
    input  tenant_t                        i_inline_adm_tenant,
    output logic                           o_inline_adm_rsp_valid,
    output logic                           o_inline_adm_rsp_ok,
    // cache fill reads
    input  logic                           i_key_rd_valid,
    output logic                           o_key_rd_ready,
    input  key_slot_t                      i_key_rd_slot,
    input  tenant_t                        i_key_rd_tenant,
    output logic                           o_key_rd_data_valid,
    output logic       [        KEY_W-1:0] o_key_rd_data,
    output logic                           o_key_rd_error,
    // tweak key reads
    input  logic       [    NUM_PIPES-1:0] i_tk_rd_valid,
    output logic       [    NUM_PIPES-1:0] o_tk_rd_ready,
    input  key_slot_t                      i_tk_rd_slot          [NUM_PIPES],
    input  tenant_t                        i_tk_rd_tenant        [NUM_PIPES],
    output logic       [    NUM_PIPES-1:0] o_tk_rd_data_valid,
    output block_t                         o_tk_rd_data          [NUM_PIPES],
    output logic       [    NUM_PIPES-1:0] o_tk_rd_error,
    // tweak requests outstanding and answered, per pipe
    input  tk_count_t                      i_tk_pending          [NUM_PIPES],
    input  logic       [    NUM_PIPES-1:0] i_tk_answer,
    // free interlock
    output logic                           o_free_query_valid,
    output key_slot_t                      o_free_query_slot,
    input  logic                           i_free_busy_desc,
    input  logic                           i_free_busy_cache,
    input  logic                           i_free_busy_inline,
    output logic                           o_inval_valid,
    output key_slot_t                      o_inval_slot,
    input  logic                           i_inval_done,
    // log
    output logic                           o_log_valid,
    output log_event_t                     o_log
);

  import vb_keystore_pkg::*;

  localparam int unsigned READERS = NUM_PIPES + 1;
  localparam int unsigned READER_W = $clog2(READERS);
  localparam int unsigned WAIT_CYCLES = 2;
  localparam int unsigned DRAIN_CYCLES = KEY_READ_LATENCY - 1;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned INDEX_W = (NUM_KEY_SLOTS > 1) ? $clog2(NUM_KEY_SLOTS) : 1;

  // key-port registers and command check stage
  logic                            check_valid;
  key_cmd_e                        check_cmd;
  key_slot_t                       check_slot;
  tenant_t                         check_owner;
  logic                            check_in_range;
  logic                            check_slot_valid;
  word_t                           staging               [STAGING_WORDS];
  // only the assertions look at the busy flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            free_active;
  key_slot_t                       free_slot;
  logic                            free_end;

  // free sequence
  free_state_e                     free_state_r;
  free_state_e                     free_state_nxt;
  logic        [      COUNT_W-1:0] free_count_r;
  logic        [      COUNT_W-1:0] free_count_nxt;
  logic                            quiet_r;
  logic                            quiet_nxt;
  logic                            free_busy;
  tk_count_t                       settle_count_r        [    NUM_PIPES];
  tk_count_t                       settle_count_nxt      [    NUM_PIPES];
  logic                            settled;
  logic                            scrub_valid;

  // slot state
  logic        [NUM_KEY_SLOTS-1:0] slot_valid_r;
  logic        [NUM_KEY_SLOTS-1:0] slot_valid_nxt;
  tenant_t                         slot_owner_r          [NUM_KEY_SLOTS];
  logic                            owner_write;
  logic        [      INDEX_W-1:0] owner_write_index;
  tenant_t                         owner_write_value;

  // admission
  logic                            adm_stage_valid_r;
  key_slot_t                       adm_stage_slot_r;
  tenant_t                         adm_stage_tenant_r;
  logic                            adm_rsp_valid_r;
  logic                            adm_rsp_ok_r;
  logic                            adm_ok;
  logic                            inline_stage_valid_r;
  key_slot_t                       inline_stage_slot_r;
  tenant_t                         inline_stage_tenant_r;
  logic                            inline_rsp_valid_r;
  logic                            inline_rsp_ok_r;
  logic                            inline_ok;

  // key sram
  logic                            sram_wr_valid;
  key_slot_t                       sram_wr_slot;
  logic        [        KEY_W-1:0] sram_wr_data;
  logic        [      READERS-1:0] sram_rd_valid;
  logic        [      READERS-1:0] sram_rd_ready;
  key_slot_t                       sram_rd_slot          [      READERS];
  tenant_t                         sram_rd_tenant        [      READERS];
  logic        [      READERS-1:0] sram_rd_data_valid;
  logic        [        KEY_W-1:0] sram_rd_data;
  logic                            sram_rd_error;
  logic                            refused_valid;
  key_slot_t                       refused_slot;
  tenant_t                         refused_tenant;


  // key port, registers and commands
  vb_keystore_regs #(
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_key_awvalid     (i_key_awvalid),
      .o_key_awready     (o_key_awready),
      .i_key_awaddr      (i_key_awaddr),
      .i_key_awprot      (i_key_awprot),
      .i_key_wvalid      (i_key_wvalid),
      .o_key_wready      (o_key_wready),
      .i_key_wdata       (i_key_wdata),
      .i_key_wstrb       (i_key_wstrb),
      .o_key_bvalid      (o_key_bvalid),
      .i_key_bready      (i_key_bready),
      .o_key_bresp       (o_key_bresp),
      .i_key_arvalid     (i_key_arvalid),
      .o_key_arready     (o_key_arready),
      .i_key_araddr      (i_key_araddr),
      .i_key_arprot      (i_key_arprot),
      .o_key_rvalid      (o_key_rvalid),
      .i_key_rready      (i_key_rready),
      .o_key_rdata       (o_key_rdata),
      .o_key_rresp       (o_key_rresp),
      .i_slot_valid      (slot_valid_r),
      .i_slot_owner      (slot_owner_r),
      .o_check_valid     (check_valid),
      .o_check_cmd       (check_cmd),
      .o_check_slot      (check_slot),
      .o_check_owner     (check_owner),
      .o_check_in_range  (check_in_range),
      .o_check_slot_valid(check_slot_valid),
      .o_staging         (staging),
      .o_busy            (busy),
      .o_free_active     (free_active),
      .o_free_slot       (free_slot),
      .i_free_end        (free_end)
  );

  assign free_end  = (free_state_r == FREE_INVAL) && i_inval_done;

  // free sequence
  assign free_busy = i_free_busy_desc || i_free_busy_cache || i_free_busy_inline;

  // Tweak requests taken before the quiet check may belong to a job that has
  // since been dropped, so the zero step waits until they are answered. Later
  // requests cannot name the slot, and the answers come in request order.
  always_comb begin
    settled = 1'b1;
    for (int p = 0; p < NUM_PIPES; p++) begin
      settled = settled && (settle_count_r[p] == '0);
    end
  end

  always_comb begin
    free_state_nxt = free_state_r;
    free_count_nxt = free_count_r;
    quiet_nxt = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      settle_count_nxt[p] = settle_count_r[p];
      if (i_tk_answer[p] && settle_count_r[p] != '0) begin
        settle_count_nxt[p] = settle_count_r[p] - 1'b1;
      end
    end
    unique case (free_state_r)
      FREE_IDLE: begin
        if (check_valid && check_cmd == KEY_CMD_FREE && check_in_range && check_slot_valid) begin
          free_state_nxt = FREE_WAIT;
          free_count_nxt = '0;
        end
      end
      FREE_WAIT: begin
        free_count_nxt = free_count_r + 1'b1;
        if (free_count_r == COUNT_W'(WAIT_CYCLES - 1)) begin
          free_state_nxt = FREE_QUERY;
        end
      end
      FREE_QUERY: begin
        quiet_nxt = !free_busy;
        if (quiet_r && !free_busy) begin
          free_state_nxt = FREE_SETTLE;
          for (int p = 0; p < NUM_PIPES; p++) begin
            settle_count_nxt[p] = i_tk_pending[p] - TWEAK_PENDING_W'(i_tk_answer[p]);
          end
        end
      end
      FREE_SETTLE: begin
        if (settled) begin
          free_state_nxt = FREE_ZERO;
        end
      end
      FREE_ZERO: begin
        free_state_nxt = FREE_DRAIN;
        free_count_nxt = '0;
      end
      FREE_DRAIN: begin
        // old reads of the slot return before the caches are invalidated
        free_count_nxt = free_count_r + 1'b1;
        if (free_count_r == COUNT_W'(DRAIN_CYCLES - 1)) begin
          free_state_nxt = FREE_INVAL;
        end
      end
      FREE_INVAL: begin
        if (i_inval_done) begin
          free_state_nxt = FREE_IDLE;
        end
      end
      default: begin
        free_state_nxt = FREE_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_state_r <= FREE_IDLE;
      free_count_r <= '0;
      quiet_r <= 1'b0;
      for (int p = 0; p < NUM_PIPES; p++) begin
        settle_count_r[p] <= '0;
      end
    end else begin
      free_state_r <= free_state_nxt;
      free_count_r <= free_count_nxt;
      quiet_r <= quiet_nxt;
      settle_count_r <= settle_count_nxt;
    end
  end

  assign o_free_query_valid = (free_state_r == FREE_QUERY) && i_rst_n;
  assign o_free_query_slot = free_slot;
  assign o_inval_valid = (free_state_r == FREE_INVAL) && i_rst_n;
  assign o_inval_slot = free_slot;
  assign scrub_valid = free_state_r inside {FREE_ZERO, FREE_DRAIN, FREE_INVAL};

  // slot writes from the check stage and the free sequence
  always_comb begin
    sram_wr_valid = 1'b0;
    sram_wr_slot = check_slot;
    sram_wr_data = '0;
    slot_valid_nxt = slot_valid_r;
    owner_write = 1'b0;
    owner_write_index = INDEX_W'(check_slot);
    owner_write_value = check_owner;

    if (check_valid && check_cmd == KEY_CMD_LOAD && check_in_range && !check_slot_valid) begin
      sram_wr_valid = 1'b1;
      // data key in the low half and tweak key in the high half, first word on top
      for (int w = 0; w < STAGING_WORDS / 2; w++) begin
        sram_wr_data[BLOCK_W-1-LITE_DATA_W*w-:LITE_DATA_W] = staging[w];
        sram_wr_data[KEY_W-1-LITE_DATA_W*w-:LITE_DATA_W]   = staging[STAGING_WORDS/2+w];
      end
      slot_valid_nxt[INDEX_W'(check_slot)] = 1'b1;
      owner_write = 1'b1;
    end

    if (free_state_r == FREE_ZERO) begin
      sram_wr_valid = 1'b1;
      sram_wr_slot = free_slot;
      owner_write = 1'b1;
      owner_write_index = INDEX_W'(free_slot);
      owner_write_value = '0;
    end

    if (free_state_r == FREE_INVAL && i_inval_done) begin
      slot_valid_nxt[INDEX_W'(free_slot)] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      for (int s = 0; s < NUM_KEY_SLOTS; s++) begin
        slot_owner_r[s] <= '0;
      end
    end else begin
      slot_valid_r <= slot_valid_nxt;
      if (owner_write) begin
        slot_owner_r[owner_write_index] <= owner_write_value;
      end
    end
  end

  function automatic logic slot_is_valid(input key_slot_t slot);
    return (32'(slot) < NUM_KEY_SLOTS) && slot_valid_r[INDEX_W'(slot)];
  endfunction

  function automatic logic slot_owned(input key_slot_t slot, input tenant_t tenant);
    return slot_is_valid(slot) && (slot_owner_r[INDEX_W'(slot)] == tenant);
  endfunction

  // a slot being freed is refused to both admission ports
  function automatic logic admitted(input key_slot_t slot, input tenant_t tenant);
    return slot_owned(slot, tenant) && !(free_active && free_slot == slot);
  endfunction

  // admission, looked up one cycle after the request
  always_comb begin
    adm_ok = admitted(adm_stage_slot_r, adm_stage_tenant_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_stage_valid_r <= 1'b0;
      adm_rsp_valid_r <= 1'b0;
      adm_rsp_ok_r <= 1'b0;
    end else begin
      adm_stage_valid_r <= i_adm_valid;
      adm_rsp_valid_r <= adm_stage_valid_r;
      adm_rsp_ok_r <= adm_stage_valid_r && adm_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adm_valid) begin
      adm_stage_slot_r   <= i_adm_slot;
      adm_stage_tenant_r <= i_adm_tenant;
    end
  end

  assign o_adm_rsp_valid = adm_rsp_valid_r && i_rst_n;
  assign o_adm_rsp_ok = adm_rsp_ok_r && i_rst_n;

  // inline sector key check, the same lookup on a second port
  always_comb begin
    inline_ok = admitted(inline_stage_slot_r, inline_stage_tenant_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inline_stage_valid_r <= 1'b0;
      inline_rsp_valid_r <= 1'b0;
      inline_rsp_ok_r <= 1'b0;
    end else begin
      inline_stage_valid_r <= i_inline_adm_valid;
      inline_rsp_valid_r <= inline_stage_valid_r;
      inline_rsp_ok_r <= inline_stage_valid_r && inline_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_inline_adm_valid) begin
      inline_stage_slot_r   <= i_inline_adm_slot;
      inline_stage_tenant_r <= i_inline_adm_tenant;
    end
  end

  assign o_inline_adm_rsp_valid = inline_rsp_valid_r && i_rst_n;
  assign o_inline_adm_rsp_ok = inline_rsp_ok_r && i_rst_n;

  // key sram
  assign sram_rd_valid = {i_tk_rd_valid, i_key_rd_valid};
  assign sram_rd_slot[0] = i_key_rd_slot;
  assign sram_rd_tenant[0] = i_key_rd_tenant;
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_tweak_slot
    assign sram_rd_slot[1+p]   = i_tk_rd_slot[p];
    assign sram_rd_tenant[1+p] = i_tk_rd_tenant[p];
  end

  vb_keystore_sram #(
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES)
  ) u_sram (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot_valid    (slot_valid_r),
      .i_slot_owner    (slot_owner_r),
      .i_scrub_valid   (scrub_valid),
      .i_scrub_slot    (free_slot),
      .i_wr_valid      (sram_wr_valid),
      .i_wr_slot       (sram_wr_slot),
      .i_wr_data       (sram_wr_data),
      .i_rd_valid      (sram_rd_valid),
      .o_rd_ready      (sram_rd_ready),
      .i_rd_slot       (sram_rd_slot),
      .i_rd_tenant     (sram_rd_tenant),
      .o_rd_data_valid (sram_rd_data_valid),
      .o_rd_data       (sram_rd_data),
      .o_rd_error      (sram_rd_error),
      .o_refused_valid (refused_valid),
      .o_refused_slot  (refused_slot),
      .o_refused_tenant(refused_tenant)
  );

  assign o_key_rd_ready = sram_rd_ready[0];
  assign o_tk_rd_ready = sram_rd_ready[READERS-1:1];
  assign o_key_rd_data_valid = sram_rd_data_valid[0];
  assign o_key_rd_data = sram_rd_data;
  assign o_key_rd_error = sram_rd_error;
  assign o_tk_rd_data_valid = sram_rd_data_valid[READERS-1:1];
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_tweak_data
    assign o_tk_rd_data[p]  = sram_rd_data[KEY_W-1-:BLOCK_W];
    assign o_tk_rd_error[p] = sram_rd_error;
  end

  // refused reads
  assign o_log_valid = refused_valid && i_rst_n;
  always_comb begin
    o_log = '0;
    o_log.code = LOG_KEY_REFUSED;
    o_log.detail[SLOT_W-1:0] = refused_slot;
    o_log.detail[15-:TENANT_W] = refused_tenant;
  end

  function automatic logic read_owned(input logic [READER_W-1:0] reader);
    return slot_owned(sram_rd_slot[reader], sram_rd_tenant[reader]) &&
        !(scrub_valid && free_slot == sram_rd_slot[reader]);
  endfunction

`ifndef SYNTHESIS
  // cycles since the reset, for the checks that look back
  int unsigned up_cycles;

  vb_up_cycles #(
      .LOOK_BACK((KEY_READ_LATENCY > 2) ? KEY_READ_LATENCY : 2)
  ) u_up_cycles (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_up_cycles(up_cycles)
  );

  logic load_write;
  logic zero_write;

  assign load_write = sram_wr_valid && free_state_r != FREE_ZERO;
  assign zero_write = sram_wr_valid && free_state_r == FREE_ZERO;

  // admission timing
  a_adm_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_valid |-> ##2 o_adm_rsp_valid);
  a_inline_adm_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inline_adm_valid |-> ##2 o_inline_adm_rsp_valid);
  a_inline_adm_freeing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inline_stage_valid_r && free_active && inline_stage_slot_r == free_slot |=>
      !o_inline_adm_rsp_ok);
  a_adm_response_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 2 && o_adm_rsp_valid |-> $past(
      i_adm_valid, 2
  ));
  a_adm_ok_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adm_rsp_ok |-> o_adm_rsp_valid);

  // A key slot is written only while it is empty, or by the free sequence
  // once every reference has drained.
  a_load_to_empty_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_write |-> !slot_is_valid(
      sram_wr_slot
  ) && check_in_range);
  a_settle_after_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 2 && free_state_r == FREE_SETTLE && $past(
      free_state_r != FREE_SETTLE
  ) |-> $past(
      free_state_r == FREE_QUERY && !free_busy
  ) && $past(
      free_state_r == FREE_QUERY && !free_busy, 2
  ));
  a_zero_after_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_cycles >= 1 && zero_write |-> $past(
      free_state_r == FREE_SETTLE && settled
  ) && sram_wr_slot == free_slot);
  a_zero_no_admission :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zero_write |-> free_active && slot_is_valid(
      sram_wr_slot
  ));
  a_freeing_slot_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      adm_stage_valid_r && free_active && adm_stage_slot_r == free_slot |=> !o_adm_rsp_ok);

  // a free holds the command port
  a_free_holds_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_state_r != FREE_IDLE |-> busy && free_active);
  a_inval_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_done |-> free_state_r == FREE_INVAL);

  // key material only for the owner of a slot that is not being zeroed
  for (genvar k = 0; k < READERS; k++) begin : g_read_checks
    a_read_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up_cycles >= KEY_READ_LATENCY && sram_rd_data_valid[k] && !sram_rd_error |-> $past(
        sram_rd_valid[k] && sram_rd_ready[k] && read_owned(READER_W'(k)), KEY_READ_LATENCY
    ));
  end
  a_refused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sram_rd_error |-> sram_rd_data == '0);
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_adm_valid,
        i_key_rd_valid,
        i_tk_rd_valid,
        i_free_busy_desc,
        i_free_busy_cache,
        i_free_busy_inline,
        i_inval_done,
        i_tk_answer
      }
  ));
`endif

`ifdef FORMAL
  // history of the quiet query cycles, the settle step and granted reads
  logic               f_quiet_r;
  logic               f_quiet_2_r;
  logic               f_settle_r;
  logic               f_settled_r;
  logic [READERS-1:0] f_owned_r;
  logic [READERS-1:0] f_owned_2_r;

  always_ff @(posedge i_clk) begin
    f_quiet_r   <= free_state_r == FREE_QUERY && !free_busy;
    f_quiet_2_r <= f_quiet_r;
    f_settle_r  <= free_state_r == FREE_SETTLE;
    f_settled_r <= free_state_r == FREE_SETTLE && settled;
    for (int k = 0; k < READERS; k++) begin
      f_owned_r[k] <= sram_rd_valid[k] && sram_rd_ready[k] && read_owned(READER_W'(k));
    end
    f_owned_2_r <= f_owned_r;
  end

  f_load_to_empty_slot :
  assert property (@(posedge i_clk) !i_rst_n || !sram_wr_valid || free_state_r == FREE_ZERO ||
                   (!slot_is_valid(
      sram_wr_slot
  ) && check_in_range));
  f_settle_after_quiet :
  assert property (@(posedge i_clk) !i_rst_n || free_state_r != FREE_SETTLE || f_settle_r ||
                   (f_quiet_r && f_quiet_2_r));
  f_zero_after_settle :
  assert property (@(posedge i_clk) !i_rst_n || !sram_wr_valid || free_state_r != FREE_ZERO ||
                   (f_settled_r && sram_wr_slot == free_slot));
  f_read_owned :
  assert property (@(posedge i_clk) !i_rst_n || (sram_rd_data_valid & ~f_owned_2_r) == '0 ||
                   sram_rd_error);
  f_refused_zero :
  assert property (@(posedge i_clk) !i_rst_n || !sram_rd_error || sram_rd_data == '0);
  f_zero_no_admission :
  assert property (@(posedge i_clk) !i_rst_n || !sram_wr_valid || free_state_r != FREE_ZERO ||
                   (free_active && slot_is_valid(
      sram_wr_slot
  )));
  f_freeing_slot_refused :
  assert property (@(posedge i_clk) !i_rst_n || !adm_stage_valid_r || !free_active ||
                   adm_stage_slot_r != free_slot || !adm_ok);
  f_free_holds_busy :
  assert property (@(posedge i_clk) !i_rst_n || free_state_r == FREE_IDLE || (busy && free_active));
`endif

endmodule
