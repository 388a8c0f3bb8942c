package vb_inline_pkg;

  import vb_pkg::*;

  // sizes
  localparam int unsigned PART_BEATS = CHUNK_MAX_BYTES / BEAT_BYTES;
  localparam int unsigned PART_BEAT_W = $clog2(PART_BEATS);
  localparam int unsigned SECTOR_BEATS_512 = 512 / BEAT_BYTES;
  localparam int unsigned SECTOR_BEATS_4K = 4096 / BEAT_BYTES;
  localparam int unsigned SECTOR_BEAT_W = $clog2(SECTOR_BEATS_4K);
  localparam int unsigned SECTOR_PARTS_512 = SECTOR_BEATS_512 / PART_BEATS;
  localparam int unsigned SECTOR_PARTS_4K = SECTOR_BEATS_4K / PART_BEATS;
  localparam int unsigned PART_COUNT_W = $clog2(SECTOR_PARTS_4K + 1);
  localparam int unsigned IN_PARTS = 8;
  localparam int unsigned IN_PART_W = $clog2(IN_PARTS);
  localparam int unsigned RING_SLOTS = (1 << OUT_W) - OUT_SLOTS;
  localparam int unsigned RING_W = $clog2(RING_SLOTS);
  localparam int unsigned OUT_PARTS = 2 * SECTOR_PARTS_4K;
  localparam int unsigned OUT_PART_W = $clog2(OUT_PARTS);
  localparam int unsigned RECORDS = 16;
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned OPEN_W = $clog2(IN_PARTS + 1);
  localparam int unsigned BLOCKS_PER_BEAT = BEAT_BYTES / BLOCK_BYTES;

  typedef logic [IN_PART_W-1:0] part_id_t;
  typedef logic [RING_W-1:0] ring_t;
  typedef logic [OUT_PART_W-1:0] out_part_t;
  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [PART_COUNT_W-1:0] part_count_t;
  typedef logic [SECTOR_BEAT_W-1:0] sector_beat_t;
  typedef logic [OPEN_W-1:0] open_count_t;

  // input part ready for the scheduler
  typedef struct packed {
    part_id_t part;
    record_t  record;
    logic     first;
    logic     last;
  } part_entry_t;

  // output beat on its way to the port, always of the oldest record
  typedef struct packed {
    beat_t data;
    logic  first;
    logic  last;
  } out_beat_t;

  function automatic part_count_t sector_parts(input logic sector_4k);
    return sector_4k ? part_count_t'(SECTOR_PARTS_4K) : part_count_t'(SECTOR_PARTS_512);
  endfunction

  function automatic sector_beat_t sector_last_beat(input logic sector_4k);
    return sector_4k ? sector_beat_t'(SECTOR_BEATS_4K - 1) : sector_beat_t'(SECTOR_BEATS_512 - 1);
  endfunction

endpackage
