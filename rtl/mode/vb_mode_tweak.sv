module vb_mode_tweak
  import vb_pkg::*;
  import vb_mode_pkg::*;
#(
    parameter  int unsigned NUM_STREAMS    = 64,
    localparam int unsigned STREAM_INDEX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // accepted chunks, seed fields valid with first
    input  logic                               i_accept_valid,
    input  land_t                              i_accept_land,
    input  logic                               i_accept_first,
    input  key_slot_t                          i_accept_key_slot,
    input  block_t                             i_accept_iv,
    input  logic            [JOB_LEN_W-1:0]    i_accept_length,
    input  du_size_e                           i_accept_du_size,
    // next unit tweak of a stream, from the job seed when first
    input  logic                               i_req_valid,
    output logic                               o_req_ready,
    input  logic            [STREAM_INDEX_W-1:0] i_req_stream,
    input  logic                               i_req_first,
    input  land_t                              i_req_land,
    input  tenant_t                            i_req_tenant,
    // tweak key reads
    output logic                               o_tk_rd_valid,
    input  logic                               i_tk_rd_ready,
    output key_slot_t                          o_tk_rd_slot,
    output tenant_t                            o_tk_rd_tenant,
    input  logic                               i_tk_rd_data_valid,
    input  block_t                             i_tk_rd_data,
    input  logic                               i_tk_rd_error,
    // results
    output logic                               o_done_valid,
    output logic            [STREAM_INDEX_W-1:0] o_done_stream,
    output logic                               o_none_valid,
    output logic            [STREAM_INDEX_W-1:0] o_none_stream,
    output logic                               o_fail_valid,
    output logic            [STREAM_INDEX_W-1:0] o_fail_stream,
    // requests in the front end, and tenants with work here
    output logic                               o_front_busy,
    output logic                               o_answer,
    output logic            [NUM_TENANTS-1:0]  o_tenant_busy,
    // tweak of a stream, data in the next cycle
    input  logic                               i_rd_valid,
    input  logic            [STREAM_INDEX_W-1:0] i_rd_stream,
    output block_t                             o_rd_tweak
);

  localparam int unsigned ENGINES = 2;
  localparam int unsigned ENGINE_W = 1;
  localparam int unsigned UNITS_W = 24;
  localparam int unsigned UNIT_512_SHIFT = 9;
  localparam int unsigned UNIT_4K_SHIFT = 12;

  typedef logic [STREAM_INDEX_W-1:0] stream_index_t;
  typedef logic [UNITS_W-1:0] units_t;
  typedef logic [ENGINE_W-1:0] engine_sel_t;

  // unit number as a plain integer, key slot and units not yet started
  typedef struct packed {
    logic [BLOCK_W-1:0] number;
    key_slot_t          key_slot;
    units_t             units;
  } seed_t;

  localparam int unsigned SEED_W = $bits(seed_t);

  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_LOOKUP,
    FRONT_KEY,
    FRONT_WAIT
  } front_e;

  front_e                            front_r;
  front_e                            front_nxt;
  stream_index_t                     stream_r;
  tenant_t                           tenant_r;
  logic                              first_r;
  seed_t                             job_r;
  seed_t                             job_nxt;
  engine_sel_t                       pick;

  seed_t                             accept_seed;
  logic          [JOB_LEN_W:0]       length_512;
  logic          [JOB_LEN_W:0]       length_4k;
  logic          [SEED_W-1:0]        seed_rdata;
  logic          [SEED_W-1:0]        next_rdata;
  seed_t                             lookup;
  logic                              next_write;
  seed_t                             next_wdata;
  logic                              start;

  logic          [ENGINES-1:0]       engine_busy;
  logic          [ENGINES-1:0]       engine_done;
  block_t                            engine_block   [ENGINES];
  stream_index_t                     engine_stream_r[ENGINES];
  tenant_t                           engine_tenant_r[ENGINES];
  logic                              tweak_write;
  stream_index_t                     tweak_stream;
  block_t                            tweak_data;

  // job seeds by landing slot
  assign length_512 = {1'b0, i_accept_length} + ((JOB_LEN_W + 1)'(1) << UNIT_512_SHIFT) - 1'b1;
  assign length_4k = {1'b0, i_accept_length} + ((JOB_LEN_W + 1)'(1) << UNIT_4K_SHIFT) - 1'b1;

  always_comb begin
    accept_seed.number = block_to_le(i_accept_iv);
    accept_seed.key_slot = i_accept_key_slot;
    unique case (i_accept_du_size)
      DU_512: accept_seed.units = units_t'(length_512 >> UNIT_512_SHIFT);
      DU_4K: accept_seed.units = units_t'(length_4k >> UNIT_4K_SHIFT);
      default: accept_seed.units = units_t'(1);
    endcase
  end

  vb_ram_1r1w #(
      .DEPTH(LAND_SLOTS),
      .WIDTH(SEED_W)
  ) u_seed_ram (
      .i_clk  (i_clk),
      .i_we   (i_accept_valid && i_accept_first),
      .i_waddr(i_accept_land),
      .i_wdata(accept_seed),
      .i_re   (o_req_ready && i_req_valid && i_req_first),
      .i_raddr(i_req_land),
      .o_rdata(seed_rdata)
  );

  // next unit of every stream
  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(SEED_W)
  ) u_next_ram (
      .i_clk  (i_clk),
      .i_we   (next_write && i_rst_n),
      .i_waddr(stream_r),
      .i_wdata(next_wdata),
      .i_re   (o_req_ready && i_req_valid && !i_req_first && i_rst_n),
      .i_raddr(i_req_stream),
      .o_rdata(next_rdata)
  );

  // request front end, one request at a time
  assign o_req_ready = (front_r == FRONT_IDLE) && (engine_busy != '1);
  assign lookup = seed_t'(first_r ? seed_rdata : next_rdata);

  always_comb begin
    front_nxt = front_r;
    job_nxt = job_r;
    next_write = 1'b0;
    next_wdata = lookup;
    o_none_valid = 1'b0;
    o_fail_valid = 1'b0;
    start = 1'b0;

    unique case (front_r)
      FRONT_IDLE: begin
        if (i_req_valid && o_req_ready) begin
          front_nxt = FRONT_LOOKUP;
        end
      end
      FRONT_LOOKUP: begin
        if (lookup.units == '0) begin
          o_none_valid = 1'b1;
          front_nxt = FRONT_IDLE;
        end else begin
          job_nxt = lookup;
          next_write = 1'b1;
          next_wdata.number = lookup.number + 1'b1;
          next_wdata.units = lookup.units - 1'b1;
          front_nxt = FRONT_KEY;
        end
      end
      FRONT_KEY: begin
        if (i_tk_rd_ready) begin
          front_nxt = FRONT_WAIT;
        end
      end
      // a refused key read starts no engine
      FRONT_WAIT: begin
        if (i_tk_rd_data_valid) begin
          start = !i_tk_rd_error;
          o_fail_valid = i_tk_rd_error;
          front_nxt = FRONT_IDLE;
        end
      end
      default: front_nxt = FRONT_IDLE;
    endcase
  end

  assign o_none_stream = stream_r;
  assign o_fail_stream = stream_r;
  assign o_tk_rd_valid = front_r == FRONT_KEY;
  assign o_tk_rd_slot = job_r.key_slot;
  assign o_tk_rd_tenant = tenant_r;
  assign o_front_busy = front_r != FRONT_IDLE;
  assign o_answer = (front_r != FRONT_IDLE) && (front_nxt == FRONT_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_r  <= FRONT_IDLE;
      stream_r <= '0;
      tenant_r <= '0;
      first_r  <= 1'b0;
      job_r    <= '0;
    end else begin
      front_r <= front_nxt;
      job_r   <= job_nxt;
      if (i_req_valid && o_req_ready) begin
        stream_r <= i_req_stream;
        tenant_r <= i_req_tenant;
        first_r  <= i_req_first;
      end
    end
  end

  // tweak engines
  assign pick = engine_busy[0] ? engine_sel_t'(1) : engine_sel_t'(0);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    // the round keys are only seen inside the engine
    /* verilator lint_off UNUSEDSIGNAL */
    logic                         rk_valid;
    logic [vb_sm4_pkg::ROUND_W-1:0] rk_index;
    word_t                        rk;
    /* verilator lint_on UNUSEDSIGNAL */

    vb_sm4_iter u_iter (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_start   (start && (pick == engine_sel_t'(e))),
        .i_key     (i_tk_rd_data),
        .i_block   (block_from_le(job_r.number)),
        .o_busy    (engine_busy[e]),
        .o_rk_valid(rk_valid),
        .o_rk_index(rk_index),
        .o_rk      (rk),
        .o_done    (engine_done[e]),
        .o_block   (engine_block[e])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        engine_stream_r[e] <= '0;
        engine_tenant_r[e] <= '0;
      end else if (start && (pick == engine_sel_t'(e))) begin
        engine_stream_r[e] <= stream_r;
        engine_tenant_r[e] <= tenant_r;
      end
    end
  end

  // Engines start at least three cycles apart and take the same time, so
  // their results never meet.
  always_comb begin
    tweak_write = 1'b0;
    tweak_stream = engine_stream_r[0];
    tweak_data = engine_block[0];
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_done[e]) begin
        tweak_write = 1'b1;
        tweak_stream = engine_stream_r[e];
        tweak_data = engine_block[e];
      end
    end
  end

  vb_ram_1r1w #(
      .DEPTH(NUM_STREAMS),
      .WIDTH(BLOCK_W)
  ) u_tweak_ram (
      .i_clk  (i_clk),
      .i_we   (tweak_write && i_rst_n),
      .i_waddr(tweak_stream),
      .i_wdata(tweak_data),
      .i_re   (i_rd_valid && i_rst_n),
      .i_raddr(i_rd_stream),
      .o_rdata(o_rd_tweak)
  );

  assign o_done_valid  = tweak_write;
  assign o_done_stream = tweak_stream;

  // tenant busy
  always_comb begin
    o_tenant_busy = '0;
    if (front_r != FRONT_IDLE) begin
      o_tenant_busy[tenant_r] = 1'b1;
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_busy[e]) begin
        o_tenant_busy[engine_tenant_r[e]] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(engine_done));
  a_start_idle_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !engine_busy[pick]);
  a_key_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tk_rd_valid && !i_tk_rd_ready |=> o_tk_rd_valid && $stable(
      o_tk_rd_slot
  ) && $stable(
      o_tk_rd_tenant
  ));
  a_start_not_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !i_tk_rd_error);
  a_fail_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fail_valid |-> front_r == FRONT_WAIT && i_tk_rd_data_valid);
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_fail_valid, start, o_none_valid}
  ));
  a_key_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tk_rd_data_valid |-> front_r == FRONT_WAIT);
  a_request_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> 32'(i_req_stream) < NUM_STREAMS);
  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> !(tweak_write && (tweak_stream == i_rd_stream)));
`endif

endmodule
