module vb_sched_credit
  import vb_pkg::*;
#(
    parameter int unsigned CLIENTS = 16,
    parameter int unsigned QUANTUM = 512,
    parameter bit QUANTUM_FORGIVE = 1'b0,
    parameter int unsigned DEBT_MAX = 3 * CHUNK_MAX_BYTES,
    localparam int unsigned QUANTUM_MAX = QUANTUM * ((1 << WEIGHT_W) - 1),
    localparam int unsigned DEFICIT_W = $clog2(
        (DEBT_MAX > 2 * QUANTUM_MAX ? DEBT_MAX : 2 * QUANTUM_MAX) + 1
    ) + 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic [    CLIENTS-1:0]               i_backlog,
    input  logic [    CLIENTS-1:0]               i_round_clear,
    input  logic [    CLIENTS-1:0]               i_forgive,
    input  logic [    CLIENTS-1:0]               i_clear,
    input  logic [    CLIENTS-1:0][WEIGHT_W-1:0] i_weight,
    // grant
    input  logic                                 i_grant,
    input  logic                                 i_grant_express,
    input  logic [    CLIENTS-1:0]               i_grant_client,
    input  logic [   WEIGHT_W-1:0]               i_grant_weight,
    input  logic [CHUNK_LEN_W-1:0]               i_grant_charge,
    input  logic [    CLIENTS-1:0]               i_pointer_group,
    // round state
    output logic [    CLIENTS-1:0]               o_had,
    output logic [    CLIENTS-1:0]               o_solvent,
    output logic [    CLIENTS-1:0]               o_positive,
    output logic [    CLIENTS-1:0]               o_ample,
    output logic [    CLIENTS-1:0]               o_after,
    output logic [    CLIENTS-1:0]               o_last,
    output logic [    CLIENTS-1:0]               o_debt_low,
    // round state of the next cycle, the credit flags for a backlogged client
    output logic [    CLIENTS-1:0]               o_had_nxt,
    output logic [    CLIENTS-1:0]               o_solvent_nxt,
    output logic [    CLIENTS-1:0]               o_positive_nxt,
    output logic [    CLIENTS-1:0]               o_afloat_nxt
);

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  localparam deficit_t QUANTUM_STEP = deficit_t'(QUANTUM);
  localparam deficit_t AMPLE_LEVEL = deficit_t'(CHUNK_MAX_BYTES);
  localparam deficit_t DEBT_LIMIT = -deficit_t'(CHUNK_MAX_BYTES);
  localparam deficit_t AFLOAT_LIMIT = -deficit_t'(2 * CHUNK_MAX_BYTES);

  deficit_t                deficit_r        [CLIENTS];
  deficit_t                deficit_nxt      [CLIENTS];
  logic     [ CLIENTS-1:0] had_r;
  logic     [ CLIENTS-1:0] had_nxt;
  logic     [ CLIENTS-1:0] solvent_r;
  logic     [ CLIENTS-1:0] solvent_nxt;
  logic     [ CLIENTS-1:0] positive_r;
  logic     [ CLIENTS-1:0] positive_nxt;
  logic     [ CLIENTS-1:0] ample_r;
  logic     [ CLIENTS-1:0] ample_nxt;
  logic     [ CLIENTS-1:0] after_r;
  logic     [ CLIENTS-1:0] after_nxt;
  logic     [ CLIENTS-1:0] last_r;
  logic     [ CLIENTS-1:0] last_nxt;
  logic     [ CLIENTS-1:0] afloat_r;
  logic     [ CLIENTS-1:0] afloat_nxt;
  logic     [ CLIENTS-1:0] debt_low_r;
  logic     [ CLIENTS-1:0] debt_low_nxt;
  deficit_t                quantum_r        [CLIENTS];
  deficit_t                quantum_nxt      [CLIENTS];
  deficit_t                forgiven         [CLIENTS];
  logic     [ CLIENTS-1:0] hit;
  logic     [ CLIENTS-1:0] granted_below;
  logic                    pointer_move;

  deficit_t                grant_deficit;
  logic                    grant_had;
  logic     [WEIGHT_W-1:0] weight;
  deficit_t                quantum;
  deficit_t                turn_base;
  deficit_t                charged;
  logic                    charged_positive;
  logic                    charged_ample;
  logic                    charged_solvent;
  logic                    charged_afloat;
  logic                    turn_start;

  // granted client state
  always_comb begin
    grant_deficit = '0;
    for (int i = 0; i < CLIENTS; i++) begin
      grant_deficit |= deficit_r[i] & {DEFICIT_W{i_grant_client[i]}};
    end
  end

  assign grant_had = |(had_r & i_grant_client);

  assign weight = (i_grant_weight == '0) ? WEIGHT_W'(1) : i_grant_weight;

  // A turn starts with one quantum on top of at most one quantum carried
  // from a turn that was cut short by a block, so credit stays bounded. An
  // express grant is charged to the deficit as it stands.
  assign turn_start = !grant_had && !i_grant_express;

  always_comb begin
    quantum = deficit_t'(weight) * QUANTUM_STEP;
    if (!turn_start) begin
      turn_base = grant_deficit;
    end else if (grant_deficit > quantum) begin
      turn_base = quantum + quantum;
    end else begin
      turn_base = grant_deficit + quantum;
    end
  end

  assign charged = turn_base - deficit_t'(i_grant_charge);
  assign charged_positive = charged > 0;
  assign charged_ample = charged > AMPLE_LEVEL;
  assign charged_solvent = charged > DEBT_LIMIT;
  assign charged_afloat = charged > AFLOAT_LIMIT;

  assign hit = i_grant_client & {CLIENTS{i_grant}};

  // pointer after the granted client
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < CLIENTS; i++) begin
      granted_below[i] = seen;
      seen |= i_grant_client[i];
    end
  end

  // quantum of each client and its debt flag
  // The flag is registered from the deficit register, so it lags a grant by a
  // cycle. The tenant being committed sits out of the select in the grant's
  // cycle, so only the cycle after it sees the old flag.
  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      if (i_weight[i] == '0) begin
        quantum_nxt[i] = QUANTUM_STEP;
      end else begin
        quantum_nxt[i] = deficit_t'(i_weight[i]) * QUANTUM_STEP;
      end
      debt_low_nxt[i] = deficit_r[i] > -quantum_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < CLIENTS; i++) begin
        quantum_r[i] <= QUANTUM_STEP;
      end
      debt_low_r <= '1;
    end else begin
      quantum_r  <= quantum_nxt;
      debt_low_r <= debt_low_nxt;
    end
  end

  // debt after a forgiving round end
  // With QUANTUM_FORGIVE a client that had no turn in the closing round is
  // forgiven one quantum of debt, as if it had taken its turn, rather than
  // all of it. Dropping the whole debt would leave express grants of a light
  // client with several queues uncharged, and forgiving a client that had
  // its turn would give it two quanta in the round.
  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      forgiven[i] = deficit_r[i] + quantum_r[i];
      if (!QUANTUM_FORGIVE || forgiven[i] > 0) begin
        forgiven[i] = '0;
      end
    end
  end

  // next state
  // A client that is idle drops its credit at once and its debt when it is
  // forgiven, so debt from express grants does not outlive the client's idle
  // time by more than a round per quantum.
  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      if (i_clear[i]) begin
        deficit_nxt[i]  = '0;
        positive_nxt[i] = 1'b0;
        ample_nxt[i]    = 1'b0;
        solvent_nxt[i]  = 1'b1;
        afloat_nxt[i]   = 1'b1;
      end else if (hit[i]) begin
        deficit_nxt[i]  = charged;
        positive_nxt[i] = charged_positive;
        ample_nxt[i]    = charged_ample;
        solvent_nxt[i]  = charged_solvent;
        afloat_nxt[i]   = charged_afloat;
      end else if (!i_backlog[i] && positive_r[i]) begin
        deficit_nxt[i]  = '0;
        positive_nxt[i] = 1'b0;
        ample_nxt[i]    = 1'b0;
        solvent_nxt[i]  = 1'b1;
        afloat_nxt[i]   = 1'b1;
      end else if (!i_backlog[i] && i_forgive[i] && deficit_r[i] < 0 &&
                   !(QUANTUM_FORGIVE && had_r[i])) begin
        deficit_nxt[i]  = forgiven[i];
        positive_nxt[i] = 1'b0;
        ample_nxt[i]    = 1'b0;
        solvent_nxt[i]  = forgiven[i] > DEBT_LIMIT;
        afloat_nxt[i]   = forgiven[i] > AFLOAT_LIMIT;
      end else begin
        deficit_nxt[i]  = deficit_r[i];
        positive_nxt[i] = positive_r[i];
        ample_nxt[i]    = ample_r[i];
        solvent_nxt[i]  = solvent_r[i];
        afloat_nxt[i]   = afloat_r[i];
      end
    end
  end

  // The round clear wins over a turn that starts in the same cycle, because
  // that turn belongs to the round that is closing.
  // an express grant starts no turn and moves no pointer
  assign had_nxt = (had_r | (hit & {CLIENTS{!i_grant_express}})) & ~i_round_clear & ~i_clear;

  assign pointer_move = i_grant && !i_grant_express && i_pointer_group != '0;
  assign after_nxt = pointer_move ?
      (after_r & ~i_pointer_group) | (granted_below & i_pointer_group) : after_r;
  assign last_nxt = pointer_move ?
      (last_r & ~i_pointer_group) | (i_grant_client & i_pointer_group) : last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < CLIENTS; i++) begin
        deficit_r[i] <= '0;
      end
      had_r      <= '0;
      solvent_r  <= '1;
      afloat_r   <= '1;
      positive_r <= '0;
      ample_r    <= '0;
      after_r    <= '0;
      last_r     <= '0;
    end else begin
      deficit_r  <= deficit_nxt;
      had_r      <= had_nxt;
      solvent_r  <= solvent_nxt;
      afloat_r   <= afloat_nxt;
      positive_r <= positive_nxt;
      ample_r    <= ample_nxt;
      after_r    <= after_nxt;
      last_r     <= last_nxt;
    end
  end

  assign o_had      = had_r;
  assign o_solvent  = solvent_r;
  assign o_positive = positive_r;
  assign o_ample    = ample_r;
  assign o_after    = after_r;
  assign o_last     = last_r;
  assign o_debt_low = debt_low_r;

  // A client that is not backlogged cannot be picked, so the flags it would
  // drop leave its next flags out, and the round ends that forgive it stay
  // out of the request stage's path.
  assign o_had_nxt  = had_nxt;

  always_comb begin
    for (int i = 0; i < CLIENTS; i++) begin
      if (i_clear[i]) begin
        o_solvent_nxt[i]  = 1'b1;
        o_positive_nxt[i] = 1'b0;
        o_afloat_nxt[i]   = 1'b1;
      end else if (hit[i]) begin
        o_solvent_nxt[i]  = charged_solvent;
        o_positive_nxt[i] = charged_positive;
        o_afloat_nxt[i]   = charged_afloat;
      end else begin
        o_solvent_nxt[i]  = solvent_r[i];
        o_positive_nxt[i] = positive_r[i];
        o_afloat_nxt[i]   = afloat_r[i];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar i = 0; i < CLIENTS; i++) begin : g_check
    a_deficit_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deficit_r[i] > -deficit_t'(DEBT_MAX));
    a_deficit_ceiling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        deficit_r[i] <= deficit_t'(2 * QUANTUM_MAX));
    a_positive_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) positive_r[i] == (deficit_r[i] > 0));
    a_ample_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ample_r[i] == (deficit_r[i] > AMPLE_LEVEL));
    a_solvent_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        solvent_r[i] == (deficit_r[i] > DEBT_LIMIT));
    a_afloat_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        afloat_r[i] == (deficit_r[i] > AFLOAT_LIMIT));
    a_grant_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hit[i] && !i_grant_express |-> !had_r[i] || positive_r[i]);

  end

  initial begin
    a_deficit_width : assert (DEBT_MAX < (1 << (DEFICIT_W - 1)));
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> $onehot(i_grant_client));
  a_charge_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant |-> i_grant_charge != '0 && 32'(i_grant_charge) <= CHUNK_MAX_BYTES);
  a_backlogged_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_backlog & ((o_solvent_nxt ^ solvent_nxt) | (o_positive_nxt ^ positive_nxt) |
      (o_afloat_nxt ^ afloat_nxt))) == '0);
  a_last_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(last_r & i_pointer_group));
`endif

endmodule
