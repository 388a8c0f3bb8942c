module vb_desc_dst_seg
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // request from the cursor stage
    input  logic                        i_s2_valid,
    input  logic                        i_s2_move,
    input  logic        [   QIDX_W-1:0] i_s2_queue,
    input  job_t                        i_s2_job,
    input  logic        [OUT_LEN_W-1:0] i_s2_bytes,
    input  out_ref_t                    i_s2_slot,
    input  dst_cursor_t                 i_s2_work,
    input  logic                        i_s2_sent,
    // element buffer state of the cursor stage's queue
    input  logic        [          1:0] i_s2_buf_valid,
    input  logic                        i_s2_buf_pend,
    input  logic                        i_s2_buf_stale,
    input  status_e                     i_s2_buf_err,
    // write engine hold of this stage's queue
    input  logic                        i_hold,
    // scatter-gather entries
    input  logic                        i_sgl_valid,
    input  queue_t                      i_sgl_queue,
    input  logic        [          1:0] i_sgl_lanes,
    input  sgl_pair_t                   i_sgl_pair,
    input  status_e                     i_sgl_status,
    // stage state and write back
    output logic                        o_valid,
    output logic        [   QIDX_W-1:0] o_queue,
    output logic                        o_done,
    output logic                        o_park,
    output logic                        o_park_hold,
    output logic                        o_sent,
    output dst_park_t                   o_park_rec,
    output dst_cursor_t                 o_work,
    output logic                        o_take,
    output logic        [          1:0] o_buf_left,
    output logic                        o_emit,
    output logic                        o_emit_last,
    output logic        [          1:0] o_buf_valid,
    output logic                        o_buf_pend,
    output logic                        o_buf_stale,
    output status_e                     o_buf_err,
    // table read
    output logic                        o_push,
    output sgl_req_t                    o_push_req,
    // segments
    output logic                        o_dst_seg_valid,
    input  logic                        i_dst_seg_ready,
    output dst_seg_t                    o_dst_seg,
    output logic                        o_err_valid,
    output job_t                        o_err_job,
    output status_e                     o_err_status
);

  localparam int unsigned PAIR_W = $bits(sgl_pair_t);
  localparam logic [OUT_LEN_W-1:0] LEN_MAX = '1;

  // stage registers
  logic                        s3_valid_r;
  logic                        s3_sent_r;
  logic        [   QIDX_W-1:0] s3_queue_r;
  job_t                        s3_job_r;
  logic        [OUT_LEN_W-1:0] s3_rem_r;
  logic        [OUT_LEN_W-1:0] s3_rem_nxt;
  out_ref_t                    s3_slot_r;
  dst_cursor_t                 s3_work_r;
  dst_cursor_t                 s3_work_nxt;
  logic                        s2_arrival;
  logic                        s3_arrival;
  logic        [          1:0] s3_buf_valid_r;
  logic                        s3_buf_pend_r;
  logic                        s3_buf_stale_r;
  status_e                     s3_buf_err_r;

  // segment
  logic                        need_elem;
  logic                        buf_empty;
  logic                        dry;
  status_e                     stream_err;
  logic                        take;
  sgl_elem_t                   lane;
  addr_t                       cur_addr;
  logic        [         31:0] cur_elem;
  logic        [         12:0] page_left;
  logic        [OUT_LEN_W-1:0] lim_page;
  logic        [OUT_LEN_W-1:0] lim_elem;
  logic        [OUT_LEN_W-1:0] seg_len;
  logic                        seg_fits;
  logic                        seg_some;
  logic                        out_free;
  logic                        s3_step;
  logic                        s3_park;
  logic                        park_element;
  logic                        park_hold;
  logic                        emit_err;
  logic                        emit_data;
  logic                        emit;
  logic                        seg_last;
  logic                        s3_done;
  logic                        prefetch;
  logic                        push;
  logic        [          1:0] push_lanes;

  // element buffer read
  logic        [   QIDX_W-1:0] elem_queue;
  logic                        pair_ok_r;
  logic                        elem_bypass_r;
  sgl_pair_t                   elem_bypass_pair_r;
  logic        [   PAIR_W-1:0] pair_rdata;
  sgl_pair_t                   pair;

  // segment output
  logic                        seg_valid_r;
  dst_seg_t                    seg_r;
  job_t                        seg_job_r;

  // The element buffer is read at this stage's queue, or at the cursor
  // stage's while this one is empty. An element arriving in the read cycle is
  // taken from the bus.
  assign elem_queue = s3_valid_r ? s3_queue_r : i_s2_queue;

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PAIR_W)
  ) u_element_ram (
      .i_clk  (i_clk),
      .i_we   (i_sgl_valid && (i_sgl_status == ST_OK)),
      .i_waddr(i_sgl_queue[QIDX_W-1:0]),
      .i_wdata(i_sgl_pair),
      .i_re   (s3_valid_r || i_s2_valid),
      .i_raddr(elem_queue),
      .o_rdata(pair_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_ok_r     <= 1'b0;
      elem_bypass_r <= 1'b0;
    end else begin
      pair_ok_r <= (s3_valid_r || i_s2_valid)
          && (i_s2_move ? (i_s2_queue == elem_queue) : (s3_queue_r == elem_queue));
      elem_bypass_r <= i_sgl_valid && (i_sgl_status == ST_OK)
          && (i_sgl_queue[QIDX_W-1:0] == elem_queue);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sgl_valid) begin
      elem_bypass_pair_r <= i_sgl_pair;
    end
  end

  assign pair = elem_bypass_r ? elem_bypass_pair_r : sgl_pair_t'(pair_rdata);

  // The stage keeps its own copy of its queue's buffer state, which keeps the
  // queue multiplexers out of the segment path. It is loaded from the cursor
  // stage's queue and follows the same events as the per-queue state.
  assign s2_arrival = i_sgl_valid && (i_sgl_queue == queue_t'(i_s2_queue));
  assign s3_arrival = i_sgl_valid && (i_sgl_queue == queue_t'(s3_queue_r));

  always_ff @(posedge i_clk) begin
    if (i_s2_move) begin
      s3_buf_valid_r <= i_s2_buf_valid;
      s3_buf_pend_r  <= i_s2_buf_pend && !s2_arrival;
      s3_buf_stale_r <= i_s2_buf_stale && !s2_arrival;
      s3_buf_err_r   <= i_s2_buf_err;
      if (s2_arrival && !i_s2_buf_stale) begin
        if (i_sgl_status == ST_OK) begin
          s3_buf_valid_r <= i_sgl_lanes;
        end else begin
          s3_buf_err_r <= i_sgl_status;
        end
      end
    end else begin
      if (s3_step && take) begin
        s3_buf_valid_r <= o_buf_left;
      end
      if (push) begin
        s3_buf_pend_r <= 1'b1;
      end
      if (s3_arrival) begin
        s3_buf_pend_r  <= 1'b0;
        s3_buf_stale_r <= 1'b0;
        if (!s3_buf_stale_r) begin
          if (i_sgl_status == ST_OK) begin
            s3_buf_valid_r <= i_sgl_lanes;
          end else begin
            s3_buf_err_r <= i_sgl_status;
          end
        end
      end
    end
  end

  assign need_elem = s3_work_r.sgl && (s3_work_r.elem_remain == '0);
  assign buf_empty = (s3_buf_valid_r == '0);
  assign dry = need_elem && buf_empty && !s3_buf_pend_r;

  always_comb begin
    stream_err = s3_work_r.err;
    if ((stream_err == ST_OK) && dry) begin
      if (s3_buf_err_r != ST_OK) begin
        stream_err = s3_buf_err_r;
      end else if (s3_work_r.count_left == '0) begin
        stream_err = ST_BAD_DESCRIPTOR;
      end
    end
  end

  // An element taken in this cycle feeds the segment of this cycle.
  assign take = need_elem && !buf_empty && pair_ok_r;
  assign lane = s3_buf_valid_r[0] ? pair.lower : pair.upper;
  assign cur_addr = take ? lane.addr : s3_work_r.addr;
  assign cur_elem = take ? lane.len : s3_work_r.elem_remain;
  assign o_buf_left = s3_buf_valid_r[0] ? {s3_buf_valid_r[1], 1'b0} : 2'b00;

  assign page_left = 13'd4096 - {1'b0, cur_addr[11:0]};
  assign lim_page = (page_left > 13'(LEN_MAX)) ? LEN_MAX : page_left[OUT_LEN_W-1:0];
  assign lim_elem = (!s3_work_r.sgl || (cur_elem > 32'(LEN_MAX))) ? LEN_MAX
      : cur_elem[OUT_LEN_W-1:0];

  always_comb begin
    seg_len = s3_rem_r;
    if (lim_page < seg_len) begin
      seg_len = lim_page;
    end
    if (lim_elem < seg_len) begin
      seg_len = lim_elem;
    end
  end

  // The request's bytes fit the page and the element, and the segment has a
  // byte, compared without the minimum above, which keeps the length out of
  // the stage handshakes.
  assign seg_fits = ({4'd0, s3_rem_r} <= page_left) && (!s3_work_r.sgl || (32'(s3_rem_r) <= cur_elem));
  assign seg_some = (s3_rem_r != '0) && (!s3_work_r.sgl || (cur_elem != '0));

  // step, park or finish
  assign out_free = !seg_valid_r || i_dst_seg_ready;
  assign s3_step = s3_valid_r && out_free;
  // A request parks only once its segments so far have left, so a park never
  // overtakes the first segment it follows on the way to the write engine.
  // While the write engine holds its queue, a request with no error to send
  // and no element to wait for parks instead of sending a segment with bytes.
  assign park_element = s3_valid_r && out_free && (stream_err == ST_OK) && need_elem && buf_empty;
  assign park_hold = s3_valid_r && out_free && (stream_err == ST_OK) && !(need_elem && buf_empty) &&
      i_hold;
  assign s3_park = park_element || park_hold;
  assign emit_err = s3_step && (stream_err != ST_OK);
  assign emit_data = s3_step && (stream_err == ST_OK) && (!need_elem || take) && seg_some &&
      !i_hold;
  assign emit = emit_err || emit_data;
  assign seg_last = emit_err || seg_fits;
  assign s3_done = s3_park || (emit && seg_last);

  // The next table beat is read while the current element is in use, but only
  // when the stream goes on past it. A failed read stops further reads.
  assign prefetch = s3_valid_r && (stream_err == ST_OK) && s3_work_r.sgl && !need_elem
      && buf_empty && !s3_buf_pend_r && (s3_buf_err_r == ST_OK) && (s3_work_r.count_left != '0)
      && (s3_work_r.total > DST_LEN_W'(s3_work_r.elem_remain));
  assign push = prefetch || (park_element && !s3_buf_pend_r);
  assign push_lanes = s3_work_r.table_addr[4] ? 2'b10
      : ((s3_work_r.count_left >= SGL_COUNT_W'(2)) ? 2'b11 : 2'b01);
  assign o_push_req.queue = queue_t'(s3_queue_r);
  assign o_push_req.addr = s3_work_r.table_addr;
  assign o_push_req.lanes = push_lanes;

  always_comb begin
    s3_work_nxt = s3_work_r;
    s3_rem_nxt  = s3_rem_r;
    if (s3_step && take) begin
      s3_work_nxt.addr = lane.addr;
      s3_work_nxt.elem_remain = lane.len;
    end
    if (emit_data) begin
      s3_work_nxt.addr = cur_addr + ADDR_W'(seg_len);
      s3_work_nxt.elem_remain = cur_elem - 32'(seg_len);
      s3_work_nxt.total = s3_work_r.total - DST_LEN_W'(seg_len);
      s3_rem_nxt = s3_rem_r - seg_len;
    end
    if (emit_err) begin
      s3_work_nxt.err = stream_err;
    end
    if (push) begin
      s3_work_nxt.table_addr = s3_work_r.table_addr
          + ((push_lanes == 2'b11) ? ADDR_W'(32) : ADDR_W'(16));
      s3_work_nxt.count_left = s3_work_r.count_left
          - ((push_lanes == 2'b11) ? SGL_COUNT_W'(2) : SGL_COUNT_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (i_s2_move) begin
      s3_valid_r <= 1'b1;
    end else if (s3_done) begin
      s3_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s2_move) begin
      s3_sent_r <= i_s2_sent;
    end else if (emit_data) begin
      s3_sent_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s2_move) begin
      s3_queue_r <= i_s2_queue;
      s3_job_r   <= i_s2_job;
      s3_rem_r   <= i_s2_bytes;
      s3_slot_r  <= i_s2_slot;
      s3_work_r  <= i_s2_work;
    end else begin
      s3_rem_r  <= s3_rem_nxt;
      s3_work_r <= s3_work_nxt;
    end
  end

  assign o_valid = s3_valid_r;
  assign o_queue = s3_queue_r;
  assign o_done = s3_done;
  assign o_park = s3_park;
  assign o_park_hold = park_hold;
  assign o_sent = s3_sent_r;
  assign o_park_rec.slot = s3_slot_r;
  assign o_park_rec.job = s3_job_r;
  assign o_park_rec.bytes = s3_rem_r;
  assign o_work = s3_work_nxt;
  assign o_take = s3_step && take;
  assign o_emit = emit;
  assign o_emit_last = emit && seg_last;
  assign o_buf_valid = s3_buf_valid_r;
  assign o_buf_pend = s3_buf_pend_r;
  assign o_buf_stale = s3_buf_stale_r;
  assign o_buf_err = s3_buf_err_r;
  assign o_push = push;

  // segment output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_valid_r <= 1'b0;
    end else if (out_free) begin
      seg_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      seg_r.slot   <= s3_slot_r;
      seg_r.addr   <= emit_err ? '0 : cur_addr;
      seg_r.len    <= emit_err ? s3_rem_r : seg_len;
      seg_r.last   <= seg_last;
      seg_r.error  <= emit_err;
      seg_r.status <= stream_err;
      seg_job_r    <= s3_job_r;
    end
  end

  assign o_dst_seg_valid = seg_valid_r;
  assign o_dst_seg = seg_r;
  assign o_err_valid = seg_valid_r && i_dst_seg_ready && seg_r.error;
  assign o_err_job = seg_job_r;
  assign o_err_status = seg_r.status;

`ifndef SYNTHESIS
  a_segment_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_seg_valid && !o_dst_seg.error |-> 13'(o_dst_seg.addr[11:0]) + 13'(o_dst_seg.len)
      <= 13'(PAGE_BYTES));
  a_segment_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dst_seg_valid |-> o_dst_seg.len != '0);
  a_segment_element :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_data && s3_work_r.sgl |-> 32'(seg_len) <= cur_elem);
  a_segment_in_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_data |-> DST_LEN_W'(seg_len) <= s3_work_r.total);
  a_segment_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_seg_valid && !i_dst_seg_ready |=> o_dst_seg_valid && $stable(
      o_dst_seg
  ));
  a_segment_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> (seg_fits == (seg_len == s3_rem_r)) && (seg_some == (seg_len != '0)));
  a_park_after_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_park |-> !seg_valid_r || i_dst_seg_ready);
  a_rem_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> s3_rem_r != '0);
  a_fetch_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !s3_buf_pend_r);
  a_hold_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_data |-> !i_hold);
  a_hold_park_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_hold |-> !park_element);
  a_move_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_move |-> !s3_valid_r || s3_done);
`endif

endmodule
