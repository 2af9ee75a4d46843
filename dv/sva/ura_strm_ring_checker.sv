// Stream byte ring checks, bound into both rings
module ura_strm_ring_checker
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
    input logic [READ_BYTES-1:0][7:0] read_data
);

  // Shadow of every written byte. A read must return, at each ring position,
  // the byte last written there, so no write lands outside its own bytes.
  logic [7:0] shadow_q[BUF_BYTES];
  logic shadow_valid_q[BUF_BYTES] = '{default: 1'b0};
  logic read_mismatch;

  always_ff @(posedge clk) begin
    if (write_en) begin
      for (int k = 0; k < WRITE_BYTES; k++) begin
        if (k < 32'(write_count)) begin
          shadow_q[write_ptr+PTR_BITS'(k)] <= write_data[8*k+:8];
          shadow_valid_q[write_ptr+PTR_BITS'(k)] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    read_mismatch = 1'b0;
    for (int k = 0; k < READ_BYTES; k++) begin
      if (shadow_valid_q[read_ptr+PTR_BITS'(k)]
          && (read_data[k] != shadow_q[read_ptr+PTR_BITS'(k)])) begin
        read_mismatch = 1'b1;
      end
    end
  end

  a_ring_write_count :
  assert property (@(posedge clk) write_en |-> 32'(write_count) <= WRITE_BYTES);

  a_ring_read_data :
  assert property (@(posedge clk) !read_mismatch);

endmodule

bind ura_prt_strm_ring ura_strm_ring_checker #(
    .WRITE_BYTES(WRITE_BYTES),
    .READ_BYTES (READ_BYTES),
    .BUF_BYTES  (BUF_BYTES)
) u_ring_checker (.*);
