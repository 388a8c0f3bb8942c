package tb_pkg;

  localparam int unsigned MEMORY_BEAT_BYTES = 32;
  localparam int unsigned AXI_IDS = 128;
  localparam int unsigned DIFF_PRINT_LIMIT = 16;
  localparam real CLOCK_MHZ = 533.0;

  typedef logic [63:0] address_t;
  typedef byte unsigned byte_queue_t[$];

  typedef struct {
    address_t   low;
    address_t   high;
    logic [1:0] response;
  } error_range_t;

  typedef struct {
    address_t low;
    address_t high;
  } range_t;

  // result of the test

  string test_name = "";
  bit test_failed = 1'b0;
  bit test_passed = 1'b0;
  bit defer_finish = 1'b0;
  string first_failure = "";
  int unsigned failure_count = 0;
  longint unsigned cycle;

  function automatic void fail(input string reason);
    failure_count++;
    if (!test_failed) begin
      test_failed   = 1'b1;
      first_failure = reason;
    end
    $display("ERROR cycle %0d: %s", cycle, reason);
    if (!defer_finish) $finish;
  endfunction

  // memory behaviour, set by the program

  int unsigned read_latency_min = 4;
  int unsigned read_latency_max = 16;
  int unsigned write_latency_min = 4;
  int unsigned write_latency_max = 16;
  int unsigned stall_ar = 0;
  int unsigned stall_r = 0;
  int unsigned stall_aw = 0;
  int unsigned stall_w = 0;
  int unsigned stall_b = 0;
  int unsigned interleave = 0;
  // ready R and B responses oldest first instead of a random pick
  bit oldest_first = 1'b0;
  error_range_t error_ranges[$];
  range_t allow_ranges[$];
  range_t written_ranges[$];

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned draw(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return $urandom_range(high, low);
  endfunction

  // measurement records, filled by the memory as transfers are taken

  typedef struct {
    int unsigned     tenant;
    longint unsigned bytes;
    longint unsigned cycle;
  } share_beat_t;

  typedef struct {
    address_t    address;
    int unsigned tenant;
  } backlog_mark_t;

  // payload beats of tracked destinations, in the order their data was taken
  int unsigned tracked_beats[address_t];
  share_beat_t share_beats[$];
  // a tenant is backlogged until the first read of the last source byte of one of its queues
  backlog_mark_t backlog_marks[$];
  longint unsigned backlog_ends[int unsigned];
  // a queue kept busy beside a timed job, until the first read of its last source byte
  address_t busy_marks[$];
  longint unsigned busy_ends[int unsigned];
  bit busy_kept = 1'b0;
  // the inline port takes part in a fairness measurement as one more tenant
  localparam int unsigned INLINE_SHARE_TENANT = 16;
  bit inline_tracked = 1'b0;
  share_beat_t inline_beats[$];
  // cycles at which each completion entry was taken by the memory
  longint unsigned completion_cycles[address_t][$];

  // port rules

  typedef struct {
    address_t    destination;
    byte_queue_t data;
    int          line;
  } completion_data_t;

  // destination bytes that must be in memory when the completion entry is written
  completion_data_t completion_data[address_t][$];
  int unsigned completion_data_checked = 0;
  // payload read beats outstanding, limit 0 when the rule is not checked
  int unsigned read_beats_limit = 0;
  // payload reads outstanding per tenant, by the tenant's source bytes
  int unsigned read_tracked_beats[address_t];
  int unsigned read_caps[int unsigned];
  // payload write ID limits per tracked tenant
  bit write_ids_checked = 1'b0;
  int unsigned write_ids_limit;
  int unsigned write_ids_stalled;
  int unsigned write_ids_carry;
  int unsigned write_ids_stall_cycles;

  // rings whose descriptors and completions count the job entries of a tenant
  typedef struct {
    address_t    sq_low;
    address_t    sq_high;
    address_t    cq_low;
    address_t    cq_high;
    int unsigned tenant;
  } job_rings_t;
  job_rings_t job_rings[$];
  int unsigned job_caps[int unsigned];

  // Completion rings whose entries are checked as each entry's beat is taken. The head follows
  // the program's CQ_HEAD writes from the moment the write is started, and the guard holds only
  // while its queue is neither enabled again nor reset.
  typedef struct {
    int unsigned queue;
    address_t    base;
    int unsigned entries;
    int unsigned head;
    int unsigned tail;
  } cq_guard_t;
  cq_guard_t cq_guards[$];
  localparam int unsigned CQ_ENTRY_BYTES = 16;
  localparam int unsigned CQ_GUARD_SPILL = 256;

  function automatic void guard_head(input int unsigned queue, input int unsigned head);
    foreach (cq_guards[i]) begin
      if (cq_guards[i].queue == queue) cq_guards[i].head = head % cq_guards[i].entries;
    end
  endfunction

  // an entry must be the ring's next one, written while the entry after it is not CQ_HEAD
  function automatic void guard_completion(input address_t address);
    foreach (cq_guards[i]) begin
      cq_guard_t guard = cq_guards[i];
      address_t high = guard.base + 64'(CQ_ENTRY_BYTES * guard.entries);
      int unsigned index;
      if (address < guard.base || address >= high + 64'(CQ_GUARD_SPILL)) continue;
      if (address >= high) begin
        fail($sformatf(
             "queue %0d: completion written at %h, past the end %h of its ring of %0d entries",
             guard.queue,
             address,
             high,
             guard.entries
             ));
        return;
      end
      index = int'((address - guard.base) / CQ_ENTRY_BYTES);
      if (index != guard.tail || (guard.tail + 1) % guard.entries == guard.head) begin
        fail($sformatf(
             "queue %0d: completion written at entry %0d while CQ_TAIL is %0d and CQ_HEAD %0d in a ring of %0d",
             guard.queue,
             index,
             guard.tail,
             guard.head,
             guard.entries
             ));
        return;
      end
      cq_guards[i].tail = (guard.tail + 1) % guard.entries;
    end
  endfunction

  function automatic void read_track(input address_t low, input address_t high,
                                     input int unsigned tenant);
    for (address_t beat = low >> 5; beat < (high + 31) >> 5; beat++) begin
      read_tracked_beats[beat] = tenant;
    end
  endfunction

  function automatic void track(input address_t low, input address_t high,
                                input int unsigned tenant);
    for (address_t beat = low >> 5; beat < (high + 31) >> 5; beat++) tracked_beats[beat] = tenant;
  endfunction

  function automatic void read_issued(input address_t low, input address_t high,
                                      input longint unsigned taken);
    foreach (backlog_marks[i]) begin
      if (low <= backlog_marks[i].address && backlog_marks[i].address < high &&
          !backlog_ends.exists(
              backlog_marks[i].tenant
          )) begin
        backlog_ends[backlog_marks[i].tenant] = taken;
      end
    end
    foreach (busy_marks[i]) begin
      if (low <= busy_marks[i] && busy_marks[i] < high && !busy_ends.exists(i)) busy_ends[i] = taken;
    end
  endfunction

  // sparse host memory, bytes never written read as zero

  bit [7:0] memory[address_t];

  function automatic bit [7:0] memory_read(input address_t address);
    if (memory.exists(address)) return memory[address];
    return 8'h00;
  endfunction

  function automatic void memory_write(input address_t address, input bit [7:0] data);
    memory[address] = data;
  endfunction

  function automatic logic [1:0] access_response(input address_t low, input address_t high);
    foreach (error_ranges[i]) begin
      if (low < error_ranges[i].high && error_ranges[i].low < high) begin
        return error_ranges[i].response;
      end
    end
    return 2'b00;
  endfunction

  function automatic bit allowed(input address_t low, input address_t high);
    address_t position = low;
    bit progress = 1'b1;
    while (position < high && progress) begin
      progress = 1'b0;
      foreach (allow_ranges[i]) begin
        if (allow_ranges[i].low <= position && position < allow_ranges[i].high) begin
          position = allow_ranges[i].high;
          progress = 1'b1;
        end
      end
    end
    return position >= high;
  endfunction

  // program text

  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'd13;
  endfunction

  function automatic void split_words(input string line, output string words[$]);
    int start = -1;
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_space(line[i])) begin
        if (start >= 0) words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit hex_digit(input byte character, output logic [3:0] value);
    if (character >= "0" && character <= "9") value = 4'(character - 8'h30);
    else if (character >= "a" && character <= "f") value = 4'(character - 8'h57);
    else if (character >= "A" && character <= "F") value = 4'(character - 8'h37);
    else return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit parse_hex(input string text, output logic [63:0] value);
    logic [3:0] digit;
    value = '0;
    if (text.len() == 0 || text.len() > 16) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (!hex_digit(text[i], digit)) return 1'b0;
      value = {value[59:0], digit};
    end
    return 1'b1;
  endfunction

  function automatic bit parse_decimal(input string text, output longint unsigned value);
    value = 0;
    if (text.len() == 0 || text.len() > 18) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") return 1'b0;
      value = value * 10 + longint'(text[i]) - 48;
    end
    return 1'b1;
  endfunction

  function automatic bit parse_bytes(input string text, output byte_queue_t data);
    logic [3:0] high;
    logic [3:0] low;
    data.delete();
    if (text.len() % 2 != 0) return 1'b0;
    for (int i = 0; i < text.len(); i += 2) begin
      if (!hex_digit(text[i], high) || !hex_digit(text[i+1], low)) return 1'b0;
      data.push_back({high, low});
    end
    return 1'b1;
  endfunction

  function automatic string hex_string(input byte_queue_t data);
    string text = "";
    foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
    return text;
  endfunction

  function automatic string gbps_text(input longint unsigned bytes, input longint unsigned cycles);
    real gbps;
    if (cycles == 0) return "inf";
    gbps = real'(bytes) * 8.0 * CLOCK_MHZ / real'(cycles) / 1000.0;
    return $sformatf("%0.3f", gbps);
  endfunction

  // transactions of the memory

  // Classes of a package share its file, and fields used only through handles
  // count as unused for lint.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  class read_txn;
    logic [6:0] id;
    int tenant = -1;
    address_t address;
    int unsigned beats;
    int unsigned next_beat;
    longint unsigned taken_cycle;
    longint unsigned ready_cycle;
    logic [1:0] response;
  endclass

  class write_txn;
    logic [6:0] id;
    int tenant = -1;
    address_t address;
    int unsigned beats;
    bit has_address;
    bit data_done;
    logic [255:0] data[$];
    logic [31:0] strobes[$];
    longint unsigned beat_cycles[$];
    longint unsigned address_cycle;
    longint unsigned ready_cycle;
    logic [1:0] response;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
