module tb_axis_source
  import vb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output beat_t                     o_tdata,
    output logic                      o_tlast,
    output logic  [INLINE_USER_W-1:0] o_tuser
);

  import tb_pkg::*;

  typedef struct {
    logic [INLINE_USER_W-1:0] user;
    byte_queue_t data;
  } sector_t;

  sector_t sectors[$];
  int unsigned beats_sent;
  bit taken;
  // percentage of beats held back by one cycle or more, set by the program
  int unsigned valid_gap = 0;
  longint unsigned hold_until = 0;
  longint unsigned beats_taken = 0;
  longint unsigned first_taken_cycle = 0;
  bit first_taken_seen = 1'b0;

  function automatic void send(input logic [INLINE_USER_W-1:0] user, input byte_queue_t data);
    sector_t sector;
    sector.user = user;
    sector.data = data;
    sectors.push_back(sector);
  endfunction

  function automatic bit idle();
    return sectors.size() == 0 && !o_tvalid;
  endfunction

  // no new beat is offered before the given number of cycles has passed
  function automatic void pause(input longint unsigned cycles);
    hold_until = cycle + cycles;
  endfunction

  function automatic void restart_rate();
    first_taken_seen = 1'b0;
  endfunction

  function automatic void present();
    int unsigned beats = (sectors[0].data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    int unsigned offset = beats_sent * BEAT_BYTES;
    o_tvalid = 1'b1;
    o_tlast  = beats_sent + 1 >= beats;
    o_tuser  = beats_sent == 0 ? sectors[0].user : '0;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      o_tdata[8*lane+:8] = offset + lane < sectors[0].data.size() ? sectors[0].data[offset+lane] : 8'h00;
    end
  endfunction

  // A sector is offered beat by beat, each beat held until it is taken. The
  // beat goes out half a time unit after the falling edge, so a sector queued
  // by the program in the cycle that ends a reset still meets the first rising
  // edge with i_rst_n high.
  initial begin
    o_tvalid   = 1'b0;
    o_tdata    = '0;
    o_tlast    = 1'b0;
    o_tuser    = '0;
    beats_sent = 0;
    taken      = 1'b0;
    forever begin
      @(negedge i_clk);
      #0.5;
      if (taken) begin
        o_tvalid = 1'b0;
        taken    = 1'b0;
      end
      if (!o_tvalid && sectors.size() != 0 && cycle >= hold_until && !chance(valid_gap)) present();
      #0.5;
      if (!i_rst_n) begin
        sectors.delete();
        beats_sent = 0;
        o_tvalid   = 1'b0;
      end else if (o_tvalid && i_tready) begin
        beats_sent++;
        beats_taken++;
        taken = 1'b1;
        if (!first_taken_seen) begin
          first_taken_cycle = cycle + 1;
          first_taken_seen  = 1'b1;
        end
        if (o_tlast) begin
          void'(sectors.pop_front());
          beats_sent = 0;
          // the port stops being backlogged when it takes the last beat it was offered
          if (sectors.size() == 0 && inline_tracked && !backlog_ends.exists(
                  INLINE_SHARE_TENANT
              )) begin
            backlog_ends[INLINE_SHARE_TENANT] = cycle + 1;
          end
        end
      end
    end
  end

endmodule
