module vb_desc_cut
  import vb_pkg::*;
  import vb_desc_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_JOBS = 256,
    localparam int unsigned QIDX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [NUM_QUEUES-1:0] i_queue_discard,
    input  logic       [NUM_QUEUES-1:0] i_discard_settled,
    input  logic       [NUM_QUEUES-1:0] i_restart,
    input  logic       [NUM_QUEUES-1:0] i_wake,
    input  logic       [NUM_QUEUES-1:0] i_dst_parked,
    input  logic       [NUM_QUEUES-1:0] i_write_wait,
    // job table
    input  job_t                        i_src_ptr        [NUM_QUEUES],
    input  logic       [NUM_QUEUES-1:0] i_src_valid,
    input  logic       [  NUM_JOBS-1:0] i_adm_done,
    input  status_e                     i_status         [  NUM_JOBS],
    input  key_slot_t                   i_key_slot       [  NUM_JOBS],
    input  tenant_t                     i_tenant         [  NUM_JOBS],
    // descriptor store
    output logic                        o_rd_req,
    output job_t                        o_rd_job,
    input  logic                        i_rd_gnt,
    input  desc_half_t                  i_rd_lo,
    input  desc_half_t                  i_rd_hi,

    // scatter-gather entries
    input  logic                         i_sgl_valid,
    input  queue_t                       i_sgl_queue,
    input  logic        [           1:0] i_sgl_lanes,
    input  sgl_pair_t                    i_sgl_pair,
    input  status_e                      i_sgl_status,
    output logic                         o_sgl_req_valid,
    input  logic                         i_sgl_req_ready,
    output sgl_req_t                     o_sgl_req,
    output logic        [NUM_QUEUES-1:0] o_sgl_busy,
    // offers
    input  logic        [NUM_QUEUES-1:0] i_pending,
    output logic                         o_set_valid,
    output queue_t                       o_set_queue,
    output pend_chunk_t                  o_set_chunk,
    output logic                         o_params_valid,
    output logic        [    QIDX_W-1:0] o_params_queue,
    output job_params_t                  o_params,
    // job events
    output logic                         o_cut_valid,
    output job_t                         o_cut_job,
    output queue_t                       o_cut_queue,
    output logic                         o_cut_stop,
    output status_e                      o_cut_status,
    // work leaving the fetched-ahead count
    output logic                         o_release_valid,
    output queue_t                       o_release_queue,
    output ahead_t                       o_release_bytes
);

  localparam int unsigned JIDX_W = $clog2(NUM_JOBS);
  localparam int unsigned CURSOR_W = $bits(src_cursor_t);
  localparam int unsigned PAIR_W = $bits(sgl_pair_t);
  localparam chunk_len_t MAX_LEN = chunk_len_t'(CHUNK_MAX_BYTES);

  typedef enum logic [3:0] {
    PASS_NONE,
    PASS_RETRY,
    PASS_LOAD,
    PASS_SKIP,
    PASS_STOP,
    PASS_TAKE,
    PASS_WAIT,
    PASS_FETCH,
    PASS_ZERO,
    PASS_CHUNK
  } pass_e;

  // queue state
  logic        [ NUM_QUEUES-1:0] dirty_r;
  logic        [ NUM_QUEUES-1:0] busy_r;
  logic        [ NUM_QUEUES-1:0] loaded_r;
  logic        [            1:0] buf_valid_r      [NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0] buf_pend_r;
  status_e                       buf_err_r        [NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0] eligible;
  logic        [ NUM_QUEUES-1:0] pick_grant;
  logic        [     QIDX_W-1:0] pick_index;
  logic                          pick_valid;

  // stage 1: queue lookups and ram reads
  logic                          s1_valid_r;
  logic        [     QIDX_W-1:0] s1_q_r;

  // stage 2: job lookups and pass decision
  logic                          s2_valid_r;
  logic        [     QIDX_W-1:0] s2_q_r;
  logic                          s2_src_valid_r;
  logic                          s2_loaded_r;
  job_t                          s2_job_r;
  logic        [            1:0] s2_buf_valid_r;
  logic                          s2_buf_pend_r;
  status_e                       s2_buf_err_r;
  logic        [   CURSOR_W-1:0] cursor_rdata;
  logic        [     PAIR_W-1:0] pair_rdata;
  src_cursor_t                   s2_cur;
  sgl_pair_t                     s2_pair;
  status_e                       s2_status;
  pass_e                         s2_kind;
  status_e                       s2_stop_status;
  chunk_len_t                    lim_slot;
  chunk_len_t                    lim_page;
  chunk_len_t                    lim_sec;
  chunk_len_t                    lim_elem;
  chunk_len_t                    len_a;
  chunk_len_t                    len_b;
  chunk_len_t                    s2_len;
  logic                          s2_need_elem;
  logic                          s2_prefetch;

  // stage 3: cursor update
  logic                          s3_valid_r;
  pass_e                         s3_kind_r;
  logic        [     QIDX_W-1:0] s3_q_r;
  job_t                          s3_job_r;
  src_cursor_t                   s3_cur_r;
  chunk_len_t                    s3_len_r;
  logic                          s3_sec_last_r;
  logic                          s3_last_r;
  status_e                       s3_stop_status_r;
  sgl_elem_t                     s3_elem_r;
  logic        [            1:0] s3_buf_left_r;
  logic                          s3_buf_pend_r;
  logic                          s3_prefetch_r;
  key_slot_t                     s3_key_slot_r;
  tenant_t                       s3_tenant_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // fields for the other readers and reserved bits
  desc_t                         load_desc;
  desc_ctrl_t                    load_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           31:0] load_length;
  logic        [           31:0] load_aad;
  logic        [            4:0] load_tag;
  src_cursor_t                   load_cur;
  job_params_t                   load_params;
  src_cursor_t                   s3_next;
  logic                          s3_fetch;
  logic        [            1:0] s3_lanes;
  pend_chunk_t                   s3_chunk;

  // stage 4: write back
  logic                          s4_valid_r;
  pass_e                         s4_kind_r;
  logic        [     QIDX_W-1:0] s4_q_r;
  job_t                          s4_job_r;
  src_cursor_t                   s4_cur_r;
  logic                          s4_fetch_r;
  sgl_req_t                      s4_req_r;
  addr_t                         s4_table_next_r;
  logic        [SGL_COUNT_W-1:0] s4_count_next_r;
  pend_chunk_t                   s4_chunk_r;
  job_params_t                   s4_params_r;
  status_e                       s4_stop_status_r;
  logic        [            1:0] s4_buf_left_r;
  ahead_t                        s4_before_r;
  ahead_t                        s4_after;
  logic                          fifo_ready;
  logic                          s4_pushed;
  logic                          s4_retrigger;
  logic                          s4_unload;
  src_cursor_t                   s4_write;

  // stage 0: pick a queue whose chunk is wanted and not in the pipeline
  // A queue whose destination request is parked, or whose tenant waits for
  // write IDs, gets no new chunk, so its output cannot take the output slots
  // of other queues.
  assign eligible = dirty_r & ~busy_r & ~i_pending & ~i_queue_discard & ~i_dst_parked &
      ~i_write_wait;

  vb_rr_arb #(
      .N(NUM_QUEUES)
  ) u_pick_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (eligible),
      .i_advance    (1'b1),
      .o_grant      (pick_grant),
      .o_grant_index(pick_index),
      .o_valid      (pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s3_kind_r  <= PASS_NONE;
      s4_kind_r  <= PASS_NONE;
    end else begin
      s1_valid_r <= pick_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s3_kind_r  <= s2_valid_r ? s2_kind : PASS_NONE;
      s4_kind_r  <= s3_kind_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_q_r <= pick_index;
    s2_q_r <= s1_q_r;
    s2_src_valid_r <= i_src_valid[s1_q_r];
    s2_loaded_r <= loaded_r[s1_q_r];
    s2_job_r <= i_src_ptr[s1_q_r];
    s2_buf_valid_r <= buf_valid_r[s1_q_r];
    s2_buf_pend_r <= buf_pend_r[s1_q_r];
    s2_buf_err_r <= buf_err_r[s1_q_r];
  end

  // cursor and element buffer of the picked queue
  vb_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CURSOR_W)
  ) u_cursor_ram (
      .i_clk  (i_clk),
      .i_we   (s4_kind_r != PASS_NONE && s4_kind_r != PASS_RETRY && s4_kind_r != PASS_WAIT),
      .i_waddr(s4_q_r),
      .i_wdata(s4_write),
      .i_re   (s1_valid_r),
      .i_raddr(s1_q_r),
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
      .i_re   (s1_valid_r),
      .i_raddr(s1_q_r),
      .o_rdata(pair_rdata)
  );

  // stage 2: decide what this pass does
  assign s2_cur = src_cursor_t'(cursor_rdata);
  assign s2_pair = sgl_pair_t'(pair_rdata);
  assign s2_status = i_status[s2_job_r[JIDX_W-1:0]];
  assign s2_need_elem = s2_cur.sgl && (s2_cur.elem_remain == '0) && (s2_cur.total != '0);

  always_comb begin
    s2_kind = PASS_NONE;
    s2_stop_status = ST_OK;
    if (!s2_src_valid_r) begin
      s2_kind = PASS_NONE;
    end else if (!s2_loaded_r) begin
      if (!i_adm_done[s2_job_r[JIDX_W-1:0]]) begin
        s2_kind = PASS_NONE;
      end else if (s2_status != ST_OK) begin
        s2_kind = PASS_SKIP;
      end else if (s2_buf_pend_r) begin
        s2_kind = PASS_WAIT;
      end else begin
        s2_kind = i_rd_gnt ? PASS_LOAD : PASS_RETRY;
      end
    end else if (s2_status != ST_OK) begin
      s2_kind = PASS_STOP;
    end else if (s2_need_elem) begin
      if (s2_buf_valid_r != '0) begin
        s2_kind = PASS_TAKE;
      end else if (s2_buf_pend_r) begin
        s2_kind = PASS_WAIT;
      end else if (s2_buf_err_r != ST_OK) begin
        s2_kind = PASS_STOP;
        s2_stop_status = s2_buf_err_r;
      end else if (s2_cur.count_left == '0) begin
        s2_kind = PASS_STOP;
        s2_stop_status = ST_BAD_DESCRIPTOR;
      end else begin
        s2_kind = PASS_FETCH;
      end
    end else if (s2_cur.total == '0) begin
      s2_kind = PASS_ZERO;
    end else begin
      s2_kind = PASS_CHUNK;
    end
  end

  assign o_rd_req = s2_valid_r && s2_src_valid_r && !s2_loaded_r
      && i_adm_done[s2_job_r[JIDX_W-1:0]] && (s2_status == ST_OK) && !s2_buf_pend_r;
  assign o_rd_job = s2_job_r;

  // chunk length: slot window of 256 bytes from the 32-byte line, page, section, element
  assign lim_slot = MAX_LEN - chunk_len_t'(s2_cur.addr[4:0]);
  assign lim_page = (s2_cur.addr[11:8] == 4'hF) ? (MAX_LEN - chunk_len_t'(s2_cur.addr[7:0]))
      : MAX_LEN;
  assign lim_sec = (s2_cur.sec_remain[31:8] != '0) ? MAX_LEN : chunk_len_t'(s2_cur.sec_remain[7:0]);
  assign lim_elem = (!s2_cur.sgl || (s2_cur.elem_remain[31:8] != '0)) ? MAX_LEN
      : chunk_len_t'(s2_cur.elem_remain[7:0]);
  assign len_a = (lim_slot < lim_page) ? lim_slot : lim_page;
  assign len_b = (lim_sec < lim_elem) ? lim_sec : lim_elem;
  assign s2_len = (len_a < len_b) ? len_a : len_b;

  assign s2_prefetch = s2_cur.sgl && (s2_buf_valid_r == '0) && !s2_buf_pend_r
      && (s2_cur.count_left != '0) && (s2_cur.total > STREAM_LEN_W'(s2_cur.elem_remain));

  always_ff @(posedge i_clk) begin
    logic take_upper;
    take_upper = !s2_buf_valid_r[0];
    s3_q_r <= s2_q_r;
    s3_job_r <= s2_job_r;
    s3_cur_r <= s2_cur;
    s3_len_r <= s2_len;
    s3_sec_last_r <= (s2_cur.sec_remain[31:9] == '0) && (s2_cur.sec_remain[8:0] == s2_len);
    s3_last_r <= (s2_cur.total[STREAM_LEN_W-1:9] == '0) && (s2_cur.total[8:0] == s2_len);
    s3_stop_status_r <= s2_stop_status;
    s3_elem_r <= take_upper ? s2_pair.upper : s2_pair.lower;
    s3_buf_left_r <= take_upper ? 2'b00 : {s2_buf_valid_r[1], 1'b0};
    s3_buf_pend_r <= s2_buf_pend_r;
    s3_prefetch_r <= s2_prefetch;
    s3_key_slot_r <= i_key_slot[s2_job_r[JIDX_W-1:0]];
    s3_tenant_r <= i_tenant[s2_job_r[JIDX_W-1:0]];
  end

  // stage 3: job start from the descriptor
  assign load_desc = desc_from_halves(i_rd_lo, i_rd_hi);
  assign load_ctrl = load_desc.ctrl;
  assign load_length = load_desc.length;
  assign load_aad = (load_ctrl.mode == MODE_GCM) ? load_desc.aad_len : '0;
  assign load_tag = ((load_ctrl.mode == MODE_GCM) && load_ctrl.decrypt) ? load_ctrl.tag_len : '0;

  always_comb begin
    load_cur = '0;
    load_cur.first = 1'b1;
    load_cur.sgl = load_ctrl.src_sgl;
    load_cur.addr = load_ctrl.src_sgl ? '0 : load_desc.src;
    load_cur.table_addr = load_desc.src;
    load_cur.count_left = load_ctrl.src_sgl ? load_desc.src_count : '0;
    load_cur.total = STREAM_LEN_W'(load_aad) + STREAM_LEN_W'(load_length) + STREAM_LEN_W'(load_tag);
    load_cur.tag_next = load_tag;
    if (load_aad != '0) begin
      load_cur.section = SEC_AAD;
      load_cur.sec_remain = load_aad;
      load_cur.pay_next = load_length;
    end else if (load_length != '0) begin
      load_cur.section = SEC_PAYLOAD;
      load_cur.sec_remain = load_length;
    end else begin
      load_cur.section = (load_tag != '0) ? SEC_TAG : SEC_PAYLOAD;
      load_cur.sec_remain = 32'(load_tag);
    end
  end

  assign load_params.mode = mode_e'(load_ctrl.mode);
  assign load_params.decrypt = load_ctrl.decrypt;
  assign load_params.tag_len = load_ctrl.tag_len;
  assign load_params.du_size = load_ctrl.du_size;
  assign load_params.length = load_length;
  assign load_params.aad_len = load_aad;
  assign load_params.iv = block_from_le(load_desc.iv);

  // stage 3: cursor after this pass
  always_comb begin
    s3_next  = s3_cur_r;
    s3_fetch = 1'b0;
    case (s3_kind_r)
      PASS_LOAD: begin
        s3_next  = load_cur;
        s3_fetch = load_cur.sgl && (load_cur.total != '0) && (load_cur.count_left != '0);
      end
      PASS_TAKE: begin
        s3_next.addr = s3_elem_r.addr;
        s3_next.elem_remain = s3_elem_r.len;
        s3_fetch = (s3_buf_left_r == '0) && !s3_buf_pend_r && (s3_cur_r.count_left != '0)
            && (s3_cur_r.total > STREAM_LEN_W'(s3_elem_r.len));
      end
      PASS_FETCH: begin
        s3_fetch = 1'b1;
      end
      PASS_CHUNK: begin
        s3_next.addr = s3_cur_r.addr + ADDR_W'(s3_len_r);
        s3_next.sec_remain = s3_cur_r.sec_remain - 32'(s3_len_r);
        s3_next.total = s3_cur_r.total - STREAM_LEN_W'(s3_len_r);
        s3_next.elem_remain = s3_cur_r.elem_remain - 32'(s3_len_r);
        s3_next.first = 1'b0;
        if (s3_sec_last_r && !s3_last_r) begin
          if ((s3_cur_r.section == SEC_AAD) && (s3_cur_r.pay_next != '0)) begin
            s3_next.section = SEC_PAYLOAD;
            s3_next.sec_remain = s3_cur_r.pay_next;
          end else begin
            s3_next.section = SEC_TAG;
            s3_next.sec_remain = 32'(s3_cur_r.tag_next);
          end
          s3_next.pay_next = '0;
        end
        s3_fetch = s3_prefetch_r;
      end
      default: begin
      end
    endcase
  end

  // Entries are read one beat at a time. An entry in the upper half of its
  // beat is read alone, so the beat never starts below the entry.
  assign s3_lanes = s3_next.table_addr[4] ? 2'b10
      : ((s3_next.count_left >= SGL_COUNT_W'(2)) ? 2'b11 : 2'b01);

  always_comb begin
    s3_chunk.job = s3_job_r;
    s3_chunk.tenant = s3_tenant_r;
    s3_chunk.key_slot = s3_key_slot_r;
    s3_chunk.addr = s3_cur_r.addr;
    s3_chunk.len = s3_len_r;
    s3_chunk.section = s3_cur_r.section;
    s3_chunk.section_last = s3_sec_last_r;
    s3_chunk.first = s3_cur_r.first;
    s3_chunk.last = s3_last_r;
    if (s3_kind_r == PASS_ZERO) begin
      s3_chunk.len = '0;
      s3_chunk.section = SEC_PAYLOAD;
      s3_chunk.section_last = 1'b1;
      s3_chunk.first = 1'b1;
      s3_chunk.last = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_q_r <= s3_q_r;
    s4_job_r <= s3_job_r;
    s4_cur_r <= s3_next;
    s4_fetch_r <= s3_fetch;
    s4_req_r.queue <= queue_t'(s3_q_r);
    s4_req_r.addr <= s3_next.table_addr;
    s4_req_r.lanes <= s3_lanes;
    s4_table_next_r <= s3_next.table_addr + ((s3_lanes == 2'b11) ? ADDR_W'(32) : ADDR_W'(16));
    s4_count_next_r <= s3_next.count_left - ((s3_lanes == 2'b11) ? SGL_COUNT_W'(2)
        : SGL_COUNT_W'(1));
    s4_chunk_r <= s3_chunk;
    s4_params_r <= load_params;
    s4_stop_status_r <= s3_stop_status_r;
    s4_buf_left_r <= s3_buf_left_r;
    // a job that was never loaded or has no source bytes was charged the minimum
    s4_before_r <= ((s3_kind_r == PASS_SKIP) || (s3_kind_r == PASS_ZERO)) ? ahead_t'(AHEAD_MIN)
        : ahead_charge(
        s3_cur_r.total
    );
  end

  // stage 4: write back and effects
  vb_fifo #(
      .DEPTH(4),
      .WIDTH($bits(sgl_req_t))
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s4_fetch_r),
      .o_ready(fifo_ready),
      .i_data (s4_req_r),
      .o_valid(o_sgl_req_valid),
      .i_ready(i_sgl_req_ready),
      .o_data (o_sgl_req),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed, ready is enough
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign s4_pushed = s4_fetch_r && fifo_ready;

  always_comb begin
    s4_write = s4_cur_r;
    if (s4_pushed) begin
      s4_write.table_addr = s4_table_next_r;
      s4_write.count_left = s4_count_next_r;
    end
  end

  assign s4_unload = (s4_kind_r == PASS_SKIP) || (s4_kind_r == PASS_STOP)
      || (s4_kind_r == PASS_ZERO) || ((s4_kind_r == PASS_CHUNK) && s4_chunk_r.last);
  assign s4_retrigger = (s4_kind_r == PASS_RETRY) || (s4_kind_r == PASS_LOAD)
      || (s4_kind_r == PASS_SKIP) || (s4_kind_r == PASS_STOP) || (s4_kind_r == PASS_TAKE)
      || ((s4_kind_r == PASS_FETCH) && !s4_pushed);

  assign o_set_valid = ((s4_kind_r == PASS_CHUNK) || (s4_kind_r == PASS_ZERO))
      && !i_queue_discard[s4_q_r];
  assign o_set_queue = queue_t'(s4_q_r);
  assign o_set_chunk = s4_chunk_r;
  assign o_params_valid = (s4_kind_r == PASS_LOAD);
  assign o_params_queue = s4_q_r;
  assign o_params = s4_params_r;

  assign o_cut_valid = s4_unload;
  assign o_cut_job = s4_job_r;
  assign o_cut_queue = queue_t'(s4_q_r);
  assign o_cut_stop = (s4_kind_r == PASS_SKIP) || (s4_kind_r == PASS_STOP);
  assign o_cut_status = s4_stop_status_r;

  // A chunk releases the drop in its job's charge, and the pass that ends a
  // job releases what is left of it.
  assign s4_after = ((s4_kind_r == PASS_CHUNK) && !s4_chunk_r.last) ? ahead_charge(
      s4_cur_r.total
  ) : '0;
  assign o_release_valid = s4_unload || (s4_kind_r == PASS_CHUNK);
  assign o_release_queue = queue_t'(s4_q_r);
  assign o_release_bytes = s4_before_r - s4_after;

  // queue state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dirty_r <= '0;
      busy_r <= '0;
      loaded_r <= '0;
      buf_pend_r <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        buf_valid_r[q] <= '0;
        buf_err_r[q]   <= ST_OK;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic at_s4;
        logic arrival;
        at_s4   = s4_valid_r && (s4_q_r == QIDX_W'(q));
        arrival = i_sgl_valid && (i_sgl_queue == queue_t'(q));

        if (pick_grant[q]) begin
          dirty_r[q] <= 1'b0;
          busy_r[q]  <= 1'b1;
        end
        if (at_s4) begin
          busy_r[q] <= 1'b0;
          if (s4_retrigger) begin
            dirty_r[q] <= 1'b1;
          end
          if (s4_kind_r == PASS_LOAD) begin
            loaded_r[q] <= 1'b1;
            buf_valid_r[q] <= '0;
            buf_err_r[q] <= ST_OK;
          end
          if (s4_unload) begin
            loaded_r[q] <= 1'b0;
          end
          if (s4_kind_r == PASS_TAKE) begin
            buf_valid_r[q] <= s4_buf_left_r;
          end
          if (s4_kind_r == PASS_STOP) begin
            buf_valid_r[q] <= '0;
          end
          if (s4_pushed) begin
            buf_pend_r[q] <= 1'b1;
          end
        end
        if (arrival) begin
          buf_pend_r[q] <= 1'b0;
          dirty_r[q] <= 1'b1;
          if (!i_queue_discard[q]) begin
            if (i_sgl_status == ST_OK) begin
              buf_valid_r[q] <= i_sgl_lanes;
            end else begin
              buf_err_r[q] <= i_sgl_status;
            end
          end
        end
        if (i_wake[q]) begin
          dirty_r[q] <= 1'b1;
        end
        if (i_discard_settled[q] || i_restart[q]) begin
          dirty_r[q] <= 1'b0;
          loaded_r[q] <= 1'b0;
          buf_valid_r[q] <= '0;
          buf_err_r[q] <= ST_OK;
        end
      end
    end
  end

  assign o_sgl_busy = buf_pend_r;

`ifndef SYNTHESIS
  a_chunk_in_element :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_kind_r == PASS_CHUNK && s3_cur_r.sgl |-> 32'(s3_len_r) <= s3_cur_r.elem_remain);
  a_chunk_in_section :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_kind_r == PASS_CHUNK |-> s3_len_r != '0 && 32'(s3_len_r) <= s3_cur_r.sec_remain
      && STREAM_LEN_W'(s3_len_r) <= s3_cur_r.total);
  a_zero_only_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_kind_r == PASS_ZERO |-> s3_cur_r.first);
  a_pick_not_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_grant & i_dst_parked) == '0);
  a_pick_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_grant & i_write_wait) == '0);
  a_pick_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_grant & busy_r) == '0);
  a_no_arrival_into_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sgl_valid |-> buf_pend_r[i_sgl_queue[QIDX_W-1:0]]
      && buf_valid_r[i_sgl_queue[QIDX_W-1:0]] == '0);
  a_fetch_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_pushed |-> !buf_pend_r[s4_q_r]);
`endif

endmodule
