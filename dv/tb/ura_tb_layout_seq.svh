// Slot layouts of the sequenced format set, included after ura_tb_layout_dense.svh

// Address slots grow by a 16-bit check field, the low byte of the sum of the
// two address halves with the upper byte zero
function automatic slot_image_t encode_addr_seq(ura_chan_e chan, ura_addr_rec_t rec);
  slot_image_t slot;
  logic [63:0] sum;
  slot = encode_addr(chan, rec);
  sum = 64'(rec.addr[31:0]) + 64'(rec.addr[63:32]);
  slot.bits[127:112] = {8'h00, sum[7:0]};
  slot.length = 16;
  return slot;
endfunction

// Slot length as far as the first slot byte tells, zero where the type is not expected
function automatic int seq_slot_length_start(logic [7:0] head, int payload);
  case (head[3:0])
    URA_SLOT_AR, URA_SLOT_AW: return 16;
    URA_SLOT_MSG: return 5 + int'(head[6:4]);
    default: return slot_length_start(head[3:0], payload);
  endcase
endfunction

// The model predicts default slot images; address and message slots are
// encoded again for a sequenced build
function automatic slot_image_t seq_from_default(slot_image_t slot);
  ura_addr_rec_t address;
  ura_msg_rec_t message;
  case (slot.bits[3:0])
    URA_SLOT_AR, URA_SLOT_AW: begin
      address.addr = slot.bits[71:8];
      address.attr = slot.bits[108:72];
      return encode_addr_seq(slot.chan, address);
    end
    URA_SLOT_MSG: begin
      message.data = slot.bits[71:8];
      return encode_msg_dense(message);
    end
    default: return slot;
  endcase
endfunction
