module vb_sched_service_sva
  import vb_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 64,
    parameter  int unsigned BOUND      = 4096,
    localparam int unsigned WAIT_W     = $clog2(BOUND + 2)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic   [NUM_QUEUES-1:0] i_eligible,
    input grant_t                  i_grant
);

  logic [WAIT_W-1:0] wait_r[NUM_QUEUES];

  // cycles in a row that each queue is eligible and not granted
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!i_rst_n || !i_eligible[q] || (i_grant.valid && i_grant.queue == queue_t'(q))) begin
        wait_r[q] <= '0;
      end else if (wait_r[q] <= WAIT_W'(BOUND)) begin
        wait_r[q] <= wait_r[q] + 1'b1;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_service_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[q] <= WAIT_W'(BOUND))
    else $error("queue %0d eligible for %0d cycles without a grant", q, wait_r[q]);
  end

endmodule
