module vb_mode_order_sva
  import vb_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES     = 64,
    parameter  int unsigned INLINE         = 0,
    parameter  int unsigned PIPE_INDEX     = 0,
    localparam int unsigned NUM_STREAMS    = NUM_QUEUES + INLINE,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int unsigned DEPTH          = LAND_SLOTS,
    localparam int unsigned DEPTH_W        = LAND_W
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_chunk_valid,
    input chunk_t                      i_chunk,
    input logic                        i_chunk_inline,
    input slot_t                       i_issue,
    input logic                        i_wr_valid,
    input out_t                        i_wr_slot,
    input logic      [OUT_BLOCK_W-1:0] i_wr_block,
    input logic                        i_done_valid,
    input out_done_t                   i_done
);

  localparam int unsigned COUNT_W = DEPTH_W + 1;
  localparam int unsigned SLOTS = 2 ** OUT_W;

  typedef logic [DEPTH_W-1:0] index_t;
  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;
  typedef logic [COUNT_W-1:0] count_t;

  // chunk fields every pipe slot of the chunk carries
  typedef struct packed {
    job_t      job;
    key_slot_t key_slot;
  } chunk_id_t;

  // accepted chunks, by stream in acceptance order
  chunk_id_t                       open_r        [NUM_STREAMS] [DEPTH];
  index_t                          open_head_r   [NUM_STREAMS];
  count_t                          open_count_r  [NUM_STREAMS];

  // chunks past the pipe input, by stream in end order, named by output slot
  out_t                            ended_r       [NUM_STREAMS] [DEPTH];
  index_t                          ended_head_r  [NUM_STREAMS];
  count_t                          ended_count_r [NUM_STREAMS];

  // the head chunk at the pipe input
  logic          [NUM_STREAMS-1:0] started_r;
  out_t                            started_out_r [NUM_STREAMS];
  logic          [OUT_BLOCK_W-1:0] issued_r      [NUM_STREAMS];

  // output slots
  logic          [      SLOTS-1:0] slot_ended_r;
  logic          [OUT_BLOCK_W-1:0] slot_written_r[      SLOTS];
  logic          [      SLOTS-1:0] slot_done_r;
  stream_index_t                   slot_stream_r [      SLOTS];

  logic                            accept;
  stream_index_t                   accept_stream;
  logic                            accept_known;
  logic                            pipe_valid;
  stream_index_t                   pipe_stream;
  chunk_id_t                       pipe_id;
  chunk_id_t                       head_id;
  logic                            pipe_counted;
  logic                            pipe_first;
  stream_index_t                   done_stream;
  out_t                            done_expected;

  assign accept = i_chunk_valid && i_chunk.pipe == pipe_t'(PIPE_INDEX);
  assign accept_stream = i_chunk_inline ? stream_index_t'(NUM_QUEUES) :
      stream_index_t'(i_chunk.queue);
  assign accept_known = i_chunk_inline || 32'(i_chunk.queue) < NUM_QUEUES;
  assign pipe_valid = i_issue.valid && 32'(i_issue.stream) < NUM_STREAMS;
  assign pipe_stream = stream_index_t'(i_issue.stream);
  assign pipe_id = '{job: i_issue.job, key_slot: i_issue.key_slot};
  assign head_id = open_r[pipe_stream][open_head_r[pipe_stream]];
  assign pipe_first = !started_r[pipe_stream];
  // block numbers are checked for the modes whose data blocks fill the output slot in order
  assign pipe_counted = i_issue.kind == KIND_DATA && !i_issue.discard &&
      i_issue.mode inside {MODE_ECB, MODE_CBC, MODE_CTR};
  assign done_stream = slot_stream_r[i_done.slot];
  assign done_expected = ended_r[done_stream][ended_head_r[done_stream]];

  // acceptance and pipe input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        open_head_r[s] <= '0;
        open_count_r[s] <= '0;
        ended_head_r[s] <= '0;
        ended_count_r[s] <= '0;
        issued_r[s] <= '0;
        started_out_r[s] <= '0;
      end
      started_r <= '0;
    end else begin
      if (accept && accept_known) begin
        open_r[accept_stream][index_t'(open_head_r[accept_stream] + open_count_r[accept_stream])] <=
            '{
            job: i_chunk.job,
            key_slot: i_chunk.key_slot
        };
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        open_count_r[s] <= open_count_r[s] +
            count_t'(accept && accept_known && accept_stream == stream_index_t'(s)) -
            count_t'(pipe_valid && i_issue.chunk_last && pipe_stream == stream_index_t'(s));
        ended_count_r[s] <= ended_count_r[s] +
            count_t'(pipe_valid && i_issue.chunk_last && pipe_stream == stream_index_t'(s)) -
            count_t'(i_done_valid && done_stream == stream_index_t'(s));
      end
      if (pipe_valid) begin
        started_r[pipe_stream] <= !i_issue.chunk_last;
        started_out_r[pipe_stream] <= i_issue.out_slot;
        if (pipe_counted) issued_r[pipe_stream] <= issued_r[pipe_stream] + 1'b1;
        if (i_issue.chunk_last) begin
          issued_r[pipe_stream] <= '0;
          open_head_r[pipe_stream] <= open_head_r[pipe_stream] + 1'b1;
          ended_r[pipe_stream][index_t'(ended_head_r[pipe_stream] +
                                        ended_count_r[pipe_stream])] <= i_issue.out_slot;
        end
      end
      if (i_done_valid) begin
        ended_head_r[done_stream] <= ended_head_r[done_stream] + 1'b1;
      end
    end
  end

  // output slots, from the first pipe slot of a chunk to the hand-over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_ended_r <= '0;
      slot_done_r  <= '1;
      for (int o = 0; o < SLOTS; o++) begin
        slot_written_r[o] <= '0;
        slot_stream_r[o]  <= '0;
      end
    end else begin
      if (pipe_valid && pipe_first) begin
        slot_done_r[i_issue.out_slot] <= 1'b0;
        slot_ended_r[i_issue.out_slot] <= 1'b0;
        slot_written_r[i_issue.out_slot] <= '0;
      end
      if (pipe_valid && i_issue.chunk_last) begin
        slot_ended_r[i_issue.out_slot]  <= 1'b1;
        slot_stream_r[i_issue.out_slot] <= pipe_stream;
      end
      if (i_wr_valid) begin
        slot_written_r[i_wr_slot] <= slot_written_r[i_wr_slot] + 1'b1;
      end
      if (i_done_valid) begin
        slot_done_r[i_done.slot] <= 1'b1;
      end
    end
  end

  // a pipe slot belongs to the oldest open chunk of its stream and keeps its output slot
  a_pipe_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_valid |-> open_count_r[pipe_stream] != '0 && i_issue.job == head_id.job &&
      i_issue.key_slot == head_id.key_slot);
  a_pipe_out_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_valid |-> (pipe_first ? slot_done_r[i_issue.out_slot] :
      i_issue.out_slot == started_out_r[pipe_stream]));
  // data blocks enter in order, each once
  a_pipe_block_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_valid && pipe_counted |-> i_issue.out_block == issued_r[pipe_stream]);
  // writes fill an output slot in order while its chunk is open
  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> !slot_done_r[i_wr_slot] &&
      i_wr_block == slot_written_r[i_wr_slot]);
  // one hand-over per chunk, after its end and in end order within the stream
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> slot_ended_r[i_done.slot] && !slot_done_r[i_done.slot] &&
      ended_count_r[done_stream] != '0 && done_expected == i_done.slot);
  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> accept_known && 32'(open_count_r[accept_stream]) < DEPTH);

endmodule
