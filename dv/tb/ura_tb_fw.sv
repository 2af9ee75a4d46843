// Firmware calls of one adapter on its APB port
`timescale 1ps / 1ps
module ura_tb_fw
  import ura_pkg::*;
  import ura_tb_pkg::*;
#(
    parameter int SIDE = 0
) (
    input  logic                         clk,
    output logic [URA_APB_ADDR_BITS-1:0] paddr,
    output logic                         psel,
    output logic                         penable,
    output logic                         pwrite,
    output logic [URA_APB_DATA_BITS-1:0] pwdata,
    output logic [                  3:0] pstrb,
    output logic [                  2:0] pprot,
    input  logic                         pready,
    input  logic [URA_APB_DATA_BITS-1:0] prdata,
    input  logic                         pslverr
);

  localparam int APB_TIMEOUT = 64;

  bit last_slverr;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = '0;
  end

  task automatic apb_access(input logic [URA_APB_ADDR_BITS-1:0] addr, input bit write,
                            input logic [URA_APB_DATA_BITS-1:0] wdata,
                            output logic [URA_APB_DATA_BITS-1:0] rdata, output bit slverr);
    int waited;
    @(posedge clk);
    paddr <= addr;
    pwrite <= write;
    pwdata <= wdata;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > APB_TIMEOUT) begin
        tb_fail($sformatf("firmware %s: no PREADY at address %03x", side_name(SIDE), addr));
      end
    end while (!pready);
    rdata = prdata;
    slverr = pslverr;
    last_slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [URA_APB_ADDR_BITS-1:0] addr,
                           input logic [URA_APB_DATA_BITS-1:0] data);
    logic [URA_APB_DATA_BITS-1:0] unused;
    bit slverr;
    apb_access(addr, 1'b1, data, unused, slverr);
  endtask

  task automatic apb_read(input logic [URA_APB_ADDR_BITS-1:0] addr,
                          output logic [URA_APB_DATA_BITS-1:0] data);
    bit slverr;
    apb_access(addr, 1'b0, '0, data, slverr);
  endtask

  // Writes that must succeed
  task automatic apb_write_ok(input logic [URA_APB_ADDR_BITS-1:0] addr,
                              input logic [URA_APB_DATA_BITS-1:0] data);
    apb_write(addr, data);
    if (last_slverr) begin
      tb_fail($sformatf("firmware %s: PSLVERR writing %08x to %03x", side_name(SIDE), data, addr));
    end
  endtask

  task automatic ura_link_up(input int lanes, input logic [1:0] spare_mask, input ura_fec_e fec);
    logic [1:0] width_cap;
    width_cap = (lanes == 16) ? URA_WIDTH_16 : (lanes == 8) ? URA_WIDTH_8 : URA_WIDTH_4;
    apb_write_ok(REG_LINK_CTRL, {23'd0, 1'(fec), 2'b00, spare_mask, width_cap, 2'b01});
  endtask

  task automatic ura_link_down();
    logic [URA_APB_DATA_BITS-1:0] control;
    apb_read(REG_LINK_CTRL, control);
    apb_write_ok(REG_LINK_CTRL, (control & 32'hFFFF_FFFC) | 32'h2);
  endtask

  task automatic ura_parse_slot(input int slot_type, input int chan, input int len_base,
                                input int len_offset, input int len_width, input int next_state);
    logic [URA_APB_DATA_BITS-1:0] control;
    control = '0;
    control[0] = 1'b1;
    control[3:1] = 3'(chan);
    control[4] = 1'(next_state);
    control[13:8] = 6'(len_base);
    control[18:16] = 3'(len_width);
    control[28:20] = 9'(len_offset);
    apb_write_ok(12'(int'(REG_PRS_CTRL) + int'(REG_PRS_STRIDE) * slot_type), control);
  endtask

  task automatic ura_parse_entry(input int slot_type, input int field, input int offset,
                                 input int width);
    logic [URA_APB_DATA_BITS-1:0] control;
    control = '0;
    control[8:0] = 9'(offset);
    control[21:16] = 6'(width - 1);
    control[31] = 1'b1;
    apb_write_ok(12'(int'(REG_PRS_CTRL) + int'(REG_PRS_STRIDE) * slot_type + 4 + 4 * field),
                 control);
  endtask

  // Chunk bytes of a stream slot spread over lanes of eight bytes
  task automatic parse_chunk_fields(input int slot_type, input int start_bit, input int bytes);
    for (int lane = 0; lane < 7 && 8 * lane < bytes; lane++) begin
      int lane_bytes;
      lane_bytes = bytes - 8 * lane;
      if (lane_bytes > 8) lane_bytes = 8;
      ura_parse_entry(slot_type, lane, start_bit + 64 * lane, 8 * lane_bytes);
    end
  endtask

  // Default parser table, state 0, for the FEC mode the link comes up in
  task automatic program_default_table(input ura_fec_e fec);
    int payload;
    payload = (fec == URA_FEC_SSC3) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;

    ura_parse_slot(int'(URA_SLOT_AR), int'(URA_CHAN_AR), 14, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_AR), 0, 8, 64);
    ura_parse_entry(int'(URA_SLOT_AR), 1, 72, 37);

    ura_parse_slot(int'(URA_SLOT_AW), int'(URA_CHAN_AW), 14, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_AW), 0, 8, 64);
    ura_parse_entry(int'(URA_SLOT_AW), 1, 72, 37);

    ura_parse_slot(int'(URA_SLOT_W_FULL), int'(URA_CHAN_W), 18, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_W_FULL), 0, 8, 64);
    ura_parse_entry(int'(URA_SLOT_W_FULL), 1, 72, 64);
    ura_parse_entry(int'(URA_SLOT_W_FULL), 2, 136, 1);

    ura_parse_slot(int'(URA_SLOT_W_PART), int'(URA_CHAN_W), 19, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_W_PART), 0, 24, 64);
    ura_parse_entry(int'(URA_SLOT_W_PART), 1, 88, 64);
    ura_parse_entry(int'(URA_SLOT_W_PART), 2, 4, 17);

    ura_parse_slot(int'(URA_SLOT_R), int'(URA_CHAN_R), 18, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_R), 0, 16, 64);
    ura_parse_entry(int'(URA_SLOT_R), 1, 80, 64);
    ura_parse_entry(int'(URA_SLOT_R), 2, 4, 11);

    ura_parse_slot(int'(URA_SLOT_B), int'(URA_CHAN_B), 2, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_B), 0, 4, 10);

    ura_parse_slot(int'(URA_SLOT_MSG), int'(URA_CHAN_MSG), 9, 0, 0, 0);
    ura_parse_entry(int'(URA_SLOT_MSG), 0, 8, 64);

    // Stream chunks: the count sits at lane 7 bits 15:10
    ura_parse_slot(int'(URA_SLOT_STRM_MID), int'(URA_CHAN_STRM), payload, 0, 0, 0);
    parse_chunk_fields(int'(URA_SLOT_STRM_MID), 8, payload - 1);
    if (payload - 1 > 56) ura_parse_entry(int'(URA_SLOT_STRM_MID), 7, 8 + 448, 8);

    ura_parse_slot(int'(URA_SLOT_STRM_FIRST), int'(URA_CHAN_STRM), payload, 0, 0, 0);
    parse_chunk_fields(int'(URA_SLOT_STRM_FIRST), 16, payload - 2);
    ura_parse_entry(int'(URA_SLOT_STRM_FIRST), 7, 4, 9);

    ura_parse_slot(int'(URA_SLOT_STRM_LAST), int'(URA_CHAN_STRM), 3, 14, 6, 0);
    parse_chunk_fields(int'(URA_SLOT_STRM_LAST), 24, payload - 3);
    ura_parse_entry(int'(URA_SLOT_STRM_LAST), 7, 4, 16);

    ura_parse_slot(int'(URA_SLOT_STRM_JOIN), int'(URA_CHAN_STRM), 4, 14, 6, 0);
    parse_chunk_fields(int'(URA_SLOT_STRM_JOIN), 32, payload - 4);
    ura_parse_entry(int'(URA_SLOT_STRM_JOIN), 7, 4, 22);
  endtask

  task automatic link_state(output ura_link_state_e state);
    logic [URA_APB_DATA_BITS-1:0] status;
    apb_read(REG_LINK_STATUS, status);
    state = ura_link_state_e'(status[2:0]);
  endtask

  task automatic wait_state(input ura_link_state_e wanted, input int timeout_cycles);
    ura_link_state_e state;
    longint unsigned start;
    start = cycle;
    forever begin
      link_state(state);
      if (state == wanted) break;
      if (cycle - start > longint'(timeout_cycles)) begin
        tb_fail($sformatf(
                "firmware %s: LINK_STATUS.STATE %0d, not %0d after %0d cycles",
                side_name(
                    SIDE
                ),
                state,
                wanted,
                timeout_cycles
                ));
      end
      repeat (8) @(posedge clk);
    end
  endtask

  task automatic check_id();
    logic [URA_APB_DATA_BITS-1:0] value;
    apb_read(REG_ID, value);
    if (value != ID_VALUE) begin
      tb_fail($sformatf(
              "firmware %s: ID reads %08x, expected %08x", side_name(SIDE), value, ID_VALUE));
    end
  endtask

endmodule
