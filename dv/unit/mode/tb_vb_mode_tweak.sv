module tb_vb_mode_tweak;
  import vb_pkg::*;

  localparam int unsigned NUM_STREAMS = 64;
  localparam int unsigned STREAM_INDEX_W = $clog2(NUM_STREAMS);
  localparam int unsigned KEY_READY_RATE = 60;
  localparam int unsigned REQUEST_RATE = 50;
  localparam int unsigned STRAY_ACCEPT_RATE = 20;
  localparam int unsigned REFUSE_RATE = 5;
  localparam longint HANG_CYCLES = 5000;

  class job_c;
    int stream;
    int slot;
    block_t tweak_key;
    block_t iv;
    int length;
    int du_size;
    int units;
    block_t tweaks[$];
    int done;
  endclass

  // DUT ports
  logic                      clk;
  logic                      rst_n = 1'b0;
  logic                      accept_valid = 1'b0;
  land_t                     accept_land = '0;
  logic                      accept_first = 1'b0;
  key_slot_t                 accept_key_slot = '0;
  block_t                    accept_iv = '0;
  logic      [         31:0] accept_length = '0;
  du_size_e                  accept_du_size = DU_WHOLE;
  logic                      req_valid = 1'b0;
  logic                      req_ready;
  logic [STREAM_INDEX_W-1:0] req_stream = '0;
  logic                      req_first = 1'b0;
  land_t                     req_land = '0;
  tenant_t                   req_tenant = '0;
  logic                      tk_rd_valid;
  logic                      tk_rd_ready = 1'b0;
  key_slot_t                 tk_rd_slot;
  tenant_t                   tk_rd_tenant;
  logic                      tk_rd_data_valid = 1'b0;
  block_t                    tk_rd_data = '0;
  logic                      tk_rd_error = 1'b0;
  logic                      done_valid;
  logic [STREAM_INDEX_W-1:0] done_stream;
  logic                      none_valid;
  logic [STREAM_INDEX_W-1:0] none_stream;
  logic                      fail_valid;
  logic [STREAM_INDEX_W-1:0] fail_stream;
  logic                      front_busy;
  logic                      answer;
  logic [   NUM_TENANTS-1:0] tenant_busy;
  logic                      rd_valid = 1'b0;
  logic [STREAM_INDEX_W-1:0] rd_stream = '0;
  block_t                    rd_tweak;

  vb_mode_tweak #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_accept_valid    (accept_valid),
      .i_accept_land     (accept_land),
      .i_accept_first    (accept_first),
      .i_accept_key_slot (accept_key_slot),
      .i_accept_iv       (accept_iv),
      .i_accept_length   (accept_length),
      .i_accept_du_size  (accept_du_size),
      .i_req_valid       (req_valid),
      .o_req_ready       (req_ready),
      .i_req_stream      (req_stream),
      .i_req_first       (req_first),
      .i_req_land        (req_land),
      .i_req_tenant      (req_tenant),
      .o_tk_rd_valid     (tk_rd_valid),
      .i_tk_rd_ready     (tk_rd_ready),
      .o_tk_rd_slot      (tk_rd_slot),
      .o_tk_rd_tenant    (tk_rd_tenant),
      .i_tk_rd_data_valid(tk_rd_data_valid),
      .i_tk_rd_data      (tk_rd_data),
      .i_tk_rd_error     (tk_rd_error),
      .o_done_valid      (done_valid),
      .o_done_stream     (done_stream),
      .o_none_valid      (none_valid),
      .o_none_stream     (none_stream),
      .o_fail_valid      (fail_valid),
      .o_fail_stream     (fail_stream),
      .o_front_busy      (front_busy),
      .o_answer          (answer),
      .o_tenant_busy     (tenant_busy),
      .i_rd_valid        (rd_valid),
      .i_rd_stream       (rd_stream),
      .o_rd_tweak        (rd_tweak)
  );

  job_c   jobs_of      [NUM_STREAMS][$];
  job_c   active       [NUM_STREAMS];
  bit     seeded       [NUM_STREAMS];
  bit     pending      [NUM_STREAMS];
  int     land_of      [NUM_STREAMS];
  int     free_lands   [$];
  int     served_slot;
  bit     served_valid;
  bit     key_stage;
  block_t key_staged;
  bit     key_refused;
  int     refused_stream;
  int     fails;
  int     requests_taken;
  int     answers;
  int     read_queue   [$];
  int     read_stage;
  int     read_wait;
  longint cycle;
  longint last_progress;
  longint accepted_at  [NUM_STREAMS];
  longint latency_max;
  int     errors;
  int     jobs_total;
  int     jobs_done;
  int     tweaks_checked;
  int     nones;
  int     key_reads;
  bit     finished;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < 32'(percent);
  endfunction

  function automatic block_t random_block();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic read_vectors(input string path);
    int fd;
    string word;
    job_c job;
    block_t tweak;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    forever begin
      if ($fscanf(fd, "%s", word) != 1) $fatal(1, "vector file %s ends without its end line", path);
      if (word == "end") break;
      if (word == "job") begin
        job = new;
        void'($fscanf(fd, "%d %d %h %h %d %d %d", job.stream, job.slot, job.tweak_key, job.iv,
                      job.length, job.du_size, job.units));
        jobs_of[job.stream].push_back(job);
        jobs_total++;
      end else if (word == "tweak") begin
        void'($fscanf(fd, "%h", tweak));
        job.tweaks.push_back(tweak);
      end else begin
        $fatal(1, "vector file: unknown record %s", word);
      end
    end
    $fclose(fd);
  endtask

  // The tenant of a stream is its number modulo 16.
  function automatic tenant_t stream_tenant(input int stream);
    return tenant_t'(stream % NUM_TENANTS);
  endfunction

  // Key store port, data two cycles after the handshake. A few reads are
  // refused, with zeros and the error flag.
  task automatic step_keys();
    tk_rd_data_valid <= key_stage;
    tk_rd_data <= key_stage ? (key_refused ? '0 : key_staged) : random_block();
    tk_rd_error <= key_stage ? key_refused : 1'(chance(50));
    key_stage = 1'b0;
    if (tk_rd_valid && (tk_rd_tenant != stream_tenant(served_slot) ||
                        !tenant_busy[stream_tenant(served_slot)])) begin
      fail($sformatf("tweak key read for tenant %0d, stream %0d belongs to %0d, busy %h",
                     tk_rd_tenant, served_slot, stream_tenant(served_slot), tenant_busy));
    end
    if (tk_rd_valid && tk_rd_ready) begin
      key_reads++;
      key_stage = 1'b1;
      key_staged = random_block();
      key_refused = chance(REFUSE_RATE);
      refused_stream = served_slot;
      if (!served_valid || active[served_slot] == null) begin
        fail("tweak key read without a request being served");
      end else if (int'(tk_rd_slot) != active[served_slot].slot) begin
        fail($sformatf("tweak key read of slot %0d for stream %0d, whose job has slot %0d",
                       tk_rd_slot, served_slot, active[served_slot].slot));
      end else begin
        key_staged = active[served_slot].tweak_key;
      end
    end
    tk_rd_ready <= chance(KEY_READY_RATE);
  endtask

  // results
  task automatic step_results();
    job_c job;
    // the read is seen at the next edge and its data at the one after
    rd_valid <= 1'b0;
    if (read_stage >= 0 && read_wait > 0) begin
      read_wait--;
    end else if (read_stage >= 0) begin
      job = active[read_stage];
      if (rd_tweak !== job.tweaks[job.done]) begin
        fail($sformatf("stream %0d unit %0d tweak %h, expected %h", read_stage, job.done, rd_tweak,
                       job.tweaks[job.done]));
      end
      tweaks_checked++;
      job.done++;
      pending[read_stage] = 1'b0;
      read_stage = -1;
    end
    if (done_valid) begin
      last_progress = cycle;
      if (!pending[done_stream]) fail($sformatf("result for stream %0d without a request", done_stream));
      else if (active[done_stream].done >= active[done_stream].units)
        fail($sformatf("stream %0d got a tweak past its last unit", done_stream));
      else begin
        if (cycle - accepted_at[done_stream] > latency_max)
          latency_max = cycle - accepted_at[done_stream];
        read_queue.push_back(int'(done_stream));
      end
    end
    if (answer) answers++;
    if (fail_valid) begin
      last_progress = cycle;
      fails++;
      if (!pending[fail_stream] || int'(fail_stream) != refused_stream) begin
        fail($sformatf("failure for stream %0d, which had no refused read", fail_stream));
      end else begin
        active[fail_stream] = null;
        pending[fail_stream] = 1'b0;
        jobs_done++;
      end
    end
    if (none_valid) begin
      last_progress = cycle;
      nones++;
      if (!pending[none_stream]) fail($sformatf("end for stream %0d without a request", none_stream));
      else if (active[none_stream].done != active[none_stream].units) begin
        fail($sformatf("stream %0d ended after %0d of %0d units", none_stream,
                       active[none_stream].done, active[none_stream].units));
      end else begin
        active[none_stream] = null;
        pending[none_stream] = 1'b0;
        jobs_done++;
      end
    end
    if (read_queue.size() != 0 && read_stage < 0) begin
      read_stage = read_queue.pop_front();
      read_wait = 1;
      rd_valid <= 1'b1;
      rd_stream <= STREAM_INDEX_W'(read_stage);
    end
  endtask

  // requests, and seeds written at chunk acceptance
  task automatic step_requests();
    int candidates[$];
    int stream;
    int pick;
    job_c job;

    if (req_valid && req_ready) begin
      last_progress = cycle;
      served_valid = 1'b1;
      served_slot = int'(req_stream);
      accepted_at[req_stream] = cycle;
      // the seed was read at acceptance, so its landing slot may be reused at once
      if (req_first) free_lands.push_back(land_of[req_stream]);
      requests_taken++;
      req_valid <= 1'b0;
    end else if (req_valid) begin
      return;
    end

    accept_valid <= 1'b0;
    accept_first <= 1'b0;

    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!pending[s] && (active[s] != null || jobs_of[s].size() != 0)) candidates.push_back(s);
    end
    if (candidates.size() == 0 || !chance(REQUEST_RATE)) begin
      if (free_lands.size() != 0 && chance(STRAY_ACCEPT_RATE)) begin
        accept_valid <= 1'b1;
        accept_first <= 1'b0;
        accept_land <= land_t'($urandom_range(LAND_SLOTS - 1, 0));
        accept_key_slot <= key_slot_t'($urandom);
        accept_iv <= random_block();
        accept_length <= $urandom;
        accept_du_size <= du_size_e'($urandom_range(2, 0));
      end
      return;
    end
    stream = candidates[$urandom_range(candidates.size() - 1, 0)];

    if (active[stream] == null) begin
      if (free_lands.size() == 0) return;
      job = jobs_of[stream].pop_front();
      active[stream] = job;
      seeded[stream] = 1'b1;
      pick = $urandom_range(free_lands.size() - 1, 0);
      land_of[stream] = free_lands[pick];
      free_lands.delete(pick);
      accept_valid <= 1'b1;
      accept_first <= 1'b1;
      accept_land <= land_t'(land_of[stream]);
      accept_key_slot <= key_slot_t'(job.slot);
      accept_iv <= job.iv;
      accept_length <= 32'(job.length);
      accept_du_size <= du_size_e'(job.du_size);
      return;
    end

    pending[stream] = 1'b1;
    req_valid <= 1'b1;
    req_stream <= STREAM_INDEX_W'(stream);
    req_tenant <= stream_tenant(stream);
    req_first <= seeded[stream];
    req_land <= land_t'(seeded[stream] ? land_of[stream] : $urandom_range(LAND_SLOTS - 1, 0));
    seeded[stream] = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!finished) begin
      cycle++;
      if (cycle == 4) rst_n <= 1'b1;
      else if (cycle > 4) begin
        step_keys();
        step_results();
        step_requests();
        // the unit must go idle after its last answer, or the test hangs
        if (jobs_done == jobs_total && read_queue.size() == 0 && read_stage < 0 && !front_busy &&
            tenant_busy == '0) begin
          finished = 1'b1;
          $display("jobs %0d, tweaks checked %0d, ends %0d, key reads %0d, longest request %0d cycles",
                   jobs_done, tweaks_checked, nones, key_reads, latency_max);
          if (tweaks_checked == 0) fail("no tweak was checked");
          if (fails == 0) fail("no refused key read was reported");
          if (answers != requests_taken) begin
            fail($sformatf("%0d requests taken, %0d answered", requests_taken, answers));
          end
          $display("refused key reads %0d", fails);
          if (errors == 0) $display("TEST PASSED");
          else $fatal(1, "vb_mode_tweak unit test failed with %0d errors", errors);
          $finish;
        end else if (cycle - last_progress > HANG_CYCLES) begin
          fail($sformatf("no progress for %0d cycles", HANG_CYCLES));
          $fatal(1, "vb_mode_tweak unit test failed with %0d errors", errors);
        end
      end
    end
  end

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=<file>");
    read_vectors(path);
    for (int i = 0; i < LAND_SLOTS; i++) free_lands.push_back(i);
    read_stage = -1;
    latency_max = 0;
  end

endmodule
