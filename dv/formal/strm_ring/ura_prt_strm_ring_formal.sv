// Two tagged bytes through the stream byte ring
//
// The ring keeps no pointers, so the harness plays its user: it writes up to
// WRITE_BYTES bytes at the write pointer and reads up to READ_BYTES from the
// read pointer, and never writes over a byte that has not been read. The
// solver picks one byte of a write and one byte of a later write. Each must
// be read back at the position its count of bytes ahead gives, with its data,
// the first before the second. Small ring sizes keep the induction short.
module ura_prt_strm_ring_formal
  import ura_prt_strm_pkg::*;
#(
    parameter int unsigned WRITE_BYTES = STRM_SEG_BYTES,
    parameter int unsigned READ_BYTES = STRM_CHUNK_BYTES,
    parameter int unsigned BUF_BYTES = STRM_BUF_BYTES,
    localparam int unsigned PTR_BITS = $clog2(BUF_BYTES),
    localparam int unsigned FILL_BITS = PTR_BITS + 1,
    localparam int unsigned COUNT_BITS = $clog2(WRITE_BYTES + 1),
    localparam int unsigned READ_BITS = $clog2(READ_BYTES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic write_en,
    input logic [WRITE_BYTES*8-1:0] write_data,
    input logic [COUNT_BITS-1:0] write_count,
    input logic [READ_BITS-1:0] read_count,
    input logic pick_first,
    input logic pick_second,
    input logic [COUNT_BITS-1:0] pick_index
);

  localparam int unsigned BUF = BUF_BYTES;

  logic [PTR_BITS-1:0] write_ptr_q;
  logic [PTR_BITS-1:0] read_ptr_q;
  logic [FILL_BITS-1:0] fill_q;
  logic [READ_BYTES-1:0][7:0] read_data;

  ura_prt_strm_ring #(
      .WRITE_BYTES(WRITE_BYTES),
      .READ_BYTES (READ_BYTES),
      .BUF_BYTES  (BUF_BYTES)
  ) dut (
      .clk(clk),
      .write_en(write_en),
      .write_ptr(write_ptr_q),
      .write_data(write_data),
      .write_count(write_count),
      .read_ptr(read_ptr_q),
      .read_data(read_data)
  );

  // Reset in the first cycle only, and the user's rules
  logic init_q = 1'b1;
  logic [FILL_BITS-1:0] written;
  logic [FILL_BITS-1:0] taken;

  assign written = write_en ? FILL_BITS'(write_count) : '0;
  assign taken   = FILL_BITS'(read_count);

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
    assume (32'(write_count) <= WRITE_BYTES);
    assume ((32'(read_count) <= READ_BYTES) && (taken <= fill_q));
    assume (32'(fill_q - taken) + 32'(written) <= BUF);
  end

  // Pointers of the user
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      fill_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_BITS'(written);
      read_ptr_q <= read_ptr_q + PTR_BITS'(taken);
      fill_q <= fill_q - taken + written;
    end
  end

  // Tags
  logic first_in_q;
  logic first_out_q;
  logic second_in_q;
  logic second_out_q;
  logic [FILL_BITS-1:0] first_ahead_q;
  logic [FILL_BITS-1:0] second_ahead_q;
  logic [7:0] first_byte_q;
  logic [7:0] second_byte_q;
  logic pick_ok;
  logic first_tag;
  logic second_tag;
  logic first_read;
  logic second_read;

  assign pick_ok = write_en && (pick_index < write_count);
  assign first_tag = pick_ok && pick_first && !first_in_q && !first_out_q;
  assign second_tag = pick_ok && pick_second && (first_in_q || first_out_q)
      && !second_in_q && !second_out_q;
  assign first_read = first_in_q && (first_ahead_q < taken);
  assign second_read = second_in_q && (second_ahead_q < taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_q <= 1'b0;
      first_out_q <= 1'b0;
      second_in_q <= 1'b0;
      second_out_q <= 1'b0;
      first_ahead_q <= '0;
      second_ahead_q <= '0;
    end else begin
      if (first_tag) begin
        first_in_q <= 1'b1;
        first_ahead_q <= fill_q - taken + FILL_BITS'(pick_index);
      end else if (first_read) begin
        first_in_q  <= 1'b0;
        first_out_q <= 1'b1;
      end else if (first_in_q) begin
        first_ahead_q <= first_ahead_q - taken;
      end
      if (second_tag) begin
        second_in_q <= 1'b1;
        second_ahead_q <= fill_q - taken + FILL_BITS'(pick_index);
      end else if (second_read) begin
        second_in_q  <= 1'b0;
        second_out_q <= 1'b1;
      end else if (second_in_q) begin
        second_ahead_q <= second_ahead_q - taken;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_tag) begin
      first_byte_q <= write_data[8*pick_index+:8];
    end
    if (second_tag) begin
      second_byte_q <= write_data[8*pick_index+:8];
    end
  end

  // In order, once each, data intact
  always_comb begin
    assert (!first_read || (read_data[first_ahead_q] == first_byte_q));
    assert (!second_read || (read_data[second_ahead_q] == second_byte_q));
    assert (!second_read || first_out_q || first_read);
    assert (!first_in_q || (first_ahead_q < fill_q));
    assert (!second_in_q || (second_ahead_q < fill_q));
    assert (!(first_in_q && second_in_q) || (first_ahead_q < second_ahead_q));
    assert (!(second_in_q || second_out_q) || first_in_q || first_out_q);
    assert (!second_out_q || first_out_q);
  end

  // Ring contents behind the tags, for the induction
  always_comb begin
    assert (32'(fill_q) <= BUF);
    assert (write_ptr_q == read_ptr_q + PTR_BITS'(fill_q));
    assert (!first_in_q || (dut.ring_q[read_ptr_q+PTR_BITS'(first_ahead_q)] == first_byte_q));
    assert (!second_in_q || (dut.ring_q[read_ptr_q+PTR_BITS'(second_ahead_q)] == second_byte_q));
  end

endmodule
