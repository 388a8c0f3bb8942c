module vb_inline
  import vb_pkg::*;
  import vb_inline_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // configuration
    input  logic                            i_engine_enable,
    input  tenant_t                         i_inline_tenant,
    input  logic        [   CAP_JOBS_W-1:0] i_inline_cap_jobs,
    input  logic        [  NUM_TENANTS-1:0] i_treset_active,
    output logic        [  NUM_TENANTS-1:0] o_tenant_busy,
    output logic                            o_idle,
    // sectors in
    input  logic                            i_in_tvalid,
    output logic                            o_in_tready,
    input  beat_t                           i_in_tdata,
    input  logic                            i_in_tlast,
    input  logic        [INLINE_USER_W-1:0] i_in_tuser,
    // sectors out
    output logic                            o_out_tvalid,
    input  logic                            i_out_tready,
    output beat_t                           o_out_tdata,
    output logic                            o_out_tlast,
    output status_e                         o_out_tuser,
    // key check and free interlock
    output logic                            o_adm_valid,
    output key_slot_t                       o_adm_slot,
    output tenant_t                         o_adm_tenant,
    input  logic                            i_adm_rsp_valid,
    input  logic                            i_adm_rsp_ok,
    input  logic                            i_free_query_valid,
    input  key_slot_t                       i_free_query_slot,
    output logic                            o_free_busy,
    // scheduler
    output logic                            o_offer_valid,
    output key_slot_t                       o_offer_slot,
    output tenant_t                         o_offer_tenant,
    input  logic                            i_grant_valid,
    input  land_t                           i_grant_land,
    input  entry_t                          i_grant_entry,
    output logic                            o_retire_valid,
    output tenant_t                         o_retire_tenant,
    // chunks of the inline stream to the mode unit of pipe 0
    output logic                            o_chunk_valid,
    output chunk_t                          o_chunk,
    output job_params_t                     o_chunk_params,
    output out_t                            o_chunk_out,
    output logic                            o_discard,
    // landing of pipe 0
    input  logic                            i_dma_land_valid,
    output logic                            o_land_valid,
    output land_t                           o_land_slot,
    input  logic                            i_land_rd_valid,
    input  land_t                           i_land_rd_slot,
    input  logic        [              7:0] i_land_rd_offset,
    output logic                            o_land_rd_mine,
    output logic                            o_land_rd_data_mine,
    output block_t                          o_land_rd_data,
    input  logic                            i_land_free_valid,
    input  land_t                           i_land_free_slot,
    // results of pipe 0 in the port's output slots
    input  logic                            i_out_wr_valid,
    input  out_t                            i_out_wr_slot,
    input  logic        [  OUT_BLOCK_W-1:0] i_out_wr_block,
    input  block_t                          i_out_wr_data,
    input  logic                            i_out_done_valid,
    // the job, queue, byte count and ends of a hand-over are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_done_t                       i_out_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned RECORD_COUNT_W = RECORD_W + 1;
  localparam int unsigned RING_COUNT_W = RING_W + 1;
  localparam int unsigned SPACE_COUNT_W = OUT_PART_W + 1;
  localparam int unsigned ADM_LATENCY = 2;

  typedef logic [RECORDS-1:0] record_vec_t;

  // the reserved bits of the sideband are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  inline_user_t                      user;
  /* verilator lint_on UNUSEDSIGNAL */

  // sector records
  record_vec_t                       rec_valid_r;
  record_vec_t                       rec_valid_nxt;
  tenant_t                           rec_tenant_r      [    RECORDS];
  key_slot_t                         rec_slot_r        [    RECORDS];
  logic         [              63:0] rec_lba_r         [    RECORDS];
  record_vec_t                       rec_4k_r;
  record_vec_t                       rec_decrypt_r;
  status_e                           rec_status_r      [    RECORDS];
  status_e                           rec_status_nxt    [    RECORDS];
  status_e                           rec_status_evt    [    RECORDS];
  record_vec_t                       rec_key_wait_r;
  record_vec_t                       rec_key_wait_nxt;
  record_vec_t                       rec_key_good_r;
  record_vec_t                       rec_key_good_nxt;
  record_vec_t                       rec_in_done_r;
  record_vec_t                       rec_in_done_nxt;
  record_vec_t                       rec_presented_r;
  record_vec_t                       rec_presented_nxt;
  open_count_t                       rec_open_r        [    RECORDS];
  open_count_t                       rec_open_nxt      [    RECORDS];
  part_count_t                       rec_engine_r      [    RECORDS];
  part_count_t                       rec_engine_nxt    [    RECORDS];
  part_count_t                       rec_ring_r        [    RECORDS];
  part_count_t                       rec_ring_nxt      [    RECORDS];
  record_vec_t                       rec_settled;
  status_e                           status_base;
  record_vec_t                       rec_key_live;
  record_t                           rec_head_r;
  record_t                           rec_tail_r;
  record_t                           rec_emit_r;
  logic         [RECORD_COUNT_W-1:0] rec_count_r;
  logic         [RECORD_COUNT_W-1:0] rec_count_nxt;

  // input framing
  logic                              in_fire;
  logic                              in_active_r;
  logic                              in_drop_r;
  record_t                           in_record_r;
  sector_beat_t                      in_pos_r;
  logic                              fill_valid_r;
  part_id_t                          fill_part_r;
  record_t                           beat_record;
  logic                              beat_4k;
  logic                              beat_ok;
  logic                              beat_size_end;
  logic                              beat_end;
  logic                              beat_frame_error;
  logic                              beat_part_start;
  logic                              beat_part_end;
  logic                              new_record;
  logic                              fill_drop;
  logic                              cap_room;
  logic                              ready;
  logic                              part_avail;
  part_id_t                          part_id;
  logic                              part_take;
  logic                              wr_valid;
  part_id_t                          wr_part;
  logic         [      IN_PARTS-1:0] part_drop;
  logic         [      IN_PARTS-1:0] part_held;

  // key check responses, in request order
  logic         [   ADM_LATENCY-1:0] adm_pend_r;
  record_t                           adm_record_r      [ADM_LATENCY];

  // offers
  logic                              entry_push;
  part_entry_t                       entry_in;
  logic                              entry_ready;
  logic                              entry_valid;
  part_entry_t                       entry_head;
  logic                              entry_pop;
  logic                              entry_drop;
  logic                              offer_ok;
  ring_t                             ring_tail_r;
  logic         [  RING_COUNT_W-1:0] ring_count_r;
  record_t                           ring_record_r     [ RING_SLOTS];
  out_part_t                         ring_part_r       [ RING_SLOTS];
  out_part_t                         space_tail_r;
  logic         [ SPACE_COUNT_W-1:0] space_count_r;
  logic                              space_free;

  // chunk record
  logic                              chunk_valid_r;
  chunk_t                            chunk_r;
  job_params_t                       params_r;
  out_t                              chunk_out_r;

  // hand-overs
  ring_t                             done_ring;
  record_t                           done_record;
  logic                              done_bad;

  // output
  logic                              start_valid;
  logic                              start_ready;
  logic                              present;
  logic                              pop;

  // input port
  assign user = inline_user_t'(i_in_tuser);
  assign in_fire = i_in_tvalid && o_in_tready;
  assign beat_record = in_active_r ? in_record_r : rec_tail_r;
  assign beat_4k = in_active_r ? rec_4k_r[in_record_r] : user.sector_4k;
  assign new_record = in_fire && !in_drop_r && !in_active_r;

  // The status a beat sees includes this cycle's key answer and abort.
  assign beat_ok = in_active_r ? (rec_status_evt[in_record_r] == ST_OK) : 1'b1;
  assign beat_part_start = in_pos_r[PART_BEAT_W-1:0] == '0;
  assign beat_part_end = in_pos_r[PART_BEAT_W-1:0] == '1;
  assign beat_size_end = in_pos_r == sector_last_beat(beat_4k);
  assign beat_end = beat_size_end || i_in_tlast;
  assign beat_frame_error = beat_size_end != i_in_tlast;

  // Every record belongs to the inline tenant, which changes only while the port is idle.
  assign cap_room = (i_inline_cap_jobs == '0) || (CAP_JOBS_W'(rec_count_r) < i_inline_cap_jobs);

  always_comb begin
    if (in_drop_r) begin
      ready = 1'b1;
    end else if (in_active_r) begin
      ready = !(rec_status_r[in_record_r] == ST_OK && beat_part_start) || part_avail;
    end else begin
      ready = (rec_count_r < RECORD_COUNT_W'(RECORDS)) && cap_room && part_avail;
    end
  end

  assign o_in_tready = i_rst_n && i_engine_enable && !i_treset_active[i_inline_tenant] && ready;

  // input parts
  assign part_take = in_fire && !in_drop_r && beat_ok && beat_part_start && !beat_frame_error;
  assign wr_valid = in_fire && !in_drop_r && beat_ok && !beat_frame_error;
  assign wr_part = beat_part_start ? part_id : fill_part_r;

  // A part in filling is dropped when its sector fails or ends with a framing error.
  assign fill_drop = fill_valid_r && (rec_status_evt[in_record_r] != ST_OK ||
      (in_fire && beat_frame_error));

  assign entry_push = wr_valid && beat_part_end;
  assign entry_in.part = wr_part;
  assign entry_in.record = beat_record;
  assign entry_in.first = in_pos_r[SECTOR_BEAT_W-1:PART_BEAT_W] == '0;
  assign entry_in.last = beat_size_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_active_r <= 1'b0;
      in_drop_r <= 1'b0;
      in_record_r <= '0;
      in_pos_r <= '0;
      fill_valid_r <= 1'b0;
      fill_part_r <= '0;
    end else begin
      if (fill_drop || entry_push) begin
        fill_valid_r <= 1'b0;
      end
      if (in_fire && in_drop_r) begin
        in_drop_r <= !i_in_tlast;
      end else if (in_fire) begin
        in_record_r <= beat_record;
        if (part_take) begin
          fill_valid_r <= 1'b1;
          fill_part_r  <= part_id;
        end
        if (beat_end) begin
          in_active_r <= 1'b0;
          in_pos_r <= '0;
          in_drop_r <= beat_size_end && !i_in_tlast;
        end else begin
          in_active_r <= 1'b1;
          in_pos_r <= in_pos_r + 1'b1;
        end
      end
    end
  end

  vb_inline_land u_land (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_part_avail    (part_avail),
      .o_part_id       (part_id),
      .i_part_take     (part_take),
      .i_part_drop     (part_drop),
      .i_wr_valid      (wr_valid),
      .i_wr_part       (wr_part),
      .i_wr_beat       (in_pos_r[PART_BEAT_W-1:0]),
      .i_wr_data       (i_in_tdata),
      .i_map_valid     (i_grant_valid),
      .i_map_land      (i_grant_land),
      .i_map_part      (entry_head.part),
      .i_dma_land_valid(i_dma_land_valid),
      .o_land_valid    (o_land_valid),
      .o_land_slot     (o_land_slot),
      .i_rd_valid      (i_land_rd_valid),
      .i_rd_slot       (i_land_rd_slot),
      .i_rd_offset     (i_land_rd_offset),
      .o_rd_mine       (o_land_rd_mine),
      .o_rd_data_mine  (o_land_rd_data_mine),
      .o_rd_data       (o_land_rd_data),
      .i_free_valid    (i_land_free_valid),
      .i_free_slot     (i_land_free_slot),
      .o_part_held     (part_held)
  );

  // A part whose sector failed before its offer is dropped at the head.
  always_comb begin
    part_drop = '0;
    if (fill_drop) begin
      part_drop[fill_part_r] = 1'b1;
    end
    if (entry_drop) begin
      part_drop[entry_head.part] = 1'b1;
    end
  end

  // key check on the first beat
  assign o_adm_valid  = new_record;
  assign o_adm_slot   = user.key_slot;
  assign o_adm_tenant = i_inline_tenant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_pend_r <= '0;
      for (int i = 0; i < ADM_LATENCY; i++) begin
        adm_record_r[i] <= '0;
      end
    end else begin
      adm_pend_r <= {adm_pend_r[ADM_LATENCY-2:0], new_record};
      adm_record_r[0] <= rec_tail_r;
      for (int i = 1; i < ADM_LATENCY; i++) begin
        adm_record_r[i] <= adm_record_r[i-1];
      end
    end
  end

  // parts waiting for a turn
  /* verilator lint_off PINCONNECTEMPTY */
  vb_fifo #(
      .DEPTH(IN_PARTS),
      .WIDTH($bits(part_entry_t))
  ) u_entries (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(entry_push),
      .o_ready(entry_ready),
      .i_data (entry_in),
      .o_valid(entry_valid),
      .i_ready(entry_pop),
      .o_data (entry_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign offer_ok = entry_valid && (rec_status_r[entry_head.record] == ST_OK) &&
      !rec_key_wait_r[entry_head.record];
  assign entry_drop = entry_valid && (rec_status_r[entry_head.record] != ST_OK);
  assign entry_pop = entry_drop || i_grant_valid;

  // The offer stays up through the scheduler's rest after a grant, because a
  // client that drops its offer loses its credit and the rest of its turn.
  assign o_offer_valid = offer_ok && (ring_count_r < RING_COUNT_W'(RING_SLOTS)) &&
      (space_count_r < SPACE_COUNT_W'(OUT_PARTS)) && !o_discard;
  assign o_offer_slot = rec_slot_r[entry_head.record];
  assign o_offer_tenant = rec_tenant_r[entry_head.record];
  assign o_discard = i_treset_active[i_inline_tenant];

  // output slots and output parts
  // A slot number goes back to the ring at the hand-over of its part, and the
  // part of the output RAM it named is kept until the part has been sent. The
  // RAM holds two 4 KiB sectors, so the next sector runs while one waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_tail_r   <= '0;
      ring_count_r  <= '0;
      space_tail_r  <= '0;
      space_count_r <= '0;
    end else begin
      if (i_grant_valid) begin
        ring_tail_r  <= ring_tail_r + 1'b1;
        space_tail_r <= space_tail_r + 1'b1;
      end
      ring_count_r <= ring_count_r + RING_COUNT_W'(i_grant_valid) - RING_COUNT_W'(i_out_done_valid);
      space_count_r <= space_count_r + SPACE_COUNT_W'(i_grant_valid) - SPACE_COUNT_W'(space_free);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant_valid) begin
      ring_record_r[ring_tail_r] <= entry_head.record;
      ring_part_r[ring_tail_r]   <= space_tail_r;
    end
  end

  // chunk record, one cycle after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
    end else begin
      chunk_valid_r <= i_grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant_valid) begin
      chunk_r <= '0;
      chunk_r.job <= job_t'(entry_head.record);
      chunk_r.tenant <= rec_tenant_r[entry_head.record];
      chunk_r.land <= i_grant_land;
      chunk_r.entry <= i_grant_entry;
      chunk_r.key_slot <= rec_slot_r[entry_head.record];
      chunk_r.len <= chunk_len_t'(CHUNK_MAX_BYTES);
      chunk_r.section <= SEC_PAYLOAD;
      chunk_r.section_last <= entry_head.last;
      chunk_r.first <= entry_head.first;
      chunk_r.last <= entry_head.last;
      params_r <= '0;
      params_r.mode <= MODE_XTS;
      params_r.decrypt <= rec_decrypt_r[entry_head.record];
      params_r.du_size <= rec_4k_r[entry_head.record] ? DU_4K : DU_512;
      params_r.length <= rec_4k_r[entry_head.record] ? 32'd4096 : 32'd512;
      params_r.iv <= block_from_le({64'd0, rec_lba_r[entry_head.record]});
      chunk_out_r <= out_t'(OUT_SLOTS) + out_t'(ring_tail_r);
    end
  end

  assign o_chunk_valid = chunk_valid_r;
  assign o_chunk = chunk_r;
  assign o_chunk_params = params_r;
  assign o_chunk_out = chunk_out_r;

  // hand-overs into the ring retire the part
  assign done_ring = ring_t'(i_out_done.slot - out_t'(OUT_SLOTS));
  assign done_record = ring_record_r[done_ring];
  assign done_bad = i_out_done.discard || (i_out_done.status != ST_OK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_retire_valid  <= 1'b0;
      o_retire_tenant <= '0;
    end else begin
      o_retire_valid  <= i_out_done_valid;
      o_retire_tenant <= rec_tenant_r[done_record];
    end
  end

  // record status events other than framing
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      rec_status_evt[r]   = rec_status_r[r];
      rec_key_wait_nxt[r] = rec_key_wait_r[r];
      rec_key_good_nxt[r] = rec_key_good_r[r];
      if (adm_pend_r[ADM_LATENCY-1] && adm_record_r[ADM_LATENCY-1] == record_t'(r)) begin
        rec_key_wait_nxt[r] = 1'b0;
        rec_key_good_nxt[r] = i_adm_rsp_ok;
        if (!i_adm_rsp_ok && rec_status_evt[r] == ST_OK) begin
          rec_status_evt[r] = ST_KEY_ERROR;
        end
      end
      if (i_out_done_valid && done_bad && done_record == record_t'(r) &&
          rec_status_evt[r] == ST_OK) begin
        rec_status_evt[r] = ST_ABORTED;
      end
      if (rec_valid_r[r] && i_treset_active[rec_tenant_r[r]] && !rec_presented_r[r] &&
          !(present && rec_head_r == record_t'(r))) begin
        rec_status_evt[r] = ST_ABORTED;
      end
    end
  end

  // record updates
  always_comb begin
    rec_valid_nxt = rec_valid_r;
    rec_in_done_nxt = rec_in_done_r;
    rec_presented_nxt = rec_presented_r;
    rec_status_nxt = rec_status_evt;
    rec_open_nxt = rec_open_r;
    rec_engine_nxt = rec_engine_r;
    rec_ring_nxt = rec_ring_r;
    status_base = ST_OK;

    if (present) begin
      rec_presented_nxt[rec_head_r] = 1'b1;
    end
    if (pop) begin
      rec_valid_nxt[rec_head_r] = 1'b0;
    end

    for (int r = 0; r < RECORDS; r++) begin
      if (in_fire && !in_drop_r && beat_record == record_t'(r)) begin
        status_base = in_active_r ? rec_status_evt[r] : ST_OK;
        if (!in_active_r) begin
          rec_valid_nxt[r] = 1'b1;
          rec_in_done_nxt[r] = 1'b0;
          rec_presented_nxt[r] = 1'b0;
          rec_open_nxt[r] = '0;
          rec_engine_nxt[r] = '0;
          rec_ring_nxt[r] = '0;
        end
        if (beat_end) begin
          rec_in_done_nxt[r] = 1'b1;
        end
        if (beat_frame_error && status_base != ST_ABORTED) begin
          rec_status_nxt[r] = ST_FRAME_ERROR;
        end else begin
          rec_status_nxt[r] = status_base;
        end
      end

      rec_open_nxt[r] = rec_open_nxt[r] +
          open_count_t'(part_take && beat_record == record_t'(r)) -
          open_count_t'(fill_drop && in_record_r == record_t'(r)) -
          open_count_t'(entry_pop && entry_head.record == record_t'(r));
      rec_engine_nxt[r] = rec_engine_nxt[r] +
          part_count_t'(i_grant_valid && entry_head.record == record_t'(r)) -
          part_count_t'(i_out_done_valid && done_record == record_t'(r));
      rec_ring_nxt[r] = rec_ring_nxt[r] +
          part_count_t'(i_out_done_valid && done_record == record_t'(r));
    end
  end

  always_comb begin
    rec_count_nxt = rec_count_r + RECORD_COUNT_W'(new_record) - RECORD_COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
      rec_key_wait_r <= '0;
      rec_key_good_r <= '0;
      rec_in_done_r <= '0;
      rec_presented_r <= '0;
      for (int r = 0; r < RECORDS; r++) begin
        rec_status_r[r] <= ST_OK;
        rec_open_r[r]   <= '0;
        rec_engine_r[r] <= '0;
        rec_ring_r[r]   <= '0;
      end
      rec_head_r  <= '0;
      rec_tail_r  <= '0;
      rec_emit_r  <= '0;
      rec_count_r <= '0;
    end else begin
      rec_valid_r <= rec_valid_nxt;
      rec_key_wait_r <= rec_key_wait_nxt;
      rec_key_good_r <= rec_key_good_nxt;
      rec_in_done_r <= rec_in_done_nxt;
      rec_presented_r <= rec_presented_nxt;
      rec_status_r <= rec_status_nxt;
      rec_open_r <= rec_open_nxt;
      rec_engine_r <= rec_engine_nxt;
      rec_ring_r <= rec_ring_nxt;
      if (new_record) begin
        rec_key_wait_r[rec_tail_r] <= 1'b1;
        rec_key_good_r[rec_tail_r] <= 1'b0;
        rec_tail_r <= rec_tail_r + 1'b1;
      end
      if (pop) begin
        rec_head_r <= rec_head_r + 1'b1;
      end
      if (start_valid && start_ready) begin
        rec_emit_r <= rec_emit_r + 1'b1;
      end
      rec_count_r <= rec_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_record) begin
      rec_tenant_r[rec_tail_r] <= i_inline_tenant;
      rec_slot_r[rec_tail_r] <= user.key_slot;
      rec_lba_r[rec_tail_r] <= user.lba;
      rec_4k_r[rec_tail_r] <= user.sector_4k;
      rec_decrypt_r[rec_tail_r] <= user.decrypt;
    end
  end

  // A record is settled when nothing of it can still enter or be inside pipe 0.
  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      rec_settled[r] = (rec_open_r[r] == '0) && (rec_engine_r[r] == '0) &&
          (rec_in_done_r[r] || (rec_status_r[r] != ST_OK));
      rec_key_live[r] = rec_valid_r[r] && (rec_key_wait_r[r] || rec_key_good_r[r]) &&
          !rec_settled[r];
    end
  end

  // output
  assign start_valid = rec_valid_r[rec_emit_r] && rec_in_done_r[rec_emit_r] &&
      rec_settled[rec_emit_r] && !rec_key_wait_r[rec_emit_r];

  vb_inline_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (i_out_wr_valid),
      .i_wr_part    (ring_part_r[ring_t'(i_out_wr_slot-out_t'(OUT_SLOTS))]),
      .i_wr_block   (i_out_wr_block),
      .i_wr_data    (i_out_wr_data),
      .i_start_valid(start_valid),
      .o_start_ready(start_ready),
      .i_start_ok   (rec_status_r[rec_emit_r] == ST_OK),
      .i_start_4k   (rec_4k_r[rec_emit_r]),
      .i_start_parts(rec_ring_r[rec_emit_r]),
      .o_part_free  (space_free),
      .i_head_status(rec_status_r[rec_head_r]),
      .o_present    (present),
      .o_pop        (pop),
      .o_out_tvalid (o_out_tvalid),
      .i_out_tready (i_out_tready),
      .o_out_tdata  (o_out_tdata),
      .o_out_tlast  (o_out_tlast),
      .o_out_tuser  (o_out_tuser)
  );

  // key interlock and tenant busy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_free_busy <= 1'b0;
      o_tenant_busy <= '0;
      o_idle <= 1'b1;
    end else begin
      o_free_busy <= 1'b0;
      for (int r = 0; r < RECORDS; r++) begin
        if (i_free_query_valid && rec_key_live[r] && rec_slot_r[r] == i_free_query_slot) begin
          o_free_busy <= 1'b1;
        end
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        o_tenant_busy[t] <= 1'b0;
        for (int r = 0; r < RECORDS; r++) begin
          if (rec_valid_r[r] && rec_tenant_r[r] == tenant_t'(t) && rec_open_r[r] != '0) begin
            o_tenant_busy[t] <= 1'b1;
          end
        end
      end
      o_idle <= (rec_count_r == '0) && !in_active_r && !in_drop_r;
    end
  end

`ifndef SYNTHESIS
  // cycles since the reset, for the checks that look back
  int unsigned up_cycles;

  vb_up_cycles #(
      .LOOK_BACK(1)
  ) u_up_cycles (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_up_cycles(up_cycles)
  );

  ring_t ring_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_head_r <= '0;
    end else if (i_out_done_valid) begin
      ring_head_r <= ring_head_r + 1'b1;
    end
  end

  a_entry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_push |-> entry_ready);
  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> o_offer_valid);
  a_ring_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ring_count_r) <= RING_SLOTS);
  a_space_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(space_count_r) <= OUT_PARTS && space_count_r >= SPACE_COUNT_W'(ring_count_r));
  a_done_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_done_valid |-> done_ring == ring_head_r && ring_count_r != '0);
  a_done_mine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_done_valid |-> 32'(i_out_done.slot) >= OUT_SLOTS);
  a_write_mine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_wr_valid |-> 32'(i_out_wr_slot) >= OUT_SLOTS);
  a_done_in_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_out_done_valid |-> rec_valid_r[done_record] && rec_engine_r[done_record] != '0);
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_record |-> !rec_valid_r[rec_tail_r]);
  a_part_record_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_valid |-> rec_valid_r[entry_head.record]);
  a_adm_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_adm_rsp_valid == adm_pend_r[ADM_LATENCY-1]);
  a_parts_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid_r |-> part_held[fill_part_r]);
  a_presented_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_tvalid && !i_out_tready |=> $stable(
      o_out_tdata
  ) && $stable(
      o_out_tuser
  ) && $stable(
      o_out_tlast
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_tready && !o_out_tvalid);
  // ownership of inline keys, the twin of the record lemma of the formal harness
  a_pin_latched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid |-> o_offer_tenant == rec_tenant_r[entry_head.record] &&
      o_offer_slot == rec_slot_r[entry_head.record] && rec_key_good_r[entry_head.record] &&
      rec_key_live[entry_head.record]);
  a_pin_as_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_cycles >= 1 && i_grant_valid |-> $past(
      o_offer_valid
  ) && $past(
      o_offer_slot
  ) == o_offer_slot && $past(
      o_offer_tenant
  ) == o_offer_tenant);
  a_chunk_latched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_valid |-> o_chunk.tenant == rec_tenant_r[record_t'(o_chunk.job)] &&
      o_chunk.key_slot == rec_slot_r[record_t'(o_chunk.job)] &&
      rec_key_live[record_t'(o_chunk.job)]);
  a_output_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_valid && start_ready |-> rec_emit_r != rec_head_r || rec_count_r != '0);
`endif

endmodule
