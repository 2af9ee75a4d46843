// Behavioural model of the SG13G2 64x64 single-port SRAM macro, for simulation and lint of the macro build
module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [5:0] A_ADDR,
    input logic [63:0] A_DIN,
    input logic A_DLY,
    output logic [63:0] A_DOUT,
    input logic [63:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [5:0] A_BIST_ADDR,
    input logic [63:0] A_BIST_DIN,
    input logic [63:0] A_BIST_BM
);

  logic [63:0] mem_q[64];

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      mem_q[A_ADDR] <= (mem_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end
    if (A_MEN && A_REN) begin
      A_DOUT <= mem_q[A_ADDR];
    end
  end

  // The BIST port and delay select are not modelled
  logic unused_bist;
  assign unused_bist = ^{A_DLY, A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN,
                         A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};

endmodule
