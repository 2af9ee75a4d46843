// Register map and front-end constants of the ports unit
package ura_ports_pkg;

  import ura_pkg::*;

  // Register offsets
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_ID = 12'h000;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_LINK_CTRL = 12'h004;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_LINK_STATUS = 12'h008;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_LANE_GOOD = 12'h00C;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_LANE_LOCKED = 12'h010;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_IRQ_STATUS = 12'h014;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_IRQ_ENABLE = 12'h018;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_VC_WEIGHT = 12'h01C;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_ACK_TIMEOUT = 12'h020;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_NAK_TIMEOUT = 12'h024;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_MARKER_INTERVAL = 12'h028;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_CREDIT_INTERVAL = 12'h02C;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_MARKER_ERR_LIMIT = 12'h030;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_TRAIN_TIMEOUT = 12'h034;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_COUNTER_BASE = 12'h040;
  localparam logic [URA_APB_ADDR_BITS-1:0] URA_REG_PRS_BASE = 12'h800;

  localparam logic [URA_APB_DATA_BITS-1:0] URA_ID_VALUE = 32'h5552_4132;

  // Counter bank, 16 link counters, 18 lane corrections, 18 lane marker errors, 4 port drop counters
  localparam int unsigned URA_LINK_COUNTERS = 16;
  localparam int unsigned URA_PORT_COUNTERS = 4;
  localparam int unsigned URA_COUNTERS = URA_LINK_COUNTERS + 2 * URA_NUM_PHY_LANES + URA_PORT_COUNTERS;
  localparam int unsigned URA_COUNTER_INDEX_BITS = $clog2(URA_COUNTERS);
  localparam int unsigned URA_COUNTER_ADD_BITS = 5;

  localparam int unsigned URA_CNT_FLITS_SENT = 0;
  localparam int unsigned URA_CNT_FLITS_RCVD = 1;
  localparam int unsigned URA_CNT_CRC_ERR = 2;
  localparam int unsigned URA_CNT_FEC_UNCORR = 3;
  localparam int unsigned URA_CNT_FEC_CORR_WAY0 = 4;
  localparam int unsigned URA_CNT_NAK_SENT = 7;
  localparam int unsigned URA_CNT_NAK_RCVD = 8;
  localparam int unsigned URA_CNT_REPLAYS = 9;
  localparam int unsigned URA_CNT_ACK_TIMEOUTS = 10;
  localparam int unsigned URA_CNT_SEQ_GAPS = 11;
  localparam int unsigned URA_CNT_DUP_DROPS = 12;
  localparam int unsigned URA_CNT_FIFO_DROPS = 13;
  localparam int unsigned URA_CNT_PROTOCOL_ERRORS = 14;
  localparam int unsigned URA_CNT_RECOVERIES = 15;
  localparam int unsigned URA_CNT_LANE_CORR = URA_LINK_COUNTERS;
  localparam int unsigned URA_CNT_LANE_MARKER_ERR = URA_LINK_COUNTERS + URA_NUM_PHY_LANES;
  localparam int unsigned URA_CNT_STRM_IN_DROPS = URA_LINK_COUNTERS + 2 * URA_NUM_PHY_LANES;
  localparam int unsigned URA_CNT_STRM_OUT_DROPS = URA_CNT_STRM_IN_DROPS + 1;
  localparam int unsigned URA_CNT_STRM_TRUNC = URA_CNT_STRM_IN_DROPS + 2;
  localparam int unsigned URA_CNT_MSG_DROPS = URA_CNT_STRM_IN_DROPS + 3;

  // Interrupt causes, the bits of IRQ_STATUS and IRQ_ENABLE
  typedef struct packed {
    logic train_timeout;
    logic recovery;
    logic link_up;
    logic link_down;
    logic protocol_error;
  } ura_irq_t;

  // Register layouts
  typedef struct packed {
    logic [22:0] reserved_31_9;
    logic        fec;
    logic [1:0]  reserved_7_6;
    logic [1:0]  spare_mask;
    logic [1:0]  width_cap;
    logic        down;
    logic        up;
  } ura_link_ctrl_reg_t;

  typedef struct packed {
    logic [21:0]     reserved_31_10;
    logic            rx_reversed;
    ura_fec_e        fec;
    ura_width_e      rx_width;
    ura_width_e      tx_width;
    logic            reserved_3;
    ura_link_state_e state;
  } ura_link_status_reg_t;

  // LANE_GOOD and LANE_LOCKED
  typedef struct packed {
    logic [31-URA_NUM_PHY_LANES:0] reserved_31_18;
    logic [URA_NUM_PHY_LANES-1:0]  lanes;
  } ura_lane_mask_reg_t;

  // IRQ_STATUS and IRQ_ENABLE
  typedef struct packed {
    logic [31-$bits(ura_irq_t):0] reserved_31_5;
    ura_irq_t                     irq;
  } ura_irq_reg_t;

  typedef struct packed {
    logic [15:0]                reserved_31_16;
    logic [URA_NUM_VC-1:0][3:0] weight;
  } ura_vc_weight_reg_t;

  // ACK_TIMEOUT and NAK_TIMEOUT
  typedef struct packed {
    logic [15:0] reserved_31_16;
    logic [15:0] cycles;
  } ura_timeout_reg_t;

  // The interval is kept in units of four beats, bits 1:0 read zero
  typedef struct packed {
    logic [21:0] reserved_31_10;
    logic [7:0]  quads;
    logic [1:0]  zero;
  } ura_marker_interval_reg_t;

  typedef struct packed {
    logic [26:0] reserved_31_5;
    logic [4:0]  flits;
  } ura_credit_interval_reg_t;

  typedef struct packed {
    logic [23:0] reserved_31_8;
    logic [7:0]  failures;
  } ura_marker_err_limit_reg_t;

  typedef struct packed {
    logic [7:0]  reserved_31_24;
    logic [23:0] cycles;
  } ura_train_timeout_reg_t;

  typedef struct packed {
    logic [2:0] reserved_31_29;
    logic [8:0] len_offset;
    logic       reserved_19;
    logic [2:0] len_width;
    logic [1:0] reserved_15_14;
    logic [5:0] len_base;
    logic [2:0] reserved_7_5;
    logic       next_state;
    logic [2:0] chan;
    logic       valid;
  } ura_prs_ctrl_reg_t;

  typedef struct packed {
    logic       en;
    logic [8:0] reserved_30_22;
    logic [5:0] width_m1;
    logic [6:0] reserved_15_9;
    logic [8:0] offset;
  } ura_prs_field_reg_t;

  // One register word seen through each layout
  typedef union packed {
    logic [URA_APB_DATA_BITS-1:0] bits;
    ura_link_ctrl_reg_t           link_ctrl;
    ura_link_status_reg_t         link_status;
    ura_lane_mask_reg_t           lane_mask;
    ura_irq_reg_t                 irq;
    ura_vc_weight_reg_t           vc_weight;
    ura_timeout_reg_t             timeout;
    ura_marker_interval_reg_t     marker_interval;
    ura_credit_interval_reg_t     credit_interval;
    ura_marker_err_limit_reg_t    marker_err_limit;
    ura_train_timeout_reg_t       train_timeout;
    ura_prs_ctrl_reg_t            prs_ctrl;
    ura_prs_field_reg_t           prs_field;
  } ura_reg_word_t;

  // Parser table address, 0x800 + 0x40 x entry + 4 x word, word 0 the control word
  localparam int unsigned URA_PRS_WORD_LSB = 2;
  localparam int unsigned URA_PRS_WORD_BITS = 4;
  localparam int unsigned URA_PRS_INDEX_LSB = URA_PRS_WORD_LSB + URA_PRS_WORD_BITS;
  localparam int unsigned URA_PRS_FIELD_INDEX_BITS = $clog2(URA_REC_FIELDS);

  // Reset values
  localparam logic [3:0] URA_WEIGHT_RESET = 4'd1;
  localparam logic [15:0] URA_ACK_TIMEOUT_RESET = 16'd4096;
  localparam logic [15:0] URA_NAK_TIMEOUT_RESET = 16'd1024;
  localparam ura_marker_interval_reg_t URA_MARKER_INTERVAL_RESET = 32'd256;
  localparam logic [4:0] URA_CREDIT_INTERVAL_RESET = 5'd16;
  localparam logic [7:0] URA_MARKER_ERR_LIMIT_RESET = 8'd32;
  localparam logic [23:0] URA_TRAIN_TIMEOUT_RESET = 24'h10_0000;

  // Largest PRS_CTRL length base, one payload
  localparam logic [5:0] URA_PRS_LEN_BASE_MAX = 6'(URA_PAYLOAD_MAX_BYTES);

  // AXI response for reads finished locally
  localparam logic [1:0] URA_RESP_SLVERR = 2'b10;

endpackage
