// AXI4-Stream input: beats to stream chunk records
//
// Accepted beats lose their null bytes in the handshake cycle and wait in a
// small FIFO, whose free entries we count as credits so that TREADY is a flop.
// The chunker then cuts the byte stream into records. A packet's first beat
// that finds the input empty skips the queue: its first chunk is cut straight
// from the compacted beat into the record FIFO, and only the rest of the beat
// goes to the chunker. At link-down everything inside is dropped, beats are
// taken and dropped while the link is down, and the rest of a packet that was
// open is taken and discarded up to its TLAST.
module ura_prt_strm_in
  import ura_pkg::*;
  import ura_prt_strm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [URA_STRM_DATA_BITS-1:0] s_axis_tdata,
    input logic [URA_STRM_KEEP_BITS-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic [URA_STRM_USER_BITS-1:0] s_axis_tuser,
    output logic prt_vc_strm_valid_t1,
    output ura_strm_rec_t prt_vc_strm_rec_t1,
    input logic vc_prt_strm_ready_t1,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    output logic [1:0] strm_in_drops
);

  localparam int unsigned SEG_FIFO_DEPTH = 8;
  localparam int unsigned CREDIT_BITS = $clog2(SEG_FIFO_DEPTH + 1);
  localparam int unsigned REC_FIFO_DEPTH = 2;
  localparam int unsigned SENT_BITS = 6;

  // A segment and the bytes of it already sent as a record
  typedef struct packed {
    logic [SENT_BITS-1:0] sent;
    strm_seg_t            seg;
  } seg_entry_t;

  logic tready_q;
  logic open_q;
  logic discard_q;
  logic [CREDIT_BITS-1:0] credit_q;
  logic beat_take;
  logic beat_keep;
  logic seg_write;
  logic open_d;
  logic discard_d;
  logic [CREDIT_BITS-1:0] credit_d;
  logic seg_pop;
  logic seg_pop_q;

  assign s_axis_tready = tready_q;
  assign beat_take = s_axis_tvalid && tready_q;
  assign beat_keep = beat_take && !lan_all_down && !discard_q;

  // Packet tracking, discard and credits
  always_comb begin
    open_d = beat_take ? !s_axis_tlast : open_q;
    discard_d = (lan_all_down || discard_q) && open_d;
    if (lan_all_down) begin
      credit_d = CREDIT_BITS'(SEG_FIFO_DEPTH);
    end else begin
      credit_d = credit_q - CREDIT_BITS'(seg_write) + CREDIT_BITS'(seg_pop_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready_q <= 1'b0;
      open_q <= 1'b0;
      discard_q <= 1'b0;
      credit_q <= CREDIT_BITS'(SEG_FIFO_DEPTH);
      seg_pop_q <= 1'b0;
    end else begin
      tready_q <= lan_all_down || discard_d || (credit_d != '0);
      open_q <= open_d;
      discard_q <= discard_d;
      credit_q <= credit_d;
      seg_pop_q <= seg_pop && !lan_all_down;
    end
  end

  // Compaction
  strm_seg_t beat_seg;

  ura_prt_strm_compact u_compact (
      .in_data (s_axis_tdata),
      .in_keep (s_axis_tkeep),
      .in_last (s_axis_tlast),
      .in_first(!open_q),
      .in_stamp(s_axis_tuser),
      .out_seg (beat_seg)
  );

  // Idle fast path: the first chunk of a packet cut from the beat itself
  logic seg_valid;
  logic chunk_busy;
  logic rec_in_ready;
  logic input_idle;
  logic fast_valid;
  logic fast_first;
  logic fast_short;
  logic [5:0] fast_sent;
  ura_strm_rec_t fast_rec;
  logic [5:0] first_bytes;
  logic [5:0] ctrl_bytes;

  assign first_bytes = strm_first_bytes(lan_all_fec_mode);
  assign ctrl_bytes  = strm_ctrl_bytes(lan_all_fec_mode);
  assign input_idle  = !open_q && !seg_valid && !chunk_busy && rec_in_ready;

  always_comb begin
    fast_valid = beat_keep && input_idle;
    fast_first = 1'b0;
    fast_short = 1'b0;
    fast_sent  = '0;
    if (beat_seg.count > STRM_SEG_COUNT_BITS'(first_bytes)) begin
      fast_first = 1'b1;
      fast_sent  = first_bytes;
    end else if (s_axis_tlast && beat_seg.count <= STRM_SEG_COUNT_BITS'(ctrl_bytes)) begin
      fast_short = 1'b1;
      fast_sent  = beat_seg.count[5:0];
    end else if (s_axis_tlast) begin
      fast_sent = ctrl_bytes;
    end else if (beat_seg.count > STRM_SEG_COUNT_BITS'(STRM_STAMP_BYTES)) begin
      // An unfinished packet keeps its last byte back, so its end is marked
      // in a chunk that still holds data
      fast_sent = 6'(beat_seg.count - 1'b1);
      if (fast_sent > ctrl_bytes) begin
        fast_sent = ctrl_bytes;
      end
    end else begin
      fast_valid = 1'b0;
    end

    fast_rec = '0;
    for (int k = 0; k < STRM_CHUNK_BYTES; k++) begin
      fast_rec.data[8*k+:8] = (k < 32'(fast_sent)) ? beat_seg.data[8*k+:8] : 8'h00;
    end
    fast_rec.sop   = 1'b1;
    fast_rec.eop   = fast_short;
    fast_rec.count = fast_first ? '0 : fast_sent;
  end

  // Segment FIFO, sized by the credits
  seg_entry_t seg_entry_in;
  seg_entry_t seg_entry;
  logic seg_ready;
  logic seg_fifo_ready;
  logic [$clog2(SEG_FIFO_DEPTH+1)-1:0] seg_count;

  assign seg_write = beat_keep && !(fast_valid && fast_short);
  assign seg_entry_in = '{sent: fast_valid ? fast_sent : '0, seg: beat_seg};

  ura_fifo #(
      .WIDTH($bits(seg_entry_t)),
      .DEPTH(SEG_FIFO_DEPTH)
  ) u_seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(lan_all_down),
      .in_valid(seg_write),
      .in_data(seg_entry_in),
      .in_ready(seg_fifo_ready),
      .out_valid(seg_valid),
      .out_data(seg_entry),
      .out_ready(seg_ready),
      .count(seg_count)
  );

  assign seg_pop = seg_valid && seg_ready;

  // Chunker
  logic chunk_valid;
  ura_strm_rec_t chunk_rec;

  ura_prt_strm_chunk u_chunk (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .fec_mode(lan_all_fec_mode),
      .seg_valid(seg_valid),
      .seg(seg_entry.seg),
      .seg_sent(seg_entry.sent),
      .seg_ready(seg_ready),
      .rec_valid(chunk_valid),
      .rec(chunk_rec),
      .rec_ready(rec_in_ready),
      .busy(chunk_busy)
  );

  // Record output. The chunker is empty whenever the fast path runs, so the
  // two never offer a record in the same cycle.
  logic [$clog2(REC_FIFO_DEPTH+1)-1:0] rec_count;

  ura_fifo #(
      .WIDTH($bits(ura_strm_rec_t)),
      .DEPTH(REC_FIFO_DEPTH)
  ) u_rec_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(lan_all_down),
      .in_valid(chunk_valid || fast_valid),
      .in_data(fast_valid ? fast_rec : chunk_rec),
      .in_ready(rec_in_ready),
      .out_valid(prt_vc_strm_valid_t1),
      .out_data(prt_vc_strm_rec_t1),
      .out_ready(vc_prt_strm_ready_t1),
      .count(rec_count)
  );

  // Drop events: every discarded beat, and data held at link-down
  logic held;

  assign held = ((credit_q + CREDIT_BITS'(seg_pop_q)) != CREDIT_BITS'(SEG_FIFO_DEPTH)) || chunk_busy
      || (rec_count != '0);
  assign strm_in_drops = 2'(beat_take && !beat_keep) + 2'(lan_all_down && held);

  // The credits keep the FIFO from ever being full on a write
  logic unused_seg_fifo;
  assign unused_seg_fifo = ^{seg_fifo_ready, seg_count};

endmodule
