// Table-driven receive parser
module ura_prs
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Payload from the retry unit
    input logic rty_prs_valid_r4,
    input ura_payload_t rty_prs_payload_r4,
    input logic rty_prs_credit_r4,
    output logic prs_rty_room_r4,
    // Records to the receive queues
    output logic prs_vc_valid_r6,
    output ura_chan_e prs_vc_chan_r6,
    output ura_rec_image_t prs_vc_rec_r6,
    // Control
    input ura_prs_table_t csr_prs_table,
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    output ura_prs_evt_t prs_csr_evt
);


endmodule
