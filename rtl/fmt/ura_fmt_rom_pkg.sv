// Formatter microcode word format and instruction ROM
package ura_fmt_rom_pkg;

  import ura_pkg::*;

  localparam int unsigned FMT_ROM_WORDS = 256;
  localparam int unsigned FMT_PC_BITS = 8;
  localparam int unsigned FMT_ACC_BITS = 64;
  localparam int unsigned FMT_IMM_BITS = 16;
  localparam int unsigned FMT_BIT_OFFSET_BITS = 9;
  localparam int unsigned FMT_BYTE_OFFSET_BITS = 6;
  localparam int unsigned FMT_WIDTH_BITS = 6;
  localparam int unsigned FMT_COUNT_WIDTH_BITS = 3;
  localparam int unsigned FMT_COUNT_MAX_BITS = 6;
  localparam int unsigned FMT_BULK_MAX_BYTES = 52;
  localparam int unsigned FMT_REC_BYTES = URA_REC_BITS / 8;

  // ROM halves by FEC mode
  localparam int unsigned FMT_HALF_WORDS = FMT_ROM_WORDS / 2;
  localparam logic [FMT_PC_BITS-1:0] FMT_BASE_FEC = 8'h00;
  localparam logic [FMT_PC_BITS-1:0] FMT_BASE_NOFEC = 8'h80;

  typedef logic [FMT_PC_BITS-1:0] fmt_pc_t;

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
    logic                            end_prog;
    logic                            slot_start;
    logic [3:0]                      slot_type;
    logic [FMT_BYTE_OFFSET_BITS-1:0] len_base;
    logic                            len_add_count;
    logic [FMT_BYTE_OFFSET_BITS-1:0] count_byte;
    logic [FMT_COUNT_WIDTH_BITS-1:0] count_width;
    logic [FMT_BYTE_OFFSET_BITS-1:0] bulk_len;
    logic                            bulk_add_count;
    logic [FMT_BYTE_OFFSET_BITS-1:0] bulk_src;
    logic [FMT_BYTE_OFFSET_BITS-1:0] bulk_dst;
    fmt_op_e                         op;
    fmt_src_e                        src;
    fmt_cond_e                       cond;
    logic [FMT_BIT_OFFSET_BITS-1:0]  src_bit;
    logic [FMT_BIT_OFFSET_BITS-1:0]  dst_bit;
    logic [FMT_WIDTH_BITS-1:0]       width_m1;
    logic [FMT_IMM_BITS-1:0]         imm;
    fmt_pc_t                         target;
  } fmt_word_t;

  // Program addresses inside a half
  localparam fmt_pc_t FMT_PROG_W_PART = 8'd16;
  localparam fmt_pc_t FMT_PROG_STRM = 8'd32;

  function automatic fmt_word_t fmt_word_idle();
    fmt_word_t word;
    word = '0;
    word.end_prog = 1'b1;
    return word;
  endfunction

  function automatic fmt_word_t fmt_word_slot(
      logic [3:0] slot_type, logic [FMT_BYTE_OFFSET_BITS-1:0] len,
      logic [FMT_BYTE_OFFSET_BITS-1:0] bulk_len, logic [FMT_BYTE_OFFSET_BITS-1:0] bulk_dst);
    fmt_word_t word;
    word = fmt_word_idle();
    word.slot_start = 1'b1;
    word.slot_type = slot_type;
    word.len_base = len;
    word.bulk_len = bulk_len;
    word.bulk_dst = bulk_dst;
    return word;
  endfunction

  function automatic fmt_word_t fmt_with_insert(
      fmt_word_t base, logic [FMT_BIT_OFFSET_BITS-1:0] src_bit,
      logic [FMT_BIT_OFFSET_BITS-1:0] dst_bit, logic [FMT_WIDTH_BITS:0] width);
    fmt_word_t word;
    word = base;
    word.op = FMT_OP_INSERT;
    word.src = FMT_SRC_REC;
    word.src_bit = src_bit;
    word.dst_bit = dst_bit;
    word.width_m1 = FMT_WIDTH_BITS'(width - 1'b1);
    return word;
  endfunction

  // Default programs, identical in both halves because no default slot
  // reaches the end of a FEC-on payload
  function automatic fmt_word_t fmt_rom_word(fmt_pc_t pc);
    fmt_word_t word;
    fmt_pc_t   offset;
    fmt_pc_t   base;
    base   = {pc[FMT_PC_BITS-1], {(FMT_PC_BITS - 1) {1'b0}}};
    offset = pc - base;
    word   = fmt_word_idle();
    case (offset)
      fmt_pc_t'(URA_CHAN_AR):
      word = fmt_with_insert(fmt_word_slot(URA_SLOT_AR, 14, 8, 1), 64, 72, 37);
      fmt_pc_t'(URA_CHAN_AW):
      word = fmt_with_insert(fmt_word_slot(URA_SLOT_AW, 14, 8, 1), 64, 72, 37);
      fmt_pc_t'(URA_CHAN_W): begin
        word          = fmt_word_slot(URA_SLOT_W_FULL, 18, 17, 1);
        word.op       = FMT_OP_BRANCH;
        word.src      = FMT_SRC_REC;
        word.cond     = FMT_COND_NE;
        word.src_bit  = 9'd129;
        word.width_m1 = 6'd15;
        word.target   = base + FMT_PROG_W_PART;
      end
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

  // Stream records land on a reserved entry that ends without a slot
  function automatic fmt_pc_t fmt_entry(ura_chan_e chan, ura_fec_e fec_mode);
    fmt_pc_t base;
    base = (fec_mode == URA_FEC_SSC3) ? FMT_BASE_FEC : FMT_BASE_NOFEC;
    if (chan == URA_CHAN_STRM) return base + FMT_PROG_STRM;
    return base + fmt_pc_t'(chan);
  endfunction

  typedef fmt_word_t [FMT_ROM_WORDS-1:0] fmt_rom_t;

  function automatic fmt_rom_t fmt_rom_build();
    fmt_rom_t rom;
    for (int pc = 0; pc < FMT_ROM_WORDS; pc++) rom[pc] = fmt_rom_word(fmt_pc_t'(pc));
    return rom;
  endfunction

  localparam fmt_rom_t FMT_ROM = fmt_rom_build();

  // Largest count a word can add to a length
  function automatic int unsigned fmt_count_max(logic [FMT_COUNT_WIDTH_BITS-1:0] count_width);
    return (1 << count_width) - 1;
  endfunction

  // verilator lint_off UNUSEDSIGNAL  // length helpers read a few fields of the word
  function automatic int unsigned fmt_len_max(fmt_word_t word);
    return int'(word.len_base) + (word.len_add_count ? fmt_count_max(word.count_width) : 0);
  endfunction

  function automatic int unsigned fmt_bulk_max(fmt_word_t word);
    return int'(word.bulk_len) + (word.bulk_add_count ? fmt_count_max(word.count_width) : 0);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Longest slot any program can open, for the window room check
  function automatic int unsigned fmt_rom_max_slot();
    int unsigned longest;
    fmt_word_t   word;
    longest = 0;
    for (int pc = 0; pc < FMT_ROM_WORDS; pc++) begin
      word = FMT_ROM[pc];
      if (word.slot_start && fmt_len_max(word) > longest) longest = fmt_len_max(word);
    end
    return longest;
  endfunction

  // Number of ROM words that could write past one payload or leave their half
  function automatic int unsigned fmt_rom_faults();
    int unsigned faults;
    int unsigned payload;
    int unsigned limit;
    fmt_word_t   word;
    faults = 0;
    for (int pc = 0; pc < FMT_ROM_WORDS; pc++) begin
      word    = FMT_ROM[pc];
      payload = (pc < FMT_HALF_WORDS) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;
      limit   = word.slot_start ? fmt_len_max(word) : payload;
      if (word.slot_start && (word.len_base == 0 || fmt_len_max(word) > payload)) faults++;
      if (fmt_bulk_max(word) > FMT_BULK_MAX_BYTES) faults++;
      if (fmt_bulk_max(word) != 0 && int'(word.bulk_dst) + fmt_bulk_max(word) > limit) faults++;
      if (int'(word.bulk_src) + fmt_bulk_max(word) > FMT_REC_BYTES) faults++;
      if (int'(word.count_byte) + 1 > FMT_REC_BYTES || int'(word.count_width) > FMT_COUNT_MAX_BITS)
        faults++;
      if (word.op == FMT_OP_INSERT && int'(word.dst_bit) + int'(word.width_m1) + 1 > 8 * limit)
        faults++;
      if (word.src == FMT_SRC_REC && word.op != FMT_OP_NOP &&
          int'(word.src_bit) + int'(word.width_m1) + 1 > URA_REC_BITS)
        faults++;
      if (word.op == FMT_OP_BRANCH && word.target[FMT_PC_BITS-1] != pc[FMT_PC_BITS-1]) faults++;
      if (!word.end_prog && pc % FMT_HALF_WORDS == FMT_HALF_WORDS - 1) faults++;
    end
    return faults;
  endfunction

  localparam int unsigned FMT_MAX_SLOT_BYTES = fmt_rom_max_slot();

  // Fetched word with the shift amounts folded in at fetch time
  localparam int unsigned FMT_FILL_BITS = 7;

  typedef struct packed {
    fmt_word_t                       word;
    fmt_pc_t                         pc;
    logic [FMT_BIT_OFFSET_BITS-1:0]  rotate;
    logic [FMT_BYTE_OFFSET_BITS-1:0] bulk_rotate;
    logic [FMT_FILL_BITS-1:0]        len_bound;
  } fmt_fetch_t;

  function automatic fmt_fetch_t fmt_fetch(fmt_pc_t pc);
    fmt_fetch_t fetch;
    fetch.word = FMT_ROM[pc];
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

endpackage
