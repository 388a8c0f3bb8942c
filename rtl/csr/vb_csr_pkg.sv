package vb_csr_pkg;

  import vb_pkg::*;
  import vb_axil_pkg::*;

  localparam word_t CSR_ID_VALUE = 32'h5642_0100;

  // regions
  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_QUEUE = 4'h1;
  localparam logic [3:0] REGION_TENANT = 4'h3;

  // global registers, by word index
  typedef enum logic [3:0] {
    GREG_ID             = 4'd0,
    GREG_PARAMS         = 4'd1,
    GREG_CTRL           = 4'd2,
    GREG_STATUS         = 4'd3,
    GREG_IRQ_STATUS     = 4'd4,
    GREG_IRQ_ENABLE     = 4'd5,
    GREG_LOG_STATUS     = 4'd6,
    GREG_LOG_POP        = 4'd7,
    GREG_QUEUE_ERROR_LO = 4'd8,
    GREG_QUEUE_ERROR_HI = 4'd9,
    GREG_TRESET_DONE    = 4'd10,
    GREG_INLINE_CFG     = 4'd11,
    GREG_INLINE_STATUS  = 4'd12
  } global_reg_e;

  localparam int unsigned GLOBAL_WORDS = 13;

  // queue registers, by word index within the 64-byte block
  typedef enum logic [3:0] {
    QREG_SQ_BASE_LO = 4'd0,
    QREG_SQ_BASE_HI = 4'd1,
    QREG_CQ_BASE_LO = 4'd2,
    QREG_CQ_BASE_HI = 4'd3,
    QREG_RING_SIZE  = 4'd4,
    QREG_TENANT     = 4'd5,
    QREG_WEIGHT     = 4'd6,
    QREG_CTRL       = 4'd7,
    QREG_STATUS     = 4'd8,
    QREG_SQ_TAIL    = 4'd9,
    QREG_SQ_HEAD    = 4'd10,
    QREG_CQ_HEAD    = 4'd11,
    QREG_CQ_TAIL    = 4'd12,
    QREG_IRQ_COAL   = 4'd13,
    QREG_IRQ_STATUS = 4'd14
  } queue_reg_e;

  localparam int unsigned QUEUE_WORDS = 15;

  // tenant registers, by word index within the 32-byte block
  typedef enum logic [2:0] {
    TREG_WEIGHT         = 3'd0,
    TREG_CAP_PIPE_SLOTS = 3'd1,
    TREG_CAP_READ_TAGS  = 3'd2,
    TREG_CAP_BUF_BYTES  = 3'd3,
    TREG_CAP_JOBS       = 3'd4,
    TREG_CAP_CACHE      = 3'd5,
    TREG_RESET          = 3'd6
  } tenant_reg_e;

  localparam int unsigned TENANT_WORDS = 7;

  // global interrupt status bits
  localparam int unsigned IRQ_QUEUE_ERROR = 0;
  localparam int unsigned IRQ_UNEXPECTED_ID = 1;
  localparam int unsigned IRQ_CFG_IGNORED = 2;
  localparam int unsigned IRQ_TENANT_RESET_DONE = 3;
  localparam int unsigned IRQ_LOG_OVERFLOW = 4;
  localparam int unsigned IRQ_BITS = 5;

  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_COUNT_W = 5;

  // address decode on the word address
  typedef struct packed {
    logic        global_hit;
    logic        queue_hit;
    logic        tenant_hit;
    global_reg_e global_reg;
    queue_t      queue;
    queue_reg_e  queue_reg;
    tenant_t     tenant;
    tenant_reg_e tenant_reg;
  } csr_decode_t;

  function automatic csr_decode_t decode_address(input logic [LITE_ADDR_W-1:2] address,
                                                 input int unsigned num_queues);
    csr_decode_t result;
    result.global_reg = global_reg_e'(address[5:2]);
    result.queue = address[11:6];
    result.queue_reg = queue_reg_e'(address[5:2]);
    result.tenant = address[8:5];
    result.tenant_reg = tenant_reg_e'(address[4:2]);
    result.global_hit = (address[15:12] == REGION_GLOBAL) && (address[11:6] == '0) &&
        (32'(address[5:2]) < GLOBAL_WORDS);
    result.queue_hit = (address[15:12] == REGION_QUEUE) && (32'(address[11:6]) < num_queues) &&
        (32'(address[5:2]) < QUEUE_WORDS);
    result.tenant_hit = (address[15:12] == REGION_TENANT) && (address[11:9] == '0) &&
        (32'(address[4:2]) < TENANT_WORDS);
    return result;
  endfunction

  // reset value of a tenant cap, three quarters of its pool and at least 1
  function automatic int unsigned cap_reset(input int unsigned pool);
    return ((3 * pool) >> 2 > 0) ? (3 * pool) >> 2 : 1;
  endfunction

endpackage
