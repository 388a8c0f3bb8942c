module vb_ghash
  import vb_pkg::*;
  import vb_ghash_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS    = MAX_QUEUES + 1,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    // blocks
    input  logic     i_valid,
    input  stream_t  i_stream,
    // the kind is checked by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  kind_e    i_kind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  block_t   i_block,
    // stream start
    input  logic     i_start,
    input  block_t   i_h,
    input  block_t   i_ek_j0,
    // stream end
    input  logic     i_end,
    input  logic     i_decrypt,
    input  tag_len_t i_tag_len,
    input  block_t   i_expected_tag,
    // tag
    output logic     o_tag_valid,
    output stream_t  o_tag_stream,
    output logic     o_tag_decrypt,
    output block_t   o_tag,
    output logic     o_tag_fail
);

  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;

  localparam int unsigned LANES = 2;
  localparam int unsigned STREAM_KEY_W = $bits(stream_key_t);
  localparam int unsigned STATE_W = $bits(lane_state_t);
  localparam int unsigned FOLD_INFO_W = $bits(fold_t);

  // input
  logic                             read;
  logic                             state_write;
  logic                             lane_write;
  stream_index_t                    in_index;
  block_t                           h_square;
  stream_key_t                      key_wdata;
  block_t                           h_operand;
  block_t                           tag_seed;

  // fold
  logic          [STREAM_KEY_W-1:0] key_rdata;
  stream_key_t                      key;
  logic          [     STATE_W-1:0] state_rdata;
  lane_state_t                      state;
  lane_state_t                      state_nxt;
  logic                             state_bypass;
  lane_t                            lane;
  logic          [       LANES-1:0] live;
  block_t                           lane_rdata          [LANES];
  block_t                           lane_value          [LANES];
  block_t                           accumulator;
  block_t                           other;
  block_t                           operand_a;
  block_t                           operand_b;
  fold_t                            fold;

  // product
  logic                             product_valid;
  block_t                           product;
  logic          [ FOLD_INFO_W-1:0] product_info_bits;
  fold_t                            product_info;
  stream_index_t                    product_index;
  block_t                           difference;

  // registers
  logic                             beat_valid_r;
  stream_t                          beat_stream_r;
  logic                             beat_start_r;
  logic                             beat_end_r;
  logic                             beat_decrypt_r;
  tag_len_t                         beat_tag_len_r;
  block_t                           beat_block_r;
  block_t                           beat_h_operand_r;
  block_t                           beat_tag_seed_r;
  logic                             last_beat_valid_r;
  stream_t                          last_beat_stream_r;
  lane_state_t                      last_beat_state_r;
  logic                             last_write_valid_r;
  stream_t                          last_write_stream_r;
  lane_t                            last_write_lane_r;
  block_t                           last_write_data_r;
  logic                             tag_valid_r;
  stream_t                          tag_stream_r;
  logic                             tag_decrypt_r;
  block_t                           tag_r;
  logic                             tag_fail_r;

  // input stage
  assign read = i_valid && !i_start;
  assign in_index = STREAM_INDEX_W'(i_stream);

  vb_ghash_square u_square (
      .i_value (i_h),
      .o_square(h_square)
  );

  assign key_wdata.h = i_h;
  assign key_wdata.h_square = h_square;
  assign key_wdata.ek_j0 = i_ek_j0;

  // A start block is folded before its key can be read back, so it carries
  // its own operand and E_K(J0) to the fold stage.
  assign h_operand = i_end ? i_h : h_square;
  assign tag_seed = (i_decrypt ? i_expected_tag : '0) ^ (i_start ? i_ek_j0 : '0);

  // The valid registers are unknown until the first reset edge, so no RAM
  // is written while the reset is low.
  assign state_write = beat_valid_r && i_rst_n;
  assign lane_write = product_valid && i_rst_n;

  // per-stream storage
  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(STREAM_KEY_W)
  ) u_key_ram (
      .i_clk  (i_clk),
      .i_we   (i_valid && i_start && i_rst_n),
      .i_waddr(in_index),
      .i_wdata(key_wdata),
      .i_re   (read && i_rst_n),
      .i_raddr(in_index),
      .o_rdata(key_rdata)
  );

  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_we   (state_write && i_rst_n),
      .i_waddr(STREAM_INDEX_W'(beat_stream_r)),
      .i_wdata(state_nxt),
      .i_re   (read && i_rst_n),
      .i_raddr(in_index),
      .o_rdata(state_rdata)
  );

  assign product_index = STREAM_INDEX_W'(product_info.stream);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    vb_ram_1r1w #(
        .DEPTH(NUM_STREAMS),
        .WIDTH(BLOCK_W)
    ) u_lane_ram (
        .i_clk  (i_clk),
        .i_we   (lane_write && (product_info.lane == lane_t'(l)) && i_rst_n),
        .i_waddr(product_index),
        .i_wdata(product),
        .i_re   (read && i_rst_n),
        .i_raddr(in_index),
        .o_rdata(lane_rdata[l])
    );
  end

  // lane state, with the write of the block before bypassed
  assign key = stream_key_t'(key_rdata);
  assign state_bypass = last_beat_valid_r && (last_beat_stream_r == beat_stream_r);
  assign state = state_bypass ? last_beat_state_r : lane_state_t'(state_rdata);

  always_comb begin
    lane = beat_start_r ? 1'b0 : state.next_lane;
    live[0] = !beat_start_r;
    live[1] = !beat_start_r && state.lane1_live;
    state_nxt.next_lane = !lane;
    state_nxt.lane1_live = live[1] || lane;
  end

  // Lane values written in this cycle or the one before are not in the RAM
  // data yet. The newest write of the stream and lane wins, and the live bits
  // drop whatever an earlier stream of the same index left behind.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (product_valid && (product_info.stream == beat_stream_r) &&
          (product_info.lane == lane_t'(l))) begin
        lane_value[l] = product;
      end else if (last_write_valid_r && (last_write_stream_r == beat_stream_r) &&
                   (last_write_lane_r == lane_t'(l))) begin
        lane_value[l] = last_write_data_r;
      end else begin
        lane_value[l] = lane_rdata[l];
      end
      if (!live[l]) begin
        lane_value[l] = '0;
      end
    end
  end

  // fold into the lane, with H at the end and H^2 before
  always_comb begin
    accumulator = lane_value[lane];
    operand_a   = accumulator ^ beat_block_r;
    if (beat_start_r) begin
      operand_b = beat_h_operand_r;
    end else if (beat_end_r) begin
      operand_b = key.h;
    end else begin
      operand_b = key.h_square;
    end
  end

  // The other lane's last product is still in the multiplier when the block
  // before came in the cycle before. The tag stage takes it from the write
  // bypass then.
  always_comb begin
    fold.stream = beat_stream_r;
    fold.lane = lane;
    fold.last = beat_end_r;
    fold.decrypt = beat_decrypt_r;
    fold.tag_len = beat_tag_len_r;
    fold.other_pending = state_bypass && live[!lane];
    other = fold.other_pending ? '0 : lane_value[!lane];
    fold.tag_base = beat_tag_seed_r ^ other ^ (beat_start_r ? '0 : key.ek_j0);
  end

  vb_ghash_mul #(
      .USER_W(FOLD_INFO_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (beat_valid_r),
      .i_a      (operand_a),
      .i_b      (operand_b),
      .i_user   (fold),
      .o_valid  (product_valid),
      .o_product(product),
      .o_user   (product_info_bits)
  );

  assign product_info = fold_t'(product_info_bits);

  // tag under the tag length, compared over all bytes without an early exit
  always_comb begin
    difference = product ^ product_info.tag_base;
    if (product_info.other_pending) begin
      difference = difference ^ last_write_data_r;
    end
    difference = difference & tag_mask(product_info.tag_len);
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r       <= 1'b0;
      last_beat_valid_r  <= 1'b0;
      last_write_valid_r <= 1'b0;
      tag_valid_r        <= 1'b0;
    end else begin
      beat_valid_r       <= i_valid;
      last_beat_valid_r  <= beat_valid_r;
      last_write_valid_r <= product_valid;
      tag_valid_r        <= product_valid && product_info.last;
    end
  end

  // data
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      beat_stream_r    <= i_stream;
      beat_start_r     <= i_start;
      beat_end_r       <= i_end;
      beat_decrypt_r   <= i_decrypt;
      beat_tag_len_r   <= i_tag_len;
      beat_block_r     <= i_block;
      beat_h_operand_r <= h_operand;
      beat_tag_seed_r  <= tag_seed;
    end
    if (beat_valid_r) begin
      last_beat_stream_r <= beat_stream_r;
      last_beat_state_r  <= state_nxt;
    end
    if (product_valid) begin
      last_write_stream_r <= product_info.stream;
      last_write_lane_r   <= product_info.lane;
      last_write_data_r   <= product;
    end
    if (product_valid && product_info.last) begin
      tag_stream_r  <= product_info.stream;
      tag_decrypt_r <= product_info.decrypt;
      tag_r         <= product_info.decrypt ? '0 : difference;
      tag_fail_r    <= product_info.decrypt && (|difference);
    end
  end

  assign o_tag_valid   = tag_valid_r;
  assign o_tag_stream  = tag_stream_r;
  assign o_tag_decrypt = tag_decrypt_r;
  assign o_tag         = tag_r;
  assign o_tag_fail    = tag_fail_r;

`ifndef SYNTHESIS
  logic [NUM_STREAMS-1:0] open_r;
  logic [NUM_STREAMS-1:0] data_seen_r;

  // streams between their start and end blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= '0;
      data_seen_r <= '0;
    end else if (i_valid && (32'(i_stream) < NUM_STREAMS)) begin
      open_r[in_index]      <= !i_end;
      data_seen_r[in_index] <= (data_seen_r[in_index] && !i_start) || (i_kind == KIND_DATA);
    end
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
  a_beat_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_stream, i_kind, i_start, i_end}
  ));
  a_stream_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 32'(i_stream) < NUM_STREAMS);
  a_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_kind inside {KIND_AAD, KIND_DATA, KIND_LEN});
  a_start_before_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_start |-> open_r[in_index]);
  a_end_is_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_end == (i_kind == KIND_LEN));
  a_aad_before_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_start && (i_kind == KIND_AAD) |-> !data_seen_r[in_index]);
  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_start |-> !$isunknown(
      {i_h, i_ek_j0}
  ));
  a_end_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_end |-> !$isunknown(
      {i_decrypt, i_tag_len}
  ));
  a_tag_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_end |-> (32'(i_tag_len) >= 4) && (32'(i_tag_len) <= BLOCK_BYTES));

  // no fold reads a lane whose product is still in the multiplier
  a_lane_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r && $past(
      beat_valid_r
  ) && live[lane] && (fold.stream == $past(
      fold.stream
  )) |-> fold.lane != $past(
      fold.lane
  ));
  a_tag_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_end |-> ##GHASH_LATENCY o_tag_valid);
  a_tag_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_valid |-> $past(
      i_valid && i_end, GHASH_LATENCY
  ));
  a_tag_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tag_valid |-> !(o_tag_fail && !o_tag_decrypt) && (!o_tag_decrypt || (o_tag == '0)));
`endif

endmodule
