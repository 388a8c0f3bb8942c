module vb_desc_dst
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 64,
    localparam int unsigned PARK_CNT_W = $clog2(NUM_QUEUES + 1)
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
    input  logic       [NUM_QUEUES-1:0] i_dst_queue_hold,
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
    output logic      [     QUEUE_W:0] o_park_count,
    // job status
    output logic                       o_err_valid,
    output job_t                       o_err_job,
    output status_e                    o_err_status
);

  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned CURSOR_W = $bits(dst_cursor_t);
  localparam int unsigned PARK_W = $bits(dst_park_t);

  // queue state
  job_t                         job_r         [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] loaded_r;
  logic        [           1:0] buf_valid_r   [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] buf_pend_r;
  logic        [NUM_QUEUES-1:0] buf_stale_r;
  status_e                      buf_err_r     [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] busy_r;
  logic        [NUM_QUEUES-1:0] parked_r;
  logic        [NUM_QUEUES-1:0] held_r;
  logic        [NUM_QUEUES-1:0] hold_r;
  logic        [NUM_QUEUES-1:0] sent_parked_r;
  logic        [PARK_CNT_W-1:0] park_count_r;
  logic        [NUM_QUEUES-1:0] fetch_want;

  // accept
  logic        [NUM_QUEUES-1:0] resume_ready;
  logic                         resume_valid;
  logic        [    QIDX_W-1:0] resume_queue;
  logic                         accept_open;
  logic                         port_accept;
  logic                         new_valid;
  logic                         new_ready;
  dst_req_t                     new_req;
  logic                         accept_new;
  logic                         accept_resume;
  logic        [    QIDX_W-1:0] accept_queue;
  logic                         read_any;
  logic        [  CURSOR_W-1:0] cursor_rdata;
  logic        [    PARK_W-1:0] park_rdata;
  logic        [  CURSOR_W-1:0] cursor_hold_r;
  logic        [    PARK_W-1:0] park_hold_r;
  dst_cursor_t                  s1_cursor;
  dst_park_t                    park_rec;

  // stage 1, cursor and park record read
  logic                         s1_valid_r;
  logic                         s1_fresh_r;
  logic                         s1_sent_r;
  logic                         s1_resume_r;
  logic        [    QIDX_W-1:0] s1_queue_r;
  job_t                         s1_job_r;
  logic        [ OUT_LEN_W-1:0] s1_bytes_r;
  out_ref_t                     s1_slot_r;
  logic                         s1_move;
  job_t                         s1_job;
  logic        [ OUT_LEN_W-1:0] s1_bytes;
  out_ref_t                     s1_slot;

  // stage 2, cursor or descriptor load
  logic                         s2_valid_r;
  logic                         s2_load_r;
  logic                         s2_data_r;
  logic                         s2_sent_r;
  logic        [    QIDX_W-1:0] s2_queue_r;
  job_t                         s2_job_r;
  logic        [ OUT_LEN_W-1:0] s2_bytes_r;
  out_ref_t                     s2_slot_r;
  dst_cursor_t                  s2_work_r;
  logic                         s2_move;
  dst_cursor_t                  load_cur;
  /* verilator lint_off UNUSEDSIGNAL */
  // fields for the other readers and reserved bits
  desc_t                        load_desc;
  desc_ctrl_t                   load_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 3, segments
  logic        [           1:0] s2_buf_valid;
  logic                         s2_buf_pend;
  logic                         s2_buf_stale;
  status_e                      s2_buf_err;
  logic                         s3_valid;
  logic        [    QIDX_W-1:0] s3_queue;
  logic                         s3_done;
  logic                         s3_park;
  logic                         s3_park_hold;
  logic                         s3_hold;
  logic                         s3_sent;
  dst_park_t                    s3_park_rec;
  dst_cursor_t                  s3_work;
  logic                         s3_take;
  logic        [           1:0] s3_buf_left;
  logic                         s3_emit;
  logic                         s3_emit_last;
  logic        [           1:0] s3_buf_valid;
  logic                         s3_buf_pend;
  logic                         s3_buf_stale;
  status_e                      s3_buf_err;
  logic                         push;
  sgl_req_t                     push_req;

  // Accept, parked requests first, a held one once its hold is low. The hold
  // is registered again for the resume, which keeps the input off the
  // arbiter and the RAM read address. A request resumed on a stale bit parks
  // again in stage 3, which sees the hold of its own cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      hold_r <= i_dst_queue_hold;
    end
  end

  assign resume_ready = parked_r & ~buf_pend_r & ~(held_r & hold_r);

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

  // The RAMs are read at the candidate of every cycle, whether it is taken or
  // not. A request uses the read data in its first cycle in stage 1 and a copy
  // of it while it is held, which keeps the segment stage out of the read
  // address. The RAMs of a queue are written only while it is in stage 3.
  assign read_any = resume_valid || new_valid;

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CURSOR_W)
  ) u_cursor_ram (
      .i_clk  (i_clk),
      .i_we   (s3_done),
      .i_waddr(s3_queue),
      .i_wdata(s3_work),
      .i_re   (read_any),
      .i_raddr(accept_queue),
      .o_rdata(cursor_rdata)
  );

  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PARK_W)
  ) u_park_ram (
      .i_clk  (i_clk),
      .i_we   (s3_park),
      .i_waddr(s3_queue),
      .i_wdata(s3_park_rec),
      .i_re   (read_any),
      .i_raddr(accept_queue),
      .o_rdata(park_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (s1_fresh_r) begin
      cursor_hold_r <= cursor_rdata;
      park_hold_r   <= park_rdata;
    end
  end

  assign s1_cursor = dst_cursor_t'(s1_fresh_r ? cursor_rdata : cursor_hold_r);
  assign park_rec  = dst_park_t'(s1_fresh_r ? park_rdata : park_hold_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_fresh_r <= 1'b0;
    end else begin
      s1_fresh_r <= accept_resume || accept_new;
      if (accept_open) begin
        s1_valid_r <= accept_resume || accept_new;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_open) begin
      s1_resume_r <= resume_valid;
      s1_sent_r   <= resume_valid && sent_parked_r[resume_queue];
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
  assign s2_move  = s2_valid_r && !s2_load_r && !s2_data_r && (!s3_valid || s3_done);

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
      s2_sent_r  <= s1_sent_r;
      s2_job_r   <= s1_job;
      s2_bytes_r <= s1_bytes;
      s2_slot_r  <= s1_slot;
      s2_work_r  <= s1_cursor;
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

  // stage 3, with the buffer state of stage 2's queue and the hold of its own
  assign s3_hold = i_dst_queue_hold[s3_queue];

  assign s2_buf_valid = buf_valid_r[s2_queue_r];
  assign s2_buf_pend = buf_pend_r[s2_queue_r];
  assign s2_buf_stale = buf_stale_r[s2_queue_r];
  assign s2_buf_err = buf_err_r[s2_queue_r];

  vb_desc_dst_seg #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_seg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s2_valid     (s2_valid_r),
      .i_s2_move      (s2_move),
      .i_s2_queue     (s2_queue_r),
      .i_s2_job       (s2_job_r),
      .i_s2_bytes     (s2_bytes_r),
      .i_s2_slot      (s2_slot_r),
      .i_s2_work      (s2_work_r),
      .i_s2_sent      (s2_sent_r),
      .i_s2_buf_valid (s2_buf_valid),
      .i_s2_buf_pend  (s2_buf_pend),
      .i_s2_buf_stale (s2_buf_stale),
      .i_s2_buf_err   (s2_buf_err),
      .i_hold         (s3_hold),
      .i_sgl_valid    (i_sgl_valid),
      .i_sgl_queue    (i_sgl_queue),
      .i_sgl_lanes    (i_sgl_lanes),
      .i_sgl_pair     (i_sgl_pair),
      .i_sgl_status   (i_sgl_status),
      .o_valid        (s3_valid),
      .o_queue        (s3_queue),
      .o_done         (s3_done),
      .o_park         (s3_park),
      .o_park_hold    (s3_park_hold),
      .o_sent         (s3_sent),
      .o_park_rec     (s3_park_rec),
      .o_work         (s3_work),
      .o_take         (s3_take),
      .o_buf_left     (s3_buf_left),
      .o_emit         (s3_emit),
      .o_emit_last    (s3_emit_last),
      .o_buf_valid    (s3_buf_valid),
      .o_buf_pend     (s3_buf_pend),
      .o_buf_stale    (s3_buf_stale),
      .o_buf_err      (s3_buf_err),
      .o_push         (push),
      .o_push_req     (push_req),
      .o_dst_seg_valid(o_dst_seg_valid),
      .i_dst_seg_ready(i_dst_seg_ready),
      .o_dst_seg      (o_dst_seg),
      .o_err_valid    (o_err_valid),
      .o_err_job      (o_err_job),
      .o_err_status   (o_err_status)
  );

  // scatter-gather reads
  vb_desc_dst_read #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (push),
      .i_push_queue   (s3_queue),
      .i_push_req     (push_req),
      .o_sgl_req_valid(o_sgl_req_valid),
      .i_sgl_req_ready(i_sgl_req_ready),
      .o_sgl_req      (o_sgl_req),
      .o_want         (fetch_want)
  );

  // queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r    <= '0;
      buf_pend_r  <= '0;
      buf_stale_r <= '0;
      busy_r      <= '0;
      parked_r    <= '0;
      held_r      <= '0;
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
        at_s3   = (s3_queue == QIDX_W'(q));
        arrival = i_sgl_valid && (i_sgl_queue == queue_t'(q));

        // requests
        if (port_accept && (i_dst_req.queue == queue_t'(q))) begin
          busy_r[q] <= 1'b1;
        end
        if (s3_emit_last && at_s3) begin
          busy_r[q] <= 1'b0;
        end
        if (s3_park && at_s3) begin
          parked_r[q] <= 1'b1;
          held_r[q]   <= s3_park_hold;
        end
        if (accept_resume && (resume_queue == QIDX_W'(q))) begin
          parked_r[q] <= 1'b0;
          held_r[q]   <= 1'b0;
        end

        // A released job takes its cached cursor with it, its entry may be reused.
        // A load in the same cycle is for a younger job and wins.
        if (i_rel_valid && (i_rel_queue == queue_t'(q)) && ((i_rel_job[0] == job_r[q])
            || (i_rel_two && (i_rel_job[1] == job_r[q])))) begin
          loaded_r[q] <= 1'b0;
        end

        // element buffer
        if (s3_take && at_s3) begin
          buf_valid_r[q] <= s3_buf_left;
        end
        if (push && at_s3) begin
          buf_pend_r[q] <= 1'b1;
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

  // Requests parked after their first segment, which the write engine leaves
  // out of its write flight count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_parked_r <= '0;
      park_count_r  <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (s3_park && s3_sent && (s3_queue == QIDX_W'(q))) begin
          sent_parked_r[q] <= 1'b1;
        end
        if (accept_resume && (resume_queue == QIDX_W'(q))) begin
          sent_parked_r[q] <= 1'b0;
        end
      end
      park_count_r <= park_count_r + PARK_CNT_W'(s3_park && s3_sent)
          - PARK_CNT_W'(accept_resume && sent_parked_r[resume_queue]);
    end
  end

  assign o_park_count = (QUEUE_W + 1)'(park_count_r);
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
    if (s3_emit) begin
      seg_queue_r <= s3_queue;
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

  a_segment_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dst_seg_valid |-> check_open_r[seg_queue_r] && (o_dst_seg.slot == check_slot_r[seg_queue_r])
      && (o_dst_seg.len <= check_left_r[seg_queue_r])
      && (o_dst_seg.last == (o_dst_seg.len == check_left_r[seg_queue_r])));
  a_segment_not_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid |-> !parked_r[s3_queue] && busy_r[s3_queue]);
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
  a_stage1_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> !((s3_done || s3_park) && (s3_queue == s1_queue_r)));
  a_accept_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept_resume || accept_new) |-> !((s3_done || s3_park) && (s3_queue == accept_queue)));
  a_park_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(park_count_r) == $countones(
      sent_parked_r
  ) && (sent_parked_r & ~parked_r) == '0);
  a_stages_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!(s1_valid_r && s2_valid_r) || (s1_queue_r != s2_queue_r))
      && (!(s1_valid_r && s3_valid) || (s1_queue_r != s3_queue))
      && (!(s2_valid_r && s3_valid) || (s2_queue_r != s3_queue)));
  a_parked_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parked_r & ~busy_r) == '0);
  a_resume_read_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_resume |-> parked_r[resume_queue] && !buf_pend_r[resume_queue]);
  a_held_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r & ~parked_r) == '0);
  a_resume_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_resume |-> !(held_r[resume_queue] && hold_r[resume_queue]));
  a_resume_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_move && s1_resume_r |-> loaded_r[s1_queue_r] && (job_r[s1_queue_r] == s1_job));
  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_restart & busy_r) == '0);
  a_fetch_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fetch_want & ~buf_pend_r) == '0);
  a_stage_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid |-> (s3_buf_valid == buf_valid_r[s3_queue])
      && (s3_buf_pend == buf_pend_r[s3_queue]) && (s3_buf_stale == buf_stale_r[s3_queue])
      && (s3_buf_err == buf_err_r[s3_queue]));
  a_arrival_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sgl_valid |-> buf_pend_r[i_sgl_queue[QIDX_W-1:0]] && !fetch_want[i_sgl_queue[QIDX_W-1:0]]);
`endif

endmodule
