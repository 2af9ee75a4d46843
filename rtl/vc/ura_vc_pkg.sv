// Scheduler and credit manager constants
package ura_vc_pkg;
  import ura_pkg::*;

  // Transmit ingress FIFO entries per channel
  localparam int unsigned URA_VC_TX_FIFO_DEPTH = 2;

  // Receive queues above this size go to SRAM macros
  localparam int unsigned URA_VC_FLOP_QUEUE_MAX_BITS = 4096;

  // Output holding entries in front of an SRAM queue
  localparam int unsigned URA_VC_HOLD_DEPTH = 2;

  localparam int unsigned URA_VC_CREDIT_BITS = 8;
  localparam int unsigned URA_VC_BURST_BITS = 4;

  typedef logic [URA_VC_CREDIT_BITS-1:0] ura_vc_count_t;

  function automatic int unsigned ura_vc_rec_bits(ura_chan_e chan);
    case (chan)
      URA_CHAN_AR, URA_CHAN_AW: return URA_ADDR_REC_BITS;
      URA_CHAN_W:               return URA_W_REC_BITS;
      URA_CHAN_R:               return URA_R_REC_BITS;
      URA_CHAN_B:               return URA_B_REC_BITS;
      URA_CHAN_STRM:            return URA_STRM_REC_BITS;
      default:                  return URA_MSG_REC_BITS;
    endcase
  endfunction

  function automatic int unsigned ura_vc_depth(ura_chan_e chan);
    case (chan)
      URA_CHAN_AR:   return URA_DEPTH_AR;
      URA_CHAN_AW:   return URA_DEPTH_AW;
      URA_CHAN_W:    return URA_DEPTH_W;
      URA_CHAN_R:    return URA_DEPTH_R;
      URA_CHAN_B:    return URA_DEPTH_B;
      URA_CHAN_STRM: return URA_DEPTH_STRM;
      default:       return URA_DEPTH_MSG;
    endcase
  endfunction

  function automatic bit ura_vc_uses_ram(ura_chan_e chan);
    return ura_vc_rec_bits(chan) * ura_vc_depth(chan) > URA_VC_FLOP_QUEUE_MAX_BITS;
  endfunction

  // Channel members of each VC, bit c for channel c
  function automatic logic [URA_NUM_CHAN-1:0] ura_vc_members(ura_vc_e vc);
    logic [URA_NUM_CHAN-1:0] members;
    for (int unsigned c = 0; c < URA_NUM_CHAN; c++) begin
      members[c] = (ura_chan_vc(ura_chan_e'(c)) == vc);
    end
    return members;
  endfunction

endpackage
