// Microcode, layout and parser table models of the formatter and parser testbench
// verilator lint_off WIDTHEXPAND  // narrow record fields meet int arithmetic throughout the models
// verilator lint_off WIDTHTRUNC
package tb_fmtprs_pkg;
  import ura_pkg::*;

  typedef struct {
    logic [URA_PAYLOAD_BITS-1:0] bits;
    int length;
    ura_chan_e chan;
  } slot_image_t;

  `include "ura_tb_layout.svh"
  `include "ura_tb_layout_dense.svh"
  `include "ura_tb_layout_seq.svh"

  // Shipped sets first, then the random images
  localparam int SET_DEFAULT = 0;
  localparam int SET_DENSE = 1;
  localparam int SET_SEQ = 2;
  localparam int SHIPPED_SETS = 3;
  localparam int RANDOM_SETS = 3;
  localparam int NUM_SETS = SHIPPED_SETS + RANDOM_SETS;
  localparam int FEC_OFF_BASE = 'h80;
  localparam int MAX_STEPS = 16;
  localparam int LANE7 = 7 * URA_REC_LANE_BITS;
  localparam int COUNT_BIT = LANE7 + 10;

  // Microcode word as the formatter notes define it
  typedef enum int {
    OP_NONE    = 0,
    OP_EXTRACT = 1,
    OP_INSERT  = 2,
    OP_MASK    = 3,
    OP_ADD     = 4,
    OP_BRANCH  = 5
  } op_e;

  typedef enum int {
    SRC_RECORD = 0,
    SRC_ACC    = 1,
    SRC_IMM    = 2
  } src_e;

  typedef struct {
    bit used;
    bit end_prog;
    bit slot_start;
    logic [15:0] head;
    int head_ctrl_width;
    int len_base;
    bit len_add_count;
    int count_bit;
    int count_width;
    int count_max;
    bit count_branch;
    int bulk_len;
    bit bulk_add_count;
    int bulk_src;
    int bulk_dst;
    op_e op;
    src_e src;
    bit cond_ne;
    int src_bit;
    int dst_bit;
    int width;
    logic [15:0] imm;
    int target;
  } uword_t;

  // Operations seen while running programs, for coverage
  typedef enum int {
    COV_EXTRACT,
    COV_INSERT_RECORD,
    COV_INSERT_ACC,
    COV_INSERT_IMM,
    COV_MASK,
    COV_ADD,
    COV_BRANCH_TAKEN,
    COV_BRANCH_NOT_TAKEN,
    COV_COUNT_BRANCH_TAKEN,
    COV_COUNT_BRANCH_NOT_TAKEN,
    COV_BULK,
    COV_COUNT_SATURATED,
    COV_KINDS
  } cov_e;

  function automatic string cov_name(int index);
    case (cov_e'(index))
      COV_EXTRACT: return "extract";
      COV_INSERT_RECORD: return "insert from record";
      COV_INSERT_ACC: return "insert from accumulator";
      COV_INSERT_IMM: return "insert of immediate";
      COV_MASK: return "mask";
      COV_ADD: return "add";
      COV_BRANCH_TAKEN: return "compare-branch taken";
      COV_BRANCH_NOT_TAKEN: return "compare-branch not taken";
      COV_COUNT_BRANCH_TAKEN: return "count branch taken";
      COV_COUNT_BRANCH_NOT_TAKEN: return "count branch not taken";
      COV_BULK: return "bulk move";
      default: return "count saturated";
    endcase
  endfunction

  longint unsigned op_seen[NUM_SETS][COV_KINDS];

  function automatic uword_t blank_word();
    uword_t word;
    word.used = 1;
    word.end_prog = 0;
    word.slot_start = 0;
    word.head = '0;
    word.head_ctrl_width = 0;
    word.len_base = 0;
    word.len_add_count = 0;
    word.count_bit = 0;
    word.count_width = 0;
    word.count_max = 0;
    word.count_branch = 0;
    word.bulk_len = 0;
    word.bulk_add_count = 0;
    word.bulk_src = 0;
    word.bulk_dst = 0;
    word.op = OP_NONE;
    word.src = SRC_RECORD;
    word.cond_ne = 0;
    word.src_bit = 0;
    word.dst_bit = 0;
    word.width = 0;
    word.imm = '0;
    word.target = 0;
    return word;
  endfunction

  function automatic uword_t start_word(logic [15:0] head, int len_base);
    uword_t word;
    word = blank_word();
    word.end_prog = 1;
    word.slot_start = 1;
    word.head = head;
    word.len_base = len_base;
    return word;
  endfunction

  function automatic uword_t with_bulk(uword_t word, int length, int from, int to);
    word.bulk_len = length;
    word.bulk_src = from;
    word.bulk_dst = to;
    return word;
  endfunction

  function automatic uword_t with_field(uword_t word, op_e op, src_e src, int src_bit, int width,
                                        int dst_bit);
    word.op = op;
    word.src = src;
    word.src_bit = src_bit;
    word.width = width;
    word.dst_bit = dst_bit;
    return word;
  endfunction

  function automatic uword_t with_count(uword_t word, int head_ctrl_width, int base, int width,
                                        int maximum);
    word.head_ctrl_width = head_ctrl_width;
    word.len_base = base;
    word.len_add_count = 1;
    word.count_bit = COUNT_BIT;
    word.count_width = width;
    word.count_max = maximum;
    return word;
  endfunction

  // Word bits as the formatter notes list them, from end_prog at bit 123 down
  typedef struct packed {
    logic       end_prog;
    logic       slot_start;
    logic [15:0] head;
    logic [4:0] head_ctrl_width;
    logic [5:0] len_base;
    logic       len_add_count;
    logic [8:0] count_bit;
    logic [4:0] count_width;
    logic [5:0] count_max;
    logic       count_branch;
    logic [5:0] bulk_len;
    logic       bulk_add_count;
    logic [5:0] bulk_src;
    logic [5:0] bulk_dst;
    logic [2:0] op;
    logic [1:0] src;
    logic       cond_ne;
    logic [8:0] src_bit;
    logic [8:0] dst_bit;
    logic [5:0] width_m1;
    logic [15:0] imm;
    logic [7:0] target;
  } word_bits_t;

  typedef struct packed {
    word_bits_t [255:0] words;
    logic [127:0][7:0] entry;
  } image_bits_t;

  function automatic uword_t unpack_word(word_bits_t bits);
    uword_t word;
    word.used = 1;
    word.end_prog = bits.end_prog;
    word.slot_start = bits.slot_start;
    word.head = bits.head;
    word.head_ctrl_width = int'(bits.head_ctrl_width);
    word.len_base = int'(bits.len_base);
    word.len_add_count = bits.len_add_count;
    word.count_bit = int'(bits.count_bit);
    word.count_width = int'(bits.count_width);
    word.count_max = int'(bits.count_max);
    word.count_branch = bits.count_branch;
    word.bulk_len = int'(bits.bulk_len);
    word.bulk_add_count = bits.bulk_add_count;
    word.bulk_src = int'(bits.bulk_src);
    word.bulk_dst = int'(bits.bulk_dst);
    word.op = op_e'(int'(bits.op));
    word.src = src_e'(int'(bits.src));
    word.cond_ne = bits.cond_ne;
    word.src_bit = int'(bits.src_bit);
    word.dst_bit = int'(bits.dst_bit);
    word.width = int'(bits.width_m1) + 1;
    word.imm = bits.imm;
    word.target = int'(bits.target);
    return word;
  endfunction

  // Random images are built at elaboration, so the generator is a plain
  // xorshift in constant functions
  `define TB_DRAW(value, low, high) \
    begin \
      rng = rng ^ (rng << 13); \
      rng = rng ^ (rng >> 17); \
      rng = rng ^ (rng << 5); \
      value = (low) + int'(rng % 32'((high) - (low) + 1)); \
    end

  function automatic logic [31:0] rng_seed(int unsigned seed, int unsigned stream);
    logic [31:0] rng;
    rng = 32'(seed) * 32'd2654435761 + 32'(stream) * 32'd40503 + 32'd12345;
    if (rng == '0) rng = 32'd1;
    return rng;
  endfunction

  // Slot length of every type in each half (0 FEC on, 1 FEC off), shared by
  // the image and its parser table
  function automatic int random_length(int unsigned seed, int half, int slot_type);
    logic [31:0] rng;
    int value, pick;
    rng = rng_seed(seed, 1 + 16 * half + slot_type);
    `TB_DRAW(pick, 0, 9)
    `TB_DRAW(value, 1, 12)
    if (pick >= 5) `TB_DRAW(value, 13, 30)
    if (pick >= 8) `TB_DRAW(value, 31, (half == 0) ? 52 : 58)
    return value;
  endfunction

  // Constant functions take no outputs, so every helper below starts its own
  // generator from a key that names the word and the choice

  // Field op of a word that has no slot open yet (length 0), or of a word
  // writing into a slot of the given length. Inserts and bulk moves stay
  // inside the slot and off the type nibble.
  function automatic word_bits_t random_op(word_bits_t base, int slot_len, logic [31:0] key);
    logic [31:0] rng;
    word_bits_t word;
    int op, src, width, position;
    rng  = key;
    word = base;
    `TB_DRAW(op, 0, 4)
    if (slot_len == 0 && op == 2) op = 1;
    `TB_DRAW(src, 0, 2)
    `TB_DRAW(width, 1, 64)
    if (op == 2 && width > 8 * slot_len - 4) width = 8 * slot_len - 4;
    word.op = 3'(op);
    word.src = 2'(src);
    word.width_m1 = 6'(width - 1);
    `TB_DRAW(position, 0, 511 - width + 1)
    word.src_bit = 9'(position);
    if (op == 2) begin
      `TB_DRAW(position, 4, 8 * slot_len - width)
      word.dst_bit = 9'(position);
    end
    `TB_DRAW(position, 0, 65535)
    word.imm = 16'(position);
    return word;
  endfunction

  function automatic word_bits_t random_bulk(word_bits_t base, int slot_len, logic [31:0] key);
    logic [31:0] rng;
    word_bits_t word;
    int length, position;
    rng  = key;
    word = base;
    `TB_DRAW(position, 0, 2)
    if (position != 0 && slot_len >= 2) begin
      `TB_DRAW(position, 1, slot_len - 1)
      word.bulk_dst = 6'(position);
      `TB_DRAW(length, 1, slot_len - position)
      if (length > 52) length = 52;
      word.bulk_len = 6'(length);
      `TB_DRAW(position, 0, 64 - length)
      word.bulk_src = 6'(position);
    end
    return word;
  endfunction

  // Branch on a compare or on the count, to a target filled in later. Fields
  // of one to three bits make both outcomes common.
  function automatic word_bits_t random_branch(word_bits_t base, logic [31:0] key);
    logic [31:0] rng;
    word_bits_t word;
    int kind, value;
    rng  = key;
    word = base;
    `TB_DRAW(kind, 0, 2)
    if (kind == 0 || base.op == 3'd2) begin
      `TB_DRAW(value, 1, 3)
      word.count_branch = 1'b1;
      word.count_width = 5'(value);
      `TB_DRAW(value, 0, 509)
      word.count_bit = 9'(value);
      `TB_DRAW(value, 0, 63)
      word.count_max = 6'(value);
    end else begin
      word.op = 3'd5;
      `TB_DRAW(value, 0, 2)
      word.src = 2'(value);
      `TB_DRAW(value, 0, 1)
      word.cond_ne = 1'(value);
      `TB_DRAW(value, 1, 3)
      word.width_m1 = 6'(value - 1);
      `TB_DRAW(value, 0, 509)
      word.src_bit = 9'(value);
      `TB_DRAW(value, 0, 7)
      word.imm = 16'(value);
    end
    return word;
  endfunction

  // Start word of a random type, with the length of that type
  function automatic word_bits_t random_start(int unsigned seed, int half, logic [31:0] key);
    logic [31:0] rng;
    word_bits_t word;
    int slot_type, slot_len, value;
    rng  = key;
    word = '0;
    `TB_DRAW(slot_type, 1, 13)
    slot_len = random_length(seed, half, slot_type);
    word.slot_start = 1'b1;
    word.head = 16'(slot_type);
    word.len_base = 6'(slot_len);
    `TB_DRAW(value, 0, 3)
    if (value == 0) begin
      value = (8 * slot_len - 4 > 22) ? 22 : 8 * slot_len - 4;
      `TB_DRAW(value, 0, value)
      word.head_ctrl_width = 5'(value);
    end
    word = random_bulk(word, slot_len, rng ^ 32'h5bd1e995);
    return random_op(word, slot_len, rng ^ 32'h1b873593);
  endfunction

  // Programs of two to eight words: up to two accumulator words, the start
  // word, up to three words into the slot, and at most one branch. A branch
  // taken before the slot opens goes to a second start word, and one taken
  // after it to more words into the same slot.
  function automatic image_bits_t random_image(int unsigned seed);
    image_bits_t image;
    logic [31:0] rng;
    int pc, base, pre, post, branch_at, tail, slot_len, tail_len, value, first, at;
    logic [7:0][1:0][7:0] program_pc;
    word_bits_t word;
    for (int pc_index = 0; pc_index < 256; pc_index++) begin
      word = '0;
      word.end_prog = 1'b1;
      image.words[pc_index] = word;
    end
    rng = rng_seed(seed, 0);
    for (int half = 0; half < 2; half++) begin
      base = 128 * half;
      pc = base;
      for (int chan = 0; chan < URA_NUM_CHAN; chan++) begin
        for (int variant = 0; variant < 2; variant++) begin
          program_pc[chan][variant] = 8'(pc);
          `TB_DRAW(pre, 0, 2)
          `TB_DRAW(post, 0, 3)
          `TB_DRAW(branch_at, 0, pre + post + 2)
          branch_at = branch_at - 1;

          // Accumulator words
          for (int step = 0; step < pre; step++) begin
            word = random_op('0, 0, rng_seed(seed, 1024 + 4 * pc));
            if (step == branch_at) word = random_branch(word, rng_seed(seed, 1025 + 4 * pc));
            image.words[pc] = word;
            pc++;
          end

          // Start word and the words into its slot
          word = random_start(seed, half, rng_seed(seed, 1026 + 4 * pc));
          slot_len = int'(word.len_base);
          if (branch_at == pre) word = random_branch(word, rng_seed(seed, 1025 + 4 * pc));
          word.end_prog = (post == 0);
          image.words[pc] = word;
          pc++;
          for (int step = 0; step < post; step++) begin
            word = random_op('0, slot_len, rng_seed(seed, 1024 + 4 * pc));
            word = random_bulk(word, slot_len, rng_seed(seed, 1027 + 4 * pc));
            if (branch_at == pre + 1 + step) word = random_branch(word, rng_seed(seed, 1025 + 4 * pc));
            word.end_prog = (step == post - 1);
            image.words[pc] = word;
            pc++;
          end

          // Branch target
          if (branch_at >= 0) begin
            first = pc;
            `TB_DRAW(tail, 1, 2)
            tail_len = slot_len;
            if (branch_at <= pre) begin
              word = random_start(seed, half, rng_seed(seed, 1026 + 4 * pc));
              tail_len = int'(word.len_base);
              tail = tail - 1;
              word.end_prog = (tail == 0);
              image.words[pc] = word;
              pc++;
            end
            for (int step = 0; step < tail; step++) begin
              word = random_op('0, tail_len, rng_seed(seed, 1024 + 4 * pc));
              word = random_bulk(word, tail_len, rng_seed(seed, 1027 + 4 * pc));
              word.end_prog = (step == tail - 1);
              image.words[pc] = word;
              pc++;
            end
            at = int'(program_pc[chan][variant]) + branch_at;
            word = image.words[at];
            word.target = 8'(first);
            image.words[at] = word;
          end
        end
      end

      // Entry of every channel and kind, the unused channel taking channel 0
      for (int chan = 0; chan < 8; chan++) begin
        for (int kind = 0; kind < 8; kind++) begin
          `TB_DRAW(value, 0, 1)
          image.entry[{1'(half == 0), 3'(chan), 3'(kind)}] =
              program_pc[(chan < URA_NUM_CHAN) ? chan : 0][value];
        end
      end
    end
    return image;
  endfunction

  `undef TB_DRAW

  // Programs of one set. AXI and message words are the same in both halves.
  class ucode_rom;
    uword_t word[256];
    int entry[128];
    bit listed;

    function new(int set);
      foreach (word[i]) begin
        word[i] = blank_word();
        word[i].used = 0;
      end
      listed = 1;
      if (set == SET_SEQ) begin
        for (int half = 0; half < 2; half++) build_seq(half * FEC_OFF_BASE);
      end else begin
        for (int half = 0; half < 2; half++) build_axi(set, half * FEC_OFF_BASE);
      end
      build_stream_fec_on();
      build_stream_fec_off();
    endfunction

    // A random image is read word by word instead
    function void load(image_bits_t image);
      listed = 0;
      foreach (word[i]) word[i] = unpack_word(image.words[i]);
      foreach (entry[i]) entry[i] = int'(image.entry[i]);
    endfunction

    // Sequenced set: the default slots over several words, address slots
    // with a check byte, and the W and message forms picked by a branch
    function void build_seq(int base);
      uword_t w;
      for (int kind = 0; kind < 2; kind++) begin
        int at;
        at = base + 'h40 + 8 * kind;
        w = with_field(with_bulk(start_word(16'(1 + kind), 16), 8, 0, 1), OP_EXTRACT, SRC_RECORD, 0,
                       32, 0);
        w.end_prog = 0;
        word[at] = w;
        w = with_field(blank_word(), OP_ADD, SRC_RECORD, 32, 32, 0);
        word[at+1] = w;
        word[at+2] = with_field(blank_word(), OP_INSERT, SRC_RECORD, 64, 37, 72);
        w = with_field(blank_word(), OP_MASK, SRC_IMM, 0, 16, 0);
        w.imm = 16'h00FF;
        word[at+3] = w;
        w = with_field(blank_word(), OP_INSERT, SRC_ACC, 0, 16, 112);
        w.end_prog = 1;
        word[at+4] = w;
      end

      // W: not taken when every strobe is set
      w = with_bulk(start_word(16'(URA_SLOT_W_FULL), 18), 17, 0, 1);
      w = with_field(w, OP_BRANCH, SRC_RECORD, 129, 16, 0);
      w.cond_ne = 1;
      w.target = base + 'h51;
      word[base+'h50] = w;
      w = with_bulk(start_word(16'(URA_SLOT_W_PART), 19), 16, 0, 3);
      w.end_prog = 0;
      word[base+'h51] = w;
      w = with_field(blank_word(), OP_INSERT, SRC_RECORD, 128, 17, 4);
      w.end_prog = 1;
      word[base+'h52] = w;

      // R header after the data
      w = with_bulk(start_word(16'(URA_SLOT_R), 18), 16, 0, 2);
      w.end_prog = 0;
      word[base+'h54] = w;
      w = with_field(blank_word(), OP_INSERT, SRC_RECORD, 128, 11, 4);
      w.end_prog = 1;
      word[base+'h55] = w;

      // B through the accumulator
      word[base+'h58] = with_field(blank_word(), OP_EXTRACT, SRC_RECORD, 0, 10, 0);
      word[base+'h59] = with_field(start_word(16'(URA_SLOT_B), 2), OP_INSERT, SRC_ACC, 0, 10, 4);

      // Message: not taken when data bits 63:32 are zero
      w = with_bulk(start_word(16'(URA_SLOT_MSG), 5), 4, 0, 1);
      w = with_field(w, OP_BRANCH, SRC_RECORD, 32, 32, 0);
      w.cond_ne = 1;
      w.target = base + 'h5D;
      word[base+'h5C] = w;
      w = with_field(with_bulk(start_word(16'(URA_SLOT_MSG), 9), 8, 0, 1), OP_INSERT, SRC_IMM, 0,
                     3, 4);
      w.imm = 16'd4;
      word[base+'h5D] = w;
    endfunction

    function void build_axi(int set, int base);
      uword_t w;

      // Default programs
      word[base+'h00] = with_field(with_bulk(start_word(16'(URA_SLOT_AR), 14), 8, 0, 1),
                                   OP_INSERT, SRC_RECORD, 64, 37, 72);
      word[base+'h01] = with_field(with_bulk(start_word(16'(URA_SLOT_AW), 14), 8, 0, 1),
                                   OP_INSERT, SRC_RECORD, 64, 37, 72);
      word[base+'h02] = with_bulk(start_word(16'(URA_SLOT_W_FULL), 18), 17, 0, 1);
      word[base+'h10] = with_field(with_bulk(start_word(16'(URA_SLOT_W_PART), 19), 16, 0, 3),
                                   OP_INSERT, SRC_RECORD, 128, 17, 4);
      word[base+'h03] = with_field(with_bulk(start_word(16'(URA_SLOT_R), 18), 16, 0, 2),
                                   OP_INSERT, SRC_RECORD, 128, 11, 4);
      word[base+'h04] = with_field(start_word(16'(URA_SLOT_B), 2), OP_INSERT, SRC_RECORD, 0, 10, 4);
      word[base+'h06] = with_bulk(start_word(16'(URA_SLOT_MSG), 9), 8, 0, 1);
      if (set != SET_DENSE) return;

      // Dense short address slots, the long ones being the default words
      for (int kind = 0; kind < 2; kind++) begin
        word[base+'h40+8*kind] = with_field(with_bulk(start_word(16'(12 + kind), 9), 4, 0, 5),
                                            OP_INSERT, SRC_RECORD, 64, 29, 4);
      end

      // Dense W with every strobe set
      word[base+'h50] = with_field(with_bulk(start_word(16'(URA_SLOT_W_FULL), 17), 16, 0, 1),
                                   OP_INSERT, SRC_RECORD, 128, 1, 4);

      // Dense message, short and long
      word[base+'h60] = with_bulk(start_word(16'(URA_SLOT_MSG), 5), 4, 0, 1);
      w = with_field(with_bulk(start_word(16'(URA_SLOT_MSG), 9), 8, 0, 1), OP_INSERT, SRC_IMM, 0,
                     3, 4);
      w.imm = 16'd4;
      word[base+'h61] = w;
    endfunction

    function void build_stream_fec_on();
      uword_t w;
      word['h20] = with_bulk(start_word(16'h0008, 52), 51, 0, 1);
      word['h21] = with_bulk(start_word(16'h1007, 52), 50, 0, 2);
      w = with_count(start_word(16'h0009, 0), 16, 3, 6, 49);
      w.bulk_add_count = 1;
      w.bulk_dst = 3;
      word['h22] = w;
      w = with_count(start_word(16'h000B, 0), 22, 4, 6, 48);
      w.bulk_add_count = 1;
      w.bulk_dst = 4;
      word['h23] = w;
    endfunction

    function void build_stream_fec_off();
      uword_t w;
      word['hA0] = with_field(with_bulk(start_word(16'h0008, 58), 52, 0, 1), OP_INSERT, SRC_RECORD,
                              416, 40, 424);
      word['hA1] = with_field(with_bulk(start_word(16'h1007, 58), 52, 0, 2), OP_INSERT, SRC_RECORD,
                              416, 32, 432);
      w = with_count(start_word(16'h0009, 0), 16, 3, 6, 52);
      w.bulk_add_count = 1;
      w.bulk_dst = 3;
      word['hA2] = w;
      w = with_count(start_word(16'h000B, 0), 22, 4, 6, 52);
      w.bulk_add_count = 1;
      w.bulk_dst = 4;
      word['hA3] = w;
      w = with_count(with_bulk(start_word(16'h0009, 0), 52, 0, 3), 16, 55, 2, 3);
      word['hA4] = with_field(w, OP_INSERT, SRC_RECORD, 416, 24, 440);
      w = with_count(with_bulk(start_word(16'h000B, 0), 52, 0, 4), 22, 56, 2, 2);
      word['hA5] = with_field(w, OP_INSERT, SRC_RECORD, 416, 16, 448);
    endfunction
  endclass

  ucode_rom rom[NUM_SETS];

  // Accumulator of each formatter, kept from one record to the next and
  // cleared with the link, as the formatter clears its own
  logic [63:0] model_acc[NUM_SETS];

  function automatic void build_roms(int unsigned image_seed);
    for (int set = 0; set < NUM_SETS; set++) begin
      rom[set] = new((set < SHIPPED_SETS) ? set : SET_DEFAULT);
      if (set >= SHIPPED_SETS) rom[set].load(random_image(image_seed + set - SHIPPED_SETS));
      model_acc[set] = '0;
    end
  endfunction

  // Chunk kind from the control bits of lane 7
  typedef enum int {
    CHUNK_MID,
    CHUNK_FIRST,
    CHUNK_LAST,
    CHUNK_JOIN
  } chunk_e;

  function automatic chunk_e chunk_kind(ura_rec_image_t rec);
    ura_strm_rec_t chunk;
    chunk = URA_STRM_REC_BITS'(rec);
    if (!chunk.sop && !chunk.eop && chunk.count == 0) return CHUNK_MID;
    if (chunk.sop && chunk.split == 0 && !chunk.eop && chunk.count == 0) return CHUNK_FIRST;
    if (chunk.eop && !chunk.sop) return CHUNK_LAST;
    return CHUNK_JOIN;
  endfunction

  // Record kinds of the formatter notes, from the channel's own record fields
  typedef enum int {
    KIND_MIDDLE    = 0,
    KIND_FIRST     = 1,
    KIND_LAST      = 2,
    KIND_FULL      = 3,
    KIND_LAST_TAIL = 4,
    KIND_FULL_TAIL = 5,
    KIND_STROBED   = 6,
    KIND_UPPER     = 7,
    KIND_COUNT     = 8
  } kind_e;

  function automatic kind_e record_kind(ura_chan_e chan, ura_rec_image_t rec);
    ura_addr_rec_t address;
    ura_w_rec_t write;
    ura_msg_rec_t message;
    ura_strm_rec_t chunk;
    bit tail;
    address = URA_ADDR_REC_BITS'(rec);
    write = URA_W_REC_BITS'(rec);
    message = URA_MSG_REC_BITS'(rec);
    chunk = URA_STRM_REC_BITS'(rec);
    tail = (chunk.count >= 52 && chunk.count <= 55);
    case (chan)
      URA_CHAN_AR, URA_CHAN_AW: begin
        if (address.addr[63:32] != '0 || address.attr.qos != '0 || address.attr.region != '0) begin
          return KIND_UPPER;
        end
        return KIND_MIDDLE;
      end
      URA_CHAN_W: return (write.strb_n != '0) ? KIND_STROBED : KIND_MIDDLE;
      URA_CHAN_MSG: return (message.data[63:32] != '0) ? KIND_UPPER : KIND_MIDDLE;
      URA_CHAN_STRM: begin
        case (chunk_kind(rec))
          CHUNK_MID: return KIND_MIDDLE;
          CHUNK_FIRST: return KIND_FIRST;
          CHUNK_LAST: return tail ? KIND_LAST_TAIL : KIND_LAST;
          default: return tail ? KIND_FULL_TAIL : KIND_FULL;
        endcase
      end
      default: return KIND_MIDDLE;
    endcase
  endfunction

  // Entry table of the formatter notes. The tail kinds have their own words
  // only with FEC off.
  function automatic int entry_point(int set, ura_fec_e fec, ura_chan_e chan, ura_rec_image_t rec);
    int base;
    bit dense, fec_off;
    kind_e kind;
    base = (fec == URA_FEC_SSC3) ? 0 : FEC_OFF_BASE;
    dense = (set == SET_DENSE);
    fec_off = (fec == URA_FEC_NONE);
    kind = record_kind(chan, rec);
    if (!rom[set].listed) return rom[set].entry[{fec == URA_FEC_SSC3, 3'(chan), 3'(kind)}];
    if (set == SET_SEQ && chan != URA_CHAN_STRM) begin
      case (chan)
        URA_CHAN_AR: return base + 'h40;
        URA_CHAN_AW: return base + 'h48;
        URA_CHAN_W: return base + 'h50;
        URA_CHAN_R: return base + 'h54;
        URA_CHAN_B: return base + 'h58;
        default: return base + 'h5C;
      endcase
    end
    case (chan)
      URA_CHAN_AR: return base + ((dense && kind != KIND_UPPER) ? 'h40 : 'h00);
      URA_CHAN_AW: return base + ((dense && kind != KIND_UPPER) ? 'h48 : 'h01);
      URA_CHAN_W: begin
        if (kind == KIND_STROBED) return base + 'h10;
        return base + (dense ? 'h50 : 'h02);
      end
      URA_CHAN_R: return base + 'h03;
      URA_CHAN_B: return base + 'h04;
      URA_CHAN_MSG: begin
        if (!dense) return base + 'h06;
        return base + ((kind == KIND_UPPER) ? 'h61 : 'h60);
      end
      default: begin
        case (kind)
          KIND_MIDDLE: return base + 'h20;
          KIND_FIRST: return base + 'h21;
          KIND_LAST: return base + 'h22;
          KIND_LAST_TAIL: return base + (fec_off ? 'h24 : 'h22);
          KIND_FULL_TAIL: return base + (fec_off ? 'h25 : 'h23);
          default: return base + 'h23;
        endcase
      end
    endcase
  endfunction

  // Kinds that legal records of a channel take. With FEC on no chunk reaches
  // a count of 52.
  function automatic bit kind_defined(ura_fec_e fec, ura_chan_e chan, kind_e kind);
    case (chan)
      URA_CHAN_AR, URA_CHAN_AW, URA_CHAN_MSG: return kind inside {KIND_MIDDLE, KIND_UPPER};
      URA_CHAN_W: return kind inside {KIND_MIDDLE, KIND_STROBED};
      URA_CHAN_STRM: begin
        if (kind inside {KIND_LAST_TAIL, KIND_FULL_TAIL}) return fec == URA_FEC_NONE;
        return kind <= KIND_FULL;
      end
      default: return kind == KIND_MIDDLE;
    endcase
  endfunction

  // Word operations that the programs of each set use. The others are run
  // only by the random words of the formatter unit testbench.
  function automatic bit op_used(int set, cov_e op);
    case (op)
      COV_INSERT_RECORD, COV_BULK: return 1;
      COV_INSERT_IMM: return set == SET_DENSE || set == SET_SEQ;
      COV_EXTRACT, COV_INSERT_ACC, COV_MASK, COV_ADD, COV_BRANCH_TAKEN, COV_BRANCH_NOT_TAKEN:
      return set == SET_SEQ;
      default: return 0;
    endcase
  endfunction

  function automatic logic [63:0] width_mask(int width);
    return (width >= 64) ? '1 : ((64'd1 << width) - 64'd1);
  endfunction

  // Runs one record through a program and returns its slot, or a length of -1 on a model
  // fault. A taken branch word counts among the words as well as its target. A taken
  // branch annuls the word's slot header, bulk move and insert, but an accumulator op
  // beside a count branch still runs, and the accumulator carries over to the next record.
  function automatic slot_image_t run_program(int set, ura_fec_e fec, ura_chan_e chan,
                                              ura_rec_image_t rec, bit count_ops, output int entry,
                                              output int words);
    slot_image_t slot;
    uword_t w;
    logic [63:0] acc, operand, compare_value;
    logic [URA_PAYLOAD_BITS-1:0] field_bits;
    int pc, raw_count, count, bulk, steps;
    bit taken, opened;
    slot.bits = '0;
    slot.length = -1;
    slot.chan = chan;
    acc = model_acc[set];
    opened = 0;
    pc = entry_point(set, fec, chan, rec);
    entry = pc;
    words = 0;
    for (steps = 0; steps < MAX_STEPS; steps++) begin
      w = rom[set].word[pc];
      words++;
      if (!w.used) return slot;
      raw_count = (w.count_width == 0) ? 0 : int'(rec[w.count_bit+:16] & 16'(width_mask(w.count_width)));
      count = (raw_count > w.count_max) ? w.count_max : raw_count;
      if (count_ops && w.len_add_count && raw_count > w.count_max) op_seen[set][COV_COUNT_SATURATED]++;
      case (w.src)
        SRC_RECORD: operand = 64'(rec >> w.src_bit);
        SRC_ACC: operand = acc;
        default: operand = 64'(w.imm);
      endcase
      operand &= width_mask(w.width);
      compare_value = 64'(w.imm) & width_mask(w.width);
      taken = 0;
      if (w.op == OP_BRANCH) begin
        taken = w.cond_ne ? (operand != compare_value) : (operand == compare_value);
        if (count_ops) op_seen[set][taken ? COV_BRANCH_TAKEN : COV_BRANCH_NOT_TAKEN]++;
      end
      if (w.count_branch) begin
        if (count_ops) op_seen[set][raw_count != 0 ? COV_COUNT_BRANCH_TAKEN : COV_COUNT_BRANCH_NOT_TAKEN]++;
        if (raw_count != 0) taken = 1;
      end

      // Accumulator ops
      case (w.op)
        OP_EXTRACT: acc = operand;
        OP_MASK: acc = acc & operand;
        OP_ADD: acc = acc + operand;
        default: ;
      endcase
      if (count_ops) begin
        case (w.op)
          OP_EXTRACT: op_seen[set][COV_EXTRACT]++;
          OP_MASK: op_seen[set][COV_MASK]++;
          OP_ADD: op_seen[set][COV_ADD]++;
          default: ;
        endcase
      end
      if (taken) begin
        pc = w.target;
        continue;
      end

      // Slot writes
      if (w.slot_start) begin
        slot.bits = '0;
        slot.bits[15:0] = w.head;
        for (int b = 0; b < w.head_ctrl_width; b++) slot.bits[4+b] |= rec[LANE7+b];
        slot.length = w.len_base + (w.len_add_count ? count : 0);
        opened = 1;
      end
      bulk = w.bulk_len + (w.bulk_add_count ? count : 0);
      if (count_ops && bulk > 0) op_seen[set][COV_BULK]++;
      for (int b = 0; b < bulk; b++) slot.bits[8*(w.bulk_dst+b)+:8] |= rec[8*(w.bulk_src+b)+:8];
      if (w.op == OP_INSERT) begin
        field_bits = URA_PAYLOAD_BITS'(operand) << w.dst_bit;
        slot.bits |= field_bits;
        if (count_ops) begin
          op_seen[set][w.src == SRC_RECORD ? COV_INSERT_RECORD :
                       w.src == SRC_ACC ? COV_INSERT_ACC : COV_INSERT_IMM]++;
        end
      end
      if (w.end_prog) break;
      pc++;
    end
    model_acc[set] = acc;
    if (!opened || steps == MAX_STEPS) begin
      slot.length = -1;
      return slot;
    end
    for (int b = 8 * slot.length; b < URA_PAYLOAD_BITS; b++) slot.bits[b] = 1'b0;
    return slot;
  endfunction

  // Stream chunk slots from the interface layouts
  function automatic slot_image_t encode_chunk(ura_rec_image_t rec, ura_fec_e fec);
    slot_image_t slot;
    ura_strm_rec_t chunk;
    int payload, count;
    payload = ura_payload_bytes(fec);
    chunk = URA_STRM_REC_BITS'(rec);
    count = int'(chunk.count);
    slot.bits = '0;
    slot.chan = URA_CHAN_STRM;
    case (chunk_kind(rec))
      CHUNK_MID: begin
        slot.bits[3:0] = URA_SLOT_STRM_MID;
        slot.length = payload;
        for (int b = 0; b < payload - 1; b++) slot.bits[8*(1+b)+:8] = rec[8*b+:8];
      end
      CHUNK_FIRST: begin
        slot.bits[3:0] = URA_SLOT_STRM_FIRST;
        slot.bits[12:4] = rec[LANE7+:9];
        slot.length = payload;
        for (int b = 0; b < payload - 2; b++) slot.bits[8*(2+b)+:8] = rec[8*b+:8];
      end
      CHUNK_LAST: begin
        slot.bits[3:0] = URA_SLOT_STRM_LAST;
        slot.bits[19:4] = rec[LANE7+:16];
        slot.length = 3 + count;
        for (int b = 0; b < count; b++) slot.bits[8*(3+b)+:8] = rec[8*b+:8];
      end
      default: begin
        slot.bits[3:0] = URA_SLOT_STRM_JOIN;
        slot.bits[25:4] = rec[LANE7+:22];
        slot.length = 4 + count;
        for (int b = 0; b < count; b++) slot.bits[8*(4+b)+:8] = rec[8*b+:8];
      end
    endcase
    return slot;
  endfunction

  // Layout encoding of a record, the reference for the microcode model
  function automatic slot_image_t encode_layout(int set, ura_fec_e fec, ura_chan_e chan,
                                                ura_rec_image_t rec);
    bit dense;
    dense = (set == SET_DENSE);
    if (set == SET_SEQ) begin
      case (chan)
        URA_CHAN_AR, URA_CHAN_AW: return encode_addr_seq(chan, URA_ADDR_REC_BITS'(rec));
        URA_CHAN_MSG: return encode_msg_dense(URA_MSG_REC_BITS'(rec));
        default: return encode_layout(SET_DEFAULT, fec, chan, rec);
      endcase
    end
    case (chan)
      URA_CHAN_AR, URA_CHAN_AW:
      return dense ? encode_addr_dense(chan, URA_ADDR_REC_BITS'(rec)) :
          encode_addr(chan, URA_ADDR_REC_BITS'(rec));
      URA_CHAN_W: return dense ? encode_w_dense(URA_W_REC_BITS'(rec)) : encode_w(URA_W_REC_BITS'(rec));
      URA_CHAN_R: return encode_r(URA_R_REC_BITS'(rec));
      URA_CHAN_B: return encode_b(URA_B_REC_BITS'(rec));
      URA_CHAN_MSG:
      return dense ? encode_msg_dense(URA_MSG_REC_BITS'(rec)) : encode_msg(URA_MSG_REC_BITS'(rec));
      default: return encode_chunk(rec, fec);
    endcase
  endfunction

  // Legal records as the port front ends make them, nothing above the record bits
  function automatic ura_rec_image_t random_record(ura_chan_e chan, ura_fec_e fec, int kind);
    ura_rec_image_t image;
    ura_addr_rec_t address;
    ura_w_rec_t write;
    ura_r_rec_t read;
    ura_b_rec_t response;
    ura_msg_rec_t message;
    ura_strm_rec_t chunk;
    int bytes, count;
    image = '0;
    case (chan)
      URA_CHAN_AR, URA_CHAN_AW: begin
        address.addr = {$urandom, $urandom};
        address.attr = {5'($urandom), $urandom};
        if ($urandom_range(0, 1) == 0) begin
          address.addr[63:32] = '0;
          address.attr.qos = '0;
          address.attr.region = '0;
          if ($urandom_range(0, 3) == 0) address.attr.region = 4'd1 << $urandom_range(0, 3);
          if ($urandom_range(0, 3) == 0) address.attr.qos = 4'hF;
        end
        image = URA_REC_BITS'(address);
      end
      URA_CHAN_W: begin
        write.data = {$urandom, $urandom, $urandom, $urandom};
        write.last = 1'($urandom);
        write.strb_n = ($urandom_range(0, 1) == 0) ? '0 : 16'($urandom_range(1, 65535));
        image = URA_REC_BITS'(write);
      end
      URA_CHAN_R: begin
        read.data = {$urandom, $urandom, $urandom, $urandom};
        read.id = 8'($urandom);
        read.resp = 2'($urandom);
        read.last = 1'($urandom);
        image = URA_REC_BITS'(read);
      end
      URA_CHAN_B: begin
        response.id = 8'($urandom);
        response.resp = 2'($urandom);
        image = URA_REC_BITS'(response);
      end
      URA_CHAN_MSG: begin
        message.data = {$urandom, $urandom};
        if ($urandom_range(0, 1) == 0) message.data[63:32] = '0;
        image = URA_REC_BITS'(message);
      end
      default: begin
        chunk = '0;
        case (chunk_e'(kind))
          CHUNK_MID: bytes = ura_payload_bytes(fec) - 1;
          CHUNK_FIRST: begin
            chunk.sop = 1'b1;
            bytes = ura_payload_bytes(fec) - 2;
          end
          CHUNK_LAST: begin
            chunk.eop = 1'b1;
            count = ($urandom_range(0, 3) == 0) ? int'($urandom_range(ura_payload_bytes(fec) - 6,
                                                                      ura_payload_bytes(fec) - 3)) :
                int'($urandom_range(1, ura_payload_bytes(fec) - 3));
            chunk.count = 6'(count);
            bytes = count;
          end
          default: begin
            count = ($urandom_range(0, 3) == 0) ? int'($urandom_range(ura_payload_bytes(fec) - 6,
                                                                      ura_payload_bytes(fec) - 4)) :
                int'($urandom_range(1, ura_payload_bytes(fec) - 4));
            chunk.count = 6'(count);
            chunk.sop = 1'($urandom);
            chunk.eop = chunk.sop ? 1'($urandom) : 1'b0;
            chunk.split = chunk.sop ? 6'($urandom_range(0, count - 1)) : '0;
            bytes = count;
          end
        endcase
        for (int b = 0; b < bytes; b++) chunk.data[8*b+:8] = 8'($urandom);
        image = URA_REC_BITS'(chunk);
      end
    endcase
    return image;
  endfunction

  // Parser table model
  function automatic ura_prs_entry_t table_entry(ura_chan_e chan, int len_base, int len_offset,
                                                 int len_width);
    ura_prs_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.chan = chan;
    entry.len_base = 6'(len_base);
    entry.len_offset = 9'(len_offset);
    entry.len_width = 3'(len_width);
    return entry;
  endfunction

  function automatic ura_prs_entry_t table_field(ura_prs_entry_t entry, int field, int offset,
                                                 int width);
    entry.field[field].en = 1'b1;
    entry.field[field].offset = 9'(offset);
    entry.field[field].width_m1 = 6'(width - 1);
    return entry;
  endfunction

  function automatic ura_prs_entry_t chunk_fields(ura_prs_entry_t entry, int start_bit, int bytes);
    for (int lane = 0; lane < 7 && 8 * lane < bytes; lane++) begin
      entry = table_field(entry, lane, start_bit + 64 * lane,
                          8 * ((bytes - 8 * lane > 8) ? 8 : bytes - 8 * lane));
    end
    return entry;
  endfunction

  // Default table of the interface specification, and the dense entries of the formatter notes
  function automatic ura_prs_table_t base_table(int set, ura_fec_e fec);
    ura_prs_table_t table_bits;
    int payload;
    payload = ura_payload_bytes(fec);
    table_bits = '0;
    table_bits[URA_SLOT_AR] = table_field(table_field(table_entry(URA_CHAN_AR, 14, 0, 0), 0, 8, 64), 1, 72, 37);
    table_bits[URA_SLOT_AW] = table_field(table_field(table_entry(URA_CHAN_AW, 14, 0, 0), 0, 8, 64), 1, 72, 37);
    table_bits[URA_SLOT_W_FULL] = table_field(table_field(table_field(table_entry(URA_CHAN_W, 18, 0, 0), 0, 8,
                                                                     64), 1, 72, 64), 2, 136, 1);
    table_bits[URA_SLOT_W_PART] = table_field(table_field(table_field(table_entry(URA_CHAN_W, 19, 0, 0), 0, 24,
                                                                     64), 1, 88, 64), 2, 4, 17);
    table_bits[URA_SLOT_R] = table_field(table_field(table_field(table_entry(URA_CHAN_R, 18, 0, 0), 0, 16, 64),
                                                     1, 80, 64), 2, 4, 11);
    table_bits[URA_SLOT_B] = table_field(table_entry(URA_CHAN_B, 2, 0, 0), 0, 4, 10);
    table_bits[URA_SLOT_MSG] = table_field(table_entry(URA_CHAN_MSG, 9, 0, 0), 0, 8, 64);
    table_bits[URA_SLOT_STRM_MID] = chunk_fields(table_entry(URA_CHAN_STRM, payload, 0, 0), 8, payload - 1);
    if (payload - 1 > 56) begin
      table_bits[URA_SLOT_STRM_MID] = table_field(table_bits[URA_SLOT_STRM_MID], 7, 8 + 448, 8);
    end
    table_bits[URA_SLOT_STRM_FIRST] = table_field(
        chunk_fields(table_entry(URA_CHAN_STRM, payload, 0, 0), 16, payload - 2), 7, 4, 9);
    table_bits[URA_SLOT_STRM_LAST] = table_field(
        chunk_fields(table_entry(URA_CHAN_STRM, 3, 14, 6), 24, payload - 3), 7, 4, 16);
    table_bits[URA_SLOT_STRM_JOIN] = table_field(
        chunk_fields(table_entry(URA_CHAN_STRM, 4, 14, 6), 32, payload - 4), 7, 4, 22);
    if (set == SET_DENSE) begin
      table_bits[URA_SLOT_W_FULL] = table_field(table_field(table_field(table_entry(URA_CHAN_W, 17, 0, 0), 0, 8,
                                                                       64), 1, 72, 64), 2, 4, 1);
      table_bits[URA_SLOT_MSG] = table_field(table_entry(URA_CHAN_MSG, 5, 4, 3), 0, 8, 64);
      table_bits[SLOT_AR_SHORT] = table_field(table_field(table_entry(URA_CHAN_AR, 9, 0, 0), 0, 40, 32), 1, 4, 29);
      table_bits[SLOT_AW_SHORT] = table_field(table_field(table_entry(URA_CHAN_AW, 9, 0, 0), 0, 40, 32), 1, 4, 29);
    end
    if (set == SET_SEQ) begin
      table_bits[URA_SLOT_AR].len_base = 6'd16;
      table_bits[URA_SLOT_AW].len_base = 6'd16;
      table_bits[URA_SLOT_MSG] = table_field(table_entry(URA_CHAN_MSG, 5, 4, 3), 0, 8, 64);
    end
    return table_bits;
  endfunction

  // Table of a random image: the slot lengths of the image, a channel for
  // every type and random fields, some of them past the slot end
  function automatic ura_prs_table_t random_table(int unsigned image_seed, ura_fec_e fec);
    ura_prs_table_t table_bits;
    int length, width;
    table_bits = '0;
    for (int slot_type = 1; slot_type <= 13; slot_type++) begin
      length = random_length(image_seed, (fec == URA_FEC_SSC3) ? 0 : 1, slot_type);
      table_bits[slot_type] = table_entry(ura_chan_e'((slot_type - 1) % URA_NUM_CHAN), length, 0, 0);
      for (int field = 0; field < URA_REC_FIELDS; field++) begin
        if ($urandom_range(0, 3) == 0) continue;
        width = $urandom_range(1, 64);
        table_bits[slot_type] = table_field(table_bits[slot_type], field,
                                            $urandom_range(0, 8 * length - 1), width);
      end
    end
    return table_bits;
  endfunction

  // Random legal variant: both states get every entry, the length may come from
  // the type nibble, fields may be narrowed or dropped, and the next state is random.
  // Returns the number of entries whose records no longer equal the input.
  function automatic ura_prs_table_t variant_table(ura_prs_table_t base, output int lossy);
    ura_prs_table_t table_bits;
    ura_prs_entry_t entry;
    int field;
    table_bits = '0;
    lossy = 0;
    for (int state = 0; state < 2; state++) begin
      for (int slot_type = 1; slot_type < 16; slot_type++) begin
        entry = base[slot_type];
        if (!entry.valid) continue;
        if (entry.len_width == 0 && int'(entry.len_base) > slot_type && $urandom_range(0, 2) == 0) begin
          entry.len_base = entry.len_base - 6'(slot_type);
          entry.len_offset = '0;
          entry.len_width = 3'd4;
        end
        if ($urandom_range(0, 4) == 0) begin
          field = $urandom_range(0, 7);
          if (entry.field[field].en) begin
            if ($urandom_range(0, 1) == 0) entry.field[field].en = 1'b0;
            else entry.field[field].width_m1 = 6'($urandom_range(0, int'(entry.field[field].width_m1)));
            lossy++;
          end
        end
        entry.next_state = 1'($urandom);
        table_bits[16*state+slot_type] = entry;
      end
    end
    return table_bits;
  endfunction

  // Parser model of one slot: length, record and next state, or an error
  typedef struct {
    bit bad_slot;
    bit bad_length;
    int length;
    ura_chan_e chan;
    ura_rec_image_t rec;
    bit next_state;
  } parse_result_t;

  function automatic parse_result_t parse_slot(ura_prs_table_t table_bits, bit state,
                                               slot_image_t slot, ura_fec_e fec);
    parse_result_t result;
    ura_prs_entry_t entry;
    int position;
    result.bad_slot = 0;
    result.bad_length = 0;
    result.length = 0;
    result.chan = URA_CHAN_AR;
    result.next_state = 0;
    result.rec = '0;
    entry = table_bits[{state, slot.bits[3:0]}];
    if (!entry.valid) begin
      result.bad_slot = 1;
      return result;
    end
    result.length = int'(entry.len_base);
    if (entry.len_width != 0) begin
      result.length += int'(slot.bits[entry.len_offset+:8] & ((8'd1 << entry.len_width) - 8'd1));
    end
    if (result.length == 0 || result.length > int'(ura_payload_bytes(fec))) begin
      result.bad_length = 1;
      return result;
    end
    for (int k = 0; k < URA_REC_FIELDS; k++) begin
      if (!entry.field[k].en) continue;
      for (int b = 0; b <= int'(entry.field[k].width_m1); b++) begin
        position = int'(entry.field[k].offset) + b;
        if (position < 8 * result.length) result.rec[64*k+b] = slot.bits[position];
      end
    end
    result.chan = entry.chan;
    result.next_state = entry.next_state;
    return result;
  endfunction

  function automatic string hex_bytes(logic [URA_PAYLOAD_BITS-1:0] bits, int length);
    string text;
    text = "";
    for (int i = 0; i < length; i++) text = {text, $sformatf("%02x", bits[8*i+:8])};
    return text;
  endfunction

endpackage
