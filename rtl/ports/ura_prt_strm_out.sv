// AXI4-Stream output: chunk records back to 64-byte beats
//
// Records from the receive queue pass a register slice first. Each record is
// unpacked into the bytes it adds to the open packet and the bytes of a packet
// it starts, with the timestamp taken out, and written into a 128-byte ring.
// A beat leaves the front packet once more than 64 of its bytes are in or its
// end has arrived, counting the record of the same cycle, so an idle output
// loads its beat straight from the record. At link-down an open packet is
// closed with a one-byte beat.
module ura_prt_strm_out
  import ura_pkg::*;
  import ura_prt_strm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic vc_prt_strm_valid_r6,
    input ura_strm_rec_t vc_prt_strm_rec_r6,
    output logic prt_vc_strm_ready_r6,
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [URA_STRM_DATA_BITS-1:0] m_axis_tdata,
    output logic [URA_STRM_KEEP_BITS-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [URA_STRM_USER_BITS-1:0] m_axis_tuser,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    output logic strm_out_trunc,
    output logic [1:0] strm_out_drops
);

  localparam int unsigned BUF = STRM_BUF_BYTES;
  localparam int unsigned FILL = STRM_FILL_BITS;
  localparam int unsigned ROOM = FILL + 1;
  localparam int unsigned BEAT = STRM_BEAT_BYTES;
  localparam int unsigned BEAT_BITS = BEAT * 8;
  localparam int unsigned CHUNK_COUNT_BITS = 6;

  typedef struct packed {
    logic                          valid;
    logic                          done;
    logic [FILL-1:0]               len;
    logic [URA_STRM_USER_BITS-1:0] stamp;
  } packet_t;

  typedef struct packed {
    logic                          sop;
    logic                          eop;
    logic [CHUNK_COUNT_BITS-1:0]   head_bytes;
    logic [CHUNK_COUNT_BITS-1:0]   total_bytes;
    logic [URA_STRM_USER_BITS-1:0] stamp;
    logic [STRM_CHUNK_BITS-1:0]    data;
  } unpacked_t;

  logic flush;

  assign flush = lan_all_down;

  // Input slice
  // The receive queue's SRAM read data arrives about 5 ns into the cycle at
  // the slow corner, too late for the unpacking and beat logic behind it, so
  // every record is registered here first. A record the ring cannot take
  // stays at the slice output, whose input ready is still a flop. The slice
  // empties at link-down, and what it held counts as held data.
  logic rec_valid;
  logic rec_ready;
  logic rec_done;
  ura_strm_rec_t rec;
  logic [1:0] slice_count;

  ura_prt_skid #(
      .WIDTH($bits(ura_strm_rec_t))
  ) u_in_slice (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(vc_prt_strm_valid_r6),
      .in_ready(prt_vc_strm_ready_r6),
      .in_data(vc_prt_strm_rec_r6),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data(rec),
      .count(slice_count)
  );

  assign rec_ready = rec_done;

  // Unpack: chunk size, bytes of each packet, stamp removed
  logic [CHUNK_COUNT_BITS-1:0] chunk_bytes;
  logic [CHUNK_COUNT_BITS-1:0] after_split;
  logic [STRM_CHUNK_BYTES-1:0][7:0] rec_bytes;
  logic [STRM_CHUNK_BITS+URA_STRM_USER_BITS-1:0] rec_padded;
  unpacked_t unpack;

  always_comb begin
    if (rec.count != '0) begin
      chunk_bytes = rec.count;
    end else if (rec.sop) begin
      chunk_bytes = strm_first_bytes(lan_all_fec_mode);
    end else begin
      chunk_bytes = strm_mid_bytes(lan_all_fec_mode);
    end
    after_split = rec.split + CHUNK_COUNT_BITS'(STRM_STAMP_BYTES);
    rec_bytes = rec.data;
    rec_padded = {URA_STRM_USER_BITS'(0), rec.data};

    unpack.sop = rec.sop;
    unpack.eop = rec.eop;
    unpack.stamp = rec_padded[8*rec.split+:URA_STRM_USER_BITS];
    if (!rec.sop) begin
      unpack.head_bytes  = chunk_bytes;
      unpack.total_bytes = chunk_bytes;
    end else if (chunk_bytes >= after_split) begin
      unpack.head_bytes  = rec.split;
      unpack.total_bytes = chunk_bytes - CHUNK_COUNT_BITS'(STRM_STAMP_BYTES);
    end else begin
      unpack.head_bytes  = rec.split;
      unpack.total_bytes = rec.split;
    end
    for (int j = 0; j < STRM_CHUNK_BYTES; j++) begin
      if (rec.sop && (j >= 32'(rec.split))) begin
        unpack.data[8*j+:8] =
            (j + STRM_STAMP_BYTES < STRM_CHUNK_BYTES) ? rec_bytes[(j+STRM_STAMP_BYTES)%STRM_CHUNK_BYTES] : 8'h00;
      end else begin
        unpack.data[8*j+:8] = rec_bytes[j];
      end
    end
  end

  // Ring state
  logic [STRM_PTR_BITS-1:0] wr_ptr_q;
  logic [STRM_PTR_BITS-1:0] rd_ptr_q;
  logic [FILL-1:0] fill_q;
  packet_t pkt_a_q;
  packet_t pkt_b_q;

  // Output register state
  logic tvalid_q;
  logic [URA_STRM_DATA_BITS-1:0] tdata_q;
  logic [URA_STRM_KEEP_BITS-1:0] tkeep_q;
  logic tlast_q;
  logic [URA_STRM_USER_BITS-1:0] tuser_q;
  logic open_q;
  logic close_pending_q;
  logic beat_slot;

  assign beat_slot = (!tvalid_q || m_axis_tready) && !close_pending_q && !flush;

  // Beat of the held bytes alone
  // A record never shrinks the beat, so this is what the ring is sure to
  // lose this cycle, and the record checks use it to stay out of the data path.
  logic held_full;
  logic held_last;
  logic [FILL-1:0] held_take;

  always_comb begin
    held_full = pkt_a_q.valid && (pkt_a_q.len > FILL'(BEAT));
    held_last = pkt_a_q.valid && pkt_a_q.done && !held_full;
    if (!beat_slot) begin
      held_take = '0;
    end else if (held_full) begin
      held_take = FILL'(BEAT);
    end else if (held_last) begin
      held_take = pkt_a_q.len;
    end else begin
      held_take = '0;
    end
  end

  // Record in: head bytes extend the open packet at the tail, and a start of
  // packet takes the next slot. A third packet is allowed only when the front
  // one leaves in the same cycle.
  logic tail_is_a;
  logic tail_is_b;
  logic tail_open;
  logic orphan;
  logic slot_free;
  logic fits;
  logic write_ok;
  packet_t tail_d;
  packet_t new_d;
  packet_t pkt_w[3];

  always_comb begin
    tail_is_b = pkt_b_q.valid;
    tail_is_a = pkt_a_q.valid && !pkt_b_q.valid;
    tail_open = (tail_is_a && !pkt_a_q.done) || (tail_is_b && !pkt_b_q.done);
    // Bytes for no open packet only follow a one-sided link-down, so we drop them
    orphan = !tail_open && (!unpack.sop || (unpack.head_bytes != '0));
    slot_free = !unpack.sop || !pkt_b_q.valid || (beat_slot && held_last);
    fits = (ROOM'(fill_q) + ROOM'(unpack.total_bytes)) <= (ROOM'(BUF) + ROOM'(held_take));
    write_ok = rec_valid && !flush && !orphan && slot_free && fits;
    rec_done = rec_valid && !flush && (orphan || write_ok);

    tail_d = tail_is_b ? pkt_b_q : pkt_a_q;
    tail_d.len = tail_d.len + FILL'(unpack.head_bytes);
    tail_d.done = unpack.sop || unpack.eop;

    new_d.valid = 1'b1;
    new_d.done = unpack.eop;
    new_d.len = FILL'(unpack.total_bytes - unpack.head_bytes);
    new_d.stamp = unpack.stamp;

    pkt_w[0] = pkt_a_q;
    pkt_w[1] = pkt_b_q;
    pkt_w[2] = '0;
    if (write_ok) begin
      if (tail_open && tail_is_a) begin
        pkt_w[0] = tail_d;
      end
      if (tail_open && tail_is_b) begin
        pkt_w[1] = tail_d;
      end
      if (unpack.sop) begin
        if (!pkt_a_q.valid) begin
          pkt_w[0] = new_d;
        end else if (!pkt_b_q.valid) begin
          pkt_w[1] = new_d;
        end else begin
          pkt_w[2] = new_d;
        end
      end
    end
  end

  // Beat decision on the front packet with the record added
  logic beat_full;
  logic beat_last;
  logic emit;
  logic [FILL-1:0] take;

  always_comb begin
    beat_full = pkt_w[0].valid && (pkt_w[0].len > FILL'(BEAT));
    beat_last = pkt_w[0].valid && pkt_w[0].done && !beat_full;
    emit = (beat_full || beat_last) && beat_slot;
    take = beat_full ? FILL'(BEAT) : pkt_w[0].len;
  end

  // Packets after the beat leaves
  packet_t pkt_a_d;
  packet_t pkt_b_d;

  always_comb begin
    pkt_a_d = pkt_w[0];
    pkt_b_d = pkt_w[1];
    if (emit && beat_full) begin
      pkt_a_d.len = pkt_w[0].len - FILL'(BEAT);
    end else if (emit) begin
      pkt_a_d = pkt_w[1];
      pkt_b_d = pkt_w[2];
    end
  end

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
      if (write_ok) begin
        wr_ptr_q <= wr_ptr_q + STRM_PTR_BITS'(unpack.total_bytes);
      end
      if (emit) begin
        rd_ptr_q <= rd_ptr_q + take[STRM_PTR_BITS-1:0];
      end
      if (write_ok || emit) begin
        fill_q  <= fill_q + (write_ok ? FILL'(unpack.total_bytes) : '0) - (emit ? take : '0);
        pkt_a_q <= pkt_a_d;
        pkt_b_q <= pkt_b_d;
      end
    end
  end

  // Byte ring
  // Every written record goes in whole, also the bytes that leave in the beat
  // of the same cycle, which keeps the pointers plain byte counts.
  logic [BEAT-1:0][7:0] ring_bytes;

  ura_prt_strm_ring #(
      .WRITE_BYTES(STRM_CHUNK_BYTES),
      .READ_BYTES (BEAT)
  ) u_ring (
      .clk(clk),
      .write_en(write_ok),
      .write_ptr(wr_ptr_q),
      .write_data(unpack.data),
      .write_count(unpack.total_bytes),
      .read_ptr(rd_ptr_q),
      .read_data(ring_bytes)
  );

  // Beat from the ring, continued by the record
  logic [BEAT-1:0][7:0] rec_placed;
  logic [BEAT-1:0][7:0] beat_bytes;
  logic [BEAT-1:0] beat_keep;

  always_comb begin
    rec_placed = BEAT_BITS'(unpack.data) << {fill_q[$clog2(BEAT)-1:0], 3'b000};
    for (int k = 0; k < BEAT; k++) begin
      beat_keep[k] = (k < 32'(take));
      if (!beat_keep[k]) begin
        beat_bytes[k] = 8'h00;
      end else if (k < 32'(fill_q)) begin
        beat_bytes[k] = ring_bytes[k];
      end else begin
        beat_bytes[k] = rec_placed[k];
      end
    end
  end

  // Output register and link-down close
  logic close_load;

  assign close_load = close_pending_q && (!tvalid_q || m_axis_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      open_q <= 1'b0;
      close_pending_q <= 1'b0;
    end else begin
      if (close_load || emit) begin
        tvalid_q <= 1'b1;
        open_q   <= emit && beat_full;
      end else if (m_axis_tready) begin
        tvalid_q <= 1'b0;
      end
      close_pending_q <= !close_load && (close_pending_q || (flush && open_q));
    end
  end

  always_ff @(posedge clk) begin
    if (close_load) begin
      tdata_q <= '0;
      tkeep_q <= URA_STRM_KEEP_BITS'(1);
      tlast_q <= 1'b1;
    end else if (emit) begin
      tdata_q <= beat_bytes;
      tkeep_q <= beat_keep;
      tlast_q <= beat_last;
      tuser_q <= pkt_w[0].stamp;
    end
  end

  assign m_axis_tvalid  = tvalid_q;
  assign m_axis_tdata   = tdata_q;
  assign m_axis_tkeep   = tkeep_q;
  assign m_axis_tlast   = tlast_q;
  assign m_axis_tuser   = tuser_q;
  assign strm_out_trunc = close_load;

  // Drop events: data held at link-down, and every record taken and dropped
  logic held;
  logic rec_dropped;

  assign held = pkt_a_q.valid || (slice_count != '0);
  assign rec_dropped = (flush && vc_prt_strm_valid_r6 && prt_vc_strm_ready_r6)
      || (rec_valid && !flush && orphan);
  assign strm_out_drops = 2'(flush && held) + 2'(rec_dropped);

endmodule
