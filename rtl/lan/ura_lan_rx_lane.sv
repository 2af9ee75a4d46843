// One receive lane: input register, training lock, notice watch and deskew FIFO
module ura_lan_rx_lane
  import ura_pkg::*;
  import ura_lan_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    input ura_lan_word_t phy_rx_data,
    input logic phy_rx_valid,

    input logic lock_clear,
    input logic lock_enable,
    input logic watch_enable,
    input logic watch_tick,
    input logic notice_enable,
    input logic [URA_LAN_NOTICE_BITS-1:0] notice_length,
    input logic fifo_clear,
    input logic fifo_write_enable,
    input logic fifo_pop,

    output ura_lan_word_t lane_word_r1,
    output logic lane_valid_r1,
    output logic locked_straight,
    output logic locked_reversed,
    output logic notice_seen,
    output logic head_valid,
    output ura_lan_word_t head_word,
    output logic head_deskew,
    output logic head_config,
    output logic [URA_LAN_FIFO_COUNT_BITS-1:0] fifo_count,
    output logic fifo_overflow
);

  localparam ura_lan_index_t StraightLane = ura_lan_index_t'(LANE);
  localparam ura_lan_index_t MirrorLane = ura_lan_index_t'(URA_NUM_PHY_LANES - 1 - LANE);
  localparam int unsigned RunBits = $clog2(URA_LAN_LOCK_WORDS + 1);
  localparam int unsigned PtrBits = $clog2(URA_LAN_FIFO_DEPTH);

  // The FIFO pointers wrap on overflow, so the depth must be a power of two
  if ((1 << PtrBits) != URA_LAN_FIFO_DEPTH) begin : g_depth_check
    $error("ura_lan_rx_lane URA_LAN_FIFO_DEPTH must be a power of two");
  end

  ura_lan_word_t lane_word_q;
  logic lane_valid_q;
  logic lane_deskew_q;
  logic lane_config_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the CRC is checked on the whole word
  ura_lan_ctl_word_t train_word;
  ura_lan_ctl_word_t phy_ctl_word;
  ura_lan_cfg_word_t phy_cfg_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic phy_crc_ok;
  logic phy_config;
  logic phy_follows;
  logic part_run_q;
  logic [URA_LAN_PART_BITS-1:0] part_next_q;
  logic word_crc_ok;
  logic train_good;
  logic train_follows;
  logic live_tag;
  ura_lan_count_t next_count;
  logic word_live;
  logic word_bad;
  logic [URA_LAN_BAD_BITS-1:0] bad_q;
  logic [URA_LAN_QUIET_BITS-1:0] quiet_q;
  logic watch_lost;
  logic [RunBits-1:0] run_q;
  ura_lan_index_t last_lane_q;
  ura_lan_count_t last_count_q;
  logic locked_q;
  logic reversed_q;
  logic notice_good;
  logic notice_follows;
  logic [URA_LAN_NOTICE_BITS-1:0] notice_run_q;
  ura_lan_count_t notice_count_q;

  ura_lan_word_t fifo_mem_q[URA_LAN_FIFO_DEPTH];
  logic fifo_deskew_q[URA_LAN_FIFO_DEPTH];
  logic fifo_config_q[URA_LAN_FIFO_DEPTH];
  logic [PtrBits-1:0] wr_ptr_q;
  logic [PtrBits-1:0] rd_ptr_q;
  logic [URA_LAN_FIFO_COUNT_BITS-1:0] count_q;
  logic fifo_write;
  logic fifo_empty;
  logic fifo_full;
  logic bypass_pop;
  logic store;
  logic stored_pop;

  // Lane input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= phy_rx_valid;
    end
  end

  // Deskew words are recognized ahead of the FIFO to keep the CRC off the
  // alignment path.
  assign phy_ctl_word = phy_rx_data;
  assign phy_cfg_word = phy_rx_data;
  assign phy_crc_ok = ura_lan_crc_ok(phy_rx_data);
  assign phy_config = phy_crc_ok && (phy_cfg_word.tag == URA_LAN_TAG_CONFIG);

  always_ff @(posedge clk) begin
    if (phy_rx_valid) begin
      lane_word_q   <= phy_rx_data;
      lane_deskew_q <= (phy_ctl_word.tag == URA_LAN_TAG_DESKEW) && phy_crc_ok;
      lane_config_q <= phy_follows;
    end
  end

  // CONFIG part sequence. It is followed on every word of the lane, ahead of
  // the FIFO, because the FIFO drops words while we align. The expected part
  // counts on over damaged words, and a good word of another kind restarts it.
  assign phy_follows = phy_config && ((phy_cfg_word.part == part_next_q) ||
      (!part_run_q && (phy_cfg_word.part == '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_run_q  <= 1'b0;
      part_next_q <= '0;
    end else if (phy_rx_valid) begin
      if (phy_config) begin
        part_run_q  <= 1'b1;
        part_next_q <= phy_cfg_word.part + 1'b1;
      end else if (phy_crc_ok) begin
        part_run_q  <= 1'b0;
        part_next_q <= '0;
      end else begin
        part_next_q <= part_next_q + 1'b1;
      end
    end
  end

  assign lane_word_r1 = lane_word_q;
  assign lane_valid_r1 = lane_valid_q;

  // Training word lock
  assign train_word = lane_word_q;
  assign word_crc_ok = ura_lan_crc_ok(lane_word_q);
  assign train_good = (train_word.tag == URA_LAN_TAG_TRAIN) && word_crc_ok &&
      ((train_word.lane == StraightLane) || (train_word.lane == MirrorLane));
  assign train_follows = (run_q != '0) && (train_word.lane == last_lane_q) &&
      (train_word.count == last_count_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      last_lane_q <= '0;
      last_count_q <= '0;
      locked_q <= 1'b0;
      reversed_q <= 1'b0;
    end else if (lock_clear || watch_lost) begin
      run_q <= '0;
      last_lane_q <= '0;
      last_count_q <= '0;
      locked_q <= 1'b0;
      reversed_q <= 1'b0;
    end else if (locked_q && watch_enable && lane_valid_q) begin
      last_count_q <= next_count;
    end else if (lock_enable && lane_valid_q && !locked_q) begin
      last_lane_q  <= train_word.lane;
      last_count_q <= train_word.count;
      if (!train_good) begin
        run_q <= '0;
      end else if (!train_follows) begin
        run_q <= RunBits'(1);
      end else begin
        run_q <= run_q + 1'b1;
        if (run_q == RunBits'(URA_LAN_LOCK_WORDS - 1)) begin
          locked_q   <= 1'b1;
          reversed_q <= (train_word.lane != StraightLane);
        end
      end
    end
  end

  // Lock watch. After lock every valid word must be a training or deskew word
  // with the lane number we locked on and the next beat count, or a CONFIG
  // word that follows, from a peer that has moved on while we are still in
  // DESKEW. The predicted count advances on every valid word, so a damaged
  // word costs one word. A lane unlocks after URA_LAN_BAD_LIMIT words in a row
  // that are not live, or URA_LAN_QUIET_LIMIT set ticks with no word at all,
  // and then needs four good training words again. A running notice is not
  // counted as bad, so the notice rule rather than the lane count decides a
  // peer that went DOWN.
  assign live_tag = (train_word.tag == URA_LAN_TAG_TRAIN) || (train_word.tag == URA_LAN_TAG_DESKEW);
  assign next_count = last_count_q + 1'b1;
  assign word_live = lane_valid_q && (lane_config_q || (live_tag && word_crc_ok &&
      (train_word.lane == last_lane_q) && (train_word.count == next_count)));
  assign word_bad = lane_valid_q && !word_live && !(notice_good && notice_follows);
  assign watch_lost = watch_enable && ((bad_q == URA_LAN_BAD_BITS'(URA_LAN_BAD_LIMIT)) ||
      (quiet_q == URA_LAN_QUIET_BITS'(URA_LAN_QUIET_LIMIT)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= '0;
    end else if (!locked_q || !watch_enable || watch_lost || word_live) begin
      bad_q <= '0;
    end else if (word_bad) begin
      bad_q <= bad_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (!locked_q || !watch_enable || watch_lost || lane_valid_q) begin
      quiet_q <= '0;
    end else if (watch_tick) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Link-down notice, the same word rules as training lock. A peer that is
  // still ACTIVE puts a marker on every lane after at most one marker interval
  // of flit beats, so a run longer than that cannot be payload. The run starts
  // again on any other word, so an old notice is forgotten once training words
  // come.
  assign notice_good = (train_word.tag == URA_LAN_TAG_NOTICE) && word_crc_ok &&
      ((train_word.lane == StraightLane) || (train_word.lane == MirrorLane));
  assign notice_follows = (notice_run_q != '0) && (train_word.count == notice_count_q + 1'b1);
  assign notice_seen = (notice_run_q >= notice_length);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_run_q   <= '0;
      notice_count_q <= '0;
    end else if (!notice_enable) begin
      notice_run_q   <= '0;
      notice_count_q <= '0;
    end else if (lane_valid_q) begin
      notice_count_q <= train_word.count;
      if (!notice_good) begin
        notice_run_q <= '0;
      end else if (!notice_follows) begin
        notice_run_q <= URA_LAN_NOTICE_BITS'(1);
      end else if (!notice_seen) begin
        notice_run_q <= notice_run_q + 1'b1;
      end
    end
  end

  // A lane that unlocks this cycle already shows unlocked, so DESKEW never
  // aligns on it
  assign locked_straight = locked_q && !reversed_q && !watch_lost;
  assign locked_reversed = locked_q && reversed_q && !watch_lost;

  // Deskew FIFO. An empty FIFO shows the input register as its head, so the
  // last lane of a beat costs no extra cycle.
  assign fifo_write = fifo_write_enable && lane_valid_q;
  assign fifo_empty = (count_q == '0);
  assign fifo_full = (count_q == URA_LAN_FIFO_COUNT_BITS'(URA_LAN_FIFO_DEPTH));
  assign head_valid = !fifo_empty || fifo_write;
  assign head_word = fifo_empty ? lane_word_q : fifo_mem_q[rd_ptr_q];
  assign head_deskew = fifo_empty ? lane_deskew_q : fifo_deskew_q[rd_ptr_q];
  assign head_config = fifo_empty ? lane_config_q : fifo_config_q[rd_ptr_q];
  assign bypass_pop = fifo_pop && fifo_empty;
  assign stored_pop = fifo_pop && !fifo_empty;
  assign store = fifo_write && !bypass_pop && (!fifo_full || stored_pop);
  assign fifo_overflow = fifo_write && fifo_full && !stored_pop;
  assign fifo_count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (fifo_clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (store) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (stored_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (store && !stored_pop) begin
        count_q <= count_q + 1'b1;
      end else if (!store && stored_pop) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      fifo_mem_q[wr_ptr_q] <= lane_word_q;
      fifo_deskew_q[wr_ptr_q] <= lane_deskew_q;
      fifo_config_q[wr_ptr_q] <= lane_config_q;
    end
  end

endmodule
