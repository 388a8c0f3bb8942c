module vb_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [      WIDTH-1:0] o_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam logic [COUNT_WIDTH-1:0] FULL = COUNT_WIDTH'(DEPTH);
  localparam logic [POINTER_WIDTH-1:0] LAST = POINTER_WIDTH'(DEPTH - 1);

  logic [        WIDTH-1:0] storage_r       [DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_r;
  logic [POINTER_WIDTH-1:0] read_pointer_r;
  logic [  COUNT_WIDTH-1:0] count_r;
  logic [  COUNT_WIDTH-1:0] count_nxt;
  logic                     valid_r;
  logic                     ready_r;
  logic                     push;
  logic                     pop;

  // handshakes, both sides held off while in reset
  assign o_ready = ready_r && i_rst_n;
  assign o_valid = valid_r && i_rst_n;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // occupancy
  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid_r <= 1'b0;
      ready_r <= 1'b1;
      write_pointer_r <= '0;
      read_pointer_r <= '0;
    end else begin
      count_r <= count_nxt;
      valid_r <= count_nxt != '0;
      ready_r <= count_nxt != FULL;
      if (push) begin
        write_pointer_r <= (write_pointer_r == LAST) ? '0 : write_pointer_r + 1'b1;
      end
      if (pop) begin
        read_pointer_r <= (read_pointer_r == LAST) ? '0 : read_pointer_r + 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      storage_r[write_pointer_r] <= i_data;
    end
  end

  assign o_data  = storage_r[read_pointer_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
  a_valid_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0));
  a_ready_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (count_r != FULL));
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_pointers_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(write_pointer_r) < DEPTH && 32'(read_pointer_r) < DEPTH);
`endif

endmodule
