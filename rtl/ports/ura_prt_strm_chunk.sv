// Stream chunker: compacted bytes in, chunk records out
//
// We keep the byte stream (timestamps included) in a 128-byte ring and track at
// most two packets in it, the one being cut (A) and the one behind it (B). Each
// cycle the chunk kind is picked from byte counts alone, so the ring data only
// passes a rotator on its way into the record. A packet tail is joined to the
// head of B whenever B has arrived and the tail leaves room for B's timestamp,
// which keeps the slots full with packets back to back. The input may already
// have sent the head of a segment that reaches an empty chunker (seg_sent
// bytes), and those bytes are written but skipped by the read pointer.
module ura_prt_strm_chunk
  import ura_pkg::*;
  import ura_prt_strm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input ura_fec_e fec_mode,
    input logic seg_valid,
    input strm_seg_t seg,
    input logic [5:0] seg_sent,
    output logic seg_ready,
    output logic rec_valid,
    output ura_strm_rec_t rec,
    input logic rec_ready,
    output logic busy
);

  localparam int unsigned BUF = STRM_BUF_BYTES;
  localparam int unsigned FILL = STRM_FILL_BITS;

  typedef struct packed {
    logic            valid;
    logic            start;
    logic            done;
    logic [FILL-1:0] len;
  } packet_t;

  logic [STRM_PTR_BITS-1:0] wr_ptr_q;
  logic [STRM_PTR_BITS-1:0] rd_ptr_q;
  logic [FILL-1:0] fill_q;
  packet_t pkt_a_q;
  packet_t pkt_b_q;

  // Chunk sizes for the mode
  logic [FILL-1:0] first_bytes;
  logic [FILL-1:0] mid_bytes;
  logic [FILL-1:0] last_bytes;
  logic [FILL-1:0] ctrl_bytes;
  logic [FILL-1:0] join_limit;

  assign first_bytes = FILL'(strm_first_bytes(fec_mode));
  assign mid_bytes   = FILL'(strm_mid_bytes(fec_mode));
  assign last_bytes  = FILL'(strm_last_bytes(fec_mode));
  assign ctrl_bytes  = FILL'(strm_ctrl_bytes(fec_mode));
  assign join_limit  = ctrl_bytes - FILL'(STRM_STAMP_BYTES);

  // Chunk decision
  strm_chunk_e kind;
  logic [FILL-1:0] take;
  logic [FILL-1:0] join_room;
  logic [FILL-1:0] join_avail;
  logic join_done;

  always_comb begin
    kind = STRM_CHUNK_NONE;
    take = '0;
    join_room = ctrl_bytes - pkt_a_q.len;
    join_avail = pkt_b_q.done ? pkt_b_q.len : pkt_b_q.len - 1'b1;
    join_done = 1'b0;

    if (pkt_a_q.valid && pkt_a_q.start) begin
      if (pkt_a_q.len > first_bytes) begin
        kind = STRM_CHUNK_FIRST;
        take = first_bytes;
      end else if (pkt_a_q.done && pkt_a_q.len <= ctrl_bytes) begin
        kind = STRM_CHUNK_SHORT;
        take = pkt_a_q.len;
      end else if (pkt_a_q.done) begin
        kind = STRM_CHUNK_HEAD;
        take = ctrl_bytes;
      end
    end else if (pkt_a_q.valid) begin
      if (pkt_a_q.len > mid_bytes) begin
        kind = STRM_CHUNK_MID;
        take = mid_bytes;
      end else if (pkt_a_q.done && pkt_a_q.len <= join_limit && pkt_b_q.valid
          && (pkt_b_q.done || pkt_b_q.len > FILL'(STRM_STAMP_BYTES))) begin
        // The stamp always lies whole inside the chunk that starts its packet
        kind = STRM_CHUNK_JOIN;
        if (join_avail <= join_room) begin
          take = pkt_a_q.len + join_avail;
          join_done = pkt_b_q.done;
        end else begin
          take = ctrl_bytes;
        end
      end else if (pkt_a_q.done && pkt_a_q.len <= last_bytes) begin
        kind = STRM_CHUNK_LAST;
        take = pkt_a_q.len;
      end else if (pkt_a_q.done) begin
        kind = STRM_CHUNK_BODY;
        take = ctrl_bytes;
      end
    end
  end

  // Record out
  logic emit;
  logic [STRM_CHUNK_BYTES-1:0][7:0] chunk_bytes;
  ura_strm_rec_t rec_d;

  assign emit = rec_valid && rec_ready;

  logic [STRM_CHUNK_BYTES-1:0][7:0] ring_bytes;

  always_comb begin
    for (int k = 0; k < STRM_CHUNK_BYTES; k++) begin
      chunk_bytes[k] = (k < 32'(take)) ? ring_bytes[k] : 8'h00;
    end
    rec_d = '0;
    rec_d.data = chunk_bytes;
    case (kind)
      STRM_CHUNK_FIRST: begin
        rec_d.sop = 1'b1;
      end
      STRM_CHUNK_SHORT: begin
        rec_d.sop   = 1'b1;
        rec_d.eop   = 1'b1;
        rec_d.count = take[5:0];
      end
      STRM_CHUNK_HEAD, STRM_CHUNK_BODY: begin
        rec_d.sop   = (kind == STRM_CHUNK_HEAD);
        rec_d.count = take[5:0];
      end
      STRM_CHUNK_LAST: begin
        rec_d.eop   = 1'b1;
        rec_d.count = take[5:0];
      end
      STRM_CHUNK_JOIN: begin
        rec_d.sop   = 1'b1;
        rec_d.eop   = join_done;
        rec_d.split = pkt_a_q.len[5:0];
        rec_d.count = take[5:0];
      end
      default: begin
      end
    endcase
  end

  // Packets after the chunk leaves, each length worked out in parallel with the decision
  packet_t pkt_a_left;
  packet_t pkt_b_left;
  logic [FILL-1:0] len_after_first;
  logic [FILL-1:0] len_after_mid;
  logic [FILL-1:0] len_after_ctrl;
  logic [FILL-1:0] len_after_join;

  always_comb begin
    len_after_first = pkt_a_q.len - first_bytes;
    len_after_mid   = pkt_a_q.len - mid_bytes;
    len_after_ctrl  = pkt_a_q.len - ctrl_bytes;
    len_after_join  = pkt_a_q.len + pkt_b_q.len - ctrl_bytes;
    if (join_avail <= join_room) begin
      len_after_join = pkt_b_q.len - join_avail;
    end

    pkt_a_left = pkt_a_q;
    pkt_b_left = pkt_b_q;
    if (emit) begin
      case (kind)
        STRM_CHUNK_FIRST: begin
          pkt_a_left.len   = len_after_first;
          pkt_a_left.start = 1'b0;
        end
        STRM_CHUNK_MID: begin
          pkt_a_left.len = len_after_mid;
        end
        STRM_CHUNK_HEAD, STRM_CHUNK_BODY: begin
          pkt_a_left.len   = len_after_ctrl;
          pkt_a_left.start = 1'b0;
        end
        STRM_CHUNK_LAST, STRM_CHUNK_SHORT: begin
          pkt_a_left = pkt_b_q;
          pkt_b_left = '0;
        end
        STRM_CHUNK_JOIN: begin
          pkt_a_left = pkt_b_q;
          pkt_a_left.len = len_after_join;
          pkt_a_left.start = 1'b0;
          pkt_a_left.valid = !join_done;
          pkt_b_left = '0;
        end
        default: begin
        end
      endcase
    end
  end

  // Segment in: a new packet takes the first free slot, any other beat
  // extends the open packet at the tail
  logic seg_fits;
  logic seg_to_a;
  logic seg_to_b;
  logic take_seg;
  packet_t pkt_a_d;
  packet_t pkt_b_d;

  // Fill after the chunk, one candidate per take, worked out in parallel
  // with the decision. The ring holds A and B only, so a chunk that ends A
  // leaves B's bytes, and a join that ends B's known bytes leaves at most one.
  typedef enum logic [2:0] {
    TAKE_NONE,
    TAKE_FIRST,
    TAKE_MID,
    TAKE_CTRL,
    TAKE_TAIL,
    TAKE_JOIN
  } take_e;

  localparam int unsigned TAKES = 6;

  logic [FILL-1:0] fill_after[TAKES];
  logic fits_first_seg[TAKES];
  logic fits_other_seg[TAKES];
  take_e take_kind;
  logic [FILL-1:0] fill_d;

  always_comb begin
    fill_after[TAKE_NONE]  = fill_q;
    fill_after[TAKE_FIRST] = fill_q - first_bytes;
    fill_after[TAKE_MID]   = fill_q - mid_bytes;
    fill_after[TAKE_CTRL]  = fill_q - ctrl_bytes;
    fill_after[TAKE_TAIL]  = pkt_b_q.len;
    fill_after[TAKE_JOIN]  = FILL'(!pkt_b_q.done);

    // A segment is taken only if a whole one would fit
    for (int t = 0; t < TAKES; t++) begin
      fits_first_seg[t] = fill_after[t] <= FILL'(BUF - STRM_SEG_BYTES);
      fits_other_seg[t] = fill_after[t] <= FILL'(BUF - STRM_BEAT_BYTES);
    end

    case (kind)
      STRM_CHUNK_FIRST: take_kind = TAKE_FIRST;
      STRM_CHUNK_MID: take_kind = TAKE_MID;
      STRM_CHUNK_HEAD, STRM_CHUNK_BODY: take_kind = TAKE_CTRL;
      STRM_CHUNK_SHORT, STRM_CHUNK_LAST: take_kind = TAKE_TAIL;
      STRM_CHUNK_JOIN: take_kind = (join_avail <= join_room) ? TAKE_JOIN : TAKE_CTRL;
      default: take_kind = TAKE_NONE;
    endcase
    if (!emit) begin
      take_kind = TAKE_NONE;
    end

    seg_fits = seg.first ? fits_first_seg[take_kind] : fits_other_seg[take_kind];
  end

  // Both sums are ready before the take is known
  logic [FILL-1:0] fill_with_seg[TAKES];
  logic [FILL-1:0] seg_left;

  assign seg_left = FILL'(seg.count) - FILL'(seg_sent);

  always_comb begin
    for (int t = 0; t < TAKES; t++) begin
      fill_with_seg[t] = fill_after[t] + seg_left;
    end
    fill_d = take_seg ? fill_with_seg[take_kind] : fill_after[take_kind];
  end

  always_comb begin
    if (seg.first) begin
      seg_to_a = !pkt_a_left.valid;
      seg_to_b = pkt_a_left.valid && !pkt_b_left.valid;
    end else begin
      seg_to_a = pkt_a_left.valid && !pkt_b_left.valid;
      seg_to_b = pkt_b_left.valid;
    end
    seg_ready = seg_fits && (seg_to_a || seg_to_b) && !flush;
    take_seg  = seg_valid && seg_ready;

    pkt_a_d   = pkt_a_left;
    pkt_b_d   = pkt_b_left;
    if (take_seg && seg_to_a) begin
      pkt_a_d.valid = 1'b1;
      pkt_a_d.start = seg.first ? (seg_sent == '0) : pkt_a_left.start;
      pkt_a_d.len   = (seg.first ? '0 : pkt_a_left.len) + seg_left;
      pkt_a_d.done  = seg.last;
    end
    if (take_seg && seg_to_b) begin
      pkt_b_d.valid = 1'b1;
      pkt_b_d.start = 1'b1;
      pkt_b_d.len   = (seg.first ? '0 : pkt_b_left.len) + seg_left;
      pkt_b_d.done  = seg.last;
    end
  end

  // Ring state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
      pkt_a_q  <= '0;
      pkt_b_q  <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
      pkt_a_q  <= '0;
      pkt_b_q  <= '0;
    end else begin
      if (take_seg) begin
        wr_ptr_q <= wr_ptr_q + STRM_PTR_BITS'(seg.count);
      end
      if (emit) begin
        rd_ptr_q <= rd_ptr_q + take[STRM_PTR_BITS-1:0];
      end else if (take_seg) begin
        rd_ptr_q <= rd_ptr_q + STRM_PTR_BITS'(seg_sent);
      end
      if (take_seg || emit) begin
        fill_q  <= fill_d;
        pkt_a_q <= pkt_a_d;
        pkt_b_q <= pkt_b_d;
      end
    end
  end

  // Byte ring
  ura_prt_strm_ring #(
      .WRITE_BYTES(STRM_SEG_BYTES),
      .READ_BYTES (STRM_CHUNK_BYTES)
  ) u_ring (
      .clk(clk),
      .write_en(take_seg),
      .write_ptr(wr_ptr_q),
      .write_data(seg.data),
      .write_count(seg.count),
      .read_ptr(rd_ptr_q),
      .read_data(ring_bytes)
  );

  assign rec_valid = (kind != STRM_CHUNK_NONE) && !flush;
  assign rec = rec_d;
  assign busy = pkt_a_q.valid;

endmodule
