// APB4 register file
//
// We decode the address and capture the read data in the APB setup phase,
// so the access phase only drives the captured word and applies the write
// with zero wait states. Partial writes merge the strobed bytes into the
// captured word. Link events are registered once and then feed the
// counters, the interrupt status and the fatal pulse to the lanes.
module ura_prt_regs
  import ura_pkg::*;
  import ura_ports_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [URA_APB_ADDR_BITS-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [URA_APB_DATA_BITS-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic apb_pready,
    output logic [URA_APB_DATA_BITS-1:0] apb_prdata,
    output logic apb_pslverr,
    output logic irq,
    output ura_csr_cfg_t csr_all_cfg,
    output ura_prs_table_t csr_prs_table,
    output logic prt_lan_fatal,
    input ura_lan_status_t lan_csr_status,
    input ura_lan_evt_t lan_csr_evt,
    input ura_itg_evt_t itg_csr_evt,
    input ura_rty_evt_t rty_csr_evt,
    input ura_prs_evt_t prs_csr_evt,
    input ura_vc_evt_t vc_csr_evt,
    input logic [1:0] strm_in_drops,
    input logic [1:0] strm_out_drops,
    input logic strm_out_trunc,
    input logic [1:0] msg_drops
);

  localparam int unsigned WORD_BITS = URA_APB_ADDR_BITS - 2;
  localparam int unsigned CTRL_WORDS = 14;
  localparam int unsigned COUNTER_FIRST = 32'(URA_REG_COUNTER_BASE) >> 2;
  localparam int unsigned PRS_WORDS = URA_REC_FIELDS + 1;

  typedef struct packed {
    ura_width_e                 width_cap;
    logic [URA_NUM_SPARES-1:0]  spare_mask;
    ura_fec_e                   fec_mode;
    logic [URA_NUM_VC-1:0][3:0] vc_weight;
    logic [15:0]                ack_timeout;
    logic [15:0]                nak_timeout;
    logic [7:0]                 marker_quads;
    logic [4:0]                 credit_interval;
    logic [7:0]                 marker_err_limit;
    logic [23:0]                train_timeout;
  } config_t;

  // Decoded address
  logic [WORD_BITS-1:0] word_addr;
  logic ctrl_hit;
  logic counter_hit;
  logic table_hit;
  logic table_ctrl;
  logic [URA_COUNTER_INDEX_BITS-1:0] counter_index;
  logic [URA_PRS_INDEX_BITS-1:0] table_index;
  logic [URA_PRS_WORD_BITS-1:0] table_word;

  // APB phases
  logic live_q;
  logic setup;
  logic access;
  logic write_ok;
  logic table_refused;
  logic marker_refused;
  logic [URA_APB_DATA_BITS-1:0] strobe_mask;
  ura_reg_word_t write_merged;
  ura_reg_word_t write_ones;
  ura_reg_word_t read_data;
  ura_reg_word_t read_data_q;
  ura_reg_word_t table_read_data;

  // State
  config_t config_q;
  logic link_up_req_q;
  logic link_down_req_q;
  ura_irq_t irq_status_q;
  ura_irq_t irq_enable_q;
  ura_irq_t irq_set;
  ura_link_state_e state_prev_q;
  logic link_was_up_q;

  // Registered events
  ura_lan_evt_t lan_evt_q;
  ura_itg_evt_t itg_evt_q;
  ura_rty_evt_t rty_evt_q;
  ura_prs_evt_t prs_evt_q;
  ura_vc_evt_t vc_evt_q;
  logic [URA_FLIT_WORDS-1:0][URA_PHY_LANE_IDX_BITS-1:0] word_lane_q;
  logic [1:0] strm_in_drops_q;
  logic [1:0] strm_out_drops_q;
  logic strm_out_trunc_q;
  logic [1:0] msg_drops_q;
  logic [URA_COUNTERS-1:0][URA_COUNTER_ADD_BITS-1:0] count_add;
  logic [URA_COUNTERS-1:0] count_clear;
  logic [URA_COUNTERS-1:0][31:0] count_value;
  logic [URA_COUNTER_ADD_BITS-1:0] protocol_errors;

  // Address decode
  assign word_addr = apb_paddr[URA_APB_ADDR_BITS-1:2];
  assign ctrl_hit = (word_addr < WORD_BITS'(CTRL_WORDS));
  assign counter_hit = (word_addr >= WORD_BITS'(COUNTER_FIRST))
      && (word_addr < WORD_BITS'(COUNTER_FIRST + URA_COUNTERS));
  assign counter_index = URA_COUNTER_INDEX_BITS'(word_addr - WORD_BITS'(COUNTER_FIRST));
  assign table_index = apb_paddr[URA_PRS_INDEX_LSB+:URA_PRS_INDEX_BITS];
  assign table_word = apb_paddr[URA_PRS_WORD_LSB+:URA_PRS_WORD_BITS];
  assign table_hit = (apb_paddr >= URA_REG_PRS_BASE) && (table_word < URA_PRS_WORD_BITS'(PRS_WORDS));
  assign table_ctrl = (table_word == '0);

  // Read mux, sampled in the setup phase
  always_comb begin
    read_data = '0;
    if (table_hit) begin
      read_data = table_read_data;
    end else if (counter_hit) begin
      read_data = count_value[counter_index];
    end else if (ctrl_hit) begin
      case ({
        word_addr[3:0], 2'b00
      })
        URA_REG_ID[5:0]: read_data = URA_ID_VALUE;
        URA_REG_LINK_CTRL[5:0]: begin
          read_data.link_ctrl.width_cap = config_q.width_cap;
          read_data.link_ctrl.spare_mask = config_q.spare_mask;
          read_data.link_ctrl.fec = config_q.fec_mode;
        end
        URA_REG_LINK_STATUS[5:0]: begin
          read_data.link_status.state = lan_csr_status.state;
          read_data.link_status.tx_width = lan_csr_status.tx_width;
          read_data.link_status.rx_width = lan_csr_status.rx_width;
          read_data.link_status.fec = lan_csr_status.fec_mode;
          read_data.link_status.rx_reversed = lan_csr_status.rx_reversed;
        end
        URA_REG_LANE_GOOD[5:0]: read_data.lane_mask.lanes = lan_csr_status.rx_good_lanes;
        URA_REG_LANE_LOCKED[5:0]: read_data.lane_mask.lanes = lan_csr_status.rx_locked_lanes;
        URA_REG_IRQ_STATUS[5:0]: read_data.irq.irq = irq_status_q;
        URA_REG_IRQ_ENABLE[5:0]: read_data.irq.irq = irq_enable_q;
        URA_REG_VC_WEIGHT[5:0]: read_data.vc_weight.weight = config_q.vc_weight;
        URA_REG_ACK_TIMEOUT[5:0]: read_data.timeout.cycles = config_q.ack_timeout;
        URA_REG_NAK_TIMEOUT[5:0]: read_data.timeout.cycles = config_q.nak_timeout;
        URA_REG_MARKER_INTERVAL[5:0]: read_data.marker_interval.quads = config_q.marker_quads;
        URA_REG_CREDIT_INTERVAL[5:0]: read_data.credit_interval.flits = config_q.credit_interval;
        URA_REG_MARKER_ERR_LIMIT[5:0]: read_data.marker_err_limit.failures = config_q.marker_err_limit;
        URA_REG_TRAIN_TIMEOUT[5:0]: read_data.train_timeout.cycles = config_q.train_timeout;
        default: read_data = '0;
      endcase
    end
  end

  // APB phases and errors
  assign setup = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable && live_q;
  assign apb_pready = live_q;
  assign apb_prdata = read_data_q;

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{apb_pstrb[b]}};
  end

  assign write_merged = (read_data_q & ~strobe_mask) | (apb_pwdata & strobe_mask);
  assign write_ones = apb_pwdata & strobe_mask;

  // A valid entry naming no channel is refused, because its records would
  // match no receive queue and their credit would never come back
  assign table_refused = table_hit && apb_pwrite && ((lan_csr_status.state != URA_LINK_DOWN)
      || (table_ctrl && (write_merged.prs_ctrl.len_base > URA_PRS_LEN_BASE_MAX))
      || (table_ctrl && write_merged.prs_ctrl.valid
      && (write_merged.prs_ctrl.chan >= 3'(URA_NUM_CHAN))));

  // An interval below four beats would leave no flit beat between markers
  assign marker_refused = ctrl_hit && apb_pwrite
      && (word_addr == WORD_BITS'(URA_REG_MARKER_INTERVAL >> 2))
      && (write_merged.marker_interval.quads == '0);

  assign apb_pslverr = access && (!(ctrl_hit || counter_hit || table_hit) || table_refused
      || marker_refused);
  assign write_ok = access && apb_pwrite && !apb_pslverr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      read_data_q <= read_data;
    end
  end

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q.width_cap <= URA_WIDTH_16;
      config_q.spare_mask <= '1;
      config_q.fec_mode <= URA_FEC_SSC3;
      config_q.vc_weight <= {URA_NUM_VC{URA_WEIGHT_RESET}};
      config_q.ack_timeout <= URA_ACK_TIMEOUT_RESET;
      config_q.nak_timeout <= URA_NAK_TIMEOUT_RESET;
      config_q.marker_quads <= URA_MARKER_INTERVAL_RESET.quads;
      config_q.credit_interval <= URA_CREDIT_INTERVAL_RESET;
      config_q.marker_err_limit <= URA_MARKER_ERR_LIMIT_RESET;
      config_q.train_timeout <= URA_TRAIN_TIMEOUT_RESET;
      irq_enable_q <= '0;
    end else if (write_ok && ctrl_hit) begin
      case ({
        word_addr[3:0], 2'b00
      })
        URA_REG_LINK_CTRL[5:0]: begin
          // The reserved width code 3 is kept as 4 lanes
          config_q.width_cap <= (write_merged.link_ctrl.width_cap == 2'd3) ?
              URA_WIDTH_4 : ura_width_e'(write_merged.link_ctrl.width_cap);
          config_q.spare_mask <= write_merged.link_ctrl.spare_mask;
          config_q.fec_mode <= ura_fec_e'(write_merged.link_ctrl.fec);
        end
        URA_REG_IRQ_ENABLE[5:0]: irq_enable_q <= write_merged.irq.irq;
        URA_REG_VC_WEIGHT[5:0]: config_q.vc_weight <= write_merged.vc_weight.weight;
        URA_REG_ACK_TIMEOUT[5:0]: config_q.ack_timeout <= write_merged.timeout.cycles;
        URA_REG_NAK_TIMEOUT[5:0]: config_q.nak_timeout <= write_merged.timeout.cycles;
        URA_REG_MARKER_INTERVAL[5:0]: config_q.marker_quads <= write_merged.marker_interval.quads;
        URA_REG_CREDIT_INTERVAL[5:0]: config_q.credit_interval <= write_merged.credit_interval.flits;
        URA_REG_MARKER_ERR_LIMIT[5:0]: config_q.marker_err_limit <= write_merged.marker_err_limit.failures;
        URA_REG_TRAIN_TIMEOUT[5:0]: config_q.train_timeout <= write_merged.train_timeout.cycles;
        default: ;
      endcase
    end
  end

  // Link requests are one-cycle pulses, DOWN wins over UP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_req_q   <= 1'b0;
      link_down_req_q <= 1'b0;
    end else begin
      link_up_req_q <= write_ok && ctrl_hit && (word_addr == WORD_BITS'(URA_REG_LINK_CTRL >> 2))
          && write_ones.link_ctrl.up && !write_ones.link_ctrl.down;
      link_down_req_q <= write_ok && ctrl_hit && (word_addr == WORD_BITS'(URA_REG_LINK_CTRL >> 2))
          && write_ones.link_ctrl.down;
    end
  end

  always_comb begin
    csr_all_cfg = '0;
    csr_all_cfg.link_up_req = link_up_req_q;
    csr_all_cfg.link_down_req = link_down_req_q;
    csr_all_cfg.width_cap = config_q.width_cap;
    csr_all_cfg.spare_mask = config_q.spare_mask;
    csr_all_cfg.fec_mode = config_q.fec_mode;
    csr_all_cfg.vc_weight = config_q.vc_weight;
    csr_all_cfg.ack_timeout = config_q.ack_timeout;
    csr_all_cfg.nak_timeout = config_q.nak_timeout;
    csr_all_cfg.marker_interval = {config_q.marker_quads, 2'b00};
    csr_all_cfg.credit_interval = config_q.credit_interval;
    csr_all_cfg.marker_err_limit = config_q.marker_err_limit;
    csr_all_cfg.train_timeout = config_q.train_timeout;
  end

  // Event capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lan_evt_q <= '0;
      itg_evt_q <= '0;
      rty_evt_q <= '0;
      prs_evt_q <= '0;
      vc_evt_q <= '0;
      word_lane_q <= '0;
      strm_in_drops_q <= '0;
      strm_out_drops_q <= '0;
      strm_out_trunc_q <= 1'b0;
      msg_drops_q <= '0;
      state_prev_q <= URA_LINK_DOWN;
    end else begin
      lan_evt_q <= lan_csr_evt;
      itg_evt_q <= itg_csr_evt;
      rty_evt_q <= rty_csr_evt;
      prs_evt_q <= prs_csr_evt;
      vc_evt_q <= vc_csr_evt;
      word_lane_q <= lan_csr_status.rx_word_lane;
      strm_in_drops_q <= strm_in_drops;
      strm_out_drops_q <= strm_out_drops;
      strm_out_trunc_q <= strm_out_trunc;
      msg_drops_q <= msg_drops;
      state_prev_q <= lan_csr_status.state;
    end
  end

  assign protocol_errors = URA_COUNTER_ADD_BITS'(prs_evt_q.bad_slot)
      + URA_COUNTER_ADD_BITS'(prs_evt_q.bad_length)
      + URA_COUNTER_ADD_BITS'(vc_evt_q.queue_overflow)
      + URA_COUNTER_ADD_BITS'(vc_evt_q.credit_overflow);
  assign prt_lan_fatal = (protocol_errors != '0);

  // Interrupt status, set wins over a clear in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set.protocol_error = prt_lan_fatal;
    irq_set.link_down = lan_evt_q.down && link_was_up_q;
    irq_set.link_up = (lan_csr_status.state == URA_LINK_ACTIVE)
        && (state_prev_q != URA_LINK_ACTIVE);
    irq_set.recovery = lan_evt_q.recovery;
    irq_set.train_timeout = lan_evt_q.train_timeout;
  end

  // The DOWN actions also run when a recovery restarts as a fresh start or
  // ends in DOWN from DESKEW or CONFIG, so LINK_DOWN follows the DOWN event
  // of a link that reached ACTIVE since the last one, not the state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_was_up_q <= 1'b0;
    end else if (lan_evt_q.down) begin
      link_was_up_q <= 1'b0;
    end else if (irq_set.link_up) begin
      link_was_up_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (write_ok && ctrl_hit && (word_addr == WORD_BITS'(URA_REG_IRQ_STATUS >> 2))) begin
      irq_status_q <= (irq_status_q & ~write_ones.irq.irq) | irq_set;
    end else if (irq_set != '0) begin
      irq_status_q <= irq_status_q | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Counters
  logic [URA_NUM_PHY_LANES-1:0][URA_FLIT_WORDS-1:0] lane_hits;

  for (genvar l = 0; l < URA_NUM_PHY_LANES; l++) begin : g_lane_hits
    for (genvar w = 0; w < URA_FLIT_WORDS; w++) begin : g_word
      assign lane_hits[l][w] = itg_evt_q.word_corrected[w] &&
          (word_lane_q[w] == URA_PHY_LANE_IDX_BITS'(l));
    end
  end

  always_comb begin
    count_add = '0;
    count_add[URA_CNT_FLITS_SENT] = URA_COUNTER_ADD_BITS'(rty_evt_q.flit_sent);
    count_add[URA_CNT_FLITS_RCVD] = URA_COUNTER_ADD_BITS'(rty_evt_q.flit_rcvd);
    count_add[URA_CNT_CRC_ERR] = URA_COUNTER_ADD_BITS'(itg_evt_q.crc_err);
    count_add[URA_CNT_FEC_UNCORR] = URA_COUNTER_ADD_BITS'(itg_evt_q.uncorrectable);
    for (int w = 0; w < URA_FEC_WAYS; w++) begin
      count_add[URA_CNT_FEC_CORR_WAY0+w] = URA_COUNTER_ADD_BITS'(itg_evt_q.corrected[w]);
    end
    count_add[URA_CNT_NAK_SENT] = URA_COUNTER_ADD_BITS'(rty_evt_q.nak_sent);
    count_add[URA_CNT_NAK_RCVD] = URA_COUNTER_ADD_BITS'(rty_evt_q.nak_rcvd);
    count_add[URA_CNT_REPLAYS] = URA_COUNTER_ADD_BITS'(rty_evt_q.replay);
    count_add[URA_CNT_ACK_TIMEOUTS] = URA_COUNTER_ADD_BITS'(rty_evt_q.ack_timeout);
    count_add[URA_CNT_SEQ_GAPS] = URA_COUNTER_ADD_BITS'(rty_evt_q.seq_gap);
    count_add[URA_CNT_DUP_DROPS] = URA_COUNTER_ADD_BITS'(rty_evt_q.dup_drop);
    count_add[URA_CNT_FIFO_DROPS] = URA_COUNTER_ADD_BITS'(rty_evt_q.fifo_drop);
    count_add[URA_CNT_PROTOCOL_ERRORS] = protocol_errors;
    count_add[URA_CNT_RECOVERIES] = URA_COUNTER_ADD_BITS'(lan_evt_q.recovery);
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      count_add[URA_CNT_LANE_MARKER_ERR+l] = URA_COUNTER_ADD_BITS'(lan_evt_q.marker_err[l]);
    end

    // Corrected words land on the physical lane that carried them. Each lane
    // counts its hits with a population count, because a chain of indexed
    // adds over the 16 words ran 56 logic levels deep. The adds are wide
    // enough for all 16 words on one lane, whatever the map says.
    for (int l = 0; l < URA_NUM_PHY_LANES; l++) begin
      count_add[URA_CNT_LANE_CORR+l] = URA_COUNTER_ADD_BITS'($countones(lane_hits[l]));
    end

    count_add[URA_CNT_STRM_IN_DROPS] = URA_COUNTER_ADD_BITS'(strm_in_drops_q);
    count_add[URA_CNT_STRM_OUT_DROPS] = URA_COUNTER_ADD_BITS'(strm_out_drops_q);
    count_add[URA_CNT_STRM_TRUNC] = URA_COUNTER_ADD_BITS'(strm_out_trunc_q);
    count_add[URA_CNT_MSG_DROPS] = URA_COUNTER_ADD_BITS'(msg_drops_q);
  end

  for (genvar c = 0; c < URA_COUNTERS; c++) begin : g_clear
    assign count_clear[c] = write_ok && counter_hit && (counter_index == URA_COUNTER_INDEX_BITS'(c));
  end

  ura_prt_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .count_add(count_add),
      .count_clear(count_clear),
      .count_value(count_value)
  );

  // Parser table
  ura_prt_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(write_ok && table_hit),
      .write_index(table_index),
      .write_word(table_word),
      .write_data(write_merged),
      .read_index(table_index),
      .read_word(table_word),
      .read_data(table_read_data),
      .csr_prs_table(csr_prs_table)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // link-up comes from the state, not the event
  logic unused_evt;
  assign unused_evt = lan_evt_q.trained;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
