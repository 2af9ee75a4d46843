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

  // Interrupt bits
  localparam int unsigned URA_IRQ_BITS = 5;
  localparam int unsigned URA_IRQ_PROTOCOL_ERROR = 0;
  localparam int unsigned URA_IRQ_LINK_DOWN = 1;
  localparam int unsigned URA_IRQ_LINK_UP = 2;
  localparam int unsigned URA_IRQ_RECOVERY = 3;
  localparam int unsigned URA_IRQ_TRAIN_TIMEOUT = 4;

  // Configuration register fields and reset values
  localparam int unsigned URA_LINK_CTRL_UP = 0;
  localparam int unsigned URA_LINK_CTRL_DOWN = 1;
  localparam int unsigned URA_LINK_CTRL_WIDTH_LSB = 2;
  localparam int unsigned URA_LINK_CTRL_SPARE_LSB = 4;
  localparam int unsigned URA_LINK_CTRL_FEC = 8;

  localparam logic [3:0] URA_WEIGHT_RESET = 4'd1;
  localparam logic [15:0] URA_ACK_TIMEOUT_RESET = 16'd4096;
  localparam logic [15:0] URA_NAK_TIMEOUT_RESET = 16'd1024;
  localparam logic [9:0] URA_MARKER_INTERVAL_RESET = 10'd256;
  localparam logic [4:0] URA_CREDIT_INTERVAL_RESET = 5'd16;
  localparam logic [7:0] URA_MARKER_ERR_LIMIT_RESET = 8'd32;
  localparam logic [23:0] URA_TRAIN_TIMEOUT_RESET = 24'h10_0000;

  // Parser table words, the control word and then one word per field, 16 words per entry
  localparam int unsigned URA_PRS_WORD_BITS = 4;
  localparam int unsigned URA_PRS_VALID = 0;
  localparam int unsigned URA_PRS_CHAN_LSB = 1;
  localparam int unsigned URA_PRS_NEXT_STATE = 4;
  localparam int unsigned URA_PRS_LEN_BASE_LSB = 8;
  localparam int unsigned URA_PRS_LEN_WIDTH_LSB = 16;
  localparam int unsigned URA_PRS_LEN_OFFSET_LSB = 20;
  localparam int unsigned URA_PRS_FIELD_OFFSET_LSB = 0;
  localparam int unsigned URA_PRS_FIELD_WIDTH_LSB = 16;
  localparam int unsigned URA_PRS_FIELD_EN = 31;
  localparam logic [5:0] URA_PRS_LEN_BASE_MAX = 6'(URA_PAYLOAD_MAX_BYTES);

  // AXI response for reads finished locally
  localparam logic [1:0] URA_RESP_SLVERR = 2'b10;

endpackage
