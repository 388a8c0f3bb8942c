module vb_mode_chunks
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS    = 64,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // accepted chunks
    input  logic                             i_accept_valid,
    input  stream_t                          i_accept_stream,
    input  land_t                            i_accept_land,
    input  chunk_info_t                      i_accept_info,
    // landing
    input  logic                             i_land_valid,
    input  land_t                            i_land_slot,
    input  status_e                          i_land_status,
    // head pops
    input  logic                             i_pop_valid,
    input  logic        [STREAM_INDEX_W-1:0] i_pop_stream,
    // head loads
    output head_load_t                       o_load_new,
    output head_load_t                       o_load_next,
    // landing state of the heads
    output logic        [   NUM_STREAMS-1:0] o_head_landed,
    output status_e                          o_head_status  [NUM_STREAMS]
);

  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;

  // chunk table
  chunk_info_t                     info_r          [ LAND_SLOTS];
  land_t                           next_r          [ LAND_SLOTS];
  logic          [ LAND_SLOTS-1:0] landed_r;
  status_e                         land_status_r   [ LAND_SLOTS];

  // per-stream lists
  logic          [NUM_STREAMS-1:0] list_valid_r;
  logic          [NUM_STREAMS-1:0] list_valid_nxt;
  land_t                           head_r          [NUM_STREAMS];
  land_t                           head_nxt        [NUM_STREAMS];
  land_t                           tail_r          [NUM_STREAMS];
  land_t                           tail_nxt        [NUM_STREAMS];
  logic          [NUM_STREAMS-1:0] single_r;
  logic          [NUM_STREAMS-1:0] single_nxt;
  land_t                           second_r        [NUM_STREAMS];
  land_t                           second_nxt      [NUM_STREAMS];
  logic          [NUM_STREAMS-1:0] head_landed_r;
  logic          [NUM_STREAMS-1:0] head_landed_nxt;
  status_e                         head_status_r   [NUM_STREAMS];
  status_e                         head_status_nxt [NUM_STREAMS];

  // pop stage
  logic                            pop_valid_r;
  stream_index_t                   pop_stream_r;

  stream_index_t                   accept_index;
  logic                            accept_landed;
  status_e                         accept_status;
  logic                            accept_to_empty;
  land_t                           pop_head;
  logic                            pop_single;
  logic                            pop_append;
  land_t                           next_land;
  logic                            next_exists;
  logic                            next_landed;
  status_e                         next_status;

  assign accept_index = stream_index_t'(i_accept_stream);

  // landing state of a chunk accepted now
  always_comb begin
    accept_landed = i_accept_info.len == '0;
    accept_status = ST_OK;
    if (i_land_valid && (i_land_slot == i_accept_land)) begin
      accept_landed = 1'b1;
      accept_status = i_land_status;
    end
  end

  assign accept_to_empty = i_accept_valid && !list_valid_r[accept_index];

  // successor of a popped head
  // The second entry of every list is kept in a register, so the head load
  // reads one table row after the stream select and not two, for timing.
  assign pop_head = head_r[pop_stream_r];
  assign pop_single = single_r[pop_stream_r];
  assign pop_append = i_accept_valid && (accept_index == pop_stream_r);
  assign next_exists = pop_valid_r && (!pop_single || pop_append);

  always_comb begin
    if (pop_single) begin
      next_land   = i_accept_land;
      next_landed = accept_landed;
      next_status = accept_status;
    end else begin
      next_land   = second_r[pop_stream_r];
      next_landed = landed_r[next_land];
      next_status = land_status_r[next_land];
      if (i_land_valid && (i_land_slot == next_land)) begin
        next_landed = 1'b1;
        next_status = i_land_status;
      end
    end
  end

  // head loads
  always_comb begin
    o_load_new.valid = accept_to_empty;
    o_load_new.stream = i_accept_stream;
    o_load_new.land = i_accept_land;
    o_load_new.info = i_accept_info;

    o_load_next.valid = next_exists;
    o_load_next.stream = stream_t'(pop_stream_r);
    o_load_next.land = next_land;
    o_load_next.info = pop_single ? i_accept_info : info_r[next_land];
  end

  // list updates
  always_comb begin
    list_valid_nxt = list_valid_r;
    head_nxt = head_r;
    tail_nxt = tail_r;
    second_nxt = second_r;
    head_landed_nxt = head_landed_r;
    head_status_nxt = head_status_r;

    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (i_land_valid && (head_r[s] == i_land_slot)) begin
        head_landed_nxt[s] = 1'b1;
        head_status_nxt[s] = i_land_status;
      end
    end

    if (pop_valid_r && !next_exists) begin
      list_valid_nxt[pop_stream_r] = 1'b0;
    end

    if (next_exists) begin
      head_nxt[pop_stream_r] = next_land;
      head_landed_nxt[pop_stream_r] = next_landed;
      head_status_nxt[pop_stream_r] = next_status;
      second_nxt[pop_stream_r] = (next_land == tail_r[pop_stream_r]) ? i_accept_land :
          next_r[next_land];
    end

    if (i_accept_valid) begin
      tail_nxt[accept_index] = i_accept_land;
      if (single_r[accept_index] && !(pop_valid_r && accept_index == pop_stream_r)) begin
        second_nxt[accept_index] = i_accept_land;
      end
      if (accept_to_empty) begin
        list_valid_nxt[accept_index] = 1'b1;
        head_nxt[accept_index] = i_accept_land;
        head_landed_nxt[accept_index] = accept_landed;
        head_status_nxt[accept_index] = accept_status;
      end
    end

    for (int s = 0; s < NUM_STREAMS; s++) begin
      single_nxt[s] = list_valid_nxt[s] && (head_nxt[s] == tail_nxt[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r  <= '0;
      single_r      <= '0;
      head_landed_r <= '0;
      pop_valid_r   <= 1'b0;
      pop_stream_r  <= '0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        head_r[s] <= '0;
        tail_r[s] <= '0;
        second_r[s] <= '0;
        head_status_r[s] <= ST_OK;
      end
    end else begin
      list_valid_r <= list_valid_nxt;
      single_r <= single_nxt;
      second_r <= second_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      head_landed_r <= head_landed_nxt;
      head_status_r <= head_status_nxt;
      pop_valid_r <= i_pop_valid;
      pop_stream_r <= i_pop_stream;
    end
  end

  // chunk table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landed_r <= '0;
    end else begin
      if (i_land_valid) begin
        landed_r[i_land_slot] <= 1'b1;
      end
      if (i_accept_valid) begin
        landed_r[i_accept_land] <= accept_landed;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_land_valid) begin
      land_status_r[i_land_slot] <= i_land_status;
    end
    if (i_accept_valid) begin
      info_r[i_accept_land] <= i_accept_info;
      land_status_r[i_accept_land] <= accept_status;
      if (list_valid_r[accept_index]) begin
        next_r[tail_r[accept_index]] <= i_accept_land;
      end
    end
  end

  assign o_head_landed = head_landed_r;
  assign o_head_status = head_status_r;

`ifndef SYNTHESIS
  logic [LAND_SLOTS-1:0] listed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r <= '0;
    end else begin
      if (pop_valid_r) begin
        listed_r[pop_head] <= 1'b0;
      end
      if (i_accept_valid) begin
        listed_r[i_accept_land] <= 1'b1;
      end
    end
  end

  a_accept_stream_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept_valid |-> 32'(i_accept_stream) < NUM_STREAMS);
  a_accept_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_accept_valid |-> !listed_r[i_accept_land]);
  a_pop_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_valid_r |-> list_valid_r[pop_stream_r] && listed_r[pop_head]);
  a_no_pop_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_valid_r |-> !(i_pop_valid && (i_pop_stream == pop_stream_r)));
  a_single_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_valid_r |-> pop_single == (tail_r[pop_stream_r] == pop_head));
  a_second_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop_valid_r && !pop_single |-> second_r[pop_stream_r] == next_r[pop_head]);
  a_loads_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_new.valid && o_load_next.valid |-> o_load_new.stream != o_load_next.stream);
`endif

endmodule
