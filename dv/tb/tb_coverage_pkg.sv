package tb_coverage_pkg;

  import tb_pkg::*;

  localparam int unsigned QUEUE_BASE = 'h1000;
  localparam int unsigned QUEUE_STRIDE = 'h40;
  localparam int unsigned TENANT_BASE = 'h3000;
  localparam int unsigned TENANT_STRIDE = 'h20;
  localparam int unsigned MAX_QUEUES = 64;
  localparam int unsigned TENANTS = 16;

  typedef enum int {
    ALIGN_BEAT,
    ALIGN_BLOCK,
    ALIGN_BYTE
  } alignment_e;

  function automatic alignment_e alignment(input logic [4:0] offset);
    if (offset == 5'd0) return ALIGN_BEAT;
    if (offset[3:0] == 4'd0) return ALIGN_BLOCK;
    return ALIGN_BYTE;
  endfunction

  function automatic longint unsigned little_endian(input byte_queue_t data, input int offset,
                                                    input int size);
    longint unsigned value = 0;
    for (int i = size - 1; i >= 0; i--) value = (value << 8) | longint'(data[offset+i]);
    return value;
  endfunction

  // Classes of a package share its file, and fields read only by covergroups
  // count as unused for lint.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class stream_shape;
    bit         sgl;
    int         entries;
    bit         zero_entry;
    bit         unused_entry;
    alignment_e first_alignment;
    int         first_length;

    // walks an SGL table in memory the way the engine would use it
    function void measure(input bit is_sgl, input address_t address, input int count,
                          input longint unsigned stream_length);
      longint unsigned remaining = stream_length;
      sgl          = is_sgl;
      entries      = 0;
      zero_entry   = 1'b0;
      unused_entry = 1'b0;
      first_length = -1;
      if (!is_sgl) begin
        first_alignment = alignment(address[4:0]);
        return;
      end
      first_alignment = ALIGN_BEAT;
      for (int i = 0; i < count; i++) begin
        address_t element = '0;
        longint unsigned length = 0;
        for (int b = 7; b >= 0; b--)
        element = {element[55:0], memory_read(address + 64'(16 * i + b))};
        for (int b = 3; b >= 0; b--) begin
          length = (length << 8) | longint'(memory_read(address + 64'(16 * i + 8 + b)));
        end
        if (remaining == 0) begin
          unused_entry = 1'b1;
        end else if (length == 0) begin
          zero_entry = 1'b1;
        end else begin
          if (entries == 0) begin
            first_alignment = alignment(element[4:0]);
            first_length    = int'(length);
          end
          entries++;
          remaining = remaining > length ? remaining - length : 0;
        end
      end
    endfunction
  endclass

  class coverage_collector;

    // descriptor fields of the sampled job
    int mode;
    bit decrypt;
    longint unsigned length;
    longint unsigned aad_length;
    int tag_length;
    int unit_size;
    bit in_place;
    stream_shape source;
    stream_shape destination;
    alignment_e source_alignment;
    alignment_e destination_alignment;
    bit source_sgl;
    bit destination_sgl;
    int source_entries;
    int destination_entries;
    bit source_zero_entry;
    bit destination_zero_entry;
    bit source_unused_entry;
    bit destination_unused_entry;
    int source_first_length;
    int length_tail;

    int status;
    int cap;
    int active_queues;
    int active_tenants;
    int burst_beats;
    bit burst_write;
    bit burst_unaligned;
    logic [1:0] response;

    // host register view needed to find descriptors in memory
    address_t sq_base[MAX_QUEUES];
    int sq_log2[MAX_QUEUES];
    int queue_tenant[MAX_QUEUES];
    bit queue_active[MAX_QUEUES];
    byte_queue_t halves[longint unsigned];

    covergroup cg_job;
      cp_mode: coverpoint mode {
        bins ecb = {0};
        bins cbc = {1};
        bins ctr = {2};
        bins gcm = {3};
        bins xts = {4};
        bins invalid = {[5 : 15]};
      }
      cp_direction: coverpoint decrypt {bins encrypt = {0}; bins decrypt = {1};}
      cp_length: coverpoint length {
        bins empty = {0};
        bins partial_block = {[1 : 15]};
        bins one_block = {16};
        bins one_chunk = {[17 : 255]};
        bins chunk = {256};
        bins several_chunks = {[257 : 4095]};
        bins pages = {[4096 : $]};
      }
      cp_source_alignment: coverpoint source_alignment {
        bins beat = {ALIGN_BEAT}; bins block = {ALIGN_BLOCK}; bins byte_offset = {ALIGN_BYTE};
      }
      cp_destination_alignment: coverpoint destination_alignment {
        bins beat = {ALIGN_BEAT}; bins block = {ALIGN_BLOCK}; bins byte_offset = {ALIGN_BYTE};
      }
      cp_source_sgl: coverpoint source_sgl;
      cp_destination_sgl: coverpoint destination_sgl;
      cp_in_place: coverpoint in_place;
      x_mode_direction: cross cp_mode, cp_direction;
      x_mode_length: cross cp_mode, cp_length;
      x_alignment: cross cp_source_alignment, cp_destination_alignment;
    endgroup

    covergroup cg_gcm;
      cp_aad: coverpoint aad_length {
        bins none = {0}; bins partial_block = {[1 : 15]}; bins blocks = {[16 : $]};
      }
      cp_tag: coverpoint tag_length {bins short_tag = {[4 : 15]}; bins full_tag = {16};}
      cp_direction: coverpoint decrypt;
      x_aad_direction: cross cp_aad, cp_direction;
    endgroup

    covergroup cg_xts;
      cp_unit: coverpoint unit_size {bins job = {0}; bins sector = {1}; bins page = {2};}
      cp_stealing: coverpoint length_tail {bins whole = {0}; bins stolen = {[1 : 15]};}
      x_unit_stealing: cross cp_unit, cp_stealing;
    endgroup

    covergroup cg_sgl;
      cp_source_entries: coverpoint source_entries iff (source_sgl) {
        bins none = {0}; bins one = {1}; bins few = {[2 : 4]}; bins many = {[5 : $]};
      }
      cp_destination_entries: coverpoint destination_entries iff (destination_sgl) {
        bins none = {0}; bins one = {1}; bins few = {[2 : 4]}; bins many = {[5 : $]};
      }
      cp_source_zero_entry: coverpoint source_zero_entry iff (source_sgl);
      cp_destination_zero_entry: coverpoint destination_zero_entry iff (destination_sgl);
      cp_source_unused_entry: coverpoint source_unused_entry iff (source_sgl);
      cp_destination_unused_entry: coverpoint destination_unused_entry iff (destination_sgl);
      cp_source_first_short: coverpoint source_first_length iff (source_sgl) {
        bins partial_block = {[1 : 15]}; bins blocks = {[16 : $]};
      }
    endgroup

    covergroup cg_status;
      cp_status: coverpoint status {
        bins ok = {0};
        bins bad_descriptor = {1};
        bins key_error = {2};
        bins read_slverr = {3};
        bins read_decerr = {4};
        bins write_slverr = {5};
        bins write_decerr = {6};
        bins auth_fail = {7};
        bins aborted = {8};
        illegal_bins undefined = {[9 : $]};
      }
    endgroup

    covergroup cg_cap;
      cp_cap: coverpoint cap {
        bins pipe_slots = {1};
        bins read_tags = {2};
        bins buffer_bytes = {3};
        bins jobs = {4};
        bins cache = {5};
      }
    endgroup

    covergroup cg_queues;
      cp_queues: coverpoint active_queues {
        bins one = {1};
        bins few = {[2 : 4]};
        bins several = {[5 : 16]};
        bins many = {[17 : 63]};
        bins all = {64};
      }
      cp_tenants: coverpoint active_tenants {
        bins one = {1}; bins few = {[2 : 4]}; bins several = {[5 : 15]}; bins all = {16};
      }
    endgroup

    covergroup cg_burst;
      // A read is at most 8 beats (256 bytes), so only writes have a long bin.
      cp_read_beats: coverpoint burst_beats iff (!burst_write) {
        bins one = {1}; bins few = {[2 : 7]}; bins eight = {8};
      }
      cp_write_beats: coverpoint burst_beats iff (burst_write) {
        bins one = {1}; bins few = {[2 : 7]}; bins eight = {8}; bins long_burst = {[9 : 256]};
      }
      cp_write: coverpoint burst_write;
      cp_unaligned: coverpoint burst_unaligned;
      cp_response: coverpoint response {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
      x_response_write: cross cp_response, cp_write;
    endgroup

    function new();
      source      = new;
      destination = new;
      cg_job      = new;
      cg_gcm      = new;
      cg_xts      = new;
      cg_sgl      = new;
      cg_status   = new;
      cg_cap      = new;
      cg_queues   = new;
      cg_burst    = new;
      reset();
    endfunction

    function void reset();
      foreach (sq_base[q]) begin
        sq_base[q]      = '0;
        sq_log2[q]      = 1;
        queue_tenant[q] = 0;
      end
      halves.delete();
    endfunction

    // a host write that took effect
    function void host_write(input logic [15:0] address, input logic [31:0] data);
      int offset = int'(address);
      if (offset >= QUEUE_BASE && offset < QUEUE_BASE + QUEUE_STRIDE * MAX_QUEUES) begin
        int queue = (offset - QUEUE_BASE) / QUEUE_STRIDE;
        case ((offset - QUEUE_BASE) % QUEUE_STRIDE)
          'h00: sq_base[queue][31:0] = {data[31:8], 8'h00};
          'h04: sq_base[queue][63:32] = data;
          'h10: sq_log2[queue] = int'(data[3:0]);
          'h14: queue_tenant[queue] = int'(data[3:0]);
          'h24: queue_active[queue] = 1'b1;
          default: ;
        endcase
      end else if (offset >= TENANT_BASE && offset < TENANT_BASE + TENANT_STRIDE * TENANTS) begin
        int field = (offset - TENANT_BASE) % TENANT_STRIDE;
        if (field >= 'h04 && field <= 'h14 && data != 0) begin
          cap = field / 4;
          cg_cap.sample();
        end
      end
    endfunction

    // control read data, searched for descriptors of the known rings
    function void control_read_beat(input address_t address, input logic [255:0] data);
      foreach (sq_base[q]) begin
        address_t ring_end = sq_base[q] + (64'd64 << sq_log2[q]);
        if (queue_active[q] && address >= sq_base[q] && address < ring_end) begin
          longint unsigned key = {address[63:6], 6'd0};
          byte_queue_t bytes;
          if (!halves.exists(key)) halves[key] = '{};
          for (int i = 0; i < 32; i++) bytes.push_back(data[8*i+:8]);
          if (address[5]) halves[key] = {halves[key], bytes};
          else halves[key] = {bytes, halves[key]};
          if (halves[key].size() == 64) begin
            descriptor(halves[key]);
            halves.delete(key);
          end
          return;
        end
      end
    endfunction

    function void descriptor(input byte_queue_t entry);
      longint unsigned control = little_endian(entry, 'h00, 4);
      address_t source_address = little_endian(entry, 'h10, 8);
      address_t destination_address = little_endian(entry, 'h18, 8);
      mode       = int'(control[3:0]);
      decrypt    = control[4];
      tag_length = int'(control[12:8]);
      unit_size  = int'(control[17:16]);
      length     = little_endian(entry, 'h20, 4);
      aad_length = little_endian(entry, 'h24, 4);
      in_place   = source_address == destination_address;
      source.measure(
          control[5], source_address, int'(little_endian(entry, 'h28, 2)),
          length + (mode == 3 ? aad_length + (decrypt ? longint'(tag_length) : 64'd0) : 64'd0));
      destination.measure(control[6], destination_address, int'(little_endian(entry, 'h2A, 2)),
                          length + (mode == 3 && !decrypt ? longint'(tag_length) : 64'd0));
      source_alignment         = source.first_alignment;
      destination_alignment    = destination.first_alignment;
      source_sgl               = source.sgl;
      destination_sgl          = destination.sgl;
      source_entries           = source.entries;
      destination_entries      = destination.entries;
      source_zero_entry        = source.zero_entry;
      destination_zero_entry   = destination.zero_entry;
      source_unused_entry      = source.unused_entry;
      destination_unused_entry = destination.unused_entry;
      source_first_length      = source.first_length;
      length_tail              = int'(length % 16);
      cg_job.sample();
      if (mode == 3) cg_gcm.sample();
      if (mode == 4) cg_xts.sample();
      if (control[5] || control[6]) cg_sgl.sample();
    endfunction

    function void completion_write(input byte_queue_t entry);
      status = int'(little_endian(entry, 'h08, 2));
      cg_status.sample();
    endfunction

    function void burst(input bit is_write, input int beats, input address_t address,
                        input logic [1:0] resp);
      burst_write     = is_write;
      burst_beats     = beats;
      burst_unaligned = address[4:0] != 5'd0;
      response        = resp;
      cg_burst.sample();
    endfunction

    function void finish();
      bit tenant_seen[TENANTS];
      active_queues  = 0;
      active_tenants = 0;
      foreach (queue_active[q]) begin
        if (queue_active[q]) begin
          active_queues++;
          if (!tenant_seen[queue_tenant[q]]) active_tenants++;
          tenant_seen[queue_tenant[q]] = 1'b1;
        end
      end
      if (active_queues != 0) cg_queues.sample();
    endfunction

  endclass

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  coverage_collector collector = new;

endpackage
