// Microcoded flit formatter
//
// We pick the entry word of a dispatched record in t1 from its channel, its
// chunk kind and the FEC mode, and run one word a cycle in t2, writing the
// slot straight into the packing window. A taken branch annuls its
// word and spends one bubble fetching the target. A record accepted in that
// cycle, or one whose program would not fit the window, waits in the hold
// register.
module ura_fmt
  import ura_pkg::*;
  import ura_fmt_rom_pkg::*;
#(
    parameter fmt_set_e   FORMAT = FMT_SET_DEFAULT,
    parameter fmt_image_t IMAGE  = fmt_image(FORMAT)
) (
    input logic clk,
    input logic rst_n,

    // Dispatch from the scheduler
    input logic vc_fmt_valid_t1,
    input ura_chan_e vc_fmt_chan_t1,
    input ura_rec_image_t vc_fmt_rec_t1,
    output logic fmt_vc_ready_t1,
    // Front flit to the retry unit
    output logic fmt_rty_valid_t3,
    output ura_payload_t fmt_rty_payload_t3,
    output logic fmt_rty_credit_t3,
    input logic rty_fmt_take_t3,
    input logic rty_fmt_credit_due,
    // Control
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    output ura_fmt_evt_t fmt_csr_evt
);

  localparam fmt_rom_t ROM = IMAGE.words;
  localparam fmt_bounds_t BOUNDS = fmt_rom_bounds(ROM);
  localparam fmt_entry_table_t ENTRY = fmt_entry_table(IMAGE);

  // Read by the bound checker
  // verilator lint_off UNUSEDPARAM
  localparam bit STRM_ONE_WORD = fmt_strm_one_word(ENTRY);
  // verilator lint_on UNUSEDPARAM

  // ROM build check
  localparam int unsigned ROM_FAULTS = fmt_rom_faults(IMAGE);
  if (ROM_FAULTS != 0) begin : g_rom_check
    $fatal(1, "Formatter ROM: %0d words can write past one payload", ROM_FAULTS);
  end

  fmt_fetch_t                           exec_q;
  fmt_fetch_t                           fetch_next;
  fmt_fetch_t                           entry_fetch;
  fmt_fetch_t                           busy_fetch;
  fmt_chunk_e                           entry_chunk;
  fmt_entry_index_t                     entry_index;
  fmt_len_t                             entry_bound;
  fmt_len_t                             fetch_bound;
  fmt_pc_t                              busy_pc;
  fmt_pc_t                              hold_pc_q;
  fmt_pc_t                              redirect_pc_q;
  ura_rec_image_t                       exec_rec_q;
  ura_rec_image_t                       hold_rec_q;
  ura_rec_image_t                       busy_rec;
  fmt_count_val_t                       busy_count;
  fmt_count_val_t                       entry_count;
  fmt_count_val_t                       fetch_count;
  fmt_lens_t                            exec_lens_q;
  ura_payload_t                         exec_slot_image;
  logic             [ FMT_ACC_BITS-1:0] acc_q;
  logic             [ FMT_ACC_BITS-1:0] acc_next;
  logic             [FMT_FILL_BITS-1:0] exec_slot_len;
  logic             [FMT_FILL_BITS-1:0] exec_len_bound;
  logic             [FMT_FILL_BITS-1:0] open_slot_len;
  logic                                 exec_valid_q;
  logic                                 hold_valid_q;
  logic                                 redirect_q;
  logic                                 taken;
  logic                                 exec_taken;
  logic                                 exec_write;
  logic                                 exec_start;
  logic                                 exec_end;
  logic                                 exec_continues;
  logic                                 seq_busy;
  logic                                 issue_hold;
  logic                                 issue_new;
  logic                                 accept;
  logic                                 fetch_fits;
  logic                                 to_hold;
  logic                                 pack_slot_open;
  logic                                 pack_overflow;
  logic                                 slot_overrun;
  logic                                 overrun;

  // Dispatch handshake
  assign exec_continues = exec_valid_q && !exec_q.word.end_prog;
  assign seq_busy = redirect_q || exec_continues;
  assign fmt_vc_ready_t1 = !lan_all_down && !hold_valid_q && !seq_busy;
  assign accept = vc_fmt_valid_t1 && fmt_vc_ready_t1;

  // Entry word of a new record
  fmt_len_t [FMT_ENTRIES-1:0] entry_bounds;
  for (genvar entry = 0; entry < FMT_ENTRIES; entry++) begin : g_entry_bound
    assign entry_bounds[entry] = BOUNDS[ENTRY[entry].pc];
  end

  assign entry_chunk = fmt_chunk(vc_fmt_chan_t1, vc_fmt_rec_t1);
  assign entry_index = {lan_all_fec_mode, vc_fmt_chan_t1, entry_chunk};
  assign entry_fetch = ENTRY[entry_index];
  assign entry_bound = entry_bounds[entry_index];

  // Next word of a running program, or the entry word of the held record
  always_comb begin
    if (redirect_q) busy_pc = redirect_pc_q;
    else if (exec_continues) busy_pc = exec_q.pc + 1'b1;
    else busy_pc = hold_pc_q;
  end
  assign busy_fetch = fmt_fetch(ROM, busy_pc);
  assign fetch_next = (seq_busy || hold_valid_q) ? busy_fetch : entry_fetch;

  // A program starts only when its longest slot fits, and an accepted record
  // that does not fit waits in the hold register
  assign fetch_bound = (seq_busy || hold_valid_q) ? BOUNDS[busy_pc] : entry_bound;

  // Counts and lengths are worked out at fetch to keep the adds out of t2. A
  // new record's count is cut by every entry word in parallel, each word
  // fixed, so it does not wait for the entry pick.
  assign busy_rec = seq_busy ? exec_rec_q : hold_rec_q;
  assign busy_count = fmt_count(busy_fetch.word, busy_rec);

  fmt_count_val_t [1:0][URA_NUM_CHAN-1:0] entry_chan_count;
  fmt_count_val_t [1:0][FMT_CHUNK_KINDS-1:0] entry_chunk_count;
  for (genvar fec = 0; fec < 2; fec++) begin : g_entry_count
    for (genvar chan = 0; chan < URA_NUM_CHAN; chan++) begin : g_chan
      assign entry_chan_count[fec][chan] = fmt_count(
          ENTRY[{ura_fec_e'(fec), ura_chan_e'(chan), FMT_CHUNK_MIDDLE}].word, vc_fmt_rec_t1
      );
    end
    for (genvar chunk = 0; chunk < FMT_CHUNK_KINDS; chunk++) begin : g_chunk
      assign entry_chunk_count[fec][chunk] = fmt_count(
          ENTRY[{ura_fec_e'(fec), URA_CHAN_STRM, fmt_chunk_e'(chunk)}].word, vc_fmt_rec_t1
      );
    end
  end
  assign entry_count = (vc_fmt_chan_t1 == URA_CHAN_STRM) ?
      entry_chunk_count[lan_all_fec_mode][entry_chunk] :
      entry_chan_count[lan_all_fec_mode][vc_fmt_chan_t1];
  assign fetch_count = (seq_busy || hold_valid_q) ? busy_count : entry_count;

  assign exec_taken = exec_valid_q && taken;
  assign issue_hold = !seq_busy && hold_valid_q && fetch_fits;
  assign issue_new = !seq_busy && !hold_valid_q && accept && fetch_fits;
  assign to_hold = accept && (exec_taken || !fetch_fits);

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_valid_q <= 1'b0;
      redirect_q <= 1'b0;
      redirect_pc_q <= '0;
      hold_valid_q <= 1'b0;
    end else if (lan_all_down) begin
      exec_valid_q <= 1'b0;
      redirect_q <= 1'b0;
      redirect_pc_q <= '0;
      hold_valid_q <= 1'b0;
    end else begin
      redirect_q <= exec_taken;
      redirect_pc_q <= exec_q.word.target;
      exec_valid_q <= !exec_taken && (redirect_q || exec_continues || issue_hold || issue_new);
      if (to_hold) begin
        hold_valid_q <= 1'b1;
      end else if (issue_hold && !exec_taken) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  // The hold address and both record registers load without waiting for the
  // room check, which depends on this cycle's take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_pc_q <= '0;
    end else if (accept) begin
      hold_pc_q <= fetch_next.pc;
    end
  end

  // Word and record registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_q <= '0;
      exec_lens_q <= '0;
    end else begin
      exec_q <= fetch_next;
      exec_lens_q <= fmt_lens(fetch_next.word, fetch_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_rec_q <= '0;
    end else if (!exec_taken && !seq_busy && (hold_valid_q || accept)) begin
      exec_rec_q <= hold_valid_q ? hold_rec_q : vc_fmt_rec_t1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_rec_q <= '0;
    end else if (accept) begin
      hold_rec_q <= vc_fmt_rec_t1;
    end
  end

  // Accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (lan_all_down) begin
      acc_q <= '0;
    end else if (exec_valid_q) begin
      acc_q <= acc_next;
    end
  end

  // Execute
  ura_fmt_slot u_slot (
      .word(exec_q.word),
      .rotate(exec_q.rotate),
      .bulk_rotate(exec_q.bulk_rotate),
      .rec(exec_rec_q),
      .start_len(exec_lens_q.slot_len),
      .bulk_len(exec_lens_q.bulk_len),
      .len_bound(exec_q.len_bound),
      .count_nonzero(exec_lens_q.count_nonzero),
      .acc(acc_q),
      .open_slot_len(open_slot_len),
      .fec_mode(lan_all_fec_mode),
      .taken(taken),
      .acc_next(acc_next),
      .slot_len(exec_slot_len),
      .slot_image(exec_slot_image),
      .overrun(slot_overrun)
  );

  assign exec_write = exec_valid_q && !taken;
  assign exec_start = exec_write && exec_q.word.slot_start;
  assign exec_end = exec_write && exec_q.word.end_prog;
  assign exec_len_bound = exec_valid_q ? exec_q.len_bound : '0;

  // Packing window
  ura_fmt_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .exec_write(exec_write),
      .exec_start(exec_start),
      .exec_end(exec_end),
      .exec_slot_len(exec_slot_len),
      .exec_slot_image(exec_slot_image),
      .exec_len_bound(exec_len_bound),
      .fetch_len_bound(fetch_bound),
      .pack_fits(fetch_fits),
      .pack_slot_open(pack_slot_open),
      .pack_open_slot_len(open_slot_len),
      .pack_overflow(pack_overflow),
      .fmt_rty_valid_t3(fmt_rty_valid_t3),
      .fmt_rty_payload_t3(fmt_rty_payload_t3),
      .fmt_rty_credit_t3(fmt_rty_credit_t3),
      .rty_fmt_take_t3(rty_fmt_take_t3),
      .rty_fmt_credit_due(rty_fmt_credit_due),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down)
  );

  // Overrun event
  assign overrun = (exec_write && (exec_start || pack_slot_open) && slot_overrun) || pack_overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_csr_evt <= '0;
    end else begin
      fmt_csr_evt.rom_overrun <= overrun && !lan_all_down;
    end
  end

endmodule
