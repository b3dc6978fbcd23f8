package dcb_pkg;

  // parameter defaults
  localparam int unsigned TRACKER_DEPTH_DEFAULT = 128;
  localparam int unsigned FILTER_SETS_DEFAULT = 2048;
  localparam int unsigned PA_WIDTH_DEFAULT = 52;
  localparam int unsigned FILTER_WAYS = 16;

  // line and address
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned PA_MAX_W = 52;
  localparam int unsigned LINE_MAX_W = PA_MAX_W - LINE_OFFSET_W;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned POISON_W = 2;

  typedef logic [LINE_MAX_W-1:0] line_addr_t;
  typedef logic [DATA_W-1:0] line_data_t;
  typedef logic [POISON_W-1:0] poison_t;

  // pools and queues
  localparam int unsigned HDR_POOL_DEPTH = 128;
  localparam int unsigned DAT_POOL_DEPTH = 128;
  localparam int unsigned CLASS_FLOOR_DEFAULT = 8;
  localparam int unsigned SNOOP_TRACKER_DEPTH = 32;
  localparam int unsigned SNOOP_BACKINV_FLOOR = 8;
  localparam int unsigned COMPACK_DEPTH = 32;
  localparam int unsigned TX_DATA_DEPTH = 32;
  localparam int unsigned IN_SNOOP_FLOOR_DEFAULT = 8;

  // link tags
  localparam int unsigned LTAG_W = 8;
  localparam int unsigned GEN_W = 3;
  localparam int unsigned NUM_GEN = 1 << GEN_W;

  typedef logic [LTAG_W-1:0] ltag_t;
  typedef logic [GEN_W-1:0] gen_t;

  // next generation after gen that is not stale, with a found bit on top
  function automatic logic [GEN_W:0] gen_after(input gen_t gen, input logic [NUM_GEN-1:0] stale);
    gen_t candidate;
    logic [GEN_W:0] result;
    result = {1'b0, gen};
    for (int step = NUM_GEN; step >= 1; step--) begin
      candidate = gen + GEN_W'(step);
      if (!stale[candidate]) result = {1'b1, candidate};
    end
    return result;
  endfunction

  // fabric ids
  localparam int unsigned FAB_ID_W = 10;
  localparam int unsigned BID_ENTRY_W = 8;

  typedef logic [FAB_ID_W-1:0] fab_id_t;

  typedef enum logic [1:0] {
    BID_OUT = 2'd0,
    BID_ACK = 2'd1,
    BID_IN  = 2'd2,
    BID_SNP = 2'd3
  } bid_unit_e;

  typedef struct packed {
    bid_unit_e unit;
    logic [BID_ENTRY_W-1:0] entry;
  } bridge_id_t;

  function automatic fab_id_t bridge_id(input bid_unit_e unit, input logic [BID_ENTRY_W-1:0] entry);
    bridge_id_t id;
    id.unit  = unit;
    id.entry = entry;
    return fab_id_t'(id);
  endfunction

  // fabric opcodes
  typedef enum logic [1:0] {
    FREQ_READ_SHARED = 2'd0,
    FREQ_READ_UNIQUE = 2'd1,
    FREQ_WRITE_BACK = 2'd2,
    FREQ_EVICT = 2'd3
  } fab_req_op_e;

  typedef enum logic [0:0] {
    FSNP_SHARED = 1'b0,
    FSNP_UNIQUE = 1'b1
  } fab_snp_op_e;

  typedef enum logic [2:0] {
    FRSP_COMP = 3'd0,
    FRSP_COMP_DBID = 3'd1,
    FRSP_ERR_RESP = 3'd2,
    FRSP_COMP_ACK = 3'd3,
    FRSP_SNP_RESP_I = 3'd4,
    FRSP_SNP_RESP_S = 3'd5
  } fab_rsp_op_e;

  // data opcodes, shared by the fabric and compact link headers
  typedef enum logic [2:0] {
    DAT_NONE = 3'd0,
    DAT_COMP_DATA_S = 3'd1,
    DAT_COMP_DATA_E = 3'd2,
    DAT_WRITE_DATA = 3'd3,
    DAT_SNP_DATA_I = 3'd4,
    DAT_SNP_DATA_S = 3'd5,
    DAT_WRITE_DATA_CANCEL = 3'd6
  } dat_op_e;

  localparam int unsigned FAB_REQ_OP_W = $bits(fab_req_op_e);
  localparam int unsigned FAB_SNP_OP_W = $bits(fab_snp_op_e);
  localparam int unsigned FAB_RSP_OP_W = $bits(fab_rsp_op_e);
  localparam int unsigned DAT_OP_W = $bits(dat_op_e);

  typedef struct packed {
    fab_req_op_e opcode;
    fab_id_t id;
    line_addr_t addr;
  } fab_req_t;

  typedef struct packed {
    fab_snp_op_e opcode;
    fab_id_t id;
    line_addr_t addr;
  } fab_snp_t;

  typedef struct packed {
    fab_rsp_op_e opcode;
    fab_id_t id;
    fab_id_t idx;
  } fab_rsp_t;

  typedef struct packed {
    dat_op_e opcode;
    fab_id_t id;
    fab_id_t idx;
    poison_t poison;
    line_data_t data;
  } fab_dat_t;

  // link message classes and credit types
  typedef enum logic [1:0] {
    CLS_REQ = 2'd0,
    CLS_SNP = 2'd1,
    CLS_RSP = 2'd2,
    CLS_DAT = 2'd3
  } msg_class_e;

  localparam int unsigned NUM_HDR_CLASSES = 3;

  typedef enum logic [2:0] {
    CRD_REQ = 3'd0,
    CRD_SNP = 3'd1,
    CRD_RSP = 3'd2,
    CRD_SHARED = 3'd3,
    CRD_DAT = 3'd4
  } credit_type_e;

  localparam int unsigned NUM_CREDIT_TYPES = 5;
  localparam int unsigned CRD_CNT_W = 3;
  localparam int unsigned CRD_RET_W = NUM_CREDIT_TYPES * CRD_CNT_W;

  typedef logic [CRD_CNT_W-1:0] crd_cnt_t;

  // link opcodes of full slots, class in the top two bits
  typedef enum logic [4:0] {
    LOP_READ_SHARED = 5'h01,
    LOP_READ_UNIQUE = 5'h02,
    LOP_WRITE_BACK = 5'h03,
    LOP_CANCEL = 5'h05,
    LOP_SNP_SHARED = 5'h08,
    LOP_SNP_UNIQUE = 5'h09,
    LOP_SNP_CANCEL = 5'h0a,
    LOP_COMP = 5'h10,
    LOP_COMP_DBID = 5'h11,
    LOP_ERR_RESP = 5'h12,
    LOP_SNP_RESP_I = 5'h13,
    LOP_SNP_RESP_S = 5'h14,
    LOP_CANCEL_ACK = 5'h15,
    LOP_SNP_CANCEL_ACK = 5'h16
  } link_op_e;

  localparam int unsigned LINK_OP_W = $bits(link_op_e);

  // flit layout
  localparam int unsigned FLIT_W = 512;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned SLOT_W = 106;
  localparam int unsigned CTRL_W = 88;
  localparam int unsigned SYNC_W = 16;
  localparam logic [SYNC_W-1:0] SYNC_PATTERN = 16'hb8e3;
  localparam int unsigned DCOUNT_W = 5;
  localparam int unsigned MAX_DATA_PER_HDR = 20;
  localparam int unsigned COMPACT_PER_SLOT = 5;
  localparam int unsigned RC_COUNT_W = 8;
  localparam int unsigned CRC24_W = 24;
  localparam int unsigned CRC16_W = 16;
  localparam int unsigned CHECK_W = 7;
  localparam int unsigned FULL_RSVD_W = SLOT_W - CRC16_W - LINK_OP_W - 1 - LTAG_W - GEN_W
                                        - LINE_MAX_W;
  localparam int unsigned FULL_BODY_W = SLOT_W - CRC16_W;

  typedef enum logic [1:0] {
    SLOT_EMPTY = 2'd0,
    SLOT_FULL = 2'd1,
    SLOT_COMPACT = 2'd2,
    SLOT_RESERVED = 2'd3
  } slot_fmt_e;

  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic [CRC24_W-1:0] ctrl_crc;
    logic [CRC24_W-1:0] group_crc;
    logic [RC_COUNT_W-1:0] rc_count;
    credit_type_e rc_type;
    logic [DCOUNT_W-1:0] data_count;
    slot_fmt_e [NUM_SLOTS-1:0] slot_fmt;
    logic [SYNC_W-1:0] sync;
  } ctrl_word_t;

  localparam int unsigned CTRL_BODY_W = CTRL_W - CRC24_W;

  typedef struct packed {
    logic [CRC16_W-1:0] crc;
    logic [FULL_RSVD_W-1:0] reserved;
    line_addr_t addr;
    gen_t gen;
    ltag_t tag;
    logic shared;
    link_op_e opcode;
  } full_slot_t;

  typedef struct packed {
    logic [CHECK_W-1:0] check;
    poison_t poison;
    gen_t gen;
    ltag_t tag;
  } compact_line_t;

  localparam int unsigned COMPACT_LINE_W = $bits(compact_line_t);

  typedef struct packed {
    compact_line_t [COMPACT_PER_SLOT-1:0] line;
    logic [2:0] count;
    dat_op_e opcode;
  } compact_slot_t;

  typedef struct packed {
    slot_t [NUM_SLOTS-1:0] slot;
    ctrl_word_t ctrl;
  } hdr_flit_t;

  // crc and scrambler
  localparam logic [CRC24_W-1:0] CRC24_POLY = 24'h864cfb;
  localparam logic [CRC24_W-1:0] CRC24_INIT = 24'hb704ce;
  localparam logic [CRC16_W-1:0] CRC16_POLY = 16'h1021;
  localparam logic [CRC16_W-1:0] CRC16_INIT = 16'hffff;
  localparam logic [CHECK_W-1:0] CRC7_POLY = 7'h09;
  localparam logic [CHECK_W-1:0] CRC7_INIT = 7'h7f;
  localparam int unsigned SCRAMBLE_W = 64;
  localparam logic [SCRAMBLE_W-1:0] SCRAMBLE_SEED = 64'h0123_4567_89ab_cdef;
  localparam int unsigned SCRAMBLE_WORDS = FLIT_W / SCRAMBLE_W;

  // bits enter msb first
  function automatic logic [CRC24_W-1:0] crc24_ctrl(input logic [CTRL_BODY_W-1:0] body);
    logic [CRC24_W-1:0] crc;
    logic feedback;
    crc = CRC24_INIT;
    for (int i = CTRL_BODY_W - 1; i >= 0; i--) begin
      feedback = crc[CRC24_W-1] ^ body[i];
      crc = {crc[CRC24_W-2:0], 1'b0};
      if (feedback) crc = crc ^ CRC24_POLY;
    end
    return crc;
  endfunction

  // non-compact slots enter as zeros
  function automatic logic [CRC24_W-1:0] crc24_group(input logic [NUM_SLOTS*SLOT_W-1:0] slots);
    logic [CRC24_W-1:0] crc;
    logic feedback;
    crc = CRC24_INIT;
    for (int i = NUM_SLOTS * SLOT_W - 1; i >= 0; i--) begin
      feedback = crc[CRC24_W-1] ^ slots[i];
      crc = {crc[CRC24_W-2:0], 1'b0};
      if (feedback) crc = crc ^ CRC24_POLY;
    end
    return crc;
  endfunction

  function automatic logic [CRC16_W-1:0] crc16_slot(input logic [FULL_BODY_W-1:0] body);
    logic [CRC16_W-1:0] crc;
    logic feedback;
    crc = CRC16_INIT;
    for (int i = FULL_BODY_W - 1; i >= 0; i--) begin
      feedback = crc[CRC16_W-1] ^ body[i];
      crc = {crc[CRC16_W-2:0], 1'b0};
      if (feedback) crc = crc ^ CRC16_POLY;
    end
    return crc;
  endfunction

  function automatic logic [CHECK_W-1:0] crc7_line(input line_data_t data);
    logic [CHECK_W-1:0] crc;
    logic feedback;
    crc = CRC7_INIT;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      feedback = crc[CHECK_W-1] ^ data[i];
      crc = {crc[CHECK_W-2:0], 1'b0};
      if (feedback) crc = crc ^ CRC7_POLY;
    end
    return crc;
  endfunction

  function automatic logic [SCRAMBLE_W-1:0] xorshift64(input logic [SCRAMBLE_W-1:0] state);
    logic [SCRAMBLE_W-1:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  // the mask of a flit is eight successive generator outputs, word 0 first
  function automatic logic [FLIT_W-1:0] scramble_mask(input logic [SCRAMBLE_W-1:0] state);
    logic [FLIT_W-1:0] mask;
    logic [SCRAMBLE_W-1:0] word;
    word = state;
    for (int i = 0; i < SCRAMBLE_WORDS; i++) begin
      word = xorshift64(word);
      mask[i*SCRAMBLE_W+:SCRAMBLE_W] = word;
    end
    return mask;
  endfunction

  function automatic logic [SCRAMBLE_W-1:0] scramble_advance(input logic [SCRAMBLE_W-1:0] state);
    logic [SCRAMBLE_W-1:0] word;
    word = state;
    for (int i = 0; i < SCRAMBLE_WORDS; i++) word = xorshift64(word);
    return word;
  endfunction

  function automatic msg_class_e link_op_class(input link_op_e opcode);
    return msg_class_e'(opcode[LINK_OP_W-1-:2]);
  endfunction

  function automatic logic link_op_known(input logic [LINK_OP_W-1:0] opcode);
    case (opcode)
      LOP_READ_SHARED, LOP_READ_UNIQUE, LOP_WRITE_BACK, LOP_CANCEL, LOP_SNP_SHARED,
      LOP_SNP_UNIQUE, LOP_SNP_CANCEL, LOP_COMP, LOP_COMP_DBID, LOP_ERR_RESP, LOP_SNP_RESP_I,
      LOP_SNP_RESP_S, LOP_CANCEL_ACK, LOP_SNP_CANCEL_ACK:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic dat_op_known(input logic [DAT_OP_W-1:0] opcode);
    return (opcode >= DAT_COMP_DATA_S) && (opcode <= DAT_WRITE_DATA_CANCEL);
  endfunction

  // decoded messages between units
  localparam int unsigned FLIT_NUM_W = 16;

  typedef logic [FLIT_NUM_W-1:0] flit_num_t;

  typedef struct packed {
    link_op_e opcode;
    logic shared;
    ltag_t tag;
    gen_t gen;
    line_addr_t addr;
  } msg_hdr_t;

  typedef struct packed {
    dat_op_e opcode;
    ltag_t tag;
    gen_t gen;
    poison_t poison;
  } dat_hdr_t;

  typedef struct packed {
    msg_hdr_t  hdr;
    flit_num_t flit_num;
  } rx_msg_t;

  typedef struct packed {
    dat_hdr_t   hdr;
    flit_num_t  flit_num;
    line_data_t data;
  } rx_dat_t;

  localparam int unsigned HANDLE_W = 8;

  typedef logic [HANDLE_W-1:0] handle_t;

  typedef enum logic [0:0] {
    SRC_OUT = 1'b0,
    SRC_IN  = 1'b1
  } dat_src_e;

  typedef struct packed {
    dat_hdr_t hdr;
    handle_t handle;
    line_data_t data;
  } tx_dat_t;

  typedef struct packed {
    dat_src_e src;
    handle_t  handle;
  } tx_sent_t;

  // response-arrived marks, one per rsp slot and one per data flit
  localparam int unsigned NUM_MARKS = NUM_SLOTS + 1;

  typedef struct packed {
    ltag_t tag;
    gen_t  gen;
  } mark_t;

  // error causes
  typedef enum logic [4:0] {
    ERR_NONE = 5'd0,
    ERR_BAD_HEADER = 5'd1,
    ERR_BAD_CONTROL = 5'd2,
    ERR_UNKNOWN_OPCODE = 5'd3,
    ERR_ORPHAN_RESPONSE = 5'd4,
    ERR_DUPLICATE_RESPONSE = 5'd5,
    ERR_LATE_RESPONSE = 5'd6,
    ERR_WRONG_BEAT_COUNT = 5'd7,
    ERR_ILLEGAL_SNOOP_RESULT = 5'd8,
    ERR_EXCESS_CREDIT = 5'd9,
    ERR_POOL_OVERRUN = 5'd10,
    ERR_FLAGGED_FLIT = 5'd11,
    ERR_DUPLICATE_FAR_TAG = 5'd12,
    ERR_TIMEOUT = 5'd13,
    ERR_GENERATIONS_EXHAUSTED = 5'd14,
    ERR_LINK_DOWN = 5'd15,
    ERR_CREDIT_TIMEOUT = 5'd16
  } err_cause_e;

  localparam int unsigned NUM_ERR_CAUSES = 17;

  typedef struct packed {
    err_cause_e cause;
    msg_class_e cls;
    logic [LINK_OP_W-1:0] opcode;
    ltag_t tag;
    gen_t gen;
    flit_num_t flit_num;
  } err_rec_t;

  // configuration seen by the units
  localparam int unsigned POOL_CNT_W = 8;

  typedef logic [POOL_CNT_W-1:0] pool_cnt_t;

  typedef struct packed {
    pool_cnt_t far_req_floor;
    pool_cnt_t far_snp_floor;
    pool_cnt_t far_rsp_floor;
    pool_cnt_t far_shared;
    pool_cnt_t far_dat;
    pool_cnt_t req_floor;
    pool_cnt_t snp_floor;
    pool_cnt_t rsp_floor;
  } pool_cfg_t;

  localparam pool_cfg_t POOL_CFG_DEFAULT = '{
      far_req_floor: POOL_CNT_W'(CLASS_FLOOR_DEFAULT),
      far_snp_floor: POOL_CNT_W'(CLASS_FLOOR_DEFAULT),
      far_rsp_floor: POOL_CNT_W'(CLASS_FLOOR_DEFAULT),
      far_shared: POOL_CNT_W'(HDR_POOL_DEPTH - 3 * CLASS_FLOOR_DEFAULT),
      far_dat: POOL_CNT_W'(DAT_POOL_DEPTH),
      req_floor: POOL_CNT_W'(CLASS_FLOOR_DEFAULT),
      snp_floor: POOL_CNT_W'(CLASS_FLOOR_DEFAULT),
      rsp_floor: POOL_CNT_W'(CLASS_FLOOR_DEFAULT)
  };

  // REQ send queue: stale-mark events of outbound entries in, withdrawals and sent Cancels out
  typedef struct packed {
    logic  valid;
    ltag_t tag;
    gen_t  gen;
  } tag_event_t;

  typedef struct packed {
    logic       dead;
    tag_event_t expired;
    tag_event_t answered;
  } req_check_t;

  typedef struct packed {
    tag_event_t withdrawn;
    tag_event_t cancel_sent;
  } req_report_t;

  // error records a unit can drop in one cycle, which is every record it holds when the log closes
  localparam int unsigned RX_LOST_W = $clog2(4 * (NUM_SLOTS + 1) + 1);
  localparam int unsigned TX_LOST_W = $clog2(3 * (NUM_CREDIT_TYPES + NUM_HDR_CLASSES + 1) + 1);
  localparam int unsigned OUT_LOST_W = $clog2(4 * 4 + 1);
  localparam int unsigned FILTER_LOST_W = $clog2(4 * 2 + SNOOP_TRACKER_DEPTH + 1);
  localparam int unsigned IN_LOST_W = $clog2(8 + 1);

endpackage
