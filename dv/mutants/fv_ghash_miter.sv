module fv_ghash_miter
  import vb_pkg::*;
  import vb_ghash_pkg::*;
#(
    parameter int unsigned NUM_STREAMS = 2
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_valid,
    input stream_t  i_stream,
    input kind_e    i_kind,
    input block_t   i_block,
    input logic     i_start,
    input block_t   i_h,
    input block_t   i_ek_j0,
    input logic     i_end,
    input logic     i_decrypt,
    input tag_len_t i_tag_len,
    input block_t   i_expected_tag
);

  // one set of outputs per copy
  typedef struct packed {
    logic    tag_valid;
    stream_t tag_stream;
    logic    tag_decrypt;
    block_t  tag;
    logic    tag_fail;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  vb_ghash #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_original (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_stream      (i_stream),
      .i_kind        (i_kind),
      .i_block       (i_block),
      .i_start       (i_start),
      .i_h           (i_h),
      .i_ek_j0       (i_ek_j0),
      .i_end         (i_end),
      .i_decrypt     (i_decrypt),
      .i_tag_len     (i_tag_len),
      .i_expected_tag(i_expected_tag),
      .o_tag_valid   (original.tag_valid),
      .o_tag_stream  (original.tag_stream),
      .o_tag_decrypt (original.tag_decrypt),
      .o_tag         (original.tag),
      .o_tag_fail    (original.tag_fail)
  );

  vb_ghash_mutant #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_stream      (i_stream),
      .i_kind        (i_kind),
      .i_block       (i_block),
      .i_start       (i_start),
      .i_h           (i_h),
      .i_ek_j0       (i_ek_j0),
      .i_end         (i_end),
      .i_decrypt     (i_decrypt),
      .i_tag_len     (i_tag_len),
      .i_expected_tag(i_expected_tag),
      .o_tag_valid   (mutant.tag_valid),
      .o_tag_stream  (mutant.tag_stream),
      .o_tag_decrypt (mutant.tag_decrypt),
      .o_tag         (mutant.tag),
      .o_tag_fail    (mutant.tag_fail)
  );

  // every register and RAM word of both copies, but the write bypass valid
  logic same_state;
  logic same_write_valid;

  assign same_state =
      (u_original.beat_valid_r == u_mutant.beat_valid_r) &&
      (u_original.beat_stream_r == u_mutant.beat_stream_r) &&
      (u_original.beat_start_r == u_mutant.beat_start_r) &&
      (u_original.beat_end_r == u_mutant.beat_end_r) &&
      (u_original.beat_decrypt_r == u_mutant.beat_decrypt_r) &&
      (u_original.beat_tag_len_r == u_mutant.beat_tag_len_r) &&
      (u_original.beat_block_r == u_mutant.beat_block_r) &&
      (u_original.beat_h_operand_r == u_mutant.beat_h_operand_r) &&
      (u_original.beat_tag_seed_r == u_mutant.beat_tag_seed_r) &&
      (u_original.last_beat_valid_r == u_mutant.last_beat_valid_r) &&
      (u_original.last_beat_stream_r == u_mutant.last_beat_stream_r) &&
      (u_original.last_beat_state_r == u_mutant.last_beat_state_r) &&
      (u_original.last_write_stream_r == u_mutant.last_write_stream_r) &&
      (u_original.last_write_lane_r == u_mutant.last_write_lane_r) &&
      (u_original.last_write_data_r == u_mutant.last_write_data_r) &&
      (u_original.tag_valid_r == u_mutant.tag_valid_r) &&
      (u_original.tag_stream_r == u_mutant.tag_stream_r) &&
      (u_original.tag_decrypt_r == u_mutant.tag_decrypt_r) &&
      (u_original.tag_r == u_mutant.tag_r) &&
      (u_original.tag_fail_r == u_mutant.tag_fail_r) &&
      (u_original.u_mul.split_valid_r == u_mutant.u_mul.split_valid_r) &&
      (u_original.u_mul.low_r == u_mutant.u_mul.low_r) &&
      (u_original.u_mul.high_r == u_mutant.u_mul.high_r) &&
      (u_original.u_mul.middle_r == u_mutant.u_mul.middle_r) &&
      (u_original.u_mul.split_user_r == u_mutant.u_mul.split_user_r) &&
      (u_original.u_mul.product_valid_r == u_mutant.u_mul.product_valid_r) &&
      (u_original.u_mul.product_r == u_mutant.u_mul.product_r) &&
      (u_original.u_mul.product_user_r == u_mutant.u_mul.product_user_r) &&
      (u_original.u_key_ram.g_flops.mem_r == u_mutant.u_key_ram.g_flops.mem_r) &&
      (u_original.u_key_ram.g_flops.rdata_r == u_mutant.u_key_ram.g_flops.rdata_r) &&
      (u_original.u_state_ram.g_flops.mem_r == u_mutant.u_state_ram.g_flops.mem_r) &&
      (u_original.u_state_ram.g_flops.rdata_r == u_mutant.u_state_ram.g_flops.rdata_r) &&
      (u_original.g_lane[0].u_lane_ram.g_flops.mem_r ==
       u_mutant.g_lane[0].u_lane_ram.g_flops.mem_r) &&
      (u_original.g_lane[0].u_lane_ram.g_flops.rdata_r ==
       u_mutant.g_lane[0].u_lane_ram.g_flops.rdata_r) &&
      (u_original.g_lane[1].u_lane_ram.g_flops.mem_r ==
       u_mutant.g_lane[1].u_lane_ram.g_flops.mem_r) &&
      (u_original.g_lane[1].u_lane_ram.g_flops.rdata_r ==
       u_mutant.g_lane[1].u_lane_ram.g_flops.rdata_r);
  assign same_write_valid = (u_original.last_write_valid_r == u_mutant.last_write_valid_r);

  // reset at the first edge
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Both copies power up with the same contents, so that storage without a
  // reset (RAM words, beat and product data) cannot tell them apart on its own.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (same_state);
      assume (same_write_valid);
    end
  end

  // The bypass valid differs only in the cycle after a reset edge, when no
  // beat is valid, so neither copy folds a lane value and the multiplier
  // data, which loads only with a valid beat, stays equal.
  a_same_outputs :
  assert property (@(posedge i_clk) original == mutant);
  a_same_state :
  assert property (@(posedge i_clk) same_state);
  a_write_valid_apart_without_beat :
  assert property (@(posedge i_clk) same_write_valid || !u_original.beat_valid_r);

endmodule
