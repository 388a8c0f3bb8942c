module vb_desc_dst_read
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // table read of one queue, from the segment stage
    input  logic                      i_push,
    input  logic     [    QIDX_W-1:0] i_push_queue,
    input  sgl_req_t                  i_push_req,
    // control reads
    output logic                      o_sgl_req_valid,
    input  logic                      i_sgl_req_ready,
    output sgl_req_t                  o_sgl_req,
    // reads not yet issued
    output logic     [NUM_QUEUES-1:0] o_want
);

  localparam int unsigned FETCH_W = $bits(sgl_req_t);
  localparam int unsigned FETCH_DEPTH = 2;
  localparam int unsigned FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);

  logic [   NUM_QUEUES-1:0] want_r;
  logic [   NUM_QUEUES-1:0] pick_grant;
  logic                     pick_valid;
  logic [       QIDX_W-1:0] pick_queue;
  logic                     pick;
  logic                     read_r;
  logic [      FETCH_W-1:0] rdata;
  logic [FETCH_COUNT_W-1:0] count;

  // one pending read per queue, issued round robin
  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(FETCH_W)
  ) u_fetch_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(i_push_queue),
      .i_wdata(i_push_req),
      .i_re   (pick),
      .i_raddr(pick_queue),
      .o_rdata(rdata)
  );

  vb_rr_arb #(
      .N(NUM_QUEUES)
  ) u_fetch_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (want_r),
      .i_advance    (pick),
      .o_grant      (pick_grant),
      .o_grant_index(pick_queue),
      .o_valid      (pick_valid)
  );

  assign pick = pick_valid && ((32'(count) + 32'(read_r)) < FETCH_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
      want_r <= '0;
    end else begin
      read_r <= pick;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (i_push && (i_push_queue == QIDX_W'(q))) begin
          want_r[q] <= 1'b1;
        end
        if (pick && (pick_queue == QIDX_W'(q))) begin
          want_r[q] <= 1'b0;
        end
      end
    end
  end

  vb_fifo #(
      .DEPTH(FETCH_DEPTH),
      .WIDTH(FETCH_W)
  ) u_fetch_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_r),
      /* verilator lint_off PINCONNECTEMPTY */
      // room is checked at the pick
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (rdata),
      .o_valid(o_sgl_req_valid),
      .i_ready(i_sgl_req_ready),
      .o_data (o_sgl_req),
      .o_count(count)
  );

  assign o_want = want_r;

`ifndef SYNTHESIS
  a_fetch_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> pick_grant[pick_queue]);
  a_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> 32'(count) < FETCH_DEPTH);
  a_push_not_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !want_r[i_push_queue]);
`endif

endmodule
