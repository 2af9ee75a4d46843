// AXI4-Stream output: chunk records back to 64-byte beats.
// Each record is unpacked into the bytes it adds to the open packet and the
// bytes of a packet it starts, with the timestamp taken out, and written into
// a 128-byte ring. We track two packets in the ring and send a beat when the
// front packet has more than 64 bytes or has ended, so only a packet's last
// beat is short. At link-down an open packet is closed with a one-byte beat.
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
  localparam int unsigned BEAT = STRM_BEAT_BYTES;
  localparam int unsigned REC_FIFO_DEPTH = 2;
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
  logic run_q;

  assign flush = lan_all_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Record input FIFO, emptied while the link is down
  logic fifo_ready;
  logic rec_valid;
  ura_strm_rec_t rec;
  logic rec_pop;
  logic [$clog2(REC_FIFO_DEPTH+1)-1:0] rec_count;

  assign prt_vc_strm_ready_r6 = run_q && fifo_ready;

  ura_fifo #(
      .WIDTH($bits(ura_strm_rec_t)),
      .DEPTH(REC_FIFO_DEPTH)
  ) u_rec_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush),
      .in_valid(vc_prt_strm_valid_r6 && run_q),
      .in_data(vc_prt_strm_rec_r6),
      .in_ready(fifo_ready),
      .out_valid(rec_valid),
      .out_data(rec),
      .out_ready(rec_pop),
      .count(rec_count)
  );

  // Unpack: chunk size, bytes of each packet, stamp removed
  logic [CHUNK_COUNT_BITS-1:0] chunk_bytes;
  logic [CHUNK_COUNT_BITS-1:0] after_split;
  logic [STRM_CHUNK_BYTES-1:0][7:0] rec_bytes;
  logic [STRM_CHUNK_BITS+URA_STRM_USER_BITS-1:0] rec_padded;
  unpacked_t unpack_d;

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

    unpack_d.sop = rec.sop;
    unpack_d.eop = rec.eop;
    unpack_d.stamp = rec_padded[8*rec.split+:URA_STRM_USER_BITS];
    if (!rec.sop) begin
      unpack_d.head_bytes  = chunk_bytes;
      unpack_d.total_bytes = chunk_bytes;
    end else if (chunk_bytes >= after_split) begin
      unpack_d.head_bytes  = rec.split;
      unpack_d.total_bytes = chunk_bytes - CHUNK_COUNT_BITS'(STRM_STAMP_BYTES);
    end else begin
      unpack_d.head_bytes  = rec.split;
      unpack_d.total_bytes = rec.split;
    end
    for (int j = 0; j < STRM_CHUNK_BYTES; j++) begin
      if (rec.sop && (j >= 32'(rec.split))) begin
        unpack_d.data[8*j+:8] =
            (j + STRM_STAMP_BYTES < STRM_CHUNK_BYTES) ? rec_bytes[(j+STRM_STAMP_BYTES)%STRM_CHUNK_BYTES] : 8'h00;
      end else begin
        unpack_d.data[8*j+:8] = rec_bytes[j];
      end
    end
  end

  logic unpack_valid_q;
  unpacked_t unpack_q;
  logic unpack_take;

  assign rec_pop = rec_valid && (!unpack_valid_q || unpack_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpack_valid_q <= 1'b0;
    end else if (flush) begin
      unpack_valid_q <= 1'b0;
    end else if (!unpack_valid_q || unpack_take) begin
      unpack_valid_q <= rec_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_pop) begin
      unpack_q <= unpack_d;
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
  logic out_free;

  assign out_free = !tvalid_q || m_axis_tready;

  // Beat decision
  logic beat_full;
  logic beat_last;
  logic emit;
  logic [FILL-1:0] take;

  always_comb begin
    beat_full = pkt_a_q.valid && (pkt_a_q.len > FILL'(BEAT));
    beat_last = pkt_a_q.valid && !beat_full && pkt_a_q.done;
    emit = (beat_full || beat_last) && out_free && !close_pending_q && !flush;
    take = beat_full ? FILL'(BEAT) : pkt_a_q.len;
  end

  // Packets after the beat leaves
  packet_t pkt_a_left;
  packet_t pkt_b_left;

  always_comb begin
    pkt_a_left = pkt_a_q;
    pkt_b_left = pkt_b_q;
    if (emit && beat_full) begin
      pkt_a_left.len = pkt_a_q.len - FILL'(BEAT);
    end else if (emit) begin
      pkt_a_left = pkt_b_q;
      pkt_b_left = '0;
    end
  end

  // Unpacked record in: head bytes extend the open packet at the tail, and
  // a start of packet takes the next free slot
  logic tail_is_a;
  logic tail_is_b;
  logic tail_open;
  logic orphan;
  logic slot_free;
  logic fits;
  logic write_ok;
  packet_t pkt_a_d;
  packet_t pkt_b_d;
  packet_t tail_d;
  packet_t new_d;

  always_comb begin
    tail_is_b = pkt_b_left.valid;
    tail_is_a = pkt_a_left.valid && !pkt_b_left.valid;
    tail_open = (tail_is_a && !pkt_a_left.done) || (tail_is_b && !pkt_b_left.done);
    // Bytes for no open packet only follow a one-sided link-down, so we drop them
    orphan = !tail_open && (!unpack_q.sop || (unpack_q.head_bytes != '0));
    slot_free = !unpack_q.sop || !tail_is_b;
    fits = (fill_q - (emit ? take : '0) + FILL'(unpack_q.total_bytes)) <= FILL'(BUF);
    write_ok = unpack_valid_q && !orphan && slot_free && fits && !flush;
    unpack_take = unpack_valid_q && (orphan || write_ok);

    tail_d = tail_is_b ? pkt_b_left : pkt_a_left;
    tail_d.len = tail_d.len + FILL'(unpack_q.head_bytes);
    tail_d.done = unpack_q.sop || unpack_q.eop;

    new_d.valid = 1'b1;
    new_d.done = unpack_q.eop;
    new_d.len = FILL'(unpack_q.total_bytes - unpack_q.head_bytes);
    new_d.stamp = unpack_q.stamp;

    pkt_a_d = pkt_a_left;
    pkt_b_d = pkt_b_left;
    if (write_ok) begin
      if (tail_open && tail_is_a) begin
        pkt_a_d = tail_d;
      end
      if (tail_open && tail_is_b) begin
        pkt_b_d = tail_d;
      end
      if (unpack_q.sop && !pkt_a_left.valid) begin
        pkt_a_d = new_d;
      end
      if (unpack_q.sop && tail_is_a) begin
        pkt_b_d = new_d;
      end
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
        wr_ptr_q <= wr_ptr_q + STRM_PTR_BITS'(unpack_q.total_bytes);
      end
      if (emit) begin
        rd_ptr_q <= rd_ptr_q + take[STRM_PTR_BITS-1:0];
      end
      if (write_ok || emit) begin
        fill_q  <= fill_q - (emit ? take : '0) + (write_ok ? FILL'(unpack_q.total_bytes) : '0);
        pkt_a_q <= pkt_a_d;
        pkt_b_q <= pkt_b_d;
      end
    end
  end

  // Byte ring
  logic [BEAT-1:0][7:0] ring_bytes;

  ura_prt_strm_ring #(
      .WRITE_BYTES(STRM_CHUNK_BYTES),
      .READ_BYTES(BEAT)
  ) u_ring (
      .clk(clk),
      .write_en(write_ok),
      .write_ptr(wr_ptr_q),
      .write_data(unpack_q.data),
      .write_count(unpack_q.total_bytes),
      .read_ptr(rd_ptr_q),
      .read_data(ring_bytes)
  );

  // Beat out of the ring
  logic [BEAT-1:0][7:0] beat_bytes;
  logic [BEAT-1:0] beat_keep;

  always_comb begin
    for (int k = 0; k < BEAT; k++) begin
      beat_keep[k]  = (k < 32'(take));
      beat_bytes[k] = beat_keep[k] ? ring_bytes[k] : 8'h00;
    end
  end

  // Output register and link-down close
  logic close_load;

  assign close_load = close_pending_q && out_free;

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
      tuser_q <= pkt_a_q.stamp;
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

  assign held = (rec_count != '0) || unpack_valid_q || pkt_a_q.valid;
  assign rec_dropped = (flush && vc_prt_strm_valid_r6 && prt_vc_strm_ready_r6)
      || (!flush && unpack_take && orphan);
  assign strm_out_drops = 2'(flush && held) + 2'(rec_dropped);

endmodule
