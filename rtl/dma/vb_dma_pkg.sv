package vb_dma_pkg;
  import vb_pkg::*;

  // bus geometry
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned LANE_W = BEAT_SHIFT;
  localparam int unsigned LINE_W = ADDR_W - BEAT_SHIFT;
  localparam int unsigned LAND_WORDS = CHUNK_MAX_BYTES / BEAT_BYTES;
  localparam int unsigned LAND_WORD_W = $clog2(LAND_WORDS);
  localparam int unsigned READ_LEN_W = LAND_WORD_W;
  localparam int unsigned DATA_WRITE_TAG_W = $clog2(DATA_WRITE_TAGS);
  localparam int unsigned OUT_BYTES = OUT_SLOT_BLOCKS * BLOCK_BYTES;
  localparam int unsigned OUT_BANKS = 4;
  localparam int unsigned OUT_BANK_ROWS = (OUT_SLOT_BLOCKS + OUT_BANKS - 1) / OUT_BANKS;
  localparam int unsigned WRITE_BEATS_MAX = (BEAT_BYTES - 1 + OUT_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int unsigned WRITE_LEN_W = $clog2(WRITE_BEATS_MAX);

  // Payload read beats in flight above which no read tag is offered, about
  // the 267 beats the R channel carries in 500 ns, so a new read waits behind
  // few others. A burst has at most READ_BURST_BEATS beats.
  localparam int unsigned READ_BEATS_MAX = 288;
  localparam int unsigned READ_BURST_BEATS = LAND_WORDS;
  localparam int unsigned READ_BEATS_W = $clog2(DATA_READ_TAGS * READ_BURST_BEATS + 1);

  // write engine sizes
  localparam int unsigned RECORD_COUNT = 160;
  localparam int unsigned RECORD_W = $clog2(RECORD_COUNT);
  localparam int unsigned RECORD_BURSTS_W = $clog2(DATA_WRITE_TAGS + 1);
  localparam int unsigned RECORDS_W = 9;
  // Write tags one tenant may hold before its records are no longer taken,
  // and the lower limit of a tenant with a response late by more than
  // WRITE_STALL_TICKS periods of WRITE_AGE_PERIOD cycles after its data.
  localparam int unsigned TENANT_WRITE_TAGS = 3 * DATA_WRITE_TAGS / 4;
  localparam int unsigned STALLED_WRITE_TAGS = DATA_WRITE_TAGS / 4;
  // bursts of records already taken that may go past either limit
  localparam int unsigned WRITE_TAG_CARRY = 8;
  // segments a held tenant may send after its release before it is held again
  localparam int unsigned WRITE_HOLD_ROOM = 4;
  // While WRITE_TAGS_RESERVED or fewer write tags are left, a tenant with
  // WRITE_TAGS_SMALL or more issued is held, so the last tags go to tenants
  // that issue few. A tenant with a write unanswered for WRITE_LATE_TICKS age
  // periods after its data (321 to 384 cycles, past a response in 500 ns) is held as
  // well, whatever its count, because slow tenants that each stay below
  // WRITE_TAGS_SMALL would share out the reserve.
  localparam int unsigned WRITE_TAGS_RESERVED = 16;
  localparam int unsigned WRITE_TAGS_SMALL = 8;
  localparam int unsigned WRITE_LATE_TICKS = 6;
  localparam int unsigned WRITE_AGE_PERIOD = 64;
  localparam int unsigned WRITE_STALL_TICKS = 7;
  localparam int unsigned WRITE_AGE_W = $clog2(WRITE_STALL_TICKS + 1);
  localparam int unsigned TAG_COUNT_W = $clog2(DATA_WRITE_TAGS + 1);
  // record entries kept for every tenant, the pool shared above them, and
  // the most one tenant may hold
  localparam int unsigned TENANT_ENTRIES_KEPT = 4;
  localparam int unsigned SHARED_ENTRIES = RECORD_COUNT - NUM_TENANTS * TENANT_ENTRIES_KEPT;
  localparam int unsigned TENANT_ENTRIES_MAX = RECORD_COUNT / 2;
  localparam int unsigned ENTRY_COUNT_W = $clog2(RECORD_COUNT + 1);
  // Handover stamps of the take. Records age every 2^TAKE_AGE_SHIFT
  // handovers, and young records are then less than half the range apart.
  localparam int unsigned TAKE_STAMP_W = 10;
  localparam int unsigned TAKE_AGE_SHIFT = 8;
  // writing records outside the destination mapper before the take waits
  localparam int unsigned WRITE_FLIGHT_MAX = 2;
  // requests end at the held register or at their last segment
  localparam int unsigned TAKE_RELEASES = 2;

  // signed first block of a beat window, -2 to 17
  localparam int unsigned WINDOW_BLOCK_W = OUT_BLOCK_W + 2;
  // signed first output byte of a beat, -31 to 287
  localparam int unsigned WINDOW_BYTE_W = OUT_LEN_W + 2;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [DATA_WRITE_TAG_W-1:0] write_tag_t;
  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [OUT_LEN_W-1:0] out_len_t;

  // data read waiting for the read address channel
  typedef struct packed {
    read_tag_t             tag;
    line_t                 line;
    logic [READ_LEN_W-1:0] len;
  } read_burst_t;

  // control read or write address phase
  typedef struct packed {
    ctrl_tag_t  tag;
    addr_t      addr;
    logic [3:0] beats;
  } ctrl_burst_t;

  // data write waiting for the write address channel
  typedef struct packed {
    write_tag_t             tag;
    line_t                  line;
    logic [WRITE_LEN_W-1:0] len;
  } write_burst_t;

  // data beats to build for one segment, or only the release of the slot
  typedef struct packed {
    logic                     empty;
    logic                     record_end;
    pipe_t                    pipe;
    out_t                     slot;
    logic [WINDOW_BYTE_W-1:0] start;
    lane_t                    lane;
    out_len_t                 len;
    logic [WRITE_LEN_W-1:0]   last_beat;
  } write_desc_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } write_beat_t;

  // record from the take, and whether it was taken as writing
  typedef struct packed {
    logic      write;
    pipe_t     pipe;
    out_done_t record;
  } held_t;

  // output slot waiting for its destination segments
  typedef struct packed {
    record_t  entry;
    job_t     job;
    queue_t   queue_id;
    tenant_t  tenant;
    out_len_t offset;
  } slot_wait_t;

  typedef struct packed {
    logic                   is_ctrl;
    write_tag_t             tag;
    logic [WRITE_LEN_W-1:0] len;
  } write_order_t;

endpackage
