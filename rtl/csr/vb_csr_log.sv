module vb_csr_log
  import vb_pkg::*;
  import vb_axil_pkg::*;
  import vb_csr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // two pushes per cycle, the first one is older
    input  logic                         i_push_valid[2],
    input  log_event_t                   i_push      [2],
    output logic                         o_drop,
    // pop of the oldest entry
    input  logic                         i_pop,
    output log_event_t                   o_head,
    output logic       [LOG_COUNT_W-1:0] o_count
);

  localparam int unsigned POINTER_W = $clog2(LOG_DEPTH);

  log_event_t                   entries         [LOG_DEPTH];
  log_event_t                   lane_event      [        2];
  logic       [  POINTER_W-1:0] write_pointer_r;
  logic       [  POINTER_W-1:0] read_pointer_r;
  logic       [LOG_COUNT_W-1:0] count_r;
  logic       [LOG_COUNT_W-1:0] count_nxt;
  logic       [LOG_COUNT_W-1:0] space;
  logic                         take            [        2];
  logic       [  POINTER_W-1:0] slot            [        2];
  logic       [            1:0] taken;
  logic                         pop;

  // Events see the space left before this cycle's pop, so a full log drops an
  // event even when a read frees an entry in the same cycle.
  assign space = LOG_COUNT_W'(LOG_DEPTH) - count_r;
  assign take[0] = i_push_valid[0] && (space != '0);
  assign take[1] = i_push_valid[1] && (space > (take[0] ? LOG_COUNT_W'(1) : LOG_COUNT_W'(0)));
  assign slot[0] = write_pointer_r;
  assign slot[1] = write_pointer_r + POINTER_W'(take[0]);
  assign taken = 2'(take[0]) + 2'(take[1]);
  assign o_drop = (i_push_valid[0] && !take[0]) || (i_push_valid[1] && !take[1]);
  assign pop = i_pop && (count_r != '0);
  assign count_nxt = count_r + LOG_COUNT_W'(taken) - LOG_COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      count_r <= '0;
    end else begin
      write_pointer_r <= write_pointer_r + POINTER_W'(taken);
      read_pointer_r <= read_pointer_r + POINTER_W'(pop);
      count_r <= count_nxt;
    end
  end

  // The two pushes land in consecutive entries, so every even entry loads one
  // lane and every odd entry the other, and each entry has its own clock gate.
  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign lane_event[l] = (take[0] && slot[0][0] == 1'(l)) ? i_push[0] : i_push[1];
  end

  for (genvar e = 0; e < LOG_DEPTH; e++) begin : g_entry
    logic entry_enable;

    assign entry_enable = (take[0] && slot[0] == POINTER_W'(e)) ||
        (take[1] && slot[1] == POINTER_W'(e));

    vb_csr_gated_reg #(
        .WIDTH($bits(log_event_t))
    ) u_entry (
        .i_clk (i_clk),
        .i_en  (entry_enable),
        .i_data(lane_event[e%2]),
        .o_data(entries[e])
    );
  end

  assign o_head  = (count_r == '0) ? '0 : entries[read_pointer_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= LOG_COUNT_W'(LOG_DEPTH));
  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      POINTER_W'(write_pointer_r - read_pointer_r) == count_r[POINTER_W-1:0]);
  a_drop_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop |-> count_r + LOG_COUNT_W'(taken) == LOG_COUNT_W'(LOG_DEPTH));
  a_take_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take[1] && i_push_valid[0] |-> take[0]);
`endif

endmodule
