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
    return (side == 0) ? "A" : "B";
  endfunction

  // GF(2^8) on x^8+x^7+x^5+x^3+1, alpha = x
  localparam logic [8:0] GF_POLY = 9'h1A9;

  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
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

  function automatic slot_image_t encode_addr(ura_chan_e chan, ura_addr_rec_t rec);
    slot_image_t slot;
    slot.bits = '0;
    slot.bits[3:0] = (chan == URA_CHAN_AR) ? URA_SLOT_AR : URA_SLOT_AW;
    slot.bits[71:8] = rec.addr;
    slot.bits[108:72] = rec.attr;
    slot.length = 14;
    slot.chan = chan;
    return slot;
  endfunction

  function automatic slot_image_t encode_w(ura_w_rec_t rec);
    slot_image_t slot;
    slot.bits = '0;
    if (rec.strb_n == '0) begin
      slot.bits[3:0] = URA_SLOT_W_FULL;
      slot.bits[135:8] = rec.data;
      slot.bits[136] = rec.last;
      slot.length = 18;
    end else begin
      slot.bits[3:0] = URA_SLOT_W_PART;
      slot.bits[20:4] = {rec.strb_n, rec.last};
      slot.bits[151:24] = rec.data;
      slot.length = 19;
    end
    slot.chan = URA_CHAN_W;
    return slot;
  endfunction

  function automatic slot_image_t encode_r(ura_r_rec_t rec);
    slot_image_t slot;
    slot.bits = '0;
    slot.bits[3:0] = URA_SLOT_R;
    slot.bits[14:4] = {rec.last, rec.resp, rec.id};
    slot.bits[143:16] = rec.data;
    slot.length = 18;
    slot.chan = URA_CHAN_R;
    return slot;
  endfunction

  function automatic slot_image_t encode_b(ura_b_rec_t rec);
    slot_image_t slot;
    slot.bits = '0;
    slot.bits[3:0] = URA_SLOT_B;
    slot.bits[13:4] = {rec.resp, rec.id};
    slot.length = 2;
    slot.chan = URA_CHAN_B;
    return slot;
  endfunction

  function automatic slot_image_t encode_msg(ura_msg_rec_t rec);
    slot_image_t slot;
    slot.bits = '0;
    slot.bits[3:0] = URA_SLOT_MSG;
    slot.bits[71:8] = rec.data;
    slot.length = 9;
    slot.chan = URA_CHAN_MSG;
    return slot;
  endfunction

  // Default slot length by type, zero where the type is not expected
  function automatic int default_slot_length(logic [3:0] slot_type);
    case (slot_type)
      URA_SLOT_AR, URA_SLOT_AW: return 14;
      URA_SLOT_W_FULL: return 18;
      URA_SLOT_W_PART: return 19;
      URA_SLOT_R: return 18;
      URA_SLOT_B: return 2;
      URA_SLOT_MSG: return 9;
      default: return 0;
    endcase
  endfunction

  function automatic int chan_of_slot(logic [3:0] slot_type);
    case (slot_type)
      URA_SLOT_AR: return int'(URA_CHAN_AR);
      URA_SLOT_AW: return int'(URA_CHAN_AW);
      URA_SLOT_W_FULL, URA_SLOT_W_PART: return int'(URA_CHAN_W);
      URA_SLOT_R: return int'(URA_CHAN_R);
      URA_SLOT_B: return int'(URA_CHAN_B);
      URA_SLOT_MSG: return int'(URA_CHAN_MSG);
      default: return int'(URA_CHAN_STRM);
    endcase
  endfunction

  function automatic int chan_depth(int chan);
    case (ura_chan_e'(chan))
      URA_CHAN_AR: return URA_DEPTH_AR;
      URA_CHAN_AW: return URA_DEPTH_AW;
      URA_CHAN_W: return URA_DEPTH_W;
      URA_CHAN_R: return URA_DEPTH_R;
      URA_CHAN_B: return URA_DEPTH_B;
      URA_CHAN_STRM: return URA_DEPTH_STRM;
      default: return URA_DEPTH_MSG;
    endcase
  endfunction

  function automatic string bytes_hex(logic [URA_PAYLOAD_BITS-1:0] bits, int length);
    string text;
    text = "";
    for (int i = 0; i < length; i++) text = {text, $sformatf("%02x", bits[8*i+:8])};
    return text;
  endfunction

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

  // Transaction-level reference model. Direction d carries traffic from side d
  // to side 1-d, so a read from host d is an AR in direction d and its R beats
  // return in direction 1-d.
  class ura_tb_model;
    read_burst_t host_pending[SIDES][$];
    ar_expect_t manager_ar[SIDES][$];
    slot_expect_t wire_slots[SIDES][URA_NUM_CHAN][$];
    longint unsigned reads_done[SIDES];
    longint unsigned beats_checked[SIDES];
    longint unsigned slverr_reads[SIDES];
    longint unsigned ar_checked[SIDES];
    longint unsigned okay_deadline[SIDES];
    bit link_lost[SIDES];

    function new();
      for (int s = 0; s < SIDES; s++) begin
        reads_done[s] = 0;
        beats_checked[s] = 0;
        slverr_reads[s] = 0;
        ar_checked[s] = 0;
        okay_deadline[s] = '1;
        link_lost[s] = 0;
      end
    endfunction

    // Host side: a read was accepted at s_axi of side
    function void host_read(int side, ura_addr_rec_t rec, bit link_down);
      read_burst_t  burst;
      ar_expect_t   expect_ar;
      slot_expect_t expect_slot;
      burst.id = int'(rec.attr.id);
      burst.addr = rec.addr;
      burst.len = rec.attr.len;
      burst.size = rec.attr.size;
      burst.burst = rec.attr.burst;
      burst.beats_done = 0;
      burst.may_fail = link_lost[side];
      burst.must_fail = link_down;
      burst.failing = link_down;
      burst.issue_cycle = cycle;
      host_pending[side].push_back(burst);
      if (!link_down) begin
        expect_ar.rec = rec;
        expect_ar.optional = 0;
        manager_ar[side].push_back(expect_ar);
        expect_slot.slot = encode_addr(URA_CHAN_AR, rec);
        expect_slot.optional = 0;
        wire_slots[side][URA_CHAN_AR].push_back(expect_slot);
      end
    endfunction

    // Host side: one R beat seen at s_axi of side
    function void host_beat(int side, logic [7:0] id, logic [URA_AXI_DATA_BITS-1:0] data,
                            logic [1:0] resp, logic last);
      int index;
      int low, high;
      logic [63:0] addr;
      logic [ 7:0] expect_byte;
      index = -1;
      foreach (host_pending[side][i]) begin
        if (host_pending[side][i].id == int'(id)) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        tb_fail($sformatf("host %s: R beat with id %0d and no read outstanding", side_name(side), id
                ));
        return;
      end
      begin
        read_burst_t burst;
        burst = host_pending[side][index];
        if (resp == RESP_OKAY && burst.may_fail && cycle > okay_deadline[side]) begin
          tb_fail($sformatf(
                  "host %s: id %0d addr %h beat %0d OKAY after the link read DOWN",
                  side_name(
                      side
                  ),
                  id,
                  burst.addr,
                  burst.beats_done
                  ));
        end
        if (resp == RESP_SLVERR && (burst.may_fail || burst.must_fail)) begin
          burst.failing = 1;
        end else if (burst.failing) begin
          tb_fail($sformatf(
                  "host %s: id %0d addr %h beat %0d resp %0d, expected SLVERR after an earlier SLVERR beat or while the link is down",
                  side_name(
                      side
                  ),
                  id,
                  burst.addr,
                  burst.beats_done,
                  resp
                  ));
        end else if (resp != RESP_OKAY) begin
          tb_fail($sformatf(
                  "host %s: id %0d addr %h beat %0d resp %0d, expected OKAY",
                  side_name(
                      side
                  ),
                  id,
                  burst.addr,
                  burst.beats_done,
                  resp
                  ));
        end else begin
          addr = beat_address(burst.addr, burst.len, burst.size, burst.burst, burst.beats_done);
          beat_lanes(addr, burst.size, low, high);
          for (int b = low; b <= high; b++) begin
            expect_byte = memory_byte(1 - side, {addr[63:4], 4'h0} + 64'(b));
            if (data[8*b+:8] != expect_byte) begin
              tb_fail($sformatf(
                      "host %s: id %0d addr %h beat %0d byte lane %0d expected %02x seen %02x",
                      side_name(
                          side
                      ),
                      id,
                      burst.addr,
                      burst.beats_done,
                      b,
                      expect_byte,
                      data[8*b+:8]
                      ));
            end
          end
        end
        if (last != (burst.beats_done == int'(burst.len))) begin
          tb_fail($sformatf(
                  "host %s: id %0d addr %h beat %0d of %0d has RLAST %0d",
                  side_name(
                      side
                  ),
                  id,
                  burst.addr,
                  burst.beats_done,
                  int'(burst.len) + 1,
                  last
                  ));
        end
        beats_checked[side]++;
        burst.beats_done++;
        if (last) begin
          if (burst.failing) slverr_reads[side]++;
          reads_done[side]++;
          host_pending[side].delete(index);
        end else begin
          host_pending[side][index] = burst;
        end
      end
    endfunction

    function int host_outstanding(int side);
      return host_pending[side].size();
    endfunction

    // Reads outstanding when a link goes down may complete with SLVERR
    // Reads outstanding when a link goes down, and reads issued until it is
    // brought up again, may complete with SLVERR
    function void host_link_lost(int side);
      foreach (host_pending[side][i]) host_pending[side][i].may_fail = 1;
      link_lost[side] = 1;
    endfunction

    function void host_link_back(int side);
      link_lost[side] = 0;
    endfunction

    // Manager side: an AR seen at m_axi of side came from the far host
    function void manager_ar_seen(int side, ura_addr_rec_t rec);
      int dir;
      dir = 1 - side;
      forever begin
        if (manager_ar[dir].size() == 0) begin
          tb_fail($sformatf(
                  "memory %s: AR id %0d addr %h with no read outstanding at host %s",
                  side_name(
                      side
                  ),
                  rec.attr.id,
                  rec.addr,
                  side_name(
                      dir
                  )
                  ));
          return;
        end
        if (manager_ar[dir][0].rec == rec || !manager_ar[dir][0].optional) break;
        void'(manager_ar[dir].pop_front());
      end
      begin
        ar_expect_t expected;
        expected = manager_ar[dir].pop_front();
        if (expected.rec != rec) begin
          tb_fail($sformatf(
                  "memory %s: AR %0d expected id %0d addr %h len %0d size %0d burst %0d attr %h, seen id %0d addr %h len %0d size %0d burst %0d attr %h",
                  side_name(
                      side
                  ),
                  ar_checked[side],
                  expected.rec.attr.id,
                  expected.rec.addr,
                  expected.rec.attr.len,
                  expected.rec.attr.size,
                  expected.rec.attr.burst,
                  expected.rec.attr,
                  rec.attr.id,
                  rec.addr,
                  rec.attr.len,
                  rec.attr.size,
                  rec.attr.burst,
                  rec.attr
                  ));
        end
      end
      ar_checked[side]++;
    endfunction

    // Manager side: memory of side returned an R beat into m_axi
    function void manager_beat(int side, ura_r_rec_t rec);
      slot_expect_t expect_slot;
      expect_slot.slot = encode_r(rec);
      expect_slot.optional = 0;
      wire_slots[side][URA_CHAN_R].push_back(expect_slot);
    endfunction

    // Everything in flight is forgotten when a side restarts
    function void flush_side(int side);
      host_pending[side].delete();
    endfunction

    // In-flight expectations may or may not be met once a side resets
    function void make_optional();
      for (int d = 0; d < SIDES; d++) begin
        foreach (manager_ar[d][i]) manager_ar[d][i].optional = 1;
        for (int c = 0; c < URA_NUM_CHAN; c++) begin
          foreach (wire_slots[d][c][i]) wire_slots[d][c][i].optional = 1;
        end
      end
    endfunction

    function void flush_manager();
      for (int d = 0; d < SIDES; d++) manager_ar[d].delete();
    endfunction

    function void flush_wire();
      for (int d = 0; d < SIDES; d++) begin
        for (int c = 0; c < URA_NUM_CHAN; c++) wire_slots[d][c].delete();
      end
    endfunction
  endclass

  // Flit checker of one direction, fed by the PHY monitor with whole flits
  class ura_tb_flit_checker;
    int dir;
    ura_tb_model model;
    ura_fec_e fec_mode;
    int credit_interval;
    longint unsigned flits;
    longint unsigned current_beat;
    longint unsigned data_flits;
    longint unsigned slots;
    int next_seq;
    int expect_e;
    logic [URA_ACK_BITS-1:0] ack_last;
    int plain_data_run;
    int plain_data_worst;
    int wire_data_run;
    int wire_data_worst;
    longint unsigned naks;
    longint unsigned replayed;
    longint unsigned replay_starts;
    int last_replay_seq;
    int replay_start_seq[$];
    int replay_start_prev[$];
    int first_data_seq;
    int nak_expected[$];
    int nak_window[$];
    longint unsigned seq_sends[256];
    ura_flit_t sent_flit[256];

    // Slot that continues into the next flit
    bit partial_open;
    logic [URA_PAYLOAD_BITS-1:0] partial_bits;
    int partial_have;
    int partial_length;
    int partial_start;

    // Credit accounting: slots sent this way and freed counts coming back
    longint unsigned sent[URA_NUM_CHAN];
    longint unsigned freed[URA_NUM_CHAN];
    logic [7:0] freed_last[URA_NUM_CHAN];
    ura_tb_flit_checker peer;

    // Latency probe: first DATA flit holding an AR slot
    bit probe_armed;
    bit probe_hit;
    longint unsigned probe_beat;
    longint unsigned probe_cycle;
    bit probe_found;

    function new(int dir, ura_tb_model model);
      this.dir = dir;
      this.model = model;
      fec_mode = URA_FEC_SSC3;
      credit_interval = DEFAULT_CREDIT_INTERVAL;
      probe_armed = 0;
      restart();
    endfunction

    function void restart();
      flits = 0;
      naks = 0;
      replayed = 0;
      data_flits = 0;
      slots = 0;
      next_seq = 0;
      expect_e = 0;
      ack_last = '0;
      plain_data_run = 0;
      plain_data_worst = 0;
      wire_data_run = 0;
      wire_data_worst = 0;
      replay_starts = 0;
      last_replay_seq = -1;
      replay_start_seq.delete();
      replay_start_prev.delete();
      first_data_seq = -1;
      nak_expected.delete();
      nak_window.delete();
      for (int i = 0; i < 256; i++) seq_sends[i] = 0;
      partial_open = 0;
      partial_have = 0;
      partial_length = 0;
      partial_bits = '0;
      probe_hit = 0;
      for (int c = 0; c < URA_NUM_CHAN; c++) begin
        sent[c] = 0;
        freed[c] = 0;
        freed_last[c] = 0;
      end
    endfunction

    function string where();
      return $sformatf(
          "direction %s->%s flit %0d (beat %0d)",
          side_name(
              dir
          ),
          side_name(
              1 - dir
          ),
          flits,
          current_beat
      );
    endfunction

    function int payload_bytes();
      return (fec_mode == URA_FEC_SSC3) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;
    endfunction

    function void check_flit(ura_flit_t flit, longint unsigned beat, longint unsigned first_cycle);
      ura_flit_hdr_t header;
      int payload_length;
      int crc_offset;
      logic [31:0] crc_expect, crc_seen;
      ura_flit_t coded;
      int behind;
      header = flit[15:0];
      current_beat = beat;
      if (flit_trace) begin
        $display("flit %s->%s cycle %0d beat %0d type %0d seq %0d ack %0d credit %h", side_name(dir
                 ), side_name(1 - dir), first_cycle, beat, header.flit_type, header.seq,
                 header.ack, flit[8*URA_HDR_BYTES+:8*URA_CREDIT_BYTES]);
      end
      payload_length = payload_bytes();
      crc_offset = URA_HDR_BYTES + payload_length;

      // CRC
      crc_expect = ura_tb_crc32(flit, crc_offset);
      crc_seen = flit[8*crc_offset+:32];
      if (crc_seen != crc_expect) begin
        tb_fail($sformatf(
                "%s: CRC bytes %0d..%0d expected %08x seen %08x",
                where(),
                crc_offset,
                crc_offset + 3,
                crc_expect,
                crc_seen
                ));
      end

      // FEC check bytes
      if (fec_mode == URA_FEC_SSC3) begin
        coded = fec_encode(flit);
        for (int i = URA_FLIT_BYTES - URA_FEC_BYTES; i < URA_FLIT_BYTES; i++) begin
          if (coded[8*i+:8] != flit[8*i+:8]) begin
            tb_fail(
                $sformatf(
                "%s: FEC byte %0d expected %02x seen %02x", where(), i, coded[8*i+:8], flit[8*i+:8]
                ));
          end
        end
      end

      // Header and payload by type
      case (header.flit_type)
        URA_FLIT_NULL, URA_FLIT_NAK: begin
          if (header.flit_type == URA_FLIT_NAK) begin
            naks++;
            nak_expected.push_back(int'(header.seq));
            nak_window.push_back((peer.next_seq - int'(header.seq) + 256) % 256);
          end
          check_e(header.seq, beat);
          check_ack(header.ack, beat);
          if (header.ack != header.seq[URA_ACK_BITS-1:0]) begin
            tb_fail($sformatf(
                    "%s: ACK field expected %0d (E mod 64) seen %0d",
                    where(),
                    header.seq[URA_ACK_BITS-1:0],
                    header.ack
                    ));
          end
          check_credit(flit, beat);
          for (int p = URA_CREDIT_BYTES; p < payload_length; p++) begin
            if (flit[8*(p+URA_HDR_BYTES)+:8] != 8'h00) begin
              tb_fail($sformatf(
                      "%s: type %0d payload byte %0d expected 00 seen %02x",
                      where(),
                      header.flit_type,
                      p,
                      flit[8*(p+URA_HDR_BYTES)+:8]
                      ));
            end
          end
          credit_run_end();
        end
        default: begin
          check_ack(header.ack, beat);
          behind = (next_seq - int'(header.seq) + 256) % 256;
          seq_sends[header.seq]++;
          if (first_data_seq < 0) first_data_seq = int'(header.seq);
          if (header.flit_type == URA_FLIT_DATA_CREDIT) credit_run_end();
          else credit_run_step(int'(header.seq) == next_seq);
          if (int'(header.seq) != next_seq) begin
            check_replay(flit, header, behind);
          end else begin
            last_replay_seq = -1;
            sent_flit[next_seq] = flit;
            next_seq = (next_seq + 1) % 256;
            data_flits++;
            if (header.flit_type == URA_FLIT_DATA_CREDIT) begin
              check_credit(flit, beat);
              check_slots(flit, URA_CREDIT_BYTES, beat);
            end else begin
              check_slots(flit, 0, beat);
            end
            if (probe_armed && !probe_hit && probe_found) begin
              probe_hit   = 1;
              probe_beat  = beat;
              probe_cycle = first_cycle;
            end
          end
        end
      endcase
      flits++;
    endfunction

    // The bound holds for the DATA flits the formatter makes. A replay
    // resends stored DATA flits, so the run on the wire, replays included, is
    // only reported.
    function void credit_run_step(bit new_flit);
      wire_data_run++;
      if (wire_data_run > wire_data_worst) wire_data_worst = wire_data_run;
      if (!new_flit) return;
      plain_data_run++;
      if (plain_data_run > plain_data_worst) plain_data_worst = plain_data_run;
      if (plain_data_run > credit_interval + 3) begin
        tb_fail($sformatf(
                "%s: %0d new DATA flits in a row without a credit block, CREDIT_INTERVAL %0d allows %0d",
                where(),
                plain_data_run,
                credit_interval,
                credit_interval + 3
                ));
      end
    endfunction

    function void credit_run_end();
      plain_data_run = 0;
      wire_data_run  = 0;
    endfunction

    // A replayed DATA flit repeats its first payload; only a credit block may change
    function void check_replay(ura_flit_t flit, ura_flit_hdr_t header, int behind);
      ura_flit_t first;
      ura_flit_hdr_t first_header;
      int from;
      if (behind == 0 || behind > int'(URA_MAX_UNACKED)) begin
        tb_fail($sformatf(
                "%s: DATA sequence number %0d, expected %0d or a replay of the last %0d",
                where(),
                header.seq,
                next_seq,
                URA_MAX_UNACKED
                ));
        return;
      end
      replayed++;
      if (last_replay_seq < 0 || int'(header.seq) != (last_replay_seq + 1) % 256) begin
        replay_starts++;
        replay_start_seq.push_back(int'(header.seq));
        replay_start_prev.push_back(last_replay_seq);
      end
      last_replay_seq = int'(header.seq);
      first = sent_flit[header.seq];
      first_header = first[15:0];
      if (first_header.flit_type != header.flit_type) begin
        tb_fail($sformatf(
                "%s: replay of %0d has type %0d, first sent as %0d",
                where(),
                header.seq,
                header.flit_type,
                first_header.flit_type
                ));
      end
      from = (header.flit_type == URA_FLIT_DATA_CREDIT) ? URA_CREDIT_BYTES : 0;
      for (int p = from; p < payload_bytes(); p++) begin
        if (flit[8*(URA_HDR_BYTES+p)+:8] != first[8*(URA_HDR_BYTES+p)+:8]) begin
          tb_fail($sformatf(
                  "%s: replay of %0d payload byte %0d expected %02x seen %02x",
                  where(),
                  header.seq,
                  p,
                  first[8*(URA_HDR_BYTES+p)+:8],
                  flit[8*(URA_HDR_BYTES+p)+:8]
                  ));
        end
      end
      if (from != 0) check_credit(flit, current_beat);
    endfunction

    // E in NULL and NAK lies in the window of the last 63 DATA flits the peer sent
    function void check_e(logic [7:0] value, longint unsigned beat);
      int behind;
      behind = (peer.next_seq - int'(value) + 256) % 256;
      if (behind > int'(URA_MAX_UNACKED)) begin
        tb_fail($sformatf(
                "%s: E %0d outside the window below the %0d DATA flits the peer has sent",
                where(),
                value,
                peer.next_seq
                ));
      end
    endfunction

    // E never moves back. The ACK field gives E exactly because E lies within
    // 63 of the peer's next sequence number.
    function void check_ack(logic [URA_ACK_BITS-1:0] ack, longint unsigned beat);
      int full_e, step;
      full_e = (peer.next_seq - ((peer.next_seq - int'(ack) + 64) % 64) + 256) % 256;
      step   = (full_e - expect_e + 256) % 256;
      if (step >= 128) begin
        tb_fail($sformatf(
                "%s: ACK field %0d gives E %0d, behind the earlier E %0d",
                where(),
                ack,
                full_e,
                expect_e
                ));
      end
      expect_e = full_e;
      ack_last = ack;
    endfunction

    // Freed counts grow and never pass the slots the peer sent on the channel
    function void check_credit(ura_flit_t flit, longint unsigned beat);
      logic [7:0] value;
      int step;
      for (int c = 0; c < URA_NUM_CHAN; c++) begin
        value = flit[8*(URA_HDR_BYTES+c)+:8];
        step  = (int'(value) - int'(freed_last[c]) + 256) % 256;
        if (step >= 128) begin
          tb_fail($sformatf(
                  "%s: credit byte %0d expected at least %02x seen %02x",
                  where(),
                  c,
                  freed_last[c],
                  value
                  ));
        end
        freed[c] += longint'(step);
        freed_last[c] = value;
        if (freed[c] > peer.sent[c]) begin
          tb_fail($sformatf(
                  "%s: channel %0d freed count %0d passes the %0d records sent",
                  where(),
                  c,
                  freed[c],
                  peer.sent[c]
                  ));
        end
      end
    endfunction

    function void check_slots(ura_flit_t flit, int start, longint unsigned beat);
      int p, payload_length, take, slot_length;
      logic [3:0] slot_type;
      payload_length = payload_bytes();
      p = start;
      probe_found = 0;
      while (p < payload_length) begin
        if (partial_open) begin
          take = partial_length - partial_have;
          if (take > payload_length - p) take = payload_length - p;
          for (int i = 0; i < take; i++) begin
            partial_bits[8*(partial_have+i)+:8] = flit[8*(URA_HDR_BYTES+p+i)+:8];
          end
          partial_have += take;
          p += take;
          if (partial_have == partial_length) begin
            partial_open = 0;
            slot_done(partial_bits, partial_length, beat, partial_start);
          end
        end else begin
          slot_type = flit[8*(URA_HDR_BYTES+p)+:4];
          if (slot_type == URA_SLOT_NOP) begin
            for (int i = p; i < payload_length; i++) begin
              if (flit[8*(URA_HDR_BYTES+i)+:8] != 8'h00) begin
                tb_fail($sformatf(
                        "%s: padding byte at payload %0d expected 00 seen %02x",
                        where(),
                        i,
                        flit[8*(URA_HDR_BYTES+i)+:8]
                        ));
              end
            end
            p = payload_length;
          end else begin
            slot_length = default_slot_length(slot_type);
            if (slot_length == 0) begin
              tb_fail($sformatf(
                      "%s: slot type %0d at payload byte %0d is not expected", where(), slot_type, p
                      ));
              return;
            end
            partial_open   = 1;
            partial_have   = 0;
            partial_length = slot_length;
            partial_start  = p;
            partial_bits   = '0;
          end
        end
      end
    endfunction

    function void slot_done(logic [URA_PAYLOAD_BITS-1:0] bits, int length, longint unsigned beat,
                            int offset);
      int chan;
      slot_expect_t expected;
      chan = chan_of_slot(bits[3:0]);
      slots++;
      sent[chan]++;
      if (sent[chan] - peer.freed[chan] > longint'(chan_depth(chan))) begin
        tb_fail($sformatf(
                "%s: channel %0d slot %0d sent with %0d freed and depth %0d",
                where(),
                chan,
                sent[chan],
                peer.freed[chan],
                chan_depth(
                    chan
                )
                ));
      end
      if (chan == int'(URA_CHAN_AR)) probe_found = 1;
      forever begin
        if (model.wire_slots[dir][chan].size() == 0) begin
          tb_fail($sformatf(
                  "%s: slot %s starting at payload byte %0d on channel %0d was never sent",
                  where(),
                  bytes_hex(
                      bits, length
                  ),
                  offset,
                  chan
                  ));
          return;
        end
        expected = model.wire_slots[dir][chan][0];
        if (!expected.optional || (expected.slot.bits == bits && expected.slot.length == length))
          break;
        void'(model.wire_slots[dir][chan].pop_front());
      end
      void'(model.wire_slots[dir][chan].pop_front());
      if (expected.slot.length != length) begin
        tb_fail($sformatf(
                "%s: slot at payload byte %0d length expected %0d seen %0d",
                where(),
                offset,
                expected.slot.length,
                length
                ));
      end
      for (int i = 0; i < length; i++) begin
        if (expected.slot.bits[8*i+:8] != bits[8*i+:8]) begin
          tb_fail($sformatf(
                  "%s: channel %0d slot at payload byte %0d, slot byte %0d expected %02x seen %02x (expected %s seen %s)",
                  where(),
                  chan,
                  offset,
                  i,
                  expected.slot.bits[8*i+:8],
                  bits[8*i+:8],
                  bytes_hex(
                      expected.slot.bits, length
                  ),
                  bytes_hex(
                      bits, length
                  )
                  ));
        end
      end
    endfunction
  endclass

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
