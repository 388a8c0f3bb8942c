module vb_mode_dispatch_slots
  import vb_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic    [NUM_TENANTS-1:0][CAP_PIPE_W-1:0] i_tenant_cap_pipe_slots,
    // slots taken by issues and freed at the pipe exit
    input  logic                                      i_take_valid,
    input  tenant_t                                   i_take_tenant,
    input  logic                                      i_exit_valid,
    input  tenant_t                                   i_exit_tenant,
    // tenant of a held tweak request
    input  logic                                      i_tw_req_valid,
    input  tenant_t                                   i_tw_req_tenant,
    output logic    [NUM_TENANTS-1:0]                 o_cap_ok,
    output logic    [NUM_TENANTS-1:0]                 o_tenant_busy
);

  typedef logic [CAP_PIPE_W-1:0] slot_count_t;

  slot_count_t                   slots_r    [NUM_TENANTS];
  slot_count_t                   slots_nxt  [NUM_TENANTS];
  logic        [NUM_TENANTS-1:0] slot_taken;
  logic        [NUM_TENANTS-1:0] slot_freed;
  logic        [NUM_TENANTS-1:0] room_same;
  logic        [NUM_TENANTS-1:0] room_taken;
  logic        [NUM_TENANTS-1:0] room_freed;
  logic        [NUM_TENANTS-1:0] cap_ok_nxt;
  logic        [NUM_TENANTS-1:0] cap_ok_r;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      slot_taken[t] = i_take_valid && (i_take_tenant == tenant_t'(t));
      slot_freed[t] = i_exit_valid && (i_exit_tenant == tenant_t'(t));
      slots_nxt[t]  = slots_r[t];
      if (slot_taken[t]) begin
        slots_nxt[t] = slots_nxt[t] + 1'b1;
      end
      if (slot_freed[t]) begin
        slots_nxt[t] = slots_nxt[t] - 1'b1;
      end
      o_tenant_busy[t] = (slots_r[t] != '0) || (i_tw_req_valid && (i_tw_req_tenant == tenant_t'(t)));
    end
  end

  // The cap check of the next cycle is compared for each way the count can
  // move and only steered by the issue, which keeps the compare off the path
  // from the issue into the issue request. A zero cap means no cap.
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      room_same[t] = slots_r[t] < i_tenant_cap_pipe_slots[t];
      room_taken[t] = ({1'b0, slots_r[t]} + 1'b1) < {1'b0, i_tenant_cap_pipe_slots[t]};
      room_freed[t] = slots_r[t] <= i_tenant_cap_pipe_slots[t];
      cap_ok_nxt[t] = (i_tenant_cap_pipe_slots[t] == '0) ||
          (slot_taken[t] && !slot_freed[t] ? room_taken[t] :
           slot_freed[t] && !slot_taken[t] ? room_freed[t] : room_same[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_ok_r <= '1;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        slots_r[t] <= '0;
      end
    end else begin
      cap_ok_r <= cap_ok_nxt;
      slots_r  <= slots_nxt;
    end
  end

  assign o_cap_ok = cap_ok_r;

`ifndef SYNTHESIS
  // the cap as a plain register, against which the cap check is compared
  slot_count_t cap_seen_r[NUM_TENANTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cap_seen_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        cap_seen_r[t] <= i_tenant_cap_pipe_slots[t];
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_slot_checks
    a_slots_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_exit_valid && (i_exit_tenant == tenant_t'(t)) |-> slots_r[t] != '0);
    a_slots_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_r[t] != '1);
    a_cap_ok_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cap_ok_r[t] == ((cap_seen_r[t] == '0) || (slots_r[t] < cap_seen_r[t])));
    a_take_under_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_take_valid && (i_take_tenant == tenant_t'(t)) && (cap_seen_r[t] != '0) |->
        slots_r[t] < cap_seen_r[t]);
  end
`endif

endmodule
