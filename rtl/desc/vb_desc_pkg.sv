package vb_desc_pkg;
  import vb_pkg::*;

  // chunks of one job granted and not yet retired
  localparam int unsigned JOB_CHUNKS_W = 8;

  localparam int unsigned STREAM_LEN_W = 34;
  localparam int unsigned DST_LEN_W = 33;
  localparam int unsigned SGL_COUNT_W = 16;
  localparam int unsigned DESC_HALF_W = DATA_W;
  localparam int unsigned STORE_READERS = 3;

  // descriptor store readers, in arbiter order
  localparam int unsigned READER_CUT = 0;
  localparam int unsigned READER_DST = 1;
  localparam int unsigned READER_CMPL = 2;

  // work fetched ahead of the scheduler, in source bytes
  localparam int unsigned AHEAD_LIMIT = 8192;
  localparam int unsigned AHEAD_MIN = 16;
  localparam int unsigned AHEAD_W = 20;
  localparam int unsigned CLASS_W = 4;
  localparam int unsigned QUEUE_JOBS_MAX = 64;

  // control read tags, the low ones for queues with no job
  localparam int unsigned CTRL_PRIO_TAGS = 8;
  localparam int unsigned CTRL_READS_QUEUE = 8;
  localparam int unsigned CTRL_READS_TENANT = 12;

  typedef logic [DESC_HALF_W-1:0] desc_half_t;
  typedef logic [AHEAD_W-1:0] ahead_t;

  // one scatter-gather element as kept in the element buffers
  typedef struct packed {
    logic [31:0] len;
    addr_t       addr;
  } sgl_elem_t;

  typedef struct packed {
    sgl_elem_t upper;
    sgl_elem_t lower;
  } sgl_pair_t;

  // scatter-gather table read, one beat of two entries
  typedef struct packed {
    queue_t     queue;
    addr_t      addr;
    logic [1:0] lanes;
  } sgl_req_t;

  // source cursor of one queue
  typedef struct packed {
    section_e                section;
    logic [31:0]             sec_remain;
    logic [31:0]             pay_next;
    logic [4:0]              tag_next;
    logic [STREAM_LEN_W-1:0] total;
    logic                    first;
    logic                    sgl;
    addr_t                   addr;
    logic [31:0]             elem_remain;
    addr_t                   table_addr;
    logic [SGL_COUNT_W-1:0]  count_left;
  } src_cursor_t;

  // destination cursor of one queue
  typedef struct packed {
    addr_t                  addr;
    logic [31:0]            elem_remain;
    logic [DST_LEN_W-1:0]   total;
    logic                   sgl;
    addr_t                  table_addr;
    logic [SGL_COUNT_W-1:0] count_left;
    status_e                err;
  } dst_cursor_t;

  // destination request waiting for its scatter-gather element
  typedef struct packed {
    out_ref_t             slot;
    job_t                 job;
    logic [OUT_LEN_W-1:0] bytes;
  } dst_park_t;

  // chunk waiting for its grant
  typedef struct packed {
    job_t       job;
    tenant_t    tenant;
    key_slot_t  key_slot;
    addr_t      addr;
    chunk_len_t len;
    section_e   section;
    logic       section_last;
    logic       first;
    logic       last;
  } pend_chunk_t;

  // descriptor fields checked at admission
  typedef struct packed {
    desc_ctrl_t  ctrl;
    logic [15:0] key_slot;
    logic [31:0] length;
    logic [31:0] aad_len;
    logic [15:0] src_count;
    logic [15:0] dst_count;
  } adm_fields_t;

  // a job event that may complete the head of its queue
  typedef struct packed {
    logic   valid;
    job_t   job;
    queue_t queue;
  } job_touch_t;

  function automatic status_e read_status(input axi_resp_e resp);
    case (resp)
      RESP_SLVERR: return ST_READ_SLVERR;
      RESP_DECERR: return ST_READ_DECERR;
      default: return ST_OK;
    endcase
  endfunction

  // SGL entries in one beat, each an sgl_entry_t whose reserved word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sgl_pair_t sgl_pair_from_beat(input beat_t beat);
    sgl_entry_t lower;
    sgl_entry_t upper;
    sgl_pair_t  pair;
    lower = sgl_entry_t'(beat[$bits(sgl_entry_t)-1:0]);
    upper = sgl_entry_t'(beat[DATA_W-1:$bits(sgl_entry_t)]);
    pair.lower.addr = lower.addr;
    pair.lower.len = lower.len;
    pair.upper.addr = upper.addr;
    pair.upper.len = upper.len;
    return pair;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // charge of a job with this many source bytes left to cut
  function automatic ahead_t ahead_charge(input logic [STREAM_LEN_W-1:0] bytes);
    if (bytes >= STREAM_LEN_W'(AHEAD_LIMIT)) begin
      return ahead_t'(AHEAD_LIMIT);
    end
    if (bytes < STREAM_LEN_W'(AHEAD_MIN)) begin
      return ahead_t'(AHEAD_MIN);
    end
    return ahead_t'(bytes);
  endfunction

  // the charge rounded up to a power of two, as a shift
  function automatic logic [CLASS_W-1:0] class_of_charge(input ahead_t charge);
    ahead_t below;
    logic [CLASS_W-1:0] size_class;
    below = charge - 1'b1;
    size_class = CLASS_W'($clog2(AHEAD_MIN));
    for (int b = $clog2(AHEAD_MIN); b < $clog2(AHEAD_LIMIT); b++) begin
      if (below[b]) begin
        size_class = CLASS_W'(b + 1);
      end
    end
    return size_class;
  endfunction

  // a descriptor from its two 32-byte halves, byte 0 in the low half
  function automatic desc_t desc_from_halves(input desc_half_t lo, input desc_half_t hi);
    return desc_t'({hi, lo});
  endfunction

endpackage
