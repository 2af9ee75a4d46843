// Microcoded flit formatter
module ura_fmt
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch from the scheduler
    input logic vc_fmt_valid_t1,
    input ura_chan_e vc_fmt_chan_t1,
    input ura_rec_image_t vc_fmt_rec_t1,
    output logic fmt_vc_ready_t1,
    // Front flit to the retry unit
    output logic fmt_rty_valid_t3,
    output ura_payload_t fmt_rty_payload_t3,
    output logic fmt_rty_credit_t3,
    input logic rty_fmt_take_t3,
    input logic rty_fmt_credit_due,
    // Control
    input ura_fec_e lan_all_fec_mode,
    input logic lan_all_down,
    output ura_fmt_evt_t fmt_csr_evt
);


endmodule
