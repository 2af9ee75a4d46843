// Reset check of the synthesized ura_top netlist, from an all-X start
`timescale 1ns / 10ps

module tb_gls_reset;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;
  localparam int SETTLE_CYCLES = 2;
  localparam int PHY_BITS = ura_pkg::URA_NUM_PHY_LANES * ura_pkg::URA_LANE_BITS;

  logic clk = 1'b0;
  logic rst_n;
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  // Control outputs
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rvalid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axis_tready;
  wire m_axis_tvalid;
  wire msg_in_ready;
  wire msg_out_valid;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire [ura_pkg::URA_NUM_PHY_LANES*ura_pkg::URA_LANE_BITS-1:0] phy_tx_data;

  // Data outputs, reported but not required to be known
  wire [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire [ura_pkg::URA_AXI_ID_BITS-1:0] s_axi_rid;
  wire [ura_pkg::URA_AXI_DATA_BITS-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_awid;
  wire [ura_pkg::URA_AXI_ADDR_BITS-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire [3:0] m_axi_awregion;
  wire [ura_pkg::URA_AXI_DATA_BITS-1:0] m_axi_wdata;
  wire [ura_pkg::URA_AXI_STRB_BITS-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire [ura_pkg::URA_AXI_ID_BITS-1:0] m_axi_arid;
  wire [ura_pkg::URA_AXI_ADDR_BITS-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire [3:0] m_axi_arregion;
  wire [ura_pkg::URA_STRM_DATA_BITS-1:0] m_axis_tdata;
  wire [ura_pkg::URA_STRM_KEEP_BITS-1:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [ura_pkg::URA_STRM_USER_BITS-1:0] m_axis_tuser;
  wire [ura_pkg::URA_MSG_BITS-1:0] msg_out_data;
  wire [ura_pkg::URA_APB_DATA_BITS-1:0] apb_prdata;

  // Every input is held at zero and every ready input at one
  ura_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid('0),
      .s_axi_awaddr('0),
      .s_axi_awlen('0),
      .s_axi_awsize('0),
      .s_axi_awburst('0),
      .s_axi_awlock('0),
      .s_axi_awcache('0),
      .s_axi_awprot('0),
      .s_axi_awqos('0),
      .s_axi_awregion('0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata('0),
      .s_axi_wstrb('0),
      .s_axi_wlast(1'b0),
      .s_axi_wvalid(1'b0),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(1'b1),
      .s_axi_arid('0),
      .s_axi_araddr('0),
      .s_axi_arlen('0),
      .s_axi_arsize('0),
      .s_axi_arburst('0),
      .s_axi_arlock('0),
      .s_axi_arcache('0),
      .s_axi_arprot('0),
      .s_axi_arqos('0),
      .s_axi_arregion('0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(1'b1),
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
      .m_axi_awready(1'b1),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b1),
      .m_axi_bid('0),
      .m_axi_bresp('0),
      .m_axi_bvalid(1'b0),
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
      .m_axi_arready(1'b1),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp('0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata('0),
      .s_axis_tkeep('0),
      .s_axis_tlast(1'b0),
      .s_axis_tuser('0),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .msg_in_valid(1'b0),
      .msg_in_ready(msg_in_ready),
      .msg_in_data('0),
      .msg_out_valid(msg_out_valid),
      .msg_out_ready(1'b1),
      .msg_out_data(msg_out_data),
      .apb_paddr('0),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite(1'b0),
      .apb_pwdata('0),
      .apb_pstrb('0),
      .apb_pprot('0),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .phy_tx_data(phy_tx_data),
      .phy_tx_ready(1'b1),
      .phy_rx_data('0),
      .phy_rx_valid('0),
      .irq(irq)
  );

  always #7.8125 clk = ~clk;

  task automatic check(input string name, input logic [PHY_BITS-1:0] value, input int width);
    checks++;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        errors++;
        if (errors <= 20) begin
          $display("cycle %0d: %s[%0d] is %b", cycle, name, bit_index, value[bit_index]);
        end
        break;
      end
    end
  endtask

  // Sampled just before the rising edge
  always @(negedge clk) begin
    if (rst_n && cycle >= RESET_CYCLES + SETTLE_CYCLES) begin
      check("s_axi_awready", s_axi_awready, 1);
      check("s_axi_wready", s_axi_wready, 1);
      check("s_axi_bvalid", s_axi_bvalid, 1);
      check("s_axi_arready", s_axi_arready, 1);
      check("s_axi_rvalid", s_axi_rvalid, 1);
      check("m_axi_awvalid", m_axi_awvalid, 1);
      check("m_axi_wvalid", m_axi_wvalid, 1);
      check("m_axi_bready", m_axi_bready, 1);
      check("m_axi_arvalid", m_axi_arvalid, 1);
      check("m_axi_rready", m_axi_rready, 1);
      check("s_axis_tready", s_axis_tready, 1);
      check("m_axis_tvalid", m_axis_tvalid, 1);
      check("msg_in_ready", msg_in_ready, 1);
      check("msg_out_valid", msg_out_valid, 1);
      check("apb_pready", apb_pready, 1);
      check("apb_pslverr", apb_pslverr, 1);
      check("irq", irq, 1);
      check("phy_tx_data", phy_tx_data, PHY_BITS);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // With +no_reset the flops never leave X, and the check must fail
  initial begin
    rst_n = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);

    // Data outputs may carry X from the unwritten SRAMs, so they are listed only
    $display("data outputs with X or Z bits at the end: %s%s%s%s%s",
             ^s_axi_rdata === 1'bx ? "s_axi_rdata " : "",
             ^m_axi_wdata === 1'bx ? "m_axi_wdata " : "",
             ^m_axis_tdata === 1'bx ? "m_axis_tdata " : "",
             ^msg_out_data === 1'bx ? "msg_out_data " : "",
             ^apb_prdata === 1'bx ? "apb_prdata" : "");
    if (errors == 0) begin
      $display("PASS: %0d output checks over %0d cycles after reset, none unknown", checks,
               RUN_CYCLES - SETTLE_CYCLES);
    end else begin
      $display("FAIL: %0d of %0d output checks found X or Z", errors, checks);
    end
    $finish;
  end

endmodule
