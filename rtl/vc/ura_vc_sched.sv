// Weighted round robin dispatch scheduler
//
// We pick one channel a cycle in two levels. The VC that won last keeps the
// grant while it has an eligible channel and has taken fewer grants than its
// weight, otherwise the next requesting VC in round robin order wins. Inside
// the winning VC the channels take turns. A pick that the formatter has not
// yet taken is held, so the offered record never changes under valid.
module ura_vc_sched
  import ura_pkg::*;
  import ura_vc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic enable,
    input logic [URA_NUM_CHAN-1:0] eligible,
    input logic [URA_NUM_VC-1:0][URA_VC_BURST_BITS-1:0] vc_weight,
    output logic dispatch_valid,
    output logic [URA_NUM_CHAN-1:0] grant,
    input logic dispatch_ready
);

  typedef logic [URA_VC_BURST_BITS-1:0] burst_t;
  typedef logic [URA_NUM_CHAN-1:0] chan_mask_t;
  typedef logic [URA_NUM_VC-1:0] vc_mask_t;

  localparam vc_mask_t LAST_VC_RESET = vc_mask_t'(1) << URA_VC_MSG;

  vc_mask_t last_vc_q;
  burst_t burst_count_q;
  logic stay_allowed_q;
  chan_mask_t [URA_NUM_VC-1:0] last_chan_q;
  logic hold_q;
  chan_mask_t hold_grant_q;
  logic hold_stay_q;

  vc_mask_t vc_request;
  vc_mask_t vc_above;
  vc_mask_t vc_round_robin;
  vc_mask_t vc_chosen;
  vc_mask_t grant_vc;
  chan_mask_t [URA_NUM_VC-1:0] chan_pick;
  chan_mask_t arbiter_grant;
  vc_mask_t allowed_after_stay;
  vc_mask_t allowed_after_new;
  logic stay;
  logic grant_stay;
  logic dispatch;

  function automatic chan_mask_t lowest_chan(chan_mask_t request);
    return request & (~request + 1'b1);
  endfunction

  function automatic vc_mask_t lowest_vc(vc_mask_t request);
    return request & (~request + 1'b1);
  endfunction

  // Round robin inside each VC
  always_comb begin
    for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
      chan_mask_t request;
      chan_mask_t above;
      request = eligible & ura_vc_members(ura_vc_e'(vc));
      above = request & ~(last_chan_q[vc] | (last_chan_q[vc] - 1'b1));
      chan_pick[vc] = (above != '0) ? lowest_chan(above) : lowest_chan(request);
      vc_request[vc] = (request != '0);
    end
  end

  // Weighted round robin over the VCs. Whether the last VC may take another
  // grant is worked out when it takes one, which keeps the weight compare out
  // of the grant path, so a new weight applies from the next grant.
  always_comb begin
    for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
      burst_t weight;
      weight = (vc_weight[vc] == '0) ? burst_t'(1) : vc_weight[vc];
      allowed_after_stay[vc] = (burst_count_q + 1'b1) < weight;
      allowed_after_new[vc] = burst_t'(1) < weight;
    end
  end

  assign stay = ((vc_request & last_vc_q) != '0) && stay_allowed_q;
  assign vc_above = vc_request & ~(last_vc_q | (last_vc_q - 1'b1));
  assign vc_round_robin = (vc_above != '0) ? lowest_vc(vc_above) : lowest_vc(vc_request);
  assign vc_chosen = stay ? last_vc_q : vc_round_robin;

  always_comb begin
    arbiter_grant = '0;
    for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
      if (vc_chosen[vc]) begin
        arbiter_grant = arbiter_grant | chan_pick[vc];
      end
    end
  end

  // Held pick or a fresh one
  assign grant = hold_q ? hold_grant_q : arbiter_grant;
  assign grant_stay = hold_q ? hold_stay_q : stay;
  assign dispatch_valid = enable && (hold_q || (eligible != '0));
  assign dispatch = dispatch_valid && dispatch_ready;

  always_comb begin
    for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
      grant_vc[vc] = ((grant & ura_vc_members(ura_vc_e'(vc))) != '0);
    end
  end

  // Hold an offer until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_grant_q <= '0;
      hold_stay_q <= 1'b0;
    end else if (clear) begin
      hold_q <= 1'b0;
      hold_grant_q <= '0;
      hold_stay_q <= 1'b0;
    end else if (dispatch) begin
      hold_q <= 1'b0;
    end else if (dispatch_valid) begin
      hold_q <= 1'b1;
      hold_grant_q <= grant;
      hold_stay_q <= grant_stay;
    end
  end

  // Arbitration state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_vc_q <= LAST_VC_RESET;
      burst_count_q <= '0;
      stay_allowed_q <= 1'b0;
      last_chan_q <= '0;
    end else if (clear) begin
      last_vc_q <= LAST_VC_RESET;
      burst_count_q <= '0;
      stay_allowed_q <= 1'b0;
      last_chan_q <= '0;
    end else if (dispatch) begin
      last_vc_q <= grant_vc;
      burst_count_q <= grant_stay ? burst_count_q + 1'b1 : burst_t'(1);
      stay_allowed_q <= ((grant_vc & (grant_stay ? allowed_after_stay : allowed_after_new)) != '0);
      for (int unsigned vc = 0; vc < URA_NUM_VC; vc++) begin
        if (grant_vc[vc]) begin
          last_chan_q[vc] <= grant;
        end
      end
    end
  end

endmodule
