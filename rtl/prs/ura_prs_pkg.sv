// Parser-private sizes and types
package ura_prs_pkg;
  import ura_pkg::*;

  // Payload FIFO
  localparam int unsigned URA_PRS_FIFO_DEPTH = 8;
  localparam int unsigned URA_PRS_COUNT_BITS = $clog2(URA_PRS_FIFO_DEPTH + 1);
  localparam int unsigned URA_PRS_POP_BITS = 2;

  // Credit strip of the next payload, one select copy per two bytes
  localparam int unsigned URA_PRS_STRIP_BYTES = 2;
  localparam int unsigned URA_PRS_STRIP_COPIES =
      (URA_PAYLOAD_MAX_BYTES + URA_PRS_STRIP_BYTES - 1) / URA_PRS_STRIP_BYTES;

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

  // Window shifter, one select copy per group of output bytes of a stage
  localparam int unsigned URA_PRS_WINDOW_OUT_BYTES = (URA_PRS_REACH_BITS + 7) / 8;
  localparam int unsigned URA_PRS_GROUP_BYTES = 4;

  function automatic int unsigned ura_prs_stage_bytes(int unsigned stage);
    return URA_PRS_WINDOW_OUT_BYTES + (1 << (URA_PRS_POS_BITS - 1 - stage)) - 1;
  endfunction

  function automatic int unsigned ura_prs_select_base(int unsigned stage);
    int unsigned base = 0;
    for (int unsigned index = 0; index < stage; index++) begin
      base += (ura_prs_stage_bytes(index) + URA_PRS_GROUP_BYTES - 1) / URA_PRS_GROUP_BYTES;
    end
    return base;
  endfunction

  localparam int unsigned URA_PRS_SELECT_COPIES = ura_prs_select_base(URA_PRS_POS_BITS);

  // Slot position bit behind every select copy
  function automatic logic [URA_PRS_SELECT_COPIES-1:0] ura_prs_select_spread(
      logic [URA_PRS_POS_BITS-1:0] position);
    logic [URA_PRS_SELECT_COPIES-1:0] spread;
    for (int unsigned stage = 0; stage < URA_PRS_POS_BITS; stage++) begin
      int unsigned first = ura_prs_select_base(stage);
      int unsigned last = ura_prs_select_base(stage + 1);
      for (int unsigned copy = first; copy < last; copy++) begin
        spread[copy] = position[URA_PRS_POS_BITS-1-stage];
      end
    end
    return spread;
  endfunction

  // Join of head and next payload, FEC-dependent from byte 52 on
  localparam int unsigned URA_PRS_FEC_GROUPS =
      (URA_PRS_WINDOW_BYTES - URA_PAYLOAD_FEC_BYTES + URA_PRS_GROUP_BYTES - 1) / URA_PRS_GROUP_BYTES;

  typedef struct packed {
    logic         credit;
    ura_payload_t payload;
  } ura_prs_flit_t;

  // Table fields the framer needs, and the ones only the extractors need
  typedef struct packed {
    logic                             valid;
    logic                             next_state;
    logic [URA_PRS_LEN_BASE_BITS-1:0] len_base;
    logic [2:0]                       len_width;
    logic [URA_PRS_OFFSET_BITS-1:0]   len_offset;
  } ura_prs_frame_t;

  typedef struct packed {
    ura_chan_e                           chan;
    ura_prs_field_t [URA_REC_FIELDS-1:0] field;
  } ura_prs_layout_t;

endpackage
