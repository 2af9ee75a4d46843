// Lane word formats and CONFIG record of the lanes unit
package ura_lan_pkg;
  import ura_pkg::*;

  // Tag bytes, bits 31:24 of a lane word. A CONFIG word has a 5-bit tag and
  // the record part number in bits 26:24.
  localparam logic [7:0] URA_LAN_TAG_TRAIN = 8'hB5;
  localparam logic [7:0] URA_LAN_TAG_DESKEW = 8'h96;
  localparam logic [4:0] URA_LAN_TAG_CONFIG = 5'b11000;
  localparam logic [7:0] URA_LAN_TAG_MARKER = 8'h4D;
  localparam logic [7:0] URA_LAN_TAG_NOTICE = 8'h2B;

  // Sizes
  localparam int unsigned URA_LAN_INDEX_BITS = 5;
  localparam int unsigned URA_LAN_COUNT_BITS = 8;
  localparam int unsigned URA_LAN_CHECK_BITS = 8;
  localparam int unsigned URA_LAN_INTERVAL_BITS = 10;
  localparam int unsigned URA_LAN_FIFO_DEPTH = 8;
  localparam int unsigned URA_LAN_FIFO_COUNT_BITS = $clog2(URA_LAN_FIFO_DEPTH + 1);
  localparam int unsigned URA_LAN_TIMER_BITS = 24;
  localparam int unsigned URA_LAN_CFG_PART_BITS = 16;
  localparam int unsigned URA_LAN_CFG_PARTS = 8;
  localparam int unsigned URA_LAN_CFG_BITS = URA_LAN_CFG_PARTS * URA_LAN_CFG_PART_BITS;
  localparam int unsigned URA_LAN_PART_BITS = $clog2(URA_LAN_CFG_PARTS);
  localparam int unsigned URA_LAN_SUB_BITS = 2;

  // Training and deskew thresholds
  localparam int unsigned URA_LAN_LOCK_WORDS = 4;
  localparam logic [URA_LAN_COUNT_BITS-1:0] URA_LAN_ALIGN_AHEAD = 8'd4;
  localparam logic [URA_LAN_FIFO_COUNT_BITS-1:0] URA_LAN_ALIGN_FILL_LIMIT = 4'd6;
  localparam int unsigned URA_LAN_LOST_LANES = 3;
  localparam int unsigned URA_LAN_MIN_LANES = 4;
  localparam int unsigned URA_LAN_FRESH_BIT = 17;

  // A locked lane drops out after this many valid words in a row that are
  // not live, or this many set ticks without a word of its own. Lanes of one
  // beat arrive over at most 4 cycles, so a working lane sees at most 3 ticks
  // between two of its words, and a lane whose valid sticks high adds at most
  // 8 more before its own words take it out.
  localparam int unsigned URA_LAN_BAD_LIMIT = 8;
  localparam int unsigned URA_LAN_BAD_BITS = $clog2(URA_LAN_BAD_LIMIT + 1);
  localparam int unsigned URA_LAN_QUIET_LIMIT = 16;
  localparam int unsigned URA_LAN_QUIET_BITS = $clog2(URA_LAN_QUIET_LIMIT + 1);

  // Cycles from a lane leaving the set in DESKEW until the use mask, width
  // and lane map registers all hold the new set
  localparam int unsigned URA_LAN_REMAP_CYCLES = 4;
  localparam int unsigned URA_LAN_REMAP_BITS = $clog2(URA_LAN_REMAP_CYCLES + 1);

  // Link-down notice: beats sent and words in a row that a lane needs to see,
  // both on top of one marker interval
  localparam int unsigned URA_LAN_NOTICE_BEATS = 16;
  localparam int unsigned URA_LAN_NOTICE_WORDS = 4;
  localparam int unsigned URA_LAN_NOTICE_BITS = URA_LAN_INTERVAL_BITS + 1;

  // Beats a set of fewer than 4 locked lanes must hold before we go DOWN, on
  // top of one marker interval
  localparam int unsigned URA_LAN_FEW_MARGIN = 64;
  localparam int unsigned URA_LAN_FEW_BITS = URA_LAN_INTERVAL_BITS + 1;

  // Lane health
  localparam int unsigned URA_LAN_WINDOW_BITS = 6;
  localparam int unsigned URA_LAN_ERR_COUNT_BITS = URA_LAN_WINDOW_BITS + 1;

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
    logic           fresh;
    logic           reserved;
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

  // CONFIG word, one record part per beat
  typedef struct packed {
    logic [4:0]                       tag;
    logic [URA_LAN_PART_BITS-1:0]     part;
    logic [URA_LAN_CFG_PART_BITS-1:0] data;
    ura_lan_check_t                   check;
  } ura_lan_cfg_word_t;

  // CONFIG record, sent as eight 16-bit parts
  typedef struct packed {
    logic [URA_LAN_CFG_BITS-105:0] reserved_high;
    ura_depths_t                   depth;
    logic [13:0]                   reserved_mid;
    ura_lan_mask_t                 use_lanes;
    logic [2:0]                    reserved_low;
    ura_width_e                    width;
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
  function automatic ura_lan_word_t ura_lan_ctl_word(
      logic [7:0] tag, ura_lan_index_t lane, logic flag, logic fresh, ura_lan_count_t count);
    logic [23:0] body;
    body = {tag, lane, flag, fresh, 1'b0, count};
    return {body, ura_lan_crc8(body)};
  endfunction

  // CONFIG word
  function automatic ura_lan_word_t ura_lan_cfg_word(logic [URA_LAN_PART_BITS-1:0] part,
                                                     logic [URA_LAN_CFG_PART_BITS-1:0] data);
    logic [23:0] body;
    body = {URA_LAN_TAG_CONFIG, part, data};
    return {body, ura_lan_crc8(body)};
  endfunction

  function automatic logic ura_lan_crc_ok(ura_lan_word_t word);
    return ura_lan_crc8(word[31:8]) == word[7:0];
  endfunction

  // XOR of the four bytes of a word
  function automatic ura_lan_check_t ura_lan_byte_xor(ura_lan_word_t word);
    return word[31:24] ^ word[23:16] ^ word[15:8] ^ word[7:0];
  endfunction

  // Widest width that count lanes can carry, capped by the firmware request
  function automatic ura_width_e ura_lan_pick_width(ura_lan_index_t count, ura_width_e cap);
    ura_width_e width;
    if (count >= ura_lan_index_t'(URA_NUM_LANES)) begin
      width = URA_WIDTH_16;
    end else if (count >= ura_lan_index_t'(URA_NUM_LANES / 2)) begin
      width = URA_WIDTH_8;
    end else begin
      width = URA_WIDTH_4;
    end
    if (cap == URA_WIDTH_8 && width == URA_WIDTH_16) begin
      width = URA_WIDTH_8;
    end else if (cap != URA_WIDTH_16 && cap != URA_WIDTH_8) begin
      width = URA_WIDTH_4;
    end
    return width;
  endfunction

  // Last beat number of a flit at a width
  function automatic logic [URA_LAN_SUB_BITS-1:0] ura_lan_last_sub(ura_width_e width);
    case (width)
      URA_WIDTH_8: return 2'd1;
      URA_WIDTH_4: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // Flit word carried by logical lane l in beat sub of a flit
  function automatic logic [3:0] ura_lan_word_index(ura_width_e width, logic [3:0] lane,
                                                    logic [URA_LAN_SUB_BITS-1:0] sub);
    case (width)
      URA_WIDTH_8: return {sub[0], lane[2:0]};
      URA_WIDTH_4: return {sub, lane[1:0]};
      default: return lane;
    endcase
  endfunction

  // Physical lane facing physical lane k across a reversed channel
  function automatic ura_lan_index_t ura_lan_mirror(ura_lan_index_t lane);
    return ura_lan_index_t'(URA_NUM_PHY_LANES - 1) - lane;
  endfunction

endpackage
