// AXI4-Stream input: beats to stream chunk records.
// Accepted beats lose their null bytes in a four-stage compaction pipeline
// and wait in a small FIFO, whose free entries we count as credits so that
// TREADY is a flop and the pipeline never stalls. The chunker then cuts the
// byte stream into records. At link-down everything inside is dropped, beats
// are taken and dropped while the link is down, and the rest of a packet that
// was open is taken and discarded up to its TLAST.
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

  logic tready_q;
  logic open_q;
  logic discard_q;
  logic [CREDIT_BITS-1:0] credit_q;
  logic beat_take;
  logic beat_keep;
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
      credit_d = credit_q - CREDIT_BITS'(beat_keep) + CREDIT_BITS'(seg_pop_q);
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
  logic compact_valid;
  strm_seg_t compact_seg;

  ura_prt_strm_compact u_compact (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(beat_keep),
      .in_data(s_axis_tdata),
      .in_keep(s_axis_tkeep),
      .in_last(s_axis_tlast),
      .in_first(!open_q),
      .in_stamp(s_axis_tuser),
      .out_valid(compact_valid),
      .out_seg(compact_seg)
  );

  // Segment FIFO, sized by the credits
  logic seg_valid;
  strm_seg_t seg;
  logic seg_ready;
  logic seg_fifo_ready;
  logic [$clog2(SEG_FIFO_DEPTH+1)-1:0] seg_count;

  ura_fifo #(
      .WIDTH($bits(strm_seg_t)),
      .DEPTH(SEG_FIFO_DEPTH)
  ) u_seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(lan_all_down),
      .in_valid(compact_valid),
      .in_data(compact_seg),
      .in_ready(seg_fifo_ready),
      .out_valid(seg_valid),
      .out_data(seg),
      .out_ready(seg_ready),
      .count(seg_count)
  );

  assign seg_pop = seg_valid && seg_ready;

  // Chunker
  logic chunk_valid;
  ura_strm_rec_t chunk_rec;
  logic chunk_ready;
  logic chunk_busy;

  ura_prt_strm_chunk u_chunk (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .fec_mode(lan_all_fec_mode),
      .seg_valid(seg_valid),
      .seg(seg),
      .seg_ready(seg_ready),
      .rec_valid(chunk_valid),
      .rec(chunk_rec),
      .rec_ready(chunk_ready),
      .busy(chunk_busy)
  );

  // Record output
  logic [$clog2(REC_FIFO_DEPTH+1)-1:0] rec_count;

  ura_fifo #(
      .WIDTH($bits(ura_strm_rec_t)),
      .DEPTH(REC_FIFO_DEPTH)
  ) u_rec_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(lan_all_down),
      .in_valid(chunk_valid),
      .in_data(chunk_rec),
      .in_ready(chunk_ready),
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
