// Slot layouts of the dense format set, included after ura_tb_layout.svh

localparam logic [3:0] SLOT_AR_SHORT = 4'd12;
localparam logic [3:0] SLOT_AW_SHORT = 4'd13;

// Short form when address bits 63:32, qos and region are all zero
function automatic slot_image_t encode_addr_dense(ura_chan_e chan, ura_addr_rec_t rec);
  slot_image_t slot;
  if (rec.addr[63:32] != '0 || rec.attr.qos != '0 || rec.attr.region != '0) begin
    return encode_addr(chan, rec);
  end
  slot.bits = '0;
  slot.bits[3:0] = (chan == URA_CHAN_AR) ? SLOT_AR_SHORT : SLOT_AW_SHORT;
  slot.bits[32:4] = rec.attr[28:0];
  slot.bits[71:40] = rec.addr[31:0];
  slot.length = 9;
  slot.chan = chan;
  return slot;
endfunction

function automatic slot_image_t encode_w_dense(ura_w_rec_t rec);
  slot_image_t slot;
  if (rec.strb_n != '0) return encode_w(rec);
  slot.bits = '0;
  slot.bits[3:0] = URA_SLOT_W_FULL;
  slot.bits[4] = rec.last;
  slot.bits[135:8] = rec.data;
  slot.length = 17;
  slot.chan = URA_CHAN_W;
  return slot;
endfunction

// Bits 6:4 hold the length extension, 0 for the short form and 4 for the long one
function automatic slot_image_t encode_msg_dense(ura_msg_rec_t rec);
  slot_image_t slot;
  slot.bits = '0;
  slot.bits[3:0] = URA_SLOT_MSG;
  if (rec.data[63:32] == '0) begin
    slot.bits[39:8] = rec.data[31:0];
    slot.length = 5;
  end else begin
    slot.bits[6:4] = 3'd4;
    slot.bits[71:8] = rec.data;
    slot.length = 9;
  end
  slot.chan = URA_CHAN_MSG;
  return slot;
endfunction

// Slot length as far as the first slot byte tells, zero where the type is not expected
function automatic int dense_slot_length_start(logic [7:0] head, int payload);
  case (head[3:0])
    SLOT_AR_SHORT, SLOT_AW_SHORT: return 9;
    URA_SLOT_W_FULL: return 17;
    URA_SLOT_MSG: return 5 + int'(head[6:4]);
    default: return slot_length_start(head[3:0], payload);
  endcase
endfunction

function automatic int dense_chan_of_slot(logic [3:0] slot_type);
  case (slot_type)
    SLOT_AR_SHORT: return int'(URA_CHAN_AR);
    SLOT_AW_SHORT: return int'(URA_CHAN_AW);
    default: return chan_of_slot(slot_type);
  endcase
endfunction

// The model predicts default slot images. Their records are rebuilt and
// encoded again for a dense build, and stream slots are the same in both sets.
function automatic slot_image_t dense_from_default(slot_image_t slot);
  ura_addr_rec_t address;
  ura_w_rec_t write;
  ura_msg_rec_t message;
  case (slot.bits[3:0])
    URA_SLOT_AR, URA_SLOT_AW: begin
      address.addr = slot.bits[71:8];
      address.attr = slot.bits[108:72];
      return encode_addr_dense(slot.chan, address);
    end
    URA_SLOT_W_FULL: begin
      write.data = slot.bits[135:8];
      write.last = slot.bits[136];
      write.strb_n = '0;
      return encode_w_dense(write);
    end
    URA_SLOT_MSG: begin
      message.data = slot.bits[71:8];
      return encode_msg_dense(message);
    end
    default: return slot;
  endcase
endfunction
