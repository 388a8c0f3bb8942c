module vb_keystore_ref_sva
  import vb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 256
) (
    input logic      i_clk,
    input logic      i_rst_n,
    // writes of the key RAM
    input logic      i_ram_write,
    input key_slot_t i_ram_write_slot,
    // admissions and the descriptor engine's job table
    input logic      i_adm_valid,
    input key_slot_t i_adm_slot,
    input logic      i_adm_rsp_ok,
    input logic      i_job_valid     [NUM_JOBS],
    input logic      i_job_key_ref   [NUM_JOBS],
    input key_slot_t i_job_key_slot  [NUM_JOBS]
);

  logic      referenced;
  logic      adm_valid_d1_r;
  logic      adm_valid_d2_r;
  key_slot_t adm_slot_d1_r;
  key_slot_t adm_slot_d2_r;
  logic      admitted_r;
  key_slot_t admitted_slot_r;
  logic      ram_write_r;
  key_slot_t ram_write_slot_r;

  // jobs in the table that hold the written slot
  always_comb begin
    referenced = 1'b0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (i_job_valid[j] && i_job_key_ref[j] && i_job_key_slot[j] == i_ram_write_slot) begin
        referenced = 1'b1;
      end
    end
  end

  // admissions answered two cycles after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_valid_d1_r <= 1'b0;
      adm_valid_d2_r <= 1'b0;
      admitted_r <= 1'b0;
      ram_write_r <= 1'b0;
    end else begin
      adm_valid_d1_r <= i_adm_valid;
      adm_valid_d2_r <= adm_valid_d1_r;
      admitted_r <= adm_valid_d2_r && i_adm_rsp_ok;
      ram_write_r <= i_ram_write;
    end
    adm_slot_d1_r <= i_adm_slot;
    adm_slot_d2_r <= adm_slot_d1_r;
    admitted_slot_r <= adm_slot_d2_r;
    ram_write_slot_r <= i_ram_write_slot;
  end

  // no key slot is written while a job references it or just after its admission
  a_no_write_while_referenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ram_write |-> !referenced && !(adm_valid_d2_r && i_adm_rsp_ok &&
      adm_slot_d2_r == i_ram_write_slot) && !(admitted_r && admitted_slot_r == i_ram_write_slot))
  else $error("key slot %0d written while referenced", i_ram_write_slot);
  // an accepted admission never follows a write of its slot by one cycle
  a_no_admission_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      adm_valid_d2_r && i_adm_rsp_ok && ram_write_r |-> ram_write_slot_r != adm_slot_d2_r);

endmodule
