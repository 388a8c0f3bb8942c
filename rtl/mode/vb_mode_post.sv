module vb_mode_post
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter int unsigned NUM_OUT_SLOTS = OUT_SLOTS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // chunk ends recorded at issue
    input  logic                        i_end_valid,
    input  out_t                        i_end_slot,
    input  status_e                     i_end_status,
    input  logic                        i_end_first,
    // output slot claims from the free list
    input  logic                        i_claim_valid,
    input  out_t                        i_claim_slot,
    input  logic                        i_claim_express,
    // pipe
    // key slot and aux are not needed after the pipe
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                       i_pipe_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  block_t                      i_pipe_block,
    input  block_t                      i_pipe_side,
    // gcm tag stage
    input  logic                        i_hold,
    input  logic                        i_tag_write,
    input  block_t                      i_tag_data,
    input  logic      [  OUT_LEN_W-1:0] i_tag_bytes,
    input  logic                        i_auth_fail,
    // output buffer
    output logic                        o_out_wr_valid,
    output out_t                        o_out_wr_slot,
    output logic      [OUT_BLOCK_W-1:0] o_out_wr_block,
    output block_t                      o_out_wr_data,
    output logic                        o_out_done_valid,
    output out_done_t                   o_out_done,
    // round-key cache
    output logic                        o_unpin_valid,
    output entry_t                      o_unpin_entry,
    // pipeline slot release
    output logic                        o_exit_valid,
    output tenant_t                     o_exit_tenant
);

  // chunk end records by output slot
  status_e                       end_status_r       [NUM_OUT_SLOTS];
  logic      [NUM_OUT_SLOTS-1:0] end_first_r;

  // express class of the chunk in each free-list slot, set at the claim
  logic      [    OUT_SLOTS-1:0] express_r;
  logic      [   (1<<OUT_W)-1:0] express_slots;

  logic                          is_data;
  logic                          steal_head;
  logic                          stolen;
  logic                          with_side;
  logic                          write;
  logic                          chunk_end;
  block_t                        keep;
  block_t                        result;
  out_done_t                     done_nxt;

  logic                          wr_valid_r;
  out_t                          wr_slot_r;
  logic      [  OUT_BLOCK_W-1:0] wr_block_r;
  block_t                        wr_data_r;
  logic                          unpin_valid_r;
  entry_t                        unpin_entry_r;
  logic                          done_stage_valid_r;
  out_done_t                     done_stage_r;
  logic                          done_valid_r;
  out_done_t                     done_r;

  always_ff @(posedge i_clk) begin
    if (i_end_valid) begin
      end_status_r[i_end_slot] <= i_end_status;
      end_first_r[i_end_slot]  <= i_end_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      express_r <= '0;
    end else if (i_claim_valid) begin
      express_r[i_claim_slot] <= i_claim_express;
    end
  end

  // the slots that chunks bring along are never express
  assign express_slots = {{((1 << OUT_W) - OUT_SLOTS) {1'b0}}, express_r};

  // post-processing
  always_comb begin
    // An xts data slot without bytes is a stolen block, and a steal slot writes
    // its side word.
    is_data = i_pipe_slot.valid && (i_pipe_slot.kind == KIND_DATA);
    steal_head = i_pipe_slot.valid && (i_pipe_slot.kind == KIND_STEAL);
    stolen = is_data && (i_pipe_slot.mode == MODE_XTS) && (i_pipe_slot.bytes == '0);
    write = ((is_data || steal_head) && !i_pipe_slot.discard && !i_hold && !stolen) || i_tag_write;
    chunk_end = i_pipe_slot.valid && i_pipe_slot.chunk_last;
    with_side = (i_pipe_slot.mode inside {MODE_CTR, MODE_GCM, MODE_XTS}) ||
        ((i_pipe_slot.mode == MODE_CBC) && i_pipe_slot.decrypt);

    keep = byte_mask(i_pipe_slot.bytes);
    if (i_tag_write) begin
      result = i_tag_data;
    end else if (steal_head) begin
      result = i_pipe_side & keep;
    end else begin
      result = (with_side ? i_pipe_block ^ i_pipe_side : i_pipe_block) & keep;
    end

    done_nxt.slot = i_pipe_slot.out_slot;
    done_nxt.job = i_pipe_slot.job;
    done_nxt.queue = i_pipe_slot.queue;
    done_nxt.tenant = i_pipe_slot.tenant;
    if (i_tag_write) begin
      done_nxt.bytes = i_tag_bytes;
    end else if (write || (stolen && !i_pipe_slot.discard)) begin
      done_nxt.bytes = {i_pipe_slot.out_block, 4'h0} + OUT_LEN_W'(i_pipe_slot.bytes);
    end else begin
      done_nxt.bytes = '0;
    end
    done_nxt.status = i_auth_fail ? ST_AUTH_FAIL : end_status_r[i_pipe_slot.out_slot];
    done_nxt.discard = i_pipe_slot.discard;
    done_nxt.first = end_first_r[i_pipe_slot.out_slot];
    done_nxt.last = i_pipe_slot.job_last;
    done_nxt.express = express_slots[i_pipe_slot.out_slot];
  end

  // pipeline slot release
  assign o_exit_valid  = i_pipe_slot.valid;
  assign o_exit_tenant = i_pipe_slot.tenant;

  // output writes and unpins, then the hand-over one cycle after the last write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      unpin_valid_r <= 1'b0;
      unpin_entry_r <= '0;
      done_stage_valid_r <= 1'b0;
      done_stage_r <= '0;
      done_valid_r <= 1'b0;
      done_r <= '0;
    end else begin
      wr_valid_r <= write;
      unpin_valid_r <= chunk_end;
      unpin_entry_r <= i_pipe_slot.entry;
      done_stage_valid_r <= chunk_end;
      done_stage_r <= done_nxt;
      done_valid_r <= done_stage_valid_r;
      done_r <= done_stage_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) begin
      wr_slot_r  <= i_pipe_slot.out_slot;
      wr_block_r <= i_pipe_slot.out_block;
      wr_data_r  <= result;
    end
  end

  assign o_out_wr_valid = wr_valid_r;
  assign o_out_wr_slot = wr_slot_r;
  assign o_out_wr_block = wr_block_r;
  assign o_out_wr_data = wr_data_r;
  assign o_unpin_valid = unpin_valid_r;
  assign o_unpin_entry = unpin_entry_r;
  assign o_out_done_valid = done_valid_r;
  assign o_out_done = done_r;

`ifndef SYNTHESIS
  a_write_block_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_wr_valid |-> 32'(o_out_wr_block) < OUT_SLOT_BLOCKS);
  a_end_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid |-> 32'(i_end_slot) < NUM_OUT_SLOTS);
  a_claim_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid |-> 32'(i_claim_slot) < OUT_SLOTS);
  a_pipe_out_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pipe_slot.valid |-> 32'(i_pipe_slot.out_slot) < NUM_OUT_SLOTS);
`endif

endmodule
