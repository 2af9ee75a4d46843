// Slot layouts of the default format set, included in ura_tb_pkg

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

// Length of a slot as far as its first byte tells: a whole stream chunk is one
// payload, and the last and full-control chunks need three bytes for their count
function automatic int slot_length_start(logic [3:0] slot_type, int payload);
  case (slot_type)
    URA_SLOT_STRM_FIRST, URA_SLOT_STRM_MID: return payload;
    URA_SLOT_STRM_LAST, URA_SLOT_STRM_JOIN: return 3;
    default: return default_slot_length(slot_type);
  endcase
endfunction

// Length once the first three bytes are known; the count sits at slot bits 19:14
function automatic int slot_length_full(logic [URA_PAYLOAD_BITS-1:0] bits, int payload);
  case (bits[3:0])
    URA_SLOT_STRM_LAST: return 3 + int'(bits[19:14]);
    URA_SLOT_STRM_JOIN: return 4 + int'(bits[19:14]);
    default: return slot_length_start(bits[3:0], payload);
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
