// Message front end
//
// An input register feeds the scheduler and an output register holds
// messages from the receive queue. At link-down the input register is emptied,
// and messages offered while the link is down are taken, dropped and counted.
module ura_prt_msg
  import ura_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic msg_in_valid,
    output logic msg_in_ready,
    input logic [URA_MSG_BITS-1:0] msg_in_data,
    output logic msg_out_valid,
    input logic msg_out_ready,
    output logic [URA_MSG_BITS-1:0] msg_out_data,
    output logic prt_vc_msg_valid_t1,
    output ura_msg_rec_t prt_vc_msg_rec_t1,
    input logic vc_prt_msg_ready_t1,
    input logic vc_prt_msg_valid_r6,
    input ura_msg_rec_t vc_prt_msg_rec_r6,
    output logic prt_vc_msg_ready_r6,
    input logic lan_all_down,
    output logic [1:0] msg_drops
);

  logic [1:0] in_count;
  logic [1:0] out_count;

  // Transmit input register
  ura_prt_skid #(
      .WIDTH(URA_MSG_BITS)
  ) u_in_reg (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(msg_in_valid),
      .in_ready(msg_in_ready),
      .in_data(msg_in_data),
      .out_valid(prt_vc_msg_valid_t1),
      .out_ready(vc_prt_msg_ready_t1),
      .out_data(prt_vc_msg_rec_t1.data),
      .count(in_count)
  );

  // Receive output register. A message already offered at the port when the
  // link goes down stays until it is taken, so the handshake rules hold.
  ura_prt_skid #(
      .WIDTH(URA_MSG_BITS),
      .FLUSH_MAIN(1'b0)
  ) u_out_reg (
      .clk(clk),
      .rst_n(rst_n),
      .flush(lan_all_down),
      .in_valid(vc_prt_msg_valid_r6),
      .in_ready(prt_vc_msg_ready_r6),
      .in_data(vc_prt_msg_rec_r6.data),
      .out_valid(msg_out_valid),
      .out_ready(msg_out_ready),
      .out_data(msg_out_data),
      .count(out_count)
  );

  // Drops: messages held at link-down and messages taken while down. The
  // message on msg_out stays, so only the spare entry of the output counts.
  // A full register refuses a message, so at most three are lost in a cycle.
  logic [1:0] in_lost;
  logic [1:0] out_lost;

  assign in_lost   = in_count + 2'(msg_in_valid && msg_in_ready);
  assign out_lost  = 2'(out_count == 2'd2) + 2'(vc_prt_msg_valid_r6 && prt_vc_msg_ready_r6);
  assign msg_drops = lan_all_down ? (in_lost + out_lost) : '0;

endmodule
