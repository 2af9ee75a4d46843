// Retry: sequence numbers, acknowledgement and go-back-N replay
module ura_rty
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Transmit flits from the formatter
    input logic fmt_rty_valid_t3,
    input ura_payload_t fmt_rty_payload_t3,
    input logic fmt_rty_credit_t3,
    output logic rty_fmt_take_t3,
    output logic rty_fmt_credit_due,
    // Transmit flits to integrity and lanes
    output logic rty_lan_valid_t3,
    output ura_flit_t rty_itg_flit_t3,
    input logic lan_rty_ready_t3,
    // Receive flits from integrity
    input logic itg_rty_valid_r4,
    input ura_flit_t itg_rty_flit_r4,
    input logic itg_rty_ok_r4,
    // Payload to the parser
    output logic rty_prs_valid_r4,
    output ura_payload_t rty_prs_payload_r4,
    output logic rty_prs_credit_r4,
    input logic prs_rty_room_r4,
    // Credit blocks
    output logic rty_vc_credit_valid_r4,
    output ura_credit_blk_t rty_vc_credit_blk_r4,
    input ura_credit_blk_t vc_rty_freed,
    // Link state exchange
    output logic [URA_SEQ_BITS-1:0] rty_lan_rx_expected,
    input logic [URA_SEQ_BITS-1:0] lan_rty_peer_expected,
    input logic lan_rty_peer_valid,
    output logic rty_lan_peer_ok,
    // Control
    input ura_csr_cfg_t csr_all_cfg,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_active,
    input logic lan_all_down,
    output ura_rty_evt_t rty_csr_evt
);


endmodule
