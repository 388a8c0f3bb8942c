module fv_keystore_miter
  import vb_pkg::*;
  import vb_keystore_pkg::*;
#(
    parameter int unsigned NUM_KEY_SLOTS = 4,
    parameter int unsigned NUM_PIPES = 2
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_key_awvalid,
    input logic      [   KEY_ADDR_W-1:0] i_key_awaddr,
    input logic      [              2:0] i_key_awprot,
    input logic                          i_key_wvalid,
    input logic      [  LITE_DATA_W-1:0] i_key_wdata,
    input logic      [LITE_DATA_W/8-1:0] i_key_wstrb,
    input logic                          i_key_bready,
    input logic                          i_key_arvalid,
    input logic      [   KEY_ADDR_W-1:0] i_key_araddr,
    input logic      [              2:0] i_key_arprot,
    input logic                          i_key_rready,
    input logic                          i_adm_valid,
    input key_slot_t                     i_adm_slot,
    input tenant_t                       i_adm_tenant,
    input logic                          i_inline_adm_valid,
    input key_slot_t                     i_inline_adm_slot,
    input tenant_t                       i_inline_adm_tenant,
    input logic                          i_key_rd_valid,
    input key_slot_t                     i_key_rd_slot,
    input tenant_t                       i_key_rd_tenant,
    input logic      [    NUM_PIPES-1:0] i_tk_rd_valid,
    input key_slot_t                     i_tk_rd_slot      [NUM_PIPES],
    input tenant_t                       i_tk_rd_tenant    [NUM_PIPES],
    input tk_count_t                     i_tk_pending      [NUM_PIPES],
    input logic      [    NUM_PIPES-1:0] i_tk_answer,
    input logic                          i_free_busy_desc,
    input logic                          i_free_busy_cache,
    input logic                          i_free_busy_inline,
    input logic                          i_inval_done
);

  // one set of outputs per copy
  typedef struct packed {
    logic                                     key_awready;
    logic                                     key_wready;
    logic                                     key_bvalid;
    logic [1:0]                               key_bresp;
    logic                                     key_arready;
    logic                                     key_rvalid;
    logic [LITE_DATA_W-1:0]                   key_rdata;
    logic [1:0]                               key_rresp;
    logic                                     adm_rsp_valid;
    logic                                     adm_rsp_ok;
    logic                                     inline_adm_rsp_valid;
    logic                                     inline_adm_rsp_ok;
    logic                                     key_rd_ready;
    logic                                     key_rd_data_valid;
    logic [KEY_W-1:0]                         key_rd_data;
    logic                                     key_rd_error;
    logic [NUM_PIPES-1:0]                     tk_rd_ready;
    logic [NUM_PIPES-1:0]                     tk_rd_data_valid;
    logic [NUM_PIPES-1:0]                     tk_rd_error;
    logic [NUM_PIPES-1:0][$bits(block_t)-1:0] tk_rd_data;
    logic                                     free_query_valid;
    key_slot_t                                free_query_slot;
    logic                                     inval_valid;
    key_slot_t                                inval_slot;
    logic                                     log_valid;
    log_event_t                               log;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;
  block_t   original_tk_rd_data[NUM_PIPES];
  block_t   mutant_tk_rd_data  [NUM_PIPES];

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe
    assign original.tk_rd_data[p] = original_tk_rd_data[p];
    assign mutant.tk_rd_data[p]   = mutant_tk_rd_data[p];
  end

  vb_keystore #(
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES)
  ) u_original (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_key_awvalid      (i_key_awvalid),
      .o_key_awready      (original.key_awready),
      .i_key_awaddr       (i_key_awaddr),
      .i_key_awprot       (i_key_awprot),
      .i_key_wvalid       (i_key_wvalid),
      .o_key_wready       (original.key_wready),
      .i_key_wdata        (i_key_wdata),
      .i_key_wstrb        (i_key_wstrb),
      .o_key_bvalid       (original.key_bvalid),
      .i_key_bready       (i_key_bready),
      .o_key_bresp        (original.key_bresp),
      .i_key_arvalid      (i_key_arvalid),
      .o_key_arready      (original.key_arready),
      .i_key_araddr       (i_key_araddr),
      .i_key_arprot       (i_key_arprot),
      .o_key_rvalid       (original.key_rvalid),
      .i_key_rready       (i_key_rready),
      .o_key_rdata        (original.key_rdata),
      .o_key_rresp        (original.key_rresp),
      .i_adm_valid        (i_adm_valid),
      .i_adm_slot         (i_adm_slot),
      .i_adm_tenant       (i_adm_tenant),
      .o_adm_rsp_valid    (original.adm_rsp_valid),
      .o_adm_rsp_ok       (original.adm_rsp_ok),
      .i_inline_adm_valid    (i_inline_adm_valid),
      .i_inline_adm_slot     (i_inline_adm_slot),
      .i_inline_adm_tenant   (i_inline_adm_tenant),
      .o_inline_adm_rsp_valid(original.inline_adm_rsp_valid),
      .o_inline_adm_rsp_ok   (original.inline_adm_rsp_ok),
      .i_key_rd_valid     (i_key_rd_valid),
      .o_key_rd_ready     (original.key_rd_ready),
      .i_key_rd_slot      (i_key_rd_slot),
      .i_key_rd_tenant    (i_key_rd_tenant),
      .o_key_rd_data_valid(original.key_rd_data_valid),
      .o_key_rd_data      (original.key_rd_data),
      .o_key_rd_error     (original.key_rd_error),
      .i_tk_rd_valid      (i_tk_rd_valid),
      .o_tk_rd_ready      (original.tk_rd_ready),
      .i_tk_rd_slot       (i_tk_rd_slot),
      .i_tk_rd_tenant     (i_tk_rd_tenant),
      .o_tk_rd_data_valid (original.tk_rd_data_valid),
      .o_tk_rd_data       (original_tk_rd_data),
      .o_tk_rd_error      (original.tk_rd_error),
      .i_tk_pending       (i_tk_pending),
      .i_tk_answer        (i_tk_answer),
      .o_free_query_valid (original.free_query_valid),
      .o_free_query_slot  (original.free_query_slot),
      .i_free_busy_desc   (i_free_busy_desc),
      .i_free_busy_cache  (i_free_busy_cache),
      .i_free_busy_inline (i_free_busy_inline),
      .o_inval_valid      (original.inval_valid),
      .o_inval_slot       (original.inval_slot),
      .i_inval_done       (i_inval_done),
      .o_log_valid        (original.log_valid),
      .o_log              (original.log)
  );

  vb_keystore_mutant #(
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES)
  ) u_mutant (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_key_awvalid      (i_key_awvalid),
      .o_key_awready      (mutant.key_awready),
      .i_key_awaddr       (i_key_awaddr),
      .i_key_awprot       (i_key_awprot),
      .i_key_wvalid       (i_key_wvalid),
      .o_key_wready       (mutant.key_wready),
      .i_key_wdata        (i_key_wdata),
      .i_key_wstrb        (i_key_wstrb),
      .o_key_bvalid       (mutant.key_bvalid),
      .i_key_bready       (i_key_bready),
      .o_key_bresp        (mutant.key_bresp),
      .i_key_arvalid      (i_key_arvalid),
      .o_key_arready      (mutant.key_arready),
      .i_key_araddr       (i_key_araddr),
      .i_key_arprot       (i_key_arprot),
      .o_key_rvalid       (mutant.key_rvalid),
      .i_key_rready       (i_key_rready),
      .o_key_rdata        (mutant.key_rdata),
      .o_key_rresp        (mutant.key_rresp),
      .i_adm_valid        (i_adm_valid),
      .i_adm_slot         (i_adm_slot),
      .i_adm_tenant       (i_adm_tenant),
      .o_adm_rsp_valid    (mutant.adm_rsp_valid),
      .o_adm_rsp_ok       (mutant.adm_rsp_ok),
      .i_inline_adm_valid    (i_inline_adm_valid),
      .i_inline_adm_slot     (i_inline_adm_slot),
      .i_inline_adm_tenant   (i_inline_adm_tenant),
      .o_inline_adm_rsp_valid(mutant.inline_adm_rsp_valid),
      .o_inline_adm_rsp_ok   (mutant.inline_adm_rsp_ok),
      .i_key_rd_valid     (i_key_rd_valid),
      .o_key_rd_ready     (mutant.key_rd_ready),
      .i_key_rd_slot      (i_key_rd_slot),
      .i_key_rd_tenant    (i_key_rd_tenant),
      .o_key_rd_data_valid(mutant.key_rd_data_valid),
      .o_key_rd_data      (mutant.key_rd_data),
      .o_key_rd_error     (mutant.key_rd_error),
      .i_tk_rd_valid      (i_tk_rd_valid),
      .o_tk_rd_ready      (mutant.tk_rd_ready),
      .i_tk_rd_slot       (i_tk_rd_slot),
      .i_tk_rd_tenant     (i_tk_rd_tenant),
      .o_tk_rd_data_valid (mutant.tk_rd_data_valid),
      .o_tk_rd_data       (mutant_tk_rd_data),
      .o_tk_rd_error      (mutant.tk_rd_error),
      .i_tk_pending       (i_tk_pending),
      .i_tk_answer        (i_tk_answer),
      .o_free_query_valid (mutant.free_query_valid),
      .o_free_query_slot  (mutant.free_query_slot),
      .i_free_busy_desc   (i_free_busy_desc),
      .i_free_busy_cache  (i_free_busy_cache),
      .i_free_busy_inline (i_free_busy_inline),
      .o_inval_valid      (mutant.inval_valid),
      .o_inval_slot       (mutant.inval_slot),
      .i_inval_done       (i_inval_done),
      .o_log_valid        (mutant.log_valid),
      .o_log              (mutant.log)
  );

  // reset at the first edge
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Both copies power up with the same contents, so that storage without a
  // reset (key RAM, staging, read data) cannot tell them apart on its own.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (u_original.free_count_r == u_mutant.free_count_r);
      assume (u_original.adm_rsp_ok_r == u_mutant.adm_rsp_ok_r);
      assume (u_original.adm_rsp_valid_r == u_mutant.adm_rsp_valid_r);
      assume (u_original.adm_stage_slot_r == u_mutant.adm_stage_slot_r);
      assume (u_original.adm_stage_tenant_r == u_mutant.adm_stage_tenant_r);
      assume (u_original.adm_stage_valid_r == u_mutant.adm_stage_valid_r);
      assume (u_original.inline_rsp_ok_r == u_mutant.inline_rsp_ok_r);
      assume (u_original.inline_rsp_valid_r == u_mutant.inline_rsp_valid_r);
      assume (u_original.inline_stage_slot_r == u_mutant.inline_stage_slot_r);
      assume (u_original.inline_stage_tenant_r == u_mutant.inline_stage_tenant_r);
      assume (u_original.inline_stage_valid_r == u_mutant.inline_stage_valid_r);
      assume (u_original.u_regs.busy_r == u_mutant.u_regs.busy_r);
      assume (u_original.u_regs.check_cmd_r == u_mutant.u_regs.check_cmd_r);
      assume (u_original.u_regs.check_in_range_r == u_mutant.u_regs.check_in_range_r);
      assume (u_original.u_regs.check_owner_r == u_mutant.u_regs.check_owner_r);
      assume (u_original.u_regs.check_slot_r == u_mutant.u_regs.check_slot_r);
      assume (u_original.u_regs.check_slot_valid_r == u_mutant.u_regs.check_slot_valid_r);
      assume (u_original.u_regs.check_valid_r == u_mutant.u_regs.check_valid_r);
      assume (u_original.u_regs.free_active_r == u_mutant.u_regs.free_active_r);
      assume (u_original.u_regs.free_slot_r == u_mutant.u_regs.free_slot_r);
      assume (u_original.free_state_r == u_mutant.free_state_r);
      assume (u_original.u_regs.key_owner_r == u_mutant.u_regs.key_owner_r);
      assume (u_original.u_regs.key_slot_r == u_mutant.u_regs.key_slot_r);
      assume (u_original.quiet_r == u_mutant.quiet_r);
      assume (u_original.settle_count_r == u_mutant.settle_count_r);
      assume (u_original.u_sram.stage_tenant_r == u_mutant.u_sram.stage_tenant_r);
      assume (u_original.u_sram.error_r == u_mutant.u_sram.error_r);
      assume (u_original.u_regs.result_r == u_mutant.u_regs.result_r);
      assume (u_original.slot_owner_r == u_mutant.slot_owner_r);
      assume (u_original.slot_valid_r == u_mutant.slot_valid_r);
      assume (u_original.u_regs.staging_r == u_mutant.u_regs.staging_r);
      assume (u_original.u_regs.u_slave.ar_addr_r == u_mutant.u_regs.u_slave.ar_addr_r);
      assume (u_original.u_regs.u_slave.ar_full_r == u_mutant.u_regs.u_slave.ar_full_r);
      assume (u_original.u_regs.u_slave.aw_addr_r == u_mutant.u_regs.u_slave.aw_addr_r);
      assume (u_original.u_regs.u_slave.aw_full_r == u_mutant.u_regs.u_slave.aw_full_r);
      assume (u_original.u_regs.u_slave.b_resp_r == u_mutant.u_regs.u_slave.b_resp_r);
      assume (u_original.u_regs.u_slave.b_valid_r == u_mutant.u_regs.u_slave.b_valid_r);
      assume (u_original.u_regs.u_slave.r_data_r == u_mutant.u_regs.u_slave.r_data_r);
      assume (u_original.u_regs.u_slave.r_resp_r == u_mutant.u_regs.u_slave.r_resp_r);
      assume (u_original.u_regs.u_slave.r_valid_r == u_mutant.u_regs.u_slave.r_valid_r);
      assume (u_original.u_regs.u_slave.w_data_r == u_mutant.u_regs.u_slave.w_data_r);
      assume (u_original.u_regs.u_slave.w_full_r == u_mutant.u_regs.u_slave.w_full_r);
      assume (u_original.u_regs.u_slave.w_strb_r == u_mutant.u_regs.u_slave.w_strb_r);
      assume (u_original.u_sram.data_r == u_mutant.u_sram.data_r);
      assume (u_original.u_sram.data_valid_r == u_mutant.u_sram.data_valid_r);
      assume (u_original.u_sram.stage_in_range_r == u_mutant.u_sram.stage_in_range_r);
      assume (u_original.u_sram.stage_slot_r == u_mutant.u_sram.stage_slot_r);
      assume (u_original.u_sram.stage_valid_r == u_mutant.u_sram.stage_valid_r);
      assume (u_original.u_sram.u_arb.mask_r == u_mutant.u_sram.u_arb.mask_r);
      assume (u_original.u_sram.u_ram.g_flops.mem_r == u_mutant.u_sram.u_ram.g_flops.mem_r);
      assume (u_original.u_sram.u_ram.g_flops.rdata_r == u_mutant.u_sram.u_ram.g_flops.rdata_r);
    end
  end

  // Every register but the free counter stays equal, which makes the
  // equality inductive. The counter is read only while waiting and draining,
  // and a drain ends at its first cycle, where the mutated line runs.
  logic same_state;
  logic same_count;

  assign same_state =
      (u_original.adm_rsp_ok_r == u_mutant.adm_rsp_ok_r) &&
      (u_original.adm_rsp_valid_r == u_mutant.adm_rsp_valid_r) &&
      (u_original.adm_stage_slot_r == u_mutant.adm_stage_slot_r) &&
      (u_original.adm_stage_tenant_r == u_mutant.adm_stage_tenant_r) &&
      (u_original.adm_stage_valid_r == u_mutant.adm_stage_valid_r) &&
      (u_original.inline_rsp_ok_r == u_mutant.inline_rsp_ok_r) &&
      (u_original.inline_rsp_valid_r == u_mutant.inline_rsp_valid_r) &&
      (u_original.inline_stage_slot_r == u_mutant.inline_stage_slot_r) &&
      (u_original.inline_stage_tenant_r == u_mutant.inline_stage_tenant_r) &&
      (u_original.inline_stage_valid_r == u_mutant.inline_stage_valid_r) &&
      (u_original.u_regs.busy_r == u_mutant.u_regs.busy_r) &&
      (u_original.u_regs.check_cmd_r == u_mutant.u_regs.check_cmd_r) &&
      (u_original.u_regs.check_in_range_r == u_mutant.u_regs.check_in_range_r) &&
      (u_original.u_regs.check_owner_r == u_mutant.u_regs.check_owner_r) &&
      (u_original.u_regs.check_slot_r == u_mutant.u_regs.check_slot_r) &&
      (u_original.u_regs.check_slot_valid_r == u_mutant.u_regs.check_slot_valid_r) &&
      (u_original.u_regs.check_valid_r == u_mutant.u_regs.check_valid_r) &&
      (u_original.u_regs.free_active_r == u_mutant.u_regs.free_active_r) &&
      (u_original.u_regs.free_slot_r == u_mutant.u_regs.free_slot_r) &&
      (u_original.free_state_r == u_mutant.free_state_r) &&
      (u_original.u_regs.key_owner_r == u_mutant.u_regs.key_owner_r) &&
      (u_original.u_regs.key_slot_r == u_mutant.u_regs.key_slot_r) &&
      (u_original.quiet_r == u_mutant.quiet_r) &&
      (u_original.settle_count_r == u_mutant.settle_count_r) &&
      (u_original.u_sram.stage_tenant_r == u_mutant.u_sram.stage_tenant_r) &&
      (u_original.u_sram.error_r == u_mutant.u_sram.error_r) &&
      (u_original.u_regs.result_r == u_mutant.u_regs.result_r) &&
      (u_original.slot_owner_r == u_mutant.slot_owner_r) &&
      (u_original.slot_valid_r == u_mutant.slot_valid_r) &&
      (u_original.u_regs.staging_r == u_mutant.u_regs.staging_r) &&
      (u_original.u_regs.u_slave.ar_addr_r == u_mutant.u_regs.u_slave.ar_addr_r) &&
      (u_original.u_regs.u_slave.ar_full_r == u_mutant.u_regs.u_slave.ar_full_r) &&
      (u_original.u_regs.u_slave.aw_addr_r == u_mutant.u_regs.u_slave.aw_addr_r) &&
      (u_original.u_regs.u_slave.aw_full_r == u_mutant.u_regs.u_slave.aw_full_r) &&
      (u_original.u_regs.u_slave.b_resp_r == u_mutant.u_regs.u_slave.b_resp_r) &&
      (u_original.u_regs.u_slave.b_valid_r == u_mutant.u_regs.u_slave.b_valid_r) &&
      (u_original.u_regs.u_slave.r_data_r == u_mutant.u_regs.u_slave.r_data_r) &&
      (u_original.u_regs.u_slave.r_resp_r == u_mutant.u_regs.u_slave.r_resp_r) &&
      (u_original.u_regs.u_slave.r_valid_r == u_mutant.u_regs.u_slave.r_valid_r) &&
      (u_original.u_regs.u_slave.w_data_r == u_mutant.u_regs.u_slave.w_data_r) &&
      (u_original.u_regs.u_slave.w_full_r == u_mutant.u_regs.u_slave.w_full_r) &&
      (u_original.u_regs.u_slave.w_strb_r == u_mutant.u_regs.u_slave.w_strb_r) &&
      (u_original.u_sram.data_r == u_mutant.u_sram.data_r) &&
      (u_original.u_sram.data_valid_r == u_mutant.u_sram.data_valid_r) &&
      (u_original.u_sram.stage_in_range_r == u_mutant.u_sram.stage_in_range_r) &&
      (u_original.u_sram.stage_slot_r == u_mutant.u_sram.stage_slot_r) &&
      (u_original.u_sram.stage_valid_r == u_mutant.u_sram.stage_valid_r) &&
      (u_original.u_sram.u_arb.mask_r == u_mutant.u_sram.u_arb.mask_r) &&
      (u_original.u_sram.u_ram.g_flops.mem_r == u_mutant.u_sram.u_ram.g_flops.mem_r) &&
      (u_original.u_sram.u_ram.g_flops.rdata_r == u_mutant.u_sram.u_ram.g_flops.rdata_r);
  assign same_count = (u_original.free_count_r == u_mutant.free_count_r);

  a_same_outputs :
  assert property (@(posedge i_clk) original == mutant);
  a_same_state :
  assert property (@(posedge i_clk) init_r || same_state);
  a_same_count_when_read :
  assert property (@(posedge i_clk)
      init_r || !(u_original.free_state_r inside {FREE_WAIT, FREE_DRAIN}) || same_count);
  a_drain_from_zero :
  assert property (@(posedge i_clk)
      init_r || (u_original.free_state_r != FREE_DRAIN) || (u_original.free_count_r == '0));

endmodule
