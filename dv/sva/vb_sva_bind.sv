bind vb_mode vb_mode_order_sva #(
    .NUM_QUEUES(NUM_QUEUES),
    .INLINE    (INLINE),
    .PIPE_INDEX(PIPE_INDEX)
) u_order_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_chunk_valid (i_chunk_valid),
    .i_chunk       (i_chunk),
    .i_chunk_inline(i_chunk_inline),
    .i_issue       (o_pipe_slot),
    .i_wr_valid    (o_out_wr_valid),
    .i_wr_slot     (o_out_wr_slot),
    .i_wr_block    (o_out_wr_block),
    .i_done_valid  (o_out_done_valid),
    .i_done        (o_out_done)
);

bind vb_sched vb_sched_service_sva #(
    .NUM_QUEUES       (NUM_QUEUES),
    .ROUND_HOLD_CYCLES(ROUND_HOLD_CYCLES),
    .PIN_RETRY_CYCLES (PIN_RETRY_CYCLES)
) u_service_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_queue_tenant (i_queue_tenant),
    .i_queue_weight (i_queue_weight),
    .i_tenant_weight(i_tenant_weight),
    .i_inline_weight(i_inline_weight),
    .i_offer        (i_offer),
    .i_eligible     (eligible),
    .i_grant        (o_grant),
    .i_inline_grant (o_inline_grant)
);

bind vb_top vb_keystore_ref_sva #(
    .NUM_JOBS(NUM_JOBS)
) u_keystore_ref_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_ram_write     (u_keystore.u_sram.ram_enable && u_keystore.u_sram.i_wr_valid),
    .i_ram_write_slot(u_keystore.u_sram.i_wr_slot),
    .i_adm_valid     (adm_valid),
    .i_adm_slot      (adm_slot),
    .i_adm_rsp_ok    (adm_rsp_valid && adm_rsp_ok),
    .i_job_valid     (u_desc.u_jobs.valid_r),
    .i_job_key_ref   (u_desc.u_jobs.key_ref_r),
    .i_job_key_slot  (u_desc.u_jobs.key_slot_r)
);
