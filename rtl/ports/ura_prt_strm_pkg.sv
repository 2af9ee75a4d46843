// Stream front-end sizes and chunk rules
package ura_prt_strm_pkg;

  /* verilator lint_off UNUSEDPARAM */  // each front end uses its own subset

  import ura_pkg::*;

  // Beat and segment sizes
  localparam int unsigned STRM_BEAT_BYTES = URA_STRM_KEEP_BITS;
  localparam int unsigned STRM_STAMP_BYTES = URA_STRM_USER_BITS / 8;
  localparam int unsigned STRM_SEG_BYTES = STRM_BEAT_BYTES + STRM_STAMP_BYTES;
  localparam int unsigned STRM_SEG_BITS = STRM_SEG_BYTES * 8;
  localparam int unsigned STRM_SEG_COUNT_BITS = $clog2(STRM_SEG_BYTES + 1);
  localparam int unsigned STRM_CHUNK_BYTES = URA_STRM_CHUNK_BYTES;
  localparam int unsigned STRM_CHUNK_BITS = STRM_CHUNK_BYTES * 8;

  // Byte buffers of both directions
  localparam int unsigned STRM_BUF_BYTES = 128;
  localparam int unsigned STRM_PTR_BITS = $clog2(STRM_BUF_BYTES);
  localparam int unsigned STRM_FILL_BITS = STRM_PTR_BITS + 1;

  // Header bytes of each chunk slot
  localparam int unsigned STRM_HDR_FIRST = 2;
  localparam int unsigned STRM_HDR_MID = 1;
  localparam int unsigned STRM_HDR_LAST = 3;
  localparam int unsigned STRM_HDR_CTRL = 4;

  // A compacted beat, with the timestamp in front on a packet's first beat
  typedef struct packed {
    logic                           first;
    logic                           last;
    logic [STRM_SEG_COUNT_BITS-1:0] count;
    logic [STRM_SEG_BITS-1:0]       data;
  } strm_seg_t;

  typedef enum logic [2:0] {
    STRM_CHUNK_NONE,
    STRM_CHUNK_FIRST,
    STRM_CHUNK_MID,
    STRM_CHUNK_LAST,
    STRM_CHUNK_SHORT,
    STRM_CHUNK_HEAD,
    STRM_CHUNK_BODY,
    STRM_CHUNK_JOIN
  } strm_chunk_e;

  // Chunk capacities, all one payload long as slots
  function automatic logic [5:0] strm_first_bytes(ura_fec_e fec_mode);
    return 6'(ura_payload_bytes(fec_mode) - STRM_HDR_FIRST);
  endfunction

  function automatic logic [5:0] strm_mid_bytes(ura_fec_e fec_mode);
    return 6'(ura_payload_bytes(fec_mode) - STRM_HDR_MID);
  endfunction

  function automatic logic [5:0] strm_last_bytes(ura_fec_e fec_mode);
    return 6'(ura_payload_bytes(fec_mode) - STRM_HDR_LAST);
  endfunction

  function automatic logic [5:0] strm_ctrl_bytes(ura_fec_e fec_mode);
    return 6'(ura_payload_bytes(fec_mode) - STRM_HDR_CTRL);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
