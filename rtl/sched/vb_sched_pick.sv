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

  localparam int unsigned LEVELS = 7;

  logic [CLIENTS-1:0] level       [LEVELS];
  logic [ LEVELS-1:0] level_any;
  logic [ LEVELS-1:0] level_first;
  logic [CLIENTS-1:0] chosen;
  logic [CLIENTS-1:0] below;

  // priority levels
  // An express client goes ahead of the holder, which keeps its turn.
  // Clients with credit left from a turn they started while the holder was
  // blocked come next. New turns start after the last granted client.
  assign level[0] = i_express & i_after;
  assign level[1] = i_express;
  assign level[2] = i_credit & i_last;
  assign level[3] = i_credit & i_after;
  assign level[4] = i_credit;
  assign level[5] = i_fresh & i_after;
  assign level[6] = i_fresh;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level_any
    assign level_any[l] = |level[l];
  end

  // first nonempty level
  always_comb begin
    level_first = '0;
    for (int l = 0; l < LEVELS; l++) begin
      if (level_any[l] && level_first == '0) begin
        level_first[l] = 1'b1;
      end
    end
  end

  always_comb begin
    chosen = '0;
    for (int l = 0; l < LEVELS; l++) begin
      chosen |= level[l] & {CLIENTS{level_first[l]}};
    end
  end

  // lowest set bit
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < CLIENTS; i++) begin
      below[i] = seen;
      seen |= chosen[i];
    end
  end

  assign o_pick  = chosen & ~below;
  assign o_valid = |level_any;

`ifndef SYNTHESIS
  always_comb begin
    a_pick_onehot : assert ($onehot0(o_pick));
    a_pick_valid : assert (o_valid == (o_pick != '0));
    a_pick_member : assert ((o_pick & ~(i_credit | i_express | i_fresh)) == '0);
  end
`endif

endmodule
