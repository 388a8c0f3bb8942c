module vb_desc_admit
  import vb_pkg::*;
  import vb_desc_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // descriptor whose second half has landed
    input  logic                      i_valid,
    input  job_t                      i_job,
    input  queue_t                    i_queue,
    input  tenant_t                   i_tenant,
    input  adm_fields_t               i_fields,
    input  status_e                   i_read_status,
    // check result to the job table
    output logic                      o_chk_valid,
    output job_t                      o_chk_job,
    output queue_t                    o_chk_queue,
    output status_e                   o_chk_status,
    output key_slot_t                 o_chk_slot,
    output logic                      o_chk_need_key,
    // key store lookup
    output logic                      o_adm_valid,
    output key_slot_t                 o_adm_slot,
    output tenant_t                   o_adm_tenant,
    input  logic                      i_adm_rsp_valid,
    input  logic                      i_adm_rsp_ok,
    output logic                      o_key_valid,
    output job_t                      o_key_job,
    output queue_t                    o_key_queue,
    output logic                      o_key_ok,
    // bytes of work admitted
    output logic                      o_charge_valid,
    output queue_t                    o_charge_queue,
    output ahead_t                    o_charge_bytes,
    output logic        [CLASS_W-1:0] o_charge_class
);

  localparam logic [31:0] XTS_MIN_BYTES = 32'd16;

  typedef struct packed {
    logic               valid;
    logic               need_key;
    job_t               job;
    queue_t             queue;
    ahead_t             charge;
    logic [CLASS_W-1:0] size_class;
  } key_stage_t;

  logic                          bad;
  logic                          key_out_of_range;
  logic                          src_nonempty;
  logic                          dst_nonempty;
  logic                          gcm;
  logic                          xts;
  logic                          block_mode;
  logic                          xts_bad;
  logic       [            15:0] du_mod;
  status_e                       status;

  logic                          chk_valid_r;
  job_t                          chk_job_r;
  queue_t                        chk_queue_r;
  status_e                       chk_status_r;
  key_slot_t                     chk_slot_r;
  logic                          chk_need_key_r;
  tenant_t                       chk_tenant_r;
  logic       [STREAM_LEN_W-1:0] chk_total_r;
  logic       [STREAM_LEN_W-1:0] total;
  ahead_t                        chk_charge;
  key_stage_t                    key_stage_r      [2];

  // descriptor checks, in the order of the specification
  assign gcm = (i_fields.ctrl.mode == MODE_GCM);
  assign xts = (i_fields.ctrl.mode == MODE_XTS);
  assign block_mode = (i_fields.ctrl.mode == MODE_ECB) || (i_fields.ctrl.mode == MODE_CBC);
  assign du_mod = (i_fields.ctrl.du_size == DU_512) ? {7'd0, i_fields.length[8:0]}
      : {4'd0, i_fields.length[11:0]};
  assign xts_bad = (i_fields.length < XTS_MIN_BYTES) || (i_fields.ctrl.du_size == 2'd3)
      || ((i_fields.ctrl.du_size != DU_WHOLE) && (du_mod[15:4] == '0) && (du_mod[3:0] != '0));
  assign src_nonempty = (i_fields.length != '0)
      || (gcm && ((i_fields.aad_len != '0) || (i_fields.ctrl.decrypt && (i_fields.ctrl.tag_len != '0))));
  assign dst_nonempty = (i_fields.length != '0)
      || (gcm && !i_fields.ctrl.decrypt && (i_fields.ctrl.tag_len != '0));

  assign bad = (i_fields.ctrl.mode > MODE_XTS)
      || (block_mode && (i_fields.length[3:0] != '0))
      || ((i_fields.aad_len != '0) && !gcm)
      || (gcm && ((i_fields.ctrl.tag_len < 5'd4) || (i_fields.ctrl.tag_len > 5'd16)))
      || (xts && xts_bad)
      || (i_fields.ctrl.src_sgl && (i_fields.src_count == '0) && src_nonempty)
      || (i_fields.ctrl.dst_sgl && (i_fields.dst_count == '0) && dst_nonempty);

  // source bytes as the cutter counts them
  assign total = STREAM_LEN_W'(i_fields.length) + (gcm ? STREAM_LEN_W'(i_fields.aad_len) : '0)
      + ((gcm && i_fields.ctrl.decrypt) ? STREAM_LEN_W'(i_fields.ctrl.tag_len) : '0);

  // slots past the port width cannot reach the key store
  assign key_out_of_range = (i_fields.key_slot[15:SLOT_W] != '0);

  always_comb begin
    status = ST_OK;
    if (i_read_status != ST_OK) begin
      status = i_read_status;
    end else if (bad) begin
      status = ST_BAD_DESCRIPTOR;
    end else if (key_out_of_range) begin
      status = ST_KEY_ERROR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
      chk_need_key_r <= 1'b0;
    end else begin
      chk_valid_r <= i_valid;
      chk_need_key_r <= i_valid && (status == ST_OK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      chk_job_r <= i_job;
      chk_queue_r <= i_queue;
      chk_status_r <= status;
      chk_slot_r <= i_fields.key_slot[SLOT_W-1:0];
      chk_tenant_r <= i_tenant;
      chk_total_r <= total;
    end
  end

  assign o_chk_valid = chk_valid_r;
  assign o_chk_job = chk_job_r;
  assign o_chk_queue = chk_queue_r;
  assign o_chk_status = chk_status_r;
  assign o_chk_slot = chk_slot_r;
  assign o_chk_need_key = chk_need_key_r;

  assign chk_charge = ahead_charge(chk_total_r);

  // key lookup, answered two cycles after the request
  assign o_adm_valid = chk_need_key_r;
  assign o_adm_slot = chk_slot_r;
  assign o_adm_tenant = chk_tenant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_stage_r[0].valid <= 1'b0;
      key_stage_r[1].valid <= 1'b0;
    end else begin
      key_stage_r[0].valid <= chk_valid_r;
      key_stage_r[1].valid <= key_stage_r[0].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    key_stage_r[0].need_key <= chk_need_key_r;
    key_stage_r[0].job <= chk_job_r;
    key_stage_r[0].queue <= chk_queue_r;
    key_stage_r[0].charge <= chk_charge;
    key_stage_r[0].size_class <= class_of_charge(chk_charge);
    key_stage_r[1].need_key <= key_stage_r[0].need_key;
    key_stage_r[1].job <= key_stage_r[0].job;
    key_stage_r[1].queue <= key_stage_r[0].queue;
    key_stage_r[1].charge <= key_stage_r[0].charge;
    key_stage_r[1].size_class <= key_stage_r[0].size_class;
  end

  assign o_key_valid = key_stage_r[1].valid && key_stage_r[1].need_key;
  assign o_key_job = key_stage_r[1].job;
  assign o_key_queue = key_stage_r[1].queue;
  assign o_key_ok = i_adm_rsp_valid && i_adm_rsp_ok;

  // A job that fails a check or its key lookup is charged for the one
  // zero-length pass that ends it.
  assign o_charge_valid = key_stage_r[1].valid;
  assign o_charge_queue = key_stage_r[1].queue;
  assign o_charge_bytes = (key_stage_r[1].need_key && o_key_ok) ? key_stage_r[1].charge
      : ahead_t'(AHEAD_MIN);
  assign o_charge_class = (key_stage_r[1].need_key && o_key_ok) ? key_stage_r[1].size_class
      : CLASS_W'($clog2(
      AHEAD_MIN
  ));

`ifndef SYNTHESIS
  a_answer_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_rsp_valid == o_key_valid);
`endif

endmodule
