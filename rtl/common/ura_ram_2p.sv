// Two-port RAM wrapper (one write port, one read port): behavioural array, or SG13G2 64x32 macros
module ura_ram_2p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    /* verilator lint_off UNUSEDSIGNAL */  // the behavioural array has no reset
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

`ifdef URA_SRAM_MACROS
  localparam int unsigned MACRO_BITS = 32;
  localparam int unsigned MACROS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;

  logic [MACROS*MACRO_BITS-1:0] wr_data_padded;
  /* verilator lint_off UNUSEDSIGNAL */  // padding bits above WIDTH are never read
  logic [MACROS*MACRO_BITS-1:0] rd_data_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  logic wr_en_fall_q;
  logic rd_en_fall_q;
  logic [$clog2(DEPTH)-1:0] wr_addr_fall_q;
  logic [$clog2(DEPTH)-1:0] rd_addr_fall_q;
  logic [MACROS*MACRO_BITS-1:0] wr_data_fall_q;

  assign wr_data_padded = {{(MACROS * MACRO_BITS - WIDTH) {1'b0}}, wr_data};
  assign rd_data = rd_data_padded[WIDTH-1:0];

  // Falling-edge copy of every input, for the macros' hold time (see
  // ura_ram_1p). The callers drive these ports from flops.
  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_fall_q <= 1'b0;
      rd_en_fall_q <= 1'b0;
    end else begin
      wr_en_fall_q <= wr_en;
      rd_en_fall_q <= rd_en;
    end
  end

  always_ff @(negedge clk) begin
    wr_addr_fall_q <= wr_addr;
    rd_addr_fall_q <= rd_addr;
    wr_data_fall_q <= wr_data_padded;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // port A only writes
  logic [MACROS*MACRO_BITS-1:0] write_port_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Port A writes and port B reads, so a read of the address being written
  // in the same cycle returns the old word.
  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    RM_IHPSG13_2P_64x32_c2 u_macro (
        .A_CLK (clk),
        .A_MEN (wr_en_fall_q),
        .A_WEN (wr_en_fall_q),
        .A_REN (1'b0),
        .A_ADDR(wr_addr_fall_q),
        .A_DIN (wr_data_fall_q[m*MACRO_BITS+:MACRO_BITS]),
        .A_DLY (1'b1),
        .A_DOUT(write_port_data[m*MACRO_BITS+:MACRO_BITS]),
        .B_CLK (clk),
        .B_MEN (rd_en_fall_q),
        .B_WEN (1'b0),
        .B_REN (rd_en_fall_q),
        .B_ADDR(rd_addr_fall_q),
        .B_DIN ('0),
        .B_DLY (1'b1),
        .B_DOUT(rd_data_padded[m*MACRO_BITS+:MACRO_BITS])
    );
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem_q[rd_addr];
    end
  end
`endif

endmodule
