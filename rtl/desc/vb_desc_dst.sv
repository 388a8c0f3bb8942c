module vb_desc_dst
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [NUM_QUEUES-1:0] i_restart,
    // entries leaving the table
    input  logic                        i_rel_valid,
    input  queue_t                      i_rel_queue,
    input  logic                        i_rel_two,
    input  job_t                        i_rel_job        [2],
    // write engine
    input  logic                        i_dst_req_valid,
    output logic                        o_dst_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // queue ids are wider than the build
    input  dst_req_t                    i_dst_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [NUM_QUEUES-1:0] o_dst_queue_ready,
    output logic                        o_dst_seg_valid,
    input  logic                        i_dst_seg_ready,
    output dst_seg_t                    o_dst_seg,
    // descriptor store
    output logic                        o_rd_req,
    output job_t                        o_rd_job,
    input  logic                        i_rd_gnt,
    input  desc_half_t                  i_rd_lo,
    input  desc_half_t                  i_rd_hi,

    // scatter-gather entries
    input  logic                       i_sgl_valid,
    input  queue_t                     i_sgl_queue,
    input  logic      [           1:0] i_sgl_lanes,
    input  sgl_pair_t                  i_sgl_pair,
    input  status_e                    i_sgl_status,
    output logic                       o_sgl_req_valid,
    input  logic                       i_sgl_req_ready,
    output sgl_req_t                   o_sgl_req,
    output logic      [NUM_QUEUES-1:0] o_sgl_busy,
    // job status
    output logic                       o_err_valid,
    output job_t                       o_err_job,
    output status_e                    o_err_status
);

  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned CURSOR_W = $bits(dst_cursor_t);
  localparam int unsigned PAIR_W = $bits(sgl_pair_t);
  localparam logic [OUT_LEN_W-1:0] LEN_MAX = '1;

  typedef enum logic [3:0] {
    DST_IDLE,
    DST_READ,
    DST_DATA,
    DST_LOAD,
    DST_LOAD_DATA,
    DST_SEG,
    DST_SEND,
    DST_ELEM_READ,
    DST_ELEM,
    DST_WRITE_BACK
  } dst_state_e;

  // queue state
  job_t                         job_r        [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] loaded_r;
  logic        [           1:0] buf_valid_r  [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] buf_pend_r;
  status_e                      buf_err_r    [NUM_QUEUES];

  // request in progress
  dst_state_e                   state_r;
  logic        [    QIDX_W-1:0] q_r;
  job_t                         req_job_r;
  out_ref_t                     req_slot_r;
  logic        [ OUT_LEN_W-1:0] rem_r;
  dst_cursor_t                  work_r;
  logic        [  CURSOR_W-1:0] cursor_rdata;
  logic        [    PAIR_W-1:0] pair_rdata;
  sgl_pair_t                    pair;
  dst_cursor_t                  load_cur;
  /* verilator lint_off UNUSEDSIGNAL */
  // fields for the other readers and reserved bits
  desc_t                        load_desc;
  desc_ctrl_t                   load_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  // segment
  logic        [          12:0] page_left;
  logic        [ OUT_LEN_W-1:0] lim_page;
  logic        [ OUT_LEN_W-1:0] lim_elem;
  logic        [ OUT_LEN_W-1:0] seg_len;
  logic                         need_elem;
  logic                         want_fetch;
  logic                         fetch_push;
  logic        [           1:0] fetch_lanes;
  logic                         fifo_ready;
  sgl_req_t                     fetch_req;
  logic                         seg_valid_r;
  dst_seg_t                     seg_r;
  logic        [           1:0] q_buf_valid;
  logic                         q_buf_pend;
  status_e                      q_buf_err;

  assign q_buf_valid = buf_valid_r[q_r];
  assign q_buf_pend  = buf_pend_r[q_r];
  assign q_buf_err   = buf_err_r[q_r];

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CURSOR_W)
  ) u_cursor_ram (
      .i_clk  (i_clk),
      .i_we   (state_r == DST_WRITE_BACK),
      .i_waddr(q_r),
      .i_wdata(work_r),
      .i_re   (state_r == DST_READ),
      .i_raddr(q_r),
      .o_rdata(cursor_rdata)
  );

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PAIR_W)
  ) u_element_ram (
      .i_clk  (i_clk),
      .i_we   (i_sgl_valid && (i_sgl_status == ST_OK)),
      .i_waddr(i_sgl_queue[QIDX_W-1:0]),
      .i_wdata(i_sgl_pair),
      .i_re   (state_r == DST_ELEM_READ),
      .i_raddr(q_r),
      .o_rdata(pair_rdata)
  );

  assign pair = sgl_pair_t'(pair_rdata);

  // job start from the descriptor
  assign load_desc = desc_from_halves(i_rd_lo, i_rd_hi);
  assign load_ctrl = load_desc.ctrl;

  always_comb begin
    load_cur = '0;
    load_cur.sgl = load_ctrl.dst_sgl;
    load_cur.addr = load_ctrl.dst_sgl ? '0 : load_desc.dst;
    load_cur.table_addr = load_desc.dst;
    load_cur.count_left = load_ctrl.dst_sgl ? load_desc.dst_count : '0;
    load_cur.total = DST_LEN_W'(load_desc.length);
    if ((load_ctrl.mode == MODE_GCM) && !load_ctrl.decrypt) begin
      load_cur.total = DST_LEN_W'(load_desc.length) + DST_LEN_W'(load_ctrl.tag_len);
    end
    load_cur.err = ST_OK;
  end

  // segment from the cursor: page, element and request
  assign page_left = 13'd4096 - {1'b0, work_r.addr[11:0]};
  assign lim_page = (page_left > 13'(LEN_MAX)) ? LEN_MAX : page_left[OUT_LEN_W-1:0];
  assign lim_elem = (!work_r.sgl || (work_r.elem_remain > 32'(LEN_MAX))) ? LEN_MAX
      : work_r.elem_remain[OUT_LEN_W-1:0];

  always_comb begin
    seg_len = rem_r;
    if (lim_page < seg_len) begin
      seg_len = lim_page;
    end
    if (lim_elem < seg_len) begin
      seg_len = lim_elem;
    end
  end

  assign need_elem = work_r.sgl && (work_r.elem_remain == '0);

  // The next table beat is read while the current element is in use, but only
  // when the stream goes on past it.
  assign want_fetch = (state_r == DST_SEG) && (work_r.err == ST_OK) && work_r.sgl
      && (q_buf_valid == '0) && !q_buf_pend && (work_r.count_left != '0)
      && (need_elem ? (q_buf_err == ST_OK) : (work_r.total > DST_LEN_W'(work_r.elem_remain)));
  assign fetch_push = want_fetch && fifo_ready;
  assign fetch_lanes = work_r.table_addr[4] ? 2'b10
      : ((work_r.count_left >= SGL_COUNT_W'(2)) ? 2'b11 : 2'b01);
  assign fetch_req.queue = queue_t'(q_r);
  assign fetch_req.addr = work_r.table_addr;
  assign fetch_req.lanes = fetch_lanes;

  vb_fifo #(
      .DEPTH(2),
      .WIDTH($bits(sgl_req_t))
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fetch_push),
      .o_ready(fifo_ready),
      .i_data (fetch_req),
      .o_valid(o_sgl_req_valid),
      .i_ready(i_sgl_req_ready),
      .o_data (o_sgl_req),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed, ready is enough
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // request sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DST_IDLE;
      seg_valid_r <= 1'b0;
    end else begin
      case (state_r)
        DST_IDLE: begin
          if (i_dst_req_valid) begin
            state_r <= DST_READ;
          end
        end
        DST_READ: begin
          state_r <= DST_DATA;
        end
        DST_DATA: begin
          state_r <= (loaded_r[q_r] && (job_r[q_r] == req_job_r)) ? DST_SEG : DST_LOAD;
        end
        DST_LOAD: begin
          if (i_rd_gnt) begin
            state_r <= DST_LOAD_DATA;
          end
        end
        DST_LOAD_DATA: begin
          state_r <= DST_SEG;
        end
        DST_SEG: begin
          if ((work_r.err != ST_OK) || !need_elem) begin
            state_r <= DST_SEND;
            seg_valid_r <= 1'b1;
          end else if (q_buf_valid != '0) begin
            state_r <= DST_ELEM_READ;
          end
        end
        DST_SEND: begin
          if (i_dst_seg_ready) begin
            seg_valid_r <= 1'b0;
            state_r <= seg_r.last ? DST_WRITE_BACK : DST_SEG;
          end
        end
        DST_ELEM_READ: begin
          state_r <= DST_ELEM;
        end
        DST_ELEM: begin
          state_r <= DST_SEG;
        end
        default: begin
          state_r <= DST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      DST_IDLE: begin
        q_r <= i_dst_req.queue[QIDX_W-1:0];
        req_job_r <= i_dst_req.job;
        req_slot_r <= i_dst_req.slot;
        rem_r <= i_dst_req.bytes;
      end
      DST_DATA: begin
        work_r <= dst_cursor_t'(cursor_rdata);
      end
      DST_LOAD_DATA: begin
        work_r <= load_cur;
      end
      DST_SEG: begin
        seg_r.slot <= req_slot_r;
        if (work_r.err != ST_OK) begin
          seg_r.addr <= '0;
          seg_r.len <= rem_r;
          seg_r.last <= 1'b1;
          seg_r.error <= 1'b1;
          seg_r.status <= work_r.err;
        end else begin
          seg_r.addr <= work_r.addr;
          seg_r.len <= seg_len;
          seg_r.last <= (seg_len == rem_r);
          seg_r.error <= 1'b0;
          seg_r.status <= ST_OK;
        end
        if (need_elem && (work_r.err == ST_OK) && (q_buf_valid == '0) && !q_buf_pend) begin
          if (q_buf_err != ST_OK) begin
            work_r.err <= q_buf_err;
          end else if (work_r.count_left == '0) begin
            work_r.err <= ST_BAD_DESCRIPTOR;
          end
        end
        if (fetch_push) begin
          work_r.table_addr <= work_r.table_addr
              + ((fetch_lanes == 2'b11) ? ADDR_W'(32) : ADDR_W'(16));
          work_r.count_left <= work_r.count_left
              - ((fetch_lanes == 2'b11) ? SGL_COUNT_W'(2) : SGL_COUNT_W'(1));
        end
      end
      DST_SEND: begin
        if (i_dst_seg_ready && !seg_r.error) begin
          work_r.addr <= work_r.addr + ADDR_W'(seg_r.len);
          work_r.elem_remain <= work_r.elem_remain - 32'(seg_r.len);
          work_r.total <= work_r.total - DST_LEN_W'(seg_r.len);
          rem_r <= rem_r - seg_r.len;
        end
      end
      DST_ELEM: begin
        work_r.addr <= q_buf_valid[0] ? pair.lower.addr : pair.upper.addr;
        work_r.elem_remain <= q_buf_valid[0] ? pair.lower.len : pair.upper.len;
      end
      default: begin
      end
    endcase
  end

  // Requests are taken one at a time, so only the queue in progress is held.
  assign o_dst_req_ready = (state_r == DST_IDLE) && i_rst_n;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_ready
    assign o_dst_queue_ready[q] = (state_r == DST_IDLE) || (q_r != QIDX_W'(q));
  end
  assign o_dst_seg_valid = seg_valid_r;
  assign o_dst_seg = seg_r;
  assign o_rd_req = (state_r == DST_LOAD) && !q_buf_pend;
  assign o_rd_job = req_job_r;
  assign o_err_valid = (state_r == DST_SEND) && i_dst_seg_ready && seg_r.error;
  assign o_err_job = req_job_r;
  assign o_err_status = seg_r.status;

  // queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r   <= '0;
      buf_pend_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        buf_valid_r[q] <= '0;
        buf_err_r[q]   <= ST_OK;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic here;
        here = (q_r == QIDX_W'(q));
        // A released job takes its cached cursor with it, its entry may be reused.
        // A load in the same cycle is for a younger job and wins.
        if (i_rel_valid && (i_rel_queue == queue_t'(q)) && ((i_rel_job[0] == job_r[q])
            || (i_rel_two && (i_rel_job[1] == job_r[q])))) begin
          loaded_r[q] <= 1'b0;
        end
        if ((state_r == DST_LOAD_DATA) && here) begin
          loaded_r[q] <= 1'b1;
          job_r[q] <= req_job_r;
          buf_valid_r[q] <= '0;
          buf_err_r[q] <= ST_OK;
        end
        if ((state_r == DST_ELEM) && here) begin
          buf_valid_r[q] <= q_buf_valid[0] ? {q_buf_valid[1], 1'b0} : 2'b00;
        end
        if (fetch_push && here) begin
          buf_pend_r[q] <= 1'b1;
        end
        if (i_sgl_valid && (i_sgl_queue == queue_t'(q))) begin
          buf_pend_r[q] <= 1'b0;
          if (i_sgl_status == ST_OK) begin
            buf_valid_r[q] <= i_sgl_lanes;
          end else begin
            buf_err_r[q] <= i_sgl_status;
          end
        end
        if (i_restart[q]) begin
          loaded_r[q] <= 1'b0;
          buf_valid_r[q] <= '0;
          buf_err_r[q] <= ST_OK;
        end
      end
    end
  end

  assign o_sgl_busy = buf_pend_r;

`ifndef SYNTHESIS
  a_segment_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_seg_valid && !o_dst_seg.error |-> 13'(o_dst_seg.addr[11:0]) + 13'(o_dst_seg.len)
      <= 13'(PAGE_BYTES));
  a_segment_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dst_seg_valid |-> o_dst_seg.len != '0);
  a_segment_element :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_seg_valid && !o_dst_seg.error && work_r.sgl |-> 32'(o_dst_seg.len)
      <= work_r.elem_remain);
  a_segment_in_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_seg_valid && !o_dst_seg.error |-> DST_LEN_W'(o_dst_seg.len) <= work_r.total);
  a_segment_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_seg_valid && !i_dst_seg_ready |=> o_dst_seg_valid && $stable(
      o_dst_seg
  ));
  a_request_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dst_req_valid && o_dst_req_ready |-> i_dst_req.bytes != '0
      && 32'(i_dst_req.queue) < NUM_QUEUES);
  a_request_queue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dst_req_valid && o_dst_req_ready |-> o_dst_queue_ready[i_dst_req.queue[QIDX_W-1:0]]);
  a_arrival_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sgl_valid |-> buf_pend_r[i_sgl_queue[QIDX_W-1:0]]);
`endif

endmodule
