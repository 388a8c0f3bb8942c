module vb_keycache_tenant
  import vb_pkg::*;
#(
    parameter int unsigned CACHE_ENTRIES = 16,
    parameter int unsigned PIN_W         = 8
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic    [  NUM_TENANTS-1:0][CAP_CACHE_W-1:0] i_tenant_cap_cache,
    // entry state
    input  logic    [CACHE_ENTRIES-1:0]                  i_valid,
    input  tenant_t                                      i_owner           [CACHE_ENTRIES],
    input  logic    [        PIN_W-1:0]                  i_pins_left       [CACHE_ENTRIES],
    // events of this cycle
    input  tenant_t                                      i_pin_req_tenant,
    input  logic                                         i_commit,
    input  logic                                         i_count_up,
    input  logic                                         i_count_down,
    input  entry_t                                       i_victim,
    input  logic    [CACHE_ENTRIES-1:0]                  i_retag_vec,
    input  logic                                         i_fill_refused,
    input  logic                                         i_fill_done,
    input  entry_t                                       i_fill_entry,
    input  logic    [CACHE_ENTRIES-1:0]                  i_invalidate_ready,
    input  logic                                         i_invalidate_now,
    // per tenant
    // only the assertions of the cache look at the counts
    /* verilator lint_off UNUSEDSIGNAL */
    output logic    [  CAP_CACHE_W-1:0]                  o_count           [  NUM_TENANTS],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [  NUM_TENANTS-1:0]                  o_at_cap,
    output logic    [  NUM_TENANTS-1:0]                  o_tenant_busy
);

  localparam int unsigned COUNT_W = CAP_CACHE_W;
  localparam int unsigned INDEX_W = (CACHE_ENTRIES > 1) ? $clog2(CACHE_ENTRIES) : 1;
  localparam int unsigned STEP_BASE = 4;
  localparam int unsigned STEPS = STEP_BASE + 2;
  localparam int unsigned STEP_W = $clog2(STEPS);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INDEX_W-1:0] position(input entry_t entry);
    return INDEX_W'(entry);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic cap_reached(input logic [COUNT_W-1:0] count,
                                       input logic [CAP_CACHE_W-1:0] cap);
    return (cap != '0) && (count >= cap);
  endfunction

  logic [    COUNT_W-1:0] count_r         [NUM_TENANTS];
  logic [    COUNT_W-1:0] count_nxt       [NUM_TENANTS];
  logic [NUM_TENANTS-1:0] at_cap_r;
  logic [NUM_TENANTS-1:0] at_cap_nxt;
  logic [NUM_TENANTS-1:0] tenant_busy_r;
  logic [NUM_TENANTS-1:0] tenant_busy_nxt;

  // Entries per tenant. A reservation counts for the reserving tenant at once and for the old
  // owner until the entry is retagged, so a cap holds across drains. A tenant at its cap
  // replaces one of its own entries and keeps its count. The request, the retag, the refused
  // fill and the invalidation all settle late in the cycle, so they only select among the
  // counts from four below to one above the current one, formed with their cap flags
  // beforehand. At most one valid entry is invalidated in a cycle.
  always_comb begin
    logic [CACHE_ENTRIES-1:0] owned;
    logic [      COUNT_W-1:0] stepped         [STEPS];
    logic [        STEPS-1:0] capped;
    logic                     lost_fill;
    logic                     lost_retag;
    logic                     lost_invalidate;
    logic                     up;
    logic                     down;
    logic [       STEP_W-1:0] step;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
        owned[e] = i_valid[e] && (i_owner[e] == tenant_t'(t));
      end
      for (int unsigned d = 0; d < STEPS; d++) begin
        stepped[d] = count_r[t] + COUNT_W'(d) - COUNT_W'(STEP_BASE);
        capped[d]  = cap_reached(stepped[d], i_tenant_cap_cache[t]);
      end

      lost_fill = i_fill_refused && i_fill_done &&
          (i_owner[position(i_fill_entry)] == tenant_t'(t));
      lost_retag = (i_retag_vec & owned) != '0;
      lost_invalidate = i_invalidate_now && ((i_invalidate_ready & owned) != '0);
      up = i_count_up && (i_pin_req_tenant == tenant_t'(t));
      down = i_count_down && (i_owner[position(i_victim)] == tenant_t'(t));
      step = STEP_W'(STEP_BASE) + STEP_W'(up && !down) - STEP_W'(down && !up) -
          STEP_W'(lost_fill) - STEP_W'(lost_retag) - STEP_W'(lost_invalidate);
      count_nxt[t] = stepped[step];
      at_cap_nxt[t] = capped[step];
    end
  end

  // Busy answers. Every pin committed now belongs to the requesting tenant.
  always_comb begin
    tenant_busy_nxt = '0;
    for (int unsigned e = 0; e < CACHE_ENTRIES; e++) begin
      if (i_pins_left[e] != '0) begin
        tenant_busy_nxt[i_owner[e]] = 1'b1;
      end
    end
    if (i_commit) begin
      tenant_busy_nxt[i_pin_req_tenant] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        count_r[t] <= '0;
      end
      at_cap_r <= '0;
      tenant_busy_r <= '0;
    end else begin
      count_r <= count_nxt;
      at_cap_r <= at_cap_nxt;
      tenant_busy_r <= tenant_busy_nxt;
    end
  end

  assign o_count = count_r;
  assign o_at_cap = at_cap_r;
  assign o_tenant_busy = tenant_busy_r;

`ifndef SYNTHESIS
  a_one_invalidation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_invalidate_now |-> $onehot0(
      i_invalidate_ready & i_valid
  ));
`endif

endmodule
