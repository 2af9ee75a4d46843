// Parser table writes only while the link is DOWN
//
// Every register file input is free. A cycle whose link state is not DOWN
// must leave the table as it was, a table write in it must get PSLVERR, no
// entry ever holds a length base over one payload or a valid channel 7, and
// the marker interval is never zero.
module ura_prt_regs_formal
  import ura_pkg::*;
  import ura_ports_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [URA_APB_ADDR_BITS-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [URA_APB_DATA_BITS-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input ura_lan_status_t lan_csr_status,
    input ura_lan_evt_t lan_csr_evt,
    input ura_itg_evt_t itg_csr_evt,
    input ura_rty_evt_t rty_csr_evt,
    input ura_prs_evt_t prs_csr_evt,
    input ura_vc_evt_t vc_csr_evt,
    input logic [1:0] strm_in_drops,
    input logic [1:0] strm_out_drops,
    input logic strm_out_trunc,
    input logic [1:0] msg_drops
);

  logic apb_pready;
  logic [URA_APB_DATA_BITS-1:0] apb_prdata;
  logic apb_pslverr;
  logic irq;
  ura_csr_cfg_t csr_all_cfg;
  ura_prs_table_t csr_prs_table;
  logic prt_lan_fatal;

  ura_prt_regs dut (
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
      .vc_csr_evt(vc_csr_evt),
      .strm_in_drops(strm_in_drops),
      .strm_out_drops(strm_out_drops),
      .strm_out_trunc(strm_out_trunc),
      .msg_drops(msg_drops)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  // Table and link state of the last cycle
  ura_prs_table_t table_prev_q;
  logic up_prev_q;
  logic link_up;
  logic table_write;

  assign link_up = (lan_csr_status.state != URA_LINK_DOWN);
  assign table_write = apb_psel && apb_penable && apb_pready && apb_pwrite && dut.table_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_prev_q <= 1'b0;
    end else begin
      up_prev_q <= link_up;
    end
  end

  always_ff @(posedge clk) begin
    table_prev_q <= csr_prs_table;
  end

  always_comb begin
    assert (!up_prev_q || (csr_prs_table == table_prev_q));
    assert (!(table_write && link_up) || apb_pslverr);
    for (int entry = 0; entry < URA_PRS_ENTRIES; entry++) begin
      assert (csr_prs_table[entry].len_base <= URA_PRS_LEN_BASE_MAX);
      assert (!csr_prs_table[entry].valid || (csr_prs_table[entry].chan < URA_NUM_CHAN));
    end
    assert (csr_all_cfg.marker_interval != '0);
  end

endmodule
