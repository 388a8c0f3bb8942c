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

  // a sector may also leave as the alternative status with zero data
  typedef struct {
    status_e     status;
    byte_queue_t data;
    bit          has_alternative;
    status_e     alternative;
    int          line;
  } expected_sector_t;

  expected_sector_t expected[$];
  byte_queue_t received;
  int unsigned ready_stall = READY_STALL;
  longint unsigned hold_until = 0;
  longint unsigned sectors_seen = 0;
  longint unsigned rate_bytes = 0;
  longint unsigned last_beat_cycle = 0;

  function automatic void expect_sector(input status_e status, input byte_queue_t data,
                                        input bit has_alternative, input status_e alternative,
                                        input int line);
    expected_sector_t sector;
    sector.status = status;
    sector.data = data;
    sector.has_alternative = has_alternative;
    sector.alternative = alternative;
    sector.line = line;
    expected.push_back(sector);
  endfunction

  // sectors still expected when i_rst_n falls are lost with the reset
  function automatic void flush();
    expected.delete();
    received.delete();
  endfunction

  function automatic bit drained();
    return expected.size() == 0 && received.size() == 0;
  endfunction

  function automatic void hold(input longint unsigned cycles);
    hold_until = cycle + cycles;
  endfunction

  function automatic int mismatches(input byte_queue_t reference, input bit zero, input bit print);
    int count = 0;
    foreach (received[i]) begin
      bit [7:0] wanted = zero || i >= reference.size() ? 8'h00 : reference[i];
      if (received[i] != wanted) begin
        if (print && count < DIFF_PRINT_LIMIT) begin
          $display("  byte %0d: expected %02x, seen %02x", i, wanted, received[i]);
        end
        count++;
      end
    end
    return count;
  endfunction

  function automatic void check_sector(input status_e status);
    expected_sector_t sector;
    bit length_ok;
    if (expected.size() == 0) begin
      fail($sformatf(
           "inline out: a sector of %0d bytes with status %0d left, none was expected",
           received.size(),
           status
           ));
      return;
    end
    sector = expected.pop_front();
    length_ok = received.size() == sector.data.size();
    if (length_ok && status == sector.status && mismatches(sector.data, 1'b0, 1'b0) == 0) return;
    if (length_ok && sector.has_alternative && status == sector.alternative && mismatches(
            sector.data, 1'b1, 1'b0
        ) == 0) begin
      return;
    end
    $display(
        "inline out, sector %0d of line %0d: expected status %0d%s and %0d bytes, seen status %0d and %0d bytes",
        sectors_seen, sector.line, sector.status, sector.has_alternative ? $sformatf
        (" (or %0d with zero data)", sector.alternative) : "", sector.data.size(), status,
        received.size());
    void'(mismatches(sector.data, sector.has_alternative && status == sector.alternative, 1'b1));
    fail($sformatf("inline out: sector %0d of line %0d differs", sectors_seen, sector.line));
  endfunction

  initial begin
    o_tready = 1'b0;
    forever begin
      @(negedge i_clk);
      o_tready = cycle >= hold_until && !chance(ready_stall);
      #1;
      if (!i_rst_n) begin
        o_tready = 1'b0;
        received.delete();
      end else if (i_tvalid && o_tready) begin
        for (int lane = 0; lane < BEAT_BYTES; lane++) received.push_back(i_tdata[8*lane+:8]);
        rate_bytes += BEAT_BYTES;
        last_beat_cycle = cycle + 1;
        if (inline_tracked) begin
          share_beat_t share;
          share.tenant = INLINE_SHARE_TENANT;
          share.bytes  = BEAT_BYTES;
          share.cycle  = cycle + 1;
          inline_beats.push_back(share);
        end
        if (!i_tlast && i_tuser != ST_OK) begin
          fail($sformatf("inline out: TUSER %0d on a beat without TLAST", i_tuser));
        end
        if (i_tlast) begin
          check_sector(i_tuser);
          received.delete();
          sectors_seen++;
        end
      end
    end
  end

  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !o_tready |=> i_tvalid && $stable(
      {i_tdata, i_tlast, i_tuser}
  ))
  else fail("inline out: TVALID or the beat changed before TREADY");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_tvalid
  ) && (!i_tvalid || !$isunknown(
      {i_tlast, i_tuser}
  )))
  else fail("inline out: TVALID, TLAST or TUSER unknown");

endmodule
