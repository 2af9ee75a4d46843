// Single-port RAM wrapper: behavioural array, or SG13G2 64x64 macros
module ura_ram_1p #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    /* verilator lint_off UNUSEDSIGNAL */  // the behavioural array has no reset
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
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

  logic en_fall_q;
  logic wr_en_fall_q;
  logic [$clog2(DEPTH)-1:0] addr_fall_q;
  logic [MACROS*MACRO_BITS-1:0] wr_data_fall_q;

  assign wr_data_padded = {{(MACROS * MACRO_BITS - WIDTH) {1'b0}}, wr_data};
  assign rd_data = rd_data_padded[WIDTH-1:0];

  // The macros need up to 0.5 ns of hold at the fast corner, more than a
  // rising-edge flop beside them gives without a chain of delay buffers per
  // pin. Every input is therefore copied on the falling edge, which leaves
  // half a cycle of hold and of setup. The callers drive these ports from
  // flops, so the macro still samples each request at the same rising edge.
  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_fall_q <= 1'b0;
      wr_en_fall_q <= 1'b0;
    end else begin
      en_fall_q <= en;
      wr_en_fall_q <= wr_en;
    end
  end

  always_ff @(negedge clk) begin
    addr_fall_q <= addr;
    wr_data_fall_q <= wr_data_padded;
  end

  // Tiles of 64 words by 64 bits; BIST ports are tied off
  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(en_fall_q),
        .A_WEN(en_fall_q && wr_en_fall_q),
        .A_REN(en_fall_q && !wr_en_fall_q),
        .A_ADDR(addr_fall_q),
        .A_DIN(wr_data_fall_q[m*MACRO_BITS+:MACRO_BITS]),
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
