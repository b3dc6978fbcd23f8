package dcb_regs_pkg;

  import dcb_pkg::*;

  // apb port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned BYTE_OFFSET_W = 2;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  // register addresses
  localparam apb_addr_t ADDR_CTRL = 12'h000;
  localparam apb_addr_t ADDR_TIMEOUT = 12'h004;
  localparam apb_addr_t ADDR_POOL_LOCAL = 12'h008;
  localparam apb_addr_t ADDR_POOL_FAR_CLASS = 12'h00c;
  localparam apb_addr_t ADDR_POOL_FAR_SHARED = 12'h010;
  localparam apb_addr_t ADDR_STATUS = 12'h020;
  localparam apb_addr_t ADDR_OCC_TRACKER = 12'h024;
  localparam apb_addr_t ADDR_OCC_TABLE = 12'h028;
  localparam apb_addr_t ADDR_PARAM_TRACKER = 12'h02c;
  localparam apb_addr_t ADDR_PARAM_FILTER = 12'h030;
  localparam apb_addr_t ADDR_ERR_LOG_STATUS = 12'h040;
  localparam apb_addr_t ADDR_ERR_LOG_HEAD0 = 12'h044;
  localparam apb_addr_t ADDR_ERR_LOG_HEAD1 = 12'h048;
  localparam apb_addr_t ADDR_IRQ_STATUS = 12'h050;
  localparam apb_addr_t ADDR_IRQ_MASK = 12'h054;

  // counter arrays, ERR_COUNT[c] at ADDR_ERR_COUNT + 4c for c = 1 to 16
  localparam apb_addr_t ADDR_ERR_COUNT = 12'h080;
  localparam apb_addr_t ADDR_TX_COUNT = 12'h100;
  localparam apb_addr_t ADDR_RX_COUNT = 12'h110;
  localparam int unsigned ERR_COUNT_INDEX_W = 5;
  localparam int unsigned CLASS_INDEX_W = 2;
  localparam int unsigned NUM_COUNTED_CAUSES = NUM_ERR_CAUSES - 1;

  // field widths
  localparam int unsigned TICK_PERIOD_W = 16;
  localparam int unsigned TICK_COUNT_W = 8;
  localparam int unsigned OCC_TRACKER_W = 9;
  localparam int unsigned OCC_TABLE_W = 6;
  localparam int unsigned PARAM_DEPTH_W = 9;
  localparam int unsigned PARAM_PA_W = 6;
  localparam int unsigned PARAM_SETS_W = 13;
  localparam int unsigned ERR_LOG_DEPTH = 32;
  localparam int unsigned LOG_COUNT_W = 6;
  localparam int unsigned OVERFLOW_W = 16;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned MSG_COUNT_W = 32;

  // messages of one class in one cycle, up to a full header flit
  localparam int unsigned NUM_CLASSES = NUM_HDR_CLASSES + 1;
  localparam int unsigned MSG_STEP_W = $clog2(NUM_SLOTS + 1);

  typedef logic [MSG_STEP_W-1:0] msg_step_t;

  // reset values
  localparam logic [TICK_PERIOD_W-1:0] TICK_PERIOD_RESET = 16'd1024;
  localparam logic [TICK_COUNT_W-1:0] TICK_COUNT_RESET = 8'd16;
  localparam logic [TICK_COUNT_W-1:0] TICK_COUNT_MIN = 8'd2;

  // register layouts
  typedef struct packed {
    logic [29:0] reserved;
    logic quiesce;
    logic link_en;
  } ctrl_reg_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [TICK_COUNT_W-1:0] tick_count;
    logic [TICK_PERIOD_W-1:0] tick_period;
  } timeout_reg_t;

  typedef struct packed {
    logic [7:0] reserved;
    pool_cnt_t  rsp;
    pool_cnt_t  snp;
    pool_cnt_t  req;
  } pool_class_reg_t;

  typedef struct packed {
    logic [15:0] reserved;
    pool_cnt_t   dat;
    pool_cnt_t   shared;
  } pool_shared_reg_t;

  typedef struct packed {
    logic [27:0] reserved;
    logic flush;
    logic quiesced;
    logic draining;
    logic link_up;
  } status_reg_t;

  typedef struct packed {
    logic [6:0] reserved_high;
    logic [OCC_TRACKER_W-1:0] inbound;
    logic [6:0] reserved_low;
    logic [OCC_TRACKER_W-1:0] outbound;
  } occ_tracker_reg_t;

  typedef struct packed {
    logic [9:0] reserved_high;
    logic [OCC_TABLE_W-1:0] snoop;
    logic [9:0] reserved_low;
    logic [OCC_TABLE_W-1:0] compack;
  } occ_table_reg_t;

  typedef struct packed {
    logic [9:0] reserved_high;
    logic [PARAM_PA_W-1:0] pa_width;
    logic [6:0] reserved_low;
    logic [PARAM_DEPTH_W-1:0] tracker_depth;
  } param_tracker_reg_t;

  typedef struct packed {
    logic [18:0] reserved;
    logic [PARAM_SETS_W-1:0] filter_sets;
  } param_filter_reg_t;

  typedef struct packed {
    logic [OVERFLOW_W-1:0] overflow;
    logic [9:0] reserved;
    logic [LOG_COUNT_W-1:0] count;
  } log_status_reg_t;

  typedef struct packed {
    logic valid;
    logic [9:0] reserved_high;
    logic [LINK_OP_W-1:0] opcode;
    logic [5:0] reserved_mid;
    msg_class_e cls;
    logic [2:0] reserved_low;
    err_cause_e cause;
  } log_head0_reg_t;

  typedef struct packed {
    flit_num_t flit_num;
    logic [4:0] reserved;
    gen_t gen;
    ltag_t tag;
  } log_head1_reg_t;

  typedef struct packed {
    logic link_up;
    logic quiesced;
    logic link_down;
    logic overflow;
    logic error;
  } irq_bits_t;

  localparam int unsigned NUM_IRQ = $bits(irq_bits_t);

  typedef struct packed {
    logic [APB_DATA_W-NUM_IRQ-1:0] reserved;
    irq_bits_t bits;
  } irq_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-ERR_COUNT_W-1:0] reserved;
    logic [ERR_COUNT_W-1:0] count;
  } err_count_reg_t;

endpackage
