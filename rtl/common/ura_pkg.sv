// Shared types of the Uranophane-D2D link adapter
package ura_pkg;

  // Sizes
  localparam int unsigned URA_NUM_LANES = 16;
  localparam int unsigned URA_NUM_SPARES = 2;
  localparam int unsigned URA_NUM_PHY_LANES = URA_NUM_LANES + URA_NUM_SPARES;
  localparam int unsigned URA_LANE_BITS = 32;
  localparam int unsigned URA_FLIT_BYTES = 64;
  localparam int unsigned URA_FLIT_BITS = URA_FLIT_BYTES * 8;
  localparam int unsigned URA_FLIT_WORDS = URA_FLIT_BITS / URA_LANE_BITS;
  localparam int unsigned URA_PHY_LANE_IDX_BITS = $clog2(URA_NUM_PHY_LANES);
  localparam int unsigned URA_HDR_BYTES = 2;
  localparam int unsigned URA_CRC_BYTES = 4;
  localparam int unsigned URA_FEC_BYTES = 6;
  localparam int unsigned URA_PAYLOAD_FEC_BYTES = 52;
  localparam int unsigned URA_PAYLOAD_MAX_BYTES = 58;
  localparam int unsigned URA_PAYLOAD_BITS = URA_PAYLOAD_MAX_BYTES * 8;
  localparam int unsigned URA_STORED_BYTES = URA_HDR_BYTES + URA_PAYLOAD_MAX_BYTES;
  localparam int unsigned URA_STORED_BITS = URA_STORED_BYTES * 8;
  localparam int unsigned URA_SEQ_BITS = 8;
  localparam int unsigned URA_ACK_BITS = 6;
  localparam int unsigned URA_REPLAY_DEPTH = 64;
  localparam int unsigned URA_MAX_UNACKED = URA_REPLAY_DEPTH - 1;
  localparam int unsigned URA_FEC_WAYS = 3;

  // AXI and port widths
  localparam int unsigned URA_AXI_ADDR_BITS = 64;
  localparam int unsigned URA_AXI_DATA_BITS = 128;
  localparam int unsigned URA_AXI_STRB_BITS = URA_AXI_DATA_BITS / 8;
  localparam int unsigned URA_AXI_ID_BITS = 8;
  localparam int unsigned URA_AXI_OUTSTANDING = 32;
  localparam int unsigned URA_STRM_DATA_BITS = 512;
  localparam int unsigned URA_STRM_KEEP_BITS = URA_STRM_DATA_BITS / 8;
  localparam int unsigned URA_STRM_USER_BITS = 64;
  localparam int unsigned URA_MSG_BITS = 64;
  localparam int unsigned URA_APB_ADDR_BITS = 12;
  localparam int unsigned URA_APB_DATA_BITS = 32;

  // Record image: eight 64-bit lanes, one per parser field
  localparam int unsigned URA_REC_FIELDS = 8;
  localparam int unsigned URA_REC_LANE_BITS = 64;
  localparam int unsigned URA_REC_BITS = URA_REC_FIELDS * URA_REC_LANE_BITS;
  typedef logic [URA_REC_BITS-1:0] ura_rec_image_t;

  // Channels and virtual channels
  localparam int unsigned URA_NUM_CHAN = 7;
  localparam int unsigned URA_NUM_VC = 4;
  typedef enum logic [2:0] {
    URA_CHAN_AR   = 3'd0,
    URA_CHAN_AW   = 3'd1,
    URA_CHAN_W    = 3'd2,
    URA_CHAN_R    = 3'd3,
    URA_CHAN_B    = 3'd4,
    URA_CHAN_STRM = 3'd5,
    URA_CHAN_MSG  = 3'd6
  } ura_chan_e;

  typedef enum logic [1:0] {
    URA_VC_REQ  = 2'd0,
    URA_VC_RSP  = 2'd1,
    URA_VC_STRM = 2'd2,
    URA_VC_MSG  = 2'd3
  } ura_vc_e;

  function automatic ura_vc_e ura_chan_vc(ura_chan_e chan);
    case (chan)
      URA_CHAN_AR, URA_CHAN_AW, URA_CHAN_W: return URA_VC_REQ;
      URA_CHAN_R, URA_CHAN_B:               return URA_VC_RSP;
      URA_CHAN_STRM:                        return URA_VC_STRM;
      default:                              return URA_VC_MSG;
    endcase
  endfunction

  // Default receive queue depths (credits), one per channel
  localparam int unsigned URA_DEPTH_AR = 16;
  localparam int unsigned URA_DEPTH_AW = 16;
  localparam int unsigned URA_DEPTH_W = 64;
  localparam int unsigned URA_DEPTH_R = 64;
  localparam int unsigned URA_DEPTH_B = 16;
  localparam int unsigned URA_DEPTH_STRM = 64;
  localparam int unsigned URA_DEPTH_MSG = 16;
  localparam int unsigned URA_DEPTH_BITS = 8;
  typedef logic [URA_NUM_CHAN-1:0][URA_DEPTH_BITS-1:0] ura_depths_t;

  // Credit block: absolute freed count per channel, one byte each, at payload byte 0
  localparam int unsigned URA_CREDIT_BYTES = URA_NUM_CHAN;
  typedef logic [URA_NUM_CHAN-1:0][7:0] ura_credit_blk_t;

  // Flit header
  typedef enum logic [1:0] {
    URA_FLIT_NULL        = 2'd0,
    URA_FLIT_DATA        = 2'd1,
    URA_FLIT_DATA_CREDIT = 2'd2,
    URA_FLIT_NAK         = 2'd3
  } ura_flit_type_e;

  typedef struct packed {
    logic [URA_ACK_BITS-1:0] ack;
    ura_flit_type_e          flit_type;
    logic [URA_SEQ_BITS-1:0] seq;
  } ura_flit_hdr_t;

  // Flit byte i is bits [8i+7:8i]; header at bytes 0 and 1
  typedef logic [URA_FLIT_BITS-1:0] ura_flit_t;
  typedef logic [URA_STORED_BITS-1:0] ura_stored_flit_t;
  typedef logic [URA_PAYLOAD_BITS-1:0] ura_payload_t;

  // FEC modes
  typedef enum logic {
    URA_FEC_NONE = 1'b0,
    URA_FEC_SSC3 = 1'b1
  } ura_fec_e;

  // Link widths
  typedef enum logic [1:0] {
    URA_WIDTH_16 = 2'd0,
    URA_WIDTH_8  = 2'd1,
    URA_WIDTH_4  = 2'd2
  } ura_width_e;

  // Link states
  typedef enum logic [2:0] {
    URA_LINK_DOWN     = 3'd0,
    URA_LINK_TRAIN    = 3'd1,
    URA_LINK_DESKEW   = 3'd2,
    URA_LINK_CONFIG   = 3'd3,
    URA_LINK_ACTIVE   = 3'd4,
    URA_LINK_RECOVERY = 3'd5
  } ura_link_state_e;

  // Slot type codes, low nibble of a slot's first byte
  typedef enum logic [3:0] {
    URA_SLOT_NOP        = 4'd0,
    URA_SLOT_AR         = 4'd1,
    URA_SLOT_AW         = 4'd2,
    URA_SLOT_W_FULL     = 4'd3,
    URA_SLOT_W_PART     = 4'd4,
    URA_SLOT_R          = 4'd5,
    URA_SLOT_B          = 4'd6,
    URA_SLOT_STRM_FIRST = 4'd7,
    URA_SLOT_STRM_MID   = 4'd8,
    URA_SLOT_STRM_LAST  = 4'd9,
    URA_SLOT_MSG        = 4'd10,
    URA_SLOT_STRM_JOIN  = 4'd11
  } ura_slot_type_e;

  // Records. Each struct's bits are the low bits of its record image, so
  // field lane k of the image holds struct bits [64k+63:64k].

  // AR and AW: lane 0 address, lane 1 attributes
  typedef struct packed {
    logic [3:0]                 region;
    logic [3:0]                 qos;
    logic [2:0]                 prot;
    logic [3:0]                 cache;
    logic                       lock;
    logic [1:0]                 burst;
    logic [2:0]                 size;
    logic [7:0]                 len;
    logic [URA_AXI_ID_BITS-1:0] id;
  } ura_axi_attr_t;

  typedef struct packed {
    ura_axi_attr_t                attr;
    logic [URA_AXI_ADDR_BITS-1:0] addr;
  } ura_addr_rec_t;

  // W: lanes 0 and 1 data, lane 2 {inverted strobes, last}
  typedef struct packed {
    logic [URA_AXI_STRB_BITS-1:0] strb_n;
    logic                         last;
    logic [URA_AXI_DATA_BITS-1:0] data;
  } ura_w_rec_t;

  // R: lanes 0 and 1 data, lane 2 {last, resp, id}
  typedef struct packed {
    logic                         last;
    logic [1:0]                   resp;
    logic [URA_AXI_ID_BITS-1:0]   id;
    logic [URA_AXI_DATA_BITS-1:0] data;
  } ura_r_rec_t;

  // B: lane 0 {resp, id}
  typedef struct packed {
    logic [1:0]                 resp;
    logic [URA_AXI_ID_BITS-1:0] id;
  } ura_b_rec_t;

  // Stream chunk: 57 data bytes in lanes 0 to 6 and lane 7 bits [7:0],
  // control in lane 7 from bit 8. A count of zero means a full chunk.
  localparam int unsigned URA_STRM_CHUNK_BYTES = 57;
  typedef struct packed {
    logic [5:0]                        split;
    logic [5:0]                        count;
    logic                              eop;
    logic                              sop;
    logic [URA_STRM_CHUNK_BYTES*8-1:0] data;
  } ura_strm_rec_t;

  // Message: lane 0
  typedef struct packed {logic [URA_MSG_BITS-1:0] data;} ura_msg_rec_t;

  localparam int unsigned URA_ADDR_REC_BITS = $bits(ura_addr_rec_t);
  localparam int unsigned URA_W_REC_BITS = $bits(ura_w_rec_t);
  localparam int unsigned URA_R_REC_BITS = $bits(ura_r_rec_t);
  localparam int unsigned URA_B_REC_BITS = $bits(ura_b_rec_t);
  localparam int unsigned URA_STRM_REC_BITS = $bits(ura_strm_rec_t);
  localparam int unsigned URA_MSG_REC_BITS = $bits(ura_msg_rec_t);

  // Parser table
  localparam int unsigned URA_PRS_ENTRIES = 32;
  localparam int unsigned URA_PRS_INDEX_BITS = 5;

  typedef struct packed {
    logic       en;
    logic [5:0] width_m1;
    logic [8:0] offset;
  } ura_prs_field_t;

  typedef struct packed {
    logic                                valid;
    ura_chan_e                           chan;
    logic                                next_state;
    logic [5:0]                          len_base;
    logic [2:0]                          len_width;
    logic [8:0]                          len_offset;
    ura_prs_field_t [URA_REC_FIELDS-1:0] field;
  } ura_prs_entry_t;

  typedef ura_prs_entry_t [URA_PRS_ENTRIES-1:0] ura_prs_table_t;

  // Configuration from the register file
  typedef struct packed {
    logic                       link_up_req;
    logic                       link_down_req;
    ura_width_e                 width_cap;
    logic [URA_NUM_SPARES-1:0]  spare_mask;
    ura_fec_e                   fec_mode;
    logic [URA_NUM_VC-1:0][3:0] vc_weight;
    logic [15:0]                ack_timeout;
    logic [15:0]                nak_timeout;
    logic [9:0]                 marker_interval;
    logic [4:0]                 credit_interval;
    logic [7:0]                 marker_err_limit;
    logic [23:0]                train_timeout;
  } ura_csr_cfg_t;

  // Link status to the register file
  typedef struct packed {
    ura_link_state_e                                      state;
    ura_width_e                                           tx_width;
    ura_width_e                                           rx_width;
    ura_fec_e                                             fec_mode;
    logic [URA_NUM_PHY_LANES-1:0]                         rx_good_lanes;
    logic [URA_NUM_PHY_LANES-1:0]                         rx_locked_lanes;
    logic                                                 rx_reversed;
    // Physical receive lane of each flit word, for the per-lane counters
    logic [URA_FLIT_WORDS-1:0][URA_PHY_LANE_IDX_BITS-1:0] rx_word_lane;
  } ura_lan_status_t;

  // Event pulses, counted by the register file
  typedef struct packed {
    logic                         trained;
    logic                         recovery;
    logic                         down;
    logic                         train_timeout;
    logic [URA_NUM_PHY_LANES-1:0] marker_err;
  } ura_lan_evt_t;

  typedef struct packed {
    logic [URA_FEC_WAYS-1:0]   corrected;
    logic                      uncorrectable;
    logic                      crc_err;
    logic [URA_FLIT_WORDS-1:0] word_corrected;
  } ura_itg_evt_t;

  typedef struct packed {
    logic flit_sent;
    logic flit_rcvd;
    logic nak_sent;
    logic nak_rcvd;
    logic replay;
    logic ack_timeout;
    logic seq_gap;
    logic dup_drop;
    logic fifo_drop;
  } ura_rty_evt_t;

  typedef struct packed {
    logic bad_slot;
    logic bad_length;
  } ura_prs_evt_t;

  typedef struct packed {
    logic queue_overflow;
    logic credit_overflow;
  } ura_vc_evt_t;

  typedef struct packed {logic rom_overrun;} ura_fmt_evt_t;

  // Conversions between records and images
  function automatic ura_rec_image_t ura_image(logic [URA_REC_BITS-1:0] rec_bits);
    return rec_bits;
  endfunction

  function automatic int unsigned ura_payload_bytes(ura_fec_e fec_mode);
    return (fec_mode == URA_FEC_SSC3) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;
  endfunction

endpackage
