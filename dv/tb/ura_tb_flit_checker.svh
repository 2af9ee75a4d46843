// Flit checker, included in ura_tb_pkg

`include "ura_tb_layout_dense.svh"
`include "ura_tb_layout_seq.svh"

// Set at time zero when the adapters are built with the dense format set
bit slot_layout_dense = 0;
bit slot_layout_seq = 0;

// Flits that may still be in the lanes unit when the retry unit sends one: the
// hold register, the flit register and the last beat in the PHY output register
localparam int SEND_PIPE_FLITS = 3;

function automatic int quarter_depth(int chan);
  return chan_depth(chan) / 4;
endfunction

// Flit checker of one direction, fed by the PHY monitor with whole flits
class ura_tb_flit_checker;
  int dir;
  ura_tb_model model;
  ura_fec_e fec_mode;
  int credit_interval;
  longint unsigned flits;
  longint unsigned current_beat;
  longint unsigned current_cycle;
  longint unsigned data_flits;
  longint unsigned slots;
  int next_seq;
  int expect_e;
  logic [URA_ACK_BITS-1:0] ack_last;
  int plain_data_run;
  int plain_data_worst;
  int wire_data_run;
  int wire_data_worst;
  longint unsigned naks;
  longint unsigned replayed;
  longint unsigned replay_starts;
  int last_replay_seq;
  int replay_start_seq[$];
  int replay_start_prev[$];
  int first_data_seq;
  int nak_expected[$];
  int nak_window[$];
  longint unsigned seq_sends[256];
  ura_flit_t sent_flit[256];

  // Slot that continues into the next flit
  bit partial_open;
  logic [URA_PAYLOAD_BITS-1:0] partial_bits;
  int partial_have;
  int partial_length;
  int partial_start;

  // Credit accounting: slots sent this way and freed counts coming back
  longint unsigned sent[URA_NUM_CHAN];
  longint unsigned freed[URA_NUM_CHAN];
  logic [7:0] freed_last[URA_NUM_CHAN];
  ura_tb_flit_checker peer;

  // Records side dir has handed to its ports since the fresh start, a lower
  // bound of its freed counts, sampled at every new DATA flit of the run
  longint unsigned delivered_base[URA_NUM_CHAN];
  longint unsigned run_delivered[$];
  longint unsigned credit_blocks_checked;

  // Latency probe: first DATA flit holding an AR slot
  bit probe_armed;
  bit probe_hit;
  longint unsigned probe_beat;
  longint unsigned probe_cycle;
  bit probe_found;

  function new(int dir, ura_tb_model model);
    this.dir = dir;
    this.model = model;
    fec_mode = URA_FEC_SSC3;
    credit_interval = DEFAULT_CREDIT_INTERVAL;
    probe_armed = 0;
    restart();
  endfunction

  function void restart();
    flits = 0;
    naks = 0;
    replayed = 0;
    data_flits = 0;
    slots = 0;
    next_seq = 0;
    expect_e = 0;
    ack_last = '0;
    plain_data_run = 0;
    plain_data_worst = 0;
    wire_data_run = 0;
    wire_data_worst = 0;
    replay_starts = 0;
    last_replay_seq = -1;
    replay_start_seq.delete();
    replay_start_prev.delete();
    first_data_seq = -1;
    nak_expected.delete();
    nak_window.delete();
    for (int i = 0; i < 256; i++) seq_sends[i] = 0;
    partial_open = 0;
    partial_have = 0;
    partial_length = 0;
    partial_bits = '0;
    probe_hit = 0;
    for (int c = 0; c < URA_NUM_CHAN; c++) begin
      sent[c] = 0;
      freed[c] = 0;
      freed_last[c] = 0;
      delivered_base[c] = delivered(c);
    end
    run_delivered.delete();
    credit_blocks_checked = 0;
  endfunction

  // Port counts of the model. B, stream and message records are left out,
  // because their port counts include completions made without the link.
  function longint unsigned delivered(int chan);
    case (ura_chan_e'(chan))
      URA_CHAN_AR: return longint'(model.ar_checked[dir]);
      URA_CHAN_AW: return longint'(model.aw_checked[dir]);
      URA_CHAN_W: return longint'(model.w_checked[dir]);
      URA_CHAN_R: return longint'(model.beats_checked[dir]);
      default: return 0;
    endcase
  endfunction

  function string where();
    return $sformatf(
        "direction %s->%s flit %0d (beat %0d)",
        side_name(
            dir
        ),
        side_name(
            1 - dir
        ),
        flits,
        current_beat
    );
  endfunction

  function int payload_bytes();
    return (fec_mode == URA_FEC_SSC3) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;
  endfunction

  function void check_flit(ura_flit_t flit, longint unsigned beat, longint unsigned first_cycle);
    ura_flit_hdr_t header;
    int payload_length;
    int crc_offset;
    logic [31:0] crc_expect, crc_seen;
    ura_flit_t coded;
    int behind;
    header = flit[15:0];
    current_beat = beat;
    current_cycle = first_cycle;
    if (flit_trace) begin
      $display("flit %s->%s cycle %0d beat %0d type %0d seq %0d ack %0d credit %h", side_name(dir
               ), side_name(1 - dir), first_cycle, beat, header.flit_type, header.seq,
               header.ack, flit[8*URA_HDR_BYTES+:8*URA_CREDIT_BYTES]);
    end
    payload_length = payload_bytes();
    crc_offset = URA_HDR_BYTES + payload_length;

    // CRC
    crc_expect = ura_tb_crc32(flit, crc_offset);
    crc_seen = flit[8*crc_offset+:32];
    if (crc_seen != crc_expect) begin
      tb_fail($sformatf(
              "%s: CRC bytes %0d..%0d expected %08x seen %08x",
              where(),
              crc_offset,
              crc_offset + 3,
              crc_expect,
              crc_seen
              ));
    end

    // FEC check bytes
    if (fec_mode == URA_FEC_SSC3) begin
      coded = fec_encode(flit);
      for (int i = URA_FLIT_BYTES - URA_FEC_BYTES; i < URA_FLIT_BYTES; i++) begin
        if (coded[8*i+:8] != flit[8*i+:8]) begin
          tb_fail(
              $sformatf(
              "%s: FEC byte %0d expected %02x seen %02x", where(), i, coded[8*i+:8], flit[8*i+:8]
              ));
        end
      end
    end

    // Header and payload by type
    case (header.flit_type)
      URA_FLIT_NULL, URA_FLIT_NAK: begin
        if (header.flit_type == URA_FLIT_NAK) begin
          naks++;
          nak_expected.push_back(int'(header.seq));
          nak_window.push_back((peer.next_seq - int'(header.seq) + 256) % 256);
        end
        check_e(header.seq, beat);
        check_ack(header.ack, beat);
        if (header.ack != header.seq[URA_ACK_BITS-1:0]) begin
          tb_fail($sformatf(
                  "%s: ACK field expected %0d (E mod 64) seen %0d",
                  where(),
                  header.seq[URA_ACK_BITS-1:0],
                  header.ack
                  ));
        end
        check_credit(flit, beat);
        for (int p = URA_CREDIT_BYTES; p < payload_length; p++) begin
          if (flit[8*(p+URA_HDR_BYTES)+:8] != 8'h00) begin
            tb_fail($sformatf(
                    "%s: type %0d payload byte %0d expected 00 seen %02x",
                    where(),
                    header.flit_type,
                    p,
                    flit[8*(p+URA_HDR_BYTES)+:8]
                    ));
          end
        end
        credit_run_end();
      end
      default: begin
        check_ack(header.ack, beat);
        behind = (next_seq - int'(header.seq) + 256) % 256;
        seq_sends[header.seq]++;
        if (first_data_seq < 0) first_data_seq = int'(header.seq);
        if (header.flit_type == URA_FLIT_DATA_CREDIT) begin
          if (int'(header.seq) == next_seq) check_block_due(flit, plain_data_run + 1);
          credit_run_end();
        end else begin
          credit_run_step(int'(header.seq) == next_seq);
        end
        if (int'(header.seq) != next_seq) begin
          check_replay(flit, header, behind);
        end else begin
          last_replay_seq = -1;
          sent_flit[next_seq] = flit;
          next_seq = (next_seq + 1) % 256;
          data_flits++;
          if (header.flit_type == URA_FLIT_DATA_CREDIT) begin
            check_credit(flit, beat);
            check_slots(flit, URA_CREDIT_BYTES, beat);
          end else begin
            check_slots(flit, 0, beat);
          end
          if (probe_armed && !probe_hit && probe_found) begin
            probe_hit   = 1;
            probe_beat  = beat;
            probe_cycle = first_cycle;
          end
        end
      end
    endcase
    flits++;
  endfunction

  // Runs of DATA flits without a block are reported, replays included on the
  // wire. New DATA flit k of a run carries no block, so none was due when
  // flit k-3 was sent.
  function void credit_run_step(bit new_flit);
    wire_data_run++;
    if (wire_data_run > wire_data_worst) wire_data_worst = wire_data_run;
    if (!new_flit) return;
    plain_data_run++;
    if (plain_data_run > plain_data_worst) plain_data_worst = plain_data_run;
    for (int c = 0; c < URA_NUM_CHAN; c++) run_delivered.push_back(delivered(c) - delivered_base[c]);
    check_no_block_due(plain_data_run);
  endfunction

  function void credit_run_end();
    plain_data_run = 0;
    wire_data_run  = 0;
    run_delivered.delete();
  endfunction

  // The freed counts when flit k-3 left the retry unit are at least the port
  // counts sampled when the last beat of flit k-3-SEND_PIPE_FLITS left the PHY.
  function void check_no_block_due(int k);
    int sample;
    longint unsigned lower;
    sample = k - 3 - SEND_PIPE_FLITS;
    if (sample < 1) return;
    for (int c = 0; c < URA_NUM_CHAN; c++) begin
      lower = run_delivered[(sample-1)*URA_NUM_CHAN+c];
      if (lower >= freed[c] + longint'(quarter_depth(c))) begin
        tb_fail($sformatf(
                "%s: new DATA flit %0d since the last block carries none, but channel %0d had freed %0d records against %0d in that block by flit %0d",
                where(),
                k,
                c,
                lower,
                freed[c],
                sample
                ));
      end else if (k > credit_interval + 3 && lower > freed[c]) begin
        tb_fail($sformatf(
                "%s: new DATA flit %0d since the last block carries none with CREDIT_INTERVAL %0d, but channel %0d had freed %0d records against %0d in that block by flit %0d",
                where(),
                k,
                credit_interval,
                c,
                lower,
                freed[c],
                sample
                ));
      end
    end
  endfunction

  // New DATA_CREDIT flit m of a run. Up to four opened flits can wait behind
  // a flit with a block, so from flit 5 on it was opened after the last block
  // was sent, that block is the one it was due against, and a due block moves
  // a count. Before CREDIT_INTERVAL flits only a quarter of a queue depth
  // makes it due.
  function void check_block_due(ura_flit_t flit, int m);
    bit moved, grown;
    int step;
    if (m < 5) return;
    moved = 0;
    grown = 0;
    for (int c = 0; c < URA_NUM_CHAN; c++) begin
      step = (int'(flit[8*(URA_HDR_BYTES+c)+:8]) - int'(freed_last[c]) + 256) % 256;
      if (step != 0) moved = 1;
      if (step >= quarter_depth(c)) grown = 1;
    end
    credit_blocks_checked++;
    if (!moved) begin
      tb_fail($sformatf(
              "%s: DATA_CREDIT flit %0d since the last block repeats its counts %s, so no block was due",
              where(),
              m,
              bytes_hex(
                  flit[8*URA_HDR_BYTES+:8*URA_CREDIT_BYTES], URA_CREDIT_BYTES
              )
              ));
    end else if (m <= credit_interval && !grown) begin
      tb_fail($sformatf(
              "%s: DATA_CREDIT flit %0d since the last block, below CREDIT_INTERVAL %0d, and no count grew by a quarter of its depth (%s after %s)",
              where(),
              m,
              credit_interval,
              bytes_hex(
                  flit[8*URA_HDR_BYTES+:8*URA_CREDIT_BYTES], URA_CREDIT_BYTES
              ),
              last_block_hex()
              ));
    end
  endfunction

  function string last_block_hex();
    string text;
    text = "";
    for (int c = 0; c < URA_NUM_CHAN; c++) text = {text, $sformatf("%02x", freed_last[c])};
    return text;
  endfunction

  // A replayed DATA flit repeats its first payload; only a credit block may change
  function void check_replay(ura_flit_t flit, ura_flit_hdr_t header, int behind);
    ura_flit_t first;
    ura_flit_hdr_t first_header;
    int from;
    if (behind == 0 || behind > int'(URA_MAX_UNACKED)) begin
      tb_fail($sformatf(
              "%s: DATA sequence number %0d, expected %0d or a replay of the last %0d",
              where(),
              header.seq,
              next_seq,
              URA_MAX_UNACKED
              ));
      return;
    end
    replayed++;
    if (last_replay_seq < 0 || int'(header.seq) != (last_replay_seq + 1) % 256) begin
      replay_starts++;
      replay_start_seq.push_back(int'(header.seq));
      replay_start_prev.push_back(last_replay_seq);
    end
    last_replay_seq = int'(header.seq);
    first = sent_flit[header.seq];
    first_header = first[15:0];
    if (first_header.flit_type != header.flit_type) begin
      tb_fail($sformatf(
              "%s: replay of %0d has type %0d, first sent as %0d",
              where(),
              header.seq,
              header.flit_type,
              first_header.flit_type
              ));
    end
    from = (header.flit_type == URA_FLIT_DATA_CREDIT) ? URA_CREDIT_BYTES : 0;
    for (int p = from; p < payload_bytes(); p++) begin
      if (flit[8*(URA_HDR_BYTES+p)+:8] != first[8*(URA_HDR_BYTES+p)+:8]) begin
        tb_fail($sformatf(
                "%s: replay of %0d payload byte %0d expected %02x seen %02x",
                where(),
                header.seq,
                p,
                first[8*(URA_HDR_BYTES+p)+:8],
                flit[8*(URA_HDR_BYTES+p)+:8]
                ));
      end
    end
    if (from != 0) check_credit(flit, current_beat);
  endfunction

  // E in NULL and NAK lies in the window of the last 63 DATA flits the peer sent
  function void check_e(logic [7:0] value, longint unsigned beat);
    int behind;
    behind = (peer.next_seq - int'(value) + 256) % 256;
    if (behind > int'(URA_MAX_UNACKED)) begin
      tb_fail($sformatf(
              "%s: E %0d outside the window below the %0d DATA flits the peer has sent",
              where(),
              value,
              peer.next_seq
              ));
    end
  endfunction

  // E never moves back. The ACK field gives E exactly because E lies within
  // 63 of the peer's next sequence number.
  function void check_ack(logic [URA_ACK_BITS-1:0] ack, longint unsigned beat);
    int full_e, step;
    full_e = (peer.next_seq - ((peer.next_seq - int'(ack) + 64) % 64) + 256) % 256;
    step   = (full_e - expect_e + 256) % 256;
    if (step >= 128) begin
      tb_fail($sformatf(
              "%s: ACK field %0d gives E %0d, behind the earlier E %0d",
              where(),
              ack,
              full_e,
              expect_e
              ));
    end
    expect_e = full_e;
    ack_last = ack;
  endfunction

  // Freed counts grow and never pass the slots the peer sent on the channel
  function void check_credit(ura_flit_t flit, longint unsigned beat);
    logic [7:0] value;
    int step;
    for (int c = 0; c < URA_NUM_CHAN; c++) begin
      value = flit[8*(URA_HDR_BYTES+c)+:8];
      step  = (int'(value) - int'(freed_last[c]) + 256) % 256;
      if (step >= 128) begin
        tb_fail($sformatf(
                "%s: credit byte %0d expected at least %02x seen %02x",
                where(),
                c,
                freed_last[c],
                value
                ));
      end
      freed[c] += longint'(step);
      freed_last[c] = value;
      if (freed[c] > peer.sent[c]) begin
        tb_fail($sformatf(
                "%s: channel %0d freed count %0d passes the %0d records sent",
                where(),
                c,
                freed[c],
                peer.sent[c]
                ));
      end
    end
  endfunction

  function void check_slots(ura_flit_t flit, int start, longint unsigned beat);
    int p, payload_length, take, slot_length;
    logic [3:0] slot_type;
    payload_length = payload_bytes();
    p = start;
    probe_found = 0;
    while (p < payload_length) begin
      if (partial_open) begin
        take = partial_length - partial_have;
        if (take > payload_length - p) take = payload_length - p;
        for (int i = 0; i < take; i++) begin
          partial_bits[8*(partial_have+i)+:8] = flit[8*(URA_HDR_BYTES+p+i)+:8];
        end
        partial_have += take;
        p += take;
        if (partial_have == partial_length &&
            wire_length_full(partial_bits, payload_length) > partial_length) begin
          partial_length = wire_length_full(partial_bits, payload_length);
        end else if (partial_have == partial_length) begin
          partial_open = 0;
          slot_done(partial_bits, partial_length, beat, partial_start);
        end
      end else begin
        slot_type = flit[8*(URA_HDR_BYTES+p)+:4];
        if (slot_type == URA_SLOT_NOP) begin
          for (int i = p; i < payload_length; i++) begin
            if (flit[8*(URA_HDR_BYTES+i)+:8] != 8'h00) begin
              tb_fail($sformatf(
                      "%s: padding byte at payload %0d expected 00 seen %02x",
                      where(),
                      i,
                      flit[8*(URA_HDR_BYTES+i)+:8]
                      ));
            end
          end
          p = payload_length;
        end else begin
          slot_length = slot_layout_dense ?
              dense_slot_length_start(flit[8*(URA_HDR_BYTES+p)+:8], payload_length) :
              slot_layout_seq ? seq_slot_length_start(flit[8*(URA_HDR_BYTES+p)+:8], payload_length) :
              slot_length_start(slot_type, payload_length);
          if (slot_length == 0) begin
            tb_fail($sformatf(
                    "%s: slot type %0d at payload byte %0d is not expected", where(), slot_type, p
                    ));
            return;
          end
          partial_open   = 1;
          partial_have   = 0;
          partial_length = slot_length;
          partial_start  = p;
          partial_bits   = '0;
        end
      end
    end
  endfunction

  function int wire_length_full(logic [URA_PAYLOAD_BITS-1:0] bits, int payload);
    if (slot_layout_dense && bits[3:0] inside {SLOT_AR_SHORT, SLOT_AW_SHORT, URA_SLOT_W_FULL, URA_SLOT_MSG}) begin
      return dense_slot_length_start(bits[7:0], payload);
    end
    if (slot_layout_seq && bits[3:0] inside {URA_SLOT_AR, URA_SLOT_AW, URA_SLOT_MSG}) begin
      return seq_slot_length_start(bits[7:0], payload);
    end
    return slot_length_full(bits, payload);
  endfunction

  function void slot_done(logic [URA_PAYLOAD_BITS-1:0] bits, int length, longint unsigned beat,
                          int offset);
    int chan;
    slot_expect_t expected;
    chan = slot_layout_dense ? dense_chan_of_slot(bits[3:0]) : chan_of_slot(bits[3:0]);
    slots++;
    sent[chan]++;
    if (sent[chan] - peer.freed[chan] > longint'(chan_depth(chan))) begin
      tb_fail($sformatf(
              "%s: channel %0d slot %0d sent with %0d freed and depth %0d",
              where(),
              chan,
              sent[chan],
              peer.freed[chan],
              chan_depth(
                  chan
              )
              ));
    end
    if (chan == int'(URA_CHAN_AR)) probe_found = 1;
    model.slot_seen(dir, chan, offset, beat, current_cycle);
    if (chan == int'(URA_CHAN_STRM)) begin
      model.wire_stream_slot(dir, bits, length, payload_bytes(), where());
      return;
    end
    forever begin
      if (model.wire_slots[dir][chan].size() == 0) begin
        tb_fail($sformatf(
                "%s: slot %s starting at payload byte %0d on channel %0d was never sent",
                where(),
                bytes_hex(
                    bits, length
                ),
                offset,
                chan
                ));
        return;
      end
      expected = model.wire_slots[dir][chan][0];
      if (slot_layout_dense) expected.slot = dense_from_default(expected.slot);
      if (slot_layout_seq) expected.slot = seq_from_default(expected.slot);
      if (!expected.optional || (expected.slot.bits == bits && expected.slot.length == length))
        break;
      void'(model.wire_slots[dir][chan].pop_front());
    end
    void'(model.wire_slots[dir][chan].pop_front());
    if (expected.slot.length != length) begin
      tb_fail($sformatf(
              "%s: slot at payload byte %0d length expected %0d seen %0d",
              where(),
              offset,
              expected.slot.length,
              length
              ));
    end
    for (int i = 0; i < length; i++) begin
      if (expected.slot.bits[8*i+:8] != bits[8*i+:8]) begin
        tb_fail($sformatf(
                "%s: channel %0d slot at payload byte %0d, slot byte %0d expected %02x seen %02x (expected %s seen %s)",
                where(),
                chan,
                offset,
                i,
                expected.slot.bits[8*i+:8],
                bits[8*i+:8],
                bytes_hex(
                    expected.slot.bits, length
                ),
                bytes_hex(
                    bits, length
                )
                ));
      end
    end
  endfunction
endclass
