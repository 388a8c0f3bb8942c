package vb_pkg;

  // widths fixed at the largest build
  localparam int unsigned MAX_QUEUES = 64;
  localparam int unsigned QUEUE_W = 6;
  localparam int unsigned STREAM_W = 7;
  localparam int unsigned INLINE_STREAM = 64;
  localparam int unsigned MAX_KEY_SLOTS = 1024;
  localparam int unsigned SLOT_W = 10;
  localparam int unsigned NUM_TENANTS = 16;
  localparam int unsigned TENANT_W = 4;
  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned JOB_W = 8;
  localparam int unsigned MAX_CACHE_ENTRIES = 16;
  localparam int unsigned ENTRY_W = 4;
  localparam int unsigned MAX_PIPES = 2;
  localparam int unsigned PIPE_W = 1;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned RING_ALIGN_W = 8;

  // cipher
  // A proof may build the cipher with fewer rounds, which shortens the pipe, the waits for
  // its results and the tweak engines alike.
`ifdef VB_PROOF_ROUNDS
  localparam int unsigned ROUNDS = `VB_PROOF_ROUNDS;
`else
  localparam int unsigned ROUNDS = 32;
`endif
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned KEY_W = 256;
  localparam int unsigned SM4_PIPE_LATENCY = ROUNDS + 2;

  // bus
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned AXI_ID_W = 7;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned LITE_ADDR_W = 16;
  localparam int unsigned KEY_ADDR_W = 8;
  localparam int unsigned LITE_DATA_W = 32;
  localparam int unsigned PAGE_BYTES = 4096;

  // chunks and buffers
  localparam int unsigned CHUNK_MAX_BYTES = 256;
  localparam int unsigned CHUNK_LEN_W = 9;
  localparam int unsigned LAND_SLOTS = 64;
  localparam int unsigned LAND_W = 6;
  localparam int unsigned OUT_SLOTS = 48;
  localparam int unsigned OUT_EXPRESS_SLOTS = 4;
  // normal grant bytes between two refills of the express budgets
  localparam int unsigned EXPRESS_REFILL_BYTES = 16384;
  localparam int unsigned OUT_W = 6;
  // Output slots one tenant holds before it claims only while more than
  // OUT_SPARE_SLOTS are free, so that tenants whose chunks wait long for their
  // writes leave slots to the others. Sixteen tenants at the limit leave the
  // spare slots and the express slots free.
  localparam int unsigned OUT_TENANT_SLOTS = 2;
  localparam int unsigned OUT_SPARE_SLOTS = 12;
  localparam int unsigned OUT_SLOT_BLOCKS = 18;
  localparam int unsigned OUT_BLOCK_W = 5;
  localparam int unsigned OUT_LEN_W = 9;
  localparam int unsigned SLOT_CHARGE_BYTES = 256;
  // buffer cap of a tenant with a late payload write
  localparam int unsigned LATE_BUF_BYTES = 2048;
  localparam int unsigned BUF_BYTES_W = 20;

  // axi ids
  localparam int unsigned DATA_READ_TAGS = 64;
  localparam int unsigned DATA_WRITE_TAGS = 64;
  localparam int unsigned CTRL_READ_TAGS = 32;
  localparam int unsigned CTRL_WRITE_TAGS = 8;
  localparam int unsigned READ_TAG_W = 6;
  localparam int unsigned CTRL_TAG_W = 5;
  localparam int unsigned CTRL_WRITE_TAG_W = 3;
  localparam logic [AXI_ID_W-1:0] CTRL_ID_BASE = 7'd64;

  // descriptor fetch and completions
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_PER_FETCH = 4;
  localparam int unsigned CMPL_BYTES = 16;
  localparam int unsigned CMPL_PER_WRITE = 16;
  localparam int unsigned SGL_ENTRY_BYTES = 16;

  // per-tenant caps
  localparam int unsigned CAP_PIPE_W = 8;
  localparam int unsigned CAP_TAGS_W = 7;
  localparam int unsigned CAP_JOBS_W = 9;
  localparam int unsigned CAP_CACHE_W = 5;
  localparam int unsigned WEIGHT_W = 8;

  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [SLOT_W-1:0] key_slot_t;
  typedef logic [TENANT_W-1:0] tenant_t;
  typedef logic [JOB_W-1:0] job_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [PIPE_W-1:0] pipe_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [DATA_W-1:0] beat_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [RING_LOG2_W-1:0] ring_log2_t;
  typedef logic [ADDR_W-RING_ALIGN_W-1:0] ring_base_t;
  typedef logic [CHUNK_LEN_W-1:0] chunk_len_t;
  typedef logic [READ_TAG_W-1:0] read_tag_t;
  typedef logic [CTRL_TAG_W-1:0] ctrl_tag_t;
  typedef logic [LAND_W-1:0] land_t;
  typedef logic [OUT_W-1:0] out_t;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [3:0] {
    MODE_ECB = 4'd0,
    MODE_CBC = 4'd1,
    MODE_CTR = 4'd2,
    MODE_GCM = 4'd3,
    MODE_XTS = 4'd4
  } mode_e;

  typedef enum logic [1:0] {
    DU_WHOLE = 2'd0,
    DU_512   = 2'd1,
    DU_4K    = 2'd2
  } du_size_e;

  typedef enum logic [3:0] {
    ST_OK             = 4'd0,
    ST_BAD_DESCRIPTOR = 4'd1,
    ST_KEY_ERROR      = 4'd2,
    ST_READ_SLVERR    = 4'd3,
    ST_READ_DECERR    = 4'd4,
    ST_WRITE_SLVERR   = 4'd5,
    ST_WRITE_DECERR   = 4'd6,
    ST_AUTH_FAIL      = 4'd7,
    ST_ABORTED        = 4'd8,
    ST_FRAME_ERROR    = 4'd9
  } status_e;

  // global error log codes
  typedef enum logic [7:0] {
    LOG_NONE         = 8'd0,
    LOG_DESC_READ    = 8'd1,
    LOG_CMPL_WRITE   = 8'd2,
    LOG_UNEXPECTED_R = 8'd3,
    LOG_UNEXPECTED_B = 8'd4,
    LOG_CFG_IGNORED  = 8'd5,
    LOG_KEY_REFUSED  = 8'd6
  } log_code_e;

  // tweak key requests of one pipe, held by its dispatcher and its front end
  localparam int unsigned TWEAK_PENDING_W = 2;
  typedef logic [TWEAK_PENDING_W-1:0] tk_count_t;

  // key port
  typedef enum logic [1:0] {
    KEY_CMD_NONE = 2'd0,
    KEY_CMD_LOAD = 2'd1,
    KEY_CMD_FREE = 2'd2
  } key_cmd_e;

  typedef enum logic [3:0] {
    KEY_RES_OK       = 4'd0,
    KEY_RES_RANGE    = 4'd1,
    KEY_RES_OCCUPIED = 4'd2,
    KEY_RES_EMPTY    = 4'd3,
    KEY_RES_BUSY     = 4'd4,
    KEY_RES_BAD_CMD  = 4'd5
  } key_result_e;

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_VALID   = 2'd1,
    SLOT_FREEING = 2'd2
  } slot_state_e;

  // in-memory layouts, byte 0 in bits [7:0]
  typedef struct packed {
    logic [13:0] reserved_hi;
    du_size_e    du_size;
    logic [2:0]  reserved_mid;
    logic [4:0]  tag_len;
    logic        reserved_lo;
    logic        dst_sgl;
    logic        src_sgl;
    logic        decrypt;
    mode_e       mode;
  } desc_ctrl_t;

  typedef struct packed {
    logic [127:0] iv;
    logic [31:0]  reserved_2c;
    logic [15:0]  dst_count;
    logic [15:0]  src_count;
    logic [31:0]  aad_len;
    logic [31:0]  length;
    addr_t        dst;
    addr_t        src;
    logic [63:0]  cookie;
    logic [15:0]  reserved_06;
    logic [15:0]  key_slot;
    desc_ctrl_t   ctrl;
  } desc_t;

  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] len;
    addr_t       addr;
  } sgl_entry_t;

  typedef struct packed {
    logic [15:0] flags;
    logic [15:0] queue;
    logic [15:0] sq_head;
    logic [15:0] status;
    logic [63:0] cookie;
  } cmpl_t;

  localparam int unsigned CMPL_FLAG_PHASE = 0;

  // source stream sections of a job
  typedef enum logic [1:0] {
    SEC_PAYLOAD = 2'd0,
    SEC_AAD     = 2'd1,
    SEC_TAG     = 2'd2
  } section_e;

  // job parameters sent with the first chunk of a job
  typedef struct packed {
    mode_e        mode;
    logic         decrypt;
    logic [4:0]   tag_len;
    du_size_e     du_size;
    logic [31:0]  length;
    logic [31:0]  aad_len;
    logic [127:0] iv;
  } job_params_t;

  // scheduler offer, one per queue
  typedef struct packed {
    logic       valid;
    logic       first;
    logic       zero;
    chunk_len_t len;
    key_slot_t  key_slot;
  } offer_t;

  // grant from the scheduler
  typedef struct packed {
    logic      valid;
    queue_t    queue;
    pipe_t     pipe;
    logic      has_tag;
    read_tag_t tag;
    land_t     land;
    entry_t    entry;
    logic      express;
  } grant_t;

  // chunk record broadcast by the descriptor engine after a grant
  typedef struct packed {
    job_t       job;
    queue_t     queue;
    tenant_t    tenant;
    pipe_t      pipe;
    logic       has_tag;
    read_tag_t  tag;
    land_t      land;
    entry_t     entry;
    key_slot_t  key_slot;
    addr_t      addr;
    chunk_len_t len;
    section_e   section;
    logic       section_last;
    logic       first;
    logic       last;
    logic       express;
  } chunk_t;

  // pipeline slot tags
  typedef enum logic [2:0] {
    KIND_DATA  = 3'd0,
    KIND_J0    = 3'd1,
    KIND_AAD   = 3'd2,
    KIND_LEN   = 3'd3,
    KIND_TAG   = 3'd4,
    KIND_MARK  = 3'd5,
    KIND_TWEAK = 3'd6,
    KIND_STEAL = 3'd7
  } kind_e;

  typedef struct packed {
    logic       valid;
    job_t       job;
    queue_t     queue;
    tenant_t    tenant;
    key_slot_t  key_slot;
    entry_t     entry;
    logic       decrypt;
    stream_t    stream;
    kind_e      kind;
    mode_e      mode;
    logic [4:0] bytes;
    out_t       out_slot;
    logic [OUT_BLOCK_W-1:0] out_block;
    logic       chunk_last;
    logic       job_last;
    logic       discard;
    logic [3:0] aux;
  } slot_t;

  // output slot handed to the write engine
  typedef struct packed {
    out_t      slot;
    job_t      job;
    queue_t    queue;
    tenant_t   tenant;
    logic [OUT_LEN_W-1:0] bytes;
    status_e   status;
    logic      discard;
    logic      first;
    logic      last;
    logic      express;
  } out_done_t;

  // chunk retirement after its writes are acknowledged
  typedef struct packed {
    job_t    job;
    queue_t  queue;
    tenant_t tenant;
    status_e status;
    logic    last;
  } retire_t;

  // destination mapping between the write engine and the descriptor engine
  typedef struct packed {
    pipe_t pipe;
    out_t  index;
  } out_ref_t;

  typedef struct packed {
    queue_t               queue;
    job_t                 job;
    logic [OUT_LEN_W-1:0] bytes;
    out_ref_t             slot;
  } dst_req_t;

  typedef struct packed {
    out_ref_t             slot;
    addr_t                addr;
    logic [OUT_LEN_W-1:0] len;
    logic                 last;
    logic                 error;
    status_e              status;
  } dst_seg_t;

  // per-queue configuration from the register block
  typedef struct packed {
    logic      enable;
    logic      irq_enable;
    addr_t     sq_base;
    addr_t     cq_base;
    logic [3:0] sq_log2;
    logic [3:0] cq_log2;
    tenant_t   tenant;
    logic [WEIGHT_W-1:0] weight;
    ring_idx_t sq_tail;
    ring_idx_t cq_head;
  } queue_cfg_t;

  typedef struct packed {
    logic [WEIGHT_W-1:0]    weight;
    logic [CAP_PIPE_W-1:0]  cap_pipe_slots;
    logic [CAP_TAGS_W-1:0]  cap_read_tags;
    logic [BUF_BYTES_W-1:0] cap_buf_bytes;
    logic [CAP_JOBS_W-1:0]  cap_jobs;
    logic [CAP_CACHE_W-1:0] cap_cache;
  } tenant_cfg_t;

  // inline port sideband, first beat of a sector
  typedef struct packed {
    logic [3:0]  reserved;
    logic        sector_4k;
    logic        decrypt;
    key_slot_t   key_slot;
    logic [63:0] lba;
  } inline_user_t;

  localparam int unsigned INLINE_USER_W = $bits(inline_user_t);

  // error log event
  typedef struct packed {
    log_code_e code;
    queue_t    queue;
    logic [15:0] detail;
  } log_event_t;

  // blocks are big-endian: byte 0 of a block in memory is bits [127:120]
  function automatic block_t block_from_le(input logic [BLOCK_W-1:0] bytes_le);
    block_t result;
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      result[BLOCK_W-1-8*i-:8] = bytes_le[8*i+:8];
    end
    return result;
  endfunction

  function automatic logic [BLOCK_W-1:0] block_to_le(input block_t block);
    logic [BLOCK_W-1:0] result;
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      result[8*i+:8] = block[BLOCK_W-1-8*i-:8];
    end
    return result;
  endfunction

endpackage
