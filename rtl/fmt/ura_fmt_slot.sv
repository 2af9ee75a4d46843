// Formatter execute stage: field unit and bulk mover
//
// We build the slot image of one ROM word in slot coordinates. The field unit
// rotates the record (or the accumulator or immediate, zero-extended) through
// one 512-bit rotator whose amount was folded in at fetch, so an insert lands
// at its slot bit in a single pass. The bulk mover rotates the record by whole
// bytes in parallel. The slot header comes from the word, with the low
// control bits of record lane 7 beside the type nibble for stream chunks, and
// everything is clipped to the slot length.
module ura_fmt_slot
  import ura_pkg::*;
  import ura_fmt_rom_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL  // sequencing fields are used by the caller
    input fmt_word_t word,
    // verilator lint_on UNUSEDSIGNAL
    input logic [FMT_BIT_OFFSET_BITS-1:0] rotate,
    input logic [FMT_BYTE_OFFSET_BITS-1:0] bulk_rotate,
    input ura_rec_image_t rec,
    input fmt_len_t start_len,
    input fmt_len_t bulk_len,
    input fmt_len_t len_bound,
    input logic count_nonzero,
    input logic [FMT_ACC_BITS-1:0] acc,
    input logic [FMT_FILL_BITS-1:0] open_slot_len,
    input ura_fec_e fec_mode,
    output logic taken,
    output logic [FMT_ACC_BITS-1:0] acc_next,
    output logic [FMT_FILL_BITS-1:0] slot_len,
    output ura_payload_t slot_image,
    output logic overrun
);

  localparam int unsigned SLOT_BYTES = URA_PAYLOAD_MAX_BYTES;
  localparam int unsigned SLOT_BITS = URA_PAYLOAD_BITS;

  logic     [     FMT_FILL_BITS-1:0] payload_len;
  logic     [      URA_REC_BITS-1:0] rotate_in;
  // verilator lint_off UNUSEDSIGNAL  // record bits past the slot are dropped
  logic     [      URA_REC_BITS-1:0] rotated;
  // verilator lint_on UNUSEDSIGNAL
  logic     [      URA_REC_BITS-1:0] rec_bytes_rotated;
  logic     [      FMT_ACC_BITS-1:0] operand;
  logic     [      FMT_ACC_BITS-1:0] width_mask;
  logic     [      FMT_ACC_BITS-1:0] value;
  logic     [ FMT_BIT_OFFSET_BITS:0] insert_end;
  logic     [         SLOT_BITS-1:0] insert_mask;
  logic     [         SLOT_BITS-1:0] insert_bits;
  logic     [         SLOT_BITS-1:0] bulk_bits;
  logic     [         SLOT_BITS-1:0] head_bits;
  logic     [FMT_HEAD_CTRL_BITS-1:0] ctrl_mask;
  logic     [FMT_HEAD_CTRL_BITS-1:0] ctrl_bits;
  fmt_len_t                          insert_limit;
  logic     [         SLOT_BITS-1:0] slot_mask;
  logic                              equal;

  // Lengths
  assign slot_len = word.slot_start ? start_len : open_slot_len;
  assign payload_len = (fec_mode == URA_FEC_SSC3) ? FMT_FILL_BITS'(URA_PAYLOAD_FEC_BYTES)
                                                  : FMT_FILL_BITS'(URA_PAYLOAD_MAX_BYTES);

  // Field unit
  always_comb begin
    case (word.src)
      FMT_SRC_ACC: operand = acc;
      FMT_SRC_IMM: operand = FMT_ACC_BITS'(word.imm);
      default:     operand = '0;
    endcase
  end

  assign rotate_in = (word.src == FMT_SRC_REC) ? rec : URA_REC_BITS'(operand);
  assign rotated = URA_REC_BITS'({rotate_in, rotate_in} << rotate >> URA_REC_BITS);
  assign width_mask = {FMT_ACC_BITS{1'b1}} >> (FMT_WIDTH_BITS'(FMT_ACC_BITS - 1) - word.width_m1);
  assign value = rotated[FMT_ACC_BITS-1:0] & width_mask;
  assign equal = (value == (FMT_ACC_BITS'(word.imm) & width_mask));
  assign taken = ((word.op == FMT_OP_BRANCH) && ((word.cond == FMT_COND_NE) ? !equal : equal)) ||
                 (word.count_branch && count_nonzero);

  always_comb begin
    case (word.op)
      FMT_OP_EXTRACT: acc_next = value;
      FMT_OP_MASK:    acc_next = acc & value;
      FMT_OP_ADD:     acc_next = acc + value;
      default:        acc_next = acc;
    endcase
  end

  // Insert
  assign insert_end = word.dst_bit + (FMT_BIT_OFFSET_BITS + 1)'(word.width_m1) + 1'b1;
  always_comb begin
    for (int bit_index = 0; bit_index < SLOT_BITS; bit_index++) begin
      insert_mask[bit_index] = (bit_index >= int'(word.dst_bit)) && (bit_index < int'(insert_end));
    end
  end
  assign insert_bits = (word.op == FMT_OP_INSERT) ? rotated[SLOT_BITS-1:0] & insert_mask : '0;

  // Bulk mover
  assign rec_bytes_rotated = URA_REC_BITS'({rec, rec} << (8 * bulk_rotate) >> URA_REC_BITS);
  always_comb begin
    for (int byte_index = 0; byte_index < SLOT_BYTES; byte_index++) begin
      bulk_bits[8*byte_index+:8] = ((byte_index >= int'(word.bulk_dst)) &&
                                    (byte_index < int'(word.bulk_dst) + int'(bulk_len)))
                                 ? rec_bytes_rotated[8*byte_index+:8] : 8'h00;
    end
  end

  // Slot header
  always_comb begin
    for (int bit_index = 0; bit_index < FMT_HEAD_CTRL_BITS; bit_index++) begin
      ctrl_mask[bit_index] = bit_index < int'(word.head_ctrl_width);
    end
  end
  assign ctrl_bits = rec[FMT_STRM_CTRL_BIT+:FMT_HEAD_CTRL_BITS] & ctrl_mask;
  assign head_bits = word.slot_start ? SLOT_BITS'(word.slot_head) |
      (SLOT_BITS'(ctrl_bits) << FMT_HEAD_CTRL_DST) : '0;

  // Clip to the slot
  always_comb begin
    for (int byte_index = 0; byte_index < SLOT_BYTES; byte_index++) begin
      slot_mask[8*byte_index+:8] = {8{byte_index < int'(slot_len)}};
    end
  end
  assign slot_image = (head_bits | bulk_bits | insert_bits) & slot_mask;

  // An insert may run past a slot whose length comes from the count, and the
  // clip drops those bits, so it is checked against the longest slot instead
  assign insert_limit = word.slot_start ? len_bound : open_slot_len;
  assign overrun = (word.slot_start && (slot_len == '0 || slot_len > payload_len)) ||
                   (bulk_len != '0 && word.bulk_dst + bulk_len > slot_len) ||
                   (word.op == FMT_OP_INSERT && insert_end > 10'(8 * insert_limit));

endmodule
