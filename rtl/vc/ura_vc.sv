// VC scheduler and credit manager
module ura_vc
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // AR transmit record
    input logic prt_vc_ar_valid_t1,
    input ura_pkg::ura_addr_rec_t prt_vc_ar_rec_t1,
    output logic vc_prt_ar_ready_t1,
    // AW transmit record
    input logic prt_vc_aw_valid_t1,
    input ura_pkg::ura_addr_rec_t prt_vc_aw_rec_t1,
    output logic vc_prt_aw_ready_t1,
    // W transmit record
    input logic prt_vc_w_valid_t1,
    input ura_pkg::ura_w_rec_t prt_vc_w_rec_t1,
    output logic vc_prt_w_ready_t1,
    // R transmit record
    input logic prt_vc_r_valid_t1,
    input ura_pkg::ura_r_rec_t prt_vc_r_rec_t1,
    output logic vc_prt_r_ready_t1,
    // B transmit record
    input logic prt_vc_b_valid_t1,
    input ura_pkg::ura_b_rec_t prt_vc_b_rec_t1,
    output logic vc_prt_b_ready_t1,
    // STRM transmit record
    input logic prt_vc_strm_valid_t1,
    input ura_pkg::ura_strm_rec_t prt_vc_strm_rec_t1,
    output logic vc_prt_strm_ready_t1,
    // MSG transmit record
    input logic prt_vc_msg_valid_t1,
    input ura_pkg::ura_msg_rec_t prt_vc_msg_rec_t1,
    output logic vc_prt_msg_ready_t1,
    // AR receive record
    output logic vc_prt_ar_valid_r6,
    output ura_pkg::ura_addr_rec_t vc_prt_ar_rec_r6,
    input logic prt_vc_ar_ready_r6,
    // AW receive record
    output logic vc_prt_aw_valid_r6,
    output ura_pkg::ura_addr_rec_t vc_prt_aw_rec_r6,
    input logic prt_vc_aw_ready_r6,
    // W receive record
    output logic vc_prt_w_valid_r6,
    output ura_pkg::ura_w_rec_t vc_prt_w_rec_r6,
    input logic prt_vc_w_ready_r6,
    // R receive record
    output logic vc_prt_r_valid_r6,
    output ura_pkg::ura_r_rec_t vc_prt_r_rec_r6,
    input logic prt_vc_r_ready_r6,
    // B receive record
    output logic vc_prt_b_valid_r6,
    output ura_pkg::ura_b_rec_t vc_prt_b_rec_r6,
    input logic prt_vc_b_ready_r6,
    // STRM receive record
    output logic vc_prt_strm_valid_r6,
    output ura_pkg::ura_strm_rec_t vc_prt_strm_rec_r6,
    input logic prt_vc_strm_ready_r6,
    // MSG receive record
    output logic vc_prt_msg_valid_r6,
    output ura_pkg::ura_msg_rec_t vc_prt_msg_rec_r6,
    input logic prt_vc_msg_ready_r6,
    // Dispatch to the formatter
    output logic vc_fmt_valid_t1,
    output ura_chan_e vc_fmt_chan_t1,
    output ura_rec_image_t vc_fmt_rec_t1,
    input logic fmt_vc_ready_t1,
    // Records from the parser
    input logic prs_vc_valid_r6,
    input ura_chan_e prs_vc_chan_r6,
    input ura_rec_image_t prs_vc_rec_r6,
    // Credit blocks
    input logic rty_vc_credit_valid_r4,
    input ura_credit_blk_t rty_vc_credit_blk_r4,
    output ura_credit_blk_t vc_rty_freed,
    // Depth exchange
    output ura_depths_t vc_lan_own_depth,
    input ura_depths_t lan_vc_peer_depth,
    input logic lan_vc_peer_valid,
    // Control
    input ura_csr_cfg_t csr_all_cfg,
    input logic lan_all_down,
    output ura_vc_evt_t vc_csr_evt
);


endmodule
