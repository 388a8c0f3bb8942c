module vb_keycache_fill
  import vb_pkg::*;
  import vb_sm4_pkg::*;
#(
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned CACHE_ENTRIES = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // entries waiting for a fill, and the tags the fill reads
    input  logic      [CACHE_ENTRIES-1:0] i_pending,
    input  logic      [CACHE_ENTRIES-1:0] i_zero,
    input  key_slot_t                     i_tag              [CACHE_ENTRIES],
    input  tenant_t                       i_owner            [CACHE_ENTRIES],
    // fill events
    output logic      [CACHE_ENTRIES-1:0] o_start,
    output entry_t                        o_entry,
    output logic                          o_refused,
    output logic                          o_done,
    output logic                          o_writing,
    // only the assertions of the cache look at the idle flag
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                          o_idle,
    /* verilator lint_on UNUSEDSIGNAL */
    // key store
    output logic                          o_key_rd_valid,
    input  logic                          i_key_rd_ready,
    output key_slot_t                     o_key_rd_slot,
    output tenant_t                       o_key_rd_tenant,
    input  logic                          i_key_rd_data_valid,
    input  logic                          i_key_rd_error,
    // the tweak key half of the slot is not cached
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [        KEY_W-1:0] i_key_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // entries zeroed by an invalidation
    input  logic      [CACHE_ENTRIES-1:0] i_zero_vec,
    // round keys
    input  entry_t                        i_rk_entry         [    NUM_PIPES][ROUNDS],
    input  logic                          i_rk_decrypt       [    NUM_PIPES][ROUNDS],
    output word_t                         o_rk               [    NUM_PIPES][ROUNDS],
    // hash subkey
    input  entry_t                        i_h_rd_entry       [    NUM_PIPES],
    output block_t                        o_h                [    NUM_PIPES]
);

  localparam int unsigned INDEX_W = (CACHE_ENTRIES > 1) ? $clog2(CACHE_ENTRIES) : 1;

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_READ,
    FILL_WAIT,
    FILL_RUN
  } fill_state_e;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [INDEX_W-1:0] position(input entry_t entry);
    return INDEX_W'(entry);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  fill_state_e                     fill_state_r;
  fill_state_e                     fill_state_nxt;
  entry_t                          fill_entry_r;
  key_slot_t                       fill_slot_r;
  tenant_t                         fill_tenant_r;
  logic                            fill_refused_r;
  logic        [CACHE_ENTRIES-1:0] fill_grant;
  logic        [      INDEX_W-1:0] fill_grant_index;
  logic                            fill_grant_valid;
  logic                            fill_idle;
  logic                            iter_start;
  // only the assertions look at the engine's busy flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            iter_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            iter_rk_valid;
  logic        [      ROUND_W-1:0] iter_rk_index;
  word_t                           iter_rk;
  logic                            iter_done;
  block_t                          iter_block;

  // fill sequence
  assign fill_idle = (fill_state_r == FILL_IDLE);

  vb_rr_arb #(
      .N(CACHE_ENTRIES)
  ) u_fill_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (fill_idle ? (i_pending & ~i_zero) : '0),
      .i_advance    (fill_idle),
      .o_grant      (fill_grant),
      .o_grant_index(fill_grant_index),
      .o_valid      (fill_grant_valid)
  );

  always_comb begin
    fill_state_nxt = fill_state_r;
    iter_start = 1'b0;
    case (fill_state_r)
      FILL_IDLE: begin
        if (fill_grant_valid) begin
          fill_state_nxt = FILL_READ;
        end
      end
      FILL_READ: begin
        if (i_key_rd_ready) begin
          fill_state_nxt = FILL_WAIT;
        end
      end
      FILL_WAIT: begin
        if (i_key_rd_data_valid) begin
          iter_start = 1'b1;
          fill_state_nxt = FILL_RUN;
        end
      end
      default: begin
        if (iter_done) begin
          fill_state_nxt = FILL_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_state_r <= FILL_IDLE;
    end else begin
      fill_state_r <= fill_state_nxt;
    end
  end

  // the fill reads the key for the entry's owner
  always_ff @(posedge i_clk) begin
    if (fill_idle && fill_grant_valid) begin
      fill_entry_r  <= entry_t'(fill_grant_index);
      fill_slot_r   <= i_tag[fill_grant_index];
      fill_tenant_r <= i_owner[fill_grant_index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_refused_r <= 1'b0;
    end else if (fill_state_r == FILL_WAIT && i_key_rd_data_valid) begin
      fill_refused_r <= i_key_rd_error;
    end
  end

  assign o_key_rd_valid  = (fill_state_r == FILL_READ);
  assign o_key_rd_slot   = fill_slot_r;
  assign o_key_rd_tenant = fill_tenant_r;

  // Key rounds and the encryption of the zero block run together, so H is ready with the
  // schedule.
  vb_sm4_iter u_iter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (iter_start),
      .i_key     (i_key_rd_data[BLOCK_W-1:0]),
      .i_block   ('0),
      .o_busy    (iter_busy),
      .o_rk_valid(iter_rk_valid),
      .o_rk_index(iter_rk_index),
      .o_rk      (iter_rk),
      .o_done    (iter_done),
      .o_block   (iter_block)
  );

  vb_keycache_store #(
      .NUM_PIPES    (NUM_PIPES),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word_we   (iter_rk_valid),
      .i_word_round(iter_rk_index),
      .i_word_entry(fill_entry_r),
      .i_word_data (iter_rk),
      .i_h_we      (iter_done),
      .i_h_entry   (fill_entry_r),
      .i_h_data    (iter_block),
      .i_zero      (i_zero_vec),
      .i_rk_entry  (i_rk_entry),
      .i_rk_decrypt(i_rk_decrypt),
      .o_rk        (o_rk),
      .i_h_rd_entry(i_h_rd_entry),
      .o_h         (o_h)
  );

  // outputs
  assign o_start = fill_grant;
  assign o_entry = fill_entry_r;
  assign o_refused = fill_refused_r;
  assign o_done = iter_done;
  assign o_writing = iter_rk_valid || iter_done;
  assign o_idle = fill_idle;

`ifndef SYNTHESIS
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(fill_state_r));
  a_iter_with_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iter_busy |-> fill_state_r == FILL_RUN);
  a_key_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_key_rd_data_valid |-> fill_state_r == FILL_WAIT);
  a_fill_tenant_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !fill_idle |-> fill_tenant_r == i_owner[position(
      fill_entry_r
  )]);
  a_refused_zero_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iter_start && i_key_rd_error |-> i_key_rd_data == '0);
`endif

endmodule
