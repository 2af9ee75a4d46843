// Parser table storage with word access from the register file
module ura_prt_table
  import ura_pkg::*;
  import ura_ports_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic write_en,
    input logic [URA_PRS_INDEX_BITS-1:0] write_index,
    input logic [URA_PRS_WORD_BITS-1:0] write_word,
    input ura_reg_word_t write_data,
    input logic [URA_PRS_INDEX_BITS-1:0] read_index,
    input logic [URA_PRS_WORD_BITS-1:0] read_word,
    output ura_reg_word_t read_data,
    output ura_prs_table_t csr_prs_table
);

  ura_prs_table_t table_q;
  ura_prs_entry_t read_entry;
  ura_prs_field_t read_field;
  logic [URA_PRS_FIELD_INDEX_BITS-1:0] write_field_index;
  logic [URA_PRS_FIELD_INDEX_BITS-1:0] read_field_index;

  assign csr_prs_table = table_q;

  // Word 0 is the control word, words 1 to 8 the fields
  assign write_field_index = write_word[URA_PRS_FIELD_INDEX_BITS-1:0] - URA_PRS_FIELD_INDEX_BITS'(1);

  for (genvar e = 0; e < URA_PRS_ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q[e] <= '0;
      end else if (write_en && (write_index == URA_PRS_INDEX_BITS'(e))) begin
        if (write_word == '0) begin
          table_q[e].valid <= write_data.prs_ctrl.valid;
          table_q[e].chan <= ura_chan_e'(write_data.prs_ctrl.chan);
          table_q[e].next_state <= write_data.prs_ctrl.next_state;
          table_q[e].len_base <= write_data.prs_ctrl.len_base;
          table_q[e].len_width <= write_data.prs_ctrl.len_width;
          table_q[e].len_offset <= write_data.prs_ctrl.len_offset;
        end else begin
          table_q[e].field[write_field_index].offset <= write_data.prs_field.offset;
          table_q[e].field[write_field_index].width_m1 <= write_data.prs_field.width_m1;
          table_q[e].field[write_field_index].en <= write_data.prs_field.en;
        end
      end
    end
  end

  // Read back
  assign read_entry = table_q[read_index];
  assign read_field_index = read_word[URA_PRS_FIELD_INDEX_BITS-1:0] - URA_PRS_FIELD_INDEX_BITS'(1);
  assign read_field = read_entry.field[read_field_index];

  always_comb begin
    read_data = '0;
    if (read_word == '0) begin
      read_data.prs_ctrl.valid = read_entry.valid;
      read_data.prs_ctrl.chan = read_entry.chan;
      read_data.prs_ctrl.next_state = read_entry.next_state;
      read_data.prs_ctrl.len_base = read_entry.len_base;
      read_data.prs_ctrl.len_width = read_entry.len_width;
      read_data.prs_ctrl.len_offset = read_entry.len_offset;
    end else begin
      read_data.prs_field.offset = read_field.offset;
      read_data.prs_field.width_m1 = read_field.width_m1;
      read_data.prs_field.en = read_field.en;
    end
  end

endmodule
