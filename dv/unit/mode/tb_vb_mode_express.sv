module tb_vb_mode_express;
  import vb_pkg::*;

  localparam int unsigned NUM_QUEUES = 64;
  localparam int unsigned CACHE_ENTRIES = 16;
  // inputs are driven one cycle after the sample, so the delay line is one short
  localparam int unsigned PIPE_DEPTH = SM4_PIPE_LATENCY - 1;
  localparam longint HANG_CYCLES = 5000;
  localparam longint DRAIN_CYCLES = 60;
  localparam int unsigned CHUNK_BYTES = 256;
  localparam int unsigned CHUNK_ISSUES = CHUNK_BYTES / BLOCK_BYTES;

  // claim case: output slots held by the write engine for the whole case,
  // streams issuing and streams waiting for a slot when the express chunk
  // lands
  localparam int unsigned PARKED_SLOTS = 14;
  localparam int unsigned ISSUING_STREAMS = 30;
  localparam int unsigned WAITING_STREAMS = 10;
  localparam int unsigned EXPRESS_QUEUE = 40;
  localparam longint EXPRESS_GRANT_AT = 120;
  // landing to claim, claim to first issue, and normal issues among the
  // express chunk's own
  localparam longint CLAIM_BOUND = 4;
  localparam longint ISSUE_BOUND = 10;
  localparam int unsigned CUT_IN_BOUND = 2;

  // share case: normal streams beside express streams that each land a
  // 64-byte chunk every EXPRESS_PERIOD cycles
  localparam int unsigned SHARE_NORMAL_STREAMS = 20;
  localparam int unsigned SHARE_NORMAL_CHUNKS = 6;
  localparam int unsigned SHARE_EXPRESS_STREAMS = 4;
  localparam int unsigned SHARE_EXPRESS_BYTES = 64;
  localparam longint EXPRESS_PERIOD = 40;
  localparam longint SHARE_EXPRESS_UNTIL = 3000;
  localparam longint SHARE_OUT_RETURN = 100;
  localparam longint NORMAL_GAP_BOUND = 200;

  class chunk_c;
    int queue;
    int id;
    int len;
    bit express;
    int land;
    bit granted;
    bit landed;
    longint grant_at;
    longint land_at;
    longint landed_at;
    longint claim_at;
    longint first_issue_at;
    longint last_issue_at;
    int out_slot;
    int normal_cut_in;
    bit done;
  endclass

  // clock, reset and DUT ports
  logic                                            clk;
  logic                                            rst_n = 1'b0;
  logic        [  NUM_TENANTS-1:0][CAP_PIPE_W-1:0] tenant_cap_pipe_slots = '0;
  logic        [   NUM_QUEUES-1:0]                 queue_discard = '0;
  logic        [  NUM_TENANTS-1:0]                 tenant_busy;
  logic                                            chunk_valid = 1'b0;
  chunk_t                                          chunk = '0;
  job_params_t                                     chunk_params = '0;
  logic                                            land_valid = 1'b0;
  land_t                                           land_slot = '0;
  status_e                                         land_status = ST_OK;
  logic                                            land_rd_valid;
  land_t                                           land_rd_slot;
  logic        [              7:0]                 land_rd_offset;
  block_t                                          land_rd_data = '0;
  logic                                            land_free_valid;
  land_t                                           land_free_slot;
  tenant_t                                         land_free_tenant;
  logic                                            out_avail = 1'b0;
  logic                                            out_unreserved = 1'b0;
  out_t                                            out_slot = '0;
  logic                                            out_claim;
  logic                                            out_wr_valid;
  out_t                                            out_wr_slot;
  logic        [  OUT_BLOCK_W-1:0]                 out_wr_block;
  block_t                                          out_wr_data;
  logic                                            out_done_valid;
  out_done_t                                       out_done;
  logic        [CACHE_ENTRIES-1:0]                 entry_ready = '1;
  logic        [CACHE_ENTRIES-1:0]                 entry_refused = '0;
  logic                                            unpin_valid;
  entry_t                                          unpin_entry;
  entry_t                                          h_rd_entry;
  slot_t                                           pipe_in_slot;
  block_t                                          pipe_in_block;
  block_t                                          pipe_in_side;
  slot_t                                           pipe_out_slot = '0;
  block_t                                          pipe_out_block = '0;
  block_t                                          pipe_out_side = '0;
  logic                                            tk_rd_valid;
  key_slot_t                                       tk_rd_slot;
  tenant_t                                         tk_rd_tenant;
  tk_count_t                                       tk_pending;
  logic                                            tk_answer;

  vb_mode #(
      .NUM_QUEUES   (NUM_QUEUES),
      .PIPE_INDEX   (0),
      .CACHE_ENTRIES(CACHE_ENTRIES)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_tenant_cap_pipe_slots(tenant_cap_pipe_slots),
      .i_queue_discard        (queue_discard),
      .i_inline_discard       (1'b0),
      .i_chunk_inline         (1'b0),
      .i_chunk_out            ('0),
      .o_tenant_busy          (tenant_busy),
      .i_chunk_valid          (chunk_valid),
      .i_chunk                (chunk),
      .i_chunk_params         (chunk_params),
      .i_land_valid           (land_valid),
      .i_land_slot            (land_slot),
      .i_land_status          (land_status),
      .o_land_rd_valid        (land_rd_valid),
      .o_land_rd_slot         (land_rd_slot),
      .o_land_rd_offset       (land_rd_offset),
      .i_land_rd_data         (land_rd_data),
      .o_land_free_valid      (land_free_valid),
      .o_land_free_slot       (land_free_slot),
      .o_land_free_tenant     (land_free_tenant),
      .i_out_avail            (out_avail),
      .i_out_unreserved       (out_unreserved),
      .i_tenant_write_wait    ('0),
      .i_out_spare            (1'b1),
      .i_tenant_out_many      ('0),
      .i_out_slot             (out_slot),
      .o_out_claim            (out_claim),
      .o_out_wr_valid         (out_wr_valid),
      .o_out_wr_slot          (out_wr_slot),
      .o_out_wr_block         (out_wr_block),
      .o_out_wr_data          (out_wr_data),
      .o_out_done_valid       (out_done_valid),
      .o_out_done             (out_done),
      .i_entry_ready          (entry_ready),
      .i_entry_refused        (entry_refused),
      .o_unpin_valid          (unpin_valid),
      .o_unpin_entry          (unpin_entry),
      .o_h_rd_entry           (h_rd_entry),
      .i_h                    ('0),
      .o_pipe_slot            (pipe_in_slot),
      .o_pipe_block           (pipe_in_block),
      .o_pipe_side            (pipe_in_side),
      .i_pipe_slot            (pipe_out_slot),
      .i_pipe_block           (pipe_out_block),
      .i_pipe_side            (pipe_out_side),
      .o_tk_rd_valid          (tk_rd_valid),
      .i_tk_rd_ready          (1'b0),
      .o_tk_rd_slot           (tk_rd_slot),
      .o_tk_rd_tenant         (tk_rd_tenant),
      .i_tk_rd_data_valid     (1'b0),
      .i_tk_rd_data           ('0),
      .i_tk_rd_error          (1'b0),
      .o_tk_pending           (tk_pending),
      .o_tk_answer            (tk_answer)
  );

  // chunks by queue in grant order, and the plan of grants
  chunk_c plan                         [         $];
  chunk_c granted                      [NUM_QUEUES] [$];
  int     pipe_pos                     [NUM_QUEUES];
  int     land_free_list               [         $];
  int     out_free_list                [         $];
  int     out_return_slot              [         $];
  longint out_return_at                [         $];
  int     parked                       [         $];
  longint claim_cycle                  [ OUT_SLOTS];
  slot_t  pipe_slots                   [PIPE_DEPTH];
  block_t pipe_blocks                  [PIPE_DEPTH];
  block_t pipe_sides                   [PIPE_DEPTH];
  int     pipe_pointer;

  string  test_case;
  longint cycle;
  longint last_progress;
  longint out_return_delay;
  longint last_normal_issue;
  longint normal_gap_max;
  int     errors;
  int     claims;
  int     normal_claims_beside_express;
  int     express_open;
  int     chunks_planned;
  int     chunks_done;
  int     express_done;
  bit     finished;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void add_chunk(input int queue, input int len, input bit express,
                                    input longint grant_at);
    chunk_c record;
    record = new;
    record.queue = queue;
    record.id = chunks_planned;
    record.len = len;
    record.express = express;
    record.grant_at = grant_at;
    record.land = -1;
    record.out_slot = -1;
    record.claim_at = -1;
    record.first_issue_at = -1;
    record.last_issue_at = -1;
    plan.push_back(record);
    chunks_planned++;
  endfunction

  // One grant per cycle once its cycle and a landing slot come, express
  // chunks first and otherwise in plan order, as the scheduler would.
  task automatic step_grant();
    chunk_c record;
    chunk_t broadcast;
    job_params_t params;
    int pick;

    chunk_valid <= 1'b0;
    if (land_free_list.size() == 0) return;
    pick = -1;
    foreach (plan[i]) begin
      if (plan[i].grant_at <= cycle && (pick < 0 || (plan[i].express && !plan[pick].express))) begin
        pick = i;
      end
    end
    if (pick < 0) return;
    record = plan[pick];
    plan.delete(pick);
    record.land = land_free_list.pop_front();
    record.granted = 1'b1;
    record.grant_at = cycle;
    record.land_at = cycle + 3;
    granted[record.queue].push_back(record);
    if (record.express) express_open++;
    last_progress = cycle;

    broadcast = '0;
    broadcast.job = job_t'(record.id);
    broadcast.queue = queue_t'(record.queue);
    broadcast.tenant = tenant_t'(record.queue % NUM_TENANTS);
    broadcast.pipe = '0;
    broadcast.has_tag = 1'b1;
    broadcast.land = land_t'(record.land);
    broadcast.len = chunk_len_t'(record.len);
    broadcast.section = SEC_PAYLOAD;
    broadcast.section_last = 1'b1;
    broadcast.first = 1'b1;
    broadcast.last = 1'b1;
    broadcast.express = record.express;
    params = '0;
    params.mode = MODE_ECB;
    params.length = 32'(record.len);
    chunk_valid <= 1'b1;
    chunk <= broadcast;
    chunk_params <= params;
  endtask

  // one landing per cycle, the earliest due first
  task automatic step_landings();
    chunk_c pick;
    land_valid <= 1'b0;
    pick = null;
    foreach (granted[q]) begin
      foreach (granted[q][i]) begin
        if (!granted[q][i].landed && granted[q][i].land_at <= cycle &&
            (pick == null || granted[q][i].land_at < pick.land_at)) begin
          pick = granted[q][i];
        end
      end
    end
    if (pick == null) return;
    pick.landed = 1'b1;
    pick.landed_at = cycle + 1;
    land_valid  <= 1'b1;
    land_slot   <= land_t'(pick.land);
    land_status <= ST_OK;
  endtask

  // identity cipher, a delay line
  task automatic step_pipe();
    pipe_out_slot  <= pipe_slots[pipe_pointer];
    pipe_out_block <= pipe_blocks[pipe_pointer];
    pipe_out_side  <= pipe_sides[pipe_pointer];
    pipe_slots[pipe_pointer] = pipe_in_slot;
    pipe_blocks[pipe_pointer] = pipe_in_block;
    pipe_sides[pipe_pointer] = pipe_in_side;
    pipe_pointer = (pipe_pointer + 1) % PIPE_DEPTH;
  endtask

  // issues of each chunk, and normal issues that come among an express chunk's
  function automatic void check_issue();
    chunk_c record;
    int queue;
    if (!pipe_in_slot.valid) return;
    queue = int'(pipe_in_slot.queue);
    if (pipe_pos[queue] >= granted[queue].size()) begin
      fail($sformatf("pipe slot of queue %0d without a chunk", queue));
      return;
    end
    record = granted[queue][pipe_pos[queue]];
    if (record.first_issue_at < 0) begin
      record.first_issue_at = cycle;
      record.out_slot = int'(pipe_in_slot.out_slot);
      record.claim_at = claim_cycle[pipe_in_slot.out_slot];
    end
    record.last_issue_at = cycle;
    if (pipe_in_slot.chunk_last) pipe_pos[queue]++;
    if (!record.express) begin
      if (last_normal_issue >= 0 && cycle - last_normal_issue > normal_gap_max) begin
        normal_gap_max = cycle - last_normal_issue;
      end
      last_normal_issue = cycle;
      foreach (granted[q]) begin
        foreach (granted[q][i]) begin
          if (granted[q][i].express && granted[q][i].first_issue_at >= 0 && pipe_pos[q] <= i) begin
            granted[q][i].normal_cut_in++;
          end
        end
      end
    end
  endfunction

  task automatic step_output();
    chunk_c record;
    int slot;
    bit express_waiting;

    if (out_claim) begin
      if (!out_avail || out_free_list.size() == 0 || int'(out_slot) != out_free_list[0]) begin
        fail("output claim without an offered slot");
      end else begin
        slot = out_free_list.pop_front();
        claim_cycle[slot] = cycle;
        claims++;
        express_waiting = 1'b0;
        foreach (granted[q]) begin
          foreach (granted[q][i]) begin
            if (granted[q][i].express && !granted[q][i].done) express_waiting = 1'b1;
          end
        end
        if (express_waiting) normal_claims_beside_express++;
      end
    end

    if (land_free_valid) land_free_list.push_back(int'(land_free_slot));

    if (!out_done_valid) return;
    last_progress = cycle;
    slot = int'(out_done.slot);
    if (granted[out_done.queue].size() == 0) begin
      fail($sformatf("hand-over for queue %0d without a chunk", out_done.queue));
      return;
    end
    record = granted[out_done.queue].pop_front();
    pipe_pos[out_done.queue]--;
    record.done = 1'b1;
    chunks_done++;
    if (record.express) begin
      express_done++;
      express_open--;
    end
    if (out_done.job != job_t'(record.id) || int'(out_done.bytes) != record.len ||
        out_done.status != ST_OK || out_done.discard || !out_done.first || !out_done.last ||
        slot != record.out_slot) begin
      fail($sformatf("hand-over of queue %0d chunk %0d is wrong", record.queue, record.id));
    end
    if (out_done.express != record.express) begin
      fail($sformatf(
           "hand-over of queue %0d chunk %0d has express %0d, granted %0d",
           record.queue,
           record.id,
           out_done.express,
           record.express
           ));
    end
    if (test_case == "claim" && record.express) begin
      $display(
          "express chunk: landed %0d, claimed %0d, issues %0d to %0d, %0d normal issues among them",
          record.landed_at, record.claim_at, record.first_issue_at, record.last_issue_at,
          record.normal_cut_in);
      if (record.claim_at - record.landed_at > CLAIM_BOUND) begin
        fail($sformatf(
             "express chunk claimed %0d cycles after it landed, bound %0d",
             record.claim_at - record.landed_at,
             CLAIM_BOUND
             ));
      end
      if (record.first_issue_at - record.claim_at > ISSUE_BOUND) begin
        fail($sformatf(
             "express chunk issued %0d cycles after its claim, bound %0d",
             record.first_issue_at - record.claim_at,
             ISSUE_BOUND
             ));
      end
      if (record.normal_cut_in > CUT_IN_BOUND) begin
        fail($sformatf(
             "%0d normal issues came among the express chunk's, bound %0d",
             record.normal_cut_in,
             CUT_IN_BOUND
             ));
      end
    end
    out_return_slot.push_back(slot);
    out_return_at.push_back(cycle + out_return_delay);
  endtask

  task automatic step_returns();
    for (int i = out_return_at.size() - 1; i >= 0; i--) begin
      if (out_return_at[i] <= cycle) begin
        out_free_list.push_back(out_return_slot[i]);
        out_return_slot.delete(i);
        out_return_at.delete(i);
      end
    end
    out_avail <= out_free_list.size() != 0;
    out_unreserved <= out_free_list.size() > OUT_EXPRESS_SLOTS;
    out_slot <= out_t'(out_free_list.size() != 0 ? out_free_list[0] : 0);
  endtask

  // The normal streams claim every slot they may before the express chunk is
  // granted, and those still waiting must have left the reserve free.
  function automatic void check_reserve();
    int waiting;
    if (test_case != "claim" || cycle != EXPRESS_GRANT_AT) return;
    waiting = 0;
    for (int q = 0; q < ISSUING_STREAMS + WAITING_STREAMS; q++) begin
      if (granted[q].size() != 0 && granted[q][0].first_issue_at < 0) waiting++;
    end
    $display("before the express grant: %0d claims, %0d free slots, %0d normal streams waiting",
             claims, out_free_list.size(), waiting);
    if (out_free_list.size() != OUT_EXPRESS_SLOTS) begin
      fail($sformatf(
           "%0d output slots free beside waiting normal streams, expected %0d",
           out_free_list.size(),
           OUT_EXPRESS_SLOTS
           ));
    end
    if (waiting != WAITING_STREAMS) fail("normal streams claimed into the express reserve");
  endfunction

  task automatic finish_test();
    finished = 1'b1;
    if (chunks_done != chunks_planned) begin
      fail($sformatf("%0d of %0d chunks handed over", chunks_done, chunks_planned));
    end
    $display("case %s: chunks %0d handed over (%0d express), claims %0d, cycles %0d", test_case,
             chunks_done, express_done, claims, cycle);
    if (test_case == "share") begin
      $display(
          "normal claims while express chunks were open %0d, longest gap between normal issues %0d",
          normal_claims_beside_express, normal_gap_max);
      if (normal_claims_beside_express == 0) fail("no normal claim while express chunks were open");
      if (normal_gap_max > NORMAL_GAP_BOUND) begin
        fail($sformatf(
             "normal issues stopped for %0d cycles, bound %0d", normal_gap_max, NORMAL_GAP_BOUND));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "vb_mode express test failed");
    end
    $finish;
  endtask

  always @(posedge clk) begin
    if (!finished) begin
      cycle++;
      if (cycle == 5) begin
        rst_n <= 1'b1;
      end else if (cycle > 5) begin
        step_pipe();
        check_issue();
        step_output();
        step_returns();
        check_reserve();
        step_landings();
        step_grant();
        if (plan.size() == 0 && chunks_done == chunks_planned) begin
          if (cycle - last_progress > DRAIN_CYCLES) finish_test();
        end else if (cycle - last_progress > HANG_CYCLES) begin
          fail($sformatf("no progress for %0d cycles", HANG_CYCLES));
          finish_test();
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("case=%s", test_case)) $fatal(1, "missing +case=<claim|share>");
    cycle = 0;
    errors = 0;
    pipe_pointer = 0;
    last_normal_issue = -1;
    normal_gap_max = 0;
    foreach (pipe_slots[i]) pipe_slots[i] = '0;
    foreach (pipe_pos[q]) pipe_pos[q] = 0;
    foreach (claim_cycle[i]) claim_cycle[i] = -1;
    for (int i = 0; i < LAND_SLOTS; i++) land_free_list.push_back(i);
    for (int i = 0; i < OUT_SLOTS; i++) out_free_list.push_back(i);
    case (test_case)
      "claim": begin
        out_return_delay = 10;
        for (int i = 0; i < PARKED_SLOTS; i++) parked.push_back(out_free_list.pop_front());
        for (int q = 0; q < ISSUING_STREAMS + WAITING_STREAMS; q++) begin
          add_chunk(q, CHUNK_BYTES, 1'b0, 10);
        end
        add_chunk(EXPRESS_QUEUE, CHUNK_BYTES, 1'b1, EXPRESS_GRANT_AT);
      end
      "share": begin
        out_return_delay = SHARE_OUT_RETURN;
        for (int c = 0; c < SHARE_NORMAL_CHUNKS; c++) begin
          for (int q = 0; q < SHARE_NORMAL_STREAMS; q++) add_chunk(q, CHUNK_BYTES, 1'b0, 10);
        end
        for (longint t = 20; t < SHARE_EXPRESS_UNTIL; t += EXPRESS_PERIOD) begin
          for (int e = 0; e < SHARE_EXPRESS_STREAMS; e++) begin
            add_chunk(EXPRESS_QUEUE + e, SHARE_EXPRESS_BYTES, 1'b1, t + 10 * e);
          end
        end
      end
      default: $fatal(1, "unknown case %s", test_case);
    endcase
    last_progress = 0;
  end

endmodule
