module vb_keystore_regs
  import vb_pkg::*;
  import vb_keystore_pkg::*;
#(
    parameter int unsigned NUM_KEY_SLOTS = 1024
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // key-port axi4-lite slave
    input  logic                          i_key_awvalid,
    output logic                          o_key_awready,
    input  logic      [   KEY_ADDR_W-1:0] i_key_awaddr,
    input  logic      [              2:0] i_key_awprot,
    input  logic                          i_key_wvalid,
    output logic                          o_key_wready,
    input  logic      [  LITE_DATA_W-1:0] i_key_wdata,
    input  logic      [LITE_DATA_W/8-1:0] i_key_wstrb,
    output logic                          o_key_bvalid,
    input  logic                          i_key_bready,
    output logic      [              1:0] o_key_bresp,
    input  logic                          i_key_arvalid,
    output logic                          o_key_arready,
    input  logic      [   KEY_ADDR_W-1:0] i_key_araddr,
    input  logic      [              2:0] i_key_arprot,
    output logic                          o_key_rvalid,
    input  logic                          i_key_rready,
    output logic      [  LITE_DATA_W-1:0] o_key_rdata,
    output logic      [              1:0] o_key_rresp,
    // slot state
    input  logic      [NUM_KEY_SLOTS-1:0] i_slot_valid,
    input  tenant_t                       i_slot_owner      [NUM_KEY_SLOTS],
    // command check stage
    output logic                          o_check_valid,
    output key_cmd_e                      o_check_cmd,
    output key_slot_t                     o_check_slot,
    output tenant_t                       o_check_owner,
    output logic                          o_check_in_range,
    output logic                          o_check_slot_valid,
    output word_t                         o_staging         [STAGING_WORDS],
    // free in progress, ended by the free sequence
    output logic                          o_busy,
    output logic                          o_free_active,
    output key_slot_t                     o_free_slot,
    input  logic                          i_free_end
);

  import vb_axil_pkg::*;

  localparam int unsigned RESULT_LSB = 8;
  localparam int unsigned INDEX_W = (NUM_KEY_SLOTS > 1) ? $clog2(NUM_KEY_SLOTS) : 1;

  // register side of the slave
  logic                          wr_valid;
  logic        [ KEY_ADDR_W-1:0] wr_addr;
  word_t                         wr_data;
  logic        [LITE_STRB_W-1:0] wr_strb;
  logic                          wr_error;
  // Key-port reads have no side effect, so only the assertions use the
  // read strobe.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ KEY_ADDR_W-1:0] rd_addr;
  word_t                         rd_data;
  logic                          rd_error;
  key_reg_e                      wr_reg;
  key_reg_e                      rd_reg;
  logic                          wr_hit;
  logic                          rd_hit;

  // key-port registers
  word_t                         staging_r          [STAGING_WORDS];
  word_t                         staging_nxt        [STAGING_WORDS];
  key_slot_t                     key_slot_r;
  key_slot_t                     key_slot_nxt;
  tenant_t                       key_owner_r;
  tenant_t                       key_owner_nxt;
  logic                          busy_r;
  logic                          busy_nxt;
  key_result_e                   result_r;
  key_result_e                   result_nxt;
  logic                          cmd_write;
  logic                          key_slot_in_range;
  logic                          key_slot_valid;
  tenant_t                       key_slot_owner;
  slot_state_e                   key_slot_state;

  // command check stage
  logic                          check_valid_r;
  logic                          check_valid_nxt;
  key_cmd_e                      check_cmd_r;
  key_slot_t                     check_slot_r;
  tenant_t                       check_owner_r;
  logic                          check_in_range_r;
  logic                          check_slot_valid_r;

  // slot of a free
  logic                          free_active_r;
  logic                          free_active_nxt;
  key_slot_t                     free_slot_r;
  key_slot_t                     free_slot_nxt;

  // key port
  vb_axil_slave #(
      .ADDR_WIDTH(KEY_ADDR_W)
  ) u_slave (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_awvalid (i_key_awvalid),
      .o_awready (o_key_awready),
      .i_awaddr  (i_key_awaddr),
      .i_wvalid  (i_key_wvalid),
      .o_wready  (o_key_wready),
      .i_wdata   (i_key_wdata),
      .i_wstrb   (i_key_wstrb),
      .o_bvalid  (o_key_bvalid),
      .i_bready  (i_key_bready),
      .o_bresp   (o_key_bresp),
      .i_arvalid (i_key_arvalid),
      .o_arready (o_key_arready),
      .i_araddr  (i_key_araddr),
      .o_rvalid  (o_key_rvalid),
      .i_rready  (i_key_rready),
      .o_rdata   (o_key_rdata),
      .o_rresp   (o_key_rresp),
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
  assign unused_bits = ^{i_key_awprot, i_key_arprot, wr_addr[1:0], rd_addr[1:0]};

  // decode
  assign wr_reg = key_reg_e'(wr_addr[5:2]);
  assign rd_reg = key_reg_e'(rd_addr[5:2]);
  assign wr_hit = (wr_addr[7:6] == '0) && (32'(wr_addr[5:2]) < KEY_WORDS);
  assign rd_hit = (rd_addr[7:6] == '0) && (32'(rd_addr[5:2]) < KEY_WORDS);
  assign wr_error = !wr_hit;
  assign rd_error = !rd_hit;

  // A command write without its low byte strobe writes no command.
  assign cmd_write = wr_valid && wr_hit && (wr_reg == KREG_CMD) && wr_strb[0];

  // slot selected by KEY_SLOT, state indexed by the low slot bits after a range check
  assign key_slot_in_range = 32'(key_slot_r) < NUM_KEY_SLOTS;

  always_comb begin
    key_slot_valid = key_slot_in_range && i_slot_valid[INDEX_W'(key_slot_r)];
    key_slot_owner = i_slot_owner[INDEX_W'(key_slot_r)];
    if (!key_slot_valid) begin
      key_slot_state = SLOT_EMPTY;
    end else if (free_active_r && free_slot_r == key_slot_r) begin
      key_slot_state = SLOT_FREEING;
    end else begin
      key_slot_state = SLOT_VALID;
    end
  end

  // register writes and commands
  always_comb begin
    for (int w = 0; w < STAGING_WORDS; w++) begin
      staging_nxt[w] = staging_r[w];
    end
    key_slot_nxt = key_slot_r;
    key_owner_nxt = key_owner_r;
    busy_nxt = busy_r;
    result_nxt = result_r;
    check_valid_nxt = 1'b0;
    free_active_nxt = free_active_r;
    free_slot_nxt = free_slot_r;

    if (wr_valid && wr_hit) begin
      for (int w = 0; w < STAGING_WORDS; w++) begin
        if (wr_reg == key_reg_e'(w)) begin
          staging_nxt[w] = apply_strobe(staging_r[w], wr_data, wr_strb);
        end
      end
      if (wr_reg == KREG_SLOT) begin
        key_slot_nxt = SLOT_W'(apply_strobe(word_t'(key_slot_r), wr_data, wr_strb));
      end
      if (wr_reg == KREG_OWNER) begin
        key_owner_nxt = TENANT_W'(apply_strobe(word_t'(key_owner_r), wr_data, wr_strb));
      end
    end

    // A FREE marks its slot at once, so every admission that looks the slot
    // up from the next cycle on is refused.
    if (cmd_write) begin
      if (busy_r) begin
        result_nxt = KEY_RES_BUSY;
        for (int w = 0; w < STAGING_WORDS; w++) begin
          staging_nxt[w] = '0;
        end
      end else begin
        busy_nxt = 1'b1;
        check_valid_nxt = 1'b1;
        if (key_cmd_e'(wr_data[1:0]) == KEY_CMD_FREE) begin
          free_active_nxt = 1'b1;
          free_slot_nxt   = key_slot_r;
        end
      end
    end

    // check stage, no register write can meet it
    if (check_valid_r) begin
      for (int w = 0; w < STAGING_WORDS; w++) begin
        staging_nxt[w] = '0;
      end
      busy_nxt = 1'b0;
      unique case (check_cmd_r)
        KEY_CMD_LOAD: begin
          if (!check_in_range_r) begin
            result_nxt = KEY_RES_RANGE;
          end else if (check_slot_valid_r) begin
            result_nxt = KEY_RES_OCCUPIED;
          end else begin
            result_nxt = KEY_RES_OK;
          end
        end
        KEY_CMD_FREE: begin
          if (!check_in_range_r) begin
            result_nxt = KEY_RES_RANGE;
            free_active_nxt = 1'b0;
          end else if (!check_slot_valid_r) begin
            result_nxt = KEY_RES_EMPTY;
            free_active_nxt = 1'b0;
          end else begin
            result_nxt = KEY_RES_OK;
            busy_nxt   = 1'b1;
          end
        end
        default: begin
          result_nxt = KEY_RES_BAD_CMD;
        end
      endcase
    end

    // end of a free
    if (i_free_end) begin
      busy_nxt = 1'b0;
      free_active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < STAGING_WORDS; w++) begin
        staging_r[w] <= '0;
      end
      key_slot_r <= '0;
      key_owner_r <= '0;
      busy_r <= 1'b0;
      result_r <= KEY_RES_OK;
      check_valid_r <= 1'b0;
      free_active_r <= 1'b0;
      free_slot_r <= '0;
    end else begin
      for (int w = 0; w < STAGING_WORDS; w++) begin
        staging_r[w] <= staging_nxt[w];
      end
      key_slot_r <= key_slot_nxt;
      key_owner_r <= key_owner_nxt;
      busy_r <= busy_nxt;
      result_r <= result_nxt;
      check_valid_r <= check_valid_nxt;
      free_active_r <= free_active_nxt;
      free_slot_r <= free_slot_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_nxt) begin
      check_cmd_r <= key_cmd_e'(wr_data[1:0]);
      check_slot_r <= key_slot_r;
      check_owner_r <= key_owner_r;
      check_in_range_r <= key_slot_in_range;
      check_slot_valid_r <= key_slot_valid;
    end
  end

  assign o_check_valid = check_valid_r;
  assign o_check_cmd = check_cmd_r;
  assign o_check_slot = check_slot_r;
  assign o_check_owner = check_owner_r;
  assign o_check_in_range = check_in_range_r;
  assign o_check_slot_valid = check_slot_valid_r;
  assign o_staging = staging_r;
  assign o_busy = busy_r;
  assign o_free_active = free_active_r;
  assign o_free_slot = free_slot_r;

  // Key-port reads only see these registers, never the staging words or the
  // key SRAM.
  always_comb begin
    rd_data = '0;
    unique case (rd_reg)
      KREG_SLOT:   rd_data[SLOT_W-1:0] = key_slot_r;
      KREG_OWNER:  rd_data[TENANT_W-1:0] = key_owner_r;
      KREG_STATUS: begin
        rd_data[0] = busy_r;
        rd_data[RESULT_LSB+:4] = result_r;
      end
      KREG_SLOT_STATE: begin
        if (key_slot_in_range) begin
          rd_data[1:0] = key_slot_state;
          rd_data[7:4] = key_slot_owner;
        end
      end
      KREG_PARAMS: rd_data[10:0] = 11'(NUM_KEY_SLOTS);
      default: begin
      end
    endcase
  end

