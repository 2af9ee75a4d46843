// Unit testbench of the receive parser
// verilator lint_off WIDTHEXPAND  // narrow table fields meet int counters throughout the encoder
// verilator lint_off BLKSEQ  // testbench bookkeeping in clocked processes is blocking on purpose
module tb_prs;
  import ura_pkg::*;
  import ura_prs_pkg::*;

  localparam int unsigned CREDIT_SKIP = URA_CREDIT_BYTES;
  localparam int unsigned TIMEOUT_CYCLES = 20000;
  localparam int unsigned STATE_TYPES = 16;
  localparam int unsigned THROUGHPUT_ROUNDS = 40;

  typedef enum int unsigned {
    ERR_BAD_SLOT,
    ERR_ZERO_LENGTH,
    ERR_OVER_LENGTH,
    ERR_THREE_FLITS
  } error_kind_e;

  typedef struct packed {
    ura_chan_e      chan;
    ura_rec_image_t rec;
  } expect_t;

  typedef byte unsigned slot_bytes_t[$];

  // Clock, reset and DUT
  logic clk;
  logic rst_n;
  logic rty_prs_valid_r4;
  ura_payload_t rty_prs_payload_r4;
  logic rty_prs_credit_r4;
  logic prs_rty_room_r4;
  logic prs_vc_valid_r6;
  ura_chan_e prs_vc_chan_r6;
  ura_rec_image_t prs_vc_rec_r6;
  ura_prs_table_t csr_prs_table;
  ura_fec_e lan_all_fec_mode;
  logic lan_all_down;
  ura_prs_evt_t prs_csr_evt;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ura_prs u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rty_prs_valid_r4(rty_prs_valid_r4),
      .rty_prs_payload_r4(rty_prs_payload_r4),
      .rty_prs_credit_r4(rty_prs_credit_r4),
      .prs_rty_room_r4(prs_rty_room_r4),
      .prs_vc_valid_r6(prs_vc_valid_r6),
      .prs_vc_chan_r6(prs_vc_chan_r6),
      .prs_vc_rec_r6(prs_vc_rec_r6),
      .csr_prs_table(csr_prs_table),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .prs_csr_evt(prs_csr_evt)
  );

  // Testbench state
  int unsigned seed;
  int unsigned checks;
  int unsigned cycle;
  int unsigned payload_len;
  int unsigned write_rate;
  int unsigned reserved_type;
  int unsigned gen_state;
  int unsigned min_len[URA_PRS_ENTRIES];
  ura_prs_flit_t tx_q[$];
  expect_t exp_q[$];
  int unsigned arrival_q[$];
  int unsigned last_write_cycle;
  int unsigned evt_slot_count;
  int unsigned evt_length_count;

  // Timing model inputs: write cycle of every flit and the flit each expected
  // record ends in
  int unsigned write_cycle_q[$];
  int unsigned end_flit_q[$];
  int unsigned flits_closed;
  int unsigned slot_end_flit;

  // Packer state
  ura_prs_flit_t pack_flit;
  int unsigned pack_pos;
  bit pack_open;
  bit force_next_credit;
  bit pad_enable;

  // Coverage counters
  int unsigned cov_straddle;
  int unsigned cov_pop_two;
  int unsigned cov_nop;
  int unsigned cov_full;
  int unsigned cov_wait_next;
  int unsigned cov_len_field;
  int unsigned cov_nop_after;

  task automatic fail(input string why);
    $display("FAIL prs %s", why);
    $fatal(1);
  endtask

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return (high <= low) ? low : low + ($urandom % (high - low + 1));
  endfunction

  function automatic int unsigned min_u(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Bit access on slot bytes, bit b is bit b%8 of byte b/8
  function automatic void put_bits(ref byte unsigned slot[$], input int unsigned offset,
                                   input int unsigned width, input logic [63:0] value);
    for (int unsigned b = 0; b < width; b++) begin
      int unsigned index = offset + b;
      if (index < slot.size() * 8) begin
        byte unsigned data = slot[index/8];
        data[index%8] = value[b];
        slot[index/8] = data;
      end
    end
  endfunction

  // Reference extraction: slot bits past the slot end read as zero
  function automatic logic [63:0] model_field(ref byte unsigned slot[$], input int unsigned offset,
                                              input int unsigned width);
    logic [63:0] value = '0;
    for (int unsigned b = 0; b < width; b++) begin
      int unsigned index = offset + b;
      if (index < slot.size() * 8) begin
        byte unsigned data = slot[index/8];
        value[b] = data[index%8];
      end
    end
    return value;
  endfunction

  // Table building
  function automatic void set_field(inout ura_prs_entry_t entry, input int unsigned lane,
                                    input int unsigned offset, input int unsigned width);
    entry.field[lane].en = 1'b1;
    entry.field[lane].offset = 9'(offset);
    entry.field[lane].width_m1 = 6'(width - 1);
  endfunction

  function automatic ura_prs_entry_t fixed_entry(input ura_chan_e chan, input int unsigned length);
    ura_prs_entry_t entry = '0;
    entry.valid = 1'b1;
    entry.chan = chan;
    entry.len_base = 6'(length);
    return entry;
  endfunction

  // Chunk data of n bytes from a slot bit onwards, in lanes 0 to 6 then lane 7 bits 7:0
  function automatic void chunk_fields(inout ura_prs_entry_t entry, input int unsigned start,
                                       input int unsigned data_bytes, input bit full_lanes);
    for (int unsigned lane = 0; lane < 7; lane++) begin
      int unsigned bits_left = (data_bytes * 8 > lane * 64) ? data_bytes * 8 - lane * 64 : 0;
      if (full_lanes) begin
        set_field(entry, lane, start + lane * 64, 64);
      end else if (bits_left > 0) begin
        set_field(entry, lane, start + lane * 64, min_u(bits_left, 64));
      end
    end
  endfunction

  function automatic void load_default_table();
    ura_prs_entry_t entry;
    int unsigned chunk = payload_len - 1;
    csr_prs_table = '0;
    for (int unsigned i = 0; i < URA_PRS_ENTRIES; i++) begin
      min_len[i] = 1;
    end

    entry = fixed_entry(URA_CHAN_AR, 14);
    set_field(entry, 0, 8, 64);
    set_field(entry, 1, 72, 37);
    csr_prs_table[URA_SLOT_AR] = entry;
    entry.chan = URA_CHAN_AW;
    csr_prs_table[URA_SLOT_AW] = entry;

    entry = fixed_entry(URA_CHAN_W, 18);
    set_field(entry, 0, 8, 64);
    set_field(entry, 1, 72, 64);
    set_field(entry, 2, 136, 1);
    csr_prs_table[URA_SLOT_W_FULL] = entry;

    entry = fixed_entry(URA_CHAN_W, 19);
    set_field(entry, 2, 4, 17);
    set_field(entry, 0, 24, 64);
    set_field(entry, 1, 88, 64);
    csr_prs_table[URA_SLOT_W_PART] = entry;

    entry = fixed_entry(URA_CHAN_R, 18);
    set_field(entry, 2, 4, 11);
    set_field(entry, 0, 16, 64);
    set_field(entry, 1, 80, 64);
    csr_prs_table[URA_SLOT_R] = entry;

    entry = fixed_entry(URA_CHAN_B, 2);
    set_field(entry, 0, 4, 10);
    csr_prs_table[URA_SLOT_B] = entry;

    entry = fixed_entry(URA_CHAN_MSG, 9);
    set_field(entry, 0, 8, 64);
    csr_prs_table[URA_SLOT_MSG] = entry;

    // Stream chunks, sized for the FEC mode
    entry = fixed_entry(URA_CHAN_STRM, payload_len);
    chunk_fields(entry, 8, chunk, 1'b0);
    if (chunk >= 57) begin
      set_field(entry, 7, 8 + 7 * 64, 8);
    end
    csr_prs_table[URA_SLOT_STRM_MID] = entry;

    entry = fixed_entry(URA_CHAN_STRM, payload_len);
    set_field(entry, 7, 4, 9);
    chunk_fields(entry, 16, chunk - 1, 1'b0);
    csr_prs_table[URA_SLOT_STRM_FIRST] = entry;

    entry = fixed_entry(URA_CHAN_STRM, 3);
    entry.len_width = 3'd6;
    entry.len_offset = 9'd14;
    set_field(entry, 7, 4, 16);
    chunk_fields(entry, 24, 56, 1'b1);
    csr_prs_table[URA_SLOT_STRM_LAST] = entry;
    min_len[URA_SLOT_STRM_LAST] = 4;

    entry = fixed_entry(URA_CHAN_STRM, 4);
    entry.len_width = 3'd6;
    entry.len_offset = 9'd14;
    set_field(entry, 7, 4, 22);
    chunk_fields(entry, 32, 56, 1'b1);
    csr_prs_table[URA_SLOT_STRM_JOIN] = entry;
    min_len[URA_SLOT_STRM_JOIN] = 5;

    for (int unsigned i = 0; i < STATE_TYPES; i++) begin
      if (csr_prs_table[i].valid && csr_prs_table[i].len_width == 0) begin
        min_len[i] = csr_prs_table[i].len_base;
      end
    end
  endfunction

  // Random legal entry: fields and the length field placed without overlap
  // inside the shortest slot the entry allows
  function automatic void random_entry(input int unsigned index);
    ura_prs_entry_t entry;
    int unsigned order[$];
    int unsigned cursor;
    int unsigned need;
    int unsigned width;
    int unsigned gap;
    int unsigned len_width;
    int unsigned max_value;
    int unsigned base_low;

    entry = '0;
    for (int unsigned lane = 0; lane < URA_REC_FIELDS; lane++) begin
      entry.field[lane].offset   = 9'($urandom);
      entry.field[lane].width_m1 = 6'($urandom);
    end
    entry.len_offset = 9'($urandom);
    entry.valid = ($urandom % 8) != 0;
    entry.chan = ura_chan_e'($urandom % URA_NUM_CHAN);
    entry.next_state = ($urandom % 3) == 0;
    len_width = (($urandom % 2) == 0) ? 0 : rand_range(1, 7);

    for (int unsigned item = 0; item <= URA_REC_FIELDS; item++) begin
      order.push_back(item);
    end
    order.shuffle();

    cursor = rand_range(4, 8);
    foreach (order[i]) begin
      bit is_len = (order[i] == URA_REC_FIELDS);
      if (is_len) begin
        width = len_width;
      end else if (($urandom % 4) == 0) begin
        width = 0;
      end else begin
        width = (($urandom % 4) == 0) ? 64 : rand_range(1, 64);
      end
      gap = (($urandom % 3) == 0) ? rand_range(0, 16) : 0;
      if (width != 0) begin
        if (cursor + gap + width > payload_len * 8 || cursor + gap > 511) begin
          if (is_len) begin
            len_width = 0;
          end
        end else if (is_len) begin
          entry.len_offset = 9'(cursor + gap);
          cursor += gap + width;
        end else begin
          set_field(entry, order[i], cursor + gap, width);
          cursor += gap + width;
        end
      end
    end

    need = (cursor + 7) / 8;
    entry.len_width = 3'(len_width);
    if (len_width == 0) begin
      entry.len_base = 6'((($urandom % 2) == 0) ? rand_range(need, min_u(need + 6, payload_len)) :
                          rand_range(need, payload_len));
    end else begin
      max_value = (1 << len_width) - 1;
      base_low = (need > max_value) ? need - max_value : 0;
      entry.len_base = 6'(rand_range(base_low, payload_len - 1));
    end
    csr_prs_table[index] = entry;
    min_len[index] = need;
  endfunction

  function automatic void load_random_table();
    csr_prs_table = '0;
    for (int unsigned index = 0; index < URA_PRS_ENTRIES; index++) begin
      min_len[index] = 1;
      if ((index % STATE_TYPES) != 0) begin
        random_entry(index);
      end
    end
  endfunction

  // Every state needs a usable entry
  function automatic void fix_table();
    for (int unsigned state = 0; state < 2; state++) begin
      bit usable = 1'b0;
      for (int unsigned slot_type = 1; slot_type < STATE_TYPES; slot_type++) begin
        if (slot_type != reserved_type && csr_prs_table[state*STATE_TYPES+slot_type].valid) begin
          usable = 1'b1;
        end
      end
      if (!usable) begin
        int unsigned slot_type = (reserved_type == 1) ? 2 : 1;
        csr_prs_table[state*STATE_TYPES+slot_type].valid = 1'b1;
        csr_prs_table[state*STATE_TYPES+slot_type].next_state = 1'(1 - state);
      end
    end
  endfunction

  // Packer: slots into flits, with credit blocks, straddling and NOP padding
  function automatic void open_flit(input bit credit);
    for (int unsigned i = 0; i < URA_PAYLOAD_MAX_BYTES; i++) begin
      pack_flit.payload[8*i+:8] = 8'($urandom);
    end
    pack_flit.credit = credit;
    pack_pos = credit ? CREDIT_SKIP : 0;
    pack_open = 1'b1;
  endfunction

  function automatic void close_flit();
    tx_q.push_back(pack_flit);
    pack_open = 1'b0;
    flits_closed++;
  endfunction

  function automatic void pad_flit();
    if (pack_open) begin
      pack_flit.payload[8*pack_pos+:8] = {4'($urandom), 4'(URA_SLOT_NOP)};
      close_flit();
    end
  endfunction

  function automatic void put_slot(ref byte unsigned slot[$], input bit legal);
    int unsigned remaining;
    bit next_credit = 1'b0;
    if (!pack_open) begin
      open_flit(($urandom % 4) == 0);
    end
    remaining = payload_len - pack_pos;
    if (slot.size() > remaining) begin
      next_credit = ($urandom % 3) == 0;
      if (legal && slot.size() - remaining > payload_len - (next_credit ? CREDIT_SKIP : 0)) begin
        next_credit = 1'b0;
      end
      if (force_next_credit) begin
        next_credit = 1'b1;
      end
    end
    foreach (slot[i]) begin
      if (!pack_open) begin
        open_flit(next_credit);
      end
      pack_flit.payload[8*pack_pos+:8] = slot[i];
      pack_pos++;
      slot_end_flit = flits_closed;
      if (pack_pos == payload_len) begin
        close_flit();
      end
    end
  endfunction

  // Encoder: a random record of a table entry into slot bytes
  function automatic void gen_record(input int unsigned force_type, input int unsigned force_len,
                                     input bit expected);
    int unsigned slot_type;
    int unsigned index;
    int unsigned length;
    int unsigned len_value;
    int unsigned width;
    ura_prs_entry_t entry;
    byte unsigned slot[$];
    expect_t record;

    if (force_type != 0) begin
      slot_type = force_type;
    end else begin
      do begin
        slot_type = rand_range(1, STATE_TYPES - 1);
      end while (!csr_prs_table[gen_state*STATE_TYPES+slot_type].valid ||
                 slot_type == reserved_type);
    end
    index = gen_state * STATE_TYPES + slot_type;
    entry = csr_prs_table[index];

    // Length
    len_value = 0;
    if (force_len != 0) begin
      length = force_len;
      len_value = force_len - entry.len_base;
    end else if (entry.len_width == 0) begin
      length = entry.len_base;
    end else begin
      int unsigned low = (min_len[index] > entry.len_base) ? min_len[index] - entry.len_base : 0;
      int unsigned high = min_u((1 << entry.len_width) - 1, payload_len - entry.len_base);
      len_value = rand_range(low, high);
      length = entry.len_base + len_value;
    end

    // Random record fields over random filler
    for (int unsigned i = 0; i < length; i++) begin
      slot.push_back(8'($urandom));
    end
    for (int unsigned lane = 0; lane < URA_REC_FIELDS; lane++) begin
      if (entry.field[lane].en) begin
        put_bits(slot, entry.field[lane].offset, entry.field[lane].width_m1 + 1, {$urandom, $urandom
                 });
      end
    end
    if (entry.len_width != 0) begin
      put_bits(slot, entry.len_offset, entry.len_width, 64'(len_value));
    end
    put_bits(slot, 0, 4, 64'(slot_type));

    // Expected record from the table definition
    record.chan = entry.chan;
    record.rec  = '0;
    for (int unsigned lane = 0; lane < URA_REC_FIELDS; lane++) begin
      if (entry.field[lane].en) begin
        width = entry.field[lane].width_m1 + 1;
        record.rec[lane*URA_REC_LANE_BITS+:URA_REC_LANE_BITS] =
            model_field(slot, entry.field[lane].offset, width);
      end
    end

    if (expected) begin
      exp_q.push_back(record);
    end
    gen_state = entry.next_state;

    // Padding before the slot now and then, and now and then a flit that
    // holds nothing but a NOP
    if (pad_enable && pack_open && ($urandom % 12) == 0) begin
      pad_flit();
    end
    if (pad_enable && !pack_open && ($urandom % 24) == 0) begin
      open_flit(1'($urandom));
      pad_flit();
    end
    put_slot(slot, 1'b1);
    if (expected) begin
      end_flit_q.push_back(slot_end_flit);
    end
  endfunction

  function automatic void gen_stream(input int unsigned records);
    for (int unsigned i = 0; i < records; i++) begin
      gen_record(0, 0, 1'b1);
    end
    pad_flit();
  endfunction

  // Payload writer: obeys the room flag, as the retry unit does
  always @(negedge clk) begin
    rty_prs_valid_r4   <= 1'b0;
    rty_prs_payload_r4 <= {$urandom, $urandom, $urandom};
    rty_prs_credit_r4  <= 1'($urandom);
    if (rst_n && !lan_all_down && tx_q.size() != 0) begin
      if (!prs_rty_room_r4) begin
        cov_full++;
      end else if (($urandom % 100) < write_rate) begin
        rty_prs_valid_r4   <= 1'b1;
        rty_prs_payload_r4 <= tx_q[0].payload;
        rty_prs_credit_r4  <= tx_q[0].credit;
        void'(tx_q.pop_front());
        last_write_cycle = cycle + 1;
        write_cycle_q.push_back(cycle + 1);
      end
    end
  end

  // Record and event monitor
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (prs_vc_valid_r6) begin
        expect_t want;
        if (exp_q.size() == 0) begin
          fail($sformatf("unexpected record at cycle %0d", cycle));
        end
        want = exp_q.pop_front();
        if (prs_vc_chan_r6 !== want.chan) begin
          fail($sformatf("channel %0d, expected %0d at cycle %0d", prs_vc_chan_r6, want.chan, cycle
               ));
        end
        for (int unsigned lane = 0; lane < URA_REC_FIELDS; lane++) begin
          if (prs_vc_rec_r6[lane*64+:64] !== want.rec[lane*64+:64]) begin
            fail($sformatf(
                 "lane %0d is %h, expected %h at cycle %0d",
                 lane,
                 prs_vc_rec_r6[lane*64+:64],
                 want.rec[lane*64+:64],
                 cycle
                 ));
          end
        end
        checks++;
        arrival_q.push_back(cycle);
      end
      if (prs_csr_evt.bad_slot) begin
        evt_slot_count++;
      end
      if (prs_csr_evt.bad_length) begin
        evt_length_count++;
      end

      // Coverage of framing corners
      if (u_dut.take_r5 && !u_dut.fits_head_r5) begin
        cov_straddle++;
      end
      if (u_dut.fifo_pop_r5 == 2'd2) begin
        cov_pop_two++;
      end
      if (u_dut.frame_r5 && u_dut.slot_nop_r5) begin
        cov_nop++;
      end
      if (u_dut.head_ready_r5 && !u_dut.frame_r5) begin
        cov_wait_next++;
      end
      if (u_dut.take_r5 && u_dut.entry_r5.len_width != 0) begin
        cov_len_field++;
      end
      if (u_dut.take_r5 && u_dut.nop_after_r5) begin
        cov_nop_after++;
      end
    end
  end

  // Sequencing tasks, all changes made just after a rising edge
  task automatic step(input int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      #2;
    end
  endtask

  task automatic flush();
    tx_q.delete();
    exp_q.delete();
    arrival_q.delete();
    write_cycle_q.delete();
    end_flit_q.delete();
    flits_closed = 0;
    gen_state = 0;
    pack_open = 1'b0;
    force_next_credit = 1'b0;
    pad_enable = 1'b1;
    reserved_type = 0;
  endtask

  task automatic link_down(input int unsigned cycles, input ura_fec_e fec_mode);
    lan_all_down = 1'b1;
    step(1);
    flush();
    step(cycles);
    lan_all_fec_mode = fec_mode;
    payload_len = ura_payload_bytes(fec_mode);
    evt_slot_count = 0;
    evt_length_count = 0;
    lan_all_down = 1'b0;
  endtask

  task automatic drain(input string what);
    int unsigned waited = 0;
    while (exp_q.size() != 0 || tx_q.size() != 0) begin
      step(1);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail($sformatf(
             "%s: timeout with %0d records and %0d flits left", what, exp_q.size(), tx_q.size()));
      end
    end
    step(4);
    if (exp_q.size() != 0) begin
      fail($sformatf("%s: records missing", what));
    end
    if (evt_slot_count != 0 || evt_length_count != 0) begin
      fail($sformatf("%s: protocol error on legal traffic", what));
    end
  endtask

  function automatic ura_fec_e random_fec();
    return ura_fec_e'($urandom % 2);
  endfunction

  function automatic int unsigned random_rate();
    case ($urandom % 4)
      0: return 100;
      1: return 70;
      2: return 30;
      default: return 5;
    endcase
  endfunction

  // First-slot and second-slot latency on an idle parser
  task automatic latency_case(input bit credit);
    int unsigned write_cycle;
    byte unsigned slot[$];
    link_down(2, URA_FEC_SSC3);
    load_default_table();
    write_rate = 100;
    step(3);
    pad_enable = 1'b0;
    open_flit(credit);
    gen_record(URA_SLOT_B, 0, 1'b1);
    gen_record(URA_SLOT_MSG, 0, 1'b1);
    pad_flit();
    drain("latency");
    write_cycle = last_write_cycle;
    if (arrival_q.size() != 2) begin
      fail("latency case lost a record");
    end
    if (arrival_q[0] - write_cycle != 2 || arrival_q[1] - write_cycle != 3) begin
      fail($sformatf(
           "slot latency %0d and %0d cycles after the write, expected 2 and 3",
           arrival_q[0] - write_cycle,
           arrival_q[1] - write_cycle
           ));
    end
    checks++;
    slot.delete();
  endtask

  // Slot length of a default entry, random where a length field allows
  function automatic int unsigned random_length(input int unsigned slot_type);
    ura_prs_entry_t entry = csr_prs_table[slot_type];
    if (entry.len_width == 0) begin
      return entry.len_base;
    end
    return rand_range(
        min_len[slot_type], min_u(entry.len_base + (1 << entry.len_width) - 1, payload_len)
    );
  endfunction

  // One flit a cycle, each with one slot, or a slot behind a stream last
  // chunk sized to make it straddle, and NOP padding after it. Every record
  // must arrive one cycle after the previous one or two cycles after the
  // write of the flit it ends in, whichever is later, and the FIFO must never
  // fill.
  task automatic throughput_case(input ura_fec_e fec_mode);
    int unsigned kinds[$];
    int unsigned length;
    int unsigned first_length;
    int unsigned low;
    int unsigned high;
    int unsigned area;
    int unsigned full_before;
    int unsigned previous;
    int unsigned want;
    int unsigned last_max;

    link_down(2, fec_mode);
    load_default_table();
    last_max = csr_prs_table[URA_SLOT_STRM_LAST].len_base +
        (1 << csr_prs_table[URA_SLOT_STRM_LAST].len_width) - 1;
    write_rate = 100;
    pad_enable = 1'b0;
    for (int unsigned slot_type = URA_SLOT_AR; slot_type <= URA_SLOT_STRM_JOIN; slot_type++) begin
      kinds.push_back(slot_type);
    end

    for (int unsigned round = 0; round < THROUGHPUT_ROUNDS; round++) begin
      kinds.shuffle();
      foreach (kinds[i]) begin
        length = random_length(kinds[i]);
        open_flit(($urandom % 3) == 0);
        area = payload_len - pack_pos;
        low  = (area > length) ? area - length + 1 : 1;
        low  = (low > min_len[URA_SLOT_STRM_LAST]) ? low : min_len[URA_SLOT_STRM_LAST];
        high = min_u(area - 1, last_max);
        if (($urandom % 2) == 0 && low <= high) begin
          first_length = rand_range(low, high);
          gen_record(URA_SLOT_STRM_LAST, first_length, 1'b1);
        end
        gen_record(kinds[i], length, 1'b1);
        pad_flit();
      end
    end

    full_before = cov_full;
    drain("throughput");
    if (cov_full != full_before) begin
      fail("payload FIFO filled at one flit a cycle");
    end
    if (arrival_q.size() != end_flit_q.size()) begin
      fail("throughput case lost a record");
    end
    previous = 0;
    foreach (arrival_q[i]) begin
      want = write_cycle_q[end_flit_q[i]] + 2;
      if (i != 0 && previous + 1 > want) begin
        want = previous + 1;
      end
      if (arrival_q[i] != want) begin
        fail($sformatf(
             "throughput record %0d arrived at cycle %0d, expected %0d", i, arrival_q[i], want));
      end
      previous = arrival_q[i];
      checks++;
    end
    pad_enable = 1'b1;
  endtask

  task automatic traffic_case(input bit default_table, input int unsigned records);
    link_down(rand_range(1, 4), random_fec());
    if (default_table) begin
      load_default_table();
    end else begin
      load_random_table();
    end
    fix_table();
    write_rate = random_rate();
    gen_stream(records);
    drain(default_table ? "default table" : "random table");
  endtask

  // Link down or reset in mid-traffic, then a write in the first cycle after
  task automatic interrupt_case(input bit use_reset);
    link_down(2, random_fec());
    load_random_table();
    fix_table();
    write_rate = 100;
    gen_stream(200);
    step(rand_range(5, 120));
    if (use_reset) begin
      rst_n = 1'b0;
      step(1);
      flush();
      step(2);
      rst_n = 1'b1;
    end else begin
      lan_all_down = 1'b1;
      step(1);
      flush();
      step(2);
      lan_all_down = 1'b0;
    end
    if (u_dut.fifo_count_r5 != 0 || u_dut.frame_state_r5 != 1'b0 || !u_dut.frame_start_r5) begin
      fail("link state not cleared");
    end
    checks++;
    gen_stream(60);
    drain(use_reset ? "after reset" : "after link down");
  endtask

  // Legal prefix, then one bad slot, then more flits that must not be parsed
  task automatic error_case(input error_kind_e kind);
    ura_prs_entry_t entry;
    byte unsigned slot[$];
    int unsigned gap;
    int unsigned waited;
    int unsigned flits_to_error;

    link_down(2, random_fec());
    load_random_table();
    reserved_type = rand_range(1, STATE_TYPES - 1);
    fix_table();
    write_rate = random_rate();

    entry = '0;
    entry.valid = 1'b1;
    entry.chan = ura_chan_e'($urandom % URA_NUM_CHAN);
    set_field(entry, 0, 4, 8);
    case (kind)
      ERR_BAD_SLOT: begin
        entry.valid = 1'b0;
      end
      ERR_ZERO_LENGTH: begin
        entry.len_width  = 3'(rand_range(1, 7));
        entry.len_offset = 9'(rand_range(4, 20));
      end
      ERR_OVER_LENGTH: begin
        if (($urandom % 2) == 0) begin
          entry.len_base = 6'(rand_range(payload_len + 1, 63));
        end else begin
          entry.len_base   = 6'(payload_len - 2);
          entry.len_width  = 3'd3;
          entry.len_offset = 9'd12;
        end
      end
      default: begin
        entry.len_width  = 3'd6;
        entry.len_offset = 9'd4;
      end
    endcase
    csr_prs_table[reserved_type] = entry;
    csr_prs_table[STATE_TYPES+reserved_type] = entry;
    min_len[reserved_type] = 2;
    min_len[STATE_TYPES+reserved_type] = 2;

    gen_stream(rand_range(0, 40));
    if (kind == ERR_THREE_FLITS) begin
      // A legal slot leaves 1 to 6 bytes, then a full-payload slot would need
      // those bytes, all of a flit with a credit block, and a third flit
      gap = rand_range(1, CREDIT_SKIP - 1);
      pad_enable = 1'b0;
      open_flit(1'b0);
      gen_record(reserved_type, payload_len - gap, 1'b1);
      force_next_credit = 1'b1;
      gen_record(reserved_type, payload_len, 1'b0);
      force_next_credit = 1'b0;
    end else begin
      for (int unsigned i = 0; i < 4; i++) begin
        slot.push_back(8'($urandom));
      end
      if (kind == ERR_ZERO_LENGTH) begin
        put_bits(slot, entry.len_offset, entry.len_width, 64'd0);
      end
      if (kind == ERR_OVER_LENGTH && entry.len_width != 0) begin
        put_bits(slot, entry.len_offset, entry.len_width, 64'(rand_range(3, 7)));
      end
      put_bits(slot, 0, 4, 64'(reserved_type));
      put_slot(slot, 1'b1);
    end

    // Traffic behind the error fills the FIFO and is never parsed
    pad_enable = 1'b1;
    flits_to_error = tx_q.size() + 1;
    while (tx_q.size() < flits_to_error + URA_PRS_FIFO_DEPTH + 2) begin
      gen_record(0, 0, 1'b0);
    end
    pad_flit();

    waited = 0;
    while (exp_q.size() != 0 || (evt_slot_count + evt_length_count) == 0) begin
      step(1);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail($sformatf("error case %s: no event, %0d records left", kind.name(), exp_q.size()));
      end
    end
    // The FIFO must fill behind the halted parser and stay full
    waited = 0;
    while (prs_rty_room_r4) begin
      step(1);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        fail($sformatf("%s: parser kept consuming after the error", kind.name()));
      end
    end
    step(50);
    if (kind == ERR_BAD_SLOT && (evt_slot_count != 1 || evt_length_count != 0)) begin
      fail($sformatf(
           "bad slot gave %0d slot and %0d length events", evt_slot_count, evt_length_count));
    end
    if (kind != ERR_BAD_SLOT && (evt_slot_count != 0 || evt_length_count != 1)) begin
      fail($sformatf(
           "%s gave %0d slot and %0d length events", kind.name(), evt_slot_count, evt_length_count
           ));
    end
    if (prs_rty_room_r4 || tx_q.size() == 0) begin
      fail($sformatf("%s: parser kept consuming after the error", kind.name()));
    end
    checks += 2;
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    checks = 0;
    cycle = 0;
    cov_straddle = 0;
    cov_pop_two = 0;
    cov_nop = 0;
    cov_full = 0;
    cov_wait_next = 0;
    cov_len_field = 0;
    cov_nop_after = 0;
    rst_n = 1'b0;
    lan_all_down = 1'b1;
    lan_all_fec_mode = URA_FEC_SSC3;
    payload_len = URA_PAYLOAD_FEC_BYTES;
    csr_prs_table = '0;
    write_rate = 100;
    flush();
    step(3);
    rst_n = 1'b1;
    step(2);

    // Directed latency, with and without a credit block
    latency_case(1'b0);
    latency_case(1'b1);

    // One flit a cycle with NOP padding
    throughput_case(URA_FEC_SSC3);
    throughput_case(URA_FEC_NONE);

    // Default layouts, then random tables
    for (int unsigned i = 0; i < 4; i++) begin
      traffic_case(1'b1, 300);
    end
    for (int unsigned i = 0; i < 24; i++) begin
      traffic_case(1'b0, 250);
    end

    // Link down and reset under traffic
    interrupt_case(1'b0);
    interrupt_case(1'b1);
    interrupt_case(1'b0);

    // Protocol errors
    for (int unsigned i = 0; i < 2; i++) begin
      error_case(ERR_BAD_SLOT);
      error_case(ERR_ZERO_LENGTH);
      error_case(ERR_OVER_LENGTH);
      error_case(ERR_THREE_FLITS);
    end

    // Legal traffic again after the last error
    traffic_case(1'b0, 100);

    $display(
        "coverage: straddle %0d, pop two %0d, nop %0d, nop after %0d, full %0d, wait %0d, length field %0d",
        cov_straddle, cov_pop_two, cov_nop, cov_nop_after, cov_full, cov_wait_next, cov_len_field);
    if (cov_straddle == 0 || cov_pop_two == 0 || cov_nop == 0 || cov_nop_after == 0 ||
        cov_full == 0 || cov_wait_next == 0 || cov_len_field == 0) begin
      fail("a framing corner was never reached");
    end
    $display("PASS prs %0d checks", checks);
    $finish;
  end

endmodule
