module vb_dma_rd
  import vb_pkg::*;
  import vb_dma_pkg::*;
#(
    parameter int unsigned NUM_PIPES = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // chunks
    input  logic                         i_chunk_valid,
    input  chunk_t                       i_chunk,
    // control reads
    input  logic                         i_cr_req_valid,
    output logic                         o_cr_req_ready,
    input  ctrl_tag_t                    i_cr_req_tag,
    input  addr_t                        i_cr_req_addr,
    input  logic       [            3:0] i_cr_req_beats,
    output logic                         o_cr_rsp_valid,
    output ctrl_tag_t                    o_cr_rsp_tag,
    output beat_t                        o_cr_rsp_data,
    output logic                         o_cr_rsp_last,
    output axi_resp_e                    o_cr_rsp_resp,
    // read address and data channels
    output logic                         o_m_arvalid,
    input  logic                         i_m_arready,
    output logic       [   AXI_ID_W-1:0] o_m_arid,
    output addr_t                        o_m_araddr,
    output logic       [  AXI_LEN_W-1:0] o_m_arlen,
    input  logic                         i_m_rvalid,
    output logic                         o_m_rready,
    input  logic       [   AXI_ID_W-1:0] i_m_rid,
    input  beat_t                        i_m_rdata,
    input  logic       [            1:0] i_m_rresp,
    input  logic                         i_m_rlast,
    // landing buffer writes
    output logic       [  NUM_PIPES-1:0] o_land_wr_valid,
    output land_t                        o_land_wr_slot,
    output logic       [LAND_WORD_W-1:0] o_land_wr_word,
    output beat_t                        o_land_wr_data,
    // landed chunks
    output logic       [  NUM_PIPES-1:0] o_land_valid,
    output land_t                        o_land_slot      [NUM_PIPES],
    output status_e                      o_land_status    [NUM_PIPES],
    // payload beats in flight leave room for another burst
    output logic                         o_read_room,
    // read tag release
    output logic                         o_tag_free_valid,
    output tenant_t                      o_tag_free_tenant,
    output read_tag_t                    o_tag_free_id,
    // unexpected beats
    output logic                         o_log_valid,
    output log_event_t                   o_log
);

  localparam int unsigned TAGS_PER_PIPE = DATA_READ_TAGS / NUM_PIPES;
  localparam int unsigned PIPE_SHIFT = $clog2(TAGS_PER_PIPE);
  localparam int unsigned AR_W = AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam logic [AXI_ID_W-CTRL_TAG_W-1:0] CTRL_ID_HIGH = CTRL_ID_BASE[AXI_ID_W-1:CTRL_TAG_W];

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    addr_t                addr;
    logic [AXI_LEN_W-1:0] len;
  } ar_t;

  // chunk stage
  logic                                 chunk_valid_r;
  chunk_t                               chunk_r;
  logic        [LANE_W+CHUNK_LEN_W-1:0] chunk_end;
  read_burst_t                          chunk_burst;
  logic                                 burst_push;
  logic                                 burst_ready;

  // per-tag state
  logic        [    DATA_READ_TAGS-1:0] tag_busy_r;
  land_t                                tag_slot_r         [DATA_READ_TAGS];
  tenant_t                              tag_tenant_r       [DATA_READ_TAGS];
  logic        [       LAND_WORD_W-1:0] tag_word_r         [DATA_READ_TAGS];
  logic        [    DATA_READ_TAGS-1:0] tag_error_r;
  logic        [    DATA_READ_TAGS-1:0] tag_decerr_r;
  logic        [    CTRL_READ_TAGS-1:0] ctrl_busy_r;

  // address channel
  logic                                 burst_valid;
  read_burst_t                          burst;
  logic                                 burst_pop;
  logic                                 ctrl_valid;
  ctrl_burst_t                          ctrl_in;
  ctrl_burst_t                          ctrl;
  logic                                 ctrl_pop;
  logic        [                   1:0] ar_grant;
  logic                                 ar_any;
  logic                                 ar_ready;
  logic                                 ar_push;
  ar_t                                  ar_in;
  ar_t                                  ar_out;
  logic                                 ar_fire;
  logic        [          AXI_ID_W-1:0] ar_id;
  logic                                 unused_grant_index;

  // data beat stage
  logic                                 beat_valid_r;
  logic        [          AXI_ID_W-1:0] beat_id_r;
  beat_t                                beat_data_r;
  logic        [                   1:0] beat_resp_r;
  logic                                 beat_last_r;
  read_tag_t                            beat_tag;
  ctrl_tag_t                            beat_ctrl_tag;
  logic                                 data_hit;
  logic                                 ctrl_hit;
  logic                                 stray;
  pipe_t                                beat_pipe;
  land_t                                beat_slot_r;
  logic        [       LAND_WORD_W-1:0] beat_word_r;
  logic        [       LAND_WORD_W-1:0] beat_word_next;
  read_tag_t                            arriving_tag;
  logic        [       LAND_WORD_W-1:0] arriving_word;
  logic                                 burst_error;
  logic                                 burst_decerr;
  status_e                              burst_status;
  logic                                 burst_done;

  // payload beats in flight
  logic        [      READ_BEATS_W-1:0] read_beats_r;
  logic        [      READ_BEATS_W-1:0] read_beats_nxt;
  logic                                 read_room_r;

  // landing events
  logic        [         NUM_PIPES-1:0] land_valid_r;
  land_t                                land_slot_r        [     NUM_PIPES];
  status_e                              land_status_r      [     NUM_PIPES];
  logic                                 tag_free_valid_r;
  tenant_t                              tag_free_tenant_r;
  read_tag_t                            tag_free_id_r;
  logic                                 log_valid_r;
  logic        [          AXI_ID_W-1:0] log_id_r;

  // chunk stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
    end else begin
      chunk_valid_r <= i_chunk_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chunk_valid) begin
      chunk_r <= i_chunk;
    end
  end

  // beats cover the 32-byte aligned range of the chunk
  assign chunk_end = (LANE_W + CHUNK_LEN_W)'(chunk_r.addr[LANE_W-1:0]) +
      (LANE_W + CHUNK_LEN_W)'(chunk_r.len) - 1'b1;
  assign chunk_burst.tag = chunk_r.tag;
  assign chunk_burst.line = chunk_r.addr[ADDR_W-1:BEAT_SHIFT];
  assign chunk_burst.len = READ_LEN_W'(chunk_end >> BEAT_SHIFT);
  assign burst_push = chunk_valid_r && chunk_r.has_tag;

  vb_dma_ram_fifo #(
      .DEPTH(DATA_READ_TAGS),
      .WIDTH($bits(read_burst_t))
  ) u_burst_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(burst_push),
      .o_ready(burst_ready),
      .i_data (chunk_burst),
      .o_valid(burst_valid),
      .i_ready(burst_pop),
      .o_data (burst)
  );

  // control read requests
  assign ctrl_in.tag   = i_cr_req_tag;
  assign ctrl_in.addr  = i_cr_req_addr;
  assign ctrl_in.beats = i_cr_req_beats;

  vb_skid #(
      .WIDTH($bits(ctrl_burst_t))
  ) u_ctrl_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cr_req_valid),
      .o_ready(o_cr_req_ready),
      .i_data (ctrl_in),
      .o_valid(ctrl_valid),
      .i_ready(ctrl_pop),
      .o_data (ctrl)
  );

  // round robin between control and data reads
  vb_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        ({burst_valid, ctrl_valid}),
      .i_advance    (ar_ready),
      .o_grant      (ar_grant),
      .o_grant_index(unused_grant_index),
      .o_valid      (ar_any)
  );

  assign ar_push   = ar_any && ar_ready;
  assign ctrl_pop  = ar_grant[0] && ar_ready;
  assign burst_pop = ar_grant[1] && ar_ready;

  always_comb begin
    if (ar_grant[0]) begin
      ar_in.id   = CTRL_ID_BASE | AXI_ID_W'(ctrl.tag);
      ar_in.addr = ctrl.addr;
      ar_in.len  = AXI_LEN_W'(ctrl.beats - 1'b1);
    end else begin
      ar_in.id   = AXI_ID_W'(burst.tag);
      ar_in.addr = {burst.line, BEAT_SHIFT'(0)};
      ar_in.len  = AXI_LEN_W'(burst.len);
    end
  end

  vb_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_push),
      .o_ready(ar_ready),
      .i_data (ar_in),
      .o_valid(o_m_arvalid),
      .i_ready(i_m_arready),
      .o_data (ar_out)
  );

  assign o_m_arid   = ar_out.id;
  assign o_m_araddr = ar_out.addr;
  assign o_m_arlen  = ar_out.len;
  assign ar_fire    = o_m_arvalid && i_m_arready;
  assign ar_id      = ar_out.id;

  // data beats are registered before the tag lookup
  assign o_m_rready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_m_rvalid;
    end
  end

  // The landing slot and word of an arriving beat are looked up as the beat
  // is registered, because they drive the address pins of every landing
  // buffer bank. A beat of the tag the current beat advances takes the
  // advanced word. The slot of a tag is written when its burst is queued,
  // before its address is sent, so it needs no such bypass.
  assign arriving_tag = read_tag_t'(i_m_rid);
  assign beat_word_next = beat_last_r ? '0 : beat_word_r + 1'b1;
  assign arriving_word = (data_hit && (beat_tag == arriving_tag)) ? beat_word_next :
      tag_word_r[arriving_tag];

  always_ff @(posedge i_clk) begin
    if (i_m_rvalid) begin
      beat_id_r   <= i_m_rid;
      beat_data_r <= i_m_rdata;
      beat_resp_r <= i_m_rresp;
      beat_last_r <= i_m_rlast;
      beat_word_r <= arriving_word;
      beat_slot_r <= tag_slot_r[arriving_tag];
    end
  end

  assign beat_tag = read_tag_t'(beat_id_r);
  assign beat_ctrl_tag = ctrl_tag_t'(beat_id_r);
  assign data_hit = beat_valid_r && !beat_id_r[AXI_ID_W-1] && tag_busy_r[beat_tag];
  assign ctrl_hit = beat_valid_r && (beat_id_r[AXI_ID_W-1:CTRL_TAG_W] == CTRL_ID_HIGH) &&
      ctrl_busy_r[beat_ctrl_tag];
  assign stray = beat_valid_r && !data_hit && !ctrl_hit;

  assign beat_pipe = pipe_t'({1'b0, beat_tag} >> PIPE_SHIFT);
  assign burst_done = data_hit && beat_last_r;

  // the first error beat of a burst decides its status
  always_comb begin
    burst_error  = tag_error_r[beat_tag];
    burst_decerr = tag_decerr_r[beat_tag];
    if (!burst_error && beat_resp_r[1]) begin
      burst_error  = 1'b1;
      burst_decerr = beat_resp_r[0];
    end
    if (!burst_error) begin
      burst_status = ST_OK;
    end else if (burst_decerr) begin
      burst_status = ST_READ_DECERR;
    end else begin
      burst_status = ST_READ_SLVERR;
    end
  end

  // landing buffer write, the whole beat into word k of the slot
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_land_write
    assign o_land_wr_valid[p] = data_hit && (beat_pipe == pipe_t'(p));
  end

  assign o_land_wr_slot = beat_slot_r;
  assign o_land_wr_word = beat_word_r;
  assign o_land_wr_data = beat_data_r;

  // per-tag state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_busy_r   <= '0;
      ctrl_busy_r  <= '0;
      tag_error_r  <= '0;
      tag_decerr_r <= '0;
      for (int t = 0; t < DATA_READ_TAGS; t++) begin
        tag_word_r[t] <= '0;
      end
    end else begin
      if (ar_fire && !ar_id[AXI_ID_W-1]) begin
        tag_busy_r[read_tag_t'(ar_id)] <= 1'b1;
      end
      if (ar_fire && ar_id[AXI_ID_W-1]) begin
        ctrl_busy_r[ctrl_tag_t'(ar_id)] <= 1'b1;
      end
      if (ctrl_hit && beat_last_r) begin
        ctrl_busy_r[beat_ctrl_tag] <= 1'b0;
      end
      if (data_hit) begin
        tag_word_r[beat_tag]   <= beat_word_next;
        tag_error_r[beat_tag]  <= beat_last_r ? 1'b0 : burst_error;
        tag_decerr_r[beat_tag] <= beat_last_r ? 1'b0 : burst_decerr;
        if (beat_last_r) begin
          tag_busy_r[beat_tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_push) begin
      tag_slot_r[chunk_r.tag]   <= chunk_r.land;
      tag_tenant_r[chunk_r.tag] <= chunk_r.tenant;
    end
  end

  // Beats count from the burst's entry into the queue until they arrive. The
  // room flag is registered, so a grant in the cycles before a burst is
  // counted can pass the limit by a few bursts.
  assign read_beats_nxt = read_beats_r + (burst_push ? READ_BEATS_W'(chunk_burst.len) + 1'b1 : '0)
      - READ_BEATS_W'(data_hit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_beats_r <= '0;
      read_room_r  <= 1'b1;
    end else begin
      read_beats_r <= read_beats_nxt;
      read_room_r  <= 32'(read_beats_nxt) + READ_BURST_BEATS <= READ_BEATS_MAX;
    end
  end

  assign o_read_room = read_room_r;

  // landing events
  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_land
    logic burst_lands;

    assign burst_lands = burst_done && (beat_pipe == pipe_t'(p));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        land_valid_r[p] <= 1'b0;
      end else begin
        land_valid_r[p] <= burst_lands;
      end
    end

    always_ff @(posedge i_clk) begin
      if (burst_lands) begin
        land_slot_r[p]   <= beat_slot_r;
        land_status_r[p] <= burst_status;
      end
    end

    assign o_land_valid[p]  = land_valid_r[p] && i_rst_n;
    assign o_land_slot[p]   = land_slot_r[p];
    assign o_land_status[p] = land_status_r[p];
  end

  // releases and log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_free_valid_r <= 1'b0;
      log_valid_r <= 1'b0;
    end else begin
      tag_free_valid_r <= burst_done;
      log_valid_r <= stray;
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_done) begin
      tag_free_tenant_r <= tag_tenant_r[beat_tag];
      tag_free_id_r <= beat_tag;
    end
    if (stray) begin
      log_id_r <= beat_id_r;
    end
  end

  assign o_tag_free_valid = tag_free_valid_r && i_rst_n;
  assign o_tag_free_tenant = tag_free_tenant_r;
  assign o_tag_free_id = tag_free_id_r;

  assign o_log_valid = log_valid_r && i_rst_n;
  assign o_log.code = LOG_UNEXPECTED_R;
  assign o_log.queue = '0;
  assign o_log.detail = 16'(log_id_r);

  // control beats go straight out, vb_desc has room for them
  assign o_cr_rsp_valid = ctrl_hit && i_rst_n;
  assign o_cr_rsp_tag = beat_ctrl_tag;
  assign o_cr_rsp_data = beat_data_r;
  assign o_cr_rsp_last = beat_last_r;
  assign o_cr_rsp_resp = axi_resp_e'(beat_resp_r);

  // chunk fields the read engine does not use
  logic unused_chunk;
  assign unused_chunk = ^{chunk_r.job, chunk_r.queue, chunk_r.entry, chunk_r.key_slot,
                          chunk_r.section, chunk_r.section_last, chunk_r.first, chunk_r.last,
                          chunk_r.pipe, chunk_r.express};

`ifndef SYNTHESIS
  logic [READ_LEN_W-1:0] tag_len_r[DATA_READ_TAGS];

  always_ff @(posedge i_clk) begin
    if (burst_push) begin
      tag_len_r[chunk_r.tag] <= chunk_burst.len;
    end
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_chunk_valid, i_m_rvalid, i_m_arready, i_cr_req_valid}
  ));
  a_chunk_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chunk_valid |-> !$isunknown(
      {i_chunk.pipe, i_chunk.has_tag, i_chunk.tag, i_chunk.land, i_chunk.addr, i_chunk.len}
  ));
  a_chunk_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid |-> 32'(i_chunk.pipe) < NUM_PIPES);
  a_chunk_tag_of_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid && i_chunk.has_tag |-> 32'(i_chunk.tag >> PIPE_SHIFT) == 32'(i_chunk.pipe));
  a_chunk_tag_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_push |-> !tag_busy_r[chunk_r.tag]);
  a_chunk_fits_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_push |-> chunk_r.len != '0 && 32'(chunk_r.addr[LANE_W-1:0]) + 32'(chunk_r.len) <=
      CHUNK_MAX_BYTES);
  a_chunk_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_push |-> 32'(chunk_r.addr[11:0]) + 32'(chunk_r.len) <= PAGE_BYTES);
  a_zero_chunk_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chunk_valid_r && !chunk_r.has_tag |-> chunk_r.len == '0);
  a_burst_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_push |-> burst_ready);
  a_ctrl_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cr_req_valid |-> i_cr_req_beats >= 4'd1 && i_cr_req_beats <= 4'd8);
  a_ctrl_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cr_req_valid |-> 32'(i_cr_req_addr[11:BEAT_SHIFT]) + 32'(i_cr_req_beats) <=
      PAGE_BYTES / BEAT_BYTES);
  a_ctrl_tag_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_fire && ar_id[AXI_ID_W-1] |-> !ctrl_busy_r[ctrl_tag_t'(ar_id)]);
  a_beat_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_hit |-> beat_word_r == tag_word_r[beat_tag]);
  a_beat_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_hit |-> beat_slot_r == tag_slot_r[beat_tag]);
  a_read_beat_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_hit && !beat_last_r |-> beat_word_r < tag_len_r[beat_tag]);
  a_read_beats_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_hit |-> read_beats_r != '0);
  a_read_beats_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(read_beats_r) <= DATA_READ_TAGS * READ_BURST_BEATS);
  a_read_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_hit && beat_last_r |-> beat_word_r == tag_len_r[beat_tag]);
`endif

endmodule
