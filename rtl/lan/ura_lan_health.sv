// Marker checks and lane health
//
// We check every marker beat on every good lane and keep a health record per
// lane: marker check failures counted in windows of 64 markers, a run of
// missing markers, and lost lock from the deskew FIFOs. The same beat tells
// us whether the peer went to RECOVERY (training words) or through DOWN (no
// markers, or training words with the fresh-start bit on several lanes), and
// those outcomes leave the health counts alone.
module ura_lan_health
  import ura_pkg::*;
  import ura_lan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic health_clear,
    input logic health_relock,
    input logic framing,
    input logic beat_marker,
    input logic beat_flit,
    input ura_lan_word_t [URA_NUM_PHY_LANES-1:0] beat_words,
    input logic reversed,
    input ura_lan_mask_t read_lanes,
    input ura_lan_mask_t starving,
    input logic [7:0] csr_marker_err_limit,

    output ura_lan_mask_t health_failed,
    output logic health_lost_lock,
    output logic health_peer_recovery,
    output logic health_link_lost,
    output ura_lan_mask_t health_marker_err
);

  // Marker checks
  ura_lan_marker_word_t [URA_NUM_PHY_LANES-1:0] marker_words;
  ura_lan_mask_t marker_found;
  ura_lan_mask_t marker_ok;
  ura_lan_mask_t train_found;
  ura_lan_mask_t fresh_found;
  ura_lan_mask_t marker_seen_q;
  ura_lan_mask_t marker_missing_q;
  ura_lan_mask_t train_seen_q;
  ura_lan_mask_t fresh_seen_q;
  ura_lan_check_t [URA_NUM_PHY_LANES-1:0] check_q;
  ura_lan_count_t marker_count_q;
  ura_lan_mask_t marker_err_q;
  logic marker_eval_q;
  ura_lan_index_t missing_lanes;
  ura_lan_index_t marker_lanes;
  ura_lan_index_t training_lanes;
  ura_lan_index_t fresh_lanes;
  logic peer_restart;
  logic peer_recovery;
  logic link_lost;

  // Health records
  logic [URA_NUM_PHY_LANES-1:0][URA_LAN_ERR_COUNT_BITS-1:0] err_count_q;
  logic [URA_NUM_PHY_LANES-1:0][URA_LAN_ERR_COUNT_BITS-1:0] err_count_next;
  ura_lan_mask_t missing_run_q;
  logic [URA_LAN_WINDOW_BITS-1:0] window_q;
  logic health_update;
  ura_lan_mask_t marker_fail;
  ura_lan_mask_t failed_q;
  logic lost_lock_q;

  // Marker check
  assign marker_words = beat_words;
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      marker_found[lane] = (marker_words[lane].tag == URA_LAN_TAG_MARKER) &&
          (marker_words[lane].lane == (reversed ? ura_lan_mirror(ura_lan_index_t'(lane)) :
          ura_lan_index_t'(lane))) && (marker_words[lane].reserved == '0) &&
          (marker_words[lane].count == marker_count_q);
      marker_ok[lane] = marker_found[lane] && (marker_words[lane].check == check_q[lane]);
      train_found[lane] = (marker_words[lane].tag == URA_LAN_TAG_TRAIN) &&
          ura_lan_crc_ok(beat_words[lane]);
      fresh_found[lane] = train_found[lane] && beat_words[lane][URA_LAN_FRESH_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= '0;
      marker_count_q <= '0;
      marker_err_q <= '0;
      marker_missing_q <= '0;
      marker_seen_q <= '0;
      train_seen_q <= '0;
      fresh_seen_q <= '0;
      marker_eval_q <= 1'b0;
    end else begin
      marker_err_q <= '0;
      marker_missing_q <= '0;
      marker_seen_q <= '0;
      train_seen_q <= '0;
      fresh_seen_q <= '0;
      marker_eval_q <= 1'b0;
      if (!framing) begin
        check_q <= '0;
        marker_count_q <= '0;
      end else if (beat_marker) begin
        check_q <= '0;
        marker_count_q <= marker_count_q + 1'b1;
        marker_err_q <= read_lanes & ~marker_ok;
        marker_missing_q <= read_lanes & ~marker_found;
        marker_seen_q <= read_lanes & marker_found;
        train_seen_q <= read_lanes & train_found;
        fresh_seen_q <= read_lanes & fresh_found;
        marker_eval_q <= 1'b1;
      end else if (beat_flit) begin
        for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
          check_q[lane] <= check_q[lane] ^ ura_lan_byte_xor(beat_words[lane]);
        end
      end
    end
  end

  // Training words at a marker beat mean the peer is in RECOVERY, or, with
  // the fresh-start bit, that it went through DOWN and trains again. Missing
  // markers on several lanes at once mean it went DOWN or was reset only when
  // no good lane carries one. A peer that left ACTIVE sends no marker on any
  // lane, and noise cannot make a marker with the right lane number and
  // count, so even one or two markers prove that the rest are failed lanes,
  // stuck at zero or not. They must fail lane by lane so the link degrades or
  // goes DOWN with a notice. A check byte mismatch alone is what a single bit
  // error gives, so it only counts toward the health of its lane.
  always_comb begin
    missing_lanes  = '0;
    marker_lanes   = '0;
    training_lanes = '0;
    fresh_lanes    = '0;
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      missing_lanes  = missing_lanes + ura_lan_index_t'(marker_missing_q[lane]);
      marker_lanes   = marker_lanes + ura_lan_index_t'(marker_seen_q[lane]);
      training_lanes = training_lanes + ura_lan_index_t'(train_seen_q[lane]);
      fresh_lanes    = fresh_lanes + ura_lan_index_t'(fresh_seen_q[lane]);
    end
  end

  assign peer_restart = marker_eval_q && (fresh_lanes >= ura_lan_index_t'(URA_LAN_LOST_LANES));
  assign peer_recovery = marker_eval_q && !peer_restart &&
      (training_lanes >= ura_lan_index_t'(URA_LAN_LOST_LANES));
  assign link_lost = peer_restart || (marker_eval_q && !peer_recovery &&
      (missing_lanes >= ura_lan_index_t'(URA_LAN_LOST_LANES)) && (marker_lanes == '0));
  assign health_update = marker_eval_q && !peer_recovery && !link_lost;

  // Failure counts per window, and missing markers twice in a row
  always_comb begin
    for (int lane = 0; lane < URA_NUM_PHY_LANES; lane++) begin
      err_count_next[lane] = err_count_q[lane] + URA_LAN_ERR_COUNT_BITS'(marker_err_q[lane]);
      marker_fail[lane] = health_update && ((8'(err_count_next[lane]) > csr_marker_err_limit) ||
          (marker_missing_q[lane] && missing_run_q[lane]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count_q <= '0;
      missing_run_q <= '0;
      window_q <= '0;
    end else if (!framing) begin
      err_count_q <= '0;
      missing_run_q <= '0;
      window_q <= '0;
    end else if (health_update) begin
      window_q <= window_q + 1'b1;
      missing_run_q <= marker_missing_q;
      if (window_q == '1) begin
        err_count_q <= '0;
      end else begin
        err_count_q <= err_count_next;
      end
    end
  end

  // Failed lanes stay failed until DOWN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= '0;
    end else if (health_clear) begin
      failed_q <= '0;
    end else begin
      failed_q <= failed_q | ((marker_fail | starving) & read_lanes);
    end
  end

  // A lane that stops delivering words costs the alignment of all the others,
  // so even a lane out of use asks for a recovery when it goes quiet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_lock_q <= 1'b0;
    end else if (health_relock) begin
      lost_lock_q <= 1'b0;
    end else if (|(starving & read_lanes)) begin
      lost_lock_q <= 1'b1;
    end
  end

  assign health_failed = failed_q;
  assign health_lost_lock = lost_lock_q;
  assign health_peer_recovery = peer_recovery;
  assign health_link_lost = link_lost;
  assign health_marker_err = marker_err_q;

endmodule
