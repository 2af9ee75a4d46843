// Protocol front ends and register file
module ura_ports
  import ura_pkg::*;
(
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
    output logic irq,
    // AR transmit record
    output logic prt_vc_ar_valid_t1,
    output ura_pkg::ura_addr_rec_t prt_vc_ar_rec_t1,
    input logic vc_prt_ar_ready_t1,
    // AW transmit record
    output logic prt_vc_aw_valid_t1,
    output ura_pkg::ura_addr_rec_t prt_vc_aw_rec_t1,
    input logic vc_prt_aw_ready_t1,
    // W transmit record
    output logic prt_vc_w_valid_t1,
    output ura_pkg::ura_w_rec_t prt_vc_w_rec_t1,
    input logic vc_prt_w_ready_t1,
    // R transmit record
    output logic prt_vc_r_valid_t1,
    output ura_pkg::ura_r_rec_t prt_vc_r_rec_t1,
    input logic vc_prt_r_ready_t1,
    // B transmit record
    output logic prt_vc_b_valid_t1,
    output ura_pkg::ura_b_rec_t prt_vc_b_rec_t1,
    input logic vc_prt_b_ready_t1,
    // STRM transmit record
    output logic prt_vc_strm_valid_t1,
    output ura_pkg::ura_strm_rec_t prt_vc_strm_rec_t1,
    input logic vc_prt_strm_ready_t1,
    // MSG transmit record
    output logic prt_vc_msg_valid_t1,
    output ura_pkg::ura_msg_rec_t prt_vc_msg_rec_t1,
    input logic vc_prt_msg_ready_t1,
    // AR receive record
    input logic vc_prt_ar_valid_r6,
    input ura_pkg::ura_addr_rec_t vc_prt_ar_rec_r6,
    output logic prt_vc_ar_ready_r6,
    // AW receive record
    input logic vc_prt_aw_valid_r6,
    input ura_pkg::ura_addr_rec_t vc_prt_aw_rec_r6,
    output logic prt_vc_aw_ready_r6,
    // W receive record
    input logic vc_prt_w_valid_r6,
    input ura_pkg::ura_w_rec_t vc_prt_w_rec_r6,
    output logic prt_vc_w_ready_r6,
    // R receive record
    input logic vc_prt_r_valid_r6,
    input ura_pkg::ura_r_rec_t vc_prt_r_rec_r6,
    output logic prt_vc_r_ready_r6,
    // B receive record
    input logic vc_prt_b_valid_r6,
    input ura_pkg::ura_b_rec_t vc_prt_b_rec_r6,
    output logic prt_vc_b_ready_r6,
    // STRM receive record
    input logic vc_prt_strm_valid_r6,
    input ura_pkg::ura_strm_rec_t vc_prt_strm_rec_r6,
    output logic prt_vc_strm_ready_r6,
    // MSG receive record
    input logic vc_prt_msg_valid_r6,
    input ura_pkg::ura_msg_rec_t vc_prt_msg_rec_r6,
    output logic prt_vc_msg_ready_r6,
    // Register file
    output ura_csr_cfg_t csr_all_cfg,
    output ura_prs_table_t csr_prs_table,
    output logic prt_lan_fatal,
    input ura_lan_status_t lan_csr_status,
    input logic lan_all_down,
    input ura_fec_e lan_all_fec_mode,
    input ura_lan_evt_t lan_csr_evt,
    input ura_itg_evt_t itg_csr_evt,
    input ura_rty_evt_t rty_csr_evt,
    input ura_prs_evt_t prs_csr_evt,
    input ura_vc_evt_t vc_csr_evt,
    input ura_fmt_evt_t fmt_csr_evt
);

  // AXI4 subordinate, read path
  ura_prt_sub_read u_sub_read (
      .clk(clk),
      .rst_n(rst_n),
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
      .prt_vc_ar_valid_t1(prt_vc_ar_valid_t1),
      .prt_vc_ar_rec_t1(prt_vc_ar_rec_t1),
      .vc_prt_ar_ready_t1(vc_prt_ar_ready_t1),
      .vc_prt_r_valid_r6(vc_prt_r_valid_r6),
      .vc_prt_r_rec_r6(vc_prt_r_rec_r6),
      .prt_vc_r_ready_r6(prt_vc_r_ready_r6),
      .lan_all_down(lan_all_down)
  );

  // AXI4 manager, read path
  ura_prt_mgr_read u_mgr_read (
      .clk(clk),
      .rst_n(rst_n),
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
      .vc_prt_ar_valid_r6(vc_prt_ar_valid_r6),
      .vc_prt_ar_rec_r6(vc_prt_ar_rec_r6),
      .prt_vc_ar_ready_r6(prt_vc_ar_ready_r6),
      .prt_vc_r_valid_t1(prt_vc_r_valid_t1),
      .prt_vc_r_rec_t1(prt_vc_r_rec_t1),
      .vc_prt_r_ready_t1(vc_prt_r_ready_t1),
      .lan_all_down(lan_all_down)
  );

  // Register file
  ura_prt_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_paddr(apb_paddr),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .csr_all_cfg(csr_all_cfg),
      .csr_prs_table(csr_prs_table),
      .prt_lan_fatal(prt_lan_fatal),
      .lan_csr_status(lan_csr_status),
      .lan_csr_evt(lan_csr_evt),
      .itg_csr_evt(itg_csr_evt),
      .rty_csr_evt(rty_csr_evt),
      .prs_csr_evt(prs_csr_evt),
      .vc_csr_evt(vc_csr_evt)
  );

  // AXI4 subordinate, write path
  ura_prt_sub_write u_sub_write (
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
      .prt_vc_aw_valid_t1(prt_vc_aw_valid_t1),
      .prt_vc_aw_rec_t1(prt_vc_aw_rec_t1),
      .vc_prt_aw_ready_t1(vc_prt_aw_ready_t1),
      .prt_vc_w_valid_t1(prt_vc_w_valid_t1),
      .prt_vc_w_rec_t1(prt_vc_w_rec_t1),
      .vc_prt_w_ready_t1(vc_prt_w_ready_t1),
      .vc_prt_b_valid_r6(vc_prt_b_valid_r6),
      .vc_prt_b_rec_r6(vc_prt_b_rec_r6),
      .prt_vc_b_ready_r6(prt_vc_b_ready_r6),
      .lan_all_down(lan_all_down)
  );

  // AXI4 manager, write path
  ura_prt_mgr_write u_mgr_write (
      .clk(clk),
      .rst_n(rst_n),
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
      .vc_prt_aw_valid_r6(vc_prt_aw_valid_r6),
      .vc_prt_aw_rec_r6(vc_prt_aw_rec_r6),
      .prt_vc_aw_ready_r6(prt_vc_aw_ready_r6),
      .vc_prt_w_valid_r6(vc_prt_w_valid_r6),
      .vc_prt_w_rec_r6(vc_prt_w_rec_r6),
      .prt_vc_w_ready_r6(prt_vc_w_ready_r6),
      .prt_vc_b_valid_t1(prt_vc_b_valid_t1),
      .prt_vc_b_rec_t1(prt_vc_b_rec_t1),
      .vc_prt_b_ready_t1(vc_prt_b_ready_t1),
      .lan_all_down(lan_all_down)
  );

  // Stream and message ports, held idle
  assign s_axis_tready = 1'b0;
  assign m_axis_tvalid = 1'b0;
  assign m_axis_tdata = '0;
  assign m_axis_tkeep = '0;
  assign m_axis_tlast = 1'b0;
  assign m_axis_tuser = '0;
  assign msg_in_ready = 1'b0;
  assign msg_out_valid = 1'b0;
  assign msg_out_data = '0;
  assign prt_vc_strm_valid_t1 = 1'b0;
  assign prt_vc_strm_rec_t1 = '0;
  assign prt_vc_msg_valid_t1 = 1'b0;
  assign prt_vc_msg_rec_t1 = '0;
  assign prt_vc_strm_ready_r6 = 1'b0;
  assign prt_vc_msg_ready_r6 = 1'b0;

  // Inputs of the idle stream and message channels
  /* verilator lint_off UNUSEDSIGNAL */  // these ports have no front end yet
  logic unused_inputs;
  assign unused_inputs = ^{s_axis_tvalid, s_axis_tdata,
      s_axis_tkeep, s_axis_tlast, s_axis_tuser, m_axis_tready, msg_in_valid, msg_in_data,
      msg_out_ready, apb_pprot, vc_prt_strm_ready_t1, vc_prt_msg_ready_t1, vc_prt_strm_valid_r6, vc_prt_strm_rec_r6, vc_prt_msg_valid_r6, vc_prt_msg_rec_r6,
      lan_all_fec_mode, fmt_csr_evt};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
