// Reset check of a synthesized or laid-out ura_rty netlist, from an all-X start
`timescale 1ns / 10ps

module tb_gls_reset_rty;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;
  localparam int SETTLE_CYCLES = 2;
  localparam int WIDE = 1024;

  logic clk = 1'b0;
  logic rst_n;
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  wire rty_fmt_take_t3;
  wire rty_fmt_credit_due;
  wire rty_lan_valid_t3;
  wire [$bits(ura_pkg::ura_flit_t)-1:0] rty_itg_flit_t3;
  wire rty_prs_valid_r4;
  wire [$bits(ura_pkg::ura_payload_t)-1:0] rty_prs_payload_r4;
  wire rty_prs_credit_r4;
  wire rty_vc_credit_valid_r4;
  wire [$bits(ura_pkg::ura_credit_blk_t)-1:0] rty_vc_credit_blk_r4;
  wire [ura_pkg::URA_SEQ_BITS-1:0] rty_lan_rx_expected;
  wire rty_lan_peer_ok;
  wire [$bits(ura_pkg::ura_rty_evt_t)-1:0] rty_csr_evt;

  // Inputs at zero, with the lanes active and every ready input at one
  ura_rty dut (
      .clk(clk),
      .rst_n(rst_n),
      .fmt_rty_valid_t3(1'b0),
      .fmt_rty_payload_t3('0),
      .fmt_rty_credit_t3(1'b0),
      .rty_fmt_take_t3(rty_fmt_take_t3),
      .rty_fmt_credit_due(rty_fmt_credit_due),
      .rty_lan_valid_t3(rty_lan_valid_t3),
      .rty_itg_flit_t3(rty_itg_flit_t3),
      .lan_rty_ready_t3(1'b1),
      .itg_rty_valid_r4(1'b0),
      .itg_rty_flit_r4('0),
      .itg_rty_ok_r4(1'b0),
      .rty_prs_valid_r4(rty_prs_valid_r4),
      .rty_prs_payload_r4(rty_prs_payload_r4),
      .rty_prs_credit_r4(rty_prs_credit_r4),
      .prs_rty_room_r4(1'b1),
      .rty_vc_credit_valid_r4(rty_vc_credit_valid_r4),
      .rty_vc_credit_blk_r4(rty_vc_credit_blk_r4),
      .vc_rty_freed('0),
      .rty_lan_rx_expected(rty_lan_rx_expected),
      .lan_rty_peer_expected('0),
      .lan_rty_peer_valid(1'b0),
      .rty_lan_peer_ok(rty_lan_peer_ok),
      .csr_all_cfg('0),
      .lan_all_fec_mode('0),
      .lan_all_active(1'b1),
      .lan_all_down(1'b0),
      .rty_csr_evt(rty_csr_evt)
  );

  always #7.8125 clk = ~clk;

  task automatic check(input string name, input logic [WIDE-1:0] value, input int width);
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
      check("rty_fmt_take_t3", rty_fmt_take_t3, 1);
      check("rty_fmt_credit_due", rty_fmt_credit_due, 1);
      check("rty_lan_valid_t3", rty_lan_valid_t3, 1);
      check("rty_prs_valid_r4", rty_prs_valid_r4, 1);
      check("rty_prs_credit_r4", rty_prs_credit_r4, 1);
      check("rty_vc_credit_valid_r4", rty_vc_credit_valid_r4, 1);
      check("rty_vc_credit_blk_r4", rty_vc_credit_blk_r4, $bits(rty_vc_credit_blk_r4));
      check("rty_lan_rx_expected", rty_lan_rx_expected, $bits(rty_lan_rx_expected));
      check("rty_lan_peer_ok", rty_lan_peer_ok, 1);
      check("rty_csr_evt", rty_csr_evt, $bits(rty_csr_evt));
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

    // The flit and payload may carry X from unwritten SRAM words, so they are listed only
    $display("data outputs with X or Z bits at the end: %s%s",
             ^rty_itg_flit_t3 === 1'bx ? "rty_itg_flit_t3 " : "",
             ^rty_prs_payload_r4 === 1'bx ? "rty_prs_payload_r4" : "");
    if (errors == 0) begin
      $display("PASS: %0d output checks over %0d cycles after reset, none unknown", checks,
               RUN_CYCLES - SETTLE_CYCLES);
    end else begin
      $display("FAIL: %0d of %0d output checks found X or Z", errors, checks);
    end
    $finish;
  end

endmodule
