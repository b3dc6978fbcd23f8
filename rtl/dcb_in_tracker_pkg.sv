package dcb_in_tracker_pkg;

  import dcb_pkg::*;

  typedef enum logic [4:0] {
    ST_FREE,
    ST_LOOKUP,
    ST_LOCAL,
    ST_SENDING,
    ST_WDATA,
    ST_WRITING,
    ST_COMPACK,
    ST_POISON,
    ST_CANCEL_ACK,
    ST_FILTER,
    ST_FILTER_WAIT,
    ST_RETRY,
    ST_SNOOP_WAIT,
    ST_ISSUE,
    ST_STALE_COMP,
    ST_REMOVE,
    ST_REMOVE_WAIT,
    ST_CANCEL_RESP
  } entry_state_e;

  typedef enum logic [2:0] {
    KIND_READ_SHARED,
    KIND_READ_UNIQUE,
    KIND_WRITE_BACK,
    KIND_SNP_SHARED,
    KIND_SNP_UNIQUE
  } entry_kind_e;

  function automatic logic kind_snoop(input entry_kind_e kind);
    return (kind == KIND_SNP_SHARED) || (kind == KIND_SNP_UNIQUE);
  endfunction

  function automatic logic kind_read(input entry_kind_e kind);
    return (kind == KIND_READ_SHARED) || (kind == KIND_READ_UNIQUE);
  endfunction

  function automatic entry_kind_e op_kind(input link_op_e opcode);
    case (opcode)
      LOP_READ_UNIQUE: return KIND_READ_UNIQUE;
      LOP_WRITE_BACK:  return KIND_WRITE_BACK;
      LOP_SNP_SHARED:  return KIND_SNP_SHARED;
      LOP_SNP_UNIQUE:  return KIND_SNP_UNIQUE;
      default:         return KIND_READ_SHARED;
    endcase
  endfunction

  // an unexpected answer names a free entry (orphan) or a busy one (duplicate)
  function automatic err_cause_e answer_cause(input logic in_range, input entry_state_e state);
    return (!in_range || (state == ST_FREE)) ? ERR_ORPHAN_RESPONSE : ERR_DUPLICATE_RESPONSE;
  endfunction

  // entries past their home answer, as the conflict unit orders local-home snoops
  function automatic logic state_answered(input entry_state_e state);
    case (state)
      ST_LOOKUP, ST_LOCAL, ST_FILTER, ST_FILTER_WAIT, ST_RETRY, ST_SNOOP_WAIT, ST_ISSUE:
      return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

endpackage
