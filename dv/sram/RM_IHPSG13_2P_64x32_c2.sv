// Behavioural model of the SG13G2 64x32 two-port SRAM macro, for simulation and lint of the macro build
module RM_IHPSG13_2P_64x32_c2 (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [5:0] A_ADDR,
    input logic [31:0] A_DIN,
    input logic A_DLY,
    output logic [31:0] A_DOUT,
    input logic B_CLK,
    input logic B_MEN,
    input logic B_WEN,
    input logic B_REN,
    input logic [5:0] B_ADDR,
    input logic [31:0] B_DIN,
    input logic B_DLY,
    output logic [31:0] B_DOUT
);

  logic [31:0] mem_q[64];

  // One clock drives both ports in this design, so one process models both
  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      mem_q[A_ADDR] <= A_DIN;
    end
    if (A_MEN && A_REN) begin
      A_DOUT <= mem_q[A_ADDR];
    end
    if (B_MEN && B_WEN) begin
      mem_q[B_ADDR] <= B_DIN;
    end
    if (B_MEN && B_REN) begin
      B_DOUT <= mem_q[B_ADDR];
    end
  end

  logic unused_port;
  assign unused_port = ^{A_DLY, B_CLK, B_DLY};

endmodule
