module vb_desc_cmpl
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_JOBS = 256,
    parameter int unsigned TOUCHES = 4,
    localparam int unsigned COUNT_W = $clog2(NUM_JOBS + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  ring_base_t [NUM_QUEUES-1:0] i_queue_cq_base,
    input  ring_log2_t [NUM_QUEUES-1:0] i_queue_sq_log2,
    input  ring_log2_t [NUM_QUEUES-1:0] i_queue_cq_log2,
    input  ring_idx_t  [NUM_QUEUES-1:0] i_queue_cq_head,
    input  logic       [NUM_QUEUES-1:0] i_abort_req,
    input  logic       [NUM_QUEUES-1:0] i_queue_discard,
    input  logic       [NUM_QUEUES-1:0] i_discard_settled,
    input  logic       [NUM_QUEUES-1:0] i_restart,
    input  logic       [NUM_QUEUES-1:0] i_queue_clear,
    input  logic       [NUM_QUEUES-1:0] i_queue_error,
    input  logic       [NUM_QUEUES-1:0] i_read_busy,
    // job table
    input  job_t                        i_head           [NUM_QUEUES],
    input  logic       [   COUNT_W-1:0] i_jobs           [NUM_QUEUES],
    input  logic       [  NUM_JOBS-1:0] i_quiet,
    input  logic       [  NUM_JOBS-1:0] i_finished,
    input  status_e                     i_status         [  NUM_JOBS],
    input  job_t                        i_next           [  NUM_JOBS],
    input  job_touch_t                  i_touch          [   TOUCHES],
    // first chunk of an express job
    input  logic                        i_express_valid,
    input  queue_t                      i_express_queue,
    input  job_t                        i_express_job,
    // descriptor store
    output logic                        o_rd_req,
    output job_t                        o_rd_job,
    input  logic                        i_rd_gnt,
    input  desc_half_t                  i_rd_lo,

    // entries leaving the table
    output logic                       o_rel_valid,
    output queue_t                     o_rel_queue,
    output logic                       o_rel_two,
    output job_t                       o_rel_job      [         2],
    // control writes
    output logic                       o_cw_req_valid,
    input  logic                       i_cw_req_ready,
    output ctrl_tag_t                  o_cw_req_tag,
    output addr_t                      o_cw_req_addr,
    output logic      [           3:0] o_cw_req_beats,
    output logic                       o_cw_data_valid,
    input  logic                       i_cw_data_ready,
    output beat_t                      o_cw_data,
    output strb_t                      o_cw_strb,
    output logic                       o_cw_data_last,
    input  logic                       i_cw_rsp_valid,
    input  ctrl_tag_t                  i_cw_rsp_tag,
    input  axi_resp_e                  i_cw_rsp_resp,
    // queue state
    output ring_idx_t                  o_cq_tail      [NUM_QUEUES],
    output logic                       o_cq_post_valid,
    output queue_t                     o_cq_post_queue,
    output logic      [           4:0] o_cq_post_count,
    output logic      [NUM_QUEUES-1:0] o_abort_done,
    output logic      [NUM_QUEUES-1:0] o_write_err,
    output logic      [NUM_QUEUES-1:0] o_write_busy
);

  localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned JIDX_W = $clog2(NUM_JOBS);
  localparam int unsigned TAGS = CTRL_WRITE_TAGS;
  localparam int unsigned TAG_W = CTRL_WRITE_TAG_W;
  localparam int unsigned RUN = CMPL_PER_WRITE;
  localparam int unsigned RUN_W = $clog2(RUN + 1);
  localparam int unsigned LANE_BYTES = CMPL_BYTES;
  localparam int unsigned TAG_COUNT_W = $clog2(TAGS + 1);
  localparam int unsigned EXPRESS_TAGS = 4;
  // A queue that holds more jobs than two is busy, whatever the class of its
  // oldest job, and asks in the normal class, so that queues rung together
  // from idle do not flood the express class.
  localparam int unsigned EXPRESS_JOBS = 2;

  typedef enum logic [2:0] {
    CMPL_IDLE,
    CMPL_PREP,
    CMPL_WALK,
    CMPL_ADDR,
    CMPL_DATA,
    CMPL_FREE,
    CMPL_FINISH
  } cmpl_state_e;

  // queue state
  ring_idx_t                     cq_tail_r        [NUM_QUEUES];
  ring_idx_t                     sq_idx_r         [NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0] phase_r;
  logic        [ NUM_QUEUES-1:0] check_r;
  logic        [ NUM_QUEUES-1:0] settled_r;
  logic        [ NUM_QUEUES-1:0] abort_sent_r;
  ring_idx_t                     cq_mask          [NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0] no_write;
  logic        [ NUM_QUEUES-1:0] room;
  logic        [ NUM_QUEUES-1:0] jobs_any;
  logic        [ NUM_QUEUES-1:0] eligible;

  // express class
  logic        [ NUM_QUEUES-1:0] express_set;
  logic        [ NUM_QUEUES-1:0] express_r;
  logic        [ NUM_QUEUES-1:0] express_class;
  job_t                          express_job_r    [NUM_QUEUES];
  logic                          express_set_run;
  logic                          express_end;

  // pick
  logic        [ NUM_QUEUES-1:0] express_req;
  logic        [ NUM_QUEUES-1:0] normal_req;
  logic        [ NUM_QUEUES-1:0] express_req_r;
  logic        [ NUM_QUEUES-1:0] normal_req_r;
  logic                          express_valid;
  logic        [     QIDX_W-1:0] express_index;
  logic        [ NUM_QUEUES-1:0] express_grant;
  logic                          normal_valid;
  logic        [     QIDX_W-1:0] normal_index;
  logic        [ NUM_QUEUES-1:0] normal_grant;
  logic                          express_live;
  logic                          normal_live;
  logic                          choose_express;
  logic                          take_express;
  logic                          take_normal;
  logic        [ NUM_QUEUES-1:0] claim_grant;
  logic        [     QIDX_W-1:0] claim_index;
  logic                          last_express_r;
  logic        [ NUM_QUEUES-1:0] touch_set;
  job_touch_t                    touch_r          [   TOUCHES];

  // write tags
  logic        [       TAGS-1:0] tag_busy_r;
  queue_t                        tag_queue_r      [      TAGS];
  logic        [      RUN_W-1:0] tag_count_r      [      TAGS];
  logic        [       TAGS-1:0] tag_express_r;
  logic        [TAG_COUNT_W-1:0] tags_busy;
  logic        [TAG_COUNT_W-1:0] tags_express;
  logic                          tag_free;
  logic                          tag_ok_express;
  logic                          tag_ok_normal;
  logic                          tag_ok_express_r;
  logic                          tag_ok_normal_r;
  logic                          run_tag_ok;
  ctrl_tag_t                     tag_pick;

  // run in progress
  cmpl_state_e                   state_r;
  logic        [     QIDX_W-1:0] q_r;
  logic                          q_no_write_r;
  logic                          run_express_r;
  job_t                          run_express_job_r;
  logic                          run_took_express_r;
  logic                          run_express_moved_r;
  logic                          drop_now_r;
  logic                          req_held_r;
  logic                          q_settled_r;
  ring_idx_t                     q_tail_r;
  ring_idx_t                     q_cq_mask_r;
  ring_idx_t                     q_sq_mask_r;
  ring_idx_t                     q_sq_idx_r;
  logic                          q_phase_r;
  addr_t                         q_base_r;
  logic        [      RUN_W-1:0] limit_r;
  logic        [      RUN_W-1:0] count_r;
  job_t                          walk_job_r;
  logic                          cookie_due_r;
  job_t                          run_job_r        [       RUN];
  status_e                       run_status_r     [       RUN];
  logic        [           63:0] run_cookie_r     [       RUN];
  logic        [            3:0] beat_r;
  logic        [            3:0] beats_r;
  logic        [      RUN_W-1:0] free_index_r;

  logic                          walk_done_job;
  logic                          walk_take;
  logic                          walk_accept;
  ring_idx_t                     prep_free;
  logic        [   RING_IDX_W:0] prep_to_end;
  logic        [      RUN_W-1:0] prep_limit;

  logic                          post_valid_r;
  queue_t                        post_queue_r;
  logic        [            4:0] post_count_r;

  // per-queue conditions
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign cq_mask[q] = ring_idx_t'((17'd1 << i_queue_cq_log2[q]) - 1'b1);
    assign no_write[q] = i_queue_error[q] || (i_queue_discard[q] && !i_abort_req[q]);
    assign room[q] = (((cq_tail_r[q] + 1'b1) & cq_mask[q]) != (i_queue_cq_head[q] & cq_mask[q]));
    assign jobs_any[q] = (i_jobs[q] != '0);
    assign express_class[q] = express_r[q] && (i_jobs[q] <= COUNT_W'(EXPRESS_JOBS));
    assign eligible[q] = check_r[q] && jobs_any[q]
        && (no_write[q] || (room[q] && (express_class[q] ? tag_ok_express : tag_ok_normal)));
    assign express_req[q] = eligible[q] && express_class[q];
    assign normal_req[q] = eligible[q] && !express_class[q];
  end

  // express class
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_express_set
    assign express_set[q] = i_express_valid && (i_express_queue == queue_t'(q))
        && !i_queue_discard[q];
  end

  // A newer express job of the queue marked during the run keeps the class,
  // because the run took only the one it found at its start.
  assign express_set_run = i_express_valid && (i_express_queue[QIDX_W-1:0] == q_r);
  assign express_end = (state_r == CMPL_FINISH) && run_took_express_r && !run_express_moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      express_r <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (express_end && (q_r == QIDX_W'(q))) begin
          express_r[q] <= 1'b0;
        end
        if (express_set[q]) begin
          express_r[q] <= 1'b1;
        end
        if (i_restart[q] || i_queue_clear[q] || i_queue_discard[q]) begin
          express_r[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (express_set[q]) begin
        express_job_r[q] <= i_express_job;
      end
    end
  end

  // express job of the run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_took_express_r  <= 1'b0;
      run_express_moved_r <= 1'b0;
    end else if (state_r == CMPL_PREP) begin
      run_took_express_r  <= 1'b0;
      run_express_moved_r <= express_set_run;
    end else begin
      if (walk_accept && (walk_job_r == run_express_job_r)) begin
        run_took_express_r <= 1'b1;
      end
      if (express_set_run) begin
        run_express_moved_r <= 1'b1;
      end
    end
  end

  // A job event re-checks its queue only when the job is the head and done,
  // so the writer does not probe queues whose head is still running.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < TOUCHES; t++) begin
        touch_r[t].valid <= 1'b0;
      end
    end else begin
      touch_r <= i_touch;
    end
  end

  always_comb begin
    touch_set = '0;
    for (int t = 0; t < TOUCHES; t++) begin
      logic [QIDX_W-1:0] q;
      logic [JIDX_W-1:0] j;
      q = touch_r[t].queue[QIDX_W-1:0];
      j = touch_r[t].job[JIDX_W-1:0];
      if (touch_r[t].valid && (i_head[q] == touch_r[t].job) && i_quiet[j]
          && (i_finished[j] || i_discard_settled[q])) begin
        touch_set[q] = 1'b1;
      end
    end
  end

  // request flags, the queue claimed in this cycle left out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      express_req_r <= '0;
      normal_req_r  <= '0;
    end else begin
      express_req_r <= express_req & ~claim_grant;
      normal_req_r  <= normal_req & ~claim_grant;
    end
  end

  vb_desc_pick #(
      .N(NUM_QUEUES)
  ) u_express_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (express_req_r),
      .i_take (take_express),
      .i_kill (claim_grant),
      .o_valid(express_valid),
      .o_index(express_index),
      .o_grant(express_grant)
  );

  vb_desc_pick #(
      .N(NUM_QUEUES)
  ) u_normal_pick (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (normal_req_r),
      .i_take (take_normal),
      .i_kill (claim_grant),
      .o_valid(normal_valid),
      .o_index(normal_index),
      .o_grant(normal_grant)
  );

  // Claim with the winners checked again. The classes alternate while both
  // wait, and a winner that fails its check gives way to the other class.
  assign express_live = express_valid && ((express_grant & check_r & express_r) != '0);
  assign normal_live = normal_valid && ((normal_grant & check_r) != '0);
  assign choose_express = express_valid && (!last_express_r || !normal_valid);
  assign take_express = (state_r == CMPL_IDLE) && express_live && (choose_express || !normal_live);
  assign take_normal = (state_r == CMPL_IDLE) && normal_live && !take_express;
  assign claim_grant = ({NUM_QUEUES{take_express}} & express_grant)
      | ({NUM_QUEUES{take_normal}} & normal_grant);
  assign claim_index = take_express ? express_index : normal_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_express_r <= 1'b0;
    end else if (take_express || take_normal) begin
      last_express_r <= take_express;
    end
  end

  // write tags
  always_comb begin
    tag_pick = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!tag_busy_r[t]) begin
        tag_pick = ctrl_tag_t'(t);
      end
    end
  end

  // tag flags: express writes hold at most four tags, normal writes leave one free
  always_comb begin
    tags_busy = '0;
    tags_express = '0;
    for (int t = 0; t < TAGS; t++) begin
      tags_busy = tags_busy + TAG_COUNT_W'(tag_busy_r[t]);
      tags_express = tags_express + TAG_COUNT_W'(tag_busy_r[t] && tag_express_r[t]);
    end
  end

  assign tag_free = (tag_busy_r != '1);
  assign tag_ok_express = tag_free && (tags_express < TAG_COUNT_W'(EXPRESS_TAGS));
  assign tag_ok_normal = (tags_busy + TAG_COUNT_W'(2) <= TAG_COUNT_W'(TAGS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_ok_express_r <= 1'b0;
      tag_ok_normal_r  <= 1'b0;
    end else begin
      tag_ok_express_r <= tag_ok_express;
      tag_ok_normal_r  <= tag_ok_normal;
    end
  end

  assign run_tag_ok  = run_express_r ? tag_ok_express_r : tag_ok_normal_r;

  // run limits: ring room, 256-byte line of the ring, ring end, sixteen entries
  assign prep_free   = (i_queue_cq_head[q_r] - cq_tail_r[q_r] - 1'b1) & cq_mask[q_r];
  assign prep_to_end = {1'b0, cq_mask[q_r]} - {1'b0, cq_tail_r[q_r]} + 1'b1;

  // q_no_write_r loads in this cycle and still holds the last run's flag
  always_comb begin
    prep_limit = RUN_W'(RUN);
    if (!no_write[q_r]) begin
      if (RUN_W'(RUN) - RUN_W'(cq_tail_r[q_r][3:0]) < prep_limit) begin
        prep_limit = RUN_W'(RUN) - RUN_W'(cq_tail_r[q_r][3:0]);
      end
      if (prep_to_end < (RING_IDX_W + 1)'(prep_limit)) begin
        prep_limit = RUN_W'(prep_to_end);
      end
      if (prep_free < RING_IDX_W'(prep_limit)) begin
        prep_limit = RUN_W'(prep_free);
      end
    end
    if (i_jobs[q_r] < COUNT_W'(prep_limit)) begin
      prep_limit = RUN_W'(i_jobs[q_r]);
    end
  end

  // walk of the done jobs from the head, one per cycle
  assign walk_done_job = i_quiet[walk_job_r[JIDX_W-1:0]]
      && (i_finished[walk_job_r[JIDX_W-1:0]] || q_settled_r);
  assign walk_take = (state_r == CMPL_WALK) && walk_done_job && (count_r < limit_r);
  assign walk_accept = walk_take && (q_no_write_r || i_rd_gnt);
  assign o_rd_req = walk_take && !q_no_write_r;
  assign o_rd_job = walk_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CMPL_IDLE;
      cookie_due_r <= 1'b0;
    end else begin
      cookie_due_r <= walk_accept && !q_no_write_r;
      case (state_r)
        CMPL_IDLE: begin
          if (take_express || take_normal) begin
            state_r <= CMPL_PREP;
          end
        end
        CMPL_PREP: begin
          state_r <= CMPL_WALK;
        end
        CMPL_WALK: begin
          if (!walk_take) begin
            if (count_r == '0) begin
              state_r <= CMPL_IDLE;
            end else begin
              state_r <= q_no_write_r ? CMPL_FREE : CMPL_ADDR;
            end
          end
        end
        CMPL_ADDR: begin
          if (o_cw_req_valid && i_cw_req_ready) begin
            state_r <= CMPL_DATA;
          end else if (!req_held_r && drop_now_r) begin
            state_r <= CMPL_FREE;
          end
        end
        CMPL_DATA: begin
          if (i_cw_data_ready && (beat_r + 1'b1 == beats_r)) begin
            state_r <= CMPL_FINISH;
          end
        end
        CMPL_FREE: begin
          if (free_index_r + RUN_W'(2) >= count_r) begin
            state_r <= CMPL_FINISH;
          end
        end
        default: begin
          state_r <= CMPL_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      CMPL_IDLE: begin
        if (take_express || take_normal) begin
          q_r <= claim_index;
          run_express_r <= take_express;
        end
      end
      CMPL_PREP: begin
        q_no_write_r <= no_write[q_r];
        q_settled_r <= i_discard_settled[q_r];
        q_tail_r <= cq_tail_r[q_r];
        q_cq_mask_r <= cq_mask[q_r];
        q_sq_mask_r <= ring_idx_t'((17'd1 << i_queue_sq_log2[q_r]) - 1'b1);
        q_sq_idx_r <= sq_idx_r[q_r];
        q_phase_r <= phase_r[q_r];
        q_base_r <= {i_queue_cq_base[q_r], RING_ALIGN_W'(0)};
        limit_r <= prep_limit;
        count_r <= '0;
        walk_job_r <= i_head[q_r];
        run_express_job_r <= express_job_r[q_r];
      end
      CMPL_WALK: begin
        beat_r <= '0;
        beats_r <= 4'((5'(q_tail_r[0]) + 5'(count_r) + 5'd1) >> 1);
        free_index_r <= '0;
        if (walk_accept) begin
          run_job_r[count_r[RUN_W-2:0]] <= walk_job_r;
          run_status_r[count_r[RUN_W-2:0]] <= i_finished[walk_job_r[JIDX_W-1:0]]
              ? i_status[walk_job_r[JIDX_W-1:0]] : ST_ABORTED;
          count_r <= count_r + 1'b1;
          walk_job_r <= i_next[walk_job_r[JIDX_W-1:0]];
        end
      end
      CMPL_ADDR: begin
        if (!req_held_r && drop_now_r) begin
          q_no_write_r <= 1'b1;
        end
      end
      CMPL_DATA: begin
        if (i_cw_data_ready) begin
          beat_r <= beat_r + 1'b1;
        end
      end
      CMPL_FREE: begin
        free_index_r <= free_index_r + RUN_W'(2);
      end
      default: begin
      end
    endcase
  end

  // The drop flag is taken again for the address, because an error response,
  // a tenant reset or an abort can change it after the run's limits were set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_now_r <= 1'b0;
      req_held_r <= 1'b0;
    end else begin
      drop_now_r <= no_write[q_r];
      req_held_r <= o_cw_req_valid && !i_cw_req_ready;
    end
  end

  // the cookie comes from the store one cycle after the accept
  always_ff @(posedge i_clk) begin
    if (cookie_due_r) begin
      run_cookie_r[4'(count_r-1'b1)] <= desc_from_halves(i_rd_lo, '0).cookie;
    end
  end

  // completion write
  logic [RUN_W:0] lane_entry[2];
  logic [1:0] lane_valid;
  cmpl_t lane_cmpl[2];

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      lane_entry[l] = (RUN_W + 1)'({beat_r, 1'b0}) + (RUN_W + 1)'(l) - (RUN_W + 1)'(q_tail_r[0]);
      lane_valid[l] = ({beat_r, 1'(l)} >= 5'(q_tail_r[0]))
          && (lane_entry[l] < (RUN_W + 1)'(count_r));
      lane_cmpl[l].cookie = run_cookie_r[lane_entry[l][RUN_W-2:0]];
      lane_cmpl[l].status = 16'(run_status_r[lane_entry[l][RUN_W-2:0]]);
      lane_cmpl[l].sq_head = (q_sq_idx_r + RING_IDX_W'(lane_entry[l]) + 1'b1) & q_sq_mask_r;
      lane_cmpl[l].queue = 16'(q_r);
      lane_cmpl[l].flags = 16'(q_phase_r);
    end
  end

  assign o_cw_req_valid = (state_r == CMPL_ADDR) && (req_held_r || (!drop_now_r && run_tag_ok));
  assign o_cw_req_tag = tag_pick;
  assign o_cw_req_addr = q_base_r + {43'd0, q_tail_r[15:1], 5'd0};
  assign o_cw_req_beats = beats_r;
  assign o_cw_data_valid = (state_r == CMPL_DATA);
  assign o_cw_data = {lane_cmpl[1], lane_cmpl[0]};
  assign o_cw_strb = {{LANE_BYTES{lane_valid[1]}}, {LANE_BYTES{lane_valid[0]}}};
  assign o_cw_data_last = (beat_r + 1'b1 == beats_r);

  // entries leave the table with their completion beat
  always_comb begin
    o_rel_valid = 1'b0;
    o_rel_two = 1'b0;
    o_rel_job[0] = run_job_r[0];
    o_rel_job[1] = run_job_r[0];
    if ((state_r == CMPL_DATA) && i_cw_data_ready) begin
      o_rel_valid = 1'b1;
      o_rel_two = lane_valid[0] && lane_valid[1];
      o_rel_job[0] = lane_valid[0] ? run_job_r[lane_entry[0][RUN_W-2:0]]
          : run_job_r[lane_entry[1][RUN_W-2:0]];
      o_rel_job[1] = run_job_r[lane_entry[1][RUN_W-2:0]];
    end else if (state_r == CMPL_FREE) begin
      o_rel_valid = 1'b1;
      o_rel_two = (RUN_W'(free_index_r + 1'b1) < count_r);
      o_rel_job[0] = run_job_r[free_index_r[RUN_W-2:0]];
      o_rel_job[1] = run_job_r[4'(free_index_r+1'b1)];
    end
  end

  assign o_rel_queue = queue_t'(q_r);

  // queue pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
      settled_r <= '0;
      phase_r <= '1;
      abort_sent_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cq_tail_r[q] <= '0;
        sq_idx_r[q]  <= '0;
      end
    end else begin
      settled_r <= i_discard_settled;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (claim_grant[q]) begin
          check_r[q] <= 1'b0;
        end
        // a run limited to zero leaves without CMPL_FINISH and keeps the queue's check
        if ((state_r == CMPL_WALK) && (limit_r == '0) && (q_r == QIDX_W'(q))) begin
          check_r[q] <= 1'b1;
        end
        if (touch_set[q] || (i_discard_settled[q] && !settled_r[q])) begin
          check_r[q] <= 1'b1;
        end
        if ((state_r == CMPL_FINISH) && (q_r == QIDX_W'(q))) begin
          check_r[q]  <= 1'b1;
          sq_idx_r[q] <= (q_sq_idx_r + RING_IDX_W'(count_r)) & q_sq_mask_r;
          if (!q_no_write_r) begin
            cq_tail_r[q] <= (q_tail_r + RING_IDX_W'(count_r)) & q_cq_mask_r;
            if (((q_tail_r + RING_IDX_W'(count_r)) & q_cq_mask_r) == '0) begin
              phase_r[q] <= !q_phase_r;
            end
          end
        end
        if (i_restart[q] || i_queue_clear[q]) begin
          cq_tail_r[q] <= '0;
          sq_idx_r[q]  <= '0;
          phase_r[q]   <= 1'b1;
          check_r[q]   <= 1'b0;
        end
        if (!i_abort_req[q]) begin
          abort_sent_r[q] <= 1'b0;
        end else if (o_abort_done[q]) begin
          abort_sent_r[q] <= 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_out_queue
    assign o_cq_tail[q] = cq_tail_r[q];
    assign o_abort_done[q] = i_rst_n && i_abort_req[q] && i_queue_discard[q] && !abort_sent_r[q]
        && (i_jobs[q] == '0) && !i_read_busy[q] && !o_write_busy[q]
        && !((state_r != CMPL_IDLE) && (q_r == QIDX_W'(q)));
  end

  // write tags and responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_busy_r    <= '0;
      tag_express_r <= '0;
      post_valid_r  <= 1'b0;
    end else begin
      post_valid_r <= i_cw_rsp_valid && ((i_cw_rsp_resp == RESP_OKAY)
          || (i_cw_rsp_resp == RESP_EXOKAY));
      for (int t = 0; t < TAGS; t++) begin
        if (i_cw_rsp_valid && (i_cw_rsp_tag == ctrl_tag_t'(t))) begin
          tag_busy_r[t] <= 1'b0;
        end
        if (o_cw_req_valid && i_cw_req_ready && (tag_pick == ctrl_tag_t'(t))) begin
          tag_busy_r[t]    <= 1'b1;
          tag_express_r[t] <= run_express_r;
          tag_queue_r[t]   <= queue_t'(q_r);
          tag_count_r[t]   <= count_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cw_rsp_valid) begin
      post_queue_r <= tag_queue_r[i_cw_rsp_tag[TAG_W-1:0]];
      post_count_r <= 5'(tag_count_r[i_cw_rsp_tag[TAG_W-1:0]]);
    end
  end

  assign o_cq_post_valid = post_valid_r;
  assign o_cq_post_queue = post_queue_r;
  assign o_cq_post_count = post_count_r;

  always_comb begin
    o_write_err  = '0;
    o_write_busy = '0;
    if (i_cw_rsp_valid && (i_cw_rsp_resp != RESP_OKAY) && (i_cw_rsp_resp != RESP_EXOKAY)) begin
      o_write_err[tag_queue_r[i_cw_rsp_tag[TAG_W-1:0]][QIDX_W-1:0]] = 1'b1;
    end
    for (int t = 0; t < TAGS; t++) begin
      if (tag_busy_r[t]) begin
        o_write_busy[tag_queue_r[t][QIDX_W-1:0]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cw_rsp_valid |-> tag_busy_r[i_cw_rsp_tag[TAG_W-1:0]]);
  a_address_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_req_valid && !i_cw_req_ready |=> o_cw_req_valid && $stable(
      o_cw_req_addr
  ));
  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_data_valid && !i_cw_data_ready |=> o_cw_data_valid && $stable(
      o_cw_data
  ) && $stable(
      o_cw_strb
  ));
  a_tag_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cw_req_valid |-> tag_free);
  a_run_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_req_valid |-> 6'(q_tail_r[3:0]) + 6'(count_r) <= 6'(RUN)
      && 18'(q_tail_r) + 18'(count_r) <= 18'(q_cq_mask_r) + 18'd1);
  a_room_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_req_valid |-> RING_IDX_W'(count_r) <= prep_free);
  a_one_class_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_express && take_normal));
  a_claim_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_express || take_normal) |-> check_r[claim_index]
      && (!take_express || express_r[claim_index]) && $onehot(
      claim_grant
  ) && claim_grant[claim_index]);
  a_express_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tags_express <= TAG_COUNT_W'(EXPRESS_TAGS));
  a_normal_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tags_busy - tags_express <= TAG_COUNT_W'(TAGS - 1));
  a_class_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_req_valid && !req_held_r |-> run_tag_ok && (run_express_r ? tag_ok_express : tag_ok_normal));
  a_drop_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_req_valid && !req_held_r |-> !q_no_write_r && !drop_now_r);
  a_express_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      express_end && !express_set_run |=> !express_r[$past(q_r)]);
  a_beat_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cw_data_valid |-> lane_valid != '0);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_express_sva
    // an express queue outside its own run holds a job
    a_express_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        express_r[q] && ((state_r == CMPL_IDLE) || (q_r != QIDX_W'(q))) |-> jobs_any[q]);
  end
`endif

endmodule
