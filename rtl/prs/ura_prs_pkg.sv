// Parser-private sizes and types
package ura_prs_pkg;
  import ura_pkg::*;

  // Payload FIFO
  localparam int unsigned URA_PRS_FIFO_DEPTH = 8;
  localparam int unsigned URA_PRS_COUNT_BITS = $clog2(URA_PRS_FIFO_DEPTH + 1);
  localparam int unsigned URA_PRS_POP_BITS = 2;

  // Framing arithmetic
  localparam int unsigned URA_PRS_TYPE_BITS = $bits(ura_slot_type_e);
  localparam int unsigned URA_PRS_POS_BITS = $clog2(URA_PAYLOAD_MAX_BYTES + 1);
  localparam int unsigned URA_PRS_LEN_BASE_BITS = 6;
  localparam int unsigned URA_PRS_LEN_FIELD_BITS = 7;
  localparam int unsigned URA_PRS_SUM_BITS = 8;
  localparam int unsigned URA_PRS_SLACK_BITS = URA_PRS_SUM_BITS + 1;
  localparam int unsigned URA_PRS_ROOM_BITS = 12;

  // Two-payload window and the part of it a field can reach
  localparam int unsigned URA_PRS_WINDOW_BYTES = 2 * URA_PAYLOAD_MAX_BYTES;
  localparam int unsigned URA_PRS_WINDOW_BITS = URA_PRS_WINDOW_BYTES * 8;
  localparam int unsigned URA_PRS_OFFSET_BITS = 9;
  localparam int unsigned URA_PRS_REACH_BITS = (1 << URA_PRS_OFFSET_BITS) + URA_REC_LANE_BITS - 1;
  localparam int unsigned URA_PRS_WIDTH_BITS = $clog2(URA_REC_LANE_BITS + 1);

  typedef struct packed {
    logic         credit;
    ura_payload_t payload;
  } ura_prs_flit_t;

endpackage