`ifndef SYNTHESIS
  logic staging_empty;

  always_comb begin
    staging_empty = 1'b1;
    for (int w = 0; w < STAGING_WORDS; w++) begin
      staging_empty = staging_empty && (staging_r[w] == '0);
    end
  end

  // command handling
  a_no_write_at_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_valid_r |-> !wr_valid);
  a_staging_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r || (cmd_write && busy_r) |=> staging_empty);
  a_busy_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_write && busy_r |=> result_r == KEY_RES_BUSY);
  a_load_done_quickly :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_write && !busy_r && key_cmd_e'(wr_data[1:0]) != KEY_CMD_FREE |=> ##1 !busy_r);

  // nothing on the key port carries key material
  a_read_fields_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid |-> rd_data[LITE_DATA_W-1:RESULT_LSB+4] == '0);
  a_staging_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid && (rd_reg <= KREG_DATA7 || rd_reg == KREG_CMD) |-> rd_data == '0);
`endif

`ifdef FORMAL
  f_read_fields_only :
  assert property (@(posedge i_clk) !i_rst_n || !rd_valid ||
                   rd_data[LITE_DATA_W-1:RESULT_LSB+4] == '0);
  f_staging_reads_zero :
  assert property (@(posedge i_clk) !i_rst_n || !rd_valid ||
                   !(rd_reg <= KREG_DATA7 || rd_reg == KREG_CMD) || rd_data == '0);
`endif

endmodule
