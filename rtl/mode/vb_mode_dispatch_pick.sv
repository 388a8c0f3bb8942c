module vb_mode_dispatch_pick #(
    parameter  int unsigned NUM_STREAMS    = 64,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic [   NUM_STREAMS-1:0] i_req,
    input  logic [   NUM_STREAMS-1:0] i_express,
    // the grant in o_grant passed the issue check and issues now
    input  logic                      i_issued,
    output logic [   NUM_STREAMS-1:0] o_grant,
    output logic [STREAM_INDEX_W-1:0] o_grant_index
);

  // Sets every bit at or above the lowest set bit, in log2(N) OR levels.
  function automatic logic [NUM_STREAMS-1:0] fill_up(input logic [NUM_STREAMS-1:0] value);
    logic [NUM_STREAMS-1:0] result;
    result = value;
    for (int shift = 1; shift < NUM_STREAMS; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic logic [NUM_STREAMS-1:0] index_bit_mask(input int b);
    logic [NUM_STREAMS-1:0] mask;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      mask[i] = 1'((i >> b) & 1);
    end
    return mask;
  endfunction

  logic [   NUM_STREAMS-1:0] req_r;
  logic [   NUM_STREAMS-1:0] express_req_r;
  logic [   NUM_STREAMS-1:0] others;
  logic [   NUM_STREAMS-1:0] candidates;
  logic [   NUM_STREAMS-1:0] express_others;
  logic [   NUM_STREAMS-1:0] express_candidates;
  logic [   NUM_STREAMS-1:0] mask_r;
  logic [   NUM_STREAMS-1:0] express_mask_r;
  logic [   NUM_STREAMS-1:0] masked_fill;
  logic [   NUM_STREAMS-1:0] full_fill;
  logic [   NUM_STREAMS-1:0] normal_fill;
  logic [   NUM_STREAMS-1:0] express_masked_fill;
  logic [   NUM_STREAMS-1:0] express_full_fill;
  logic [   NUM_STREAMS-1:0] express_fill;
  logic                      express_pick;
  logic                      express_pick_r;
  logic [   NUM_STREAMS-1:0] pick_fill;
  logic [   NUM_STREAMS-1:0] pick_above;
  logic [   NUM_STREAMS-1:0] issued_above;
  logic [   NUM_STREAMS-1:0] grant;
  logic [STREAM_INDEX_W-1:0] grant_index;
  logic [   NUM_STREAMS-1:0] grant_r;
  logic [STREAM_INDEX_W-1:0] grant_index_r;

  // request stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
      express_req_r <= '0;
    end else begin
      req_r <= i_req;
      express_req_r <= i_req & i_express;
    end
  end

  // The stream granted in the cycle before issues in this one, so its bit is
  // left out unless no other stream of its class asks. That keeps a lone
  // stream at one issue per cycle. A lone express stream is granted again
  // even while normal streams ask, so the two grants in flight when its
  // requests end are dropped.
  assign others = req_r & ~grant_r;
  assign candidates = (others != '0) ? others : req_r;
  assign express_others = express_req_r & ~grant_r;
  assign express_candidates = (express_others != '0) ? express_others : express_req_r;

  // round robin of each class from its own pointer, masked pick wins when it
  // has a request, and the express class wins when it has any
  assign masked_fill = fill_up(candidates & mask_r);
  assign full_fill = fill_up(candidates);
  assign normal_fill = masked_fill[NUM_STREAMS-1] ? masked_fill : full_fill;
  assign express_masked_fill = fill_up(express_candidates & express_mask_r);
  assign express_full_fill = fill_up(express_candidates);
  assign express_fill = express_masked_fill[NUM_STREAMS-1] ? express_masked_fill :
      express_full_fill;
  assign express_pick = express_full_fill[NUM_STREAMS-1];
  assign pick_fill = express_pick ? express_fill : normal_fill;

  if (NUM_STREAMS > 1) begin : g_above
    assign pick_above   = {pick_fill[NUM_STREAMS-2:0], 1'b0};
    assign issued_above = fill_up(grant_r) << 1;
  end else begin : g_single
    assign pick_above   = '0;
    assign issued_above = '0;
  end

  assign grant = pick_fill & ~pick_above;

  for (genvar b = 0; b < STREAM_INDEX_W; b++) begin : g_index
    assign grant_index[b] = |(grant & index_bit_mask(b));
  end

  // pick stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r        <= '0;
      grant_index_r  <= '0;
      express_pick_r <= 1'b0;
    end else begin
      grant_r        <= grant;
      grant_index_r  <= grant_index;
      express_pick_r <= express_pick;
    end
  end

  // A pointer moves past a stream only when it issues, so a grant that the
  // issue check drops takes no turn from the streams behind it. Each class
  // keeps its own pointer, so express issues do not move the normal turn.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
      express_mask_r <= '0;
    end else if (i_issued) begin
      if (express_pick_r) begin
        express_mask_r <= issued_above;
      end else begin
        mask_r <= issued_above;
      end
    end
  end

  assign o_grant = grant_r;
  assign o_grant_index = grant_index_r;

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_r));
  a_grant_whenever_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant != '0) == (req_r != '0));
  a_grant_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_r != '0 |-> grant_r[grant_index_r]);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~req_r) == '0);
  a_issued_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issued |-> grant_r != '0);
  a_pending_left_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((express_pick ? express_req_r : req_r) & ~grant_r) != '0 |-> (grant & grant_r) == '0);
  a_express_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      express_req_r != '0 |-> (grant & ~express_req_r) == '0 && grant != '0);
  a_express_within_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (express_req_r & ~req_r) == '0);
`endif

endmodule
