// Receive FEC correction and CRC check
//
// In r2 we form both syndromes of each way and their logs, and register them
// with the flit. In r3 the error location k = log S1 - log S0 mod 255 picks
// the symbol to correct, and the CRC is checked on the corrected flit. A way
// with exactly one zero syndrome, or with k past its last symbol, is flagged
// uncorrectable. With FEC off only the CRC is checked.
module ura_itg_rx
  import ura_pkg::*;
  import ura_gf_pkg::*;
  import ura_itg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic lan_itg_valid_r2,
    input ura_flit_t lan_itg_flit_r2,
    output logic itg_rty_valid_r4,
    output ura_flit_t itg_rty_flit_r4,
    output logic itg_rty_ok_r4,

    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    output ura_itg_evt_t itg_csr_evt
);

  localparam ura_syndrome_matrix_t SUM_MATRIX = ura_syndrome_matrix(1'b0);
  localparam ura_syndrome_matrix_t WEIGHTED_MATRIX = ura_syndrome_matrix(1'b1);
  localparam ura_crc_matrix_t CRC_FEC_MATRIX = ura_crc_matrix(URA_CRC_FEC_BYTE);
  localparam logic [URA_CRC_BITS-1:0] CRC_FEC_OFFSET = ura_crc_offset(URA_CRC_FEC_BYTE);
  localparam ura_crc_matrix_t CRC_RAW_MATRIX = ura_crc_matrix(URA_CRC_RAW_BYTE);
  localparam logic [URA_CRC_BITS-1:0] CRC_RAW_OFFSET = ura_crc_offset(URA_CRC_RAW_BYTE);
  localparam int unsigned LANE_BYTES = URA_LANE_BITS / 8;

  typedef struct packed {
    ura_gf_t sum;
    logic    sum_nonzero;
    logic    weighted_nonzero;
    ura_gf_t sum_log;
    ura_gf_t weighted_log;
  } itg_way_syndrome_t;

  // r2 syndromes and logs
  ura_gf_t [URA_FEC_WAYS-1:0] sum_r2;
  ura_gf_t [URA_FEC_WAYS-1:0] weighted_r2;
  ura_gf_t [URA_FEC_WAYS-1:0] sum_log_r2;
  ura_gf_t [URA_FEC_WAYS-1:0] weighted_log_r2;
  itg_way_syndrome_t [URA_FEC_WAYS-1:0] syndrome_r2;

  // r3 state
  logic itg_valid_r3;
  ura_flit_t itg_flit_r3;
  itg_way_syndrome_t [URA_FEC_WAYS-1:0] syndrome_r3;

  // r3 decode
  ura_gf_t [URA_FEC_WAYS-1:0] location_r3;
  logic [URA_FEC_WAYS-1:0] corrected_r3;
  logic [URA_FEC_WAYS-1:0] uncorrectable_r3;
  logic [URA_FLIT_BYTES-1:0] byte_fix_r3;
  ura_flit_t fixed_flit_r3;
  logic [URA_CRC_BITS-1:0] crc_fec_r3;
  logic [URA_CRC_BITS-1:0] crc_raw_r3;
  logic crc_good_r3;
  logic fec_on;
  logic ok_r3;
  ura_itg_evt_t evt_r3;

  assign fec_on = (lan_all_fec_mode == URA_FEC_SSC3);

  // Syndromes
  for (genvar way = 0; way < URA_FEC_WAYS; way++) begin : g_syndrome
    for (genvar out = 0; out < URA_GF_BITS; out++) begin : g_bit
      assign sum_r2[way][out] = ^(lan_itg_flit_r2 & SUM_MATRIX[way][out]);
      assign weighted_r2[way][out] = ^(lan_itg_flit_r2 & WEIGHTED_MATRIX[way][out]);
    end

    ura_itg_gflog u_sum_log (
        .element(sum_r2[way]),
        .element_log(sum_log_r2[way])
    );

    ura_itg_gflog u_weighted_log (
        .element(weighted_r2[way]),
        .element_log(weighted_log_r2[way])
    );

    assign syndrome_r2[way] = '{
            sum: sum_r2[way],
            sum_nonzero: |sum_r2[way],
            weighted_nonzero: |weighted_r2[way],
            sum_log: sum_log_r2[way],
            weighted_log: weighted_log_r2[way]
        };
  end

  // r2 to r3 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itg_valid_r3 <= 1'b0;
    end else begin
      itg_valid_r3 <= lan_itg_valid_r2 && !lan_all_down;
    end
  end

  always_ff @(posedge clk) begin
    if (lan_itg_valid_r2) begin
      itg_flit_r3 <= lan_itg_flit_r2;
      syndrome_r3 <= syndrome_r2;
    end
  end

  // Error location
  for (genvar way = 0; way < URA_FEC_WAYS; way++) begin : g_locate
    localparam int unsigned SYMBOLS = ura_way_symbols(way);
    logic [SYMBOLS-1:0] hit;
    logic both_nonzero;

    assign location_r3[way] = eac_difference(
        syndrome_r3[way].weighted_log, syndrome_r3[way].sum_log
    );
    assign both_nonzero = syndrome_r3[way].sum_nonzero && syndrome_r3[way].weighted_nonzero;

    for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : g_symbol
      assign hit[symbol] = fec_on && both_nonzero && (location_r3[way] == ura_gf_t'(symbol));
      assign byte_fix_r3[symbol*URA_FEC_WAYS+way] = hit[symbol];
    end

    assign corrected_r3[way] = |hit;
    assign uncorrectable_r3[way] = fec_on
        && ((syndrome_r3[way].sum_nonzero != syndrome_r3[way].weighted_nonzero) || (both_nonzero && !(|hit)));
  end

  // Correction
  always_comb begin
    fixed_flit_r3 = itg_flit_r3;
    for (int way = 0; way < int'(URA_FEC_WAYS); way++) begin
      for (int symbol = 0; symbol < int'(ura_way_symbols(way)); symbol++) begin
        if (byte_fix_r3[symbol*URA_FEC_WAYS+way]) begin
          fixed_flit_r3[(symbol*URA_FEC_WAYS+way)*8+:8] ^= syndrome_r3[way].sum;
        end
      end
    end
  end

  // CRC on the corrected flit
  for (genvar out = 0; out < URA_CRC_BITS; out++) begin : g_crc
    assign crc_fec_r3[out] = CRC_FEC_OFFSET[out]
                           ^ (^(fixed_flit_r3[URA_STORED_BITS-1:0] & CRC_FEC_MATRIX[out]));
    assign crc_raw_r3[out] = CRC_RAW_OFFSET[out]
                           ^ (^(fixed_flit_r3[URA_STORED_BITS-1:0] & CRC_RAW_MATRIX[out]));
  end

  assign crc_good_r3 = fec_on
      ? (crc_fec_r3 == fixed_flit_r3[URA_CRC_FEC_BYTE*8+:URA_CRC_BITS])
      : (crc_raw_r3 == fixed_flit_r3[URA_CRC_RAW_BYTE*8+:URA_CRC_BITS]);
  assign ok_r3 = crc_good_r3 && !(|uncorrectable_r3);

  // Events
  always_comb begin
    evt_r3 = '0;
    evt_r3.corrected = corrected_r3;
    evt_r3.uncorrectable = |uncorrectable_r3;
    evt_r3.crc_err = !crc_good_r3 && !(|uncorrectable_r3);
    for (int word = 0; word < int'(URA_FLIT_WORDS); word++) begin
      evt_r3.word_corrected[word] = |byte_fix_r3[word*LANE_BYTES+:LANE_BYTES];
    end
  end

  // r3 to r4 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itg_rty_valid_r4 <= 1'b0;
      itg_rty_ok_r4 <= 1'b0;
      itg_csr_evt <= '0;
    end else begin
      itg_rty_valid_r4 <= itg_valid_r3 && !lan_all_down;
      if (itg_valid_r3 && !lan_all_down) begin
        itg_rty_ok_r4 <= ok_r3;
        itg_csr_evt   <= evt_r3;
      end else begin
        itg_rty_ok_r4 <= 1'b0;
        itg_csr_evt   <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (itg_valid_r3) begin
      itg_rty_flit_r4 <= fixed_flit_r3;
    end
  end

  // log S1 - log S0 mod 255. A log never reads all ones, so the adder rule holds.
  function automatic ura_gf_t eac_difference(ura_gf_t minuend, ura_gf_t subtrahend);
    return ura_gf_eac_add(minuend, ~subtrahend);
  endfunction

endmodule
