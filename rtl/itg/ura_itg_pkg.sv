// Constant XOR matrices for the CRC-32 and FEC logic
package ura_itg_pkg;
  import ura_pkg::*;
  import ura_gf_pkg::*;

  localparam int unsigned URA_CRC_BITS = 32;
  localparam logic [URA_CRC_BITS-1:0] URA_CRC_POLY = 32'hEDB8_8320;
  localparam logic [URA_CRC_BITS-1:0] URA_CRC_INIT = 32'hFFFF_FFFF;

  // Byte positions
  localparam int unsigned URA_CRC_FEC_BYTE = URA_HDR_BYTES + URA_PAYLOAD_FEC_BYTES;
  localparam int unsigned URA_CRC_RAW_BYTE = URA_HDR_BYTES + URA_PAYLOAD_MAX_BYTES;
  localparam int unsigned URA_CHECK_BYTE = URA_CRC_FEC_BYTE + URA_CRC_BYTES;
  localparam int unsigned URA_CHECK_BITS = URA_FEC_BYTES * 8;

  typedef logic [URA_STORED_BITS-1:0] ura_itg_mask_t;
  typedef ura_itg_mask_t [URA_CRC_BITS-1:0] ura_crc_matrix_t;
  typedef ura_itg_mask_t [URA_CHECK_BITS-1:0] ura_check_matrix_t;
  typedef logic [URA_FEC_WAYS-1:0][URA_GF_BITS-1:0][URA_FLIT_BITS-1:0] ura_syndrome_matrix_t;
  typedef ura_gf_t [URA_GF_BITS-1:0] ura_gf_matrix_t;

  // Symbols per way: 22, 21, 21
  function automatic int unsigned ura_way_symbols(int unsigned way);
    return (URA_FLIT_BYTES - way + URA_FEC_WAYS - 1) / URA_FEC_WAYS;
  endfunction

  // One zero-data step of the reflected CRC register
  function automatic logic [URA_CRC_BITS-1:0] ura_crc_step(logic [URA_CRC_BITS-1:0] state);
    return (state >> 1) ^ (state[0] ? URA_CRC_POLY : '0);
  endfunction

  // zlib crc32 over num_bytes bytes is OFFSET ^ MATRIX * data. Row o holds
  // the data bits that feed CRC bit o, and bit 8i+t is bit t of byte i.
  function automatic ura_crc_matrix_t ura_crc_matrix(int unsigned num_bytes);
    ura_crc_matrix_t matrix;
    logic [URA_CRC_BITS-1:0] column;
    for (int out = 0; out < int'(URA_CRC_BITS); out++) begin
      matrix[out] = '0;
    end
    column = URA_CRC_POLY;
    for (int position = int'(num_bytes * 8) - 1; position >= 0; position--) begin
      for (int out = 0; out < int'(URA_CRC_BITS); out++) begin
        matrix[out][position] = column[out];
      end
      column = ura_crc_step(column);
    end
    return matrix;
  endfunction

  function automatic logic [URA_CRC_BITS-1:0] ura_crc_offset(int unsigned num_bytes);
    logic [URA_CRC_BITS-1:0] state;
    state = URA_CRC_INIT;
    for (int unsigned position = 0; position < num_bytes * 8; position++) begin
      state = ura_crc_step(state);
    end
    return state ^ URA_CRC_INIT;
  endfunction

  // Multiplication by a constant as a bit matrix. Row o masks the bits of x
  // that feed bit o of coefficient*x.
  function automatic ura_gf_matrix_t ura_gf_mul_matrix(ura_gf_t coefficient);
    ura_gf_matrix_t matrix;
    ura_gf_t product;
    for (int t = 0; t < int'(URA_GF_BITS); t++) begin
      product = ura_gf_mul(coefficient, ura_gf_t'(1 << t));
      for (int out = 0; out < int'(URA_GF_BITS); out++) begin
        matrix[out][t] = product[out];
      end
    end
    return matrix;
  endfunction

  // Syndromes of way w: S0 = sum c_j, S1 = sum c_j alpha^j, with c_j = byte 3j+w
  function automatic ura_syndrome_matrix_t ura_syndrome_matrix(bit weighted);
    ura_syndrome_matrix_t matrix;
    ura_gf_matrix_t product;
    for (int unsigned way = 0; way < URA_FEC_WAYS; way++) begin
      for (int unsigned out = 0; out < URA_GF_BITS; out++) begin
        matrix[way][out] = '0;
      end
      for (int unsigned symbol = 0; symbol < ura_way_symbols(way); symbol++) begin
        product = ura_gf_mul_matrix(weighted ? ura_gf_alpha_pow(symbol) : 8'd1);
        for (int unsigned out = 0; out < URA_GF_BITS; out++) begin
          matrix[way][out][(symbol*URA_FEC_WAYS+way)*8+:8] = product[out];
        end
      end
    end
    return matrix;
  endfunction

  // Check bytes with the CRC folded in, so the transmit path is one XOR
  // level deep. In way w the checks are symbols p and p+1, and a data symbol
  // c_j adds g_j*c_j to c_(p+1) and (1+g_j)*c_j to c_p, with
  // g_j = (alpha^(j-p) + 1) / (alpha + 1).
  function automatic ura_check_matrix_t ura_check_matrix();
    ura_check_matrix_t matrix;
    ura_crc_matrix_t crc_matrix;
    ura_gf_t inverse_alpha_plus_one;
    ura_gf_t gain;
    ura_gf_matrix_t product;
    int unsigned first_check;
    int unsigned check_byte;
    int unsigned data_byte;
    for (int out = 0; out < int'(URA_CHECK_BITS); out++) begin
      matrix[out] = '0;
    end
    crc_matrix = ura_crc_matrix(URA_CRC_FEC_BYTE);
    inverse_alpha_plus_one = 8'd1;
    while (ura_gf_mul(
        inverse_alpha_plus_one, 8'd3
    ) != 8'd1) begin
      inverse_alpha_plus_one = ura_gf_mul(inverse_alpha_plus_one, 8'd2);
    end
    for (int unsigned way = 0; way < URA_FEC_WAYS; way++) begin
      first_check = ura_way_symbols(way) - 2;
      for (int unsigned symbol = 0; symbol < first_check; symbol++) begin
        data_byte = symbol * URA_FEC_WAYS + way;
        gain = ura_gf_mul(ura_gf_alpha_pow(symbol + URA_GF_ORDER - first_check) ^ 8'd1,
                          inverse_alpha_plus_one);
        for (int unsigned check = 0; check < 2; check++) begin
          product = ura_gf_mul_matrix((check == 0) ? gain ^ 8'd1 : gain);
          check_byte = (first_check + check) * URA_FEC_WAYS + way - URA_CHECK_BYTE;
          for (int unsigned out = 0; out < URA_GF_BITS; out++) begin
            for (int unsigned t = 0; t < URA_GF_BITS; t++) begin
              if (product[out][t] && data_byte < URA_CRC_FEC_BYTE) begin
                matrix[check_byte*8+out][data_byte*8+t] ^= 1'b1;
              end else if (product[out][t]) begin
                matrix[check_byte*8+out] ^= crc_matrix[(data_byte-URA_CRC_FEC_BYTE)*8+t];
              end
            end
          end
        end
      end
    end
    return matrix;
  endfunction

  function automatic logic [URA_CHECK_BITS-1:0] ura_check_offset();
    logic [URA_CHECK_BITS-1:0] offset;
    logic [URA_CRC_BITS-1:0] crc_offset;
    ura_gf_t inverse_alpha_plus_one;
    ura_gf_t gain;
    ura_gf_t crc_byte;
    int unsigned first_check;
    int unsigned check_byte;
    int unsigned data_byte;
    offset = '0;
    crc_offset = ura_crc_offset(URA_CRC_FEC_BYTE);
    inverse_alpha_plus_one = 8'd1;
    while (ura_gf_mul(
        inverse_alpha_plus_one, 8'd3
    ) != 8'd1) begin
      inverse_alpha_plus_one = ura_gf_mul(inverse_alpha_plus_one, 8'd2);
    end
    for (int unsigned way = 0; way < URA_FEC_WAYS; way++) begin
      first_check = ura_way_symbols(way) - 2;
      for (int unsigned symbol = 0; symbol < first_check; symbol++) begin
        data_byte = symbol * URA_FEC_WAYS + way;
        if (data_byte >= URA_CRC_FEC_BYTE) begin
          crc_byte = crc_offset[(data_byte-URA_CRC_FEC_BYTE)*8+:8];
          gain = ura_gf_mul(ura_gf_alpha_pow(symbol + URA_GF_ORDER - first_check) ^ 8'd1,
                            inverse_alpha_plus_one);
          for (int unsigned check = 0; check < 2; check++) begin
            check_byte = (first_check + check) * URA_FEC_WAYS + way - URA_CHECK_BYTE;
            offset[check_byte*8+:8] ^= ura_gf_mul((check == 0) ? gain ^ 8'd1 : gain, crc_byte);
          end
        end
      end
    end
    return offset;
  endfunction

endpackage
