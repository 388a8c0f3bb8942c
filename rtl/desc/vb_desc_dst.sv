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
    output logic      [NUM_QUEUES-1:0] o_parked,
    // job status
    output logic                       o_err_valid,
    output job_t                       o_err_job,
    output status_e                    o_err_status
);

  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned CURSOR_W = $bits(dst_cursor_t);
  localparam int unsigned PAIR_W = $bits(sgl_pair_t);
  localparam int unsigned PARK_W = $bits(dst_park_t);
  localparam int unsigned FETCH_W = $bits(sgl_req_t);
  localparam int unsigned FETCH_DEPTH = 2;
  localparam int unsigned FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam logic [OUT_LEN_W-1:0] LEN_MAX = '1;

  // queue state
  job_t                            job_r              [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0] loaded_r;
  logic        [              1:0] buf_valid_r        [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0] buf_pend_r;
  logic        [   NUM_QUEUES-1:0] buf_stale_r;
  status_e                         buf_err_r          [NUM_QUEUES];
  logic        [   NUM_QUEUES-1:0] busy_r;
  logic        [   NUM_QUEUES-1:0] parked_r;
  logic        [   NUM_QUEUES-1:0] fetch_want_r;

  // accept
  logic        [   NUM_QUEUES-1:0] resume_ready;
  logic                            resume_valid;
  logic        [       QIDX_W-1:0] resume_queue;
  logic                            accept_open;
  logic                            port_accept;
  logic                            new_valid;
  logic                            new_ready;
  dst_req_t                        new_req;
  logic                            accept_new;
  logic                            accept_resume;
  logic        [       QIDX_W-1:0] accept_queue;
  logic                            read_hold;
  logic        [       QIDX_W-1:0] read_queue;
  logic        [     CURSOR_W-1:0] cursor_rdata;
  logic        [       PARK_W-1:0] park_rdata;
  dst_park_t                       park_rec;
  dst_park_t                       park_wdata;

  // stage 1, cursor and park record read
  logic                            s1_valid_r;
  logic                            s1_resume_r;
  logic        [       QIDX_W-1:0] s1_queue_r;
  job_t                            s1_job_r;
  logic        [    OUT_LEN_W-1:0] s1_bytes_r;
  out_ref_t                        s1_slot_r;
  logic                            s1_move;
  job_t                            s1_job;
  logic        [    OUT_LEN_W-1:0] s1_bytes;
  out_ref_t                        s1_slot;

  // stage 2, cursor or descriptor load
  logic                            s2_valid_r;
  logic                            s2_load_r;
  logic                            s2_data_r;
  logic        [       QIDX_W-1:0] s2_queue_r;
  job_t                            s2_job_r;
  logic        [    OUT_LEN_W-1:0] s2_bytes_r;
  out_ref_t                        s2_slot_r;
  dst_cursor_t                     s2_work_r;
  logic                            s2_move;
  dst_cursor_t                     load_cur;
  /* verilator lint_off UNUSEDSIGNAL */
  // fields for the other readers and reserved bits
  desc_t                           load_desc;
  desc_ctrl_t                      load_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 3, segments
  logic                            s3_valid_r;
  logic        [       QIDX_W-1:0] s3_queue_r;
  job_t                            s3_job_r;
  logic        [    OUT_LEN_W-1:0] s3_rem_r;
  logic        [    OUT_LEN_W-1:0] s3_rem_nxt;
  out_ref_t                        s3_slot_r;
  dst_cursor_t                     s3_work_r;
  dst_cursor_t                     s3_work_nxt;
  logic        [              1:0] s2_buf_valid;
  logic                            s2_buf_pend;
  logic                            s2_buf_stale;
  status_e                         s2_buf_err;
  logic                            s2_arrival;
  logic                            s3_arrival;
  logic        [              1:0] s3_buf_valid_r;
  logic                            s3_buf_pend_r;
  logic                            s3_buf_stale_r;
  status_e                         s3_buf_err_r;
  logic                            need_elem;
  logic                            buf_empty;
  logic                            dry;
  status_e                         stream_err;
  logic                            take;
  sgl_elem_t                       lane;
  addr_t                           cur_addr;
  logic        [             31:0] cur_elem;
  logic        [             12:0] page_left;
  logic        [    OUT_LEN_W-1:0] lim_page;
  logic        [    OUT_LEN_W-1:0] lim_elem;
  logic        [    OUT_LEN_W-1:0] seg_len;
  logic                            out_free;
  logic                            s3_step;
  logic                            s3_park;
  logic                            emit_err;
  logic                            emit_data;
  logic                            emit;
  logic                            seg_last;
  logic                            s3_done;
  logic                            prefetch;
  logic                            push;
  logic        [              1:0] push_lanes;
  sgl_req_t                        push_req;

  // element buffer read
  logic        [       QIDX_W-1:0] elem_queue;
  logic                            pair_ok_r;
  logic                            elem_bypass_r;
  sgl_pair_t                       elem_bypass_pair_r;
  logic        [       PAIR_W-1:0] pair_rdata;
  sgl_pair_t                       pair;

  // segment output
  logic                            seg_valid_r;
  dst_seg_t                        seg_r;
  job_t                            seg_job_r;

  // scatter-gather reads
  logic        [   NUM_QUEUES-1:0] fetch_grant;
  logic                            fetch_pick_valid;
  logic        [       QIDX_W-1:0] fetch_pick_queue;
  logic                            fetch_pick;
  logic                            fetch_read_r;
  logic        [      FETCH_W-1:0] fetch_rdata;
  logic        [FETCH_COUNT_W-1:0] fetch_count;

  // accept, parked requests first
  assign resume_ready = parked_r & ~buf_pend_r;

  vb_rr_arb #(
      .N(NUM_QUEUES)
  ) u_resume_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (resume_ready),
      .i_advance    (accept_resume),
      /* verilator lint_off PINCONNECTEMPTY */
      // the index is enough
      .o_grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_grant_index(resume_queue),
      .o_valid      (resume_valid)
  );

  assign s1_move = s1_valid_r && (!s2_valid_r || s2_move);
  assign accept_open = !s1_valid_r || s1_move;
  assign accept_resume = accept_open && resume_valid;
  // A skid buffer on the request port keeps the stage handshakes out of the
  // write engine's ready path.
  vb_skid #(
      .WIDTH($bits(dst_req_t))
  ) u_req_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_dst_req_valid),
      .o_ready(o_dst_req_ready),
      .i_data (i_dst_req),
      .o_valid(new_valid),
      .i_ready(new_ready),
      .o_data (new_req)
  );

  assign port_accept = i_dst_req_valid && o_dst_req_ready;
  assign new_ready = accept_open && !resume_valid;
  assign accept_new = new_valid && new_ready;
  assign accept_queue = resume_valid ? resume_queue : new_req.queue[QIDX_W-1:0];

  // The cursor and park record are read again in every cycle stage 1 is held,
  // so their read data always belongs to the request in stage 1.
  assign read_hold = s1_valid_r && !s1_move;
  assign read_queue = read_hold ? s1_queue_r : accept_queue;

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CURSOR_W)
  ) u_cursor_ram (
      .i_clk  (i_clk),
      .i_we   (s3_done),
      .i_waddr(s3_queue_r),
      .i_wdata(s3_work_nxt),
      .i_re   (read_hold || accept_resume || accept_new),
      .i_raddr(read_queue),
      .o_rdata(cursor_rdata)
  );

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PARK_W)
  ) u_park_ram (
      .i_clk  (i_clk),
      .i_we   (s3_park),
      .i_waddr(s3_queue_r),
      .i_wdata(park_wdata),
      .i_re   (read_hold || accept_resume || accept_new),
      .i_raddr(read_queue),
      .o_rdata(park_rdata)
  );

  assign park_rec = dst_park_t'(park_rdata);
  assign park_wdata.slot = s3_slot_r;
  assign park_wdata.job = s3_job_r;
  assign park_wdata.bytes = s3_rem_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (accept_open) begin
      s1_valid_r <= accept_resume || accept_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_open) begin
      s1_resume_r <= resume_valid;
      s1_queue_r  <= accept_queue;
      s1_job_r    <= new_req.job;
      s1_bytes_r  <= new_req.bytes;
      s1_slot_r   <= new_req.slot;
    end
  end

  assign s1_job   = s1_resume_r ? park_rec.job : s1_job_r;
  assign s1_bytes = s1_resume_r ? park_rec.bytes : s1_bytes_r;
  assign s1_slot  = s1_resume_r ? park_rec.slot : s1_slot_r;

  // stage 2
  assign s2_move  = s2_valid_r && !s2_load_r && !s2_data_r && (!s3_valid_r || s3_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_load_r  <= 1'b0;
      s2_data_r  <= 1'b0;
    end else if (s1_move) begin
      s2_valid_r <= 1'b1;
      s2_load_r  <= !(loaded_r[s1_queue_r] && (job_r[s1_queue_r] == s1_job));
      s2_data_r  <= 1'b0;
    end else begin
      if (s2_move) begin
        s2_valid_r <= 1'b0;
      end
      if (s2_load_r && i_rd_gnt) begin
        s2_load_r <= 1'b0;
        s2_data_r <= 1'b1;
      end
      if (s2_data_r) begin
        s2_data_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_move) begin
      s2_queue_r <= s1_queue_r;
      s2_job_r   <= s1_job;
      s2_bytes_r <= s1_bytes;
      s2_slot_r  <= s1_slot;
      s2_work_r  <= dst_cursor_t'(cursor_rdata);
    end else if (s2_data_r) begin
      s2_work_r <= load_cur;
    end
  end

  assign o_rd_req  = s2_valid_r && s2_load_r;
  assign o_rd_job  = s2_job_r;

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

  // The element buffer is read at stage 3's queue, or at stage 2's while
  // stage 3 is empty. An element arriving in the read cycle is taken from the
  // bus.
  assign elem_queue = s3_valid_r ? s3_queue_r : s2_queue_r;

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PAIR_W)
  ) u_element_ram (
      .i_clk  (i_clk),
      .i_we   (i_sgl_valid && (i_sgl_status == ST_OK)),
      .i_waddr(i_sgl_queue[QIDX_W-1:0]),
      .i_wdata(i_sgl_pair),
      .i_re   (s3_valid_r || s2_valid_r),
      .i_raddr(elem_queue),
      .o_rdata(pair_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_ok_r     <= 1'b0;
      elem_bypass_r <= 1'b0;
    end else begin
      pair_ok_r <= (s3_valid_r || s2_valid_r)
          && (s2_move ? (s2_queue_r == elem_queue) : (s3_queue_r == elem_queue));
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

  // Stage 3 keeps its own copy of its queue's buffer state, which keeps the
  // queue multiplexers out of the segment path. It is loaded from stage 2's
  // queue and follows the same events as the per-queue state.
  assign s2_buf_valid = buf_valid_r[s2_queue_r];
  assign s2_buf_pend = buf_pend_r[s2_queue_r];
  assign s2_buf_stale = buf_stale_r[s2_queue_r];
  assign s2_buf_err = buf_err_r[s2_queue_r];
  assign s2_arrival = i_sgl_valid && (i_sgl_queue == queue_t'(s2_queue_r));
  assign s3_arrival = i_sgl_valid && (i_sgl_queue == queue_t'(s3_queue_r));

  always_ff @(posedge i_clk) begin
    if (s2_move) begin
      s3_buf_valid_r <= s2_buf_valid;
      s3_buf_pend_r  <= s2_buf_pend && !s2_arrival;
      s3_buf_stale_r <= s2_buf_stale && !s2_arrival;
      s3_buf_err_r   <= s2_buf_err;
      if (s2_arrival && !s2_buf_stale) begin
        if (i_sgl_status == ST_OK) begin
          s3_buf_valid_r <= i_sgl_lanes;
        end else begin
          s3_buf_err_r <= i_sgl_status;
        end
      end
    end else begin
      if (s3_step && take) begin
        s3_buf_valid_r <= s3_buf_valid_r[0] ? {s3_buf_valid_r[1], 1'b0} : 2'b00;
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

  // step, park or finish
  assign out_free = !seg_valid_r || i_dst_seg_ready;
  assign s3_step = s3_valid_r && out_free;
  assign s3_park = s3_valid_r && (stream_err == ST_OK) && need_elem && buf_empty;
  assign emit_err = s3_step && (stream_err != ST_OK);
  assign emit_data = s3_step && (stream_err == ST_OK) && (!need_elem || take) && (seg_len != '0);
  assign emit = emit_err || emit_data;
  assign seg_last = emit_err || (seg_len == s3_rem_r);
  assign s3_done = s3_park || (emit && seg_last);

  // The next table beat is read while the current element is in use, but only
  // when the stream goes on past it. A failed read stops further reads.
  assign prefetch = s3_valid_r && (stream_err == ST_OK) && s3_work_r.sgl && !need_elem
      && buf_empty && !s3_buf_pend_r && (s3_buf_err_r == ST_OK) && (s3_work_r.count_left != '0)
      && (s3_work_r.total > DST_LEN_W'(s3_work_r.elem_remain));
  assign push = prefetch || (s3_park && !s3_buf_pend_r);
  assign push_lanes = s3_work_r.table_addr[4] ? 2'b10
      : ((s3_work_r.count_left >= SGL_COUNT_W'(2)) ? 2'b11 : 2'b01);
  assign push_req.queue = queue_t'(s3_queue_r);
  assign push_req.addr = s3_work_r.table_addr;
  assign push_req.lanes = push_lanes;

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
    end else if (s2_move) begin
      s3_valid_r <= 1'b1;
    end else if (s3_done) begin
      s3_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_move) begin
      s3_queue_r <= s2_queue_r;
      s3_job_r   <= s2_job_r;
      s3_rem_r   <= s2_bytes_r;
      s3_slot_r  <= s2_slot_r;
      s3_work_r  <= s2_work_r;
    end else begin
      s3_rem_r  <= s3_rem_nxt;
      s3_work_r <= s3_work_nxt;
    end
  end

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

  // scatter-gather reads, one pending per queue, issued round robin
  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(FETCH_W)
  ) u_fetch_ram (
      .i_clk  (i_clk),
      .i_we   (push),
      .i_waddr(s3_queue_r),
      .i_wdata(push_req),
      .i_re   (fetch_pick),
      .i_raddr(fetch_pick_queue),
      .o_rdata(fetch_rdata)
  );

  vb_rr_arb #(
      .N(NUM_QUEUES)
  ) u_fetch_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (fetch_want_r),
      .i_advance    (fetch_pick),
      .o_grant      (fetch_grant),
      .o_grant_index(fetch_pick_queue),
      .o_valid      (fetch_pick_valid)
  );

  assign fetch_pick = fetch_pick_valid && ((32'(fetch_count) + 32'(fetch_read_r)) < FETCH_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_read_r <= 1'b0;
    end else begin
      fetch_read_r <= fetch_pick;
    end
  end

  vb_fifo #(
      .DEPTH(FETCH_DEPTH),
      .WIDTH(FETCH_W)
  ) u_fetch_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fetch_read_r),
      /* verilator lint_off PINCONNECTEMPTY */
      // room is checked at the pick
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (fetch_rdata),
      .o_valid(o_sgl_req_valid),
      .i_ready(i_sgl_req_ready),
      .o_data (o_sgl_req),
      .o_count(fetch_count)
  );

  // queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r     <= '0;
      buf_pend_r   <= '0;
      buf_stale_r  <= '0;
      busy_r       <= '0;
      parked_r     <= '0;
      fetch_want_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        buf_valid_r[q] <= '0;
        buf_err_r[q]   <= ST_OK;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic at_s2;
        logic at_s3;
        logic arrival;
        at_s2   = (s2_queue_r == QIDX_W'(q));
        at_s3   = (s3_queue_r == QIDX_W'(q));
        arrival = i_sgl_valid && (i_sgl_queue == queue_t'(q));

        // requests
        if (port_accept && (i_dst_req.queue == queue_t'(q))) begin
          busy_r[q] <= 1'b1;
        end
        if (emit && seg_last && at_s3) begin
          busy_r[q] <= 1'b0;
        end
        if (s3_park && at_s3) begin
          parked_r[q] <= 1'b1;
        end
        if (accept_resume && (resume_queue == QIDX_W'(q))) begin
          parked_r[q] <= 1'b0;
        end

        // A released job takes its cached cursor with it, its entry may be reused.
        // A load in the same cycle is for a younger job and wins.
        if (i_rel_valid && (i_rel_queue == queue_t'(q)) && ((i_rel_job[0] == job_r[q])
            || (i_rel_two && (i_rel_job[1] == job_r[q])))) begin
          loaded_r[q] <= 1'b0;
        end

        // element buffer
        if (s3_step && take && at_s3) begin
          buf_valid_r[q] <= s3_buf_valid_r[0] ? {s3_buf_valid_r[1], 1'b0} : 2'b00;
        end
        if (push && at_s3) begin
          buf_pend_r[q]   <= 1'b1;
          fetch_want_r[q] <= 1'b1;
        end
        if (fetch_pick && (fetch_pick_queue == QIDX_W'(q))) begin
          fetch_want_r[q] <= 1'b0;
        end
        if (arrival) begin
          buf_pend_r[q]  <= 1'b0;
          buf_stale_r[q] <= 1'b0;
          if (!buf_stale_r[q]) begin
            if (i_sgl_status == ST_OK) begin
              buf_valid_r[q] <= i_sgl_lanes;
            end else begin
              buf_err_r[q] <= i_sgl_status;
            end
          end
        end

        // A read still pending for the previous job of the queue is dropped
        // when it arrives, so the new job never waits for it here.
        if (s2_data_r && at_s2) begin
          loaded_r[q] <= 1'b1;
          job_r[q] <= s2_job_r;
          buf_valid_r[q] <= '0;
          buf_err_r[q] <= ST_OK;
          buf_stale_r[q] <= buf_pend_r[q] && !arrival;
        end
        if (i_restart[q]) begin
          loaded_r[q] <= 1'b0;
          buf_valid_r[q] <= '0;
          buf_err_r[q] <= ST_OK;
        end
      end
    end
  end

  assign o_dst_queue_ready = ~busy_r;
  assign o_sgl_busy = buf_pend_r;
  assign o_parked = parked_r;

`ifndef SYNTHESIS
  // bytes left of each queue's request, counted at the write engine
  logic     [    QIDX_W-1:0] seg_queue_r;
  logic     [NUM_QUEUES-1:0] check_open_r;
  logic     [ OUT_LEN_W-1:0] check_left_r [NUM_QUEUES];
  out_ref_t                  check_slot_r [NUM_QUEUES];

  always_ff @(posedge i_clk) begin
    if (emit) begin
      seg_queue_r <= s3_queue_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_open_r <= '0;
    end else begin
      if (o_dst_seg_valid && i_dst_seg_ready) begin
        check_left_r[seg_queue_r] <= check_left_r[seg_queue_r] - o_dst_seg.len;
        if (o_dst_seg.last) begin
          check_open_r[seg_queue_r] <= 1'b0;
        end
      end
      if (port_accept) begin
        check_open_r[i_dst_req.queue[QIDX_W-1:0]] <= 1'b1;
        check_left_r[i_dst_req.queue[QIDX_W-1:0]] <= i_dst_req.bytes;
        check_slot_r[i_dst_req.queue[QIDX_W-1:0]] <= i_dst_req.slot;
      end
    end
  end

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
  a_segment_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_seg_valid |-> check_open_r[seg_queue_r] && (o_dst_seg.slot == check_slot_r[seg_queue_r])
      && (o_dst_seg.len <= check_left_r[seg_queue_r])
      && (o_dst_seg.last == (o_dst_seg.len == check_left_r[seg_queue_r])));
  a_segment_not_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> !parked_r[s3_queue_r] && busy_r[s3_queue_r]);
  a_request_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dst_req_valid && o_dst_req_ready |-> i_dst_req.bytes != '0
      && 32'(i_dst_req.queue) < NUM_QUEUES);
  a_request_queue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dst_req_valid |-> o_dst_queue_ready[i_dst_req.queue[QIDX_W-1:0]]
      && !check_open_r[i_dst_req.queue[QIDX_W-1:0]]);
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dst_req_valid && !o_dst_req_ready |=> i_dst_req_valid && $stable(
      i_dst_req
  ));
  a_one_request_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_accept |-> !busy_r[i_dst_req.queue[QIDX_W-1:0]]);
  a_stages_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!(s1_valid_r && s2_valid_r) || (s1_queue_r != s2_queue_r))
      && (!(s1_valid_r && s3_valid_r) || (s1_queue_r != s3_queue_r))
      && (!(s2_valid_r && s3_valid_r) || (s2_queue_r != s3_queue_r)));
  a_parked_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parked_r & ~busy_r) == '0);
  a_resume_read_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_resume |-> parked_r[resume_queue] && !buf_pend_r[resume_queue]);
  a_resume_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_move && s1_resume_r |-> loaded_r[s1_queue_r] && (job_r[s1_queue_r] == s1_job));
  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_restart & busy_r) == '0);
  a_fetch_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_pick |-> fetch_grant[fetch_pick_queue] && buf_pend_r[fetch_pick_queue]);
  a_stage_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> (s3_buf_valid_r == buf_valid_r[s3_queue_r])
      && (s3_buf_pend_r == buf_pend_r[s3_queue_r]) && (s3_buf_stale_r == buf_stale_r[s3_queue_r])
      && (s3_buf_err_r == buf_err_r[s3_queue_r]));
  a_fetch_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !s3_buf_pend_r);
  a_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_read_r |-> 32'(fetch_count) < FETCH_DEPTH);
  a_arrival_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sgl_valid |-> buf_pend_r[i_sgl_queue[QIDX_W-1:0]] && !fetch_want_r[i_sgl_queue[QIDX_W-1:0]]);
`endif

endmodule
