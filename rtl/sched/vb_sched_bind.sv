module vb_sched_bind
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned NUM_PIPES  = 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // offers and free lists
    input  logic   [NUM_QUEUES-1:0] i_offer_first,
    input  logic   [NUM_QUEUES-1:0] i_offer_zero,
    input  logic   [NUM_QUEUES-1:0] i_queue_idle,
    input  logic   [ NUM_PIPES-1:0] i_land_avail,
    input  logic   [ NUM_PIPES-1:0] i_tag_avail,
    // grant and retirement
    input  logic                    i_grant,
    input  queue_t                  i_grant_queue,
    input  pipe_t                   i_grant_pipe,
    input  logic                    i_retire_valid,
    input  queue_t                  i_retire_queue,
    // pipe per queue, and whether it may take either pipe
    output pipe_t                   o_queue_pipe  [NUM_QUEUES],
    output logic   [NUM_QUEUES-1:0] o_queue_spread
);

  // Chunks in flight are bounded by the landing and output slots of both
  // pipes and the data write tags.
  localparam int unsigned CHUNK_COUNT_W = 9;

  typedef logic [CHUNK_COUNT_W-1:0] chunk_count_t;

  chunk_count_t                  pipe_chunks_r  [ NUM_PIPES];
  chunk_count_t                  pipe_chunks_nxt[ NUM_PIPES];
  pipe_t                         bind_r         [NUM_QUEUES];
  pipe_t                         bind_nxt       [NUM_QUEUES];
  logic         [NUM_QUEUES-1:0] queue_inc;
  logic         [NUM_QUEUES-1:0] queue_dec;
  logic         [ NUM_PIPES-1:0] pipe_inc;
  logic         [ NUM_PIPES-1:0] pipe_dec;
  pipe_t                         retire_pipe;
  pipe_t                         prefer;
  logic         [ NUM_PIPES-1:0] free_zero;
  logic         [ NUM_PIPES-1:0] free_tag;

  // chunks in flight per pipe
  always_comb begin
    retire_pipe = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_inc[q] = i_grant && i_grant_queue == queue_t'(q);
      queue_dec[q] = i_retire_valid && i_retire_queue == queue_t'(q);
      bind_nxt[q]  = queue_inc[q] ? i_grant_pipe : bind_r[q];
      retire_pipe |= bind_r[q] & {PIPE_W{queue_dec[q]}};
    end
    for (int p = 0; p < NUM_PIPES; p++) begin
      pipe_inc[p] = i_grant && i_grant_pipe == pipe_t'(p);
      pipe_dec[p] = i_retire_valid && retire_pipe == pipe_t'(p);
      pipe_chunks_nxt[p] = pipe_chunks_r[p] + chunk_count_t'(pipe_inc[p]) -
          chunk_count_t'(pipe_dec[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        bind_r[q] <= '0;
      end
      for (int p = 0; p < NUM_PIPES; p++) begin
        pipe_chunks_r[p] <= '0;
      end
    end else begin
      bind_r <= bind_nxt;
      pipe_chunks_r <= pipe_chunks_nxt;
    end
  end

  // pipe choice
  // A queue keeps its pipe while a chunk is out or the offer continues a job.
  // Otherwise it goes to the pipe with fewer chunks in flight, pipe 0 on a
  // tie, or to the other pipe when that one has no room.
  assign prefer = pipe_t'(pipe_chunks_r[1] < pipe_chunks_r[0]);
  assign free_zero = i_land_avail;
  assign free_tag = i_land_avail & i_tag_avail;

  always_comb begin
    logic [NUM_PIPES-1:0] free;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      free = i_offer_zero[q] ? free_zero : free_tag;
      o_queue_spread[q] = i_queue_idle[q] && i_offer_first[q];
      if (o_queue_spread[q]) begin
        o_queue_pipe[q] = free[prefer] ? prefer : ~prefer;
      end else begin
        o_queue_pipe[q] = bind_r[q];
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    a_two_pipes : assert (NUM_PIPES == 2);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    a_bind_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_queue_idle[q] |-> bind_nxt[q] == bind_r[q]);
  end

  for (genvar p = 0; p < NUM_PIPES; p++) begin : g_pipe_check
    a_pipe_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pipe_dec[p] |-> pipe_chunks_r[p] != '0);
    a_pipe_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pipe_inc[p] |-> pipe_chunks_r[p] != '1);
  end

  a_retire_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> 32'(i_retire_queue) < NUM_QUEUES);
  a_grant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant |-> 32'(i_grant_queue) < NUM_QUEUES && 32'(i_grant_pipe) < NUM_PIPES);
`endif

endmodule
