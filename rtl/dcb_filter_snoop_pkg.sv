package dcb_filter_snoop_pkg;

  import dcb_pkg::*;
  import dcb_filter_pkg::*;

  // entry states and kinds
  typedef enum logic [4:0] {
    ST_FREE,
    ST_CFL_Q,
    ST_CFL_WAIT,
    ST_FLT_Q,
    ST_FLT_WAIT,
    ST_SEND,
    ST_SENT,
    ST_UPD_Q,
    ST_UPD_WAIT,
    ST_JOINED,
    ST_RSP_DUE,
    ST_DAT_DUE,
    ST_WB_REQ,
    ST_WB_WAIT,
    ST_WD_DUE,
    ST_GO_DUE,
    ST_HOLD,
    ST_BEHIND
  } snoop_state_e;

  typedef enum logic [1:0] {
    KIND_HOME,
    KIND_BACK_INVAL,
    KIND_BEFORE_READ,
    KIND_SWEEP
  } snoop_kind_e;

  // how a local-home snoop joins another entry
  typedef enum logic [1:0] {
    JOIN_NONE,
    JOIN_WAIT,
    JOIN_WITH_DATA,
    JOIN_WITHOUT_DATA
  } join_mode_e;

  typedef struct packed {
    snoop_state_e state;
    snoop_kind_e kind;
    logic unique_snoop;
    logic held_e;
    logic keep;
    logic pin;
    logic expired;
    logic has_joiner;
    snoop_idx_t joiner;
    logic hold;
    snoop_idx_t src;
    logic res_shared;
    logic res_data;
    poison_t res_poison;
    logic zero;
    logic cfl;
    logic behind;
    snoop_idx_t ahead;
    logic late;
    logic answered;
    logic first_lost;
    logic first_answered;
    gen_t first_gen;
    logic update_after;
  } snoop_entry_t;

  // an entry gives up on the far socket and answers for the line itself
  function automatic snoop_entry_t lost_self(input snoop_entry_t x, input snoop_idx_t e);
    snoop_entry_t y;
    y = x;
    case (x.kind)
      KIND_HOME: begin
        y.res_shared = 1'b0;
        y.res_data   = x.held_e;
        y.zero       = x.held_e;
        y.src        = e;
        if (x.keep) y.state = x.held_e ? ST_DAT_DUE : ST_RSP_DUE;
        else y.state = ST_UPD_Q;
      end
      KIND_BACK_INVAL: begin
        y.zero = 1'b1;
        if (x.held_e && !x.has_joiner) y.state = ST_WB_REQ;
        else y.state = ST_FREE;
      end
      default: begin
        y.zero  = x.held_e;
        y.state = x.held_e ? ST_WB_REQ : ST_GO_DUE;
      end
    endcase
    // The late data of the first snoop has already answered for the line, so only the wait
    // for the resent snoop ends, and an entry still writing that data goes on.
    if (x.late) begin
      y      = x;
      y.late = 1'b0;
      if (x.state == ST_SENT) y.state = ST_FREE;
    end
    return y;
  endfunction

  // the snoop joined to a lost back-invalidation answers as the line stood
  function automatic snoop_entry_t lost_joiner(input logic held_e, input snoop_entry_t x,
                                               input snoop_idx_t j);
    snoop_entry_t y;
    y            = x;
    y.res_shared = 1'b0;
    y.res_data   = held_e;
    y.zero       = held_e;
    y.src        = j;
    y.state      = held_e ? ST_DAT_DUE : ST_RSP_DUE;
    return y;
  endfunction

endpackage
