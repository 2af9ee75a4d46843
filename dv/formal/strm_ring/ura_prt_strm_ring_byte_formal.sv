// Stream byte ring at its built size, one tracked position
module ura_prt_strm_ring_byte_formal
  import ura_prt_strm_pkg::*;
#(
    parameter int unsigned WRITE_BYTES = STRM_SEG_BYTES,
    parameter int unsigned READ_BYTES = STRM_CHUNK_BYTES,
    parameter int unsigned BUF_BYTES = STRM_BUF_BYTES,
    localparam int unsigned PTR_BITS = $clog2(BUF_BYTES),
    localparam int unsigned COUNT_BITS = $clog2(WRITE_BYTES + 1),
    localparam int unsigned READ_BITS = $clog2(READ_BYTES + 1)
) (
    input logic clk,
    input logic write_en,
    input logic [PTR_BITS-1:0] write_ptr,
    input logic [WRITE_BYTES*8-1:0] write_data,
    input logic [COUNT_BITS-1:0] write_count,
    input logic [PTR_BITS-1:0] read_ptr,
    input logic [READ_BITS-1:0] read_count,
    input logic [PTR_BITS-1:0] any_position
);

  logic [READ_BYTES-1:0][7:0] read_data;

  ura_prt_strm_ring #(
      .WRITE_BYTES(WRITE_BYTES),
      .READ_BYTES (READ_BYTES),
      .BUF_BYTES  (BUF_BYTES)
  ) dut (
      .clk(clk),
      .write_en(write_en),
      .write_ptr(write_ptr),
      .write_data(write_data),
      .write_count(write_count),
      .read_ptr(read_ptr),
      .read_data(read_data)
  );

  // Tracked position, a free input held from the first cycle on
  logic init_q = 1'b1;
  logic [PTR_BITS-1:0] position_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    position_q <= any_position;
  end

  always_comb begin
    assume (32'(write_count) <= WRITE_BYTES);
    assume (32'(read_count) <= READ_BYTES);
    if (!init_q) begin
      assume (any_position == position_q);
    end
  end

  // Byte last written at the position. Pointers and counts are free in every
  // cycle, because a memory's contract needs no rule from its user.
  logic [PTR_BITS-1:0] write_offset;
  logic [PTR_BITS-1:0] read_offset;
  logic written;
  logic covered;
  logic known_q;
  logic [7:0] byte_q;

  assign write_offset = any_position - write_ptr;
  assign read_offset = any_position - read_ptr;
  assign written = write_en && (32'(write_offset) < 32'(write_count));
  assign covered = (32'(read_offset) < 32'(read_count));

  always_ff @(posedge clk) begin
    if (init_q) begin
      known_q <= 1'b0;
    end else if (written) begin
      known_q <= 1'b1;
    end
    if (written) begin
      byte_q <= write_data[8*write_offset+:8];
    end
  end

  // Read back in its lane, and the ring byte behind it for the induction
  always_comb begin
    if (!init_q && known_q) begin
      assert (!covered || (read_data[read_offset] == byte_q));
      assert (dut.ring_q[any_position] == byte_q);
    end
  end

endmodule
