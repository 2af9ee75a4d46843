// Formatter microcode word format and the shipped ROM images
package ura_fmt_rom_pkg;

  import ura_pkg::*;

  localparam int unsigned FMT_ROM_WORDS = 256;
  localparam int unsigned FMT_PC_BITS = 8;
  localparam int unsigned FMT_ACC_BITS = 64;
  localparam int unsigned FMT_IMM_BITS = 16;
  localparam int unsigned FMT_BIT_OFFSET_BITS = 9;
  localparam int unsigned FMT_BYTE_OFFSET_BITS = 6;
  localparam int unsigned FMT_WIDTH_BITS = 6;
  localparam int unsigned FMT_COUNT_WIDTH_BITS = 5;
  localparam int unsigned FMT_COUNT_FIELD_BITS = 16;
  localparam int unsigned FMT_COUNT_BITS = 6;
  localparam int unsigned FMT_BULK_MAX_BYTES = 52;
  localparam int unsigned FMT_REC_BYTES = URA_REC_BITS / 8;
  localparam int unsigned FMT_HEAD_BITS = 16;
  localparam int unsigned FMT_HEAD_CTRL_BITS = 22;
  localparam int unsigned FMT_HEAD_CTRL_WIDTH_BITS = 5;
  localparam int unsigned FMT_HEAD_CTRL_DST = 4;

  // ROM halves by FEC mode
  localparam int unsigned FMT_HALF_WORDS = FMT_ROM_WORDS / 2;
  localparam logic [FMT_PC_BITS-1:0] FMT_BASE_FEC = 8'h00;
  localparam logic [FMT_PC_BITS-1:0] FMT_BASE_NOFEC = 8'h80;

  typedef logic [FMT_PC_BITS-1:0] fmt_pc_t;
  typedef logic [FMT_COUNT_BITS-1:0] fmt_count_t;

  // Format sets
  typedef enum logic [1:0] {
    FMT_SET_DEFAULT = 2'd0,
    FMT_SET_DENSE   = 2'd1,
    FMT_SET_SEQ     = 2'd2
  } fmt_set_e;

  typedef enum logic [2:0] {
    FMT_OP_NOP     = 3'd0,
    FMT_OP_EXTRACT = 3'd1,
    FMT_OP_INSERT  = 3'd2,
    FMT_OP_MASK    = 3'd3,
    FMT_OP_ADD     = 3'd4,
    FMT_OP_BRANCH  = 3'd5
  } fmt_op_e;

  typedef enum logic [1:0] {
    FMT_SRC_REC = 2'd0,
    FMT_SRC_ACC = 2'd1,
    FMT_SRC_IMM = 2'd2
  } fmt_src_e;

  typedef enum logic {
    FMT_COND_EQ = 1'b0,
    FMT_COND_NE = 1'b1
  } fmt_cond_e;

  typedef struct packed {
    logic                                end_prog;
    logic                                slot_start;
    logic [FMT_HEAD_BITS-1:0]            slot_head;
    logic [FMT_HEAD_CTRL_WIDTH_BITS-1:0] head_ctrl_width;
    logic [FMT_BYTE_OFFSET_BITS-1:0]     len_base;
    logic                                len_add_count;
    logic [FMT_BIT_OFFSET_BITS-1:0]      count_bit;
    logic [FMT_COUNT_WIDTH_BITS-1:0]     count_width;
    fmt_count_t                          count_max;
    logic                                count_branch;
    logic [FMT_BYTE_OFFSET_BITS-1:0]     bulk_len;
    logic                                bulk_add_count;
    logic [FMT_BYTE_OFFSET_BITS-1:0]     bulk_src;
    logic [FMT_BYTE_OFFSET_BITS-1:0]     bulk_dst;
    fmt_op_e                             op;
    fmt_src_e                            src;
    fmt_cond_e                           cond;
    logic [FMT_BIT_OFFSET_BITS-1:0]      src_bit;
    logic [FMT_BIT_OFFSET_BITS-1:0]      dst_bit;
    logic [FMT_WIDTH_BITS-1:0]           width_m1;
    logic [FMT_IMM_BITS-1:0]             imm;
    fmt_pc_t                             target;
  } fmt_word_t;

  // Record bits of a stream chunk
  localparam int unsigned FMT_STRM_CTRL_BIT = 7 * URA_REC_LANE_BITS;
  localparam int unsigned FMT_STRM_SOP_BIT = URA_STRM_CHUNK_BYTES * 8;
  localparam int unsigned FMT_STRM_EOP_BIT = FMT_STRM_SOP_BIT + 1;
  localparam int unsigned FMT_STRM_COUNT_BIT = FMT_STRM_SOP_BIT + 2;
  localparam int unsigned FMT_STRM_SPLIT_BIT = FMT_STRM_COUNT_BIT + 6;
  localparam int unsigned FMT_STRM_TAIL_BYTE = FMT_BULK_MAX_BYTES;
  localparam int unsigned FMT_STRM_LAST_CTRL_BITS = 16;

  // Lane 7 bits 8:0 of every first chunk, sop alone above an empty byte 56
  localparam int unsigned FMT_STRM_FIRST_CTRL = 'h100;

  // Record kinds, decoded at fetch from the record bits that the channel
  // defines. The tail kinds are last and full-control chunks with a count of
  // 52 to 55, which need the field op for the bytes past the bulk move when FEC
  // is off. The strobed kind is a W record with a strobe clear, and the upper
  // kind an address record whose upper address, qos or region is set, or a
  // message with data bits 63:32 set.
  typedef enum logic [2:0] {
    FMT_CHUNK_MIDDLE    = 3'd0,
    FMT_CHUNK_FIRST     = 3'd1,
    FMT_CHUNK_LAST      = 3'd2,
    FMT_CHUNK_FULL      = 3'd3,
    FMT_CHUNK_LAST_TAIL = 3'd4,
    FMT_CHUNK_FULL_TAIL = 3'd5,
    FMT_CHUNK_STROBED   = 3'd6,
    FMT_CHUNK_UPPER     = 3'd7
  } fmt_chunk_e;

  localparam int unsigned FMT_CHUNK_BITS = $bits(fmt_chunk_e);
  localparam int unsigned FMT_CHUNK_KINDS = 8;

  // Record bits behind the two extra kinds
  localparam int unsigned FMT_W_STRB_BIT = URA_AXI_DATA_BITS + 1;
  localparam int unsigned FMT_ADDR_UPPER_BIT = 32;
  localparam int unsigned FMT_ADDR_UPPER_BITS = URA_AXI_ADDR_BITS - FMT_ADDR_UPPER_BIT;
  localparam int unsigned FMT_QOS_REGION_BITS = 8;
  localparam int unsigned FMT_QOS_REGION_BIT = URA_ADDR_REC_BITS - FMT_QOS_REGION_BITS;

  // Program addresses inside a half
  localparam fmt_pc_t FMT_PROG_W_PART = 8'h10;
  localparam fmt_pc_t FMT_PROG_STRM_MIDDLE = 8'h20;
  localparam fmt_pc_t FMT_PROG_STRM_FIRST = 8'h21;
  localparam fmt_pc_t FMT_PROG_STRM_LAST = 8'h22;
  localparam fmt_pc_t FMT_PROG_STRM_FULL = 8'h23;
  localparam fmt_pc_t FMT_PROG_STRM_LAST_TAIL = 8'h24;
  localparam fmt_pc_t FMT_PROG_STRM_FULL_TAIL = 8'h25;
  localparam fmt_pc_t FMT_PROG_DENSE_AR = 8'h40;
  localparam fmt_pc_t FMT_PROG_DENSE_AW = 8'h48;
  localparam fmt_pc_t FMT_PROG_DENSE_W = 8'h50;
  localparam fmt_pc_t FMT_PROG_DENSE_MSG = 8'h60;
  localparam fmt_pc_t FMT_PROG_DENSE_MSG_LONG = 8'h61;

  localparam fmt_pc_t FMT_PROG_SEQ_AR = 8'h40;
  localparam fmt_pc_t FMT_PROG_SEQ_AW = 8'h48;
  localparam fmt_pc_t FMT_PROG_SEQ_W = 8'h50;
  localparam fmt_pc_t FMT_PROG_SEQ_W_PART = 8'h51;
  localparam fmt_pc_t FMT_PROG_SEQ_R = 8'h54;
  localparam fmt_pc_t FMT_PROG_SEQ_B = 8'h58;
  localparam fmt_pc_t FMT_PROG_SEQ_MSG = 8'h5C;
  localparam fmt_pc_t FMT_PROG_SEQ_MSG_LONG = 8'h5D;

  // Slot codes of the dense set
  localparam logic [3:0] FMT_SLOT_AR_SHORT = 4'd12;
  localparam logic [3:0] FMT_SLOT_AW_SHORT = 4'd13;

  // Word builders, taking plain integers so that the programs read as numbers
  // verilator lint_off UNUSEDSIGNAL  // integer arguments are cut to their field widths
  function automatic fmt_word_t fmt_word_idle();
    fmt_word_t word;
    word = '0;
    word.end_prog = 1'b1;
    return word;
  endfunction

  function automatic fmt_word_t fmt_word_slot(logic [3:0] slot_type, int unsigned len,
                                              int unsigned bulk_len, int unsigned bulk_dst);
    fmt_word_t word;
    word = fmt_word_idle();
    word.slot_start = 1'b1;
    word.slot_head = FMT_HEAD_BITS'(slot_type);
    word.len_base = FMT_BYTE_OFFSET_BITS'(len);
    word.bulk_len = FMT_BYTE_OFFSET_BITS'(bulk_len);
    word.bulk_dst = FMT_BYTE_OFFSET_BITS'(bulk_dst);
    return word;
  endfunction

  // Slot header with constant control bits beside the type nibble
  function automatic fmt_word_t fmt_with_head_const(fmt_word_t base, int unsigned ctrl);
    fmt_word_t word;
    word = base;
    word.slot_head = word.slot_head | FMT_HEAD_BITS'(ctrl << FMT_HEAD_CTRL_DST);
    return word;
  endfunction

  // Slot header with the low control bits of record lane 7 beside the type nibble
  function automatic fmt_word_t fmt_with_head_ctrl(fmt_word_t base, int unsigned width);
    fmt_word_t word;
    word = base;
    word.head_ctrl_width = FMT_HEAD_CTRL_WIDTH_BITS'(width);
    return word;
  endfunction

  function automatic fmt_word_t fmt_with_op(fmt_word_t base, fmt_op_e op, fmt_src_e src,
                                            int unsigned src_bit, int unsigned width,
                                            int unsigned imm);
    fmt_word_t word;
    word = base;
    word.op = op;
    word.src = src;
    word.src_bit = FMT_BIT_OFFSET_BITS'(src_bit);
    word.width_m1 = FMT_WIDTH_BITS'(width - 1);
    word.imm = FMT_IMM_BITS'(imm);
    return word;
  endfunction

  function automatic fmt_word_t fmt_with_insert(fmt_word_t base, int unsigned src_bit,
                                                int unsigned dst_bit, int unsigned width);
    fmt_word_t word;
    word = fmt_with_op(base, FMT_OP_INSERT, FMT_SRC_REC, src_bit, width, 0);
    word.dst_bit = FMT_BIT_OFFSET_BITS'(dst_bit);
    return word;
  endfunction

  function automatic fmt_word_t fmt_with_value_insert(
      fmt_word_t base, fmt_src_e src, int unsigned dst_bit, int unsigned width, int unsigned imm);
    fmt_word_t word;
    word = fmt_with_op(base, FMT_OP_INSERT, src, 0, width, imm);
    word.dst_bit = FMT_BIT_OFFSET_BITS'(dst_bit);
    return word;
  endfunction

  function automatic fmt_word_t fmt_with_count(fmt_word_t base, int unsigned count_bit,
                                               int unsigned count_width, int unsigned count_max,
                                               logic add_len, logic add_bulk);
    fmt_word_t word;
    word = base;
    word.count_bit = FMT_BIT_OFFSET_BITS'(count_bit);
    word.count_width = FMT_COUNT_WIDTH_BITS'(count_width);
    word.count_max = fmt_count_t'(count_max);
    word.len_add_count = add_len;
    word.bulk_add_count = add_bulk;
    return word;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Default AXI and message programs, identical in both halves
  function automatic fmt_word_t fmt_axi_word(fmt_pc_t offset);
    fmt_word_t word;
    case (offset)
      fmt_pc_t'(URA_CHAN_AR):
      word = fmt_with_insert(fmt_word_slot(URA_SLOT_AR, 14, 8, 1), 64, 72, 37);
      fmt_pc_t'(URA_CHAN_AW):
      word = fmt_with_insert(fmt_word_slot(URA_SLOT_AW, 14, 8, 1), 64, 72, 37);
      fmt_pc_t'(URA_CHAN_W): word = fmt_word_slot(URA_SLOT_W_FULL, 18, 17, 1);
      fmt_pc_t'(URA_CHAN_R):
      word = fmt_with_insert(fmt_word_slot(URA_SLOT_R, 18, 16, 2), 128, 4, 11);
      fmt_pc_t'(URA_CHAN_B): word = fmt_with_insert(fmt_word_slot(URA_SLOT_B, 2, 0, 0), 0, 4, 10);
      fmt_pc_t'(URA_CHAN_MSG): word = fmt_word_slot(URA_SLOT_MSG, 9, 8, 1);
      FMT_PROG_W_PART:
      word = fmt_with_insert(fmt_word_slot(URA_SLOT_W_PART, 19, 16, 3), 128, 4, 17);
      default: word = fmt_word_idle();
    endcase
    return word;
  endfunction

  // Stream chunks with FEC on, one word for every kind
  function automatic fmt_word_t fmt_strm_fec_word(fmt_pc_t offset);
    int unsigned payload;
    fmt_word_t   word;
    payload = URA_PAYLOAD_FEC_BYTES;
    case (offset)
      FMT_PROG_STRM_MIDDLE: word = fmt_word_slot(URA_SLOT_STRM_MID, payload, payload - 1, 1);
      FMT_PROG_STRM_FIRST:
      word = fmt_with_head_const(fmt_word_slot(URA_SLOT_STRM_FIRST, payload, payload - 2, 2),
                                 FMT_STRM_FIRST_CTRL);
      FMT_PROG_STRM_LAST:
      word = fmt_with_count(
          fmt_with_head_ctrl(
              fmt_word_slot(URA_SLOT_STRM_LAST, 3, 0, 3), FMT_STRM_LAST_CTRL_BITS
          ),
          FMT_STRM_COUNT_BIT,
          6,
          payload - 3,
          1'b1,
          1'b1
      );
      FMT_PROG_STRM_FULL:
      word = fmt_with_count(
          fmt_with_head_ctrl(
              fmt_word_slot(URA_SLOT_STRM_JOIN, 4, 0, 4), FMT_HEAD_CTRL_BITS
          ),
          FMT_STRM_COUNT_BIT,
          6,
          payload - 4,
          1'b1,
          1'b1
      );
      default: word = fmt_axi_word(offset);
    endcase
    return word;
  endfunction

  // Stream chunks with FEC off. The field op inserts the chunk bytes that the
  // bulk mover cannot reach, so the control bits go in with the slot header.
  function automatic fmt_word_t fmt_strm_nofec_word(fmt_pc_t offset);
    int unsigned payload;
    int unsigned tail;
    fmt_word_t   word;
    payload = URA_PAYLOAD_MAX_BYTES;
    tail    = FMT_STRM_TAIL_BYTE;
    case (offset)
      FMT_PROG_STRM_MIDDLE:
      word = fmt_with_insert(
          fmt_word_slot(
              URA_SLOT_STRM_MID, payload, tail, 1
          ),
          8 * tail,
          8 * (tail + 1),
          8 * (URA_STRM_CHUNK_BYTES - tail)
      );
      FMT_PROG_STRM_FIRST:
      word = fmt_with_insert(
          fmt_with_head_const(
              fmt_word_slot(URA_SLOT_STRM_FIRST, payload, tail, 2), FMT_STRM_FIRST_CTRL
          ),
          8 * tail,
          8 * (tail + 2),
          8 * (payload - 2 - tail)
      );
      FMT_PROG_STRM_LAST:
      word = fmt_with_count(
          fmt_with_head_ctrl(
              fmt_word_slot(URA_SLOT_STRM_LAST, 3, 0, 3), FMT_STRM_LAST_CTRL_BITS
          ),
          FMT_STRM_COUNT_BIT,
          6,
          tail,
          1'b1,
          1'b1
      );
      FMT_PROG_STRM_FULL:
      word = fmt_with_count(
          fmt_with_head_ctrl(
              fmt_word_slot(URA_SLOT_STRM_JOIN, 4, 0, 4), FMT_HEAD_CTRL_BITS
          ),
          FMT_STRM_COUNT_BIT,
          6,
          tail,
          1'b1,
          1'b1
      );

      // Counts of 52 to 55, where the low two count bits are the bytes past
      // the bulk move. The insert always writes up to the payload end and is
      // clipped to the slot, because bytes past the count are zero.
      FMT_PROG_STRM_LAST_TAIL:
      word = fmt_with_insert(
          fmt_with_count(
              fmt_with_head_ctrl(
                  fmt_word_slot(URA_SLOT_STRM_LAST, 3 + tail, tail, 3), FMT_STRM_LAST_CTRL_BITS
              ),
              FMT_STRM_COUNT_BIT,
              2,
              payload - 3 - tail,
              1'b1,
              1'b0
          ),
          8 * tail,
          8 * (3 + tail),
          8 * (payload - 3 - tail)
      );
      FMT_PROG_STRM_FULL_TAIL:
      word = fmt_with_insert(
          fmt_with_count(
              fmt_with_head_ctrl(
                  fmt_word_slot(URA_SLOT_STRM_JOIN, 4 + tail, tail, 4), FMT_HEAD_CTRL_BITS
              ),
              FMT_STRM_COUNT_BIT,
              2,
              payload - 4 - tail,
              1'b1,
              1'b0
          ),
          8 * tail,
          8 * (4 + tail),
          8 * (payload - 4 - tail)
      );
      default: word = fmt_axi_word(offset);
    endcase
    return word;
  endfunction

  // Dense set: short AR and AW slots, a 17-byte W slot and a message slot
  // whose length bits come from an immediate. Address records and messages of
  // the upper kind take the long forms, B records the default word.
  function automatic fmt_word_t fmt_dense_word(fmt_pc_t offset, ura_fec_e fec_mode);
    fmt_word_t word;
    case (offset)
      FMT_PROG_DENSE_AR:
      word = fmt_with_insert(fmt_word_slot(FMT_SLOT_AR_SHORT, 9, 4, 5), 64, 4, 29);
      FMT_PROG_DENSE_AW:
      word = fmt_with_insert(fmt_word_slot(FMT_SLOT_AW_SHORT, 9, 4, 5), 64, 4, 29);

      // W with all strobes, last beside the type nibble
      FMT_PROG_DENSE_W:
      word = fmt_with_insert(fmt_word_slot(URA_SLOT_W_FULL, 17, 16, 1), 128, 4, 1);

      // Message with 4 or 8 data bytes, the length extension at bits 6:4
      FMT_PROG_DENSE_MSG: word = fmt_word_slot(URA_SLOT_MSG, 5, 4, 1);
      FMT_PROG_DENSE_MSG_LONG:
      word = fmt_with_value_insert(fmt_word_slot(URA_SLOT_MSG, 9, 8, 1), FMT_SRC_IMM, 4, 3, 4);

      default:
      word = (fec_mode == URA_FEC_SSC3) ? fmt_strm_fec_word(offset) : fmt_strm_nofec_word(offset);
    endcase
    return word;
  endfunction

  // Sequenced set: the default slots built over several words, with a check
  // field on address slots and the W and message forms picked by branches
  function automatic fmt_word_t fmt_seq_addr_word(fmt_pc_t step, logic [3:0] slot_type);
    fmt_word_t word;
    word = fmt_word_idle();
    case (step)
      8'd0:
      word = fmt_with_op(fmt_word_slot(slot_type, 16, 8, 1), FMT_OP_EXTRACT, FMT_SRC_REC, 0, 32, 0);
      8'd1: word = fmt_with_op(word, FMT_OP_ADD, FMT_SRC_REC, 32, 32, 0);
      8'd2: word = fmt_with_insert(word, 64, 72, 37);
      8'd3: word = fmt_with_op(word, FMT_OP_MASK, FMT_SRC_IMM, 0, 16, 'h00FF);
      default: word = fmt_with_value_insert(word, FMT_SRC_ACC, 112, 16, 0);
    endcase
    word.end_prog = (step == 8'd4);
    return word;
  endfunction

  function automatic fmt_word_t fmt_with_branch(fmt_word_t base, fmt_cond_e cond,
                                                int unsigned src_bit, int unsigned width,
                                                int unsigned imm, fmt_pc_t target);
    fmt_word_t word;
    word = fmt_with_op(base, FMT_OP_BRANCH, FMT_SRC_REC, src_bit, width, imm);
    word.cond = cond;
    word.target = target;
    return word;
  endfunction

  function automatic fmt_word_t fmt_seq_word(fmt_pc_t offset, ura_fec_e fec_mode);
    fmt_pc_t   base;
    fmt_word_t word;
    base = (fec_mode == URA_FEC_SSC3) ? FMT_BASE_FEC : FMT_BASE_NOFEC;
    word = fmt_word_idle();
    word.end_prog = 1'b0;
    if (offset >= FMT_PROG_SEQ_AR && offset < FMT_PROG_SEQ_AR + 5) begin
      return fmt_seq_addr_word(offset - FMT_PROG_SEQ_AR, URA_SLOT_AR);
    end
    if (offset >= FMT_PROG_SEQ_AW && offset < FMT_PROG_SEQ_AW + 5) begin
      return fmt_seq_addr_word(offset - FMT_PROG_SEQ_AW, URA_SLOT_AW);
    end
    case (offset)
      // W with every strobe set, or a branch to the partial slot
      FMT_PROG_SEQ_W:
      word = fmt_with_branch(
          fmt_word_slot(
              URA_SLOT_W_FULL, 18, 17, 1
          ),
          FMT_COND_NE,
          FMT_W_STRB_BIT,
          URA_AXI_STRB_BITS,
          0,
          base + FMT_PROG_SEQ_W_PART
      );
      FMT_PROG_SEQ_W_PART: begin
        word = fmt_word_slot(URA_SLOT_W_PART, 19, 16, 3);
        word.end_prog = 1'b0;
      end
      FMT_PROG_SEQ_W_PART + 1: word = fmt_with_insert(fmt_word_idle(), 128, 4, 17);

      // R with its header written after the data
      FMT_PROG_SEQ_R: begin
        word = fmt_word_slot(URA_SLOT_R, 18, 16, 2);
        word.end_prog = 1'b0;
      end
      FMT_PROG_SEQ_R + 1: word = fmt_with_insert(fmt_word_idle(), 128, 4, 11);

      // B through the accumulator, read before the slot opens
      FMT_PROG_SEQ_B: word = fmt_with_op(word, FMT_OP_EXTRACT, FMT_SRC_REC, 0, 10, 0);
      FMT_PROG_SEQ_B + 1:
      word = fmt_with_value_insert(fmt_word_slot(URA_SLOT_B, 2, 0, 0), FMT_SRC_ACC, 4, 10, 0);

      // Message with 4 data bytes, or a branch to the 8-byte form
      FMT_PROG_SEQ_MSG:
      word = fmt_with_branch(fmt_word_slot(URA_SLOT_MSG, 5, 4, 1), FMT_COND_NE, 32, 32, 0,
                             base + FMT_PROG_SEQ_MSG_LONG);
      FMT_PROG_SEQ_MSG_LONG:
      word = fmt_with_value_insert(fmt_word_slot(URA_SLOT_MSG, 9, 8, 1), FMT_SRC_IMM, 4, 3, 4);

      default:
      word = (fec_mode == URA_FEC_SSC3) ? fmt_strm_fec_word(offset) : fmt_strm_nofec_word(offset);
    endcase
    return word;
  endfunction

  function automatic fmt_word_t fmt_rom_word(fmt_set_e set, fmt_pc_t pc);
    fmt_pc_t  base;
    fmt_pc_t  offset;
    ura_fec_e fec_mode;
    base     = {pc[FMT_PC_BITS-1], {(FMT_PC_BITS - 1) {1'b0}}};
    offset   = pc - base;
    fec_mode = pc[FMT_PC_BITS-1] ? URA_FEC_NONE : URA_FEC_SSC3;
    if (set == FMT_SET_DENSE) return fmt_dense_word(offset, fec_mode);
    if (set == FMT_SET_SEQ) return fmt_seq_word(offset, fec_mode);
    if (fec_mode == URA_FEC_SSC3) return fmt_strm_fec_word(offset);
    return fmt_strm_nofec_word(offset);
  endfunction

  // Record kind from the bits of the channel's own record, so that bits above
  // the record never steer a program
  // verilator lint_off UNUSEDSIGNAL  // only the control and kind bits of the record are read
  function automatic fmt_chunk_e fmt_chunk(ura_chan_e chan, ura_rec_image_t rec);
    logic             sop;
    logic             eop;
    logic       [5:0] count;
    logic       [5:0] split;
    logic             tail;
    logic             strobed;
    logic             upper;
    logic             qos_region;
    fmt_chunk_e       kind;
    sop        = rec[FMT_STRM_SOP_BIT];
    eop        = rec[FMT_STRM_EOP_BIT];
    count      = rec[FMT_STRM_COUNT_BIT+:6];
    split      = rec[FMT_STRM_SPLIT_BIT+:6];
    tail       = (count[5:2] == 4'(FMT_STRM_TAIL_BYTE / 4));
    strobed    = (rec[FMT_W_STRB_BIT+:URA_AXI_STRB_BITS] != '0);
    upper      = (rec[FMT_ADDR_UPPER_BIT+:FMT_ADDR_UPPER_BITS] != '0);
    qos_region = (rec[FMT_QOS_REGION_BIT+:FMT_QOS_REGION_BITS] != '0);
    case (chan)
      URA_CHAN_W: kind = strobed ? FMT_CHUNK_STROBED : FMT_CHUNK_MIDDLE;
      URA_CHAN_AR, URA_CHAN_AW: kind = (upper || qos_region) ? FMT_CHUNK_UPPER : FMT_CHUNK_MIDDLE;
      URA_CHAN_MSG: kind = upper ? FMT_CHUNK_UPPER : FMT_CHUNK_MIDDLE;
      URA_CHAN_STRM: begin
        if (eop && !sop) kind = tail ? FMT_CHUNK_LAST_TAIL : FMT_CHUNK_LAST;
        else if (!sop && !eop && count == '0) kind = FMT_CHUNK_MIDDLE;
        else if (sop && !eop && count == '0 && split == '0) kind = FMT_CHUNK_FIRST;
        else kind = tail ? FMT_CHUNK_FULL_TAIL : FMT_CHUNK_FULL;
      end
      default: kind = FMT_CHUNK_MIDDLE;
    endcase
    return kind;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Entry point by channel, record kind and FEC mode. The tail kinds share the
  // plain programs with FEC on, where their counts cannot occur.
  function automatic fmt_pc_t fmt_entry(fmt_set_e set, ura_chan_e chan, ura_fec_e fec_mode,
                                        fmt_chunk_e chunk);
    fmt_pc_t base;
    base = (fec_mode == URA_FEC_SSC3) ? FMT_BASE_FEC : FMT_BASE_NOFEC;
    if (chan == URA_CHAN_STRM) begin
      case (chunk)
        FMT_CHUNK_FIRST: return base + FMT_PROG_STRM_FIRST;
        FMT_CHUNK_LAST: return base + FMT_PROG_STRM_LAST;
        FMT_CHUNK_FULL: return base + FMT_PROG_STRM_FULL;
        FMT_CHUNK_LAST_TAIL:
        return base + ((fec_mode == URA_FEC_SSC3) ? FMT_PROG_STRM_LAST : FMT_PROG_STRM_LAST_TAIL);
        FMT_CHUNK_FULL_TAIL:
        return base + ((fec_mode == URA_FEC_SSC3) ? FMT_PROG_STRM_FULL : FMT_PROG_STRM_FULL_TAIL);
        default: return base + FMT_PROG_STRM_MIDDLE;
      endcase
    end
    if (set == FMT_SET_SEQ) begin
      case (chan)
        URA_CHAN_AR: return base + FMT_PROG_SEQ_AR;
        URA_CHAN_AW: return base + FMT_PROG_SEQ_AW;
        URA_CHAN_W: return base + FMT_PROG_SEQ_W;
        URA_CHAN_R: return base + FMT_PROG_SEQ_R;
        URA_CHAN_B: return base + FMT_PROG_SEQ_B;
        default: return base + FMT_PROG_SEQ_MSG;
      endcase
    end
    if (chan == URA_CHAN_W && chunk == FMT_CHUNK_STROBED) return base + FMT_PROG_W_PART;
    if (set == FMT_SET_DENSE) begin
      case (chan)
        URA_CHAN_AR:
        return base + ((chunk == FMT_CHUNK_MIDDLE) ? FMT_PROG_DENSE_AR : fmt_pc_t'(URA_CHAN_AR));
        URA_CHAN_AW:
        return base + ((chunk == FMT_CHUNK_MIDDLE) ? FMT_PROG_DENSE_AW : fmt_pc_t'(URA_CHAN_AW));
        URA_CHAN_W: return base + FMT_PROG_DENSE_W;
        URA_CHAN_MSG:
        return base + ((chunk == FMT_CHUNK_MIDDLE) ? FMT_PROG_DENSE_MSG : FMT_PROG_DENSE_MSG_LONG);
        default: return base + fmt_pc_t'(chan);
      endcase
    end
    return base + fmt_pc_t'(chan);
  endfunction

  typedef fmt_word_t [FMT_ROM_WORDS-1:0] fmt_rom_t;

  // Entry address of every FEC mode, channel and record kind
  localparam int unsigned FMT_ENTRY_INDEX_BITS = $bits(
      ura_fec_e
  ) + $bits(
      ura_chan_e
  ) + FMT_CHUNK_BITS;
  localparam int unsigned FMT_ENTRIES = 1 << FMT_ENTRY_INDEX_BITS;

  typedef logic [FMT_ENTRY_INDEX_BITS-1:0] fmt_entry_index_t;
  typedef fmt_pc_t [FMT_ENTRIES-1:0] fmt_entry_pcs_t;

  // A whole ROM image: the words and the entry address of every record
  typedef struct packed {
    fmt_rom_t       words;
    fmt_entry_pcs_t entry;
  } fmt_image_t;

  function automatic fmt_image_t fmt_image_build(fmt_set_e set);
    fmt_image_t       image;
    fmt_entry_index_t index;
    for (int pc = 0; pc < FMT_ROM_WORDS; pc++) image.words[pc] = fmt_rom_word(set, fmt_pc_t'(pc));
    for (int entry = 0; entry < FMT_ENTRIES; entry++) begin
      index = fmt_entry_index_t'(entry);
      image.entry[entry] = fmt_entry(
          set,
          ura_chan_e'(index[FMT_CHUNK_BITS+:$bits(
              ura_chan_e
          )]),
          ura_fec_e'(index[FMT_ENTRY_INDEX_BITS-1]),
          fmt_chunk_e'(index[FMT_CHUNK_BITS-1:0])
      );
    end
    return image;
  endfunction

  localparam fmt_image_t FMT_IMAGE_DEFAULT = fmt_image_build(FMT_SET_DEFAULT);
  localparam fmt_image_t FMT_IMAGE_DENSE = fmt_image_build(FMT_SET_DENSE);
  localparam fmt_image_t FMT_IMAGE_SEQ = fmt_image_build(FMT_SET_SEQ);

  function automatic fmt_image_t fmt_image(fmt_set_e set);
    case (set)
      FMT_SET_DENSE: return FMT_IMAGE_DENSE;
      FMT_SET_SEQ:   return FMT_IMAGE_SEQ;
      default:       return FMT_IMAGE_DEFAULT;
    endcase
  endfunction

  // Largest count a word can add to a length, after saturation
  // verilator lint_off UNUSEDSIGNAL  // length helpers read a few fields of the word
  function automatic int unsigned fmt_count_max(fmt_word_t word);
    int unsigned field_max;
    if (word.count_width == '0) return 0;
    field_max = (int'(word.count_width) >= FMT_COUNT_BITS) ? (1 << FMT_COUNT_BITS) - 1
                                                    : (1 << word.count_width) - 1;
    return (int'(word.count_max) < field_max) ? int'(word.count_max) : field_max;
  endfunction

  function automatic int unsigned fmt_len_max(fmt_word_t word);
    return int'(word.len_base) + (word.len_add_count ? fmt_count_max(word) : 0);
  endfunction

  function automatic int unsigned fmt_bulk_max(fmt_word_t word);
    return int'(word.bulk_len) + (word.bulk_add_count ? fmt_count_max(word) : 0);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Number of ROM words that could write past one payload or leave their half,
  // and of entry addresses in the wrong half
  function automatic int unsigned fmt_rom_faults(fmt_image_t image);
    fmt_rom_t    rom;
    int unsigned faults;
    int unsigned payload;
    int unsigned limit;
    fmt_word_t   word;
    fmt_entry_index_t index;
    rom    = image.words;
    faults = 0;
    for (int entry = 0; entry < FMT_ENTRIES; entry++) begin
      index = fmt_entry_index_t'(entry);
      // FEC on (index bit 6 set) enters the lower half
      if (image.entry[entry][FMT_PC_BITS-1] == index[FMT_ENTRY_INDEX_BITS-1]) faults++;
    end
    for (int pc = 0; pc < FMT_ROM_WORDS; pc++) begin
      word    = rom[pc];
      payload = (pc < FMT_HALF_WORDS) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;
      limit   = word.slot_start ? fmt_len_max(word) : payload;
      if (word.slot_start && (word.len_base == 0 || fmt_len_max(word) > payload)) faults++;
      if (word.slot_start && (word.slot_head >> (8 * word.len_base)) != '0) faults++;
      if (word.slot_start && word.head_ctrl_width != '0 &&
          (int'(word.head_ctrl_width) > FMT_HEAD_CTRL_BITS ||
           FMT_HEAD_CTRL_DST + int'(word.head_ctrl_width) > 8 * int'(word.len_base)))
        faults++;
      if (fmt_bulk_max(word) > FMT_BULK_MAX_BYTES) faults++;
      if (fmt_bulk_max(word) != 0 && int'(word.bulk_dst) + fmt_bulk_max(word) > limit) faults++;
      if (int'(word.bulk_src) + fmt_bulk_max(word) > FMT_REC_BYTES) faults++;
      if (int'(word.count_width) > FMT_COUNT_FIELD_BITS ||
          int'(word.count_bit) + int'(word.count_width) > URA_REC_BITS)
        faults++;
      if (word.op == FMT_OP_INSERT && int'(word.dst_bit) + int'(word.width_m1) + 1 > 8 * limit)
        faults++;
      if (word.src == FMT_SRC_REC && word.op != FMT_OP_NOP &&
          int'(word.src_bit) + int'(word.width_m1) + 1 > URA_REC_BITS)
        faults++;
      if ((word.op == FMT_OP_BRANCH || word.count_branch) &&
          word.target[FMT_PC_BITS-1] != pc[FMT_PC_BITS-1])
        faults++;
      if (!word.end_prog && pc % FMT_HALF_WORDS == FMT_HALF_WORDS - 1) faults++;
    end
    return faults;
  endfunction

  // Fetched word with the shift amounts folded in at fetch time
  localparam int unsigned FMT_FILL_BITS = 7;

  typedef logic [FMT_FILL_BITS-1:0] fmt_len_t;
  typedef fmt_len_t [FMT_ROM_WORDS-1:0] fmt_bounds_t;

  // Longest slot that the program from each address can still open, found by
  // following end flags and branch targets until nothing changes
  function automatic fmt_bounds_t fmt_rom_bounds(fmt_rom_t rom);
    fmt_bounds_t bounds;
    fmt_word_t   word;
    fmt_len_t    bound;
    for (int pc = 0; pc < FMT_ROM_WORDS; pc++) bounds[pc] = '0;
    for (int pass = 0; pass < FMT_HALF_WORDS; pass++) begin
      for (int pc = 0; pc < FMT_ROM_WORDS; pc++) begin
        word  = rom[pc];
        bound = word.slot_start ? fmt_len_t'(fmt_len_max(word)) : '0;
        if (!word.end_prog && bounds[(pc+1)%FMT_ROM_WORDS] > bound) begin
          bound = bounds[(pc+1)%FMT_ROM_WORDS];
        end
        if ((word.op == FMT_OP_BRANCH || word.count_branch) && bounds[word.target] > bound) begin
          bound = bounds[word.target];
        end
        bounds[pc] = bound;
      end
    end
    return bounds;
  endfunction

  typedef struct packed {
    fmt_word_t                       word;
    fmt_pc_t                         pc;
    logic [FMT_BIT_OFFSET_BITS-1:0]  rotate;
    logic [FMT_BYTE_OFFSET_BITS-1:0] bulk_rotate;
    fmt_len_t                        len_bound;
  } fmt_fetch_t;

  function automatic fmt_fetch_t fmt_fetch(fmt_rom_t rom, fmt_pc_t pc);
    fmt_fetch_t fetch;
    fetch.word = rom[pc];
    fetch.pc   = pc;
    if (fetch.word.src == FMT_SRC_REC) begin
      fetch.rotate = (fetch.word.op == FMT_OP_INSERT) ? fetch.word.dst_bit - fetch.word.src_bit
                                                      : -fetch.word.src_bit;
    end else begin
      fetch.rotate = (fetch.word.op == FMT_OP_INSERT) ? fetch.word.dst_bit : '0;
    end
    fetch.bulk_rotate = fetch.word.bulk_dst - fetch.word.bulk_src;
    fetch.len_bound   = fetch.word.slot_start ? FMT_FILL_BITS'(fmt_len_max(fetch.word)) : '0;
    return fetch;
  endfunction

  // Entry words of every FEC mode, channel and chunk kind, so that the fetch
  // of a new record is a small constant table rather than a ROM read
  typedef fmt_fetch_t [FMT_ENTRIES-1:0] fmt_entry_table_t;

  function automatic fmt_entry_table_t fmt_entry_table(fmt_image_t image);
    fmt_entry_table_t table_words;
    for (int entry = 0; entry < FMT_ENTRIES; entry++) begin
      table_words[entry] = fmt_fetch(image.words, image.entry[entry]);
    end
    return table_words;
  endfunction

  // Stream records issue one word a cycle when every stream entry is a
  // whole program without a branch
  // verilator lint_off UNUSEDSIGNAL  // the channel bits and the sequencing fields are read
  function automatic bit fmt_strm_one_word(fmt_entry_table_t entries);
    fmt_entry_index_t index;
    fmt_word_t        word;
    for (int entry = 0; entry < FMT_ENTRIES; entry++) begin
      index = fmt_entry_index_t'(entry);
      word  = entries[entry].word;
      if (ura_chan_e'(index[FMT_CHUNK_BITS+:$bits(
              ura_chan_e
          )]) == URA_CHAN_STRM && (!word.end_prog || word.op == FMT_OP_BRANCH || word.count_branch))
        return 1'b0;
    end
    return 1'b1;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Count of a word, taken from the record that the word will execute on
  typedef struct packed {
    fmt_count_t count;
    logic       nonzero;
  } fmt_count_val_t;

  // verilator lint_off UNUSEDSIGNAL  // only the count fields of the word are read
  function automatic fmt_count_val_t fmt_count(fmt_word_t word, ura_rec_image_t rec);
    fmt_count_val_t                            result;
    logic           [FMT_COUNT_FIELD_BITS-1:0] field;
    field = '0;
    for (int bit_index = 0; bit_index < FMT_COUNT_FIELD_BITS; bit_index++) begin
      if (bit_index < int'(word.count_width))
        field[bit_index] = rec[int'(word.count_bit)+bit_index];
    end
    result.nonzero = (field != '0);
    result.count = (field > FMT_COUNT_FIELD_BITS'(word.count_max)) ? word.count_max
                                                                   : fmt_count_t'(field);
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Slot and bulk lengths of a word with its count added, ready for execute
  typedef struct packed {
    fmt_len_t slot_len;
    fmt_len_t bulk_len;
    logic     count_nonzero;
  } fmt_lens_t;

  // verilator lint_off UNUSEDSIGNAL  // only the length fields of the word are read
  function automatic fmt_lens_t fmt_lens(fmt_word_t word, fmt_count_val_t count);
    fmt_lens_t lens;
    lens.slot_len = fmt_len_t'(word.len_base) + (word.len_add_count ? fmt_len_t'(count.count) : '0);
    lens.bulk_len = fmt_len_t'(word.bulk_len) +
        (word.bulk_add_count ? fmt_len_t'(count.count) : '0);
    lens.count_nonzero = count.nonzero;
    return lens;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
