package dcb_filter_pkg;

  import dcb_pkg::*;

  // widths shared with the inbound tracker and the conflict unit
  localparam int unsigned SNOOP_IDX_W = $clog2(SNOOP_TRACKER_DEPTH);
  localparam int unsigned WAY_IDX_W = $clog2(FILTER_WAYS);
  localparam int unsigned SET_MAX_W = 13;
  localparam int unsigned IN_IDX_W = 8;
  localparam int unsigned BANK_SETS = 256;
  localparam int unsigned WAYS_PER_WORD = 6;
  localparam int unsigned WORDS_PER_SET = 3;
  localparam int unsigned RR_W = WAY_IDX_W;

  typedef logic [SNOOP_IDX_W-1:0] snoop_idx_t;
  typedef logic [WAY_IDX_W-1:0] way_idx_t;
  typedef logic [SET_MAX_W-1:0] set_idx_t;
  typedef logic [FILTER_WAYS-1:0] way_mask_t;
  typedef logic [IN_IDX_W-1:0] in_idx_t;

  // above every set, for a result whose line has no way to pin
  localparam set_idx_t SET_NONE = set_idx_t'(1) << (SET_MAX_W - 1);

  typedef enum logic [1:0] {
    FST_I = 2'd0,
    FST_S = 2'd1,
    FST_E = 2'd2
  } flt_state_e;

  // far request operations from the inbound tracker
  typedef enum logic [1:0] {
    FOP_READ_SHARED = 2'd0,
    FOP_READ_UNIQUE = 2'd1,
    FOP_WRITE_CHECK = 2'd2,
    FOP_REMOVE = 2'd3
  } far_op_e;

  typedef struct packed {
    far_op_e op;
    in_idx_t entry;
    line_addr_t addr;
  } far_req_t;

  typedef enum logic [2:0] {
    FRES_GO = 3'd0,
    FRES_SNOOP = 3'd1,
    FRES_HELD_E = 3'd2,
    FRES_NOT_E = 3'd3,
    FRES_RETRY = 3'd4,
    FRES_REMOVED = 3'd5
  } far_outcome_e;

  typedef struct packed {
    far_outcome_e outcome;
    in_idx_t entry;
    set_idx_t set;
    way_idx_t way;
  } far_res_t;

  // conflict unit port B
  typedef enum logic [1:0] {
    CK_SNP_SHARED  = 2'd0,
    CK_SNP_UNIQUE  = 2'd1,
    CK_BACK_INVAL  = 2'd2,
    CK_BEFORE_READ = 2'd3
  } cfl_kind_e;

  typedef struct packed {
    cfl_kind_e  kind;
    snoop_idx_t entry;
    line_addr_t addr;
  } cfl_req_t;

  typedef enum logic [0:0] {
    CRES_PROCEED = 1'b0,
    CRES_JOIN = 1'b1
  } cfl_outcome_e;

  typedef struct packed {
    snoop_idx_t entry;
    cfl_outcome_e outcome;
    snoop_idx_t join_entry;
    logic keep_grant;
  } cfl_res_t;

  // filter pipeline operations
  typedef enum logic [2:0] {
    OP_READ_SHARED = 3'd0,
    OP_READ_UNIQUE = 3'd1,
    OP_WRITE_CHECK = 3'd2,
    OP_REMOVE = 3'd3,
    OP_SNOOP_LOOKUP = 3'd4,
    OP_SNOOP_UPDATE = 3'd5,
    OP_SWEEP = 3'd6
  } flt_op_e;

  // snoop tracker requests into the pipeline and its results
  typedef struct packed {
    logic update;
    logic downgrade;
    snoop_idx_t entry;
    line_addr_t addr;
  } snoop_op_t;

  typedef struct packed {
    snoop_idx_t entry;
    logic hit;
    logic drain;
    logic held_e;
    logic inval_held_e;
    logic retry;
    logic join_found;
    snoop_idx_t join_idx;
    set_idx_t set;
    way_idx_t way;
  } snoop_res_t;

  // entries created by the pipeline and the sweep
  typedef enum logic [1:0] {
    NEW_BACK_INVAL = 2'd0,
    NEW_BEFORE_READ = 2'd1,
    NEW_SWEEP = 2'd2
  } snoop_new_kind_e;

  typedef struct packed {
    snoop_new_kind_e kind;
    logic unique_snoop;
    logic held_e;
    in_idx_t in_entry;
    line_addr_t addr;
  } snoop_new_t;

endpackage
