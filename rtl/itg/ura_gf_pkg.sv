// Field constants for the FEC decoder log unit
package ura_gf_pkg;

  localparam int unsigned URA_GF_BITS = 8;
  localparam int unsigned URA_GF16_BITS = 4;
  localparam int unsigned URA_GF_ORDER = 255;

  typedef logic [URA_GF_BITS-1:0] ura_gf_t;
  typedef logic [URA_GF16_BITS-1:0] ura_gf16_t;
  typedef logic [4:0] ura_gf_res17_t;

  // GF(2^8) on x^8+x^7+x^5+x^3+1, low eight coefficients
  localparam ura_gf_t URA_GF_POLY = 8'hA9;

  // The subfield is GF(2^4) on x^4+x^3+1 with generator beta = alpha^238.
  // For this octic alpha^17 is a root of x^4+x+1, so we take its inverse,
  // which is the root of x^4+x^3+1, and fold the sign into the mod-15 table.
  // An element is a + alpha*b with a, b written in powers of beta.

  // M^-1, row i gives composite bit i (a0..a3, b0..b3) as a parity of x
  localparam ura_gf_t URA_GF_MINV[URA_GF_BITS] = '{
      8'b1111_0001,
      8'b1000_0000,
      8'b0110_0100,
      8'b1110_1100,
      8'b1111_0110,
      8'b1111_1000,
      8'b1100_0000,
      8'b0100_0100
  };

  // Minimal polynomial of alpha over the subfield is x^2 + t*x + n
  localparam ura_gf16_t URA_GF16_TRACE = 4'd9;
  localparam ura_gf16_t URA_GF16_NORM = 4'd12;

  // Inverse in GF(2^4), entry 0 unused
  localparam ura_gf16_t URA_GF16_INV[16] = '{
      4'd0,
      4'd1,
      4'd12,
      4'd8,
      4'd6,
      4'd15,
      4'd4,
      4'd14,
      4'd3,
      4'd13,
      4'd11,
      4'd10,
      4'd2,
      4'd9,
      4'd7,
      4'd5
  };

  // log mod 15 indexed by the norm r = alpha^(17m), entry 0 unused
  localparam ura_gf16_t URA_GF_LOG15[16] = '{
      4'd0,
      4'd0,
      4'd14,
      4'd3,
      4'd13,
      4'd6,
      4'd2,
      4'd8,
      4'd12,
      4'd11,
      4'd5,
      4'd10,
      4'd1,
      4'd4,
      4'd7,
      4'd9
  };

  // log mod 17 indexed by y = a/b. Entry 0 is the a = 0 case and holds 1,
  // the value that section II of the reduced-table paper sets for it.
  localparam ura_gf_res17_t URA_GF_LOG17[16] = '{
      5'd1,
      5'd13,
      5'd11,
      5'd15,
      5'd3,
      5'd12,
      5'd7,
      5'd9,
      5'd4,
      5'd16,
      5'd2,
      5'd6,
      5'd5,
      5'd14,
      5'd8,
      5'd10
  };

  // GF(2^4) product on x^4+x^3+1. Bit 4i+j of the partial products is
  // lhs[i] & rhs[j], and each mask folds x^4 = x^3 + 1 into the sum.
  localparam logic [15:0] URA_GF16_MUL_MASK[URA_GF16_BITS] = '{
      16'hEC81,
      16'hC812,
      16'h8124,
      16'hFEC8
  };

  function automatic ura_gf16_t ura_gf16_mul(ura_gf16_t lhs, ura_gf16_t rhs);
    logic [15:0] partial;
    ura_gf16_t product;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        partial[4*i+j] = lhs[i] & rhs[j];
      end
    end
    for (int out = 0; out < 4; out++) begin
      product[out] = ^(partial & URA_GF16_MUL_MASK[out]);
    end
    return product;
  endfunction

  // Sum mod 255 of two values that are not both all ones. The carries come
  // from a prefix tree with the carry out wrapped round, and an all-ones sum
  // also takes the wrapped carry, so zero always reads as 8'h00.
  function automatic ura_gf_t ura_gf_eac_add(ura_gf_t lhs, ura_gf_t rhs);
    ura_gf_t propagate;
    ura_gf_t group_generate;
    ura_gf_t group_propagate;
    ura_gf_t carry;
    logic wrap;
    propagate = lhs ^ rhs;
    group_generate = lhs & rhs;
    group_propagate = propagate;
    for (int span = 1; span < URA_GF_BITS; span = span * 2) begin
      for (int i = URA_GF_BITS - 1; i >= span; i--) begin
        group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
        group_propagate[i] = group_propagate[i] & group_propagate[i-span];
      end
    end
    wrap = group_generate[URA_GF_BITS-1] | group_propagate[URA_GF_BITS-1];
    carry[0] = wrap;
    for (int i = 1; i < URA_GF_BITS; i++) begin
      carry[i] = group_generate[i-1] | (group_propagate[i-1] & wrap);
    end
    return propagate ^ carry;
  endfunction

  // Standard basis to composite pair {b, a}
  function automatic ura_gf_t ura_gf_to_composite(ura_gf_t element);
    ura_gf_t pair;
    for (int i = 0; i < URA_GF_BITS; i++) begin
      pair[i] = ^(URA_GF_MINV[i] & element);
    end
    return pair;
  endfunction

  // GF(2^8) product, used to build constant matrices
  function automatic ura_gf_t ura_gf_mul(ura_gf_t lhs, ura_gf_t rhs);
    ura_gf_t product;
    ura_gf_t shifted;
    product = '0;
    shifted = lhs;
    for (int i = 0; i < URA_GF_BITS; i++) begin
      if (rhs[i]) begin
        product ^= shifted;
      end
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? URA_GF_POLY : '0);
    end
    return product;
  endfunction

  // alpha^exponent for exponent below 255
  function automatic ura_gf_t ura_gf_alpha_pow(int unsigned exponent);
    ura_gf_t power;
    power = 8'd1;
    for (int unsigned i = 0; i < exponent; i++) begin
      power = ura_gf_mul(power, 8'd2);
    end
    return power;
  endfunction

endpackage
