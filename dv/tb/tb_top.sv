// Two adapters back to back through the lane channel
`timescale 1ps / 1ps

module tb_top;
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
  ura_top dut_a (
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

  ura_top dut_b (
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

  // Stream and message ports idle
  assign s_axis_tvalid_a = 1'b0;
  assign s_axis_tdata_a  = '0;
  assign s_axis_tkeep_a  = '0;
  assign s_axis_tlast_a  = 1'b0;
  assign s_axis_tuser_a  = '0;
  assign m_axis_tready_a = 1'b1;
  assign msg_in_valid_a  = 1'b0;
  assign msg_in_data_a   = '0;
  assign msg_out_ready_a = 1'b1;
  assign s_axis_tvalid_b = 1'b0;
  assign s_axis_tdata_b  = '0;
  assign s_axis_tkeep_b  = '0;
  assign s_axis_tlast_b  = 1'b0;
  assign s_axis_tuser_b  = '0;
  assign m_axis_tready_b = 1'b1;
  assign msg_in_valid_b  = 1'b0;
  assign msg_in_data_b   = '0;
  assign msg_out_ready_b = 1'b1;

  always @(posedge clk) begin
    if (rst_n_a && (m_axis_tvalid_a || msg_out_valid_a)) begin
      tb_fail("side A drives stream or message output with no traffic sent");
    end
    if (rst_n_b && (m_axis_tvalid_b || msg_out_valid_b)) begin
      tb_fail("side B drives stream or message output with no traffic sent");
    end
  end

  // Random read requests; a negative argument picks at random
  function automatic ura_addr_rec_t make_read(int burst_kind, int length, int size, int id);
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
    return host_a.idle() && host_b.idle() && memory_a.idle() && memory_b.idle();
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
            "reads still outstanding after %0d cycles: host A %0d queued %0d, host B %0d queued %0d, memory A %0d, memory B %0d",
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
            memory_b.bursts.size()
        );
        tb_fail({state, link_summary()});
      end
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    for (int d = 0; d < SIDES; d++) begin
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
  task automatic test_read_single();
    for (int side = 0; side < SIDES; side++) begin
      queue_read(side, make_read(int'(BURST_INCR), 0, 4, int'($urandom_range(0, 255))));
      drain(DRAIN_TIMEOUT);
    end
  endtask

  task automatic test_read_burst_lengths();
    for (int length = 0; length < 256; length++) begin
      queue_read(0, make_read(int'(BURST_INCR), length, -1, int'($urandom_range(0, 255))));
    end
    for (int i = 0; i < 32; i++) begin
      queue_read(1, make_read(int'(BURST_INCR), int'($urandom_range(0, 255)), -1, -1));
    end
    drain(DRAIN_TIMEOUT);
  endtask

  task automatic test_read_burst_types();
    for (int side = 0; side < SIDES; side++) begin
      for (int size = 0; size <= 4; size++) begin
        for (int k = 0; k < 4; k++) begin
          queue_read(side, make_read(int'(BURST_WRAP), (2 << k) - 1, size, -1));
          queue_read(side, make_read(int'(BURST_FIXED), int'($urandom_range(0, 15)), size, -1));
          queue_read(side, make_read(int'(BURST_INCR), int'($urandom_range(0, 63)), size, -1));
        end
        queue_read(side, make_read(int'(BURST_FIXED), 15, size, -1));
        queue_read(side, make_read(int'(BURST_FIXED), 0, size, -1));
      end
    end
    drain(DRAIN_TIMEOUT);
  endtask

  task automatic test_read_many_ids();
    memory_a.max_delay = 40;
    memory_b.max_delay = 40;
    for (int side = 0; side < SIDES; side++) begin
      for (int i = 0; i < 150; i++) begin
        queue_read(side, make_read(-1, int'($urandom_range(0, 7)), -1, int'($urandom_range(0, 255))
                   ));
      end
      for (int i = 0; i < 150; i++) begin
        queue_read(side, make_read(-1, int'($urandom_range(0, 3)), -1, int'($urandom_range(0, 3))));
      end
    end
    drain(DRAIN_TIMEOUT);
  endtask

  task automatic test_read_random_backpressure();
    set_backpressure(int'($urandom_range(20, 70)), int'($urandom_range(20, 70)),
                     int'($urandom_range(0, 30)));
    queue_random_reads(0, 400, 31, 16);
    queue_random_reads(1, 400, 31, 16);
    drain(DRAIN_TIMEOUT);
  endtask

  task automatic test_read_both_directions();
    set_backpressure(10, 10, 5);
    queue_random_reads(0, 600, 63, 64);
    queue_random_reads(1, 600, 63, 64);
    drain(DRAIN_TIMEOUT);
  endtask

  task automatic test_lane_rates();
    int dividers[4] = '{1, 2, 4, 8};
    for (int i = 0; i < 4; i++) begin
      set_rate(dividers[i]);
      repeat (64) @(posedge clk);
      queue_random_reads(0, 30, 31, 16);
      queue_random_reads(1, 30, 31, 16);
      drain(DRAIN_TIMEOUT);
      $display("lane rate %0d Mb/s passed", 2048 / dividers[i]);
    end
  endtask

  task automatic test_lane_skew();
    queue_random_reads(0, 60, 31, 16);
    queue_random_reads(1, 60, 31, 16);
    drain(DRAIN_TIMEOUT);
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      link_down_both();
      channel_ab.clear_skew();
      channel_ba.clear_skew();
      channel_ab.skew[lane] = 3;
      channel_ba.skew[lane] = 3;
      link_up_both(URA_FEC_SSC3);
      queue_random_reads(0, 6, 15, 8);
      queue_random_reads(1, 6, 15, 8);
      drain(DRAIN_TIMEOUT);
    end
  endtask

  task automatic test_reset_mid_traffic();
    int victim, peer;
    int outstanding_at_reset;
    logic [URA_APB_DATA_BITS-1:0] irq_status;
    longint unsigned slverr_before;
    longint unsigned start;

    set_backpressure(10, 20, 10);
    queue_random_reads(0, 400, 15, 32);
    queue_random_reads(1, 400, 15, 32);
    repeat ($urandom_range(300, 1500)) @(posedge clk);

    // Reset one adapter with its own host and memory
    victim = int'($urandom_range(0, 1));
    peer   = 1 - victim;
    @(negedge clk);
    if (victim == 0) rst_n_a = 1'b0;
    else rst_n_b = 1'b0;
    monitor_ab.stop();
    monitor_ba.stop();
    model.flush_side(victim);
    model.host_link_lost(peer);
    model.make_optional();
    if (peer == 0) host_a.drop_commands();
    else host_b.drop_commands();
    outstanding_at_reset = model.host_outstanding(peer);
    slverr_before = model.slverr_reads[peer];
    $display("reset of side %s with %0d reads outstanding at side %s", side_name(victim),
             outstanding_at_reset, side_name(peer));
    repeat ($urandom_range(5, 40)) @(posedge clk);

    // A read in the first cycle after reset meets a link that is DOWN
    @(negedge clk);
    if (victim == 0) begin
      host_a.link_down = 1;
      host_a.arm_exit_read(make_read(-1, -1, -1, -1));
    end else begin
      host_b.link_down = 1;
      host_b.arm_exit_read(make_read(-1, -1, -1, -1));
    end
    @(negedge clk);
    if (victim == 0) rst_n_a = 1'b1;
    else rst_n_b = 1'b1;

    // The peer completes its outstanding reads with SLVERR once its link is DOWN.
    // We poll its state while it drains, and an OKAY beat seen a few cycles
    // after the poll read DOWN fails the test.
    start = cycle;
    fork
      begin
        while (!all_idle()) begin
          if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
            string state;
            state = $sformatf(
                "after the reset of side %s: reads outstanding at host A %0d, host B %0d",
                side_name(
                    victim
                ),
                model.host_outstanding(
                    0
                ),
                model.host_outstanding(
                    1
                )
            );
            tb_fail({state, link_summary()});
          end
          @(posedge clk);
        end
      end
      begin
        if (peer == 0) firmware_a.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
        else firmware_b.wait_state(URA_LINK_DOWN, BRINGUP_TIMEOUT);
        model.okay_deadline[peer] = cycle + 2;
      end
    join
    model.okay_deadline[peer] = '1;
    if (peer == 0) firmware_a.apb_read(REG_IRQ_STATUS, irq_status);
    else firmware_b.apb_read(REG_IRQ_STATUS, irq_status);
    if (!irq_status[1]) begin
      tb_fail($sformatf("side %s reads DOWN but IRQ_STATUS.LINK_DOWN is clear", side_name(peer)));
    end
    if (outstanding_at_reset > 0 && model.slverr_reads[peer] == slverr_before) begin
      tb_fail($sformatf(
              "host %s had %0d reads outstanding at the peer reset and saw no SLVERR",
              side_name(
                  peer
              ),
              outstanding_at_reset
              ));
    end

    // Back up, with traffic both ways
    model.flush_wire();
    model.flush_manager();
    host_a.link_down = 0;
    host_b.link_down = 0;
    model.host_link_back(peer);
    link_up_both(URA_FEC_SSC3);
    queue_random_reads(0, 150, 15, 32);
    queue_random_reads(1, 150, 15, 32);
    drain(DRAIN_TIMEOUT);
  endtask

  task automatic test_latency();
    longint unsigned tx_cycles, rx_cycles, arrival;
    int worst_tx, worst_rx;
    worst_tx = 0;
    worst_rx = 0;
    // Random moments first, then requests timed to meet a marker beat
    for (int probe = 0; probe < 16; probe++) begin
      int side;
      int lead;
      side = probe % 2;
      repeat ($urandom_range(100, 700)) @(posedge clk);
      if (probe >= 4) begin
        lead = DEFAULT_MARKER_INTERVAL - 2 - (probe - 4) / 2;
        if (side == 0) wait (monitor_ab.period_beat == lead);
        else wait (monitor_ba.period_beat == lead);
      end
      flit_check[side].probe_armed = 1;
      flit_check[side].probe_hit   = 0;
      if (side == 0) begin
        host_a.probe_cycle = 0;
        host_a.probe_armed = 1;
        channel_ab.record_arrival = 1;
        memory_b.probe_cycle = 0;
        memory_b.probe_armed = 1;
      end else begin
        host_b.probe_cycle = 0;
        host_b.probe_armed = 1;
        channel_ba.record_arrival = 1;
        memory_a.probe_cycle = 0;
        memory_a.probe_armed = 1;
      end
      queue_read(side, make_read(int'(BURST_INCR), 0, 4, int'($urandom_range(0, 255))));
      drain(DRAIN_TIMEOUT);
      if (!flit_check[side].probe_hit) tb_fail("latency probe saw no AR slot on the lanes");
      if (side == 0) begin
        tx_cycles = flit_check[0].probe_cycle - host_a.probe_cycle;
        arrival = channel_ab.arrival_of(flit_check[0].probe_beat);
        rx_cycles = memory_b.probe_cycle - arrival;
        host_a.probe_armed = 0;
        memory_b.probe_armed = 0;
        channel_ab.record_arrival = 0;
      end else begin
        tx_cycles = flit_check[1].probe_cycle - host_b.probe_cycle;
        arrival = channel_ba.arrival_of(flit_check[1].probe_beat);
        rx_cycles = memory_a.probe_cycle - arrival;
        host_b.probe_armed = 0;
        memory_a.probe_armed = 0;
        channel_ba.record_arrival = 0;
      end
      flit_check[side].probe_armed = 0;
      $display(
          "latency %s->%s: s_axi_arvalid to PHY %0d cycles (target 6), PHY to m_axi_arvalid %0d cycles (target 8)",
          side_name(side), side_name(1 - side), tx_cycles, rx_cycles);
      $display("METRIC latency_tx_%s%s %0d cycles, target 6", side_name(side), side_name(1 - side),
               tx_cycles);
      $display("METRIC latency_rx_%s%s %0d cycles, target 8", side_name(side), side_name(1 - side),
               rx_cycles);
      if (arrival == 0) tb_fail("latency probe lost the arrival of the AR flit");
      if (int'(tx_cycles) > worst_tx) worst_tx = int'(tx_cycles);
      if (int'(rx_cycles) > worst_rx) worst_rx = int'(rx_cycles);
    end
    if (worst_tx > 6) tb_fail($sformatf("transmit latency %0d cycles, target 6", worst_tx));
    if (worst_rx > 8) tb_fail($sformatf("receive latency %0d cycles, target 8", worst_rx));
  endtask

  // Firmware of one side
  task automatic fw_write(int side, logic [URA_APB_ADDR_BITS-1:0] addr,
                          logic [URA_APB_DATA_BITS-1:0] value);
    if (side == 0) firmware_a.apb_write_ok(addr, value);
    else firmware_b.apb_write_ok(addr, value);
  endtask

  task automatic fw_read(int side, logic [URA_APB_ADDR_BITS-1:0] addr,
                         output logic [URA_APB_DATA_BITS-1:0] value);
    if (side == 0) firmware_a.apb_read(addr, value);
    else firmware_b.apb_read(addr, value);
  endtask

  task automatic write_both(logic [URA_APB_ADDR_BITS-1:0] addr,
                            logic [URA_APB_DATA_BITS-1:0] value);
    fork
      firmware_a.apb_write_ok(addr, value);
      firmware_b.apb_write_ok(addr, value);
    join
  endtask

  task automatic read_counter(int side, int index, output longint unsigned value);
    logic [URA_APB_DATA_BITS-1:0] data;
    fw_read(side, 12'(int'(REG_COUNTERS) + 4 * index), data);
    value = longint'(data);
  endtask

  task automatic wait_until_sent(int dir, int flits, int timeout);
    longint unsigned start;
    start = cycle;
    while (flit_check[dir].data_flits < longint'(flits)) begin
      if (cycle - start > longint'(timeout)) begin
        tb_fail($sformatf(
                "only %0d DATA flits %s->%s after %0d cycles, %0d wanted",
                flit_check[dir].data_flits,
                side_name(
                    dir
                ),
                side_name(
                    1 - dir
                ),
                timeout,
                flits
                ));
      end
      @(posedge clk);
    end
  endtask

  function automatic void aim_channel(int dir, int slot, bit [3:0] types, int seq, int skip,
                                      int every, int count, int bytes[$]);
    if (dir == 0) channel_ab.aim(slot, types, seq, skip, every, count, bytes);
    else channel_ba.aim(slot, types, seq, skip, every, count, bytes);
  endfunction

  function automatic void aims_off();
    channel_ab.aim_off();
    channel_ba.aim_off();
  endfunction

  // Index of the n-th NAK (from 1) with this E sent by side since entry from, or -1
  function automatic int find_nak(int side, int from, int expected, int nth);
    int seen;
    seen = 0;
    for (int i = from; i < flit_check[side].nak_expected.size(); i++) begin
      if (flit_check[side].nak_expected[i] == expected) begin
        seen++;
        if (seen == nth) return i;
      end
    end
    return -1;
  endfunction

  task automatic wait_nak(int side, int from, int expected, int nth, int timeout, output int index);
    longint unsigned start;
    start = cycle;
    index = find_nak(side, from, expected, nth);
    while (index < 0) begin
      if (cycle - start > longint'(timeout)) begin
        tb_fail($sformatf(
                "side %s sent no NAK number %0d for E %0d within %0d cycles%s",
                side_name(
                    side
                ),
                nth,
                expected,
                timeout,
                link_summary()
                ));
      end
      @(posedge clk);
      index = find_nak(side, from, expected, nth);
    end
  endtask

  // Uncorrectable damage patterns: three symbols of way 2, and the CRC bytes
  // (54 and 57 both fall in way 0)
  function automatic void uncorrectable_symbols(output int bytes[$]);
    bytes = '{20, 23, 26};
  endfunction

  function automatic void uncorrectable_crc(output int bytes[$]);
    bytes = '{54, 55, 56, 57};
  endfunction

  task automatic test_ber_1e5();
    longint unsigned counters[SIDES][COUNTERS];
    longint unsigned damaged, dropped, corrections, start;
    longint unsigned ways_min[SIDES], ways_max[SIDES], uncorrectable[SIDES];
    real percent;
    errors_expected = 1;
    set_backpressure(5, 5, 4);
    channel_ab.clear_damage();
    channel_ba.clear_damage();
    channel_ab.start_random_errors(1e-5);
    channel_ba.start_random_errors(1e-5);

    // Reads both ways until enough flits were damaged
    start = cycle;
    while (channel_ab.damaged_flits + channel_ba.damaged_flits < BER_DAMAGED_TARGET) begin
      if (host_a.commands.size() < 40) queue_random_reads(0, 80, 63, 64);
      if (host_b.commands.size() < 40) queue_random_reads(1, 80, 63, 64);
      if (cycle - start > 1_500_000) begin
        tb_fail($sformatf(
                "only %0d damaged flits after %0d cycles",
                channel_ab.damaged_flits + channel_ba.damaged_flits,
                cycle - start
                ));
      end
      repeat (64) @(posedge clk);
    end
    host_a.drop_commands();
    host_b.drop_commands();
    drain(DRAIN_TIMEOUT);
    channel_ab.stop_random_errors();
    channel_ba.stop_random_errors();
    repeat (200) @(posedge clk);

    // Side d receives what channel 1-d damaged
    for (int side = 0; side < SIDES; side++) begin
      for (int i = 0; i < COUNTERS; i++) read_counter(side, i, counters[side][i]);
    end
    ways_min[1] = channel_ab.correctable_ways;
    ways_max[1] = channel_ab.single_symbol_ways + channel_ab.multi_symbol_ways;
    uncorrectable[1] = channel_ab.uncorrectable_flits;
    ways_min[0] = channel_ba.correctable_ways;
    ways_max[0] = channel_ba.single_symbol_ways + channel_ba.multi_symbol_ways;
    uncorrectable[0] = channel_ba.uncorrectable_flits;
    damaged = channel_ab.damaged_flits + channel_ba.damaged_flits;
    dropped = 0;
    for (int side = 0; side < SIDES; side++) begin
      corrections = counters[side][CNT_FEC_CORR_WAY0] + counters[side][CNT_FEC_CORR_WAY0+1] +
          counters[side][CNT_FEC_CORR_WAY0+2];
      dropped += counters[side][CNT_CRC_ERR] + counters[side][CNT_FEC_UNCORR];
      $display(
          "side %s received: damaged flits %0d (NULL %0d DATA %0d DATA_CREDIT %0d NAK %0d), correctable %0d, uncorrectable %0d, ways to correct %0d to %0d; counted corrections %0d, CRC_ERR %0d, FEC_UNCORR %0d, NAK_SENT %0d, FIFO_DROPS %0d",
          side_name(side), side == 0 ? channel_ba.damaged_flits : channel_ab.damaged_flits,
          side == 0 ? channel_ba.damaged_by_type[0] : channel_ab.damaged_by_type[0],
          side == 0 ? channel_ba.damaged_by_type[1] : channel_ab.damaged_by_type[1],
          side == 0 ? channel_ba.damaged_by_type[2] : channel_ab.damaged_by_type[2],
          side == 0 ? channel_ba.damaged_by_type[3] : channel_ab.damaged_by_type[3],
          side == 0 ? channel_ba.correctable_flits : channel_ab.correctable_flits,
          uncorrectable[side], ways_min[side], ways_max[side], corrections,
          counters[side][CNT_CRC_ERR], counters[side][CNT_FEC_UNCORR],
          counters[side][CNT_NAK_SENT], counters[side][CNT_FIFO_DROPS]);
      if (corrections < ways_min[side] || corrections > ways_max[side]) begin
        tb_fail($sformatf(
                "side %s counted %0d FEC corrections, the channel damaged %0d to %0d correctable ways",
                side_name(
                    side
                ),
                corrections,
                ways_min[side],
                ways_max[side]
                ));
      end
      if (counters[side][CNT_CRC_ERR] + counters[side][CNT_FEC_UNCORR] < uncorrectable[side]) begin
        tb_fail($sformatf(
                "side %s counted %0d CRC and FEC failures for %0d uncorrectable flits",
                side_name(
                    side
                ),
                counters[side][CNT_CRC_ERR] + counters[side][CNT_FEC_UNCORR],
                uncorrectable[side]
                ));
      end
    end

    // Every flit dropped for an error is NAKed and replayed
    percent = (dropped >= damaged) ? 0.0 : 100.0 * real'(damaged - dropped) / real'(damaged);
    $display("METRIC ber_corrected_without_replay %0.2f target 99", percent);
    $display("METRIC ber_damaged_flits %0d", damaged);
    if (damaged < 1000) tb_fail($sformatf("only %0d damaged flits, 1000 wanted", damaged));
    if (percent < BER_TARGET_PERCENT) begin
      tb_fail($sformatf(
              "%0.2f%% of %0d damaged flits corrected without replay, target 99%%", percent, damaged
              ));
    end
  endtask

  task automatic test_fec_off_reads();
    logic [URA_APB_DATA_BITS-1:0] status;
    $display("FEC off, CREDIT_INTERVAL %0d", credit_interval_setting);
    for (int side = 0; side < SIDES; side++) begin
      fw_read(side, REG_LINK_STATUS, status);
      if (status[8])
        tb_fail($sformatf(
                "side %s LINK_STATUS.FEC reads 1 after link-up with FEC off", side_name(side)));
    end
    set_backpressure(10, 10, 5);
    queue_random_reads(0, 400, 63, 64);
    queue_random_reads(1, 400, 63, 64);
    drain(DRAIN_TIMEOUT);

    // Through DOWN to FEC on and back
    link_down_both();
    link_up_both(URA_FEC_SSC3);
    queue_random_reads(0, 60, 31, 16);
    queue_random_reads(1, 60, 31, 16);
    drain(DRAIN_TIMEOUT);
    link_down_both();
    link_up_both(URA_FEC_NONE);
    queue_random_reads(0, 150, 63, 64);
    queue_random_reads(1, 150, 63, 64);
    drain(DRAIN_TIMEOUT);
  endtask

  // Returns the DATA flit A->B that B NAKs while A holds 63 unacknowledged
  // flits. Memory A answers slowly, so most A->B flits carry a single R slot
  // and the R and AR credits cover a whole window.
  task automatic full_window_nak(int wrap_from, int second_offset, output int target,
                                 output int window, output int nak_index);
    int bytes[$];
    int from;
    memory_a.r_gap_percent = 75;
    host_a.ar_gap_percent  = 85;
    for (int i = 0; i < 40; i++) queue_read(1, make_read(int'(BURST_INCR), 63, 4, i % 8));
    for (int i = 0; i < 200; i++) queue_read(0, make_read(int'(BURST_INCR), 0, 4, i % 16));
    wait_until_sent(0, 64, 200_000);
    while (!(flit_check[0].next_seq >= wrap_from && flit_check[0].next_seq < wrap_from + 16)) begin
      @(posedge clk);
    end
    target = (flit_check[0].next_seq + 2) % 256;
    from   = flit_check[1].nak_expected.size();

    // Drop the target flit and lose the first NAK for it
    uncorrectable_symbols(bytes);
    aim_channel(0, 0, AIM_DATA, target, 0, 1, 1, bytes);
    if (second_offset > 0)
      aim_channel(0, 1, AIM_DATA, (target + second_offset) % 256, 1, 1, 1, bytes);
    uncorrectable_crc(bytes);
    aim_channel(1, 0, AIM_NAK, target, 0, 1, 1, bytes);
    wait_nak(1, from, target, 2, 20_000, nak_index);
    window = flit_check[1].nak_window[nak_index];
    $display("B NAKs %0d a second time with %0d flits unacknowledged at A", target, window);
  endtask

  task automatic test_nak_oldest_wrap();
    int target, window, nak_index;
    longint unsigned replays;
    errors_expected = 1;
    write_both(REG_ACK_TIMEOUT, 32'd60000);
    full_window_nak(196, 0, target, window, nak_index);
    if (window != int'(URA_MAX_UNACKED)) begin
      tb_fail($sformatf(
              "NAK for %0d met %0d unacknowledged flits at A, the stimulus wants %0d",
              target,
              window,
              URA_MAX_UNACKED
              ));
    end
    if (target + window <= 256) begin
      tb_fail($sformatf("window %0d from %0d does not wrap past 255", window, target));
    end
    aims_off();
    drain(DRAIN_TIMEOUT);
    if (find_nak(1, 0, target, 2) < 0 || flit_check[0].seq_sends[target] < 2) begin
      tb_fail($sformatf("flit %0d was not replayed after the NAK", target));
    end
    read_counter(0, CNT_REPLAYS, replays);
    if (replays == 0) tb_fail("side A counted no replay");
  endtask

  task automatic test_corrupt_null_nak();
    int bytes_symbols[$], bytes_crc[$], bytes_data[$];
    errors_expected = 1;
    write_both(REG_NAK_TIMEOUT, 32'd200);
    uncorrectable_symbols(bytes_symbols);
    uncorrectable_crc(bytes_crc);
    bytes_data = '{30, 33};
    set_backpressure(30, 30, 10);
    for (int round = 0; round < 2; round++) begin
      queue_random_reads(0, 200, 31, 32);
      queue_random_reads(1, 200, 31, 32);

      // NULL flits, the NAKs that DATA losses cause, and the NAK repeats
      for (int dir = 0; dir < SIDES; dir++) begin
        if (round == 0) begin
          aim_channel(dir, 0, AIM_NULL, -1, 3, 4, 40, bytes_symbols);
          aim_channel(dir, 1, AIM_NAK, -1, 0, 1, 8, bytes_crc);
        end else begin
          aim_channel(dir, 0, AIM_NULL, -1, 3, 4, 40, bytes_crc);
          aim_channel(dir, 1, AIM_NAK, -1, 0, 1, 8, bytes_symbols);
        end
        aim_channel(dir, 2, AIM_DATA, -1, 20, 40, 12, bytes_data);
      end
      drain(DRAIN_TIMEOUT);
      aims_off();
      repeat (500) @(posedge clk);
    end
    for (int dir = 0; dir < SIDES; dir++) begin
      longint unsigned null_hits, nak_hits;
      null_hits = dir == 0 ? channel_ab.aimed_by_type[URA_FLIT_NULL] :
          channel_ba.aimed_by_type[URA_FLIT_NULL];
      nak_hits = dir == 0 ? channel_ab.aimed_by_type[URA_FLIT_NAK] :
          channel_ba.aimed_by_type[URA_FLIT_NAK];
      $display("direction %s->%s: corrupted %0d NULL and %0d NAK flits", side_name(dir), side_name(
               1 - dir), null_hits, nak_hits);
      if (null_hits < 20 || nak_hits < 2) begin
        tb_fail($sformatf(
                "stimulus corrupted only %0d NULL and %0d NAK flits %s->%s",
                null_hits,
                nak_hits,
                side_name(
                    dir
                ),
                side_name(
                    1 - dir
                )
                ));
      end
    end
  endtask

  task automatic test_replay_timeout();
    int bytes[$], nak_bytes[$];
    longint unsigned timeouts_before[SIDES], timeouts_after;
    errors_expected = 1;
    write_both(REG_ACK_TIMEOUT, 32'd300);
    uncorrectable_symbols(bytes);
    uncorrectable_crc(nak_bytes);
    for (int side = 0; side < SIDES; side++)
      read_counter(side, CNT_ACK_TIMEOUTS, timeouts_before[side]);
    for (int round = 0; round < 6; round++) begin
      int side, target;
      side = round % 2;
      repeat ($urandom_range(50, 400)) @(posedge clk);
      target = flit_check[side].next_seq;

      // The only DATA flit of the round and every NAK for it are lost
      aim_channel(side, 0, AIM_DATA, target, 0, 1, 1, bytes);
      aim_channel(1 - side, 0, AIM_NAK, target, 0, 1, 1000, nak_bytes);
      queue_read(side, make_read(int'(BURST_INCR), 0, 4, -1));
      drain(DRAIN_TIMEOUT);
      aims_off();
      if (flit_check[side].seq_sends[target] < 2) begin
        tb_fail($sformatf("flit %0d from %s was never replayed", target, side_name(side)));
      end
      read_counter(side, CNT_ACK_TIMEOUTS, timeouts_after);
      if (timeouts_after == timeouts_before[side]) begin
        tb_fail($sformatf("side %s counted no ACK timeout for flit %0d", side_name(side), target));
      end
      timeouts_before[side] = timeouts_after;
    end
  endtask

  task automatic test_nak_during_replay();
    int target, window, nak_index, second, restart;
    errors_expected = 1;
    write_both(REG_ACK_TIMEOUT, 32'd60000);

    // Lose the replay of the sixth flit of the window as well
    full_window_nak(int'($urandom_range(0, 200)), 5, target, window, nak_index);
    second = (target + 5) % 256;
    wait_nak(1, 0, second, 1, 20_000, nak_index);
    aims_off();
    drain(DRAIN_TIMEOUT);

    // The second NAK restarts the replay before it reaches the end of the window
    restart = -1;
    foreach (flit_check[0].replay_start_seq[i]) begin
      if (flit_check[0].replay_start_seq[i] == second) restart = i;
    end
    if (restart < 0) tb_fail($sformatf("no replay restarted from %0d", second));
    if (flit_check[0].replay_start_prev[restart] < 0) begin
      tb_fail($sformatf("the replay from %0d started after new data, not during a replay", second));
    end
    if (flit_check[0].replay_start_prev[restart] == (target + window - 1) % 256) begin
      tb_fail($sformatf("the replay from %0d started only after the first replay ended", second));
    end
    $display("replay from %0d restarted from %0d after flit %0d, window end %0d", target, second,
             flit_check[0].replay_start_prev[restart], (target + window - 1) % 256);
  endtask

  task automatic test_ack_wrap_one_way();
    longint unsigned reverse_data, forward_start, start;
    int first, bytes[$];
    errors_expected = 1;

    // Long reads from host B, so only R data flows A->B and only NULL flits return
    for (int i = 0; i < 5; i++) queue_read(1, make_read(int'(BURST_INCR), 255, 4, i));
    start = cycle;
    while (memory_a.ar_count < 5) begin
      if (cycle - start > 10_000) tb_fail("the long reads never reached memory A");
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    reverse_data  = flit_check[1].data_flits;
    forward_start = flit_check[0].data_flits;
    drain(DRAIN_TIMEOUT);
    if (flit_check[1].data_flits != reverse_data) begin
      tb_fail($sformatf(
              "B sent %0d DATA flits in the one-way phase", flit_check[1].data_flits - reverse_data
              ));
    end
    if (flit_check[0].data_flits - forward_start <= 300) begin
      tb_fail(
          $sformatf(
          "only %0d DATA flits A->B in the one-way phase", flit_check[0].data_flits - forward_start
          ));
    end
    $display("one-way phase: %0d DATA flits A->B, none B->A",
             flit_check[0].data_flits - forward_start);

    // Reverse burst with its oldest flits and their first replays lost
    first = flit_check[1].next_seq;
    uncorrectable_symbols(bytes);
    aim_channel(1, 0, AIM_DATA, first, 0, 1, 2, bytes);
    aim_channel(1, 1, AIM_DATA, (first + 1) % 256, 1, 1, 1, bytes);
    aim_channel(1, 2, AIM_DATA, (first + 2) % 256, 0, 1, 1, bytes);
    for (int i = 0; i < 5; i++) queue_read(0, make_read(int'(BURST_INCR), 255, 4, i));
    queue_random_reads(1, 40, 15, 8);
    drain(DRAIN_TIMEOUT);
    aims_off();
    if (flit_check[1].seq_sends[first] < 3 || flit_check[1].seq_sends[(first+1)%256] < 3) begin
      tb_fail($sformatf("flits %0d and %0d B->A were not replayed twice", first, (first + 1) % 256
              ));
    end
  endtask

  // One side drops the link while the other keeps its state. A hard reset
  // takes the side's host and memory with it.
  task automatic drop_one_side(int victim, bit hard_reset);
    int peer;
    longint unsigned start;
    ura_link_state_e victim_state;
    peer = 1 - victim;
    host_a.drop_commands();
    host_b.drop_commands();
    if (!hard_reset) begin
      while (host_a.arvalid || host_b.arvalid) @(posedge clk);
    end
    monitor_ab.stop();
    monitor_ba.stop();
    if (hard_reset) begin
      @(negedge clk);
      if (victim == 0) rst_n_a = 1'b0;
      else rst_n_b = 1'b0;
      model.flush_side(victim);
    end else begin
      model.host_link_lost(victim);
    end
    model.host_link_lost(peer);
    model.make_optional();
    host_a.drop_commands();
    host_b.drop_commands();
    if (hard_reset) begin
      repeat ($urandom_range(5, 40)) @(posedge clk);
      @(negedge clk);
      if (victim == 0) rst_n_a = 1'b1;
      else rst_n_b = 1'b1;
      repeat (4) @(posedge clk);
    end else begin
      // Down and straight back up, with no access between the two writes
      if (victim == 0) begin
        firmware_a.ura_link_down();
        firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
        firmware_a.link_state(victim_state);
      end else begin
        firmware_b.ura_link_down();
        firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
        firmware_b.link_state(victim_state);
      end
      $display("side %s reads state %0d after the link-down and link-up requests", side_name(victim
               ), victim_state);
    end

    // The peer must see the markers stop and go DOWN
    start = cycle;
    forever begin
      ura_link_state_e states[SIDES];
      firmware_a.link_state(states[0]);
      firmware_b.link_state(states[1]);
      if (states[peer] == URA_LINK_DOWN) break;
      if (cycle - start > longint'(BRINGUP_TIMEOUT)) begin
        tb_fail($sformatf(
                "side %s stays in state %0d for %0d cycles while side %s is in state %0d",
                side_name(
                    peer
                ),
                states[peer],
                cycle - start,
                side_name(
                    victim
                ),
                states[victim]
                ));
      end
      repeat (64) @(posedge clk);
    end

    // Responses the managers dropped leave wire expectations behind
    start = cycle;
    while (!all_idle()) begin
      if (cycle - start > longint'(DRAIN_TIMEOUT)) begin
        tb_fail({
                $sformatf(
                    "reads outstanding at host A %0d, host B %0d after the link dropped",
                    model.host_outstanding(
                        0
                    ),
                    model.host_outstanding(
                        1
                    )
                ),
                link_summary()
                });
      end
      @(posedge clk);
    end
    model.flush_wire();
    model.flush_manager();
    model.host_link_back(0);
    model.host_link_back(1);
    aims_off();
    if (hard_reset) begin
      link_up_both(URA_FEC_SSC3);
    end else begin
      if (peer == 0) firmware_a.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      else firmware_b.ura_link_up(16, 2'b11, URA_FEC_SSC3);
      wait_active(URA_FEC_SSC3);
    end
  endtask

  // The first DATA flit after a fresh start is new data numbered 0
  task automatic check_fresh_traffic(string label);
    queue_random_reads(0, 40, 15, 16);
    queue_random_reads(1, 40, 15, 16);
    drain(DRAIN_TIMEOUT);
    for (int d = 0; d < SIDES; d++) begin
      if (flit_check[d].first_data_seq != 0) begin
        tb_fail($sformatf(
                "%s: first DATA flit %s->%s after link-up has sequence number %0d",
                label,
                side_name(
                    d
                ),
                side_name(
                    1 - d
                ),
                flit_check[d].first_data_seq
                ));
      end
    end
  endtask

  task automatic test_fresh_start_reset();
    int bytes[$], nak_bytes[$], victim;
    longint unsigned start, memory_ars;
    errors_expected = 1;
    uncorrectable_symbols(bytes);
    uncorrectable_crc(nak_bytes);

    // A's DATA 0 reached B, then A is reset alone
    memory_b.max_delay = 300;
    queue_read(0, make_read(int'(BURST_INCR), 3, 4, -1));
    start = cycle;
    while (memory_b.ar_count == 0) begin
      if (cycle - start > 10_000) tb_fail("the first read never reached memory B");
      @(posedge clk);
    end
    drop_one_side(0, 1);
    memory_b.max_delay = 0;
    check_fresh_traffic("reset of A after B took DATA 0");

    // A's DATA 0 and every NAK for it are lost, A replays it, then B is reset alone
    link_down_both();
    link_up_both(URA_FEC_SSC3);
    memory_ars = memory_b.ar_count;
    write_both(REG_ACK_TIMEOUT, 32'd150);
    aim_channel(0, 0, AIM_DATA, 0, 0, 1, 1000, bytes);
    aim_channel(1, 0, AIM_NAK, 0, 0, 1, 1000, nak_bytes);
    queue_read(0, make_read(int'(BURST_INCR), 3, 4, -1));
    start = cycle;
    while (flit_check[0].seq_sends[0] < 3) begin
      if (cycle - start > 10_000) tb_fail("A did not replay its lost DATA 0");
      @(posedge clk);
    end
    drop_one_side(1, 1);
    write_both(REG_ACK_TIMEOUT, 32'd4096);
    if (memory_b.ar_count != memory_ars) tb_fail("memory B took the AR of the lost flit");
    check_fresh_traffic("reset of B while A replayed DATA 0");

    // Reset in mid-traffic
    victim = int'($urandom_range(0, 1));
    queue_random_reads(0, 200, 15, 32);
    queue_random_reads(1, 200, 15, 32);
    repeat ($urandom_range(300, 1200)) @(posedge clk);
    $display("reset of side %s alone in mid-traffic", side_name(victim));
    drop_one_side(victim, 1);
    check_fresh_traffic("reset in mid-traffic");

    // Link down and straight back up on one side in mid-traffic
    victim = int'($urandom_range(0, 1));
    set_backpressure(10, 20, 10);
    queue_random_reads(0, 200, 15, 32);
    queue_random_reads(1, 200, 15, 32);
    repeat ($urandom_range(300, 1200)) @(posedge clk);
    $display("link down and up on side %s alone", side_name(victim));
    drop_one_side(victim, 0);
    set_backpressure(0, 0, 0);
    check_fresh_traffic("link down and up on one side");
  endtask

  task automatic test_marker_lookalike();
    logic [URA_APB_DATA_BITS-1:0] value;
    int rounds;
    int rate_dividers[3] = '{1, 4, 2};
    lookalike_data = 1;
    rounds = 0;
    while (!(monitor_ab.lookalikes_everywhere(
        URA_PAYLOAD_FEC_BYTES
    ) && monitor_ba.lookalikes_everywhere(
        URA_PAYLOAD_FEC_BYTES
    ))) begin
      if (rounds == 40) tb_fail("lane protocol words did not reach every lane in 40 rounds");

      // At full rate each flit carries about one R slot, always at the same
      // offsets, so slower lanes are needed to pack slots at every offset
      set_rate(rate_dividers[rounds%3]);
      repeat (64) @(posedge clk);
      for (int side = 0; side < SIDES; side++) begin
        for (int i = 0; i < 60; i++) begin
          ura_addr_rec_t rec;
          rec = make_read(int'(BURST_INCR), int'($urandom_range(0, 31)), 4, -1);
          rec.addr[63:32] = LOOKALIKE_PAGE;
          queue_read(side, rec);
        end
      end
      drain(DRAIN_TIMEOUT);
      rounds++;
    end
    for (int k = 0; k < LOOKALIKE_KINDS; k++) begin
      string text;
      text = "";
      for (int l = 0; l < URA_NUM_LANES; l++) begin
        text = {
          text, $sformatf(" %0d/%0d", monitor_ab.lookalikes[k][l], monitor_ba.lookalikes[k][l])
        };
      end
      $display("lookalike kind %0d by lane, A->B/B->A:%s", k, text);
    end
    $display("lookalike coverage complete after %0d rounds", rounds);

    // Still ACTIVE, never left it, no marker errors
    for (int side = 0; side < SIDES; side++) begin
      fw_read(side, REG_LINK_STATUS, value);
      if (value[2:0] != 3'(URA_LINK_ACTIVE)) begin
        tb_fail($sformatf(
                "side %s is in state %0d after the lookalike reads", side_name(side), value[2:0]));
      end
      fw_read(side, REG_IRQ_STATUS, value);
      if (value[1] || value[3]) begin
        tb_fail($sformatf(
                "side %s IRQ_STATUS %02x shows a link drop or recovery", side_name(side), value));
      end
      for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
        fw_read(side, 12'(12'h0C8 + 4 * l), value);
        if (value != 0) begin
          tb_fail($sformatf("side %s LANE_MARKER_ERR[%0d] is %0d", side_name(side), l, value));
        end
      end
    end
  endtask

  // Test selection
  initial begin
    int seed_value;
    ura_fec_e first_fec;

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
    if (!(test_name inside {"read_single", "read_burst_lengths", "read_burst_types",
                            "read_many_ids", "read_random_backpressure", "read_both_directions",
                            "lane_rates", "lane_skew", "reset_mid_traffic", "latency", "ber_1e5",
                            "fec_off_reads", "nak_oldest_wrap", "corrupt_null_nak",
                            "replay_timeout", "nak_during_replay", "ack_wrap_one_way",
                            "fresh_start_reset", "marker_lookalike"})) begin
      tb_fail($sformatf("unknown test %s", test_name));
    end
    channel_ab.randomize_skew();
    channel_ba.randomize_skew();
    if (test_name != "lane_skew") begin
      channel_ab.clear_skew();
      channel_ba.clear_skew();
    end
    if (test_name == "lane_rates") set_rate(1 << $urandom_range(0, 3));
    if (test_name == "lane_skew" || test_name == "reset_mid_traffic") watchdog_limit = 4_000_000;

    if (test_name inside {"ber_1e5", "fresh_start_reset"}) watchdog_limit = 4_000_000;
    first_fec = URA_FEC_SSC3;
    if (test_name == "fec_off_reads") begin
      first_fec = URA_FEC_NONE;
      credit_interval_setting = int'($urandom_range(4, 31));
    end

    reset_all();
    link_up_both(first_fec);
    case (test_name)
      "read_single": test_read_single();
      "read_burst_lengths": test_read_burst_lengths();
      "read_burst_types": test_read_burst_types();
      "read_many_ids": test_read_many_ids();
      "read_random_backpressure": test_read_random_backpressure();
      "read_both_directions": test_read_both_directions();
      "lane_rates": test_lane_rates();
      "lane_skew": test_lane_skew();
      "reset_mid_traffic": test_reset_mid_traffic();
      "latency": test_latency();
      "ber_1e5": test_ber_1e5();
      "fec_off_reads": test_fec_off_reads();
      "nak_oldest_wrap": test_nak_oldest_wrap();
      "corrupt_null_nak": test_corrupt_null_nak();
      "replay_timeout": test_replay_timeout();
      "nak_during_replay": test_nak_during_replay();
      "ack_wrap_one_way": test_ack_wrap_one_way();
      "fresh_start_reset": test_fresh_start_reset();
      "marker_lookalike": test_marker_lookalike();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    finish_pass();
  end

endmodule
