package dcb_conflict_pkg;

  // tables that can hold a tracked line
  typedef enum logic [1:0] {
    TBL_OUT = 2'd0,
    TBL_ACK = 2'd1,
    TBL_IN  = 2'd2,
    TBL_ST  = 2'd3
  } table_e;

  localparam int unsigned NUM_TABLES = 4;

  // lookups of port B
  typedef enum logic [1:0] {
    LOOK_FAR_REQ  = 2'd0,
    LOOK_FAR_SNP  = 2'd1,
    LOOK_HOME_SNP = 2'd2,
    LOOK_BACK_INV = 2'd3
  } look_kind_e;

  typedef enum logic [1:0] {
    OUTCOME_PROCEED = 2'd0,
    OUTCOME_WAIT    = 2'd1,
    OUTCOME_JOIN    = 2'd2
  } outcome_e;

  // low line address bits compared in stage 1
  localparam int unsigned PARTIAL_W = 4;

endpackage
