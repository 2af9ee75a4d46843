// Formatter and parser back to back through a flit model, with the table written over APB
// verilator lint_off WIDTHEXPAND  // narrow record fields meet int counters throughout
// verilator lint_off WIDTHTRUNC
// verilator lint_off BLKSEQ  // testbench bookkeeping in clocked processes is blocking on purpose
`timescale 1ps / 1ps
module tb_fmtprs #(
    parameter int unsigned IMAGE_SEED = 1
);
  import ura_pkg::*;
  import ura_fmt_rom_pkg::*;
  import tb_fmtprs_pkg::*;

  localparam int CREDIT_BYTES = URA_CREDIT_BYTES;
  localparam int CREDIT_LATE_LIMIT = 3;
  localparam int WAIT_LIMIT = 20000;
  localparam int MAX_FAILURES = 20;

  // Run size
  localparam int BASE_RECORDS = 300;
  localparam int VARIANT_ROUNDS = 3;
  localparam int VARIANT_RECORDS = 200;
  localparam int IMAGE_RECORDS = 800;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_PROTOCOL_ERRORS = 12'h078;
  localparam logic [11:0] REG_PRS_CTRL = 12'h800;
  localparam int PRS_STRIDE = 'h40;

  typedef enum int {
    TAKE_ALWAYS,
    TAKE_RANDOM,
    TAKE_HOLD
  } take_mode_e;

  typedef enum int {
    ERROR_NONE,
    ERROR_SLOT,
    ERROR_LENGTH
  } error_e;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5000 clk = ~clk;
  end

  // APB and register file
  logic [URA_APB_ADDR_BITS-1:0] apb_paddr;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [URA_APB_DATA_BITS-1:0] apb_pwdata;
  logic apb_pready;
  logic [URA_APB_DATA_BITS-1:0] apb_prdata;
  logic apb_pslverr;
  logic irq;
  ura_csr_cfg_t csr_all_cfg;
  ura_prs_table_t csr_prs_table;
  logic prt_lan_fatal;
  ura_lan_status_t lan_csr_status;
  ura_prs_evt_t prs_csr_evt;

  ura_prt_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_paddr(apb_paddr),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(4'hF),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .csr_all_cfg(csr_all_cfg),
      .csr_prs_table(csr_prs_table),
      .prt_lan_fatal(prt_lan_fatal),
      .lan_csr_status(lan_csr_status),
      .lan_csr_evt('0),
      .itg_csr_evt('0),
      .rty_csr_evt('0),
      .prs_csr_evt(prs_csr_evt),
      .vc_csr_evt('0)
  );

  // One formatter for every shipped set and random image; those not in use are held down
  logic [2:0] active;
  logic lan_all_down;
  ura_fec_e lan_all_fec_mode;
  logic vc_fmt_valid_t1;
  ura_chan_e vc_fmt_chan_t1;
  ura_rec_image_t vc_fmt_rec_t1;
  logic [NUM_SETS-1:0] fmt_vc_ready;
  logic [NUM_SETS-1:0] fmt_rty_valid;
  ura_payload_t fmt_rty_payload[NUM_SETS];
  logic [NUM_SETS-1:0] fmt_rty_credit;
  ura_fmt_evt_t fmt_csr_evt[NUM_SETS];
  fmt_pc_t fmt_entry_pc[NUM_SETS];
  logic [NUM_SETS-1:0] fmt_overrun;
  logic [NUM_SETS-1:0] fmt_taken;
  logic [NUM_SETS-1:0] fmt_held;
  longint unsigned branches_taken[NUM_SETS];
  longint unsigned held_under_branch[NUM_SETS];
  logic rty_fmt_take_t3;
  logic rty_fmt_credit_due;

  for (genvar index = 0; index < NUM_SETS; index++) begin : g_fmt
    localparam fmt_image_t IMAGE = (index < SHIPPED_SETS) ? fmt_image(fmt_set_e'(index)) :
        fmt_image_t'(random_image(IMAGE_SEED + index - SHIPPED_SETS));

    ura_fmt #(
        .IMAGE(IMAGE)
    ) u_fmt (
        .clk(clk),
        .rst_n(rst_n),
        .vc_fmt_valid_t1(vc_fmt_valid_t1 && active == 3'(index)),
        .vc_fmt_chan_t1(vc_fmt_chan_t1),
        .vc_fmt_rec_t1(vc_fmt_rec_t1),
        .fmt_vc_ready_t1(fmt_vc_ready[index]),
        .fmt_rty_valid_t3(fmt_rty_valid[index]),
        .fmt_rty_payload_t3(fmt_rty_payload[index]),
        .fmt_rty_credit_t3(fmt_rty_credit[index]),
        .rty_fmt_take_t3(rty_fmt_take_t3 && active == 3'(index)),
        .rty_fmt_credit_due(rty_fmt_credit_due),
        .lan_all_fec_mode(lan_all_fec_mode),
        .lan_all_down(lan_all_down || active != 3'(index)),
        .fmt_csr_evt(fmt_csr_evt[index])
    );

    assign fmt_entry_pc[index] = u_fmt.entry_fetch.pc;
    assign fmt_overrun[index]  = fmt_csr_evt[index].rom_overrun;
    assign fmt_taken[index]    = u_fmt.exec_taken;
    assign fmt_held[index]     = u_fmt.exec_taken && u_fmt.accept;

    // The model runs the image built again at run time, which must equal the
    // one built at elaboration
    if (index >= SHIPPED_SETS) begin : g_same
      initial begin
        if (image_bits_t'(IMAGE) != random_image(IMAGE_SEED + index - SHIPPED_SETS)) begin
          $display("FAIL fmtprs: random image %0d differs between elaboration and run time",
                   IMAGE_SEED + index - SHIPPED_SETS);
          $fatal(1);
        end
      end
    end
  end

  logic fmt_ready;
  logic fmt_valid;
  ura_payload_t fmt_payload;
  logic fmt_credit;
  assign fmt_ready = fmt_vc_ready[active];
  assign fmt_valid = fmt_rty_valid[active];
  assign fmt_payload = fmt_rty_payload[active];
  assign fmt_credit = fmt_rty_credit[active];

  // Parser
  logic rty_prs_valid_r4;
  logic link_offer;
  ura_payload_t link_payload;
  logic link_credit;
  logic prs_rty_room_r4;
  logic prs_vc_valid_r6;
  ura_chan_e prs_vc_chan_r6;
  ura_rec_image_t prs_vc_rec_r6;

  assign rty_prs_valid_r4 = link_offer && prs_rty_room_r4;

  ura_prs u_prs (
      .clk(clk),
      .rst_n(rst_n),
      .rty_prs_valid_r4(rty_prs_valid_r4),
      .rty_prs_payload_r4(link_payload),
      .rty_prs_credit_r4(link_credit),
      .prs_rty_room_r4(prs_rty_room_r4),
      .prs_vc_valid_r6(prs_vc_valid_r6),
      .prs_vc_chan_r6(prs_vc_chan_r6),
      .prs_vc_rec_r6(prs_vc_rec_r6),
      .csr_prs_table(csr_prs_table),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .prs_csr_evt(prs_csr_evt)
  );

  // Test state
  typedef logic [URA_PRS_ENTRIES-1:0] entry_mask_t;
  int unsigned seed;
  longint unsigned cycle;
  int failures;
  int set;
  ura_fec_e fec;
  ura_prs_table_t table_model;
  bit table_loaded;
  bit model_state;

  // Stimulus and expectations
  ura_chan_e send_chan[$];
  ura_rec_image_t send_rec[$];
  int valid_gap_percent;
  slot_image_t expect_slot[$];
  parse_result_t expect_out[$];
  longint unsigned accepted;
  longint unsigned received;
  longint unsigned faithful;
  longint unsigned altered;
  longint error_index;
  error_e error_kind;
  int events_slot;
  int events_length;

  // Flit model
  take_mode_e take_mode;
  int take_percent;
  int feed_percent;
  bit credit_on;
  int credit_gap;
  int credit_late;
  int credit_late_worst;
  longint unsigned credit_flits;
  longint unsigned flits_taken;
  ura_payload_t link_queue[$];
  bit link_credit_queue[$];
  bit take_pulse;
  bit corrupt_armed;
  logic [3:0] corrupt_type;
  int corrupt_position = -1;

  // Slot stream check
  bit slot_open;
  slot_image_t slot_now;
  int slot_have;
  longint unsigned slots_started;
  int slot_offset[$];
  bit offset_reached[NUM_SETS][2][4][64];
  int boundary_inserts;
  bit kind_seen[NUM_SETS][2][URA_NUM_CHAN][KIND_COUNT];
  longint unsigned words_seen[NUM_SETS][8];

  function automatic void fail(input string why);
    failures++;
    if (failures <= MAX_FAILURES) begin
      $display("FAIL fmtprs set %0d fec %0d cycle %0d: %s", set, fec, cycle, why);
    end
    if (failures == MAX_FAILURES) begin
      $display("FAIL fmtprs: stopping after %0d failures", failures);
      $fatal(1);
    end
  endfunction

  // The clocked processes draw from their own generators, so the stimulus does
  // not depend on the order in which the simulator runs them at an edge. With
  // one shared generator an instrumented build drew a different test.
  localparam int STREAM_DISPATCH = 0;
  localparam int STREAM_FLIT = 1;
  localparam int STREAM_LINK = 2;
  logic [31:0] stream_state[3];

  function automatic logic [31:0] stream_next(int stream);
    logic [31:0] value;
    value = stream_state[stream];
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    stream_state[stream] = value;
    return value;
  endfunction

  function automatic int stream_range(int stream, int low, int high);
    return low + int'(stream_next(stream) % 32'(high - low + 1));
  endfunction

  function automatic int payload_length();
    return int'(ura_payload_bytes(fec));
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Dispatch: one record a cycle at most, held until taken
  always @(posedge clk) begin
    if (vc_fmt_valid_t1 && fmt_ready) begin
      record_accepted(send_chan.pop_front(), send_rec.pop_front());
    end
    if (send_rec.size() > 0 && (stream_range(STREAM_DISPATCH, 0, 99) >= valid_gap_percent ||
                                vc_fmt_valid_t1)) begin
      vc_fmt_valid_t1 <= 1'b1;
      vc_fmt_chan_t1 <= send_chan[0];
      vc_fmt_rec_t1 <= send_rec[0];
    end else begin
      vc_fmt_valid_t1 <= 1'b0;
      for (int lane = 0; lane < URA_REC_BITS / 32; lane++) begin
        vc_fmt_rec_t1[32*lane+:32] <= stream_next(STREAM_DISPATCH);
      end
      vc_fmt_chan_t1 <= ura_chan_e'(stream_range(STREAM_DISPATCH, 0, 6));
    end
  end

  // The model predicts the slot and the parser's record for every accepted record
  function automatic void record_accepted(ura_chan_e chan, ura_rec_image_t rec);
    slot_image_t slot, layout;
    parse_result_t result;
    int entry, words;
    slot = run_program(set, fec, chan, rec, 1, entry, words);
    kind_seen[set][fec][chan][record_kind(chan, rec)] = 1'b1;
    words_seen[set][(words > 7) ? 7 : words]++;

    // Entry word picked in t1 against the model's entry
    if (int'(fmt_entry_pc[set]) != entry) begin
      fail($sformatf("channel %0d kind %0d: entry %02x of %0d words, formatter picked %02x", chan,
                     record_kind(chan, rec), entry, words, fmt_entry_pc[set]));
    end
    if (set < SHIPPED_SETS && set != SET_SEQ && words != 1) begin
      fail($sformatf("channel %0d kind %0d: program at %02x ran %0d words", chan,
                     record_kind(chan, rec), entry, words));
    end
    layout = (set < SHIPPED_SETS) ? encode_layout(set, fec, chan, rec) : slot;
    if (slot.length < 0 || slot.length != layout.length || slot.bits != layout.bits) begin
      fail($sformatf("model fault: channel %0d program gives %0d bytes %s, layout %0d bytes %s",
                     chan, slot.length, hex_bytes(slot.bits, 58), layout.length,
                     hex_bytes(layout.bits, 58)));
    end
    expect_slot.push_back(slot);
    if (error_index < 0) begin
      result = parse_slot(table_model, model_state, slot, fec);
      if (result.bad_slot || result.bad_length) begin
        error_index = longint'(accepted);
        error_kind  = result.bad_slot ? ERROR_SLOT : ERROR_LENGTH;
      end else begin
        if (result.length != slot.length) begin
          fail($sformatf("table fault: type %0d table length %0d, slot %0d", slot.bits[3:0],
                         result.length, slot.length));
        end
        if (result.chan == chan && result.rec == rec) faithful++;
        else altered++;
        model_state = result.next_state;
      end
      expect_out.push_back(result);
    end
    accepted++;
  endfunction

  // Front flit taken by the retry model, checked and queued for the parser
  always @(posedge clk) begin
    ura_payload_t sent;
    if (rst_n && fmt_valid && rty_fmt_take_t3) begin
      sent = fmt_payload;
      check_flit(sent);
      if (corrupt_position >= 0) sent[8*corrupt_position+:4] = corrupt_type;
      corrupt_position = -1;
      if (fmt_credit) begin
        for (int b = 0; b < CREDIT_BYTES; b++) sent[8*b+:8] = 8'(stream_next(STREAM_FLIT));
      end
      link_queue.push_back(sent);
      link_credit_queue.push_back(fmt_credit);
      flits_taken++;
    end

    // Credit due rises at random and falls once a block has been sent. It is
    // also dropped with the link or the requests, which ends the lag count
    // without a block, so that count restarts whenever due is low.
    if (lan_all_down || !credit_on) begin
      rty_fmt_credit_due <= 1'b0;
    end else if (rty_fmt_credit_due && fmt_valid && rty_fmt_take_t3 && fmt_credit) begin
      rty_fmt_credit_due <= 1'b0;
    end else if (!rty_fmt_credit_due && stream_range(STREAM_FLIT, 1, credit_gap) == 1) begin
      rty_fmt_credit_due <= 1'b1;
    end
    if (!rty_fmt_credit_due) credit_late = 0;

    case (take_mode)
      TAKE_ALWAYS: rty_fmt_take_t3 <= 1'b1;
      TAKE_RANDOM: rty_fmt_take_t3 <= stream_range(STREAM_FLIT, 0, 99) < take_percent;
      default: rty_fmt_take_t3 <= take_pulse;
    endcase
    take_pulse = 1'b0;
  end

  // Payload bytes of one flit against the expected slot stream
  function automatic void check_flit(ref ura_payload_t payload);
    int length, position, take;
    length = payload_length();
    position = 0;
    if (fmt_credit) begin
      if (!rty_fmt_credit_due) fail("credit block in a flit sent while no block was due");
      position = CREDIT_BYTES;
      credit_flits++;
      credit_late = 0;
    end else if (rty_fmt_credit_due) begin
      credit_late++;
      if (credit_late > credit_late_worst) credit_late_worst = credit_late;
      if (credit_late > CREDIT_LATE_LIMIT) begin
        fail($sformatf("%0d flits sent without a block while one was due", credit_late));
      end
    end
    for (int b = length; b < URA_PAYLOAD_MAX_BYTES; b++) begin
      if (payload[8*b+:8] != 8'h00) fail($sformatf("payload byte %0d past the payload is %02x", b, payload[8*b+:8]));
    end
    while (position < length) begin
      if (slot_open) begin
        take = slot_now.length - slot_have;
        if (take > length - position) take = length - position;
        for (int b = 0; b < take; b++) begin
          if (payload[8*(position+b)+:8] != slot_now.bits[8*(slot_have+b)+:8]) begin
            fail($sformatf("slot %0d byte %0d at payload byte %0d expected %02x seen %02x (slot %s)",
                           slots_started - 1, slot_have + b, position + b,
                           slot_now.bits[8*(slot_have+b)+:8], payload[8*(position+b)+:8],
                           hex_bytes(slot_now.bits, slot_now.length)));
            break;
          end
        end
        slot_have += take;
        position += take;
        if (slot_have == slot_now.length) slot_open = 0;
      end else if (payload[8*position+:4] == URA_SLOT_NOP) begin
        for (int b = position; b < length; b++) begin
          if (payload[8*b+:8] != 8'h00) begin
            fail($sformatf("padding byte %0d is %02x", b, payload[8*b+:8]));
            break;
          end
        end
        position = length;
      end else begin
        if (expect_slot.size() == 0) begin
          fail($sformatf("slot of type %0d at payload byte %0d with no record sent",
                         payload[8*position+:4], position));
          return;
        end
        slot_now = expect_slot.pop_front();
        slot_open = 1;
        slot_have = 0;
        slot_offset.push_back(position);
        note_offset(position);
        if (corrupt_armed && error_index < 0) begin
          corrupt_armed = 0;
          corrupt_position = position;
          error_index = longint'(slots_started);
          error_kind = ERROR_SLOT;
          while (expect_out.size() > int'(error_index - longint'(received))) void'(expect_out.pop_back());
        end
        slots_started++;
      end
    end
  endfunction

  // Offsets reached by the slot kinds of the offset sweep, and inserts across the boundary
  function automatic void note_offset(int position);
    int kind;
    case (slot_now.bits[3:0])
      URA_SLOT_STRM_MID: kind = 0;
      URA_SLOT_W_PART: kind = 1;
      URA_SLOT_B: kind = 2;
      URA_SLOT_MSG: kind = 3;
      default: kind = -1;
    endcase
    if (kind >= 0 && slot_now.length == ((kind == 0) ? payload_length() : slot_now.length)) begin
      offset_reached[set][fec][kind][position] = 1'b1;
    end
    if ((slot_now.bits[3:0] == URA_SLOT_W_PART && position >= payload_length() - 2) ||
        (slot_now.bits[3:0] == URA_SLOT_B && position == payload_length() - 1) ||
        (slot_now.bits[3:0] == URA_SLOT_STRM_MID && fec == URA_FEC_NONE && position >= 1 && position <= 4)) begin
      boundary_inserts++;
    end
  endfunction

  // Link to the parser; the type of a marked slot start is damaged on the way
  always @(posedge clk) begin
    if (rty_prs_valid_r4) begin
      void'(link_queue.pop_front());
      void'(link_credit_queue.pop_front());
    end
    if (link_queue.size() > 0 && stream_range(STREAM_LINK, 0, 99) < feed_percent) begin
      link_offer <= 1'b1;
      link_payload <= link_queue[0];
      link_credit <= link_credit_queue[0];
    end else begin
      link_offer <= 1'b0;
    end
  end

  // Records and protocol errors out of the parser
  always @(posedge clk) begin
    parse_result_t expected;
    if (rst_n && prs_vc_valid_r6) begin
      if (expect_out.size() == 0 || (error_index >= 0 && longint'(received) >= error_index)) begin
        fail($sformatf("record %0d on channel %0d with none expected", received, prs_vc_chan_r6));
      end else begin
        expected = expect_out.pop_front();
        if (prs_vc_chan_r6 != expected.chan || prs_vc_rec_r6 != expected.rec) begin
          fail($sformatf("record %0d expected channel %0d %h seen channel %0d %h", received,
                         expected.chan, expected.rec, prs_vc_chan_r6, prs_vc_rec_r6));
        end
      end
      received++;
    end
    if (rst_n && prs_csr_evt.bad_slot) events_slot++;
    if (rst_n && prs_csr_evt.bad_length) events_length++;
    if (rst_n && (prs_csr_evt.bad_slot || prs_csr_evt.bad_length) && error_index < 0) begin
      fail($sformatf("protocol error event %b with no error expected after %0d records", prs_csr_evt,
                     received));
    end
    if (rst_n && fmt_overrun != '0) fail("rom_overrun pulsed");

    // Taken branches, and records sent to the hold register by one
    for (int index = 0; index < NUM_SETS; index++) begin
      if (rst_n && fmt_taken[index]) branches_taken[index]++;
      if (rst_n && fmt_held[index]) held_under_branch[index]++;
    end
  end

  // APB firmware
  task automatic apb(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr);
    int waited;
    @(posedge clk);
    apb_paddr <= addr;
    apb_pwrite <= write;
    apb_pwdata <= wdata;
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    @(posedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 16) begin
        fail($sformatf("no PREADY at %03x", addr));
        break;
      end
    end while (!apb_pready);
    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input bit refused);
    logic [31:0] unused;
    bit slverr;
    apb(addr, 1'b1, data, unused, slverr);
    if (slverr != refused) begin
      fail($sformatf("write %08x to %03x gave PSLVERR %0d, expected %0d", data, addr, slverr, refused));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb(addr, 1'b0, '0, data, slverr);
    if (slverr) fail($sformatf("read of %03x gave PSLVERR", addr));
  endtask

  function automatic logic [31:0] ctrl_word(ura_prs_entry_t entry);
    logic [31:0] word;
    word = '0;
    word[0] = entry.valid;
    word[3:1] = entry.chan;
    word[4] = entry.next_state;
    word[13:8] = entry.len_base;
    word[18:16] = entry.len_width;
    word[28:20] = entry.len_offset;
    return word;
  endfunction

  function automatic logic [31:0] field_word(ura_prs_field_t field);
    logic [31:0] word;
    word = '0;
    word[8:0] = field.offset;
    word[21:16] = field.width_m1;
    word[31] = field.en;
    return word;
  endfunction

  function automatic logic [11:0] ctrl_addr(int index);
    return 12'(int'(REG_PRS_CTRL) + PRS_STRIDE * index);
  endfunction

  // The firmware calls of the specification
  task automatic ura_parse_slot(input int slot_type, input int chan, input int len_base,
                                input int len_offset, input int len_width, input int next_state);
    ura_prs_entry_t entry;
    entry = table_model[slot_type];
    entry.valid = 1'b1;
    entry.chan = ura_chan_e'(chan);
    entry.len_base = 6'(len_base);
    entry.len_offset = 9'(len_offset);
    entry.len_width = 3'(len_width);
    entry.next_state = 1'(next_state);
    apb_write(ctrl_addr(slot_type), ctrl_word(entry), 1'b0);
    table_model[slot_type] = entry;
  endtask

  task automatic ura_parse_entry(input int slot_type, input int field, input int offset,
                                 input int width);
    ura_prs_field_t value;
    value.en = 1'b1;
    value.offset = 9'(offset);
    value.width_m1 = 6'(width - 1);
    apb_write(12'(int'(ctrl_addr(slot_type)) + 4 + 4 * field), field_word(value), 1'b0);
    table_model[slot_type].field[field] = value;
  endtask

  // Whole entry: control through the firmware call, or written raw when not valid
  task automatic write_entry(input int index, input ura_prs_entry_t entry);
    if (entry.valid) begin
      ura_parse_slot(index, int'(entry.chan), int'(entry.len_base), int'(entry.len_offset),
                     int'(entry.len_width), int'(entry.next_state));
    end else begin
      apb_write(ctrl_addr(index), ctrl_word(entry), 1'b0);
      table_model[index] = entry;
    end
    for (int f = 0; f < URA_REC_FIELDS; f++) begin
      if (entry.field[f].en) begin
        ura_parse_entry(index, f, int'(entry.field[f].offset), int'(entry.field[f].width_m1) + 1);
      end else begin
        apb_write(12'(int'(ctrl_addr(index)) + 4 + 4 * f), field_word(entry.field[f]), 1'b0);
        table_model[index].field[f] = entry.field[f];
      end
    end
  endtask

  // Only the entries that differ are written and read back once the whole
  // table has been loaded
  task automatic program_table(input ura_prs_table_t wanted);
    entry_mask_t written;
    for (int i = 0; i < URA_PRS_ENTRIES; i++) begin
      written[i] = !table_loaded || wanted[i] != table_model[i];
      if (written[i]) write_entry(i, wanted[i]);
    end
    table_loaded = 1'b1;
    check_table(written);
  endtask

  task automatic check_table(input entry_mask_t entries);
    logic [31:0] value;
    @(posedge clk);
    for (int i = 0; i < URA_PRS_ENTRIES; i++) begin
      if (csr_prs_table[i] != table_model[i]) begin
        fail($sformatf("csr_prs_table entry %0d is %h, written %h", i, csr_prs_table[i], table_model[i]));
      end
    end
    for (int i = 0; i < URA_PRS_ENTRIES; i++) begin
      if (!entries[i]) continue;
      apb_read(ctrl_addr(i), value);
      if (value != ctrl_word(table_model[i])) begin
        fail($sformatf("PRS_CTRL[%0d] reads %08x, expected %08x", i, value, ctrl_word(table_model[i])));
      end
      for (int f = 0; f < URA_REC_FIELDS; f++) begin
        apb_read(12'(int'(ctrl_addr(i)) + 4 + 4 * f), value);
        if (value != field_word(table_model[i].field[f])) begin
          fail($sformatf("PRS_FIELD[%0d][%0d] reads %08x, expected %08x", i, f, value,
                         field_word(table_model[i].field[f])));
        end
      end
    end
  endtask

  // Link state as the lanes unit reports it
  task automatic link_down();
    lan_all_down <= 1'b1;
    lan_csr_status.state <= URA_LINK_DOWN;
    repeat (3) @(posedge clk);
    link_queue.delete();
    link_credit_queue.delete();
    expect_out.delete();
    expect_slot.delete();
    slot_open = 0;
    model_state = 0;
    foreach (model_acc[index]) model_acc[index] = '0;
    error_index = -1;
    error_kind = ERROR_NONE;
    corrupt_armed = 0;
  endtask

  task automatic link_up();
    lan_csr_status.fec_mode <= fec;
    lan_all_fec_mode <= fec;
    @(posedge clk);
    lan_csr_status.state <= URA_LINK_ACTIVE;
    lan_all_down <= 1'b0;
    received = 0;
    accepted = 0;
    slots_started = 0;
    slot_offset.delete();
    events_slot = 0;
    events_length = 0;
    @(posedge clk);
  endtask

  task automatic send(input ura_chan_e chan, input ura_rec_image_t rec);
    send_chan.push_back(chan);
    send_rec.push_back(rec);
  endtask

  function automatic ura_chan_e random_chan();
    return ura_chan_e'($urandom_range(0, 6));
  endfunction

  task automatic send_random(input int count);
    ura_chan_e chan;
    for (int i = 0; i < count; i++) begin
      chan = random_chan();
      send(chan, random_record(chan, fec, $urandom_range(0, 3)));
    end
  endtask

  // Everything sent has been formatted, taken and parsed
  task automatic drain(input string what);
    int waited;
    waited = 0;
    while (send_rec.size() > 0 || expect_slot.size() > 0 || slot_open || fmt_valid ||
           expect_out.size() > 0 || link_queue.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        fail($sformatf("%s: no progress, %0d records to send, %0d slots and %0d records expected, %0d flits queued",
                       what, send_rec.size(), expect_slot.size(), expect_out.size(), link_queue.size()));
        return;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic random_modes();
    take_mode = take_mode_e'($urandom_range(0, 1));
    take_percent = $urandom_range(20, 90);
    feed_percent = $urandom_range(30, 100);
    valid_gap_percent = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(5, 60);
    credit_on = 1;
    credit_gap = $urandom_range(1, 40);
  endtask

  task automatic random_traffic(input int count, input string what);
    int chunk;
    while (count > 0) begin
      chunk = (count > 100) ? 100 : count;
      random_modes();
      send_random(chunk);
      while (send_rec.size() > 0) @(posedge clk);
      count -= chunk;
    end
    take_mode = TAKE_ALWAYS;
    feed_percent = 100;
    drain(what);
  endtask

  // Filler lengths for the offset sweep: B 2, MSG 9, R 18, W partial 19.
  // Their programs are short, so they fit in the window while the take is held.
  task automatic send_fillers(input int total);
    int best[int];
    int pick[int];
    int sizes[4] = '{2, 9, 18, 19};
    int rest;
    ura_rec_image_t rec;
    ura_msg_rec_t message;
    ura_w_rec_t write;
    best[0] = 0;
    for (int r = 1; r <= total; r++) begin
      best[r] = 1000;
      foreach (sizes[i]) begin
        if (r >= sizes[i] && best[r-sizes[i]] + 1 < best[r]) begin
          best[r] = best[r-sizes[i]] + 1;
          pick[r] = sizes[i];
        end
      end
    end
    if (best[total] >= 1000) begin
      fail($sformatf("no filler sum of %0d", total));
      return;
    end
    rest = total;
    while (rest > 0) begin
      case (pick[rest])
        2: send(URA_CHAN_B, random_record(URA_CHAN_B, fec, 0));
        9: begin
          message.data = {$urandom | 32'h1, $urandom};
          send(URA_CHAN_MSG, URA_REC_BITS'(message));
        end
        18: send(URA_CHAN_R, random_record(URA_CHAN_R, fec, 0));
        default: begin
          write = URA_W_REC_BITS'(random_record(URA_CHAN_W, fec, 0));
          write.strb_n = 16'h0001 | write.strb_n;
          send(URA_CHAN_W, URA_REC_BITS'(write));
        end
      endcase
      rest -= pick[rest];
    end
  endtask

  function automatic ura_rec_image_t sweep_record(int kind, output ura_chan_e chan);
    ura_rec_image_t rec;
    ura_w_rec_t write;
    ura_msg_rec_t message;
    case (kind)
      0: begin
        chan = URA_CHAN_STRM;
        rec = random_record(chan, fec, int'(CHUNK_MID));
      end
      1: begin
        chan = URA_CHAN_W;
        write = URA_W_REC_BITS'(random_record(chan, fec, 0));
        write.strb_n = 16'h8000 | write.strb_n;
        write.last = 1'b1;
        rec = URA_REC_BITS'(write);
      end
      2: begin
        chan = URA_CHAN_B;
        rec  = random_record(chan, fec, 0) | URA_REC_BITS'(10'h3FF);
      end
      default: begin
        chan = URA_CHAN_MSG;
        message.data = {$urandom | 32'h1, $urandom};
        rec = URA_REC_BITS'(message);
      end
    endcase
    return rec;
  endfunction

  // A slot of each sweep kind placed at every payload offset from an empty window.
  // Fillers of p bytes, or p plus one payload for offsets 1, 3, 5 and 7, go in
  // with the take held, so they and the target pack without padding.
  task automatic offset_sweep();
    int length, total, index;
    ura_chan_e chan;
    ura_rec_image_t rec;
    length = payload_length();
    credit_on = 0;
    valid_gap_percent = 0;
    feed_percent = 100;
    drain("offset sweep");
    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = 0; offset < length; offset++) begin
        take_mode = TAKE_HOLD;
        @(posedge clk);
        total = (offset inside {1, 3, 5, 7}) ? offset + length : offset;
        send_fillers(total);
        rec = sweep_record(kind, chan);
        index = int'(accepted) + send_rec.size();
        send(chan, rec);
        while (send_rec.size() > 0) @(posedge clk);
        repeat (6) @(posedge clk);
        if (total >= length) begin
          take_pulse = 1'b1;
          repeat (6) @(posedge clk);
        end
        take_mode = TAKE_ALWAYS;
        drain("offset sweep");
        if (index >= slot_offset.size()) begin
          fail($sformatf("sweep kind %0d offset %0d: slot %0d never seen", kind, offset, index));
        end else if (slot_offset[index] != offset) begin
          fail($sformatf("sweep kind %0d: slot placed at payload byte %0d, expected %0d", kind,
                         slot_offset[index], offset));
        end
      end
    end
  endtask

  // Table writes refused while the link is not DOWN, and lengths over 58
  task automatic refused_writes();
    ura_link_state_e states[5] = '{URA_LINK_TRAIN, URA_LINK_DESKEW, URA_LINK_CONFIG,
                                   URA_LINK_ACTIVE, URA_LINK_RECOVERY};
    ura_prs_entry_t entry;
    logic [31:0] value;
    int index;
    foreach (states[s]) begin
      lan_csr_status.state <= states[s];
      @(posedge clk);
      index = $urandom_range(0, URA_PRS_ENTRIES - 1);
      value = $urandom;
      value[13:8] = 6'($urandom_range(1, 40));
      apb_write(ctrl_addr(index), value, 1'b1);
      apb_write(12'(int'(ctrl_addr(index)) + 4 + 4 * $urandom_range(0, 7)), $urandom, 1'b1);
    end
    lan_csr_status.state <= URA_LINK_DOWN;
    @(posedge clk);
    for (int base = 59; base < 64; base++) begin
      index = $urandom_range(0, URA_PRS_ENTRIES - 1);
      entry = table_model[index];
      entry.len_base = 6'(base);
      entry.valid = 1'b1;
      apb_write(ctrl_addr(index), ctrl_word(entry), 1'b1);
    end
    check_table('1);

    // Lengths up to 58 are taken, whatever the FEC mode
    index = $urandom_range(0, URA_PRS_ENTRIES - 1);
    entry = table_model[index];
    for (int base = 52; base <= 58; base += 6) begin
      entry.len_base = 6'(base);
      entry.valid = 1'b1;
      apb_write(ctrl_addr(index), ctrl_word(entry), 1'b0);
      table_model[index] = entry;
      check_table(entry_mask_t'(1) << index);
    end
  endtask

  // Protocol errors: the record of the bad slot and every later one are lost
  task automatic error_case(input string what, input ura_prs_table_t wanted, input int lead_in,
                            input ura_chan_e bad_chan, input bit corrupt);
    logic [31:0] value;
    int waited;
    link_down();
    program_table(wanted);
    apb_write(REG_PROTOCOL_ERRORS, 32'd0, 1'b0);
    apb_write(REG_IRQ_STATUS, 32'h1F, 1'b0);
    link_up();
    take_mode = TAKE_RANDOM;
    take_percent = 70;
    feed_percent = 70;
    valid_gap_percent = 20;
    credit_on = 1;
    credit_gap = 8;
    for (int i = 0; i < lead_in; i++) begin
      ura_chan_e chan;
      do chan = random_chan(); while (chan == bad_chan);
      send(chan, random_record(chan, fec, $urandom_range(0, 3)));
    end
    if (corrupt) begin
      while (send_rec.size() > 0 || slot_open || expect_slot.size() > 0) @(posedge clk);
      corrupt_armed = 1;
    end else begin
      send(bad_chan, random_record(bad_chan, fec, $urandom_range(0, 3)));
    end
    send_random(20);
    take_mode = TAKE_ALWAYS;
    waited = 0;
    while ((send_rec.size() > 0 || expect_slot.size() > 0 || slot_open || longint'(received) < error_index ||
            error_index < 0) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    if (error_index < 0) fail($sformatf("%s: no bad slot was sent", what));
    else if (longint'(received) != error_index) begin
      fail($sformatf("%s: %0d records out, expected the %0d before the bad slot", what, received,
                     error_index));
    end
    if ((error_kind == ERROR_SLOT) != (events_slot == 1) || (error_kind == ERROR_LENGTH) != (events_length == 1) ||
        events_slot + events_length != 1) begin
      fail($sformatf("%s: bad_slot pulsed %0d and bad_length %0d times, expected one %s", what,
                     events_slot, events_length, error_kind == ERROR_SLOT ? "bad_slot" : "bad_length"));
    end
    apb_read(REG_IRQ_STATUS, value);
    if (!value[0]) fail($sformatf("%s: IRQ_STATUS.PROTOCOL_ERROR clear, reads %08x", what, value));
    apb_read(REG_PROTOCOL_ERRORS, value);
    if (value != 32'd1) fail($sformatf("%s: PROTOCOL_ERRORS reads %0d, expected 1", what, value));
    $display("error case %s: %0d records before the bad slot, %0d events", what, received,
             events_slot + events_length);
    apb_write(REG_IRQ_STATUS, 32'h1F, 1'b0);
    link_down();
  endtask

  task automatic run_config(input int which_set, input ura_fec_e which_fec);
    ura_prs_table_t base, wanted;
    int lossy;
    ura_chan_e bad_chan;
    set = which_set;
    fec = which_fec;
    link_down();
    active <= 3'(set);

    // A random image runs traffic through its own table only
    if (set >= SHIPPED_SETS) begin
      program_table(random_table(IMAGE_SEED + set - SHIPPED_SETS, fec));
      faithful = 0;
      altered = 0;
      link_up();
      random_traffic(IMAGE_RECORDS, "random image");
      $display("set %0d fec %0d (random image %0d): %0d records, %0d flits, %0d with a credit block",
               set, fec, IMAGE_SEED + set - SHIPPED_SETS, faithful + altered, flits_taken, credit_flits);
      return;
    end
    base = base_table(set, fec);

    // Default or dense table, refused writes, traffic and the offset sweep
    program_table(base);
    refused_writes();
    program_table(base);
    faithful = 0;
    altered = 0;
    link_up();
    random_traffic(BASE_RECORDS, "base table");
    if (altered != 0) fail($sformatf("%0d records differ from the input through the base table", altered));
    offset_sweep();
    $display("set %0d fec %0d: %0d records, %0d flits, %0d with a credit block, worst %0d late",
             set, fec, faithful, flits_taken, credit_flits, credit_late_worst);

    // Random legal tables with state changes
    for (int round = 0; round < VARIANT_ROUNDS; round++) begin
      link_down();
      wanted = variant_table(base, lossy);
      program_table(wanted);
      faithful = 0;
      altered = 0;
      link_up();
      random_traffic(VARIANT_RECORDS, "variant table");
      $display("set %0d fec %0d variant %0d: %0d records equal to the input, %0d changed by the table",
               set, fec, round, faithful, altered);
    end

    // Protocol errors
    wanted = base;
    bad_chan = ura_chan_e'($urandom_range(0, 4));
    for (int t = 1; t < 16; t++) begin
      if (wanted[t].valid && wanted[t].chan == bad_chan) wanted[t].valid = 1'b0;
    end
    error_case("unprogrammed entry", wanted, $urandom_range(0, 12), bad_chan, 0);
    wanted = base;
    wanted[URA_SLOT_AR].next_state = 1'b1;
    wanted[URA_SLOT_AW].next_state = 1'b1;
    error_case("state 1 entry unprogrammed", wanted, 0, URA_CHAN_AR, 0);
    corrupt_type = 4'($urandom_range(14, 15));
    error_case("reserved slot type", base, $urandom_range(1, 12), URA_CHAN_B, 1);
    wanted = base;
    wanted[URA_SLOT_R].len_base = '0;
    error_case("zero length", wanted, $urandom_range(0, 12), URA_CHAN_R, 0);
  endtask

  initial begin
    ura_fec_e modes[2] = '{URA_FEC_SSC3, URA_FEC_NONE};
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (stream_state[stream]) stream_state[stream] = ((32'(seed) * 32'h9E37_79B9) ^ (32'(stream + 1) * 32'h85EB_CA6B)) | 32'h1;
    build_roms(IMAGE_SEED);
    failures = 0;
    cycle = 0;
    active = 3'(SET_DEFAULT);
    set = SET_DEFAULT;
    fec = URA_FEC_SSC3;
    apb_paddr = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_pwdata = '0;
    lan_csr_status = '0;
    lan_all_down = 1'b1;
    lan_all_fec_mode = URA_FEC_SSC3;
    vc_fmt_valid_t1 = 1'b0;
    vc_fmt_chan_t1 = URA_CHAN_AR;
    vc_fmt_rec_t1 = '0;
    rty_fmt_take_t3 = 1'b0;
    rty_fmt_credit_due = 1'b0;
    link_offer = 1'b0;
    link_payload = '0;
    link_credit = 1'b0;
    take_mode = TAKE_ALWAYS;
    take_pulse = 1'b0;
    feed_percent = 100;
    valid_gap_percent = 0;
    credit_on = 0;
    credit_gap = 16;
    error_index = -1;
    table_loaded = 1'b0;
    boundary_inserts = 0;
    credit_late = 0;
    credit_late_worst = 0;
    foreach (op_seen[s, k]) op_seen[s][k] = 0;
    foreach (branches_taken[s]) begin
      branches_taken[s] = 0;
      held_under_branch[s] = 0;
    end
    rst_n = 1'b1;
    #1000;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    foreach (modes[m]) begin
      for (int s = 0; s < NUM_SETS; s++) run_config(s, modes[m]);
    end

    // Coverage of the word operations, program lengths, offsets and boundary inserts
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int k = 0; k < int'(COV_KINDS); k++) begin
        $display("set %0d %s: %0d", s, cov_name(k), op_seen[s][k]);
      end
      $display("set %0d records by words run (1 to 7 or more): %0d %0d %0d %0d %0d %0d %0d", s,
               words_seen[s][1], words_seen[s][2], words_seen[s][3], words_seen[s][4],
               words_seen[s][5], words_seen[s][6], words_seen[s][7]);
    end
    for (int s = 0; s < SHIPPED_SETS; s++) begin
      for (int k = 0; k < int'(COV_COUNT_SATURATED); k++) begin
        if (op_used(s, cov_e'(k)) && op_seen[s][k] == 0) begin
          fail($sformatf("set %0d never ran %s", s, cov_name(k)));
        end
        if (!op_used(s, cov_e'(k)) && op_seen[s][k] != 0) begin
          fail($sformatf("set %0d ran %s, which none of its programs uses", s, cov_name(k)));
        end
      end
    end

    // Taken branches and the hold register behind them
    for (int s = 0; s < NUM_SETS; s++) begin
      $display("set %0d: %0d branches taken, %0d records accepted in the cycle of one", s,
               branches_taken[s], held_under_branch[s]);
      if ((s == SET_SEQ || s >= SHIPPED_SETS) && held_under_branch[s] == 0) begin
        fail($sformatf("set %0d never accepted a record in the cycle of a taken branch", s));
      end
    end

    // The random images together run every word operation
    for (int k = 0; k < int'(COV_COUNT_SATURATED); k++) begin
      longint unsigned total;
      total = 0;
      for (int s = SHIPPED_SETS; s < NUM_SETS; s++) total += op_seen[s][k];
      if (total == 0) fail($sformatf("no random image ran %s", cov_name(k)));
    end

    // Every record kind of every channel in each set and FEC mode
    for (int s = 0; s < SHIPPED_SETS; s++) begin
      for (int f = 0; f < 2; f++) begin
        for (int c = 0; c < URA_NUM_CHAN; c++) begin
          for (int k = 0; k < int'(KIND_COUNT); k++) begin
            if (kind_defined(ura_fec_e'(f), ura_chan_e'(c), kind_e'(k)) && !kind_seen[s][f][c][k]) begin
              fail($sformatf("set %0d fec %0d channel %0d: no record of kind %0d", s, f, c, k));
            end
          end
        end
      end
    end
    if (op_seen[SET_DEFAULT][COV_COUNT_SATURATED] == 0 && op_seen[SET_DENSE][COV_COUNT_SATURATED] == 0) begin
      $display("note: no count reached its saturation (legal records never exceed it)");
    end
    for (int s = 0; s < SHIPPED_SETS; s++) begin
      for (int f = 0; f < 2; f++) begin
        for (int k = 0; k < 4; k++) begin
          string reached;
          int count;
          count = 0;
          reached = "";
          for (int p = 0; p < ura_payload_bytes(ura_fec_e'(f)); p++) begin
            if (offset_reached[s][f][k][p]) count++;
            else reached = {reached, $sformatf(" %0d", p)};
          end
          $display("set %0d fec %0d sweep kind %0d: %0d offsets, missing:%s", s, f, k, count,
                   reached == "" ? " none" : reached);
        end
      end
    end
    $display("inserts across the flit boundary: %0d", boundary_inserts);
    if (boundary_inserts == 0) fail("no field insert crossed a flit boundary");

    if (failures == 0) $display("PASS fmtprs seed %0d", seed);
    else begin
      $display("FAIL fmtprs seed %0d: %0d failures", seed, failures);
      $fatal(1);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd5000 * 64'd2 * 64'd3_000_000);
    $display("FAIL fmtprs: watchdog");
    $fatal(1);
  end

endmodule
