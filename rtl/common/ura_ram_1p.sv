// Single-port RAM wrapper: behavioural array, or SG13G2 64x64 macros
module ura_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic en,
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

`ifdef URA_SRAM_MACROS
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACROS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;

  logic [MACROS*MACRO_BITS-1:0] wr_data_padded;
  /* verilator lint_off UNUSEDSIGNAL */  // padding bits above WIDTH are never read
  logic [MACROS*MACRO_BITS-1:0] rd_data_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_data_padded = {{(MACROS * MACRO_BITS - WIDTH) {1'b0}}, wr_data};
  assign rd_data = rd_data_padded[WIDTH-1:0];

  // Tiles of 64 words by 64 bits; BIST ports are tied off
  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(en),
        .A_WEN(en && wr_en),
        .A_REN(en && !wr_en),
        .A_ADDR(addr),
        .A_DIN(wr_data_padded[m*MACRO_BITS+:MACRO_BITS]),
        .A_DLY(1'b1),
        .A_DOUT(rd_data_padded[m*MACRO_BITS+:MACRO_BITS]),
        .A_BM({MACRO_BITS{1'b1}}),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (wr_en) begin
        mem_q[addr] <= wr_data;
      end else begin
        rd_data <= mem_q[addr];
      end
    end
  end
`endif

endmodule
