// Two adapters back to back through the lane channel
`timescale 1ps / 1ps

module tb_top #(
    parameter ura_fmt_rom_pkg::fmt_set_e FORMAT = ura_fmt_rom_pkg::FMT_SET_DEFAULT,
    parameter ura_fmt_rom_pkg::fmt_image_t FMT_IMAGE = ura_fmt_rom_pkg::fmt_image(FORMAT),
    // Test names separated by spaces; empty builds every test
    parameter string TESTS = ""
);
  import ura_pkg::*;
  import ura_tb_pkg::*;

  localparam time CLOCK_PERIOD = 15625ps;
  localparam int BRINGUP_TIMEOUT = 200_000;
  localparam int DRAIN_TIMEOUT = 400_000;
  localparam longint unsigned BER_DAMAGED_TARGET = 1100;
  localparam real BER_TARGET_PERCENT = 99.0;

  logic clk;

  // Adapter ports
  logic rst_n_a;
  logic rst_n_b;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_awid_a;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_awid_b;
  logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] s_axi_awaddr_a;
  logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] s_axi_awaddr_b;
  logic [7:0] s_axi_awlen_a;
  logic [7:0] s_axi_awlen_b;
  logic [2:0] s_axi_awsize_a;
  logic [2:0] s_axi_awsize_b;
  logic [1:0] s_axi_awburst_a;
  logic [1:0] s_axi_awburst_b;
  logic s_axi_awlock_a;
  logic s_axi_awlock_b;
  logic [3:0] s_axi_awcache_a;
  logic [3:0] s_axi_awcache_b;
  logic [2:0] s_axi_awprot_a;
  logic [2:0] s_axi_awprot_b;
  logic [3:0] s_axi_awqos_a;
  logic [3:0] s_axi_awqos_b;
  logic [3:0] s_axi_awregion_a;
  logic [3:0] s_axi_awregion_b;
  logic s_axi_awvalid_a;
  logic s_axi_awvalid_b;
  logic s_axi_awready_a;
  logic s_axi_awready_b;
  logic [ura_pkg::URA_AXI_DATA_BITS-1:0] s_axi_wdata_a;
  logic [ura_pkg::URA_AXI_DATA_BITS-1:0] s_axi_wdata_b;
  logic [ura_pkg::URA_AXI_STRB_BITS-1:0] s_axi_wstrb_a;
  logic [ura_pkg::URA_AXI_STRB_BITS-1:0] s_axi_wstrb_b;
  logic s_axi_wlast_a;
  logic s_axi_wlast_b;
  logic s_axi_wvalid_a;
  logic s_axi_wvalid_b;
  logic s_axi_wready_a;
  logic s_axi_wready_b;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_bid_a;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_bid_b;
  logic [1:0] s_axi_bresp_a;
  logic [1:0] s_axi_bresp_b;
  logic s_axi_bvalid_a;
  logic s_axi_bvalid_b;
  logic s_axi_bready_a;
  logic s_axi_bready_b;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_arid_a;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_arid_b;
  logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] s_axi_araddr_a;
  logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] s_axi_araddr_b;
  logic [7:0] s_axi_arlen_a;
  logic [7:0] s_axi_arlen_b;
  logic [2:0] s_axi_arsize_a;
  logic [2:0] s_axi_arsize_b;
  logic [1:0] s_axi_arburst_a;
  logic [1:0] s_axi_arburst_b;
  logic s_axi_arlock_a;
  logic s_axi_arlock_b;
  logic [3:0] s_axi_arcache_a;
  logic [3:0] s_axi_arcache_b;
  logic [2:0] s_axi_arprot_a;
  logic [2:0] s_axi_arprot_b;
  logic [3:0] s_axi_arqos_a;
  logic [3:0] s_axi_arqos_b;
  logic [3:0] s_axi_arregion_a;
  logic [3:0] s_axi_arregion_b;
  logic s_axi_arvalid_a;
  logic s_axi_arvalid_b;
  logic s_axi_arready_a;
  logic s_axi_arready_b;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_rid_a;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_rid_b;
  logic [ura_pkg::URA_AXI_DATA_BITS-1:0] s_axi_rdata_a;
  logic [ura_pkg::URA_AXI_DATA_BITS-1:0] s_axi_rdata_b;
  logic [1:0] s_axi_rresp_a;
  logic [1:0] s_axi_rresp_b;
  logic s_axi_rlast_a;
  logic s_axi_rlast_b;
  logic s_axi_rvalid_a;
  logic s_axi_rvalid_b;
  logic s_axi_rready_a;
  logic s_axi_rready_b;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_awid_a;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_awid_b;
  logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] m_axi_awaddr_a;
  logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] m_axi_awaddr_b;
  logic [7:0] m_axi_awlen_a;
  logic [7:0] m_axi_awlen_b;
  logic [2:0] m_axi_awsize_a;
  logic [2:0] m_axi_awsize_b;
  logic [1:0] m_axi_awburst_a;
  logic [1:0] m_axi_awburst_b;
  logic m_axi_awlock_a;
  logic m_axi_awlock_b;
  logic [3:0] m_axi_awcache_a;
  logic [3:0] m_axi_awcache_b;
  logic [2:0] m_axi_awprot_a;
  logic [2:0] m_axi_awprot_b;
  logic [3:0] m_axi_awqos_a;
  logic [3:0] m_axi_awqos_b;
  logic [3:0] m_axi_awregion_a;
  logic [3:0] m_axi_awregion_b;
  logic m_axi_awvalid_a;
  logic m_axi_awvalid_b;
  logic m_axi_awready_a;
  logic m_axi_awready_b;
  logic [ura_pkg::URA_AXI_DATA_BITS-1:0] m_axi_wdata_a;
  logic [ura_pkg::URA_AXI_DATA_BITS-1:0] m_axi_wdata_b;
  logic [ura_pkg::URA_AXI_STRB_BITS-1:0] m_axi_wstrb_a;
  logic [ura_pkg::URA_AXI_STRB_BITS-1:0] m_axi_wstrb_b;
  logic m_axi_wlast_a;
  logic m_axi_wlast_b;
  logic m_axi_wvalid_a;
  logic m_axi_wvalid_b;
  logic m_axi_wready_a;
  logic m_axi_wready_b;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_bid_a;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_bid_b;
  logic [1:0] m_axi_bresp_a;
  logic [1:0] m_axi_bresp_b;
  logic m_axi_bvalid_a;
  logic m_axi_bvalid_b;
  logic m_axi_bready_a;
  logic m_axi_bready_b;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_arid_a;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_arid_b;
  logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] m_axi_araddr_a;
  logic [ura_pkg::URA_AXI_ADDR_BITS-1:0] m_axi_araddr_b;
  logic [7:0] m_axi_arlen_a;
  logic [7:0] m_axi_arlen_b;
  logic [2:0] m_axi_arsize_a;
  logic [2:0] m_axi_arsize_b;
  logic [1:0] m_axi_arburst_a;
  logic [1:0] m_axi_arburst_b;
  logic m_axi_arlock_a;
  logic m_axi_arlock_b;
  logic [3:0] m_axi_arcache_a;
  logic [3:0] m_axi_arcache_b;
  logic [2:0] m_axi_arprot_a;
  logic [2:0] m_axi_arprot_b;
  logic [3:0] m_axi_arqos_a;
  logic [3:0] m_axi_arqos_b;
  logic [3:0] m_axi_arregion_a;
  logic [3:0] m_axi_arregion_b;
  logic m_axi_arvalid_a;
  logic m_axi_arvalid_b;
  logic m_axi_arready_a;
  logic m_axi_arready_b;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_rid_a;
  logic [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_rid_b;
  logic [ura_pkg::URA_AXI_DATA_BITS-1:0] m_axi_rdata_a;
  logic [ura_pkg::URA_AXI_DATA_BITS-1:0] m_axi_rdata_b;
  logic [1:0] m_axi_rresp_a;
  logic [1:0] m_axi_rresp_b;
  logic m_axi_rlast_a;
  logic m_axi_rlast_b;
  logic m_axi_rvalid_a;
  logic m_axi_rvalid_b;
  logic m_axi_rready_a;
  logic m_axi_rready_b;
  logic s_axis_tvalid_a;
  logic s_axis_tvalid_b;
  logic s_axis_tready_a;
  logic s_axis_tready_b;
  logic [ura_pkg::URA_STRM_DATA_BITS-1:0] s_axis_tdata_a;
  logic [ura_pkg::URA_STRM_DATA_BITS-1:0] s_axis_tdata_b;
  logic [ura_pkg::URA_STRM_KEEP_BITS-1:0] s_axis_tkeep_a;
  logic [ura_pkg::URA_STRM_KEEP_BITS-1:0] s_axis_tkeep_b;
  logic s_axis_tlast_a;
  logic s_axis_tlast_b;
  logic [ura_pkg::URA_STRM_USER_BITS-1:0] s_axis_tuser_a;
  logic [ura_pkg::URA_STRM_USER_BITS-1:0] s_axis_tuser_b;
  logic m_axis_tvalid_a;
  logic m_axis_tvalid_b;
  logic m_axis_tready_a;
  logic m_axis_tready_b;
  logic [ura_pkg::URA_STRM_DATA_BITS-1:0] m_axis_tdata_a;
  logic [ura_pkg::URA_STRM_DATA_BITS-1:0] m_axis_tdata_b;
  logic [ura_pkg::URA_STRM_KEEP_BITS-1:0] m_axis_tkeep_a;
  logic [ura_pkg::URA_STRM_KEEP_BITS-1:0] m_axis_tkeep_b;
  logic m_axis_tlast_a;
  logic m_axis_tlast_b;
  logic [ura_pkg::URA_STRM_USER_BITS-1:0] m_axis_tuser_a;
  logic [ura_pkg::URA_STRM_USER_BITS-1:0] m_axis_tuser_b;
  logic msg_in_valid_a;
  logic msg_in_valid_b;
  logic msg_in_ready_a;
  logic msg_in_ready_b;
  logic [ura_pkg::URA_MSG_BITS-1:0] msg_in_data_a;
  logic [ura_pkg::URA_MSG_BITS-1:0] msg_in_data_b;
  logic msg_out_valid_a;
  logic msg_out_valid_b;
  logic msg_out_ready_a;
  logic msg_out_ready_b;
  logic [ura_pkg::URA_MSG_BITS-1:0] msg_out_data_a;
  logic [ura_pkg::URA_MSG_BITS-1:0] msg_out_data_b;
  logic [ura_pkg::URA_APB_ADDR_BITS-1:0] apb_paddr_a;
  logic [ura_pkg::URA_APB_ADDR_BITS-1:0] apb_paddr_b;
  logic apb_psel_a;
  logic apb_psel_b;
  logic apb_penable_a;
  logic apb_penable_b;
  logic apb_pwrite_a;
  logic apb_pwrite_b;
  logic [ura_pkg::URA_APB_DATA_BITS-1:0] apb_pwdata_a;
  logic [ura_pkg::URA_APB_DATA_BITS-1:0] apb_pwdata_b;
  logic [3:0] apb_pstrb_a;
  logic [3:0] apb_pstrb_b;
  logic [2:0] apb_pprot_a;
  logic [2:0] apb_pprot_b;
  logic apb_pready_a;
  logic apb_pready_b;
  logic [ura_pkg::URA_APB_DATA_BITS-1:0] apb_prdata_a;
  logic [ura_pkg::URA_APB_DATA_BITS-1:0] apb_prdata_b;
  logic apb_pslverr_a;
  logic apb_pslverr_b;
  logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_tx_data_a;
  logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_tx_data_b;
  logic phy_tx_ready_a;
  logic phy_tx_ready_b;
  logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_rx_data_a;
  logic [URA_NUM_PHY_LANES-1:0][URA_LANE_BITS-1:0] phy_rx_data_b;
  logic [URA_NUM_PHY_LANES-1:0] phy_rx_valid_a;
  logic [URA_NUM_PHY_LANES-1:0] phy_rx_valid_b;
  logic irq_a;
  logic irq_b;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  longint unsigned watchdog_limit = 2_000_000;

  // Test settings
  int credit_interval_setting = DEFAULT_CREDIT_INTERVAL;
  bit errors_expected = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      tb_fail($sformatf("watchdog expired after %0d cycles", cycle));
    end
  end

  // Adapters
  ura_top #(
      .FORMAT(FORMAT),
      .FMT_IMAGE(FMT_IMAGE)
  ) dut_a (
      .clk(clk),
      .rst_n(rst_n_a),
      .s_axi_awid(s_axi_awid_a),
      .s_axi_awaddr(s_axi_awaddr_a),
      .s_axi_awlen(s_axi_awlen_a),
      .s_axi_awsize(s_axi_awsize_a),
      .s_axi_awburst(s_axi_awburst_a),
      .s_axi_awlock(s_axi_awlock_a),
      .s_axi_awcache(s_axi_awcache_a),
      .s_axi_awprot(s_axi_awprot_a),
      .s_axi_awqos(s_axi_awqos_a),
      .s_axi_awregion(s_axi_awregion_a),
      .s_axi_awvalid(s_axi_awvalid_a),
      .s_axi_awready(s_axi_awready_a),
      .s_axi_wdata(s_axi_wdata_a),
      .s_axi_wstrb(s_axi_wstrb_a),
      .s_axi_wlast(s_axi_wlast_a),
      .s_axi_wvalid(s_axi_wvalid_a),
      .s_axi_wready(s_axi_wready_a),
      .s_axi_bid(s_axi_bid_a),
      .s_axi_bresp(s_axi_bresp_a),
      .s_axi_bvalid(s_axi_bvalid_a),
      .s_axi_bready(s_axi_bready_a),
      .s_axi_arid(s_axi_arid_a),
      .s_axi_araddr(s_axi_araddr_a),
      .s_axi_arlen(s_axi_arlen_a),
      .s_axi_arsize(s_axi_arsize_a),
      .s_axi_arburst(s_axi_arburst_a),
      .s_axi_arlock(s_axi_arlock_a),
      .s_axi_arcache(s_axi_arcache_a),
      .s_axi_arprot(s_axi_arprot_a),
      .s_axi_arqos(s_axi_arqos_a),
      .s_axi_arregion(s_axi_arregion_a),
      .s_axi_arvalid(s_axi_arvalid_a),
      .s_axi_arready(s_axi_arready_a),
      .s_axi_rid(s_axi_rid_a),
      .s_axi_rdata(s_axi_rdata_a),
      .s_axi_rresp(s_axi_rresp_a),
      .s_axi_rlast(s_axi_rlast_a),
      .s_axi_rvalid(s_axi_rvalid_a),
      .s_axi_rready(s_axi_rready_a),
      .m_axi_awid(m_axi_awid_a),
      .m_axi_awaddr(m_axi_awaddr_a),
      .m_axi_awlen(m_axi_awlen_a),
      .m_axi_awsize(m_axi_awsize_a),
      .m_axi_awburst(m_axi_awburst_a),
      .m_axi_awlock(m_axi_awlock_a),
      .m_axi_awcache(m_axi_awcache_a),
      .m_axi_awprot(m_axi_awprot_a),
      .m_axi_awqos(m_axi_awqos_a),
      .m_axi_awregion(m_axi_awregion_a),
      .m_axi_awvalid(m_axi_awvalid_a),
      .m_axi_awready(m_axi_awready_a),
      .m_axi_wdata(m_axi_wdata_a),
      .m_axi_wstrb(m_axi_wstrb_a),
      .m_axi_wlast(m_axi_wlast_a),
      .m_axi_wvalid(m_axi_wvalid_a),
      .m_axi_wready(m_axi_wready_a),
      .m_axi_bid(m_axi_bid_a),
      .m_axi_bresp(m_axi_bresp_a),
      .m_axi_bvalid(m_axi_bvalid_a),
      .m_axi_bready(m_axi_bready_a),
      .m_axi_arid(m_axi_arid_a),
      .m_axi_araddr(m_axi_araddr_a),
      .m_axi_arlen(m_axi_arlen_a),
      .m_axi_arsize(m_axi_arsize_a),
      .m_axi_arburst(m_axi_arburst_a),
      .m_axi_arlock(m_axi_arlock_a),
      .m_axi_arcache(m_axi_arcache_a),
      .m_axi_arprot(m_axi_arprot_a),
      .m_axi_arqos(m_axi_arqos_a),
      .m_axi_arregion(m_axi_arregion_a),
      .m_axi_arvalid(m_axi_arvalid_a),
      .m_axi_arready(m_axi_arready_a),
      .m_axi_rid(m_axi_rid_a),
      .m_axi_rdata(m_axi_rdata_a),
      .m_axi_rresp(m_axi_rresp_a),
      .m_axi_rlast(m_axi_rlast_a),
      .m_axi_rvalid(m_axi_rvalid_a),
      .m_axi_rready(m_axi_rready_a),
      .s_axis_tvalid(s_axis_tvalid_a),
      .s_axis_tready(s_axis_tready_a),
      .s_axis_tdata(s_axis_tdata_a),
      .s_axis_tkeep(s_axis_tkeep_a),
      .s_axis_tlast(s_axis_tlast_a),
      .s_axis_tuser(s_axis_tuser_a),
      .m_axis_tvalid(m_axis_tvalid_a),
      .m_axis_tready(m_axis_tready_a),
      .m_axis_tdata(m_axis_tdata_a),
      .m_axis_tkeep(m_axis_tkeep_a),
      .m_axis_tlast(m_axis_tlast_a),
      .m_axis_tuser(m_axis_tuser_a),
      .msg_in_valid(msg_in_valid_a),
      .msg_in_ready(msg_in_ready_a),
      .msg_in_data(msg_in_data_a),
      .msg_out_valid(msg_out_valid_a),
      .msg_out_ready(msg_out_ready_a),
      .msg_out_data(msg_out_data_a),
      .apb_paddr(apb_paddr_a),
      .apb_psel(apb_psel_a),
      .apb_penable(apb_penable_a),
      .apb_pwrite(apb_pwrite_a),
      .apb_pwdata(apb_pwdata_a),
      .apb_pstrb(apb_pstrb_a),
      .apb_pprot(apb_pprot_a),
      .apb_pready(apb_pready_a),
      .apb_prdata(apb_prdata_a),
      .apb_pslverr(apb_pslverr_a),
      .phy_tx_data(phy_tx_data_a),
      .phy_tx_ready(phy_tx_ready_a),
      .phy_rx_data(phy_rx_data_a),
      .phy_rx_valid(phy_rx_valid_a),
      .irq(irq_a)
  );

  ura_top #(
      .FORMAT(FORMAT),
      .FMT_IMAGE(FMT_IMAGE)
  ) dut_b (
      .clk(clk),
      .rst_n(rst_n_b),
      .s_axi_awid(s_axi_awid_b),
      .s_axi_awaddr(s_axi_awaddr_b),
      .s_axi_awlen(s_axi_awlen_b),
      .s_axi_awsize(s_axi_awsize_b),
      .s_axi_awburst(s_axi_awburst_b),
      .s_axi_awlock(s_axi_awlock_b),
      .s_axi_awcache(s_axi_awcache_b),
      .s_axi_awprot(s_axi_awprot_b),
      .s_axi_awqos(s_axi_awqos_b),
      .s_axi_awregion(s_axi_awregion_b),
      .s_axi_awvalid(s_axi_awvalid_b),
      .s_axi_awready(s_axi_awready_b),
      .s_axi_wdata(s_axi_wdata_b),
      .s_axi_wstrb(s_axi_wstrb_b),
      .s_axi_wlast(s_axi_wlast_b),
      .s_axi_wvalid(s_axi_wvalid_b),
      .s_axi_wready(s_axi_wready_b),
      .s_axi_bid(s_axi_bid_b),
      .s_axi_bresp(s_axi_bresp_b),
      .s_axi_bvalid(s_axi_bvalid_b),
      .s_axi_bready(s_axi_bready_b),
      .s_axi_arid(s_axi_arid_b),
      .s_axi_araddr(s_axi_araddr_b),
      .s_axi_arlen(s_axi_arlen_b),
      .s_axi_arsize(s_axi_arsize_b),
      .s_axi_arburst(s_axi_arburst_b),
      .s_axi_arlock(s_axi_arlock_b),
      .s_axi_arcache(s_axi_arcache_b),
      .s_axi_arprot(s_axi_arprot_b),
      .s_axi_arqos(s_axi_arqos_b),
      .s_axi_arregion(s_axi_arregion_b),
      .s_axi_arvalid(s_axi_arvalid_b),
      .s_axi_arready(s_axi_arready_b),
      .s_axi_rid(s_axi_rid_b),
      .s_axi_rdata(s_axi_rdata_b),
      .s_axi_rresp(s_axi_rresp_b),
      .s_axi_rlast(s_axi_rlast_b),
      .s_axi_rvalid(s_axi_rvalid_b),
      .s_axi_rready(s_axi_rready_b),
      .m_axi_awid(m_axi_awid_b),
      .m_axi_awaddr(m_axi_awaddr_b),
      .m_axi_awlen(m_axi_awlen_b),
      .m_axi_awsize(m_axi_awsize_b),
      .m_axi_awburst(m_axi_awburst_b),
      .m_axi_awlock(m_axi_awlock_b),
      .m_axi_awcache(m_axi_awcache_b),
      .m_axi_awprot(m_axi_awprot_b),
      .m_axi_awqos(m_axi_awqos_b),
      .m_axi_awregion(m_axi_awregion_b),
      .m_axi_awvalid(m_axi_awvalid_b),
      .m_axi_awready(m_axi_awready_b),
      .m_axi_wdata(m_axi_wdata_b),
      .m_axi_wstrb(m_axi_wstrb_b),
      .m_axi_wlast(m_axi_wlast_b),
      .m_axi_wvalid(m_axi_wvalid_b),
      .m_axi_wready(m_axi_wready_b),
      .m_axi_bid(m_axi_bid_b),
      .m_axi_bresp(m_axi_bresp_b),
      .m_axi_bvalid(m_axi_bvalid_b),
      .m_axi_bready(m_axi_bready_b),
      .m_axi_arid(m_axi_arid_b),
      .m_axi_araddr(m_axi_araddr_b),
      .m_axi_arlen(m_axi_arlen_b),
      .m_axi_arsize(m_axi_arsize_b),
      .m_axi_arburst(m_axi_arburst_b),
      .m_axi_arlock(m_axi_arlock_b),
      .m_axi_arcache(m_axi_arcache_b),
      .m_axi_arprot(m_axi_arprot_b),
      .m_axi_arqos(m_axi_arqos_b),
      .m_axi_arregion(m_axi_arregion_b),
      .m_axi_arvalid(m_axi_arvalid_b),
      .m_axi_arready(m_axi_arready_b),
      .m_axi_rid(m_axi_rid_b),
      .m_axi_rdata(m_axi_rdata_b),
      .m_axi_rresp(m_axi_rresp_b),
      .m_axi_rlast(m_axi_rlast_b),
      .m_axi_rvalid(m_axi_rvalid_b),
      .m_axi_rready(m_axi_rready_b),
      .s_axis_tvalid(s_axis_tvalid_b),
      .s_axis_tready(s_axis_tready_b),
      .s_axis_tdata(s_axis_tdata_b),
      .s_axis_tkeep(s_axis_tkeep_b),
      .s_axis_tlast(s_axis_tlast_b),
      .s_axis_tuser(s_axis_tuser_b),
      .m_axis_tvalid(m_axis_tvalid_b),
      .m_axis_tready(m_axis_tready_b),
      .m_axis_tdata(m_axis_tdata_b),
      .m_axis_tkeep(m_axis_tkeep_b),
      .m_axis_tlast(m_axis_tlast_b),
      .m_axis_tuser(m_axis_tuser_b),
      .msg_in_valid(msg_in_valid_b),
      .msg_in_ready(msg_in_ready_b),
      .msg_in_data(msg_in_data_b),
      .msg_out_valid(msg_out_valid_b),
      .msg_out_ready(msg_out_ready_b),
      .msg_out_data(msg_out_data_b),
      .apb_paddr(apb_paddr_b),
      .apb_psel(apb_psel_b),
      .apb_penable(apb_penable_b),
      .apb_pwrite(apb_pwrite_b),
      .apb_pwdata(apb_pwdata_b),
      .apb_pstrb(apb_pstrb_b),
      .apb_pprot(apb_pprot_b),
      .apb_pready(apb_pready_b),
      .apb_prdata(apb_prdata_b),
      .apb_pslverr(apb_pslverr_b),
      .phy_tx_data(phy_tx_data_b),
      .phy_tx_ready(phy_tx_ready_b),
      .phy_rx_data(phy_rx_data_b),
      .phy_rx_valid(phy_rx_valid_b),
      .irq(irq_b)
  );

  // Lanes, A to B and B to A
  ura_tb_channel channel_ab (
      .clk(clk),
      .tx_data(phy_tx_data_a),
      .tx_ready(phy_tx_ready_a),
      .rx_data(phy_rx_data_b),
      .rx_valid(phy_rx_valid_b)
  );

  ura_tb_channel channel_ba (
      .clk(clk),
      .tx_data(phy_tx_data_b),
      .tx_ready(phy_tx_ready_b),
      .rx_data(phy_rx_data_a),
      .rx_valid(phy_rx_valid_a)
  );

  ura_tb_phy_mon #(
      .DIR(0)
  ) monitor_ab (
      .clk(clk),
      .tx_data(phy_tx_data_a),
      .tx_ready(phy_tx_ready_a)
  );

  ura_tb_phy_mon #(
      .DIR(1)
  ) monitor_ba (
      .clk(clk),
      .tx_data(phy_tx_data_b),
      .tx_ready(phy_tx_ready_b)
  );

  // AXI hosts and memories
  ura_tb_axi_host #(
      .SIDE(0)
  ) host_a (
      .clk(clk),
      .rst_n(rst_n_a),
      .awid(s_axi_awid_a),
      .awaddr(s_axi_awaddr_a),
      .awlen(s_axi_awlen_a),
      .awsize(s_axi_awsize_a),
      .awburst(s_axi_awburst_a),
      .awlock(s_axi_awlock_a),
      .awcache(s_axi_awcache_a),
      .awprot(s_axi_awprot_a),
      .awqos(s_axi_awqos_a),
      .awregion(s_axi_awregion_a),
      .awvalid(s_axi_awvalid_a),
      .awready(s_axi_awready_a),
      .wdata(s_axi_wdata_a),
      .wstrb(s_axi_wstrb_a),
      .wlast(s_axi_wlast_a),
      .wvalid(s_axi_wvalid_a),
      .wready(s_axi_wready_a),
      .bid(s_axi_bid_a),
      .bresp(s_axi_bresp_a),
      .bvalid(s_axi_bvalid_a),
      .bready(s_axi_bready_a),
      .arid(s_axi_arid_a),
      .araddr(s_axi_araddr_a),
      .arlen(s_axi_arlen_a),
      .arsize(s_axi_arsize_a),
      .arburst(s_axi_arburst_a),
      .arlock(s_axi_arlock_a),
      .arcache(s_axi_arcache_a),
      .arprot(s_axi_arprot_a),
      .arqos(s_axi_arqos_a),
      .arregion(s_axi_arregion_a),
      .arvalid(s_axi_arvalid_a),
      .arready(s_axi_arready_a),
      .rid(s_axi_rid_a),
      .rdata(s_axi_rdata_a),
      .rresp(s_axi_rresp_a),
      .rlast(s_axi_rlast_a),
      .rvalid(s_axi_rvalid_a),
      .rready(s_axi_rready_a)
  );

  ura_tb_axi_host #(
      .SIDE(1)
  ) host_b (
      .clk(clk),
      .rst_n(rst_n_b),
      .awid(s_axi_awid_b),
      .awaddr(s_axi_awaddr_b),
      .awlen(s_axi_awlen_b),
      .awsize(s_axi_awsize_b),
      .awburst(s_axi_awburst_b),
      .awlock(s_axi_awlock_b),
      .awcache(s_axi_awcache_b),
      .awprot(s_axi_awprot_b),
      .awqos(s_axi_awqos_b),
      .awregion(s_axi_awregion_b),
      .awvalid(s_axi_awvalid_b),
      .awready(s_axi_awready_b),
      .wdata(s_axi_wdata_b),
      .wstrb(s_axi_wstrb_b),
      .wlast(s_axi_wlast_b),
      .wvalid(s_axi_wvalid_b),
      .wready(s_axi_wready_b),
      .bid(s_axi_bid_b),
      .bresp(s_axi_bresp_b),
      .bvalid(s_axi_bvalid_b),
      .bready(s_axi_bready_b),
      .arid(s_axi_arid_b),
      .araddr(s_axi_araddr_b),
      .arlen(s_axi_arlen_b),
      .arsize(s_axi_arsize_b),
      .arburst(s_axi_arburst_b),
      .arlock(s_axi_arlock_b),
      .arcache(s_axi_arcache_b),
      .arprot(s_axi_arprot_b),
      .arqos(s_axi_arqos_b),
      .arregion(s_axi_arregion_b),
      .arvalid(s_axi_arvalid_b),
      .arready(s_axi_arready_b),
      .rid(s_axi_rid_b),
      .rdata(s_axi_rdata_b),
      .rresp(s_axi_rresp_b),
      .rlast(s_axi_rlast_b),
      .rvalid(s_axi_rvalid_b),
      .rready(s_axi_rready_b)
  );

  ura_tb_axi_mem #(
      .SIDE(0)
  ) memory_a (
      .clk(clk),
      .rst_n(rst_n_a),
      .awid(m_axi_awid_a),
      .awaddr(m_axi_awaddr_a),
      .awlen(m_axi_awlen_a),
      .awsize(m_axi_awsize_a),
      .awburst(m_axi_awburst_a),
      .awlock(m_axi_awlock_a),
      .awcache(m_axi_awcache_a),
      .awprot(m_axi_awprot_a),
      .awqos(m_axi_awqos_a),
      .awregion(m_axi_awregion_a),
      .awvalid(m_axi_awvalid_a),
      .awready(m_axi_awready_a),
      .wdata(m_axi_wdata_a),
      .wstrb(m_axi_wstrb_a),
      .wlast(m_axi_wlast_a),
      .wvalid(m_axi_wvalid_a),
      .wready(m_axi_wready_a),
      .bid(m_axi_bid_a),
      .bresp(m_axi_bresp_a),
      .bvalid(m_axi_bvalid_a),
      .bready(m_axi_bready_a),
      .arid(m_axi_arid_a),
      .araddr(m_axi_araddr_a),
      .arlen(m_axi_arlen_a),
      .arsize(m_axi_arsize_a),
      .arburst(m_axi_arburst_a),
      .arlock(m_axi_arlock_a),
      .arcache(m_axi_arcache_a),
      .arprot(m_axi_arprot_a),
      .arqos(m_axi_arqos_a),
      .arregion(m_axi_arregion_a),
      .arvalid(m_axi_arvalid_a),
      .arready(m_axi_arready_a),
      .rid(m_axi_rid_a),
      .rdata(m_axi_rdata_a),
      .rresp(m_axi_rresp_a),
      .rlast(m_axi_rlast_a),
      .rvalid(m_axi_rvalid_a),
      .rready(m_axi_rready_a)
  );

  ura_tb_axi_mem #(
      .SIDE(1)
  ) memory_b (
      .clk(clk),
      .rst_n(rst_n_b),
      .awid(m_axi_awid_b),
      .awaddr(m_axi_awaddr_b),
      .awlen(m_axi_awlen_b),
      .awsize(m_axi_awsize_b),
      .awburst(m_axi_awburst_b),
      .awlock(m_axi_awlock_b),
      .awcache(m_axi_awcache_b),
      .awprot(m_axi_awprot_b),
      .awqos(m_axi_awqos_b),
      .awregion(m_axi_awregion_b),
      .awvalid(m_axi_awvalid_b),
      .awready(m_axi_awready_b),
      .wdata(m_axi_wdata_b),
      .wstrb(m_axi_wstrb_b),
      .wlast(m_axi_wlast_b),
      .wvalid(m_axi_wvalid_b),
      .wready(m_axi_wready_b),
      .bid(m_axi_bid_b),
      .bresp(m_axi_bresp_b),
      .bvalid(m_axi_bvalid_b),
      .bready(m_axi_bready_b),
      .arid(m_axi_arid_b),
      .araddr(m_axi_araddr_b),
      .arlen(m_axi_arlen_b),
      .arsize(m_axi_arsize_b),
      .arburst(m_axi_arburst_b),
      .arlock(m_axi_arlock_b),
      .arcache(m_axi_arcache_b),
      .arprot(m_axi_arprot_b),
      .arqos(m_axi_arqos_b),
      .arregion(m_axi_arregion_b),
      .arvalid(m_axi_arvalid_b),
      .arready(m_axi_arready_b),
      .rid(m_axi_rid_b),
      .rdata(m_axi_rdata_b),
      .rresp(m_axi_rresp_b),
      .rlast(m_axi_rlast_b),
      .rvalid(m_axi_rvalid_b),
      .rready(m_axi_rready_b)
  );

  // Firmware
  ura_tb_fw #(
      .SIDE(0)
  ) firmware_a (
      .clk(clk),
      .paddr(apb_paddr_a),
      .psel(apb_psel_a),
      .penable(apb_penable_a),
      .pwrite(apb_pwrite_a),
      .pwdata(apb_pwdata_a),
      .pstrb(apb_pstrb_a),
      .pprot(apb_pprot_a),
      .pready(apb_pready_a),
      .prdata(apb_prdata_a),
      .pslverr(apb_pslverr_a)
  );

  ura_tb_fw #(
      .SIDE(1)
  ) firmware_b (
      .clk(clk),
      .paddr(apb_paddr_b),
      .psel(apb_psel_b),
      .penable(apb_penable_b),
      .pwrite(apb_pwrite_b),
      .pwdata(apb_pwdata_b),
      .pstrb(apb_pstrb_b),
      .pprot(apb_pprot_b),
      .pready(apb_pready_b),
      .prdata(apb_prdata_b),
      .pslverr(apb_pslverr_b)
  );

  // Stream sources and sinks, message ports
  ura_tb_stream_src #(
      .SIDE(0)
  ) source_a (
      .clk(clk),
      .rst_n(rst_n_a),
      .tvalid(s_axis_tvalid_a),
      .tready(s_axis_tready_a),
      .tdata(s_axis_tdata_a),
      .tkeep(s_axis_tkeep_a),
      .tlast(s_axis_tlast_a),
      .tuser(s_axis_tuser_a)
  );

  ura_tb_stream_sink #(
      .SIDE(0)
  ) sink_a (
      .clk(clk),
      .rst_n(rst_n_a),
      .tvalid(m_axis_tvalid_a),
      .tready(m_axis_tready_a),
      .tdata(m_axis_tdata_a),
      .tkeep(m_axis_tkeep_a),
      .tlast(m_axis_tlast_a),
      .tuser(m_axis_tuser_a)
  );

  ura_tb_msg #(
      .SIDE(0)
  ) messages_a (
      .clk(clk),
      .rst_n(rst_n_a),
      .in_valid(msg_in_valid_a),
      .in_ready(msg_in_ready_a),
      .in_data(msg_in_data_a),
      .out_valid(msg_out_valid_a),
      .out_ready(msg_out_ready_a),
      .out_data(msg_out_data_a)
  );

  ura_tb_stream_src #(
      .SIDE(1)
  ) source_b (
      .clk(clk),
      .rst_n(rst_n_b),
      .tvalid(s_axis_tvalid_b),
      .tready(s_axis_tready_b),
      .tdata(s_axis_tdata_b),
      .tkeep(s_axis_tkeep_b),
      .tlast(s_axis_tlast_b),
      .tuser(s_axis_tuser_b)
  );

  ura_tb_stream_sink #(
      .SIDE(1)
  ) sink_b (
      .clk(clk),
      .rst_n(rst_n_b),
      .tvalid(m_axis_tvalid_b),
      .tready(m_axis_tready_b),
      .tdata(m_axis_tdata_b),
      .tkeep(m_axis_tkeep_b),
      .tlast(m_axis_tlast_b),
      .tuser(m_axis_tuser_b)
  );

  ura_tb_msg #(
      .SIDE(1)
  ) messages_b (
      .clk(clk),
      .rst_n(rst_n_b),
      .in_valid(msg_in_valid_b),
      .in_ready(msg_in_ready_b),
      .in_data(msg_in_data_b),
      .out_valid(msg_out_valid_b),
      .out_ready(msg_out_ready_b),
      .out_data(msg_out_data_b)
  );

  // Random read requests; a negative argument picks at random
  function automatic ura_addr_rec_t make_read(int burst_kind, int length, int size, int id);
    /* verilator no_inline_task */
    ura_addr_rec_t rec;
    logic [63:0] page;
    int bytes, total, start;
    rec.attr.burst = (burst_kind < 0) ? 2'($urandom_range(0, 2)) : 2'(burst_kind);
    rec.attr.size  = (size < 0) ? 3'($urandom_range(0, 4)) : 3'(size);
    case (rec.attr.burst)
      BURST_FIXED: rec.attr.len = (length < 0) ? 8'($urandom_range(0, 15)) : 8'(length);
      BURST_WRAP: rec.attr.len = (length < 0) ? 8'((2 << $urandom_range(0, 3)) - 1) : 8'(length);
      default: rec.attr.len = (length < 0) ? 8'($urandom_range(0, 255)) : 8'(length);
    endcase
    if (rec.attr.burst == BURST_INCR) begin
      while (((int'(rec.attr.len) + 1) << rec.attr.size) > 4096) rec.attr.size--;
    end
    bytes = 1 << rec.attr.size;
    total = (int'(rec.attr.len) + 1) * bytes;
    page  = {$urandom, $urandom} & ~64'hFFF;
    case (rec.attr.burst)
      BURST_INCR: begin
        start = int'($urandom_range(0, 4096 - total)) & ~(bytes - 1);
        start += int'($urandom_range(0, bytes - 1));
      end
      BURST_WRAP: start = int'($urandom_range(0, 4095)) & ~(bytes - 1);
      default: start = int'($urandom_range(0, 4095));
    endcase
    rec.addr = page | 64'(start);
    rec.attr.id = (id < 0) ? 8'($urandom_range(0, 255)) : 8'(id);
    rec.attr.lock = 1'($urandom_range(0, 1));
    rec.attr.cache = 4'($urandom);
    rec.attr.prot = 3'($urandom);
    rec.attr.qos = 4'($urandom);
    rec.attr.region = 4'($urandom);
    return rec;
  endfunction

  function automatic void queue_read(int side, ura_addr_rec_t rec);
    if (side == 0) host_a.queue_read(rec);
    else host_b.queue_read(rec);
  endfunction

  function automatic void queue_random_reads(int side, int count, int max_length, int id_count);
    ura_addr_rec_t rec;
    for (int i = 0; i < count; i++) begin
      rec = make_read(-1, -1, -1, int'($urandom_range(0, id_count - 1)));
      if (rec.attr.burst == BURST_INCR && int'(rec.attr.len) > max_length) begin
        rec =
            make_read(int'(BURST_INCR), int'($urandom_range(0, max_length)), -1, int'(rec.attr.id));
      end
      queue_read(side, rec);
    end
  endfunction

  function automatic void set_backpressure(int host_percent, int memory_percent, int delay);
    host_a.ar_gap_percent = host_percent;
    host_a.r_stall_percent = host_percent;
    host_b.ar_gap_percent = host_percent;
    host_b.r_stall_percent = host_percent;
    memory_a.ar_stall_percent = memory_percent;
    memory_a.r_gap_percent = memory_percent;
    memory_a.max_delay = delay;
    memory_b.ar_stall_percent = memory_percent;
    memory_b.r_gap_percent = memory_percent;
    memory_b.max_delay = delay;
  endfunction

  function automatic void set_rate(int divider);
    channel_ab.rate_divider = divider;
    channel_ba.rate_divider = divider;
  endfunction

  // Reset, bring-up and drain
  task automatic reset_all();
    rst_n_a = 1'b0;
    rst_n_b = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n_a = 1'b1;
    rst_n_b = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  task automatic link_up_both(ura_fec_e fec);
    fork
      begin
        firmware_a.check_id();
        firmware_a.program_default_table(fec);
        if (credit_interval_setting != int'(DEFAULT_CREDIT_INTERVAL)) begin
          firmware_a.apb_write_ok(REG_CREDIT_INTERVAL, 32'(credit_interval_setting));
        end
        firmware_a.ura_link_up(16, 2'b11, fec);
      end
      begin
        firmware_b.check_id();
        firmware_b.program_default_table(fec);
        if (credit_interval_setting != int'(DEFAULT_CREDIT_INTERVAL)) begin
          firmware_b.apb_write_ok(REG_CREDIT_INTERVAL, 32'(credit_interval_setting));
        end
        firmware_b.ura_link_up(16, 2'b11, fec);
      end
    join
    wait_active(fec);
  endtask

  task automatic wait_active(ura_fec_e fec);
    longint unsigned start;
    fork
      firmware_a.wait_state(URA_LINK_ACTIVE, BRINGUP_TIMEOUT);
      firmware_b.wait_state(URA_LINK_ACTIVE, BRINGUP_TIMEOUT);
    join

    // Flits are checked from the next marker on
    for (int d = 0; d < SIDES; d++) begin
      flit_check[d].restart();
      flit_check[d].fec_mode = fec;
      flit_check[d].credit_interval = credit_interval_setting;
    end
    channel_ab.fec_on = (fec == URA_FEC_SSC3);
    channel_ba.fec_on = (fec == URA_FEC_SSC3);
    clear_counters();
    monitor_ab.start();
    monitor_ba.start();
    start = cycle;
    while (!(monitor_ab.locked() && monitor_ba.locked())) begin
      if (cycle - start > 20 * DEFAULT_MARKER_INTERVAL) begin
        tb_fail($sformatf(
                "no marker beat on the lanes within %0d cycles of ACTIVE (A->B %0d, B->A %0d)",
                cycle - start,
                monitor_ab.locked(),
                monitor_ba.locked()
                ));
      end
      @(posedge clk);
    end
  endtask

  task automatic link_down_both();
    monitor_ab.stop();
    monitor_ba.stop();
    fork
      firmware_a.ura_link_down();
      firmware_b.ura_link_down();
    join
    fork
      firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
      firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
    join
    model.flush_wire();
  endtask

  function automatic bit all_idle();
    return host_a.idle() && host_b.idle() && memory_a.idle() && memory_b.idle() &&
        source_a.idle() && source_b.idle() && messages_a.idle() && messages_b.idle() &&
        model.stream_pending(0) == 0 && model.stream_pending(1) == 0 &&
        !model.sink_open[0] && !model.sink_open[1] &&
        model.messages_pending(0) == 0 && model.messages_pending(1) == 0;
  endfunction

  function automatic string link_summary();
    string text;
    text = "";
    for (int d = 0; d < SIDES; d++) begin
      text = {
        text,
        $sformatf(
            "; %s->%s next DATA %0d, last E %0d, ACK %0d, NAKs %0d, replayed %0d",
            side_name(
                d
            ),
            side_name(
                1 - d
            ),
            flit_check[d].next_seq,
            flit_check[d].expect_e,
            flit_check[d].ack_last,
            flit_check[d].naks,
            flit_check[d].replayed
        )
      };
    end
    return text;
  endfunction

  task automatic drain(int timeout);
    longint unsigned start;
    start = cycle;
    while (!all_idle()) begin
      if (cycle - start > longint'(timeout)) begin
        string state;
        state = $sformatf(
            "transfers still outstanding after %0d cycles: reads at host A %0d queued %0d, host B %0d queued %0d, memory A %0d, memory B %0d; writes at host A %0d queued %0d, host B %0d queued %0d; packets A->B %0d B->A %0d; messages A->B %0d B->A %0d",
            timeout,
            model.host_outstanding(
                0
            ),
            host_a.commands.size(),
            model.host_outstanding(
                1
            ),
            host_b.commands.size(),
            memory_a.bursts.size(),
            memory_b.bursts.size(),
            model.host_writes_outstanding(0),
            host_a.write_commands.size(),
            model.host_writes_outstanding(1),
            host_b.write_commands.size(),
            model.stream_pending(0),
            model.stream_pending(1),
            model.messages_pending(0),
            model.messages_pending(1)
        );
        tb_fail({state, link_summary()});
      end
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    for (int d = 0; d < SIDES; d++) begin
      if (model.manager_aw[d].size() != 0 || model.manager_w[d].size() != 0) begin
        tb_fail($sformatf(
                "%0d AWs and %0d W beats from host %s never reached memory %s",
                model.manager_aw[d].size(),
                model.manager_w[d].size(),
                side_name(
                    d
                ),
                side_name(
                    1 - d
                )
                ));
      end
      if (model.manager_ar[d].size() != 0) begin
        tb_fail($sformatf(
                "%0d ARs from host %s never reached memory %s",
                model.manager_ar[d].size(),
                side_name(
                    d
                ),
                side_name(
                    1 - d
                )
                ));
      end
      for (int c = 0; c < URA_NUM_CHAN; c++) begin
        if (model.wire_slots[d][c].size() != 0) begin
          tb_fail($sformatf(
                  "%0d slots of channel %0d never seen on the lanes %s->%s",
                  model.wire_slots[d][c].size(),
                  c,
                  side_name(
                      d
                  ),
                  side_name(
                      1 - d
                  )
                  ));
        end
      end
    end
  endtask

  task automatic check_status();
    logic [URA_APB_DATA_BITS-1:0] value;
    string text;
    for (int side = 0; side < SIDES; side++) begin
      if (side == 0) firmware_a.apb_read(REG_IRQ_STATUS, value);
      else firmware_b.apb_read(REG_IRQ_STATUS, value);
      if (value[0]) tb_fail($sformatf("side %s raised IRQ_STATUS.PROTOCOL_ERROR", side_name(side)));
      text = $sformatf("counters %s:", side_name(side));
      for (int i = 0; i < COUNTERS; i++) begin
        if (side == 0) firmware_a.apb_read(12'(REG_COUNTERS + 4 * i), value);
        else firmware_b.apb_read(12'(REG_COUNTERS + 4 * i), value);
        text = {text, $sformatf(" %s %0d", counter_name(i), value)};
        if (counter_clean(i) && value != 0 && !(errors_expected && counter_link_error(i))) begin
          tb_fail($sformatf(
                  "side %s counter %s is %0d on a clean channel",
                  side_name(
                      side
                  ),
                  counter_name(
                      i
                  ),
                  value
                  ));
        end
      end
      $display("%s", text);
    end
  endtask

  // Counters restart with every link-up, so errors before it are not held against it
  task automatic clear_counters();
    for (int i = 0; i < COUNTERS; i++) begin
      fork
        firmware_a.apb_write(12'(REG_COUNTERS + 4 * i), 32'h0);
        firmware_b.apb_write(12'(REG_COUNTERS + 4 * i), 32'h0);
      join
    end
  endtask

  task automatic finish_pass();
    check_status();
    $display("reads completed A %0d B %0d, beats checked A %0d B %0d, flits A->B %0d B->A %0d",
             model.reads_done[0], model.reads_done[1], model.beats_checked[0],
             model.beats_checked[1], flit_check[0].flits, flit_check[1].flits);
    $display(
        "longest DATA runs without a credit block: new A->B %0d B->A %0d, with replays A->B %0d B->A %0d",
        flit_check[0].plain_data_worst, flit_check[1].plain_data_worst,
        flit_check[0].wire_data_worst, flit_check[1].wire_data_worst);
    $display("sequence state%s", link_summary());
    $display("TEST %s SEED %0d PASSED", test_name, test_seed);
    $finish;
  endtask

  // Tests
  ura_fec_e first_fec = URA_FEC_SSC3;
  bit custom_link_up;
  bit test_go;

  // Every test task and the tasks it calls are inlined into the test's
  // initial block, which is most of the C++ of this testbench. A test left out
  // of TESTS loses its initial block, so none of its code is compiled.
  function automatic bit test_in_build(string name);
    string padded;
    if (TESTS == "") return 1'b1;
    padded = {" ", TESTS, " "};
    for (int i = 0; i + name.len() + 2 <= padded.len(); i++) begin
      if (padded.substr(i, i + name.len() + 1) == {" ", name, " "}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One initial block per test keeps each test in its own C++ function, so
  // the compiler never sees all tests inlined into one coroutine.
`define URA_TEST(NAME) \
  if (test_in_build(`"NAME`")) begin : g_``NAME \
    initial begin \
      wait (test_go); \
      if (test_name == `"NAME`") begin \
        test_``NAME(); \
        finish_pass(); \
      end \
    end \
  end
`define URA_TEST_THEN(NAME, AFTER) \
  if (test_in_build(`"NAME`")) begin : g_``NAME \
    initial begin \
      wait (test_go); \
      if (test_name == `"NAME`") begin \
        test_``NAME(); \
        AFTER(); \
        finish_pass(); \
      end \
    end \
  end

  `include "tests_basic.svh"
  `include "tests_lanes.svh"
  `include "tests_config.svh"
  `include "tests_traffic.svh"
  `include "tests_stress.svh"

  // Test selection
  initial begin
    int seed_value;

    // Start high so the reset below has a falling edge for the asynchronous flops
    rst_n_a = 1'b1;
    rst_n_b = 1'b1;
    #1ps;
    rst_n_a = 1'b0;
    rst_n_b = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    test_seed  = seed_value;
    flit_trace = $test$plusargs("FLITLOG");
    void'($urandom(seed_value));
    build_model();
    channel_ab.randomize_skew();
    channel_ba.randomize_skew();

    // A group's setup may bring the link up itself by setting custom_link_up
    if (basic_has(test_name)) basic_setup(test_name);
    else if (lanes_has(test_name)) lanes_setup(test_name);
    else if (config_has(test_name)) config_setup(test_name);
    else if (traffic_has(test_name)) traffic_setup(test_name);
    else if (stress_has(test_name)) stress_setup(test_name);
    else tb_fail($sformatf("unknown test %s", test_name));
    if (!test_in_build(test_name)) tb_fail($sformatf("test %s is not in this build", test_name));

    reset_all();
    if (!custom_link_up) link_up_both(first_fec);
    test_go = 1'b1;
  end

endmodule
