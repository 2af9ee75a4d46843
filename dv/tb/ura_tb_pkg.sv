// Testbench package: field arithmetic, slot encoding, reference model and flit checker
`timescale 1ps / 1ps
package ura_tb_pkg;
  import ura_pkg::*;

  import "DPI-C" function int unsigned ura_tb_crc32(
    input bit [URA_FLIT_BITS-1:0] flit,
    input int length
  );

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_LINK_CTRL = 12'h004;
  localparam logic [11:0] REG_LINK_STATUS = 12'h008;
  localparam logic [11:0] REG_LANE_GOOD = 12'h00C;
  localparam logic [11:0] REG_LANE_LOCKED = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_VC_WEIGHT = 12'h01C;
  localparam logic [11:0] REG_ACK_TIMEOUT = 12'h020;
  localparam logic [11:0] REG_NAK_TIMEOUT = 12'h024;
  localparam logic [11:0] REG_MARKER_INTERVAL = 12'h028;
  localparam logic [11:0] REG_CREDIT_INTERVAL = 12'h02C;
  localparam logic [11:0] REG_MARKER_ERR_LIMIT = 12'h030;
  localparam logic [11:0] REG_TRAIN_TIMEOUT = 12'h034;
  localparam logic [11:0] REG_COUNTERS = 12'h040;
  localparam int unsigned COUNTERS = 16;
  localparam logic [11:0] REG_PRS_CTRL = 12'h800;
  localparam logic [11:0] REG_PRS_STRIDE = 12'h040;

  localparam int unsigned ID_VALUE = 32'h5552_4132;
  localparam int unsigned DEFAULT_MARKER_INTERVAL = 256;
  localparam int unsigned DEFAULT_CREDIT_INTERVAL = 16;
  localparam logic [7:0] MARKER_TAG = 8'h4D;

  // Flit type masks for aimed channel errors
  localparam bit [3:0] AIM_NULL = 4'b0001;
  localparam bit [3:0] AIM_DATA = 4'b0110;
  localparam bit [3:0] AIM_NAK = 4'b1000;

  localparam int unsigned SIDES = 2;
  localparam int unsigned AXI_BUS_BYTES = URA_AXI_DATA_BITS / 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  // Test state shared by every testbench component
  string test_name = "none";
  int unsigned test_seed = 0;
  bit test_failed = 0;
  longint unsigned cycle = 0;
  bit flit_trace = 0;

  function automatic void tb_fail(string reason);
    if (!test_failed) begin
      test_failed = 1;
      $display("TEST %s SEED %0d FAILED: %s", test_name, test_seed, reason);
      $fatal(1);
    end
  endfunction

  // Counters at REG_COUNTERS, in register order
  function automatic string counter_name(int index);
    /* verilator no_inline_task */
    case (index)
      0: return "FLITS_SENT";
      1: return "FLITS_RCVD";
      2: return "CRC_ERR";
      3: return "FEC_UNCORR";
      4: return "FEC_CORR_WAY0";
      5: return "FEC_CORR_WAY1";
      6: return "FEC_CORR_WAY2";
      7: return "NAK_SENT";
      8: return "NAK_RCVD";
      9: return "REPLAYS";
      10: return "ACK_TIMEOUTS";
      11: return "SEQ_GAPS";
      12: return "DUP_DROPS";
      13: return "FIFO_DROPS";
      14: return "PROTOCOL_ERRORS";
      default: return "RECOVERIES";
    endcase
  endfunction

  // Counters that must stay at zero on a clean channel
  function automatic bit counter_clean(int index);
    return index inside {2, 3, 4, 5, 6, 14, 15};
  endfunction

  // Counters that count link errors, allowed when a test injects them
  function automatic bit counter_link_error(int index);
    return index inside {2, 3, 4, 5, 6};
  endfunction

  localparam int CNT_CRC_ERR = 2;
  localparam int CNT_FEC_UNCORR = 3;
  localparam int CNT_FEC_CORR_WAY0 = 4;
  localparam int CNT_NAK_SENT = 7;
  localparam int CNT_NAK_RCVD = 8;
  localparam int CNT_REPLAYS = 9;
  localparam int CNT_ACK_TIMEOUTS = 10;
  localparam int CNT_FIFO_DROPS = 13;

  function automatic string side_name(int side);
    /* verilator no_inline_task */
    return (side == 0) ? "A" : "B";
  endfunction

  // GF(2^8) on x^8+x^7+x^5+x^3+1, alpha = x
  localparam logic [8:0] GF_POLY = 9'h1A9;

  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    /* verilator no_inline_task */
    logic [8:0] acc_a;
    logic [7:0] product;
    acc_a   = {1'b0, a};
    product = 8'h00;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= acc_a[7:0];
      acc_a = acc_a << 1;
      if (acc_a[8]) acc_a ^= GF_POLY;
    end
    return product;
  endfunction

  // Powers of alpha, filled once by build_model
  logic [7:0] gf_exp[255];

  function automatic void build_gf_tables();
    logic [7:0] value;
    value = 8'h01;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = value;
      value = gf_mul(value, 8'h02);
    end
  endfunction

  function automatic logic [7:0] gf_pow(int exponent);
    int e;
    e = exponent % 255;
    if (e < 0) e += 255;
    return gf_exp[e];
  endfunction

  function automatic logic [7:0] gf_inv(logic [7:0] a);
    for (int i = 0; i < 255; i++) begin
      if (gf_mul(a, gf_exp[i]) == 8'h01) return gf_exp[i];
    end
    return 8'h00;
  endfunction

  function automatic logic [7:0] flit_byte(ura_flit_t flit, int i);
    return flit[8*i+:8];
  endfunction

  // Check symbols of one way sit at positions p and p+1, so with A and B the
  // sums over the data symbols, c(p+1) = (A + B alpha^-p) / (1 + alpha) and c(p) = A + c(p+1).
  function automatic ura_flit_t fec_encode(ura_flit_t flit);
    ura_flit_t coded;
    logic [7:0] sum0, sum1, upper, lower;
    int first_check;
    coded = flit;
    for (int way = 0; way < URA_FEC_WAYS; way++) begin
      sum0 = 8'h00;
      sum1 = 8'h00;
      first_check = -1;
      for (int i = way; i < URA_FLIT_BYTES; i += URA_FEC_WAYS) begin
        if (i >= URA_FLIT_BYTES - URA_FEC_BYTES) begin
          if (first_check < 0) first_check = i / URA_FEC_WAYS;
        end else begin
          sum0 ^= flit_byte(flit, i);
          sum1 ^= gf_mul(flit_byte(flit, i), gf_pow(i / URA_FEC_WAYS));
        end
      end
      upper = gf_mul(sum0 ^ gf_mul(sum1, gf_pow(255 - first_check)), gf_inv(8'h03));
      lower = sum0 ^ upper;
      coded[8*(URA_FEC_WAYS*first_check+way)+:8] = lower;
      coded[8*(URA_FEC_WAYS*(first_check+1)+way)+:8] = upper;
    end
    return coded;
  endfunction

  function automatic bit fec_syndromes_zero(ura_flit_t flit);
    logic [7:0] sum0, sum1;
    for (int way = 0; way < URA_FEC_WAYS; way++) begin
      sum0 = 8'h00;
      sum1 = 8'h00;
      for (int i = way; i < URA_FLIT_BYTES; i += URA_FEC_WAYS) begin
        sum0 ^= flit_byte(flit, i);
        sum1 ^= gf_mul(flit_byte(flit, i), gf_pow(i / URA_FEC_WAYS));
      end
      if (sum0 != 0 || sum1 != 0) return 0;
    end
    return 1;
  endfunction

  // AXI beat addressing
  function automatic logic [63:0] beat_address(logic [63:0] addr, logic [7:0] len, logic [2:0] size,
                                               logic [1:0] burst, int beat);
    logic [63:0] bytes, aligned, total;
    bytes   = 64'd1 << size;
    aligned = addr & ~(bytes - 1);
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: begin
        total = bytes * (64'(len) + 1);
        return (addr & ~(total - 1)) | ((aligned + 64'(beat) * bytes) & (total - 1));
      end
      default: return (beat == 0) ? addr : aligned + 64'(beat) * bytes;
    endcase
  endfunction

  // Byte lanes a beat drives: [low, high]
  function automatic void beat_lanes(logic [63:0] beat_addr, logic [2:0] size, output int low,
                                     output int high);
    int bytes;
    bytes = 1 << size;
    low   = int'(beat_addr[3:0]);
    high  = int'(beat_addr[3:0]) - (int'(beat_addr[3:0]) % bytes) + bytes - 1;
  endfunction

  // Lane word check byte: CRC-8 on x^8+x^2+x+1 over bits 31:8, most significant first
  function automatic logic [7:0] lane_crc8(logic [31:0] word);
    /* verilator no_inline_task */
    logic [7:0] crc;
    logic feedback;
    crc = 8'h00;
    for (int i = 31; i >= 8; i--) begin
      feedback = crc[7] ^ word[i];
      crc = crc << 1;
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  // Word kinds of the lane protocol that read data may imitate
  typedef enum int {
    LOOK_MARKER,
    LOOK_TRAINING,
    LOOK_DESKEW,
    LOOK_CONFIG
  } lookalike_e;

  localparam int LOOKALIKE_KINDS = 4;
  localparam logic [7:0] TRAINING_TAG = 8'hB5;
  localparam logic [7:0] DESKEW_TAG = 8'h96;
  localparam logic [7:0] CONFIG_TAG = 8'hC3;

  // Training, deskew or CONFIG words with good check bytes on 16 lanes or more:
  // the transmitter has left ACTIVE. Flit data can imitate such words on a few
  // lanes, never on 16 at once, since unused spares carry zero.
  function automatic bit protocol_beat(logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
    int count;
    count = 0;
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      if (words[l][31:24] inside {TRAINING_TAG, DESKEW_TAG, CONFIG_TAG} &&
          words[l][7:0] == lane_crc8(words[l]))
        count++;
    end
    return count >= URA_NUM_LANES;
  endfunction

  // Flit words of one beat through a transmitter lane map: word beat*width+k
  // travels on physical lane lane_of[k]
  function automatic ura_flit_t map_beat(ura_flit_t flit,
                                         logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words,
                                         int beat, int width, int lane_of[URA_NUM_LANES]);
    for (int k = 0; k < width; k++) begin
      flit[URA_LANE_BITS*(beat*width+k)+:URA_LANE_BITS] = words[lane_of[k]];
    end
    return flit;
  endfunction

  function automatic bit map_uses_lane(int lane, int width, int lane_of[URA_NUM_LANES]);
    for (int k = 0; k < width; k++) begin
      if (lane_of[k] == lane) return 1;
    end
    return 0;
  endfunction

  // Cycle of the first valid at a port after the probe is armed
  class ura_tb_probe;
    bit armed;
    longint unsigned at;

    function new();
      armed = 0;
      at = 0;
    endfunction

    function void arm();
      at = 0;
      armed = 1;
    endfunction

    function void disarm();
      armed = 0;
    endfunction

    function void mark(bit seen, longint unsigned when);
      if (seen && armed && at == 0) at = when;
    endfunction
  endclass

  localparam logic [7:0] NOTICE_TAG = 8'h2B;

  // With FEC on and stream traffic alone every flit carries one chunk: the
  // first holds the timestamp and packet bytes 0 to 41 from flit byte 12, each
  // later one 51 bytes from flit byte 3. Packet bytes are chosen so that flit
  // words 1 to 12, the words wholly in the payload at 16 lanes, become
  // link-down notice words naming their own lane, or a training word on
  // training_lane, with a beat count one up in every flit.
  localparam int FORGE_FIRST_BYTES = 42;
  localparam int FORGE_CHUNK_BYTES = 51;
  localparam int FORGE_FIRST_WORD = 1;
  localparam int FORGE_LAST_WORD = 12;

  function automatic logic [31:0] forged_word(int lane, int count, bit training);
    /* verilator no_inline_task */
    logic [31:0] word;
    word = {training ? TRAINING_TAG : NOTICE_TAG, 5'(lane), 3'b000, 8'(count), 8'h00};
    word[7:0] = lane_crc8(word);
    return word;
  endfunction

  function automatic logic [7:0] forged_stream_byte(int index, int training_lane);
    /* verilator no_inline_task */
    int chunk, position;
    logic [31:0] word;
    if (index < FORGE_FIRST_BYTES) begin
      chunk = 0;
      position = 12 + index;
    end else begin
      chunk = 1 + (index - FORGE_FIRST_BYTES) / FORGE_CHUNK_BYTES;
      position = 3 + (index - FORGE_FIRST_BYTES) % FORGE_CHUNK_BYTES;
    end
    if (position / 4 < FORGE_FIRST_WORD || position / 4 > FORGE_LAST_WORD) return 8'h00;
    word = forged_word(position / 4, chunk, position / 4 == training_lane);
    return word[8*(position%4)+:8];
  endfunction

  // Lanes 1 to 12 of a beat all carry forged notice or training words
  function automatic bit forged_beat(logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] words);
    for (int l = FORGE_FIRST_WORD; l <= FORGE_LAST_WORD; l++) begin
      if (!(words[l][31:24] inside {NOTICE_TAG, TRAINING_TAG}) || int'(words[l][23:19]) != l ||
          words[l][7:0] != lane_crc8(words[l]))
        return 0;
    end
    return 1;
  endfunction

  // Reads in this address range return lane protocol words
  localparam logic [31:0] LOOKALIKE_PAGE = 32'hD2D0_4D00;
  bit lookalike_data = 0;

  // Word i of a beat imitates lane lane0 + i, so an aligned beat covers four lanes in a row
  function automatic logic [31:0] lookalike_word(int side, logic [63:0] addr);
    logic [63:0] mixed;
    logic [31:0] word;
    int kind, lane;
    mixed = ({addr[63:4], 4'h0} ^ (side == 0 ? 64'h0 : 64'h3C3C_0000_0000_C3C3)) * 64'h9E37_79B9_7F4A_7C15;
    case (int'(mixed[63:61]))
      4: kind = int'(LOOK_TRAINING);
      5: kind = int'(LOOK_DESKEW);
      6: kind = int'(LOOK_CONFIG);
      default: kind = int'(LOOK_MARKER);
    endcase
    lane = (int'(mixed[60:56]) + int'(addr[3:2])) % URA_NUM_PHY_LANES;
    case (lookalike_e'(kind))
      LOOK_MARKER: word = {MARKER_TAG, 5'(lane), 3'b000, mixed[47:40], mixed[39:32]};
      LOOK_TRAINING: word = {TRAINING_TAG, 5'(lane), mixed[50], 2'b00, mixed[47:40], 8'h00};
      LOOK_DESKEW: word = {DESKEW_TAG, 5'(lane), mixed[50], 2'b00, mixed[47:40], 8'h00};
      default: word = {CONFIG_TAG, mixed[47:32] ^ 16'(addr[3:2]), 8'h00};
    endcase
    if (kind != int'(LOOK_MARKER)) word[7:0] = lane_crc8(word);
    return word;
  endfunction

  // Memory contents: a fixed function of side and byte address
  function automatic logic [7:0] memory_byte(int side, logic [63:0] addr);
    logic [63:0] mixed;
    logic [31:0] word;
    if (lookalike_data && addr[63:32] == LOOKALIKE_PAGE) begin
      word = lookalike_word(side, addr);
      return word[8*addr[1:0]+:8];
    end
    mixed = (addr ^ (side == 0 ? 64'h0 : 64'h5A5A_0000_A5A5_0000)) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ mixed[36:29];
  endfunction

  function automatic logic [URA_AXI_DATA_BITS-1:0] memory_word(int side, logic [63:0] addr);
    logic [URA_AXI_DATA_BITS-1:0] word;
    for (int b = 0; b < AXI_BUS_BYTES; b++) begin
      word[8*b+:8] = memory_byte(side, {addr[63:4], 4'h0} + 64'(b));
    end
    return word;
  endfunction

  // Slot images from the default layouts
  typedef struct {
    logic [URA_PAYLOAD_BITS-1:0] bits;
    int length;
    ura_chan_e chan;
  } slot_image_t;

  `include "ura_tb_layout.svh"
  // Read burst as the model tracks it at the host
  typedef struct {
    int id;
    logic [63:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    int beats_done;
    bit may_fail;
    bit must_fail;
    bit failing;
    longint unsigned issue_cycle;
  } read_burst_t;

  typedef struct {
    ura_addr_rec_t rec;
    bit optional;
  } ar_expect_t;

  typedef struct {
    slot_image_t slot;
    bit optional;
  } slot_expect_t;

  `include "ura_tb_model.svh"
  `include "ura_tb_flit_checker.svh"

  ura_tb_model model;
  ura_tb_flit_checker flit_check[SIDES];

  // The CRC and FEC references are checked against the specification examples before use
  function automatic void self_check();
    ura_flit_t flit;
    if (ura_tb_crc32('0, 54) != 32'h35A3_6DFD)
      tb_fail("zlib crc32 of 54 zero bytes is not 35A36DFD");
    if (lane_crc8(32'hB500_0000) != 8'h2A) tb_fail("lane CRC-8 of training word B50000 is not 2A");
    for (int trial = 0; trial < 16; trial++) begin
      for (int w = 0; w < URA_FLIT_BITS / 32; w++) flit[32*w+:32] = $urandom;
      if (!fec_syndromes_zero(fec_encode(flit))) tb_fail("FEC reference leaves a syndrome");
    end
  endfunction

  function automatic void build_model();
    build_gf_tables();
    self_check();
    model = new();
    for (int d = 0; d < SIDES; d++) flit_check[d] = new(d, model);
    flit_check[0].peer = flit_check[1];
    flit_check[1].peer = flit_check[0];
  endfunction

endpackage
