package vb_keystore_pkg;

  import vb_pkg::*;

  localparam int unsigned STAGING_WORDS = KEY_W / LITE_DATA_W;

  // key-port registers, by word index
  typedef enum logic [3:0] {
    KREG_DATA0      = 4'd0,
    KREG_DATA1      = 4'd1,
    KREG_DATA2      = 4'd2,
    KREG_DATA3      = 4'd3,
    KREG_DATA4      = 4'd4,
    KREG_DATA5      = 4'd5,
    KREG_DATA6      = 4'd6,
    KREG_DATA7      = 4'd7,
    KREG_SLOT       = 4'd8,
    KREG_OWNER      = 4'd9,
    KREG_CMD        = 4'd10,
    KREG_STATUS     = 4'd11,
    KREG_SLOT_STATE = 4'd12,
    KREG_PARAMS     = 4'd13
  } key_reg_e;

  localparam int unsigned KEY_WORDS = 14;

  // free sequence
  typedef enum logic [2:0] {
    FREE_IDLE   = 3'd0,
    FREE_WAIT   = 3'd1,
    FREE_QUERY  = 3'd2,
    FREE_ZERO   = 3'd3,
    FREE_DRAIN  = 3'd4,
    FREE_INVAL  = 3'd5,
    FREE_SETTLE = 3'd6
  } free_state_e;

  // cycles from an accepted read to its data
  localparam int unsigned KEY_READ_LATENCY = 2;

endpackage
