// CRC-32 and FEC for both directions
module ura_itg
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Transmit
    input ura_flit_t rty_itg_flit_t3,
    output ura_flit_t itg_lan_flit_t3,
    // Receive
    input logic lan_itg_valid_r2,
    input ura_flit_t lan_itg_flit_r2,
    output logic itg_rty_valid_r4,
    output ura_flit_t itg_rty_flit_r4,
    output logic itg_rty_ok_r4,
    // Control
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    output ura_itg_evt_t itg_csr_evt
);

  ura_itg_enc u_enc (
      .flit_in (rty_itg_flit_t3),
      .fec_mode(lan_all_fec_mode),
      .flit_out(itg_lan_flit_t3)
  );

  ura_itg_rx u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .lan_itg_valid_r2(lan_itg_valid_r2),
      .lan_itg_flit_r2 (lan_itg_flit_r2),
      .itg_rty_valid_r4(itg_rty_valid_r4),
      .itg_rty_flit_r4 (itg_rty_flit_r4),
      .itg_rty_ok_r4   (itg_rty_ok_r4),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down    (lan_all_down),
      .itg_csr_evt     (itg_csr_evt)
  );

endmodule
