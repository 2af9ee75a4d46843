// Uranophane-D2D die-to-die link adapter
module ura_top
  import ura_pkg::*;
#(
    parameter ura_fmt_rom_pkg::fmt_set_e FORMAT = ura_fmt_rom_pkg::FMT_SET_DEFAULT,
    parameter ura_fmt_rom_pkg::fmt_image_t FMT_IMAGE = ura_fmt_rom_pkg::fmt_image(FORMAT)
) (
    input logic clk,
    input logic rst_n,
    // AXI4 subordinate
    input logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_awid,
    input logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] s_axi_awaddr,
    input logic [7:0] s_axi_awlen,
    input logic [2:0] s_axi_awsize,
    input logic [1:0] s_axi_awburst,
    input logic s_axi_awlock,
    input logic [3:0] s_axi_awcache,
    input logic [2:0] s_axi_awprot,
    input logic [3:0] s_axi_awqos,
    input logic [3:0] s_axi_awregion,
    input logic s_axi_awvalid,
    output logic s_axi_awready,
    input logic [ura_pkg::URA_AXI_DATA_BITS-1:0] s_axi_wdata,
    input logic [ura_pkg::URA_AXI_STRB_BITS-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    output logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_arid,
    input logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] s_axi_araddr,
    input logic [7:0] s_axi_arlen,
    input logic [2:0] s_axi_arsize,
    input logic [1:0] s_axi_arburst,
    input logic s_axi_arlock,
    input logic [3:0] s_axi_arcache,
    input logic [2:0] s_axi_arprot,
    input logic [3:0] s_axi_arqos,
    input logic [3:0] s_axi_arregion,
    input logic s_axi_arvalid,
    output logic s_axi_arready,
    output logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_rid,
    output logic [ura_pkg::URA_AXI_DATA_BITS-1:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input logic s_axi_rready,
    // AXI4 manager
    output logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_awid,
    output logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic [3:0] m_axi_awregion,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [ura_pkg::URA_AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [ura_pkg::URA_AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_arid,
    output logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic [3:0] m_axi_arregion,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_rid,
    input logic [ura_pkg::URA_AXI_DATA_BITS-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    // AXI4-Stream in
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [ura_pkg::URA_STRM_DATA_BITS-1:0] s_axis_tdata,
    input logic [ura_pkg::URA_STRM_KEEP_BITS-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic [ura_pkg::URA_STRM_USER_BITS-1:0] s_axis_tuser,
    // AXI4-Stream out
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [ura_pkg::URA_STRM_DATA_BITS-1:0] m_axis_tdata,
    output logic [ura_pkg::URA_STRM_KEEP_BITS-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [ura_pkg::URA_STRM_USER_BITS-1:0] m_axis_tuser,
    // Messages
    input logic msg_in_valid,
    output logic msg_in_ready,
    input logic [ura_pkg::URA_MSG_BITS-1:0] msg_in_data,
    output logic msg_out_valid,
    input logic msg_out_ready,
    output logic [ura_pkg::URA_MSG_BITS-1:0] msg_out_data,
    // APB4 register port
    input logic [ura_pkg::URA_APB_ADDR_BITS-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ura_pkg::URA_APB_DATA_BITS-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic apb_pready,
    output logic [ura_pkg::URA_APB_DATA_BITS-1:0] apb_prdata,
    output logic apb_pslverr,
    // PHY transmit
    output logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_tx_data,
    input logic phy_tx_ready,
    // PHY receive
    input logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_rx_data,
    input logic [URA_NUM_PHY_LANES-1:0] phy_rx_valid,
    // Interrupt
    output logic irq
);

  // Port records
  logic prt_vc_ar_valid_t1;
  ura_addr_rec_t prt_vc_ar_rec_t1;
  logic vc_prt_ar_ready_t1;
  logic vc_prt_ar_valid_r6;
  ura_addr_rec_t vc_prt_ar_rec_r6;
  logic prt_vc_ar_ready_r6;
  logic prt_vc_aw_valid_t1;
  ura_addr_rec_t prt_vc_aw_rec_t1;
  logic vc_prt_aw_ready_t1;
  logic vc_prt_aw_valid_r6;
  ura_addr_rec_t vc_prt_aw_rec_r6;
  logic prt_vc_aw_ready_r6;
  logic prt_vc_w_valid_t1;
  ura_w_rec_t prt_vc_w_rec_t1;
  logic vc_prt_w_ready_t1;
  logic vc_prt_w_valid_r6;
  ura_w_rec_t vc_prt_w_rec_r6;
  logic prt_vc_w_ready_r6;
  logic prt_vc_r_valid_t1;
  ura_r_rec_t prt_vc_r_rec_t1;
  logic vc_prt_r_ready_t1;
  logic vc_prt_r_valid_r6;
  ura_r_rec_t vc_prt_r_rec_r6;
  logic prt_vc_r_ready_r6;
  logic prt_vc_b_valid_t1;
  ura_b_rec_t prt_vc_b_rec_t1;
  logic vc_prt_b_ready_t1;
  logic vc_prt_b_valid_r6;
  ura_b_rec_t vc_prt_b_rec_r6;
  logic prt_vc_b_ready_r6;
  logic prt_vc_strm_valid_t1;
  ura_strm_rec_t prt_vc_strm_rec_t1;
  logic vc_prt_strm_ready_t1;
  logic vc_prt_strm_valid_r6;
  ura_strm_rec_t vc_prt_strm_rec_r6;
  logic prt_vc_strm_ready_r6;
  logic prt_vc_msg_valid_t1;
  ura_msg_rec_t prt_vc_msg_rec_t1;
  logic vc_prt_msg_ready_t1;
  logic vc_prt_msg_valid_r6;
  ura_msg_rec_t vc_prt_msg_rec_r6;
  logic prt_vc_msg_ready_r6;

  // Register file
  ura_csr_cfg_t csr_all_cfg;
  ura_prs_table_t csr_prs_table;
  logic prt_lan_fatal;

  // Link control
  ura_lan_status_t lan_csr_status;
  ura_lan_evt_t lan_csr_evt;
  logic lan_all_down;
  logic lan_all_active;
  ura_fec_e lan_all_fec_mode;

  // Events
  ura_itg_evt_t itg_csr_evt;
  ura_rty_evt_t rty_csr_evt;
  ura_prs_evt_t prs_csr_evt;
  ura_vc_evt_t vc_csr_evt;
  ura_fmt_evt_t fmt_csr_evt;

  // Transmit path
  logic vc_fmt_valid_t1;
  ura_chan_e vc_fmt_chan_t1;
  ura_rec_image_t vc_fmt_rec_t1;
  logic fmt_vc_ready_t1;
  logic fmt_rty_valid_t3;
  ura_payload_t fmt_rty_payload_t3;
  logic fmt_rty_credit_t3;
  logic rty_fmt_take_t3;
  logic rty_fmt_credit_due;
  logic rty_lan_valid_t3;
  logic rty_lan_idle_t3;
  ura_flit_t rty_itg_flit_t3;
  ura_flit_t itg_lan_flit_t3;
  logic lan_rty_ready_t3;

  // Receive path
  logic lan_itg_valid_r2;
  ura_flit_t lan_itg_flit_r2;
  logic itg_rty_valid_r4;
  ura_flit_t itg_rty_flit_r4;
  logic itg_rty_ok_r4;
  logic rty_prs_valid_r4;
  ura_payload_t rty_prs_payload_r4;
  logic rty_prs_credit_r4;
  logic prs_rty_room_r4;
  logic prs_vc_valid_r6;
  ura_chan_e prs_vc_chan_r6;
  ura_rec_image_t prs_vc_rec_r6;

  // Credit and link exchange
  logic rty_vc_credit_valid_r4;
  ura_credit_blk_t rty_vc_credit_blk_r4;
  ura_credit_blk_t vc_rty_freed;
  logic [URA_SEQ_BITS-1:0] rty_lan_rx_expected;
  logic [URA_SEQ_BITS-1:0] lan_rty_peer_expected;
  logic lan_rty_peer_valid;
  logic rty_lan_peer_ok;
  ura_depths_t vc_lan_own_depth;
  ura_depths_t lan_vc_peer_depth;
  logic lan_vc_peer_valid;

  ura_ports u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .msg_in_valid(msg_in_valid),
      .msg_in_ready(msg_in_ready),
      .msg_in_data(msg_in_data),
      .msg_out_valid(msg_out_valid),
      .msg_out_ready(msg_out_ready),
      .msg_out_data(msg_out_data),
      .apb_paddr(apb_paddr),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .prt_vc_ar_valid_t1(prt_vc_ar_valid_t1),
      .prt_vc_ar_rec_t1(prt_vc_ar_rec_t1),
      .vc_prt_ar_ready_t1(vc_prt_ar_ready_t1),
      .vc_prt_ar_valid_r6(vc_prt_ar_valid_r6),
      .vc_prt_ar_rec_r6(vc_prt_ar_rec_r6),
      .prt_vc_ar_ready_r6(prt_vc_ar_ready_r6),
      .prt_vc_aw_valid_t1(prt_vc_aw_valid_t1),
      .prt_vc_aw_rec_t1(prt_vc_aw_rec_t1),
      .vc_prt_aw_ready_t1(vc_prt_aw_ready_t1),
      .vc_prt_aw_valid_r6(vc_prt_aw_valid_r6),
      .vc_prt_aw_rec_r6(vc_prt_aw_rec_r6),
      .prt_vc_aw_ready_r6(prt_vc_aw_ready_r6),
      .prt_vc_w_valid_t1(prt_vc_w_valid_t1),
      .prt_vc_w_rec_t1(prt_vc_w_rec_t1),
      .vc_prt_w_ready_t1(vc_prt_w_ready_t1),
      .vc_prt_w_valid_r6(vc_prt_w_valid_r6),
      .vc_prt_w_rec_r6(vc_prt_w_rec_r6),
      .prt_vc_w_ready_r6(prt_vc_w_ready_r6),
      .prt_vc_r_valid_t1(prt_vc_r_valid_t1),
      .prt_vc_r_rec_t1(prt_vc_r_rec_t1),
      .vc_prt_r_ready_t1(vc_prt_r_ready_t1),
      .vc_prt_r_valid_r6(vc_prt_r_valid_r6),
      .vc_prt_r_rec_r6(vc_prt_r_rec_r6),
      .prt_vc_r_ready_r6(prt_vc_r_ready_r6),
      .prt_vc_b_valid_t1(prt_vc_b_valid_t1),
      .prt_vc_b_rec_t1(prt_vc_b_rec_t1),
      .vc_prt_b_ready_t1(vc_prt_b_ready_t1),
      .vc_prt_b_valid_r6(vc_prt_b_valid_r6),
      .vc_prt_b_rec_r6(vc_prt_b_rec_r6),
      .prt_vc_b_ready_r6(prt_vc_b_ready_r6),
      .prt_vc_strm_valid_t1(prt_vc_strm_valid_t1),
      .prt_vc_strm_rec_t1(prt_vc_strm_rec_t1),
      .vc_prt_strm_ready_t1(vc_prt_strm_ready_t1),
      .vc_prt_strm_valid_r6(vc_prt_strm_valid_r6),
      .vc_prt_strm_rec_r6(vc_prt_strm_rec_r6),
      .prt_vc_strm_ready_r6(prt_vc_strm_ready_r6),
      .prt_vc_msg_valid_t1(prt_vc_msg_valid_t1),
      .prt_vc_msg_rec_t1(prt_vc_msg_rec_t1),
      .vc_prt_msg_ready_t1(vc_prt_msg_ready_t1),
      .vc_prt_msg_valid_r6(vc_prt_msg_valid_r6),
      .vc_prt_msg_rec_r6(vc_prt_msg_rec_r6),
      .prt_vc_msg_ready_r6(prt_vc_msg_ready_r6),
      .csr_all_cfg(csr_all_cfg),
      .csr_prs_table(csr_prs_table),
      .prt_lan_fatal(prt_lan_fatal),
      .lan_csr_status(lan_csr_status),
      .lan_all_down(lan_all_down),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_csr_evt(lan_csr_evt),
      .itg_csr_evt(itg_csr_evt),
      .rty_csr_evt(rty_csr_evt),
      .prs_csr_evt(prs_csr_evt),
      .vc_csr_evt(vc_csr_evt),
      .fmt_csr_evt(fmt_csr_evt)
  );

  ura_vc u_vc (
      .clk(clk),
      .rst_n(rst_n),
      .prt_vc_ar_valid_t1(prt_vc_ar_valid_t1),
      .prt_vc_ar_rec_t1(prt_vc_ar_rec_t1),
      .vc_prt_ar_ready_t1(vc_prt_ar_ready_t1),
      .vc_prt_ar_valid_r6(vc_prt_ar_valid_r6),
      .vc_prt_ar_rec_r6(vc_prt_ar_rec_r6),
      .prt_vc_ar_ready_r6(prt_vc_ar_ready_r6),
      .prt_vc_aw_valid_t1(prt_vc_aw_valid_t1),
      .prt_vc_aw_rec_t1(prt_vc_aw_rec_t1),
      .vc_prt_aw_ready_t1(vc_prt_aw_ready_t1),
      .vc_prt_aw_valid_r6(vc_prt_aw_valid_r6),
      .vc_prt_aw_rec_r6(vc_prt_aw_rec_r6),
      .prt_vc_aw_ready_r6(prt_vc_aw_ready_r6),
      .prt_vc_w_valid_t1(prt_vc_w_valid_t1),
      .prt_vc_w_rec_t1(prt_vc_w_rec_t1),
      .vc_prt_w_ready_t1(vc_prt_w_ready_t1),
      .vc_prt_w_valid_r6(vc_prt_w_valid_r6),
      .vc_prt_w_rec_r6(vc_prt_w_rec_r6),
      .prt_vc_w_ready_r6(prt_vc_w_ready_r6),
      .prt_vc_r_valid_t1(prt_vc_r_valid_t1),
      .prt_vc_r_rec_t1(prt_vc_r_rec_t1),
      .vc_prt_r_ready_t1(vc_prt_r_ready_t1),
      .vc_prt_r_valid_r6(vc_prt_r_valid_r6),
      .vc_prt_r_rec_r6(vc_prt_r_rec_r6),
      .prt_vc_r_ready_r6(prt_vc_r_ready_r6),
      .prt_vc_b_valid_t1(prt_vc_b_valid_t1),
      .prt_vc_b_rec_t1(prt_vc_b_rec_t1),
      .vc_prt_b_ready_t1(vc_prt_b_ready_t1),
      .vc_prt_b_valid_r6(vc_prt_b_valid_r6),
      .vc_prt_b_rec_r6(vc_prt_b_rec_r6),
      .prt_vc_b_ready_r6(prt_vc_b_ready_r6),
      .prt_vc_strm_valid_t1(prt_vc_strm_valid_t1),
      .prt_vc_strm_rec_t1(prt_vc_strm_rec_t1),
      .vc_prt_strm_ready_t1(vc_prt_strm_ready_t1),
      .vc_prt_strm_valid_r6(vc_prt_strm_valid_r6),
      .vc_prt_strm_rec_r6(vc_prt_strm_rec_r6),
      .prt_vc_strm_ready_r6(prt_vc_strm_ready_r6),
      .prt_vc_msg_valid_t1(prt_vc_msg_valid_t1),
      .prt_vc_msg_rec_t1(prt_vc_msg_rec_t1),
      .vc_prt_msg_ready_t1(vc_prt_msg_ready_t1),
      .vc_prt_msg_valid_r6(vc_prt_msg_valid_r6),
      .vc_prt_msg_rec_r6(vc_prt_msg_rec_r6),
      .prt_vc_msg_ready_r6(prt_vc_msg_ready_r6),
      .vc_fmt_valid_t1(vc_fmt_valid_t1),
      .vc_fmt_chan_t1(vc_fmt_chan_t1),
      .vc_fmt_rec_t1(vc_fmt_rec_t1),
      .fmt_vc_ready_t1(fmt_vc_ready_t1),
      .prs_vc_valid_r6(prs_vc_valid_r6),
      .prs_vc_chan_r6(prs_vc_chan_r6),
      .prs_vc_rec_r6(prs_vc_rec_r6),
      .rty_vc_credit_valid_r4(rty_vc_credit_valid_r4),
      .rty_vc_credit_blk_r4(rty_vc_credit_blk_r4),
      .vc_rty_freed(vc_rty_freed),
      .vc_lan_own_depth(vc_lan_own_depth),
      .lan_vc_peer_depth(lan_vc_peer_depth),
      .lan_vc_peer_valid(lan_vc_peer_valid),
      .csr_all_cfg(csr_all_cfg),
      .lan_all_down(lan_all_down),
      .vc_csr_evt(vc_csr_evt)
  );

  ura_fmt #(
      .FORMAT(FORMAT),
      .IMAGE (FMT_IMAGE)
  ) u_fmt (
      .clk(clk),
      .rst_n(rst_n),
      .vc_fmt_valid_t1(vc_fmt_valid_t1),
      .vc_fmt_chan_t1(vc_fmt_chan_t1),
      .vc_fmt_rec_t1(vc_fmt_rec_t1),
      .fmt_vc_ready_t1(fmt_vc_ready_t1),
      .fmt_rty_valid_t3(fmt_rty_valid_t3),
      .fmt_rty_payload_t3(fmt_rty_payload_t3),
      .fmt_rty_credit_t3(fmt_rty_credit_t3),
      .rty_fmt_take_t3(rty_fmt_take_t3),
      .rty_fmt_credit_due(rty_fmt_credit_due),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .fmt_csr_evt(fmt_csr_evt)
  );

  ura_rty u_rty (
      .clk(clk),
      .rst_n(rst_n),
      .fmt_rty_valid_t3(fmt_rty_valid_t3),
      .fmt_rty_payload_t3(fmt_rty_payload_t3),
      .fmt_rty_credit_t3(fmt_rty_credit_t3),
      .rty_fmt_take_t3(rty_fmt_take_t3),
      .rty_fmt_credit_due(rty_fmt_credit_due),
      .rty_lan_valid_t3(rty_lan_valid_t3),
      .rty_lan_idle_t3(rty_lan_idle_t3),
      .rty_itg_flit_t3(rty_itg_flit_t3),
      .lan_rty_ready_t3(lan_rty_ready_t3),
      .itg_rty_valid_r4(itg_rty_valid_r4),
      .itg_rty_flit_r4(itg_rty_flit_r4),
      .itg_rty_ok_r4(itg_rty_ok_r4),
      .rty_prs_valid_r4(rty_prs_valid_r4),
      .rty_prs_payload_r4(rty_prs_payload_r4),
      .rty_prs_credit_r4(rty_prs_credit_r4),
      .prs_rty_room_r4(prs_rty_room_r4),
      .rty_vc_credit_valid_r4(rty_vc_credit_valid_r4),
      .rty_vc_credit_blk_r4(rty_vc_credit_blk_r4),
      .vc_rty_freed(vc_rty_freed),
      .rty_lan_rx_expected(rty_lan_rx_expected),
      .lan_rty_peer_expected(lan_rty_peer_expected),
      .lan_rty_peer_valid(lan_rty_peer_valid),
      .rty_lan_peer_ok(rty_lan_peer_ok),
      .csr_all_cfg(csr_all_cfg),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_active(lan_all_active),
      .lan_all_down(lan_all_down),
      .rty_csr_evt(rty_csr_evt)
  );

  ura_itg u_itg (
      .clk(clk),
      .rst_n(rst_n),
      .rty_itg_flit_t3(rty_itg_flit_t3),
      .itg_lan_flit_t3(itg_lan_flit_t3),
      .lan_itg_valid_r2(lan_itg_valid_r2),
      .lan_itg_flit_r2(lan_itg_flit_r2),
      .itg_rty_valid_r4(itg_rty_valid_r4),
      .itg_rty_flit_r4(itg_rty_flit_r4),
      .itg_rty_ok_r4(itg_rty_ok_r4),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .itg_csr_evt(itg_csr_evt)
  );

  ura_prs u_prs (
      .clk(clk),
      .rst_n(rst_n),
      .rty_prs_valid_r4(rty_prs_valid_r4),
      .rty_prs_payload_r4(rty_prs_payload_r4),
      .rty_prs_credit_r4(rty_prs_credit_r4),
      .prs_rty_room_r4(prs_rty_room_r4),
      .prs_vc_valid_r6(prs_vc_valid_r6),
      .prs_vc_chan_r6(prs_vc_chan_r6),
      .prs_vc_rec_r6(prs_vc_rec_r6),
      .csr_prs_table(csr_prs_table),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_all_down(lan_all_down),
      .prs_csr_evt(prs_csr_evt)
  );

  ura_lan u_lan (
      .clk(clk),
      .rst_n(rst_n),
      .phy_tx_data(phy_tx_data),
      .phy_tx_ready(phy_tx_ready),
      .phy_rx_data(phy_rx_data),
      .phy_rx_valid(phy_rx_valid),
      .rty_lan_valid_t3(rty_lan_valid_t3),
      .rty_lan_idle_t3(rty_lan_idle_t3),
      .itg_lan_flit_t3(itg_lan_flit_t3),
      .lan_rty_ready_t3(lan_rty_ready_t3),
      .lan_itg_valid_r2(lan_itg_valid_r2),
      .lan_itg_flit_r2(lan_itg_flit_r2),
      .rty_lan_rx_expected(rty_lan_rx_expected),
      .lan_rty_peer_expected(lan_rty_peer_expected),
      .lan_rty_peer_valid(lan_rty_peer_valid),
      .rty_lan_peer_ok(rty_lan_peer_ok),
      .vc_lan_own_depth(vc_lan_own_depth),
      .lan_vc_peer_depth(lan_vc_peer_depth),
      .lan_vc_peer_valid(lan_vc_peer_valid),
      .csr_all_cfg(csr_all_cfg),
      .prt_lan_fatal(prt_lan_fatal),
      .lan_all_down(lan_all_down),
      .lan_all_active(lan_all_active),
      .lan_all_fec_mode(lan_all_fec_mode),
      .lan_csr_status(lan_csr_status),
      .lan_csr_evt(lan_csr_evt)
  );

endmodule
