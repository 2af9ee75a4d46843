// Byte ring of the stream front ends
//
// A write puts the low count bytes of a vector at the write pointer, turned
// into place by a rotator so that each ring byte has its own enable. A read
// returns the bytes from the read pointer on, wrapping, with no masking. The
// ring holds data only, and its users keep the pointers and fill level.
module ura_prt_strm_ring
  import ura_prt_strm_pkg::*;
#(
    parameter int unsigned WRITE_BYTES = STRM_SEG_BYTES,
    parameter int unsigned READ_BYTES = STRM_BEAT_BYTES,
    parameter int unsigned BUF_BYTES = STRM_BUF_BYTES,
    localparam int unsigned PTR_BITS = $clog2(BUF_BYTES),
    localparam int unsigned COUNT_BITS = $clog2(WRITE_BYTES + 1)
) (
    input logic clk,
    input logic write_en,
    input logic [PTR_BITS-1:0] write_ptr,
    input logic [WRITE_BYTES*8-1:0] write_data,
    input logic [COUNT_BITS-1:0] write_count,
    input logic [PTR_BITS-1:0] read_ptr,
    output logic [READ_BYTES-1:0][7:0] read_data
);

  localparam int unsigned BUF = BUF_BYTES;

  logic [7:0] ring_q[BUF];
  logic [7:0] write_byte[BUF];
  logic write_enable[BUF];

  // Rotate into place
  always_comb begin
    logic [7:0] wide[BUF];
    logic mask[BUF];
    for (int k = 0; k < BUF; k++) begin
      wide[k] = (k < WRITE_BYTES) ? write_data[8*(k%WRITE_BYTES)+:8] : 8'h00;
      mask[k] = (k < 32'(write_count));
    end
    for (int j = 0; j < BUF; j++) begin
      write_byte[j]   = wide[PTR_BITS'(j)-write_ptr];
      write_enable[j] = write_en && mask[PTR_BITS'(j)-write_ptr];
    end
  end

  for (genvar j = 0; j < BUF; j++) begin : g_ring
    always_ff @(posedge clk) begin
      if (write_enable[j]) begin
        ring_q[j] <= write_byte[j];
      end
    end
  end

  // Read from the read pointer
  always_comb begin
    for (int k = 0; k < READ_BYTES; k++) begin
      read_data[k] = ring_q[read_ptr+PTR_BITS'(k)];
    end
  end

endmodule
