// Discrete log in GF(2^8) by the reduced-table method of "A VLSI Architecture
// for Performing Finite Field Arithmetic with Reduced Table Lookup" (Hsu,
// Truong, Reed, Glover), sections II and III
//
// We write the element as a + alpha*b over GF(2^4) through M^-1. The norm
// a^2 + t*ab + n*b^2 gives the log mod 15 and the ratio a/b gives the log
// mod 17, each from a 16-entry table. The Chinese remainder theorem joins
// them with end-around-carry arithmetic mod 255. Zero has no log, so callers
// flag it themselves and ignore the output.
module ura_itg_gflog
  import ura_gf_pkg::*;
(
    input  ura_gf_t element,
    output ura_gf_t element_log
);

  ura_gf_t composite;
  ura_gf16_t low;
  ura_gf16_t high;
  ura_gf16_t low_square;
  ura_gf16_t cross_term;
  ura_gf16_t high_term;
  ura_gf16_t norm;
  ura_gf16_t ratio;
  ura_gf16_t residue15;
  ura_gf_res17_t residue17;
  ura_gf_t crt_low;
  ura_gf_t crt_high;
  ura_gf_t crt_minus;
  ura_gf_t save_sum;
  ura_gf_t save_carry;
  ura_gf_t carry_rotated;
  ura_gf_t folded;

  // Composite pair
  assign composite = ura_gf_to_composite(element);
  assign low = composite[3:0];
  assign high = composite[7:4];

  // Residue mod 15 from the norm
  assign low_square = ura_gf16_mul(low, low);
  assign cross_term = ura_gf16_mul(URA_GF16_TRACE, ura_gf16_mul(low, high));
  assign high_term = ura_gf16_mul(URA_GF16_NORM, ura_gf16_mul(high, high));
  assign norm = low_square ^ cross_term ^ high_term;
  assign residue15 = URA_GF_LOG15[norm];

  // Residue mod 17 from the ratio, with b = 0 read as 0
  assign ratio = ura_gf16_mul(low, URA_GF16_INV[high]);
  assign residue17 = (high == '0) ? '0 : URA_GF_LOG17[ratio];

  // m = 8 * (17*m15 + 16*m17 - m17) mod 255. Times 17 is the nibble
  // repeated, times 16 and times 8 are rotations, and minus is complement.
  assign crt_low = {residue15, residue15};
  assign crt_high = {residue17[3:0], 3'b000, residue17[4]};
  assign crt_minus = ~{3'b000, residue17};

  // Carry save with the carry rotated round
  assign save_sum = crt_low ^ crt_high ^ crt_minus;
  assign save_carry = (crt_low & crt_high) | (crt_low & crt_minus) | (crt_high & crt_minus);

  // End-around carry add
  assign carry_rotated = {save_carry[6:0], save_carry[7]};
  assign folded = ura_gf_eac_add(save_sum, carry_rotated);
  assign element_log = {folded[4:0], folded[7:5]};

endmodule
