module tb_axis_sink
  import vb_pkg::*;
#(
    parameter int unsigned READY_STALL = 30
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_tvalid,
    output logic    o_tready,
    input  beat_t   i_tdata,
    input  logic    i_tlast,
    input  status_e i_tuser
);

  import tb_pkg::*;

  beat_t   beats   [$];
  bit      lasts   [$];
  status_e statuses[$];

  initial begin
    o_tready = 1'b0;
    forever begin
      @(negedge i_clk);
      o_tready = !chance(READY_STALL);
      #1;
      if (!i_rst_n) o_tready = 1'b0;
      else if (i_tvalid && o_tready) begin
        beats.push_back(i_tdata);
        lasts.push_back(i_tlast);
        if (i_tlast) statuses.push_back(i_tuser);
      end
    end
  end

  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !o_tready |=> i_tvalid && $stable(
      {i_tdata, i_tlast, i_tuser}
  ))
  else fail("inline out: TVALID or the beat changed before TREADY");

endmodule
