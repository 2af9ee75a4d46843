// Message source and sink on the message ports of one adapter
`timescale 1ps / 1ps
module ura_tb_msg
  import ura_pkg::*;
  import ura_tb_pkg::*;
#(
    parameter int SIDE = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    in_valid,
    input  logic                    in_ready,
    output logic [URA_MSG_BITS-1:0] in_data,
    input  logic                    out_valid,
    output logic                    out_ready,
    input  logic [URA_MSG_BITS-1:0] out_data
);

  // Knobs
  int gap_percent = 0;
  int stall_percent = 0;
  bit link_down = 0;

  logic [URA_MSG_BITS-1:0] messages[$];
  bit exit_armed = 0;
  logic [URA_MSG_BITS-1:0] exit_message;
  longint unsigned sent = 0;
  longint unsigned received = 0;
  longint unsigned probe_cycle = 0;
  bit probe_armed = 0;
  longint unsigned out_probe_cycle = 0;
  bit out_probe_armed = 0;

  logic held;
  logic [URA_MSG_BITS-1:0] held_data;

  function automatic void queue_messages(int count);
    for (int i = 0; i < count; i++) messages.push_back({$urandom, $urandom});
  endfunction

  function automatic void arm_exit_message();
    exit_message = {$urandom, $urandom};
    exit_armed = 1;
  endfunction

  function automatic void drop_messages();
    while (messages.size() > (in_valid ? 1 : 0)) void'(messages.pop_back());
  endfunction

  function automatic bit idle();
    return messages.size() == 0 && !in_valid;
  endfunction

  initial begin
    in_valid = 1'b0;
    out_ready = 1'b0;
    held = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready) tb_fail($sformatf("message source %s: READY high during reset", side_name(SIDE)));
      if (out_valid) begin
        tb_fail($sformatf("message sink %s: VALID high during reset", side_name(SIDE)));
      end
      messages.delete();
      held <= 1'b0;
      out_ready <= (stall_percent == 0);
      if (exit_armed) begin
        messages.push_back(exit_message);
        in_data  <= exit_message;
        in_valid <= 1'b1;
        exit_armed = 0;
      end else begin
        in_valid <= 1'b0;
      end
    end else begin
      // Input
      if (in_valid && in_ready) begin
        model.message_in(SIDE, messages.pop_front(), link_down);
        sent++;
      end
      if (!in_valid || in_ready) begin
        if (messages.size() != 0 && ($urandom % 100) >= gap_percent) begin
          in_data  <= messages[0];
          in_valid <= 1'b1;
          if (probe_armed && probe_cycle == 0) probe_cycle = cycle + 1;
        end else begin
          in_valid <= 1'b0;
        end
      end

      // Output
      if (held && (!out_valid || out_data != held_data)) begin
        tb_fail($sformatf(
                "message sink %s: data changed or VALID dropped before READY", side_name(SIDE)));
      end
      if (out_valid && out_probe_armed && out_probe_cycle == 0) out_probe_cycle = cycle;
      if (out_valid && out_ready) begin
        model.message_out(SIDE, out_data);
        received++;
      end
      held <= out_valid && !out_ready;
      held_data <= out_data;
      out_ready <= ($urandom % 100) >= stall_percent;
    end
  end

endmodule
