module vb_keystore_formal
  import vb_pkg::*;
#(
    parameter int unsigned NUM_KEY_SLOTS = 4,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned MAX_JOBS_PER_SLOT = 3
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    // key port
    input logic                               i_key_awvalid,
    input logic      [        KEY_ADDR_W-1:0] i_key_awaddr,
    input logic      [                   2:0] i_key_awprot,
    input logic                               i_key_wvalid,
    input logic      [       LITE_DATA_W-1:0] i_key_wdata,
    input logic      [     LITE_DATA_W/8-1:0] i_key_wstrb,
    input logic                               i_key_bready,
    input logic                               i_key_arvalid,
    input logic      [        KEY_ADDR_W-1:0] i_key_araddr,
    input logic      [                   2:0] i_key_arprot,
    input logic                               i_key_rready,
    // engine side
    input logic                               i_adm_valid,
    input key_slot_t                          i_adm_slot,
    input tenant_t                            i_adm_tenant,
    input logic                               i_key_rd_valid,
    input key_slot_t                          i_key_rd_slot,
    input tenant_t                            i_key_rd_tenant,
    input logic      [         NUM_PIPES-1:0] i_tk_rd_valid,
    input logic      [  NUM_PIPES*SLOT_W-1:0] i_tk_rd_slots,
    input logic      [NUM_PIPES*TENANT_W-1:0] i_tk_rd_tenants,
    // tweak requests taken for a job in the table, and their answers
    input logic      [         NUM_PIPES-1:0] i_tw_take,
    input logic      [  NUM_PIPES*SLOT_W-1:0] i_tw_take_slots,
    input logic      [         NUM_PIPES-1:0] i_tw_answer,
    input logic                               i_desc_busy_extra,
    input logic                               i_free_busy_cache,
    input logic                               i_free_busy_inline,
    input logic                               i_inval_done,
    // jobs leave the table at any time
    input logic      [     NUM_KEY_SLOTS-1:0] i_job_remove
);

  localparam int unsigned COUNT_W = 3;
  localparam int unsigned INDEX_W = $clog2(NUM_KEY_SLOTS);

  logic                         key_awready;
  logic                         key_wready;
  logic                         key_bvalid;
  logic       [            1:0] key_bresp;
  logic                         key_arready;
  logic                         key_rvalid;
  logic       [LITE_DATA_W-1:0] key_rdata;
  logic       [            1:0] key_rresp;
  logic                         adm_rsp_valid;
  logic                         adm_rsp_ok;
  logic                         key_rd_ready;
  logic                         key_rd_data_valid;
  logic       [      KEY_W-1:0] key_rd_data;
  logic                         key_rd_error;
  key_slot_t                    tk_rd_slot        [NUM_PIPES];
  tenant_t                      tk_rd_tenant      [NUM_PIPES];
  logic       [  NUM_PIPES-1:0] tk_rd_ready;
  logic       [  NUM_PIPES-1:0] tk_rd_data_valid;
  block_t                       tk_rd_data        [NUM_PIPES];
  logic       [  NUM_PIPES-1:0] tk_rd_error;
  tk_count_t                    tk_pending        [NUM_PIPES];
  logic                         free_query_valid;
  key_slot_t                    free_query_slot;
  logic                         busy_desc;
  logic                         inval_valid;
  key_slot_t                    inval_slot;
  logic                         log_valid;
  log_event_t                   log_event;

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_tweak
    assign tk_rd_slot[p]   = i_tk_rd_slots[p*SLOT_W+:SLOT_W];
    assign tk_rd_tenant[p] = i_tk_rd_tenants[p*TENANT_W+:TENANT_W];
  end

  vb_keystore #(
      .NUM_KEY_SLOTS(NUM_KEY_SLOTS),
      .NUM_PIPES    (NUM_PIPES)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_key_awvalid      (i_key_awvalid),
      .o_key_awready      (key_awready),
      .i_key_awaddr       (i_key_awaddr),
      .i_key_awprot       (i_key_awprot),
      .i_key_wvalid       (i_key_wvalid),
      .o_key_wready       (key_wready),
      .i_key_wdata        (i_key_wdata),
      .i_key_wstrb        (i_key_wstrb),
      .o_key_bvalid       (key_bvalid),
      .i_key_bready       (i_key_bready),
      .o_key_bresp        (key_bresp),
      .i_key_arvalid      (i_key_arvalid),
      .o_key_arready      (key_arready),
      .i_key_araddr       (i_key_araddr),
      .i_key_arprot       (i_key_arprot),
      .o_key_rvalid       (key_rvalid),
      .i_key_rready       (i_key_rready),
      .o_key_rdata        (key_rdata),
      .o_key_rresp        (key_rresp),
      .i_adm_valid        (i_adm_valid),
      .i_adm_slot         (i_adm_slot),
      .i_adm_tenant       (i_adm_tenant),
      .o_adm_rsp_valid    (adm_rsp_valid),
      .o_adm_rsp_ok       (adm_rsp_ok),
      .i_inline_adm_valid    (1'b0),
      .i_inline_adm_slot     ('0),
      .i_inline_adm_tenant   ('0),
      .o_inline_adm_rsp_valid(),
      .o_inline_adm_rsp_ok   (),
      .i_key_rd_valid     (i_key_rd_valid),
      .o_key_rd_ready     (key_rd_ready),
      .i_key_rd_slot      (i_key_rd_slot),
      .i_key_rd_tenant    (i_key_rd_tenant),
      .o_key_rd_data_valid(key_rd_data_valid),
      .o_key_rd_data      (key_rd_data),
      .o_key_rd_error     (key_rd_error),
      .i_tk_rd_valid      (i_tk_rd_valid),
      .o_tk_rd_ready      (tk_rd_ready),
      .i_tk_rd_slot       (tk_rd_slot),
      .i_tk_rd_tenant     (tk_rd_tenant),
      .o_tk_rd_data_valid (tk_rd_data_valid),
      .o_tk_rd_data       (tk_rd_data),
      .o_tk_rd_error      (tk_rd_error),
      .i_tk_pending       (tk_pending),
      .i_tk_answer        (i_tw_answer),
      .o_free_query_valid (free_query_valid),
      .o_free_query_slot  (free_query_slot),
      .i_free_busy_desc   (busy_desc),
      .i_free_busy_cache  (i_free_busy_cache),
      .i_free_busy_inline (i_free_busy_inline),
      .o_inval_valid      (inval_valid),
      .o_inval_slot       (inval_slot),
      .i_inval_done       (i_inval_done),
      .o_log_valid        (log_valid),
      .o_log              (log_event)
  );

  // the first cycle is in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Jobs referencing each slot. A job enters only with an accepted admission,
  // reaches the job table zero to two cycles after the answer, and may leave
  // the table in any cycle. The entry delay and the latency of the descriptor
  // engine's busy answer are registers that are never written, so each is
  // arbitrary but fixed for the whole trace.
  logic      [              1:0]              entry_delay_r;
  logic                                       desc_late_r;
  logic      [NUM_KEY_SLOTS-1:0][COUNT_W-1:0] table_jobs_r;
  logic      [NUM_KEY_SLOTS-1:0]              job_add;
  logic      [NUM_KEY_SLOTS-1:0]              add_d1_r;
  logic      [NUM_KEY_SLOTS-1:0]              add_d2_r;
  logic      [NUM_KEY_SLOTS-1:0]              entering;
  logic      [NUM_KEY_SLOTS-1:0]              leaving;
  logic      [NUM_KEY_SLOTS-1:0]              referenced;
  logic      [NUM_KEY_SLOTS-1:0]              count_ok;
  logic                                       adm_valid_d1_r;
  logic                                       adm_valid_d2_r;
  key_slot_t                                  adm_slot_d1_r;
  key_slot_t                                  adm_slot_d2_r;
  logic      [NUM_KEY_SLOTS-1:0]              below_limit;

  always_ff @(posedge i_clk) begin
    entry_delay_r <= entry_delay_r;
    desc_late_r <= desc_late_r;
    adm_valid_d1_r <= i_adm_valid && i_rst_n;
    adm_valid_d2_r <= adm_valid_d1_r && i_rst_n;
    adm_slot_d1_r <= i_adm_slot;
    adm_slot_d2_r <= adm_slot_d1_r;
  end

  always_comb begin
    assume (entry_delay_r <= 2'd2);
  end

  for (genvar s = 0; s < NUM_KEY_SLOTS; s++) begin : g_jobs
    logic [COUNT_W-1:0] pending;

    assign job_add[s] = adm_rsp_valid && adm_rsp_ok && adm_slot_d2_r == key_slot_t'(s);
    assign entering[s] = (entry_delay_r == 2'd0) ? job_add[s] :
        (entry_delay_r == 2'd1) ? add_d1_r[s] : add_d2_r[s];
    assign pending = COUNT_W'(job_add[s]) + COUNT_W'(entry_delay_r >= 2'd1 && add_d1_r[s]) +
        COUNT_W'(entry_delay_r == 2'd2 && add_d2_r[s]);
    assign leaving[s] = i_job_remove[s] && table_jobs_r[s] != '0;
    assign referenced[s] = table_jobs_r[s] != '0 || pending != '0;
    assign count_ok[s] = 32'(table_jobs_r[s]) <= MAX_JOBS_PER_SLOT;

    // jobs in the table, on their way to it and admissions in flight
    assign below_limit[s] = 32'(table_jobs_r[s]) + 32'(add_d1_r[s]) + 32'(add_d2_r[s]) +
        32'(adm_valid_d1_r && adm_slot_d1_r == key_slot_t'(s)) +
        32'(adm_valid_d2_r && adm_slot_d2_r == key_slot_t'(s)) < MAX_JOBS_PER_SLOT;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        table_jobs_r[s] <= '0;
        add_d1_r[s] <= 1'b0;
        add_d2_r[s] <= 1'b0;
      end else begin
        table_jobs_r[s] <= table_jobs_r[s] + COUNT_W'(entering[s]) - COUNT_W'(leaving[s]);
        add_d1_r[s] <= job_add[s];
        add_d2_r[s] <= add_d1_r[s];
      end
    end
  end

  // at most a few jobs per slot, so the count cannot wrap
  always_comb begin
    if (i_adm_valid && 32'(i_adm_slot) < NUM_KEY_SLOTS) begin
      assume (below_limit[INDEX_W'(i_adm_slot)]);
    end
  end

  // the descriptor engine's busy answer covers the job table
  logic desc_busy_now;
  logic desc_busy_r;

  assign desc_busy_now = free_query_valid && 32'(free_query_slot) < NUM_KEY_SLOTS &&
      table_jobs_r[INDEX_W'(free_query_slot)] != '0;

  always_ff @(posedge i_clk) begin
    desc_busy_r <= desc_busy_now;
  end

  assign busy_desc = (desc_late_r ? desc_busy_r : desc_busy_now) || i_desc_busy_extra;

  // key writes seen at the RAM
  logic               ram_write;
  logic [INDEX_W-1:0] ram_write_slot;
  logic               ram_write_r;
  logic [INDEX_W-1:0] ram_write_slot_r;

  assign ram_write = u_dut.u_sram.ram_enable && u_dut.u_sram.i_wr_valid;
  assign ram_write_slot = INDEX_W'(u_dut.u_sram.ram_addr);

  always_ff @(posedge i_clk) begin
    ram_write_r <= ram_write;
    ram_write_slot_r <= ram_write_slot;
  end

  // Tweak requests of each pipe, oldest first. A request is taken only for a
  // slot with a job in the table and may outlive that job. Answers come in
  // request order.
  logic [    NUM_PIPES-1:0][              1:0]              tw_count_r;
  logic [    NUM_PIPES-1:0][              1:0][INDEX_W-1:0] tw_slot_r;
  logic [    NUM_PIPES-1:0][NUM_KEY_SLOTS-1:0]              tw_names;
  logic [NUM_KEY_SLOTS-1:0]                                 requested;

  always_comb begin
    requested = '0;
    for (int p = 0; p < NUM_PIPES; p++) requested = requested | tw_names[p];
  end

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_tweak_requests
    key_slot_t take_slot;

    assign take_slot = i_tw_take_slots[p*SLOT_W+:SLOT_W];
    assign tk_pending[p] = tk_count_t'(tw_count_r[p]);

    always_comb begin
      if (i_rst_n && i_tw_take[p]) begin
        assume (tw_count_r[p] != 2'd2 || i_tw_answer[p]);
        assume (32'(take_slot) < NUM_KEY_SLOTS && table_jobs_r[INDEX_W'(take_slot)] != '0);
      end
      if (i_rst_n && i_tw_answer[p]) assume (tw_count_r[p] != 2'd0);
    end

    for (genvar s = 0; s < NUM_KEY_SLOTS; s++) begin : g_names
      assign tw_names[p][s] = (tw_count_r[p] != 2'd0 && tw_slot_r[p][0] == INDEX_W'(s)) ||
          (tw_count_r[p] == 2'd2 && tw_slot_r[p][1] == INDEX_W'(s));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tw_count_r[p] <= '0;
      end else begin
        tw_count_r[p] <= tw_count_r[p] + 2'(i_tw_take[p]) - 2'(i_tw_answer[p]);
        if (i_tw_answer[p]) begin
          tw_slot_r[p][0] <= tw_slot_r[p][1];
        end
        if (i_tw_take[p]) begin
          if (tw_count_r[p] - 2'(i_tw_answer[p]) == 2'd0) begin
            tw_slot_r[p][0] <= INDEX_W'(take_slot);
          end else begin
            tw_slot_r[p][1] <= INDEX_W'(take_slot);
          end
        end
      end
    end
  end

  // no key slot is written while a job or a tweak request references it
  a_no_write_while_referenced :
  assert property (@(posedge i_clk) !ram_write || !referenced[ram_write_slot]);
  a_no_write_while_requested :
  assert property (@(posedge i_clk) !i_rst_n || !ram_write || !requested[ram_write_slot]);

  // an accepted admission never follows a write of its slot by one cycle
  a_no_admission_after_write :
  assert property (@(posedge i_clk) !i_rst_n || !(adm_rsp_valid && adm_rsp_ok) || !ram_write_r ||
                   ram_write_slot_r != INDEX_W'(adm_slot_d2_r));

  // the job counts stay in range
  a_count_range :
  assert property (@(posedge i_clk) init_r || &count_ok);

  // the key port never returns key material
  a_key_port_fields :
  assert property (@(posedge i_clk) !key_rvalid || key_rdata[LITE_DATA_W-1:12] == '0);

endmodule
