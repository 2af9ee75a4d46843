// Formatter unit testbench
module tb_fmt;
  import ura_pkg::*;

  typedef enum int {
    KIND_AR,
    KIND_AW,
    KIND_W_FULL,
    KIND_W_PART,
    KIND_R,
    KIND_B,
    KIND_MSG,
    KIND_STRM_FIRST,
    KIND_STRM_MID,
    KIND_STRM_LAST,
    KIND_STRM_FULL,
    KIND_COUNT
  } kind_e;

  typedef enum int {
    TAKE_NEVER,
    TAKE_ALWAYS,
    TAKE_RANDOM,
    TAKE_EVERY,
    TAKE_WHEN_FULL
  } take_mode_e;

  typedef enum int {
    MSG_RANDOM,
    MSG_LONG,
    MSG_SHORT
  } msg_form_e;

  typedef byte unsigned bytes_t[];

  localparam int unsigned MAX_CYCLES = 600000;
  localparam int unsigned ALL_KINDS = (1 << KIND_COUNT) - 1;
  localparam int unsigned STRM_KINDS = (1 << KIND_STRM_FIRST) | (1 << KIND_STRM_MID) |
      (1 << KIND_STRM_LAST) | (1 << KIND_STRM_FULL);
  localparam int unsigned OFFSET_KINDS = 5;
  localparam int unsigned NUM_SETS = 2;
  localparam int unsigned ROM_SETS = 3;

  // Plain flits that may leave after credit is due, the flits the window has
  // already opened ahead of the one that takes the block
  localparam int unsigned CREDIT_LAG_MAX = 3;

  logic clk;
  logic rst_n;
  logic vc_fmt_valid_t1;
  ura_chan_e vc_fmt_chan_t1;
  ura_rec_image_t vc_fmt_rec_t1;
  logic fmt_vc_ready_t1;
  logic fmt_rty_valid_t3;
  ura_payload_t fmt_rty_payload_t3;
  logic fmt_rty_credit_t3;
  logic rty_fmt_take_t3;
  logic rty_fmt_credit_due;
  ura_fec_e lan_all_fec_mode;
  logic lan_all_down;

  // One formatter per format set, the other one held down
  bit dense;
  logic default_down;
  logic dense_down;
  logic default_ready;
  logic dense_ready;
  logic default_valid;
  logic dense_valid;
  ura_payload_t default_payload;
  ura_payload_t dense_payload;
  logic default_credit;
  logic dense_credit;
  ura_fmt_evt_t default_evt;
  ura_fmt_evt_t dense_evt;

  assign default_down = lan_all_down || dense;
  assign dense_down = lan_all_down || !dense;
  assign fmt_vc_ready_t1 = dense ? dense_ready : default_ready;
  assign fmt_rty_valid_t3 = dense ? dense_valid : default_valid;
  assign fmt_rty_payload_t3 = dense ? dense_payload : default_payload;
  assign fmt_rty_credit_t3 = dense ? dense_credit : default_credit;

  ura_fmt dut (
      .clk(clk),
      .rst_n(rst_n),
      .vc_fmt_valid_t1(vc_fmt_valid_t1),
      .vc_fmt_chan_t1(vc_fmt_chan_t1),
      .vc_fmt_rec_t1(vc_fmt_rec_t1),
      .fmt_vc_ready_t1(default_ready),
      .fmt_rty_valid_t3(default_valid),
      .fmt_rty_payload_t3(default_payload),
      .fmt_rty_credit_t3(default_credit),
      .rty_fmt_take_t3(rty_fmt_take_t3),
      .rty_fmt_credit_due(rty_fmt_credit_due),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(default_down),
      .fmt_csr_evt(default_evt)
  );

  ura_fmt #(
      .FORMAT(ura_fmt_rom_pkg::FMT_SET_DENSE)
  ) dut_dense (
      .clk(clk),
      .rst_n(rst_n),
      .vc_fmt_valid_t1(vc_fmt_valid_t1),
      .vc_fmt_chan_t1(vc_fmt_chan_t1),
      .vc_fmt_rec_t1(vc_fmt_rec_t1),
      .fmt_vc_ready_t1(dense_ready),
      .fmt_rty_valid_t3(dense_valid),
      .fmt_rty_payload_t3(dense_payload),
      .fmt_rty_credit_t3(dense_credit),
      .rty_fmt_take_t3(rty_fmt_take_t3),
      .rty_fmt_credit_due(rty_fmt_credit_due),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(dense_down),
      .fmt_csr_evt(dense_evt)
  );

  // Execute stage on its own, for the field ops the programs do not reach
  ura_fmt_rom_pkg::fmt_word_t unit_word;
  logic [8:0] unit_rotate;
  logic [5:0] unit_bulk_rotate;
  ura_rec_image_t unit_rec;
  logic [6:0] unit_start_len;
  logic [6:0] unit_bulk_len;
  logic [6:0] unit_len_bound;
  logic unit_count_nonzero;
  logic [63:0] unit_acc;
  logic [6:0] unit_open_len;
  ura_fec_e unit_fec;
  logic unit_taken;
  logic [63:0] unit_acc_next;
  logic [6:0] unit_slot_len;
  ura_payload_t unit_slot_image;
  logic unit_overrun;

  ura_fmt_slot u_field_unit (
      .word(unit_word),
      .rotate(unit_rotate),
      .bulk_rotate(unit_bulk_rotate),
      .rec(unit_rec),
      .start_len(unit_start_len),
      .bulk_len(unit_bulk_len),
      .len_bound(unit_len_bound),
      .count_nonzero(unit_count_nonzero),
      .acc(unit_acc),
      .open_slot_len(unit_open_len),
      .fec_mode(unit_fec),
      .taken(unit_taken),
      .acc_next(unit_acc_next),
      .slot_len(unit_slot_len),
      .slot_image(unit_slot_image),
      .overrun(unit_overrun)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Run state
  int unsigned seed;
  int unsigned checks;
  int unsigned errors;
  int unsigned cycle;

  // Stimulus settings
  bit stim_random;
  int unsigned stim_valid_pct;
  int unsigned stim_kind_mask;
  bit stim_junk;
  bit force_count;
  bit addr_short;
  msg_form_e msg_form;
  take_mode_e take_mode;
  int unsigned take_pct;
  int unsigned take_period;
  bit credit_model;
  int unsigned credit_gap;
  int unsigned credit_interval;
  int unsigned credit_run;
  kind_e directed_kinds[$];

  // Scoreboard
  byte unsigned expected_bytes[$];
  kind_e expected_kinds[$];
  int unsigned expected_lens[$];
  int unsigned slot_left;
  kind_e slot_kind;
  int unsigned slot_len;
  int unsigned slot_offset;
  kind_e pending_kind;
  int unsigned pending_len;

  // Counters and coverage
  int unsigned accepted;
  int unsigned handed;
  int unsigned slots_seen;
  int unsigned credit_flits;
  int unsigned credit_straddles;
  int unsigned branch_slots;
  int unsigned long_chunks;
  int unsigned room_holds;
  int unsigned rebuilt;
  int unsigned cross_inserts[2];
  int unsigned slots_in_flit;
  bit max_slot_offsets[NUM_SETS][2][OFFSET_KINDS][URA_PAYLOAD_MAX_BYTES];
  bit types_seen[NUM_SETS][16];
  bit one_slot_per_flit;

  // Byte stream around credit blocks
  bit full_flits;
  int unsigned pad_pending;
  int unsigned pad_flits;
  int unsigned pad_bytes;
  int unsigned due_run;
  int unsigned due_run_worst;

  // Parser table model, filled through the firmware calls
  bit prs_valid[16];
  int unsigned prs_chan[16];
  int unsigned prs_len_base[16];
  int unsigned prs_len_offset[16];
  int unsigned prs_len_width[16];
  bit prs_field_en[16][URA_REC_FIELDS];
  int unsigned prs_field_offset[16][URA_REC_FIELDS];
  int unsigned prs_field_width[16][URA_REC_FIELDS];

  function automatic int unsigned payload_len(ura_fec_e mode);
    return (mode == URA_FEC_SSC3) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;
  endfunction

  function automatic bit is_strm(kind_e kind);
    return STRM_KINDS[kind];
  endfunction

  function automatic int offset_kind(kind_e kind);
    case (kind)
      KIND_W_PART: return 0;
      KIND_STRM_FIRST: return 1;
      KIND_STRM_MID: return 2;
      KIND_STRM_LAST: return 3;
      KIND_STRM_FULL: return 4;
      default: return -1;
    endcase
  endfunction

  // Bit range of the field written by the field unit, for boundary coverage
  function automatic void insert_range(kind_e kind, output int first, output int last);
    first = 4;
    case (kind)
      KIND_AR, KIND_AW: begin
        first = dense ? 4 : 72;
        last  = dense ? 32 : 108;
      end
      KIND_W_PART: last = 20;
      KIND_R: last = 14;
      KIND_B: last = 13;
      KIND_STRM_FIRST: last = 12;
      KIND_STRM_LAST: last = 19;
      KIND_STRM_FULL: last = 25;
      default: begin
        first = -1;
        last  = -1;
      end
    endcase
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic ura_rec_image_t random_image();
    ura_rec_image_t image;
    for (int word = 0; word < URA_REC_BITS / 32; word++) image[32*word+:32] = $urandom;
    return image;
  endfunction

  // Parser table, written with the firmware calls of the formatter notes
  function automatic void ura_parse_slot(int slot_type, int chan, int len_base, int len_offset,
                                         int len_width, int next_state);
    check(next_state == 0, "table model has one state");
    prs_valid[slot_type] = 1'b1;
    prs_chan[slot_type] = chan;
    prs_len_base[slot_type] = len_base;
    prs_len_offset[slot_type] = len_offset;
    prs_len_width[slot_type] = len_width;
  endfunction

  function automatic void ura_parse_entry(int slot_type, int field, int offset, int width);
    prs_field_en[slot_type][field] = 1'b1;
    prs_field_offset[slot_type][field] = offset;
    prs_field_width[slot_type][field] = width;
  endfunction

  function automatic void parse_chunk_fields(int slot_type, int start_bit, int bytes);
    for (int lane = 0; lane < 7 && 8 * lane < bytes; lane++) begin
      ura_parse_entry(slot_type, lane, start_bit + 64 * lane,
                      (bytes - 8 * lane > 8) ? 64 : 8 * (bytes - 8 * lane));
    end
  endfunction

  function automatic void program_table(bit dense_set, ura_fec_e fec);
    int payload;
    payload = payload_len(fec);
    for (int entry = 0; entry < 16; entry++) begin
      prs_valid[entry] = 1'b0;
      for (int field = 0; field < URA_REC_FIELDS; field++) prs_field_en[entry][field] = 1'b0;
    end

    ura_parse_slot(int'(URA_SLOT_AR), int'(URA_CHAN_AR), 14, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_AR), 0, 8, 64);
    ura_parse_entry(int'(URA_SLOT_AR), 1, 72, 37);
    ura_parse_slot(int'(URA_SLOT_AW), int'(URA_CHAN_AW), 14, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_AW), 0, 8, 64);
    ura_parse_entry(int'(URA_SLOT_AW), 1, 72, 37);
    ura_parse_slot(int'(URA_SLOT_W_PART), int'(URA_CHAN_W), 19, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_W_PART), 0, 24, 64);
    ura_parse_entry(int'(URA_SLOT_W_PART), 1, 88, 64);
    ura_parse_entry(int'(URA_SLOT_W_PART), 2, 4, 17);
    ura_parse_slot(int'(URA_SLOT_R), int'(URA_CHAN_R), 18, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_R), 0, 16, 64);
    ura_parse_entry(int'(URA_SLOT_R), 1, 80, 64);
    ura_parse_entry(int'(URA_SLOT_R), 2, 4, 11);
    ura_parse_slot(int'(URA_SLOT_B), int'(URA_CHAN_B), 2, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_B), 0, 4, 10);

    ura_parse_slot(int'(URA_SLOT_STRM_MID), int'(URA_CHAN_STRM), payload, 0, 0, 0);
    parse_chunk_fields(int'(URA_SLOT_STRM_MID), 8, payload - 1);
    if (payload - 1 > 56) ura_parse_entry(int'(URA_SLOT_STRM_MID), 7, 8 + 448, 8);
    ura_parse_slot(int'(URA_SLOT_STRM_FIRST), int'(URA_CHAN_STRM), payload, 0, 0, 0);
    parse_chunk_fields(int'(URA_SLOT_STRM_FIRST), 16, payload - 2);
    ura_parse_entry(int'(URA_SLOT_STRM_FIRST), 7, 4, 9);
    ura_parse_slot(int'(URA_SLOT_STRM_LAST), int'(URA_CHAN_STRM), 3, 14, 6, 0);
    parse_chunk_fields(int'(URA_SLOT_STRM_LAST), 24, payload - 3);
    ura_parse_entry(int'(URA_SLOT_STRM_LAST), 7, 4, 16);
    ura_parse_slot(int'(URA_SLOT_STRM_JOIN), int'(URA_CHAN_STRM), 4, 14, 6, 0);
    parse_chunk_fields(int'(URA_SLOT_STRM_JOIN), 32, payload - 4);
    ura_parse_entry(int'(URA_SLOT_STRM_JOIN), 7, 4, 22);

    if (!dense_set) begin
      ura_parse_slot(int'(URA_SLOT_W_FULL), int'(URA_CHAN_W), 18, 0, 0, 0);
      ura_parse_entry(int'(URA_SLOT_W_FULL), 0, 8, 64);
      ura_parse_entry(int'(URA_SLOT_W_FULL), 1, 72, 64);
      ura_parse_entry(int'(URA_SLOT_W_FULL), 2, 136, 1);
      ura_parse_slot(int'(URA_SLOT_MSG), int'(URA_CHAN_MSG), 9, 0, 0, 0);
      ura_parse_entry(int'(URA_SLOT_MSG), 0, 8, 64);
    end else begin
      ura_parse_slot(12, int'(URA_CHAN_AR), 9, 0, 0, 0);
      ura_parse_entry(12, 0, 40, 32);
      ura_parse_entry(12, 1, 4, 29);
      ura_parse_slot(13, int'(URA_CHAN_AW), 9, 0, 0, 0);
      ura_parse_entry(13, 0, 40, 32);
      ura_parse_entry(13, 1, 4, 29);
      ura_parse_slot(int'(URA_SLOT_W_FULL), int'(URA_CHAN_W), 17, 0, 0, 0);
      ura_parse_entry(int'(URA_SLOT_W_FULL), 0, 8, 64);
      ura_parse_entry(int'(URA_SLOT_W_FULL), 1, 72, 64);
      ura_parse_entry(int'(URA_SLOT_W_FULL), 2, 4, 1);
      ura_parse_slot(int'(URA_SLOT_MSG), int'(URA_CHAN_MSG), 5, 4, 3, 0);
      ura_parse_entry(int'(URA_SLOT_MSG), 0, 8, 64);
    end
  endfunction

  // Record rebuilt from a slot the way the parser does it
  function automatic logic get_bit(bytes_t slot, int unsigned index);
    if (index >= 8 * slot.size()) return 1'b0;
    return slot[index/8][index%8];
  endfunction

  function automatic void parse_slot(bytes_t slot, ura_chan_e chan, ura_rec_image_t expected);
    int unsigned slot_type;
    int unsigned length;
    ura_rec_image_t image;
    slot_type = slot[0] & 8'h0F;
    types_seen[dense][slot_type] = 1'b1;
    check(prs_valid[slot_type], $sformatf("no table entry for slot type %0d", slot_type));
    check(prs_chan[slot_type] == chan, $sformatf("slot type %0d in the wrong channel", slot_type));
    length = prs_len_base[slot_type];
    for (int unsigned bit_index = 0; bit_index < prs_len_width[slot_type]; bit_index++) begin
      length += get_bit(slot, prs_len_offset[slot_type] + bit_index) << bit_index;
    end
    check(length == slot.size(), $sformatf(
          "slot type %0d of %0d bytes parses as %0d", slot_type, slot.size(), length));
    image = '0;
    for (int field = 0; field < URA_REC_FIELDS; field++) begin
      if (prs_field_en[slot_type][field]) begin
        for (
            int unsigned bit_index = 0; bit_index < prs_field_width[slot_type][field]; bit_index++
        ) begin
          image[64*field+bit_index] = get_bit(slot, prs_field_offset[slot_type][field] + bit_index);
        end
      end
    end
    rebuilt++;
    check(image == expected, $sformatf("slot type %0d does not rebuild its record", slot_type));
  endfunction

  // Slot encoder, written from the slot layout tables
  function automatic void put_bits(ref bytes_t slot, input int first, input int width,
                                   input logic [127:0] value);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      slot[(first+bit_index)/8][(first+bit_index)%8] = value[bit_index];
    end
  endfunction

  function automatic void put_chunk(ref bytes_t slot, input int first_byte, input int bytes,
                                    input ura_strm_rec_t rec);
    for (int index = 0; index < bytes; index++) begin
      slot[first_byte+index] = rec.data[8*index+:8];
    end
  endfunction

  function automatic void make_strm(kind_e kind, output ura_strm_rec_t rec,
                                    output ura_rec_image_t expected, output bytes_t slot);
    int unsigned payload;
    int unsigned count;
    int unsigned carried;
    logic [63:0] control;
    payload = payload_len(lan_all_fec_mode);
    rec = '0;
    for (int index = 0; index < URA_STRM_CHUNK_BYTES; index++) rec.data[8*index+:8] = 8'($urandom);

    case (kind)
      // The stream front end leaves byte 56 of a first chunk empty
      KIND_STRM_FIRST: begin
        rec.sop = 1'b1;
        rec.data[8*56+:8] = 8'h00;
      end
      KIND_STRM_LAST: begin
        count = payload - 3;
        if (!force_count) begin
          count = ($urandom_range(3) == 0) ? $urandom_range(payload - 6, payload - 3) :
              $urandom_range(1, payload - 3);
        end
        rec.eop   = 1'b1;
        rec.count = 6'(count);
      end
      KIND_STRM_FULL: begin
        count = payload - 4;
        if (!force_count) begin
          count = ($urandom_range(3) == 0) ? $urandom_range(payload - 7, payload - 4) :
              $urandom_range(1, payload - 4);
        end
        rec.count = 6'(count);
        case ($urandom_range(
            3
        ))
          0: begin
            rec.sop   = 1'b1;
            rec.split = 6'($urandom_range(1, count));
            rec.eop   = 1'($urandom);
          end
          1: begin
            rec.sop = 1'b1;
            rec.eop = 1'b1;
          end
          2: ;
          default: rec.sop = 1'b1;
        endcase
      end
      default: ;
    endcase
    if (lan_all_fec_mode == URA_FEC_NONE && rec.count >= 52) long_chunks++;

    control = 64'(URA_REC_BITS'(rec) >> 448);
    case (kind)
      KIND_STRM_FIRST: begin
        slot = new[payload];
        foreach (slot[i]) slot[i] = 8'h00;
        put_bits(slot, 0, 4, 128'(URA_SLOT_STRM_FIRST));
        put_bits(slot, 4, 9, 128'(control));
        put_chunk(slot, 2, payload - 2, rec);
        carried = payload - 2;
      end
      KIND_STRM_LAST: begin
        slot = new[3 + rec.count];
        foreach (slot[i]) slot[i] = 8'h00;
        put_bits(slot, 0, 4, 128'(URA_SLOT_STRM_LAST));
        put_bits(slot, 4, 16, 128'(control));
        put_chunk(slot, 3, rec.count, rec);
        carried = rec.count;
      end
      KIND_STRM_FULL: begin
        slot = new[4 + rec.count];
        foreach (slot[i]) slot[i] = 8'h00;
        put_bits(slot, 0, 4, 128'(URA_SLOT_STRM_JOIN));
        put_bits(slot, 4, 22, 128'(control));
        put_chunk(slot, 4, rec.count, rec);
        carried = rec.count;
      end
      default: begin
        slot = new[payload];
        foreach (slot[i]) slot[i] = 8'h00;
        put_bits(slot, 0, 4, 128'(URA_SLOT_STRM_MID));
        put_chunk(slot, 1, payload - 1, rec);
        carried = payload - 1;
      end
    endcase

    // Chunk bytes the slot does not carry rebuild as zero, byte 56 apart
    expected = URA_REC_BITS'(rec);
    for (int index = carried; index < URA_STRM_CHUNK_BYTES - 1; index++) begin
      expected[8*index+:8] = 8'h00;
    end
    if (kind == KIND_STRM_MID && carried < URA_STRM_CHUNK_BYTES) expected[8*56+:8] = 8'h00;
  endfunction

  function automatic void make_record(kind_e kind, bit junk, output ura_chan_e chan,
                                      output ura_rec_image_t image, output bytes_t slot);
    ura_addr_rec_t addr_rec;
    ura_w_rec_t w_rec;
    ura_r_rec_t r_rec;
    ura_b_rec_t b_rec;
    ura_msg_rec_t msg_rec;
    ura_strm_rec_t strm_rec;
    ura_rec_image_t noise;
    ura_rec_image_t expected;
    int unsigned used;

    noise = junk ? random_image() : '0;

    case (kind)
      KIND_AR, KIND_AW: begin
        addr_rec = '0;
        addr_rec.addr = random64();
        addr_rec.attr.id = 8'($urandom);
        addr_rec.attr.len = 8'($urandom);
        addr_rec.attr.size = 3'($urandom);
        addr_rec.attr.burst = 2'($urandom);
        addr_rec.attr.lock = 1'($urandom);
        addr_rec.attr.cache = 4'($urandom);
        addr_rec.attr.prot = 3'($urandom);
        addr_rec.attr.qos = 4'($urandom);
        addr_rec.attr.region = 4'($urandom);
        if (addr_short || $urandom_range(1) == 1) begin
          addr_rec.addr[63:32] = '0;
          if (addr_short || $urandom_range(1) == 1) begin
            addr_rec.attr.qos = '0;
            addr_rec.attr.region = '0;
          end
        end
        chan  = (kind == KIND_AR) ? URA_CHAN_AR : URA_CHAN_AW;
        used  = $bits(addr_rec);
        image = URA_REC_BITS'(addr_rec);
        if (dense && addr_rec.addr[63:32] == '0 && addr_rec.attr.qos == '0 &&
            addr_rec.attr.region == '0) begin
          slot = new[9];
          foreach (slot[i]) slot[i] = 8'h00;
          put_bits(slot, 0, 4, (kind == KIND_AR) ? 128'd12 : 128'd13);
          put_bits(slot, 4, 29, 128'(addr_rec.attr));
          put_bits(slot, 40, 32, 128'(addr_rec.addr));
        end else begin
          slot = new[14];
          foreach (slot[i]) slot[i] = 8'h00;
          put_bits(slot, 0, 4, (kind == KIND_AR) ? 128'(URA_SLOT_AR) : 128'(URA_SLOT_AW));
          put_bits(slot, 8, 64, 128'(addr_rec.addr));
          put_bits(slot, 72, 37, 128'(addr_rec.attr));
        end
      end
      KIND_W_FULL, KIND_W_PART: begin
        w_rec.data   = {random64(), random64()};
        w_rec.last   = 1'($urandom);
        w_rec.strb_n = '0;
        if (kind == KIND_W_PART) begin
          while (w_rec.strb_n == '0) w_rec.strb_n = 16'($urandom);
        end
        chan  = URA_CHAN_W;
        used  = $bits(w_rec);
        image = URA_REC_BITS'(w_rec);
        if (kind == KIND_W_FULL && dense) begin
          slot = new[17];
          foreach (slot[i]) slot[i] = 8'h00;
          put_bits(slot, 0, 4, 128'(URA_SLOT_W_FULL));
          put_bits(slot, 4, 1, 128'(w_rec.last));
          put_bits(slot, 8, 128, w_rec.data);
        end else if (kind == KIND_W_FULL) begin
          slot = new[18];
          foreach (slot[i]) slot[i] = 8'h00;
          put_bits(slot, 0, 4, 128'(URA_SLOT_W_FULL));
          put_bits(slot, 8, 128, w_rec.data);
          put_bits(slot, 136, 1, 128'(w_rec.last));
        end else begin
          slot = new[19];
          foreach (slot[i]) slot[i] = 8'h00;
          put_bits(slot, 0, 4, 128'(URA_SLOT_W_PART));
          put_bits(slot, 4, 17, 128'({w_rec.strb_n, w_rec.last}));
          put_bits(slot, 24, 128, w_rec.data);
        end
      end
      KIND_R: begin
        r_rec.data = {random64(), random64()};
        r_rec.id = 8'($urandom);
        r_rec.resp = 2'($urandom);
        r_rec.last = 1'($urandom);
        chan = URA_CHAN_R;
        used = $bits(r_rec);
        image = URA_REC_BITS'(r_rec);
        slot = new[18];
        foreach (slot[i]) slot[i] = 8'h00;
        put_bits(slot, 0, 4, 128'(URA_SLOT_R));
        put_bits(slot, 4, 11, 128'({r_rec.last, r_rec.resp, r_rec.id}));
        put_bits(slot, 16, 128, r_rec.data);
      end
      KIND_B: begin
        b_rec.id = 8'($urandom);
        b_rec.resp = 2'($urandom);
        chan = URA_CHAN_B;
        used = $bits(b_rec);
        image = URA_REC_BITS'(b_rec);
        slot = new[2];
        foreach (slot[i]) slot[i] = 8'h00;
        put_bits(slot, 0, 4, 128'(URA_SLOT_B));
        put_bits(slot, 4, 10, 128'({b_rec.resp, b_rec.id}));
      end
      KIND_MSG: begin
        msg_rec.data = random64();
        if (msg_form == MSG_SHORT || (msg_form == MSG_RANDOM && $urandom_range(1))) begin
          msg_rec.data[63:32] = '0;
        end else begin
          while (msg_rec.data[63:32] == '0) msg_rec.data[63:32] = $urandom;
        end
        chan  = URA_CHAN_MSG;
        used  = $bits(msg_rec);
        image = URA_REC_BITS'(msg_rec);
        slot  = new[(dense && msg_rec.data[63:32] == '0) ? 5 : 9];
        foreach (slot[i]) slot[i] = 8'h00;
        put_bits(slot, 0, 4, 128'(URA_SLOT_MSG));
        put_bits(slot, 8, 8 * (slot.size() - 1), 128'(msg_rec.data));
        if (dense && slot.size() == 9) put_bits(slot, 4, 3, 128'd4);
      end
      default: begin
        make_strm(kind, strm_rec, expected, slot);
        chan  = URA_CHAN_STRM;
        used  = $bits(strm_rec);
        image = URA_REC_BITS'(strm_rec);
      end
    endcase

    if (!is_strm(kind)) begin
      expected = '0;
      for (int bit_index = 0; bit_index < used; bit_index++) expected[bit_index] = image[bit_index];
    end
    parse_slot(slot, chan, expected);

    // Bits above the record struct carry noise that must never reach the slot
    for (int bit_index = used; bit_index < URA_REC_BITS; bit_index++) begin
      image[bit_index] = noise[bit_index];
    end
  endfunction

  function automatic kind_e random_kind(int unsigned mask);
    kind_e kind;
    do kind = kind_e'($urandom_range(KIND_COUNT - 1)); while (!mask[kind]);
    return kind;
  endfunction

  // Slot stream reconstruction from handed-over payloads
  function automatic void flush_scoreboard();
    expected_bytes.delete();
    expected_kinds.delete();
    expected_lens.delete();
    slot_left = 0;
  endfunction

  function automatic void start_slot(int unsigned offset, int unsigned length);
    int first;
    int last;
    int flit_bits;
    int index;
    slot_kind   = expected_kinds.pop_front();
    slot_len    = expected_lens.pop_front();
    slot_left   = slot_len;
    slot_offset = offset;
    slots_seen++;
    slots_in_flit++;
    if (slot_kind == KIND_W_PART) branch_slots++;
    index = offset_kind(slot_kind);
    if (index >= 0 && (slot_kind == KIND_W_PART || slot_len == length) && offset < length) begin
      max_slot_offsets[dense][lan_all_fec_mode][index][offset] = 1'b1;
    end
    insert_range(slot_kind, first, last);
    flit_bits = 8 * int'(length);
    if (first >= 0 && 8 * int'(offset) + first < flit_bits && 8 * int'(offset) + last >= flit_bits)
      cross_inserts[lan_all_fec_mode]++;
  endfunction

  function automatic void take_flit(ura_payload_t payload, bit credit);
    int unsigned length;
    int unsigned position;
    byte unsigned value;
    bit padding;
    bit continued;

    length = payload_len(lan_all_fec_mode);
    continued = (slot_left != 0);
    position = 0;
    padding = 1'b0;
    slots_in_flit = 0;
    handed++;

    for (int unsigned index = length; index < URA_PAYLOAD_MAX_BYTES; index++) begin
      check(payload[8*index+:8] == 8'h00, "payload past the FEC-on flit end is not zero");
    end
    // With records waiting, padding is only the few bytes a straddling slot
    // leaves ahead of a credit block it could not share a flit with
    if (pad_pending != 0) begin
      check(credit && expected_lens.size() != 0 && pad_pending < URA_CREDIT_BYTES &&
                expected_lens[0] > pad_pending &&
                expected_lens[0] + URA_CREDIT_BYTES > length + pad_pending,
            $sformatf("%0d padding bytes not followed by a credit flit that needs them",
                      pad_pending));
      pad_pending = 0;
    end

    if (credit) begin
      credit_flits++;
      check(payload[0+:8*URA_CREDIT_BYTES] == '0, "credit block not zero");
      position = URA_CREDIT_BYTES;
      if (slot_left != 0) credit_straddles++;
    end

    while (position < length) begin
      value = payload[8*position+:8];
      if (padding) begin
        check(value == 8'h00, $sformatf("padding byte %0d not zero", position));
      end else if (slot_left == 0 && value[3:0] == 4'(URA_SLOT_NOP)) begin
        padding = 1'b1;
        check(value == 8'h00, $sformatf("padding byte %0d not zero", position));
        if (full_flits) begin
          pad_pending = length - position;
          pad_flits++;
          pad_bytes += pad_pending;
        end
      end else begin
        if (slot_left == 0) begin
          if (expected_kinds.size() == 0) begin
            fail($sformatf("slot at byte %0d with none expected", position));
            return;
          end
          start_slot(position, length);
        end
        check(value == expected_bytes.pop_front(), $sformatf(
              "slot byte mismatch at flit byte %0d, kind %0d offset %0d",
              position,
              slot_kind,
              slot_offset
              ));
        slot_left--;
        if (continued && slot_left == 0) continued = 1'b0;
      end
      position++;
    end
    check(!continued, $sformatf("slot of kind %0d spans more than two flits", slot_kind));
  endfunction

  // Monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || lan_all_down) begin
      flush_scoreboard();
    end else begin
      if (fmt_rty_valid_t3 && rty_fmt_take_t3) begin
        take_flit(fmt_rty_payload_t3, fmt_rty_credit_t3);
        if (one_slot_per_flit) check(slots_in_flit == 1, "flit without exactly one slot");
        if (rty_fmt_credit_due && !fmt_rty_credit_t3) begin
          due_run++;
          if (due_run > due_run_worst) due_run_worst = due_run;
          check(due_run <= CREDIT_LAG_MAX, $sformatf(
                "%0d plain flits handed over while credit was due", due_run));
        end
      end
      if (!rty_fmt_credit_due || (fmt_rty_valid_t3 && rty_fmt_take_t3 && fmt_rty_credit_t3)) begin
        due_run = 0;
      end
      if (vc_fmt_valid_t1 && fmt_vc_ready_t1) accepted++;
    end
    if (rst_n) check(!default_evt.rom_overrun && !dense_evt.rom_overrun, "ROM overrun event");
    if ((dut.to_hold && !dut.exec_taken) || (dut_dense.to_hold && !dut_dense.exec_taken)) begin
      room_holds++;
    end
  end

  // Record source
  bytes_t pending_slot;
  bit first_access_pending;
  bit first_access_offered;
  kind_e first_access_kind;

  task automatic push_expected(kind_e kind, bytes_t slot);
    foreach (slot[i]) expected_bytes.push_back(slot[i]);
    expected_kinds.push_back(kind);
    expected_lens.push_back(slot.size());
  endtask

  always @(posedge clk) begin
    kind_e kind;
    ura_chan_e chan;
    ura_rec_image_t image;
    bytes_t slot;
    bit made;
    made = 1'b0;
    if (!rst_n || lan_all_down) begin
      // A record offered from the last cycle of reset or link down
      if (first_access_pending) begin
        make_record(first_access_kind, stim_junk, chan, image, slot);
        vc_fmt_valid_t1 <= 1'b1;
        vc_fmt_chan_t1 <= chan;
        vc_fmt_rec_t1 <= image;
        pending_kind <= first_access_kind;
        pending_slot = slot;
        first_access_pending = 1'b0;
        first_access_offered = 1'b1;
      end else if (!first_access_offered) begin
        vc_fmt_valid_t1 <= 1'b0;
      end
    end else begin
      if (first_access_offered) begin
        check(vc_fmt_valid_t1 && fmt_vc_ready_t1,
              "record not taken in the first cycle after reset");
        first_access_offered = 1'b0;
      end
      if (vc_fmt_valid_t1 && fmt_vc_ready_t1) begin
        push_expected(pending_kind, pending_slot);
      end
      if (!vc_fmt_valid_t1 || fmt_vc_ready_t1) begin
        vc_fmt_valid_t1 <= 1'b0;
        if (directed_kinds.size() != 0) begin
          kind = directed_kinds.pop_front();
          make_record(kind, stim_junk, chan, image, slot);
          made = 1'b1;
        end else if (stim_random && $urandom_range(99) < stim_valid_pct) begin
          kind = random_kind(stim_kind_mask);
          make_record(kind, stim_junk, chan, image, slot);
          made = 1'b1;
        end
        if (made) begin
          vc_fmt_valid_t1 <= 1'b1;
          vc_fmt_chan_t1 <= chan;
          vc_fmt_rec_t1 <= image;
          pending_kind <= kind;
          pending_slot = slot;
        end
      end
    end
  end

  // Retry side. The offset cases take the front as soon as it is full.
  int unsigned take_count;
  int unsigned credit_wait;
  logic take_q;
  logic [7:0] fill_level;

  assign fill_level = dense ? dut_dense.u_pack.fill_q : dut.u_pack.fill_q;
  assign rty_fmt_take_t3 = (take_mode == TAKE_WHEN_FULL) ? (fill_level >= 8'(payload_len(
      lan_all_fec_mode
  ))) : take_q;

  always @(posedge clk) begin
    bit take;
    take_count <= take_count + 1;
    case (take_mode)
      TAKE_ALWAYS: take = 1'b1;
      TAKE_RANDOM: take = ($urandom_range(99) < take_pct);
      TAKE_EVERY: take = (take_count % take_period == 0);
      default: take = 1'b0;
    endcase
    take_q <= take;

    // Credit due stays high until a credit flit leaves, then rests. With an
    // interval it rises after that many flits without a block, as in retry.
    if (!credit_model) begin
      rty_fmt_credit_due <= 1'b0;
    end else if (credit_interval != 0) begin
      if (fmt_rty_valid_t3 && rty_fmt_take_t3 && fmt_rty_credit_t3) begin
        rty_fmt_credit_due <= 1'b0;
        credit_run <= 0;
      end else if (fmt_rty_valid_t3 && rty_fmt_take_t3) begin
        credit_run <= credit_run + 1;
        if (credit_run + 1 >= credit_interval) rty_fmt_credit_due <= 1'b1;
      end
    end else if (rty_fmt_credit_due && fmt_rty_valid_t3 && rty_fmt_take_t3 && fmt_rty_credit_t3) begin
      rty_fmt_credit_due <= 1'b0;
      credit_wait <= $urandom_range(credit_gap);
    end else if (!rty_fmt_credit_due) begin
      if (credit_wait == 0) rty_fmt_credit_due <= 1'b1;
      else credit_wait <= credit_wait - 1;
    end
  end

  // Directed helpers
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    take_mode_e  saved;
    int unsigned wait_count;
    saved = take_mode;
    stim_random = 1'b0;
    wait (directed_kinds.size() == 0);
    wait_cycles(6);
    take_mode  = TAKE_ALWAYS;
    wait_count = 0;
    while ((expected_kinds.size() != 0 || slot_left != 0 || fmt_rty_valid_t3) && wait_count < 60) begin
      @(posedge clk);
      wait_count++;
    end
    wait_cycles(2);
    check(expected_kinds.size() == 0 && slot_left == 0, $sformatf(
          "%0d slots never handed over, set %0d FEC mode %0d",
          expected_kinds.size(),
          dense,
          lan_all_fec_mode
          ));
    take_mode = saved;
  endtask

  // The encoder and table follow the new mode from the first record on
  task automatic link_down(ura_fec_e mode, bit dense_set);
    @(posedge clk);
    lan_all_down <= 1'b1;
    wait_cycles(1 + $urandom_range(2));
    lan_all_fec_mode = mode;
    dense = dense_set;
    program_table(dense_set, mode);
    first_access_kind = random_kind(stim_kind_mask);
    first_access_pending = 1'b1;
    @(posedge clk);
    lan_all_down <= 1'b0;
  endtask

  // Fillers of 2 and 9 bytes that add up to a given length
  function automatic void queue_fill(int unsigned length);
    int unsigned msgs;
    msgs = (length % 2 == 1) ? 1 : 0;
    for (int i = 0; i < msgs; i++) directed_kinds.push_back(KIND_MSG);
    for (int unsigned i = 0; i < (length - 9 * msgs) / 2; i++) directed_kinds.push_back(KIND_B);
  endfunction

  // Every program is one word, so its slot reaches the front flit two cycles
  // after the handshake
  task automatic latency_case(kind_e kind);
    int unsigned wait_count;
    take_mode = TAKE_NEVER;
    directed_kinds.push_back(kind);
    @(posedge clk);
    while (!(vc_fmt_valid_t1 && fmt_vc_ready_t1)) @(posedge clk);
    @(posedge clk);
    check(!fmt_rty_valid_t3, "front valid one cycle after dispatch");
    @(posedge clk);
    wait_count = 0;
    while (!fmt_rty_valid_t3 && wait_count < 8) begin
      @(posedge clk);
      wait_count++;
    end
    check(fmt_rty_valid_t3 && wait_count == 0, $sformatf(
          "set %0d kind %0d slot of %0d bytes valid %0d cycles after t3, expected 0", dense, kind,
          expected_lens[$], wait_count));
    take_mode = TAKE_ALWAYS;
    wait_cycles(3);
    check(expected_kinds.size() == 0, "latency slot not handed over");
  endtask

  // One record a cycle with a take every cycle
  task automatic throughput_case(int unsigned length);
    int unsigned accepted_start;
    int unsigned handed_start;
    int unsigned ready_low;
    take_mode = TAKE_ALWAYS;
    credit_model = 1'b0;
    stim_kind_mask = ALL_KINDS;
    stim_valid_pct = 100;
    stim_random = 1'b1;
    wait_cycles(6);
    accepted_start = accepted;
    handed_start = handed;
    ready_low = 0;
    one_slot_per_flit = 1'b1;
    for (int unsigned i = 0; i < length; i++) begin
      @(posedge clk);
      if (!fmt_vc_ready_t1) ready_low++;
    end
    one_slot_per_flit = 1'b0;
    check(ready_low == 0, $sformatf("ready low in %0d of %0d cycles", ready_low, length));
    check(accepted - accepted_start == length, "fewer records than cycles");
    check(handed - handed_start == length, "fewer flits than cycles");
    stim_random = 1'b0;
    stim_kind_mask = ALL_KINDS;
    drain();
  endtask

  // Back-to-back chunks as the stream front end sends them: a first or a
  // full-control chunk, 19 middle chunks and now and then a last chunk
  task automatic strm_throughput_case(int unsigned packets, int unsigned interval);
    int unsigned records;
    int unsigned taken;
    int unsigned handed_start;
    int unsigned offered;
    int unsigned stalled;
    int unsigned cycles;
    take_mode = TAKE_ALWAYS;
    credit_model = (interval != 0);
    credit_interval = interval;
    stim_random = 1'b0;
    wait_cycles(6);
    records = 0;
    for (int unsigned packet = 0; packet < packets; packet++) begin
      directed_kinds.push_back((packet % 3 == 0) ? KIND_STRM_FIRST : KIND_STRM_FULL);
      repeat (19) directed_kinds.push_back(KIND_STRM_MID);
      records += 20;
      if ($urandom_range(99) < 35) begin
        directed_kinds.push_back(KIND_STRM_LAST);
        records++;
      end
    end
    handed_start = handed;
    taken = 0;
    offered = 0;
    stalled = 0;
    @(posedge clk);
    while (!vc_fmt_valid_t1) @(posedge clk);
    one_slot_per_flit = (interval == 0);
    while (taken < records) begin
      if (vc_fmt_valid_t1) begin
        offered++;
        if (fmt_vc_ready_t1) taken++;
        else stalled++;
      end
      @(posedge clk);
    end
    cycles = offered;
    wait_cycles(2);
    one_slot_per_flit = 1'b0;
    $display(
        "set %0d FEC mode %0d credit interval %0d: %0d chunk records in %0d cycles, %0d.%03d a cycle",
        dense, lan_all_fec_mode, interval, records, cycles, records / cycles,
        (1000 * records / cycles) % 1000);

    // Credit blocks are measured only, the stream alone must not stall
    if (interval == 0) begin
      check(stalled == 0, $sformatf("chunk stream stalled in %0d of %0d cycles", stalled, cycles));
      check(handed - handed_start == records, "chunk stream flits differ from records");
    end
    credit_model = 1'b0;
    credit_interval = 0;
    drain();
  endtask

  // Full chunks only, so the link is the bottleneck, taking a flit every
  // period cycles. Every flit handed over must be full. With a take every
  // cycle, the records refused must not exceed the bytes that blocks and
  // their padding took.
  task automatic strm_saturated_case(int unsigned packets, int unsigned interval,
                                     int unsigned period);
    int unsigned records;
    int unsigned taken;
    int unsigned offered;
    int unsigned stalled;
    int unsigned flits;
    int unsigned blocks;
    int unsigned handed_start;
    int unsigned credit_start;
    int unsigned pad_start;
    int unsigned lost;
    int unsigned capacity;
    take_mode = (period == 1) ? TAKE_ALWAYS : TAKE_EVERY;
    take_period = period;
    credit_model = (interval != 0);
    credit_interval = interval;
    credit_run = 0;
    stim_random = 1'b0;
    wait_cycles(6);
    records = 0;
    for (int unsigned packet = 0; packet < packets; packet++) begin
      directed_kinds.push_back(KIND_STRM_FIRST);
      repeat (19) directed_kinds.push_back(KIND_STRM_MID);
      records += 20;
    end
    handed_start = handed;
    credit_start = credit_flits;
    pad_start = pad_bytes;
    taken = 0;
    offered = 0;
    stalled = 0;
    @(posedge clk);
    while (!vc_fmt_valid_t1) @(posedge clk);
    full_flits = 1'b1;
    one_slot_per_flit = (interval == 0);
    while (taken < records) begin
      if (vc_fmt_valid_t1) begin
        offered++;
        if (fmt_vc_ready_t1) taken++;
        else stalled++;
      end
      @(posedge clk);
    end
    full_flits = 1'b0;
    one_slot_per_flit = 1'b0;
    wait_cycles(1);
    pad_pending = 0;
    flits = handed - handed_start;
    blocks = credit_flits - credit_start;
    lost = URA_CREDIT_BYTES * blocks + pad_bytes - pad_start;
    capacity = flits * payload_len(lan_all_fec_mode);
    $display(
        "set %0d FEC mode %0d credit interval %0d take period %0d, full chunks: %0d records in %0d cycles, %0d blocks, %0d padding bytes, slots fill %0d.%03d of the payload",
        dense, lan_all_fec_mode, interval, period, records, offered, blocks, pad_bytes - pad_start,
        (capacity - lost) / capacity, (1000 * (capacity - lost) / capacity) % 1000);

    // A refused record costs one payload of input, and the window can hold
    // up to four flits at the end of the run
    if (period == 1) begin
      check(stalled * payload_len(lan_all_fec_mode) <= lost + 4 * payload_len(lan_all_fec_mode),
            $sformatf("%0d records refused for %0d bytes of blocks and padding", stalled, lost));
    end
    if (interval == 0 && period == 1) begin
      check(stalled == 0, $sformatf("chunk stream stalled in %0d of %0d cycles", stalled, offered));
    end else begin
      check(blocks * (interval + CREDIT_LAG_MAX + 1) >= flits - interval,
            $sformatf("%0d blocks in %0d flits", blocks, flits));
    end
    credit_model = 1'b0;
    credit_interval = 0;
    drain();
  endtask

  // The longest slot of a kind at a given payload offset
  task automatic offset_case(kind_e kind, int unsigned offset);
    int unsigned length;
    length = payload_len(lan_all_fec_mode);
    take_mode = TAKE_WHEN_FULL;
    force_count = 1'b1;
    msg_form = MSG_LONG;
    if (offset % 2 == 0 || offset >= 9) queue_fill(offset);
    else queue_fill(offset + length);
    directed_kinds.push_back(kind);
    directed_kinds.push_back(KIND_B);
    wait (directed_kinds.size() == 0);
    wait_cycles(4);
    drain();
    force_count = 1'b0;
    msg_form = MSG_RANDOM;
  endtask

  task automatic random_phase(int unsigned length);
    stim_random = 1'b1;
    stim_kind_mask = ALL_KINDS;
    for (int unsigned block = 0; block < length / 200; block++) begin
      stim_valid_pct = $urandom_range(20, 100);
      stim_junk = 1'($urandom);
      credit_model = ($urandom_range(3) != 0);
      credit_gap = $urandom_range(30);
      if ($urandom_range(3) == 0) stim_kind_mask = STRM_KINDS;
      else stim_kind_mask = ALL_KINDS;
      case ($urandom_range(
          4
      ))
        0: take_mode = TAKE_ALWAYS;
        1: begin
          take_mode   = TAKE_EVERY;
          take_period = 2;
        end
        2: begin
          take_mode   = TAKE_EVERY;
          take_period = 4;
        end
        default: begin
          take_mode = TAKE_RANDOM;
          take_pct  = $urandom_range(10, 90);
        end
      endcase
      wait_cycles(200);
    end
    stim_kind_mask = ALL_KINDS;
    drain();
  endtask

  // ROM walk along every program path from every entry point. The count a
  // length can add is the field maximum, cut to the word's saturation value.
  function automatic int unsigned count_bound(ura_fmt_rom_pkg::fmt_word_t word);
    int unsigned field_max;
    if (word.count_width == 0) return 0;
    field_max = (word.count_width > 6) ? 63 : (1 << word.count_width) - 1;
    return (word.count_max < field_max) ? word.count_max : field_max;
  endfunction

  function automatic int unsigned rom_walk_path(int set, int unsigned pc,
                                                int unsigned slot_len, int unsigned payload,
                                                int unsigned depth);
    ura_fmt_rom_pkg::fmt_word_t word;
    int unsigned faults;
    int unsigned length;
    int unsigned bulk;
    faults = 0;
    if (depth > 16) return 1;
    word   = ura_fmt_rom_pkg::fmt_image(ura_fmt_rom_pkg::fmt_set_e'(set)).words[pc];
    length = slot_len;
    if (word.slot_start) begin
      length = word.len_base + (word.len_add_count ? count_bound(word) : 0);
      if (length == 0 || length > payload) faults++;
      if (word.len_base < 2 && word.slot_head[15:8] != 0) faults++;
      if (word.head_ctrl_width > 22 || 4 + word.head_ctrl_width > 8 * word.len_base) faults++;
    end
    bulk = word.bulk_len + (word.bulk_add_count ? count_bound(word) : 0);
    if (bulk > 52 || (bulk != 0 && word.bulk_dst + bulk > length)) faults++;
    if (word.bulk_src + bulk > URA_REC_BITS / 8) faults++;
    if (word.count_width > 16 || word.count_bit + word.count_width > URA_REC_BITS) faults++;
    if (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT && word.dst_bit + word.width_m1 + 1 > 8 * length)
      faults++;
    if (word.op == ura_fmt_rom_pkg::FMT_OP_BRANCH || word.count_branch) begin
      if (word.target / 128 != pc / 128) faults++;
      faults += rom_walk_path(set, word.target, slot_len, payload, depth + 1);
    end
    if (!word.end_prog)
      faults += rom_walk_path(set, (pc + 1) % 256, length, payload, depth + 1);
    return faults;
  endfunction

  // Every shipped set, the sequenced one included
  function automatic void rom_walk();
    int unsigned faults;
    ura_fmt_rom_pkg::fmt_entry_index_t index;
    for (int set = 0; set < ROM_SETS; set++) begin
      for (int mode = 0; mode < 2; mode++) begin
        for (int chan = 0; chan < URA_NUM_CHAN; chan++) begin
          for (int chunk = 0; chunk < ura_fmt_rom_pkg::FMT_CHUNK_KINDS; chunk++) begin
            index = {1'(mode), 3'(chan), 3'(chunk)};
            faults = rom_walk_path(
                set,
                ura_fmt_rom_pkg::fmt_image(ura_fmt_rom_pkg::fmt_set_e'(set)).entry[index],
                0,
                payload_len(
                    ura_fec_e'(mode)
                ),
                0
            );
            check(faults == 0, $sformatf(
                  "set %0d program for channel %0d chunk %0d FEC mode %0d can write past a payload",
                  set,
                  chan,
                  chunk,
                  mode
                  ));
          end
        end
      end
    end
  endfunction

  // Random legal words against a model of the word encoding
  task automatic field_unit_case(int unsigned count);
    ura_fmt_rom_pkg::fmt_word_t word;
    ura_fmt_rom_pkg::fmt_count_val_t fetched;
    ura_fmt_rom_pkg::fmt_lens_t lens;
    int unsigned payload;
    int unsigned length;
    int unsigned bound;
    int unsigned head_width;
    int unsigned width;
    int unsigned bulk;
    int unsigned field;
    int unsigned rec_count;
    logic [63:0] mask;
    logic [63:0] operand;
    logic [63:0] acc_expected;
    logic [URA_PAYLOAD_BITS-1:0] slot_expected;
    bit taken_expected;

    for (int unsigned vector = 0; vector < count; vector++) begin
      word = '0;
      unit_fec = ura_fec_e'($urandom_range(1));
      payload = payload_len(unit_fec);
      unit_rec = random_image();
      unit_acc = random64();
      unit_open_len = 7'($urandom_range(1, payload));

      // Count from any record field, saturated
      word.count_width = 5'($urandom_range(16));
      word.count_bit = 9'($urandom_range(URA_REC_BITS - word.count_width));
      word.count_branch = 1'($urandom);
      field = 0;
      for (int bit_index = 0; bit_index < word.count_width; bit_index++) begin
        field |= unit_rec[word.count_bit+bit_index] << bit_index;
      end
      if ($urandom_range(3) == 0) begin
        for (int bit_index = 0; bit_index < word.count_width; bit_index++) begin
          unit_rec[word.count_bit+bit_index] = 1'b0;
        end
        field = 0;
      end

      // Length straight or from the count
      word.slot_start = 1'($urandom);
      word.len_add_count = 1'($urandom);
      word.len_base = 6'($urandom_range(1, payload));
      word.count_max = 6'($urandom_range(payload - word.len_base));
      rec_count = (field > word.count_max) ? word.count_max : field;
      length = word.len_base + (word.len_add_count ? rec_count : 0);
      bound = word.len_base + (word.len_add_count ? word.count_max : 0);
      if (!word.slot_start) begin
        length = unit_open_len;
        bound  = unit_open_len;
      end

      // Header inside the shortest slot, with up to 22 control bits
      word.slot_head = 16'($urandom);
      if (word.len_base < 2) word.slot_head[15:8] = '0;
      head_width = $urandom_range((8 * word.len_base - 4 < 22) ? 8 * word.len_base - 4 : 22);
      word.head_ctrl_width = 5'(head_width);

      // The fetch stage cuts the count
      fetched = ura_fmt_rom_pkg::fmt_count(word, unit_rec);
      check(fetched.count == 6'(rec_count) && fetched.nonzero == (field != 0), $sformatf(
            "count of %0d bits at record bit %0d", word.count_width, word.count_bit));
      unit_count_nonzero = (field != 0);

      // Bulk move inside the slot
      word.bulk_add_count = 1'($urandom) && word.len_add_count;
      bulk = $urandom_range(length < 52 ? length : 52);
      if (word.bulk_add_count) begin
        if (rec_count > bulk) word.bulk_add_count = 1'b0;
        else bulk = bulk - rec_count;
      end
      word.bulk_len = 6'(bulk);
      if (word.bulk_add_count) bulk += rec_count;
      word.bulk_dst = 6'($urandom_range(length - bulk));
      word.bulk_src = 6'($urandom_range(64 - bulk));

      // Field op inside the slot and the record
      word.op = ura_fmt_rom_pkg::fmt_op_e'($urandom_range(5));
      word.src = ura_fmt_rom_pkg::fmt_src_e'($urandom_range(2));
      word.cond = ura_fmt_rom_pkg::fmt_cond_e'($urandom_range(1));
      width = $urandom_range(1, 64);
      if (width > 8 * length) width = 8 * length;
      word.width_m1 = 6'(width - 1);
      word.src_bit  = 9'($urandom_range(URA_REC_BITS - width));
      word.dst_bit  = 9'($urandom_range(8 * length - width));
      if (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT && $urandom_range(3) == 0) begin
        word.dst_bit = 9'($urandom_range(8 * bound - width));
      end
      word.imm = 16'($urandom);
      if (word.op == ura_fmt_rom_pkg::FMT_OP_BRANCH && $urandom_range(1)) begin
        word.imm = 16'(unit_rec >> word.src_bit);
      end

      // The fetch stage adds the count to the lengths
      lens = ura_fmt_rom_pkg::fmt_lens(word, fetched);
      check(
          lens.slot_len == 7'(word.len_base + (word.len_add_count ? rec_count : 0)) &&
                lens.bulk_len == 7'(bulk) && lens.count_nonzero == (field != 0),
          "lengths at fetch");
      unit_start_len = 7'(word.len_base + (word.len_add_count ? rec_count : 0));
      unit_bulk_len = 7'(bulk);
      unit_len_bound = 7'(bound);

      unit_word = word;
      unit_rotate = word.src != ura_fmt_rom_pkg::FMT_SRC_REC ?
          (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT ? word.dst_bit : 9'd0) :
          (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT ? word.dst_bit - word.src_bit : -word.src_bit);
      unit_bulk_rotate = word.bulk_dst - word.bulk_src;
      #1;

      // Model. Header, bulk bytes and field bits are OR-ed where they overlap.
      mask = (width == 64) ? '1 : (64'd1 << width) - 1;
      case (word.src)
        ura_fmt_rom_pkg::FMT_SRC_REC: operand = 64'(unit_rec >> word.src_bit) & mask;
        ura_fmt_rom_pkg::FMT_SRC_ACC: operand = unit_acc & mask;
        default: operand = 64'(word.imm) & mask;
      endcase
      acc_expected   = unit_acc;
      taken_expected = word.count_branch && field != 0;
      case (word.op)
        ura_fmt_rom_pkg::FMT_OP_EXTRACT: acc_expected = operand;
        ura_fmt_rom_pkg::FMT_OP_MASK: acc_expected = unit_acc & operand;
        ura_fmt_rom_pkg::FMT_OP_ADD: acc_expected = unit_acc + operand;
        ura_fmt_rom_pkg::FMT_OP_BRANCH:
        taken_expected |= (operand == (64'(word.imm) & mask)) ^ (word.cond == ura_fmt_rom_pkg::FMT_COND_NE);
        default: ;
      endcase
      slot_expected = '0;
      if (word.slot_start) begin
        slot_expected[15:0] = word.slot_head;
        for (int unsigned index = 0; index < head_width; index++) begin
          slot_expected[4+index] |= unit_rec[448+index];
        end
      end
      for (int unsigned index = 0; index < bulk; index++) begin
        slot_expected[8*(word.bulk_dst+index)+:8] |= unit_rec[8*(word.bulk_src+index)+:8];
      end
      if (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT) begin
        for (int unsigned index = 0; index < width; index++) begin
          slot_expected[word.dst_bit+index] |= operand[index];
        end
      end
      for (int unsigned index = 8 * length; index < URA_PAYLOAD_BITS; index++) begin
        slot_expected[index] = 1'b0;
      end

      check(unit_slot_len == 7'(length), $sformatf("field unit slot length %0d", unit_slot_len));
      check(unit_slot_image == slot_expected, $sformatf(
            "field unit slot image, op %0d source %0d", word.op, word.src));
      check(unit_acc_next == acc_expected, $sformatf("field unit accumulator, op %0d", word.op));
      check(unit_taken == taken_expected, "field unit branch decision");
      check(!unit_overrun, "field unit overrun on a legal word");
    end
  endtask

  // Every mode of one format set
  task automatic set_phase(bit dense_set);
    for (int mode = 0; mode < 2; mode++) begin
      link_down(mode ? URA_FEC_NONE : URA_FEC_SSC3, dense_set);
      drain();

      // Latency of every kind on an idle window
      for (int kind = 0; kind < KIND_COUNT; kind++) latency_case(kind_e'(kind));

      throughput_case(300);
      strm_throughput_case(40, 0);
      strm_throughput_case(40, 16);
      strm_saturated_case(40, 0, 1);
      strm_saturated_case(40, 16, 1);
      strm_saturated_case(20, 16, 2);
      strm_saturated_case(10, 16, 4);

      // Longest slots at every payload offset, no credit blocks
      credit_model = 1'b0;
      for (int kind = 0; kind < KIND_COUNT; kind++) begin
        if (offset_kind(kind_e'(kind)) >= 0) begin
          for (int unsigned offset = 0; offset < payload_len(lan_all_fec_mode); offset++) begin
            offset_case(kind_e'(kind), offset);
          end
        end
      end

      // Short address slots of the dense set at every payload offset
      if (dense_set) begin
        addr_short = 1'b1;
        for (int unsigned offset = 0; offset < payload_len(lan_all_fec_mode); offset++) begin
          offset_case(KIND_AR, offset);
          offset_case(KIND_AW, offset);
        end
        addr_short = 1'b0;
      end

      // Credit blocks with slots straddling into them
      credit_model = 1'b1;
      credit_gap = 2;
      take_mode = TAKE_EVERY;
      take_period = 4;
      stim_random = 1'b1;
      stim_valid_pct = 100;
      stim_kind_mask = ALL_KINDS;
      wait_cycles(400);
      drain();

      random_phase(3000);

      // Link down in mid-traffic, then traffic in the first cycle after
      stim_random = 1'b1;
      stim_valid_pct = 80;
      take_mode = TAKE_RANDOM;
      take_pct = 40;
      wait_cycles(37);
      link_down(lan_all_fec_mode, dense_set);
      wait_cycles(300);
      drain();
    end
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    cycle = 0;
    accepted = 0;
    handed = 0;
    credit_flits = 0;
    credit_straddles = 0;
    branch_slots = 0;
    long_chunks = 0;
    room_holds = 0;
    rebuilt = 0;
    cross_inserts = '{0, 0};
    take_count = 0;
    credit_wait = 0;
    one_slot_per_flit = 1'b0;
    full_flits = 1'b0;
    pad_pending = 0;
    pad_flits = 0;
    pad_bytes = 0;
    due_run = 0;
    due_run_worst = 0;
    first_access_pending = 1'b0;
    first_access_offered = 1'b0;
    stim_random = 1'b0;
    stim_valid_pct = 0;
    stim_kind_mask = ALL_KINDS;
    stim_junk = 1'b1;
    force_count = 1'b0;
    addr_short = 1'b0;
    msg_form = MSG_RANDOM;
    take_mode = TAKE_NEVER;
    take_pct = 50;
    take_period = 1;
    credit_model = 1'b0;
    credit_gap = 8;
    credit_interval = 0;
    credit_run = 0;
    slot_left = 0;
    dense = 1'b0;
    vc_fmt_valid_t1 = 1'b0;
    vc_fmt_chan_t1 = URA_CHAN_AR;
    vc_fmt_rec_t1 = '0;
    take_q = 1'b0;
    rty_fmt_credit_due = 1'b0;
    lan_all_fec_mode = URA_FEC_SSC3;
    lan_all_down = 1'b0;
    rst_n = 1'b0;
    program_table(1'b0, URA_FEC_SSC3);
    rom_walk();
    field_unit_case(20000);
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);

    set_phase(1'b0);
    set_phase(1'b1);

    // Reset in mid-traffic
    link_down(URA_FEC_SSC3, 1'b0);
    stim_random = 1'b1;
    stim_valid_pct = 90;
    take_mode = TAKE_RANDOM;
    take_pct = 50;
    wait_cycles(53);
    rst_n <= 1'b0;
    wait_cycles(1);
    first_access_kind = KIND_W_PART;
    first_access_pending = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(300);
    drain();

    // Coverage
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int mode = 0; mode < 2; mode++) begin
        for (int kind = 0; kind < OFFSET_KINDS; kind++) begin
          for (int unsigned offset = 0; offset < payload_len(ura_fec_e'(mode)); offset++) begin
            check(max_slot_offsets[set][mode][kind][offset], $sformatf(
                  "set %0d FEC mode %0d: no longest slot of offset kind %0d at offset %0d",
                  set,
                  mode,
                  kind,
                  offset
                  ));
          end
        end
      end
      for (int slot_type = 1; slot_type < 16; slot_type++) begin
        check(types_seen[set][slot_type] == (slot_type < 12 || (set == 1 && slot_type < 14)),
              $sformatf("set %0d slot type %0d seen %0d", set, slot_type, types_seen[set][slot_type]
              ));
      end
    end
    for (int mode = 0; mode < 2; mode++) begin
      check(cross_inserts[mode] != 0, $sformatf("no insert across flits in FEC mode %0d", mode));
    end
    check(credit_straddles != 0, "no slot straddled into a credit flit");
    check(credit_flits != 0, "no credit flit");
    check(pad_flits != 0, "no slot moved past padding to share a flit with a credit block");
    check(branch_slots != 0, "no branch path slot");
    check(long_chunks != 0, "no FEC-off chunk of 52 bytes or more");
    check(room_holds != 0, "no record held for window room");
    $display("slots %0d flits %0d credit flits %0d straddles into credit %0d branch %0d",
             slots_seen, handed, credit_flits, credit_straddles, branch_slots);
    $display("records rebuilt %0d, long FEC-off chunks %0d, held for room %0d", rebuilt,
             long_chunks, room_holds);
    $display("padded ahead of a block %0d, most plain flits while credit was due %0d", pad_flits,
             due_run_worst);

    if (errors == 0) begin
      $display("PASS fmt %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL fmt %0d errors in %0d checks", errors, checks);
      $fatal(1, "FAIL fmt");
    end
  end

  initial begin
    wait (cycle == MAX_CYCLES);
    $display("FAIL fmt timeout");
    $fatal(1, "FAIL fmt timeout");
  end

endmodule
