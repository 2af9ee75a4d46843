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
    KIND_COUNT
  } kind_e;

  typedef enum int {
    TAKE_NEVER,
    TAKE_ALWAYS,
    TAKE_RANDOM,
    TAKE_EVERY,
    TAKE_WHEN_FULL
  } take_mode_e;

  typedef byte unsigned bytes_t[];

  localparam int unsigned MAX_CYCLES = 400000;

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
  ura_fmt_evt_t fmt_csr_evt;

  ura_fmt dut (
      .clk(clk),
      .rst_n(rst_n),
      .vc_fmt_valid_t1(vc_fmt_valid_t1),
      .vc_fmt_chan_t1(vc_fmt_chan_t1),
      .vc_fmt_rec_t1(vc_fmt_rec_t1),
      .fmt_vc_ready_t1(fmt_vc_ready_t1),
      .fmt_rty_valid_t3(fmt_rty_valid_t3),
      .fmt_rty_payload_t3(fmt_rty_payload_t3),
      .fmt_rty_credit_t3(fmt_rty_credit_t3),
      .rty_fmt_take_t3(rty_fmt_take_t3),
      .rty_fmt_credit_due(rty_fmt_credit_due),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .fmt_csr_evt(fmt_csr_evt)
  );

  // Execute stage on its own, for the field ops the default programs do not use
  ura_fmt_rom_pkg::fmt_word_t unit_word;
  logic [8:0] unit_rotate;
  logic [5:0] unit_bulk_rotate;
  ura_rec_image_t unit_rec;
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
  take_mode_e take_mode;
  int unsigned take_pct;
  int unsigned take_period;
  bit credit_model;
  int unsigned credit_gap;
  kind_e directed_kinds[$];

  // Scoreboard
  byte unsigned expected_bytes[$];
  kind_e expected_kinds[$];
  int unsigned slot_left;
  kind_e slot_kind;
  int unsigned slot_offset;
  kind_e pending_kind;

  // Counters and coverage
  int unsigned accepted;
  int unsigned handed;
  int unsigned slots_seen;
  int unsigned credit_flits;
  int unsigned credit_straddles;
  int unsigned branch_slots;
  int unsigned cross_inserts[2];
  int unsigned slots_in_flit;
  bit max_slot_offsets[2][URA_PAYLOAD_MAX_BYTES];
  bit one_slot_per_flit;

  function automatic int unsigned payload_len(ura_fec_e mode);
    return (mode == URA_FEC_SSC3) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;
  endfunction

  function automatic int unsigned slot_bytes(kind_e kind);
    case (kind)
      KIND_AR, KIND_AW: return 14;
      KIND_W_FULL, KIND_R: return 18;
      KIND_W_PART: return 19;
      KIND_B: return 2;
      default: return 9;
    endcase
  endfunction

  // Bit range of the field written by the field unit, for boundary coverage
  function automatic void insert_range(kind_e kind, output int first, output int last);
    case (kind)
      KIND_AR, KIND_AW: begin
        first = 72;
        last  = 108;
      end
      KIND_W_PART: begin
        first = 4;
        last  = 20;
      end
      KIND_R: begin
        first = 4;
        last  = 14;
      end
      KIND_B: begin
        first = 4;
        last  = 13;
      end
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

  // Slot encoder, written from the default slot layout table
  function automatic void put_bits(ref bytes_t slot, input int first, input int width,
                                   input logic [127:0] value);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      slot[(first+bit_index)/8][(first+bit_index)%8] = value[bit_index];
    end
  endfunction

  function automatic void make_record(kind_e kind, bit junk, output ura_chan_e chan,
                                      output ura_rec_image_t image, output bytes_t slot);
    ura_addr_rec_t addr_rec;
    ura_w_rec_t w_rec;
    ura_r_rec_t r_rec;
    ura_b_rec_t b_rec;
    ura_msg_rec_t msg_rec;
    ura_rec_image_t noise;
    int unsigned used;

    noise = junk ? random_image() : '0;
    slot  = new[slot_bytes(kind)];
    foreach (slot[i]) slot[i] = 8'h00;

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
        chan = (kind == KIND_AR) ? URA_CHAN_AR : URA_CHAN_AW;
        used = $bits(addr_rec);
        image = URA_REC_BITS'(addr_rec);
        put_bits(slot, 0, 4, (kind == KIND_AR) ? 128'(URA_SLOT_AR) : 128'(URA_SLOT_AW));
        put_bits(slot, 8, 64, 128'(addr_rec.addr));
        put_bits(slot, 72, 37, 128'(addr_rec.attr));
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
        if (kind == KIND_W_FULL) begin
          put_bits(slot, 0, 4, 128'(URA_SLOT_W_FULL));
          put_bits(slot, 8, 128, w_rec.data);
          put_bits(slot, 136, 1, 128'(w_rec.last));
        end else begin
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
        put_bits(slot, 0, 4, 128'(URA_SLOT_B));
        put_bits(slot, 4, 10, 128'({b_rec.resp, b_rec.id}));
      end
      default: begin
        msg_rec.data = random64();
        chan = URA_CHAN_MSG;
        used = $bits(msg_rec);
        image = URA_REC_BITS'(msg_rec);
        put_bits(slot, 0, 4, 128'(URA_SLOT_MSG));
        put_bits(slot, 8, 64, 128'(msg_rec.data));
      end
    endcase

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
    slot_left = 0;
  endfunction

  function automatic void start_slot(int unsigned offset, int unsigned length);
    int first;
    int last;
    int flit_bits;
    slot_kind   = expected_kinds.pop_front();
    slot_left   = slot_bytes(slot_kind);
    slot_offset = offset;
    slots_seen++;
    slots_in_flit++;
    if (slot_kind == KIND_W_PART) begin
      branch_slots++;
      if (offset < length) max_slot_offsets[lan_all_fec_mode][offset] = 1'b1;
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

    length = payload_len(lan_all_fec_mode);
    position = 0;
    padding = 1'b0;
    slots_in_flit = 0;
    handed++;

    for (int unsigned index = length; index < URA_PAYLOAD_MAX_BYTES; index++) begin
      check(payload[8*index+:8] == 8'h00, "payload past the FEC-on flit end is not zero");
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
      end
      position++;
    end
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
      end
      if (vc_fmt_valid_t1 && fmt_vc_ready_t1) accepted++;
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

  assign rty_fmt_take_t3 = (take_mode == TAKE_WHEN_FULL) ? (dut.u_pack.fill_q >= 7'(payload_len(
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

    // Credit due stays high until a credit flit leaves, then rests
    if (!credit_model) begin
      rty_fmt_credit_due <= 1'b0;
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
    take_mode_e saved;
    saved = take_mode;
    stim_random = 1'b0;
    wait (directed_kinds.size() == 0);
    wait_cycles(4);
    take_mode = TAKE_ALWAYS;
    wait_cycles(8);
    check(expected_kinds.size() == 0 && slot_left == 0, $sformatf(
          "%0d slots never handed over", expected_kinds.size()));
    take_mode = saved;
  endtask

  task automatic link_down(ura_fec_e mode);
    @(posedge clk);
    lan_all_down <= 1'b1;
    wait_cycles(1 + $urandom_range(2));
    lan_all_fec_mode <= mode;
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

  // Idle link latency: valid two cycles after the dispatch handshake
  task automatic latency_case(kind_e kind);
    take_mode = TAKE_NEVER;
    directed_kinds.push_back(kind);
    @(posedge clk);
    while (!(vc_fmt_valid_t1 && fmt_vc_ready_t1)) @(posedge clk);
    @(posedge clk);
    check(!fmt_rty_valid_t3, "front valid one cycle after dispatch");
    @(posedge clk);
    check(fmt_rty_valid_t3 || kind == KIND_W_PART, $sformatf("kind %0d not valid at t3", kind));
    if (kind == KIND_W_PART) begin
      wait_cycles(2);
      check(fmt_rty_valid_t3, "branch path not valid two cycles late");
    end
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
    stim_kind_mask = 7'b111_0111;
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
    drain();
  endtask

  // The longest default slot (partial W) at every payload offset
  task automatic offset_case(int unsigned offset);
    int unsigned length;
    length = payload_len(lan_all_fec_mode);
    take_mode = TAKE_WHEN_FULL;
    if (offset % 2 == 0 || offset >= 9) queue_fill(offset);
    else queue_fill(offset + length);
    directed_kinds.push_back(KIND_W_PART);
    directed_kinds.push_back(KIND_B);
    wait (directed_kinds.size() == 0);
    wait_cycles(4);
    drain();
  endtask

  task automatic random_phase(int unsigned length);
    stim_random = 1'b1;
    stim_kind_mask = 7'b111_1111;
    for (int unsigned block = 0; block < length / 200; block++) begin
      stim_valid_pct = $urandom_range(20, 100);
      stim_junk = 1'($urandom);
      credit_model = ($urandom_range(3) != 0);
      credit_gap = $urandom_range(30);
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
    drain();
  endtask

  // ROM walk along every program path from every entry point
  function automatic int unsigned rom_walk_path(int unsigned pc, int unsigned slot_len,
                                                int unsigned payload, int unsigned depth);
    ura_fmt_rom_pkg::fmt_word_t word;
    int unsigned faults;
    int unsigned length;
    int unsigned bulk;
    faults = 0;
    if (depth > 16) return 1;
    word   = ura_fmt_rom_pkg::FMT_ROM[pc];
    length = slot_len;
    if (word.slot_start) begin
      length = word.len_base + (word.len_add_count ? (1 << word.count_width) - 1 : 0);
      if (length == 0 || length > payload) faults++;
    end
    bulk = word.bulk_len + (word.bulk_add_count ? (1 << word.count_width) - 1 : 0);
    if (bulk > 52 || (bulk != 0 && word.bulk_dst + bulk > length)) faults++;
    if (word.bulk_src + bulk > URA_REC_BITS / 8) faults++;
    if (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT && word.dst_bit + word.width_m1 + 1 > 8 * length)
      faults++;
    if (word.op == ura_fmt_rom_pkg::FMT_OP_BRANCH) begin
      faults += rom_walk_path(word.target, slot_len, payload, depth + 1);
    end
    if (!word.end_prog) faults += rom_walk_path((pc + 1) % 256, length, payload, depth + 1);
    return faults;
  endfunction

  function automatic void rom_walk();
    int unsigned faults;
    for (int mode = 0; mode < 2; mode++) begin
      for (int chan = 0; chan < URA_NUM_CHAN; chan++) begin
        faults = rom_walk_path(
            ura_fmt_rom_pkg::fmt_entry(
                ura_chan_e'(chan), ura_fec_e'(mode)
            ),
            0,
            payload_len(
                ura_fec_e'(mode)
            ),
            0
        );
        check(faults == 0, $sformatf(
              "ROM program for channel %0d FEC mode %0d can write past a payload", chan, mode));
      end
    end
  endfunction

  // Random legal words against a model of the word encoding
  task automatic field_unit_case(int unsigned count);
    ura_fmt_rom_pkg::fmt_word_t word;
    int unsigned payload;
    int unsigned length;
    int unsigned width;
    int unsigned bulk;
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

      // Length straight or from a record count
      word.slot_start = 1'($urandom);
      word.slot_type = 4'($urandom_range(1, 15));
      word.count_byte = 6'($urandom_range(63));
      word.len_add_count = 1'($urandom);
      word.count_width = 3'($urandom_range(word.len_add_count ? 5 : 6));
      rec_count = unit_rec[8*word.count_byte+:8] & ((1 << word.count_width) - 1);
      if (word.len_add_count) begin
        word.len_base = 6'($urandom_range(1, payload - ((1 << word.count_width) - 1)));
        length = word.len_base + rec_count;
      end else begin
        word.len_base = 6'($urandom_range(1, payload));
        length = word.len_base;
      end
      if (!word.slot_start) length = unit_open_len;

      // Bulk move inside the slot
      bulk = $urandom_range(length < 52 ? length : 52);
      word.bulk_len = 6'(bulk);
      word.bulk_dst = 6'($urandom_range(length - bulk));
      word.bulk_src = 6'($urandom_range(64 - bulk));

      // Field op inside the slot and the record
      word.op = ura_fmt_rom_pkg::fmt_op_e'($urandom_range(5));
      word.src = ura_fmt_rom_pkg::fmt_src_e'($urandom_range(2));
      word.cond = ura_fmt_rom_pkg::fmt_cond_e'($urandom_range(1));
      width = $urandom_range(1, 64);
      if (width > 8 * length) width = 8 * length;
      word.width_m1 = 6'(width - 1);
      word.src_bit = 9'($urandom_range(URA_REC_BITS - width));
      word.dst_bit = 9'($urandom_range(8 * length - width));
      word.imm = 16'($urandom);
      if (word.op == ura_fmt_rom_pkg::FMT_OP_BRANCH && $urandom_range(1)) begin
        word.imm = 16'(unit_rec >> word.src_bit);
      end

      unit_word = word;
      unit_rotate = word.src != ura_fmt_rom_pkg::FMT_SRC_REC ?
          (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT ? word.dst_bit : 9'd0) :
          (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT ? word.dst_bit - word.src_bit : -word.src_bit);
      unit_bulk_rotate = word.bulk_dst - word.bulk_src;
      #1;

      // Model. Type nibble, bulk bytes and field bits are OR-ed where they overlap.
      mask = (width == 64) ? '1 : (64'd1 << width) - 1;
      case (word.src)
        ura_fmt_rom_pkg::FMT_SRC_REC: operand = 64'(unit_rec >> word.src_bit) & mask;
        ura_fmt_rom_pkg::FMT_SRC_ACC: operand = unit_acc & mask;
        default: operand = 64'(word.imm) & mask;
      endcase
      acc_expected   = unit_acc;
      taken_expected = 1'b0;
      case (word.op)
        ura_fmt_rom_pkg::FMT_OP_EXTRACT: acc_expected = operand;
        ura_fmt_rom_pkg::FMT_OP_MASK: acc_expected = unit_acc & operand;
        ura_fmt_rom_pkg::FMT_OP_ADD: acc_expected = unit_acc + operand;
        ura_fmt_rom_pkg::FMT_OP_BRANCH:
        taken_expected = (operand == (64'(word.imm) & mask)) ^ (word.cond == ura_fmt_rom_pkg::FMT_COND_NE);
        default: ;
      endcase
      slot_expected = '0;
      if (word.slot_start) slot_expected[3:0] = word.slot_type;
      for (int unsigned index = 0; index < bulk; index++) begin
        slot_expected[8*(word.bulk_dst+index)+:8] |= unit_rec[8*(word.bulk_src+index)+:8];
      end
      if (word.op == ura_fmt_rom_pkg::FMT_OP_INSERT) begin
        for (int unsigned index = 0; index < width; index++) begin
          slot_expected[word.dst_bit+index] |= operand[index];
        end
      end

      check(unit_slot_len == 7'(length), $sformatf("field unit slot length %0d", unit_slot_len));
      check(unit_slot_image == slot_expected, $sformatf(
            "field unit slot image, op %0d source %0d", word.op, word.src));
      check(unit_acc_next == acc_expected, $sformatf("field unit accumulator, op %0d", word.op));
      check(unit_taken == taken_expected, "field unit branch decision");
      check(!unit_overrun, "field unit overrun on a legal word");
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
    cross_inserts = '{0, 0};
    take_count = 0;
    credit_wait = 0;
    one_slot_per_flit = 1'b0;
    first_access_pending = 1'b0;
    first_access_offered = 1'b0;
    stim_random = 1'b0;
    stim_valid_pct = 0;
    stim_kind_mask = 7'b111_1111;
    stim_junk = 1'b1;
    take_mode = TAKE_NEVER;
    take_pct = 50;
    take_period = 1;
    credit_model = 1'b0;
    credit_gap = 8;
    slot_left = 0;
    vc_fmt_valid_t1 = 1'b0;
    vc_fmt_chan_t1 = URA_CHAN_AR;
    vc_fmt_rec_t1 = '0;
    take_q = 1'b0;
    rty_fmt_credit_due = 1'b0;
    lan_all_fec_mode = URA_FEC_SSC3;
    lan_all_down = 1'b0;
    rst_n = 1'b0;
    rom_walk();
    field_unit_case(20000);
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);

    for (int mode = 0; mode < 2; mode++) begin
      link_down(mode ? URA_FEC_NONE : URA_FEC_SSC3);
      drain();

      // Latency of every kind on an idle window
      for (int kind = 0; kind < KIND_COUNT; kind++) latency_case(kind_e'(kind));

      // Throughput
      throughput_case(300);

      // Partial W at every payload offset, no credit blocks
      credit_model = 1'b0;
      for (int unsigned offset = 0; offset < payload_len(lan_all_fec_mode); offset++) begin
        offset_case(offset);
      end

      // Credit blocks with slots straddling into them
      credit_model = 1'b1;
      credit_gap = 2;
      take_mode = TAKE_EVERY;
      take_period = 4;
      stim_random = 1'b1;
      stim_valid_pct = 100;
      stim_kind_mask = 7'b111_1111;
      wait_cycles(400);
      drain();

      random_phase(3000);

      // Link down in mid-traffic, then traffic in the first cycle after
      stim_random = 1'b1;
      stim_valid_pct = 80;
      take_mode = TAKE_RANDOM;
      take_pct = 40;
      wait_cycles(37);
      link_down(lan_all_fec_mode);
      wait_cycles(300);
      drain();
    end

    // Reset in mid-traffic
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
    for (int mode = 0; mode < 2; mode++) begin
      for (int unsigned offset = 0; offset < payload_len(ura_fec_e'(mode)); offset++) begin
        check(max_slot_offsets[mode][offset], $sformatf(
              "no partial W slot at offset %0d with FEC mode %0d", offset, mode));
      end
      check(cross_inserts[mode] != 0, $sformatf("no insert across flits in FEC mode %0d", mode));
    end
    check(credit_straddles != 0, "no slot straddled into a credit flit");
    check(credit_flits != 0, "no credit flit");
    check(branch_slots != 0, "no branch path slot");
    $display("slots %0d flits %0d credit flits %0d straddles into credit %0d branch %0d",
             slots_seen, handed, credit_flits, credit_straddles, branch_slots);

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
