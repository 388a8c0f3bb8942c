module vb_keystore_sram
  import vb_pkg::*;
  import vb_keystore_pkg::*;
#(
    parameter int unsigned NUM_KEY_SLOTS = 1024,
    parameter int unsigned NUM_PIPES = 2,
    localparam int unsigned READERS = NUM_PIPES + 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic      [NUM_KEY_SLOTS-1:0] i_slot_valid,
    input  tenant_t                       i_slot_owner    [NUM_KEY_SLOTS],
    // slot being zeroed by a free
    input  logic                          i_scrub_valid,
    input  key_slot_t                     i_scrub_slot,
    // key-port writes, never stalled
    input  logic                          i_wr_valid,
    input  key_slot_t                     i_wr_slot,
    input  logic      [        KEY_W-1:0] i_wr_data,
    // reads, the cache fill first and then one per pipe
    input  logic      [      READERS-1:0] i_rd_valid,
    output logic      [      READERS-1:0] o_rd_ready,
    input  key_slot_t                     i_rd_slot       [      READERS],
    input  tenant_t                       i_rd_tenant     [      READERS],
    output logic      [      READERS-1:0] o_rd_data_valid,
    output logic      [        KEY_W-1:0] o_rd_data,
    output logic                          o_rd_error,
    // refused read
    output logic                          o_refused_valid,
    output key_slot_t                     o_refused_slot,
    output tenant_t                       o_refused_tenant
);

  localparam int unsigned RAM_ADDR_W = (NUM_KEY_SLOTS > 1) ? $clog2(NUM_KEY_SLOTS) : 1;
  localparam int unsigned INDEX_W = (READERS > 1) ? $clog2(READERS) : 1;

  logic      [   READERS-1:0] grant;
  logic      [   INDEX_W-1:0] grant_index;
  logic                       grant_valid;
  logic                       read_go;
  key_slot_t                  read_slot;
  logic                       read_in_range;
  logic                       ram_enable;
  logic      [RAM_ADDR_W-1:0] ram_addr;
  logic      [     KEY_W-1:0] ram_rdata;
  logic      [   READERS-1:0] stage_valid_r;
  key_slot_t                  stage_slot_r;
  tenant_t                    stage_tenant_r;
  logic                       stage_in_range_r;
  logic                       stage_ok;
  logic                       stage_refused;
  logic      [   READERS-1:0] data_valid_r;
  logic                       error_r;
  logic      [     KEY_W-1:0] data_r;

  // reads share the port round robin, writes take it first
  vb_rr_arb #(
      .N(READERS)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_rd_valid),
      .i_advance    (!i_wr_valid),
      .o_grant      (grant),
      .o_grant_index(grant_index),
      .o_valid      (grant_valid)
  );

  assign o_rd_ready = (i_wr_valid || !i_rst_n) ? '0 : grant;
  assign read_go = grant_valid && !i_wr_valid && i_rst_n;
  assign read_slot = i_rd_slot[grant_index];
  assign read_in_range = 32'(read_slot) < NUM_KEY_SLOTS;

  // A read outside the slots leaves the RAM idle and returns zeros.
  assign ram_enable = i_rst_n && (i_wr_valid || (read_go && read_in_range));
  assign ram_addr = RAM_ADDR_W'(i_wr_valid ? i_wr_slot : read_slot);

  vb_ram_1rw #(
      .DEPTH(NUM_KEY_SLOTS),
      .WIDTH(KEY_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_enable),
      .i_we   (i_wr_valid),
      .i_addr (ram_addr),
      .i_wdata(i_wr_data),
      .o_rdata(ram_rdata)
  );

  // return pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_slot_r <= '0;
      stage_tenant_r <= '0;
      stage_in_range_r <= 1'b0;
      data_valid_r <= '0;
      error_r <= 1'b0;
    end else begin
      stage_valid_r <= read_go ? grant : '0;
      stage_slot_r <= read_slot;
      stage_tenant_r <= i_rd_tenant[grant_index];
      stage_in_range_r <= read_in_range;
      data_valid_r <= stage_valid_r;
      error_r <= stage_refused;
    end
  end

  // Owner and key change only with a RAM write, which no read meets, so the
  // stage cycle sees the owner of the cycle the RAM was read.
  assign stage_ok = stage_in_range_r && i_slot_valid[RAM_ADDR_W'(stage_slot_r)] &&
      (i_slot_owner[RAM_ADDR_W'(stage_slot_r)] == stage_tenant_r) &&
      !(i_scrub_valid && (i_scrub_slot == stage_slot_r));
  assign stage_refused = (stage_valid_r != '0) && !stage_ok;

  always_ff @(posedge i_clk) begin
    if (stage_valid_r != '0) begin
      data_r <= stage_ok ? ram_rdata : '0;
    end
  end

  assign o_rd_data_valid = i_rst_n ? data_valid_r : '0;
  assign o_rd_data = data_r;
  assign o_rd_error = error_r && i_rst_n;
  assign o_refused_valid = stage_refused && i_rst_n;
  assign o_refused_slot = stage_slot_r;
  assign o_refused_tenant = stage_tenant_r;

`ifndef SYNTHESIS
  // cycles since the reset, for the checks that look back
  int unsigned up_cycles;

  vb_up_cycles #(
      .LOOK_BACK(KEY_READ_LATENCY)
  ) u_up_cycles (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_up_cycles(up_cycles)
  );

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> 32'(i_wr_slot) < NUM_KEY_SLOTS);
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_ready));
  a_ready_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_ready & ~i_rd_valid) == '0);
  for (genvar k = 0; k < READERS; k++) begin : g_latency
    a_data_follows_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[k] && o_rd_ready[k] |-> ##KEY_READ_LATENCY o_rd_data_valid[k]);
    a_data_only_after_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up_cycles >= KEY_READ_LATENCY && o_rd_data_valid[k] |-> $past(
        i_rd_valid[k] && o_rd_ready[k], KEY_READ_LATENCY
    ));
  end
  a_refused_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_error |-> o_rd_data == '0);
  a_error_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_error |-> o_rd_data_valid != '0);
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_wr_valid, i_rd_valid}));
`endif

endmodule
