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

  // Byte strobes of the next bus write, all set but for apb_write_strobed
  logic [3:0] call_strb = 4'hF;

  // The format set of the adapters, from the top-level build
  bit dense_build;
  bit seq_build;

  initial begin
    dense_build = (tb_top.FORMAT == ura_fmt_rom_pkg::FMT_SET_DENSE);
    seq_build = (tb_top.FORMAT == ura_fmt_rom_pkg::FMT_SET_SEQ);
    if (dense_build) slot_layout_dense = 1'b1;
    if (seq_build) slot_layout_seq = 1'b1;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = '0;
  end

  // Bus cycle, run only by the bus process below
  task automatic apb_cycle(input logic [URA_APB_ADDR_BITS-1:0] addr, input bit write,
                           input logic [URA_APB_DATA_BITS-1:0] wdata,
                           output logic [URA_APB_DATA_BITS-1:0] rdata, output bit slverr);
    int waited;
    @(posedge clk);
    paddr <= addr;
    pwrite <= write;
    pwdata <= wdata;
    pstrb <= call_strb;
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
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Every call goes to one bus process as a short request. Verilator inlines
  // tasks at each call site, so keeping the bus and table code in that one
  // process keeps the testbench build small.
  typedef enum {
    FW_ACCESS,
    FW_DEFAULT_TABLE
  } fw_op_e;

  bit                          call_busy;
  int unsigned                 call_count;
  int unsigned                 done_count;
  fw_op_e                      call_op;
  logic [URA_APB_ADDR_BITS-1:0] call_addr;
  bit                          call_write;
  logic [URA_APB_DATA_BITS-1:0] call_wdata;
  logic [URA_APB_DATA_BITS-1:0] call_rdata;
  bit                          call_slverr;
  ura_fec_e                    call_fec;

  task automatic fw_call(input fw_op_e op);
    call_op = op;
    call_count++;
    wait (done_count == call_count);
  endtask

  initial begin
    forever begin
      wait (call_count != done_count);
      case (call_op)
        FW_ACCESS: apb_cycle(call_addr, call_write, call_wdata, call_rdata, call_slverr);
        default: default_table_writes(call_fec);
      endcase
      done_count = call_count;
    end
  end

  task automatic apb_access(input logic [URA_APB_ADDR_BITS-1:0] addr, input bit write,
                            input logic [URA_APB_DATA_BITS-1:0] wdata,
                            output logic [URA_APB_DATA_BITS-1:0] rdata, output bit slverr);
    while (call_busy) @(posedge clk);
    call_busy = 1'b1;
    call_addr = addr;
    call_write = write;
    call_wdata = wdata;
    fw_call(FW_ACCESS);
    rdata = call_rdata;
    slverr = call_slverr;
    last_slverr = call_slverr;
    call_busy = 1'b0;
  endtask

  // A write with its own byte strobes
  task automatic apb_write_strobed(input logic [URA_APB_ADDR_BITS-1:0] addr,
                                   input logic [URA_APB_DATA_BITS-1:0] data,
                                   input logic [3:0] strobes, output bit slverr);
    while (call_busy) @(posedge clk);
    call_busy = 1'b1;
    call_addr = addr;
    call_write = 1'b1;
    call_wdata = data;
    call_strb = strobes;
    fw_call(FW_ACCESS);
    slverr = call_slverr;
    last_slverr = call_slverr;
    call_strb = 4'hF;
    call_busy = 1'b0;
  endtask

  // Accesses back to back: each setup phase follows the previous access phase
  // with PSEL held high, so the bus is never idle between them
  task automatic apb_back_to_back(input logic [URA_APB_ADDR_BITS-1:0] addrs[$],
                                  input bit writes[$], input logic [URA_APB_DATA_BITS-1:0] data[$],
                                  input logic [3:0] strobes[$],
                                  output logic [URA_APB_DATA_BITS-1:0] read_data[$],
                                  output bit slverrs[$]);
    int waited;
    while (call_busy) @(posedge clk);
    call_busy = 1'b1;
    read_data.delete();
    slverrs.delete();
    @(posedge clk);
    foreach (addrs[i]) begin
      paddr <= addrs[i];
      pwrite <= writes[i];
      pwdata <= data[i];
      pstrb <= strobes[i];
      psel <= 1'b1;
      penable <= 1'b0;
      @(posedge clk);
      penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > APB_TIMEOUT) begin
          tb_fail($sformatf("firmware %s: no PREADY at address %03x", side_name(SIDE), addrs[i]));
        end
      end while (!pready);
      read_data.push_back(prdata);
      slverrs.push_back(pslverr);
    end
    psel <= 1'b0;
    penable <= 1'b0;
    pstrb <= 4'hF;
    call_busy = 1'b0;
  endtask

  // An access phase held on the bus with no wait for PREADY, for reset checks only
  task automatic hold_access(input logic [URA_APB_ADDR_BITS-1:0] addr);
    paddr = addr;
    pwrite = 1'b0;
    pwdata = '0;
    psel = 1'b1;
    penable = 1'b1;
  endtask

  task automatic release_bus();
    psel = 1'b0;
    penable = 1'b0;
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

  // Parser table writes, as firmware would make them
  typedef struct {
    logic [URA_APB_ADDR_BITS-1:0] addr;
    logic [URA_APB_DATA_BITS-1:0] data;
  } fw_write_t;

  function automatic fw_write_t slot_write(input int slot_type, input int chan, input int len_base,
                                           input int len_offset, input int len_width,
                                           input int next_state);
    fw_write_t write;
    write.data = '0;
    write.data[0] = 1'b1;
    write.data[3:1] = 3'(chan);
    write.data[4] = 1'(next_state);
    write.data[13:8] = 6'(len_base);
    write.data[18:16] = 3'(len_width);
    write.data[28:20] = 9'(len_offset);
    write.addr = 12'(int'(REG_PRS_CTRL) + int'(REG_PRS_STRIDE) * slot_type);
    return write;
  endfunction

  function automatic fw_write_t entry_write(input int slot_type, input int field, input int offset,
                                            input int width);
    fw_write_t write;
    write.data = '0;
    write.data[8:0] = 9'(offset);
    write.data[21:16] = 6'(width - 1);
    write.data[31] = 1'b1;
    write.addr = 12'(int'(REG_PRS_CTRL) + int'(REG_PRS_STRIDE) * slot_type + 4 + 4 * field);
    return write;
  endfunction

  task automatic ura_parse_slot(input int slot_type, input int chan, input int len_base,
                                input int len_offset, input int len_width, input int next_state);
    fw_write_t write;
    write = slot_write(slot_type, chan, len_base, len_offset, len_width, next_state);
    apb_write_ok(write.addr, write.data);
  endtask

  task automatic ura_parse_entry(input int slot_type, input int field, input int offset,
                                 input int width);
    fw_write_t write;
    write = entry_write(slot_type, field, offset, width);
    apb_write_ok(write.addr, write.data);
  endtask

  // Chunk bytes of a stream slot spread over lanes of eight bytes
  function automatic void chunk_writes(ref fw_write_t writes[$], input int slot_type,
                                       input int start_bit, input int bytes);
    for (int lane = 0; lane < 7 && 8 * lane < bytes; lane++) begin
      int lane_bytes;
      lane_bytes = bytes - 8 * lane;
      if (lane_bytes > 8) lane_bytes = 8;
      writes.push_back(entry_write(slot_type, lane, start_bit + 64 * lane, 8 * lane_bytes));
    end
  endfunction

  // Default parser table, state 0, for the FEC mode the link comes up in
  task automatic program_default_table(input ura_fec_e fec);
    while (call_busy) @(posedge clk);
    call_busy = 1'b1;
    call_fec = fec;
    fw_call(FW_DEFAULT_TABLE);
    call_busy = 1'b0;
  endtask

  function automatic void default_table(input ura_fec_e fec, ref fw_write_t writes[$]);
    int payload;
    payload = (fec == URA_FEC_SSC3) ? URA_PAYLOAD_FEC_BYTES : URA_PAYLOAD_MAX_BYTES;

    writes.push_back(slot_write(int'(URA_SLOT_AR), int'(URA_CHAN_AR), 14, 0, 0, 0));
    writes.push_back(entry_write(int'(URA_SLOT_AR), 0, 8, 64));
    writes.push_back(entry_write(int'(URA_SLOT_AR), 1, 72, 37));

    writes.push_back(slot_write(int'(URA_SLOT_AW), int'(URA_CHAN_AW), 14, 0, 0, 0));
    writes.push_back(entry_write(int'(URA_SLOT_AW), 0, 8, 64));
    writes.push_back(entry_write(int'(URA_SLOT_AW), 1, 72, 37));

    writes.push_back(slot_write(int'(URA_SLOT_W_FULL), int'(URA_CHAN_W), 18, 0, 0, 0));
    writes.push_back(entry_write(int'(URA_SLOT_W_FULL), 0, 8, 64));
    writes.push_back(entry_write(int'(URA_SLOT_W_FULL), 1, 72, 64));
    writes.push_back(entry_write(int'(URA_SLOT_W_FULL), 2, 136, 1));

    writes.push_back(slot_write(int'(URA_SLOT_W_PART), int'(URA_CHAN_W), 19, 0, 0, 0));
    writes.push_back(entry_write(int'(URA_SLOT_W_PART), 0, 24, 64));
    writes.push_back(entry_write(int'(URA_SLOT_W_PART), 1, 88, 64));
    writes.push_back(entry_write(int'(URA_SLOT_W_PART), 2, 4, 17));

    writes.push_back(slot_write(int'(URA_SLOT_R), int'(URA_CHAN_R), 18, 0, 0, 0));
    writes.push_back(entry_write(int'(URA_SLOT_R), 0, 16, 64));
    writes.push_back(entry_write(int'(URA_SLOT_R), 1, 80, 64));
    writes.push_back(entry_write(int'(URA_SLOT_R), 2, 4, 11));

    writes.push_back(slot_write(int'(URA_SLOT_B), int'(URA_CHAN_B), 2, 0, 0, 0));
    writes.push_back(entry_write(int'(URA_SLOT_B), 0, 4, 10));

    writes.push_back(slot_write(int'(URA_SLOT_MSG), int'(URA_CHAN_MSG), 9, 0, 0, 0));
    writes.push_back(entry_write(int'(URA_SLOT_MSG), 0, 8, 64));

    // Stream chunks: the count sits at lane 7 bits 15:10
    writes.push_back(slot_write(int'(URA_SLOT_STRM_MID), int'(URA_CHAN_STRM), payload, 0, 0, 0));
    chunk_writes(writes, int'(URA_SLOT_STRM_MID), 8, payload - 1);
    if (payload - 1 > 56) writes.push_back(entry_write(int'(URA_SLOT_STRM_MID), 7, 8 + 448, 8));

    writes.push_back(slot_write(int'(URA_SLOT_STRM_FIRST), int'(URA_CHAN_STRM), payload, 0, 0, 0));
    chunk_writes(writes, int'(URA_SLOT_STRM_FIRST), 16, payload - 2);
    writes.push_back(entry_write(int'(URA_SLOT_STRM_FIRST), 7, 4, 9));

    writes.push_back(slot_write(int'(URA_SLOT_STRM_LAST), int'(URA_CHAN_STRM), 3, 14, 6, 0));
    chunk_writes(writes, int'(URA_SLOT_STRM_LAST), 24, payload - 3);
    writes.push_back(entry_write(int'(URA_SLOT_STRM_LAST), 7, 4, 16));

    writes.push_back(slot_write(int'(URA_SLOT_STRM_JOIN), int'(URA_CHAN_STRM), 4, 14, 6, 0));
    chunk_writes(writes, int'(URA_SLOT_STRM_JOIN), 32, payload - 4);
    writes.push_back(entry_write(int'(URA_SLOT_STRM_JOIN), 7, 4, 22));

    if (dense_build) dense_table(writes);
    if (seq_build) seq_table(writes);
  endfunction

  // Entries of the sequenced set that differ from the default table. The
  // check field of the address slots is not read.
  function automatic void seq_table(ref fw_write_t writes[$]);
    writes.push_back(slot_write(int'(URA_SLOT_AR), int'(URA_CHAN_AR), 16, 0, 0, 0));
    writes.push_back(slot_write(int'(URA_SLOT_AW), int'(URA_CHAN_AW), 16, 0, 0, 0));

    writes.push_back(slot_write(int'(URA_SLOT_MSG), int'(URA_CHAN_MSG), 5, 4, 3, 0));
    writes.push_back(entry_write(int'(URA_SLOT_MSG), 0, 8, 64));
  endfunction

  // Entries of the dense set that differ from the default table
  function automatic void dense_table(ref fw_write_t writes[$]);
    writes.push_back(slot_write(int'(URA_SLOT_W_FULL), int'(URA_CHAN_W), 17, 0, 0, 0));
    writes.push_back(entry_write(int'(URA_SLOT_W_FULL), 0, 8, 64));
    writes.push_back(entry_write(int'(URA_SLOT_W_FULL), 1, 72, 64));
    writes.push_back(entry_write(int'(URA_SLOT_W_FULL), 2, 4, 1));

    writes.push_back(slot_write(int'(URA_SLOT_MSG), int'(URA_CHAN_MSG), 5, 4, 3, 0));
    writes.push_back(entry_write(int'(URA_SLOT_MSG), 0, 8, 64));

    writes.push_back(slot_write(12, int'(URA_CHAN_AR), 9, 0, 0, 0));
    writes.push_back(entry_write(12, 0, 40, 32));
    writes.push_back(entry_write(12, 1, 4, 29));

    writes.push_back(slot_write(13, int'(URA_CHAN_AW), 9, 0, 0, 0));
    writes.push_back(entry_write(13, 0, 40, 32));
    writes.push_back(entry_write(13, 1, 4, 29));
  endfunction

  task automatic default_table_writes(input ura_fec_e fec);
    fw_write_t writes[$];
    logic [URA_APB_DATA_BITS-1:0] unused;
    bit slverr;
    default_table(fec, writes);
    foreach (writes[i]) begin
      apb_cycle(writes[i].addr, 1'b1, writes[i].data, unused, slverr);
      if (slverr) begin
        tb_fail($sformatf("firmware %s: PSLVERR writing %08x to %03x", side_name(SIDE),
                          writes[i].data, writes[i].addr));
      end
    end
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
