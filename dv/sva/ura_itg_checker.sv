// Integrity receive pipeline and log unit checks
module ura_itg_checker
  import ura_pkg::*;
  import ura_gf_pkg::*;
  import ura_itg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lan_all_down,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_itg_valid_r2,
    input logic itg_valid_r3,
    input logic itg_rty_valid_r4,
    input logic itg_rty_ok_r4,
    input ura_itg_evt_t itg_csr_evt,
    input ura_gf_t [URA_FEC_WAYS-1:0] sum_r2,
    input ura_gf_t [URA_FEC_WAYS-1:0] weighted_r2,
    input ura_gf_t [URA_FEC_WAYS-1:0] sum_log_r2,
    input ura_gf_t [URA_FEC_WAYS-1:0] weighted_log_r2
);

  // Direct log by walking the powers of alpha
  function automatic ura_gf_t direct_log(ura_gf_t element);
    ura_gf_t power;
    power = 8'd1;
    for (int exponent = 0; exponent < 255; exponent++) begin
      if (power == element) begin
        return ura_gf_t'(exponent);
      end
      power = {power[6:0], 1'b0} ^ (power[7] ? 8'hA9 : 8'h00);
    end
    return 8'hFF;
  endfunction

  // Composite log against direct log
  for (genvar way = 0; way < URA_FEC_WAYS; way++) begin : g_log
    a_sum_log :
    assert property (@(posedge clk) disable iff (!rst_n)
      (lan_itg_valid_r2 && sum_r2[way] != '0) |-> (sum_log_r2[way] == direct_log(
        sum_r2[way]
    )));

    a_weighted_log :
    assert property (@(posedge clk) disable iff (!rst_n)
      (lan_itg_valid_r2 && weighted_r2[way] != '0)
        |-> (weighted_log_r2[way] == direct_log(
        weighted_r2[way]
    )));
  end

  // Valid pipeline, two stages, cleared by link down
  a_valid_r3 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lan_itg_valid_r2 && !lan_all_down) |=> itg_valid_r3);

  a_no_valid_r3 :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(lan_itg_valid_r2 && !lan_all_down) |=> !itg_valid_r3);

  a_valid_r4 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (itg_valid_r3 && !lan_all_down) |=> itg_rty_valid_r4);

  a_no_valid_r4 :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(itg_valid_r3 && !lan_all_down) |=> !itg_rty_valid_r4);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {itg_rty_valid_r4, itg_rty_ok_r4, itg_csr_evt}
  ));

  // Result and event consistency
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !itg_rty_valid_r4 |-> (!itg_rty_ok_r4 && itg_csr_evt == '0));

  a_ok_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    (itg_rty_valid_r4 && itg_rty_ok_r4) |-> !(itg_csr_evt.uncorrectable || itg_csr_evt.crc_err));

  a_bad_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    (itg_rty_valid_r4 && !itg_rty_ok_r4) |-> (itg_csr_evt.uncorrectable != itg_csr_evt.crc_err));

  a_fec_off_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (itg_rty_valid_r4 && $past(
      lan_all_fec_mode
  ) == URA_FEC_NONE) |-> (itg_csr_evt.corrected == '0 && !itg_csr_evt.uncorrectable));

  // Decoder corner cases, any way
  logic [URA_FEC_WAYS-1:0] sum_only;
  logic [URA_FEC_WAYS-1:0] beyond_way;
  logic [URA_FEC_WAYS-1:0] low_zero;
  logic [URA_FEC_WAYS-1:0] high_zero;

  always_comb begin
    for (int way = 0; way < URA_FEC_WAYS; way++) begin
      automatic int location = (int'(weighted_log_r2[way]) - int'(sum_log_r2[way]) + 255) % 255;
      automatic ura_gf_t sum_pair = ura_gf_to_composite(sum_r2[way]);
      automatic ura_gf_t weighted_pair = ura_gf_to_composite(weighted_r2[way]);
      sum_only[way] = sum_r2[way] != '0 && weighted_r2[way] == '0;
      beyond_way[way] = sum_r2[way] != '0 && weighted_r2[way] != '0 &&
          location >= int'(ura_way_symbols(way));
      low_zero[way] = (sum_r2[way] != '0 && sum_pair[3:0] == '0) ||
          (weighted_r2[way] != '0 && weighted_pair[3:0] == '0);
      high_zero[way] = (sum_r2[way] != '0 && sum_pair[7:4] == '0) ||
          (weighted_r2[way] != '0 && weighted_pair[7:4] == '0);
    end
  end

  c_s0_nonzero_s1_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      lan_itg_valid_r2 && lan_all_fec_mode == URA_FEC_SSC3 && |sum_only);

  c_k_beyond_way :
  cover property (@(posedge clk) disable iff (!rst_n)
      lan_itg_valid_r2 && lan_all_fec_mode == URA_FEC_SSC3 && |beyond_way);

  // Composite pair a + alpha*b of a syndrome with one half zero
  c_composite_a_zero :
  cover property (@(posedge clk) disable iff (!rst_n) lan_itg_valid_r2 && |low_zero);

  c_composite_b_zero :
  cover property (@(posedge clk) disable iff (!rst_n) lan_itg_valid_r2 && |high_zero);

endmodule

bind ura_itg_rx ura_itg_checker u_itg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lan_all_down(lan_all_down),
    .lan_all_fec_mode(lan_all_fec_mode),
    .lan_itg_valid_r2(lan_itg_valid_r2),
    .itg_valid_r3(itg_valid_r3),
    .itg_rty_valid_r4(itg_rty_valid_r4),
    .itg_rty_ok_r4(itg_rty_ok_r4),
    .itg_csr_evt(itg_csr_evt),
    .sum_r2(sum_r2),
    .weighted_r2(weighted_r2),
    .sum_log_r2(sum_log_r2),
    .weighted_log_r2(weighted_log_r2)
);
