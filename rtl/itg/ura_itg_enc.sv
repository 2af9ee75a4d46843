// Transmit CRC-32 and FEC check bytes
//
// We insert the zlib CRC-32 after the payload and, with FEC on, the six check
// bytes. Every output bit is one parity over the header and payload taken
// from a constant matrix. The check bytes include the CRC through their own
// matrix rather than from the CRC bits, so the path is a single XOR tree.
module ura_itg_enc
  import ura_pkg::*;
  import ura_itg_pkg::*;
(
    input  ura_flit_t flit_in,
    input  ura_fec_e  fec_mode,
    output ura_flit_t flit_out
);

  localparam ura_crc_matrix_t CRC_FEC_MATRIX = ura_crc_matrix(URA_CRC_FEC_BYTE);
  localparam logic [URA_CRC_BITS-1:0] CRC_FEC_OFFSET = ura_crc_offset(URA_CRC_FEC_BYTE);
  localparam ura_crc_matrix_t CRC_RAW_MATRIX = ura_crc_matrix(URA_CRC_RAW_BYTE);
  localparam logic [URA_CRC_BITS-1:0] CRC_RAW_OFFSET = ura_crc_offset(URA_CRC_RAW_BYTE);
  localparam ura_check_matrix_t CHECK_MATRIX = ura_check_matrix();
  localparam logic [URA_CHECK_BITS-1:0] CHECK_OFFSET = ura_check_offset();

  ura_itg_mask_t stored;
  logic [URA_CRC_BITS-1:0] crc_fec;
  logic [URA_CRC_BITS-1:0] crc_raw;
  logic [URA_CHECK_BITS-1:0] check;

  assign stored = flit_in[URA_STORED_BITS-1:0];

  // Parity trees
  for (genvar out = 0; out < URA_CRC_BITS; out++) begin : g_crc
    assign crc_fec[out] = CRC_FEC_OFFSET[out] ^ (^(stored & CRC_FEC_MATRIX[out]));
    assign crc_raw[out] = CRC_RAW_OFFSET[out] ^ (^(stored & CRC_RAW_MATRIX[out]));
  end

  for (genvar out = 0; out < URA_CHECK_BITS; out++) begin : g_check
    assign check[out] = CHECK_OFFSET[out] ^ (^(stored & CHECK_MATRIX[out]));
  end

  // Flit assembly
  always_comb begin
    flit_out = flit_in;
    if (fec_mode == URA_FEC_SSC3) begin
      flit_out[URA_CRC_FEC_BYTE*8+:URA_CRC_BITS] = crc_fec;
      flit_out[URA_CHECK_BYTE*8+:URA_CHECK_BITS] = check;
    end else begin
      flit_out[URA_CRC_RAW_BYTE*8+:URA_CRC_BITS] = crc_raw;
    end
  end

endmodule
