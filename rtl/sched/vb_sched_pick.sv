module vb_sched_pick #(
    parameter int unsigned CLIENTS = 16
) (
    input  logic [CLIENTS-1:0] i_credit,
    input  logic [CLIENTS-1:0] i_express,
    input  logic [CLIENTS-1:0] i_fresh,
    input  logic [CLIENTS-1:0] i_after,
    input  logic [CLIENTS-1:0] i_last,
    output logic [CLIENTS-1:0] o_pick,
    output logic               o_valid
);

  localparam int unsigned RANKS = 3;
  localparam int unsigned ORDER_W = RANKS * CLIENTS;
  localparam int unsigned STAGES = $clog2(ORDER_W);

  typedef logic [ORDER_W-1:0] order_t;

  order_t               express_order;
  order_t               credit_order;
  order_t               fresh_order;
  order_t               express_first;
  order_t               credit_first;
  order_t               fresh_first;
  logic   [CLIENTS-1:0] express_pick;
  logic   [CLIENTS-1:0] credit_pick;
  logic   [CLIENTS-1:0] fresh_pick;
  logic                 express_any;
  logic                 credit_any;
  logic                 fresh_any;

  // lowest set bit, with a prefix OR in log2 stages rather than a chain
  function automatic order_t first_of(order_t set);
    order_t below;
    below = set << 1;
    for (int s = 0; s < STAGES; s++) begin
      below = below | (below << (1 << s));
    end
    return set & ~below;
  endfunction

  // rank order inside each class
  // An express client goes ahead of the holder, which keeps its turn.
  // Clients with credit left from a turn they started while the holder was
  // blocked come next. New turns start after the last granted client. Each
  // class lists its ranks lowest first, so that one search per class finds
  // the first client of its first nonempty rank.
  assign express_order = order_t'({i_express, i_express & i_after});
  assign credit_order  = {i_credit, i_credit & i_after, i_credit & i_last};
  assign fresh_order   = order_t'({i_fresh, i_fresh & i_after});

  assign express_first = first_of(express_order);
  assign credit_first  = first_of(credit_order);
  assign fresh_first   = first_of(fresh_order);

  always_comb begin
    express_pick = '0;
    credit_pick  = '0;
    fresh_pick   = '0;
    for (int r = 0; r < RANKS; r++) begin
      express_pick |= express_first[r*CLIENTS+:CLIENTS];
      credit_pick |= credit_first[r*CLIENTS+:CLIENTS];
      fresh_pick |= fresh_first[r*CLIENTS+:CLIENTS];
    end
  end

  assign express_any = |i_express;
  assign credit_any  = |i_credit;
  assign fresh_any   = |i_fresh;

  // class order
  always_comb begin
    if (express_any) begin
      o_pick = express_pick;
    end else if (credit_any) begin
      o_pick = credit_pick;
    end else begin
      o_pick = fresh_pick;
    end
  end

  assign o_valid = express_any || credit_any || fresh_any;

`ifndef SYNTHESIS
  always_comb begin
    a_pick_onehot : assert ($onehot0(o_pick));
    a_pick_valid : assert (o_valid == (o_pick != '0));
    a_pick_member : assert ((o_pick & ~(i_credit | i_express | i_fresh)) == '0);
  end
`endif

endmodule
