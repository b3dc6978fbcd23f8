package dcb_out_tracker_pkg;

  // answered entries owe their requester a local answer and never send
  typedef enum logic [3:0] {
    ENT_IDLE          = 4'd0,
    ENT_FREE          = 4'd1,
    ENT_READ          = 4'd2,
    ENT_DELIVER       = 4'd3,
    ENT_WRITE         = 4'd4,
    ENT_WRITE_DATA    = 4'd5,
    ENT_WRITE_SEND    = 4'd6,
    ENT_WAIT          = 4'd7,
    ENT_WAIT_ANSWERED = 4'd8,
    ENT_ANSWER        = 4'd9,
    ENT_DROP          = 4'd10,
    ENT_PARKED        = 4'd11
  } entry_state_e;

  localparam int unsigned STATE_W = $bits(entry_state_e);
  localparam int unsigned NUM_STATES = 1 << STATE_W;

  typedef logic [STATE_W-1:0] entry_state_t;

endpackage
