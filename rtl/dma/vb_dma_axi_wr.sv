module vb_dma_axi_wr
  import vb_pkg::*;
  import vb_dma_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // data writes
    input  logic                         i_burst_valid,
    output logic                         o_burst_ready,
    input  write_burst_t                 i_burst,
    input  logic                         i_beat_valid,
    output logic                         o_beat_ready,
    input  write_beat_t                  i_beat,
    // control writes
    input  logic                         i_cw_req_valid,
    output logic                         o_cw_req_ready,
    input  ctrl_tag_t                    i_cw_req_tag,
    input  addr_t                        i_cw_req_addr,
    input  logic         [          3:0] i_cw_req_beats,
    input  logic                         i_cw_data_valid,
    output logic                         o_cw_data_ready,
    input  beat_t                        i_cw_data,
    input  strb_t                        i_cw_strb,
    input  logic                         i_cw_data_last,
    // write address and data channels
    output logic                         o_m_awvalid,
    input  logic                         i_m_awready,
    output logic         [ AXI_ID_W-1:0] o_m_awid,
    output addr_t                        o_m_awaddr,
    output logic         [AXI_LEN_W-1:0] o_m_awlen,
    output logic                         o_m_wvalid,
    input  logic                         i_m_wready,
    output beat_t                        o_m_wdata,
    output strb_t                        o_m_wstrb,
    output logic                         o_m_wlast,
    // last beat of a payload burst taken by the W skid
    output logic                         o_data_done_valid,
    output write_tag_t                   o_data_done_tag
);

  localparam int unsigned ORDER_DEPTH = 8;

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
  } aw_t;

  ctrl_burst_t                    ctrl_in;
  ctrl_burst_t                    ctrl;
  logic                           ctrl_valid;
  logic                           ctrl_pop;
  logic         [            1:0] aw_grant;
  logic                           aw_any;
  logic                           aw_ready;
  logic                           aw_open;
  logic                           aw_push;
  aw_t                            aw_in;
  aw_t                            aw_out;
  write_order_t                   order_in;
  write_order_t                   order;
  logic                           order_ready;
  logic                           order_valid;
  logic                           order_pop;
  logic         [WRITE_LEN_W-1:0] w_beat_r;
  logic                           w_ready;
  logic                           w_valid;
  write_beat_t                    w_in;
  write_beat_t                    w_out;
  logic                           w_push;
  logic                           unused_grant_index;
  logic         [            3:0] unused_order_count;

  // control address phases
  assign ctrl_in.tag   = i_cw_req_tag;
  assign ctrl_in.addr  = i_cw_req_addr;
  assign ctrl_in.beats = i_cw_req_beats;

  vb_skid #(
      .WIDTH($bits(ctrl_burst_t))
  ) u_ctrl_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cw_req_valid),
      .o_ready(o_cw_req_ready),
      .i_data (ctrl_in),
      .o_valid(ctrl_valid),
      .i_ready(ctrl_pop),
      .o_data (ctrl)
  );

  // Whole bursts are arbitrated. The order queue lets the W channel follow the
  // address order, since AXI4 does not interleave write data.
  assign aw_open = aw_ready && order_ready;

  vb_rr_arb #(
      .N(2)
  ) u_aw_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        ({i_burst_valid, ctrl_valid}),
      .i_advance    (aw_open),
      .o_grant      (aw_grant),
      .o_grant_index(unused_grant_index),
      .o_valid      (aw_any)
  );

  assign aw_push = aw_any && aw_open;
  assign ctrl_pop = aw_grant[0] && aw_open;
  assign o_burst_ready = aw_grant[1] && aw_open;

  always_comb begin
    if (aw_grant[0]) begin
      aw_in.id   = CTRL_ID_BASE | AXI_ID_W'(ctrl.tag);
      aw_in.addr = ctrl.addr;
      aw_in.len  = AXI_LEN_W'(ctrl.beats - 1'b1);
    end else begin
      aw_in.id   = AXI_ID_W'(i_burst.tag);
      aw_in.addr = {i_burst.line, BEAT_SHIFT'(0)};
      aw_in.len  = AXI_LEN_W'(i_burst.len);
    end
  end

  assign order_in.is_ctrl = aw_grant[0];
  assign order_in.tag = i_burst.tag;
  assign order_in.len = WRITE_LEN_W'(aw_in.len);

  vb_skid #(
      .WIDTH($bits(aw_t))
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_push),
      .o_ready(aw_ready),
      .i_data (aw_in),
      .o_valid(o_m_awvalid),
      .i_ready(i_m_awready),
      .o_data (aw_out)
  );

  assign o_m_awid   = aw_out.id;
  assign o_m_awaddr = aw_out.addr;
  assign o_m_awlen  = aw_out.len;

  vb_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH($bits(write_order_t))
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_push),
      .o_ready(order_ready),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order),
      .o_count(unused_order_count)
  );

  // data beats of the burst at the head of the order queue, WLAST by count
  assign o_cw_data_ready = order_valid && order.is_ctrl && w_ready;
  assign o_beat_ready = order_valid && !order.is_ctrl && w_ready;
  assign w_valid = order_valid && (order.is_ctrl ? i_cw_data_valid : i_beat_valid);
  assign w_push = w_valid && w_ready;
  assign order_pop = w_push && w_in.last;
  assign o_data_done_valid = order_pop && !order.is_ctrl;
  assign o_data_done_tag = order.tag;

  always_comb begin
    if (order.is_ctrl) begin
      w_in.data = i_cw_data;
      w_in.strb = i_cw_strb;
    end else begin
      w_in.data = i_beat.data;
      w_in.strb = i_beat.strb;
    end
    w_in.last = w_beat_r == order.len;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (w_push) begin
      w_beat_r <= w_in.last ? '0 : w_beat_r + 1'b1;
    end
  end

  vb_skid #(
      .WIDTH($bits(write_beat_t))
  ) u_w_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_push),
      .o_ready(w_ready),
      .i_data (w_in),
      .o_valid(o_m_wvalid),
      .i_ready(i_m_wready),
      .o_data (w_out)
  );

  assign o_m_wdata = w_out.data;
  assign o_m_wstrb = w_out.strb;
  assign o_m_wlast = w_out.last;

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_burst_valid, i_beat_valid, i_cw_req_valid, i_cw_data_valid}
  ));
  a_ctrl_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cw_req_valid |-> i_cw_req_beats >= 4'd1 && i_cw_req_beats <= 4'd8);
  a_ctrl_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cw_req_valid |-> 32'(i_cw_req_addr[11:BEAT_SHIFT]) + 32'(i_cw_req_beats) <=
      PAGE_BYTES / BEAT_BYTES);
  a_ctrl_last_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_push && order.is_ctrl |-> i_cw_data_last == w_in.last);
  a_data_last_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_push && !order.is_ctrl |-> i_beat.last == w_in.last);
`endif

endmodule
