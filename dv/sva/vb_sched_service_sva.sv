module vb_sched_service_sva
  import vb_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 64,
    parameter int unsigned ROUND_HOLD_CYCLES = 8,
    parameter int unsigned PIN_RETRY_CYCLES = 2 * NUM_QUEUES,
    parameter int unsigned READY_STAGE = 1,
    parameter int unsigned PICK_LATENCY = 1
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input tenant_t   [ NUM_QUEUES-1:0]                  i_queue_tenant,
    input logic      [ NUM_QUEUES-1:0][   WEIGHT_W-1:0] i_queue_weight,
    input logic      [NUM_TENANTS-1:0][   WEIGHT_W-1:0] i_tenant_weight,
    input logic      [   WEIGHT_W-1:0]                  i_inline_weight,
    input offer_t                                       i_offer         [NUM_QUEUES],
    input logic      [ NUM_QUEUES-1:0]                  i_eligible,
    input grant_t                                       i_grant,
    input logic                                         i_inline_grant
);

  localparam longint TENANT_QUANTUM = 512;
  localparam longint QUEUE_QUANTUM = 256;
  localparam longint DEBT_FLOOR = 768;
  localparam longint ZERO_CHARGE = 16;
  localparam longint PICK_DELAY = longint'(READY_STAGE) + longint'(PICK_LATENCY);

  longint charge_min_r;
  longint grant_bound   [NUM_QUEUES];
  longint gap_bound     [NUM_QUEUES];
  longint service_bound [NUM_QUEUES];
  longint wait_r        [NUM_QUEUES];
  longint gap_r         [NUM_QUEUES];
  longint others_r      [NUM_QUEUES];
  logic   any_grant;

  function automatic longint weight_of(logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? 1 : longint'(weight);
  endfunction

  function automatic longint ceil_div(longint a, longint b);
    return (a + b - 1) / b;
  endfunction

  // smallest charge granted since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_min_r <= longint'(CHUNK_MAX_BYTES);
    end else if (i_grant.valid && 32'(i_grant.queue) < NUM_QUEUES) begin
      if (i_offer[i_grant.queue].zero) begin
        if (ZERO_CHARGE < charge_min_r) charge_min_r <= ZERO_CHARGE;
      end else if (longint'(i_offer[i_grant.queue].len) < charge_min_r) begin
        charge_min_r <= longint'(i_offer[i_grant.queue].len);
      end
    end
  end

  // bound of each queue from the weights, the queue counts and the charge
  always_comb begin
    for (int x = 0; x < NUM_QUEUES; x++) begin
      longint      sibling_grants;
      longint      sibling_bytes;
      longint      other_grants;
      longint      others;
      longint      express;
      longint      rounds;
      longint      siblings;
      longint      refusals;
      longint      periods;
      logic   [NUM_TENANTS-1:0] present;
      sibling_grants = 0;
      sibling_bytes = 0;
      siblings = 0;
      present = '0;
      for (int k = 0; k < NUM_QUEUES; k++) begin
        present[i_queue_tenant[k]] = 1'b1;
        if (k != x && i_queue_tenant[k] == i_queue_tenant[x]) begin
          siblings++;
          sibling_grants += 2 * ceil_div(2 * QUEUE_QUANTUM * weight_of(i_queue_weight[k]),
                                         charge_min_r);
          sibling_bytes += 2 * (2 * QUEUE_QUANTUM * weight_of(i_queue_weight[k]) +
                                longint'(CHUNK_MAX_BYTES) - 1);
        end
      end
      // the inline port is one more level-one client, never express
      other_grants = ceil_div(2 * TENANT_QUANTUM * weight_of(i_inline_weight), charge_min_r);
      others = 1;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (present[t] && tenant_t'(t) != i_queue_tenant[x]) begin
          other_grants += ceil_div(2 * TENANT_QUANTUM * weight_of(i_tenant_weight[t]),
                                   charge_min_r);
          others++;
        end
      end
      express = longint'(CHUNK_MAX_BYTES) / charge_min_r + 1;
      rounds = ceil_div(sibling_bytes + 2 * longint'(CHUNK_MAX_BYTES) + DEBT_FLOOR,
                        TENANT_QUANTUM * weight_of(i_tenant_weight[i_queue_tenant[x]])) + 1;
      grant_bound[x] = sibling_grants + rounds * (other_grants + (others + 1) * express);
      refusals = longint'(NUM_QUEUES) + siblings;
      // the bound needs more cycles in a retry period than refusals
      if (longint'(PIN_RETRY_CYCLES) > refusals) begin
        periods = ceil_div(2 * (longint'(ROUND_HOLD_CYCLES) + 1),
                           longint'(PIN_RETRY_CYCLES) - refusals) + 1;
        gap_bound[x] = longint'(PIN_RETRY_CYCLES) * periods + 2 * express + PICK_DELAY;
      end else begin
        gap_bound[x] = 64'h7fff_ffff_ffff_ffff;
      end
      service_bound[x] = (longint'(PIN_RETRY_CYCLES) > refusals) ?
          PICK_DELAY + gap_bound[x] * (grant_bound[x] + 1) : gap_bound[x];
    end
  end

  assign any_grant = i_grant.valid || i_inline_grant;

  // cycles of each queue's wait, cycles since the last grant in it and
  // grants to other clients in it
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (!i_rst_n || !i_eligible[q] || (i_grant.valid && i_grant.queue == queue_t'(q))) begin
        wait_r[q]   <= 0;
        gap_r[q]    <= 0;
        others_r[q] <= 0;
      end else begin
        wait_r[q]   <= wait_r[q] + 1;
        gap_r[q]    <= any_grant ? 0 : gap_r[q] + 1;
        others_r[q] <= others_r[q] + longint'(any_grant);
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_service_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_r[q] <= gap_bound[q])
    else $error("queue %0d waited %0d cycles without any grant", q, gap_r[q]);
    a_service_grants :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) others_r[q] <= grant_bound[q])
    else $error("queue %0d passed over by %0d grants", q, others_r[q]);
    a_service_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[q] <= service_bound[q])
    else $error("queue %0d eligible for %0d cycles without a grant", q, wait_r[q]);
  end

endmodule
