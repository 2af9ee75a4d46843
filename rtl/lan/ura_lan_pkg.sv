// Lane word formats and CONFIG record of the lanes unit
package ura_lan_pkg;
  import ura_pkg::*;

  // Tag bytes, bits 31:24 of a lane word
  localparam logic [7:0] URA_LAN_TAG_TRAIN = 8'hB5;
  localparam logic [7:0] URA_LAN_TAG_DESKEW = 8'h96;
  localparam logic [7:0] URA_LAN_TAG_CONFIG = 8'hC3;
  localparam logic [7:0] URA_LAN_TAG_MARKER = 8'h4D;

  // Sizes
  localparam int unsigned URA_LAN_INDEX_BITS = 5;
  localparam int unsigned URA_LAN_COUNT_BITS = 8;
  localparam int unsigned URA_LAN_CHECK_BITS = 8;
  localparam int unsigned URA_LAN_INTERVAL_BITS = 10;
  localparam int unsigned URA_LAN_FIFO_DEPTH = 8;
  localparam int unsigned URA_LAN_FIFO_COUNT_BITS = $clog2(URA_LAN_FIFO_DEPTH + 1);
  localparam int unsigned URA_LAN_TIMER_BITS = 24;
  localparam int unsigned URA_LAN_CFG_LANE_BITS = 16;
  localparam int unsigned URA_LAN_CFG_BITS = URA_NUM_LANES * URA_LAN_CFG_LANE_BITS;

  // Training and deskew thresholds
  localparam int unsigned URA_LAN_LOCK_WORDS = 4;
  localparam int unsigned URA_LAN_SETTLE_BITS = 5;
  localparam logic [URA_LAN_COUNT_BITS-1:0] URA_LAN_ALIGN_AHEAD = 8'd4;
  localparam logic [URA_LAN_FIFO_COUNT_BITS-1:0] URA_LAN_ALIGN_FILL_LIMIT = 4'd6;
  localparam int unsigned URA_LAN_LOST_LANES = 3;

  typedef logic [URA_LAN_INDEX_BITS-1:0] ura_lan_index_t;
  typedef logic [URA_LAN_COUNT_BITS-1:0] ura_lan_count_t;
  typedef logic [URA_LAN_CHECK_BITS-1:0] ura_lan_check_t;
  typedef logic [URA_LANE_BITS-1:0] ura_lan_word_t;
  typedef logic [URA_NUM_PHY_LANES-1:0] ura_lan_mask_t;

  // Training and deskew word body
  typedef struct packed {
    logic [7:0]     tag;
    ura_lan_index_t lane;
    logic           flag;
    logic [1:0]     reserved;
    ura_lan_count_t count;
    ura_lan_check_t check;
  } ura_lan_ctl_word_t;

  // Marker word
  typedef struct packed {
    logic [7:0]     tag;
    ura_lan_index_t lane;
    logic [2:0]     reserved;
    ura_lan_count_t count;
    ura_lan_check_t check;
  } ura_lan_marker_word_t;

  // CONFIG word
  typedef struct packed {
    logic [7:0]                       tag;
    logic [URA_LAN_CFG_LANE_BITS-1:0] data;
    ura_lan_check_t                   check;
  } ura_lan_cfg_word_t;

  // CONFIG record, 16 bits per data lane
  typedef struct packed {
    logic [URA_LAN_CFG_BITS-105:0] reserved_high;
    ura_depths_t                   depth;
    logic [13:0]                   reserved_mid;
    ura_lan_mask_t                 good_lanes;
    logic [4:0]                    reserved_low;
    logic                          peer_seen;
    logic                          fresh;
    ura_fec_e                      fec_mode;
    logic [URA_SEQ_BITS-1:0]       expected;
  } ura_lan_cfg_rec_t;

  // CRC-8, x^8+x^2+x+1, zero start, over bits 31:8 MSB first
  function automatic ura_lan_check_t ura_lan_crc8(logic [23:0] body);
    ura_lan_check_t crc;
    crc = '0;
    for (int i = 23; i >= 0; i--) begin
      if (crc[7] ^ body[i]) begin
        crc = {crc[6:0], 1'b0} ^ 8'h07;
      end else begin
        crc = {crc[6:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // Training or deskew word
  function automatic ura_lan_word_t ura_lan_ctl_word(logic [7:0] tag, ura_lan_index_t lane,
                                                     logic flag, ura_lan_count_t count);
    logic [23:0] body;
    body = {tag, lane, flag, 2'b00, count};
    return {body, ura_lan_crc8(body)};
  endfunction

  // CONFIG word
  function automatic ura_lan_word_t ura_lan_cfg_word(logic [URA_LAN_CFG_LANE_BITS-1:0] data);
    logic [23:0] body;
    body = {URA_LAN_TAG_CONFIG, data};
    return {body, ura_lan_crc8(body)};
  endfunction

  function automatic logic ura_lan_crc_ok(ura_lan_word_t word);
    return ura_lan_crc8(word[31:8]) == word[7:0];
  endfunction

  // XOR of the four bytes of a word
  function automatic ura_lan_check_t ura_lan_byte_xor(ura_lan_word_t word);
    return word[31:24] ^ word[23:16] ^ word[15:8] ^ word[7:0];
  endfunction

  // Physical lane facing physical lane k across a reversed channel
  function automatic ura_lan_index_t ura_lan_mirror(ura_lan_index_t lane);
    return ura_lan_index_t'(URA_NUM_PHY_LANES - 1) - lane;
  endfunction

endpackage
