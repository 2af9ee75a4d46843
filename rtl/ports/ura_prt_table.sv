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
    input logic [URA_APB_DATA_BITS-1:0] write_data,
    input logic [URA_PRS_INDEX_BITS-1:0] read_index,
    input logic [URA_PRS_WORD_BITS-1:0] read_word,
    output logic [URA_APB_DATA_BITS-1:0] read_data,
    output ura_prs_table_t csr_prs_table
);

  ura_prs_table_t table_q;
  ura_prs_entry_t read_entry;
  ura_prs_field_t read_field;

  assign csr_prs_table = table_q;

  // Word 0 is the control word, words 1 to 8 the fields
  for (genvar e = 0; e < URA_PRS_ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q[e] <= '0;
      end else if (write_en && (write_index == URA_PRS_INDEX_BITS'(e))) begin
        if (write_word == '0) begin
          table_q[e].valid <= write_data[URA_PRS_VALID];
          table_q[e].chan <= ura_chan_e'(write_data[URA_PRS_CHAN_LSB+:3]);
          table_q[e].next_state <= write_data[URA_PRS_NEXT_STATE];
          table_q[e].len_base <= write_data[URA_PRS_LEN_BASE_LSB+:6];
          table_q[e].len_width <= write_data[URA_PRS_LEN_WIDTH_LSB+:3];
          table_q[e].len_offset <= write_data[URA_PRS_LEN_OFFSET_LSB+:9];
        end else begin
          table_q[e].field[write_word[2:0]-3'd1].offset <= write_data[URA_PRS_FIELD_OFFSET_LSB+:9];
          table_q[e].field[write_word[2:0]-3'd1].width_m1 <= write_data[URA_PRS_FIELD_WIDTH_LSB+:6];
          table_q[e].field[write_word[2:0]-3'd1].en <= write_data[URA_PRS_FIELD_EN];
        end
      end
    end
  end

  // Read back
  assign read_entry = table_q[read_index];
  assign read_field = read_entry.field[read_word[2:0]-3'd1];

  always_comb begin
    read_data = '0;
    if (read_word == '0) begin
      read_data[URA_PRS_VALID] = read_entry.valid;
      read_data[URA_PRS_CHAN_LSB+:3] = read_entry.chan;
      read_data[URA_PRS_NEXT_STATE] = read_entry.next_state;
      read_data[URA_PRS_LEN_BASE_LSB+:6] = read_entry.len_base;
      read_data[URA_PRS_LEN_WIDTH_LSB+:3] = read_entry.len_width;
      read_data[URA_PRS_LEN_OFFSET_LSB+:9] = read_entry.len_offset;
    end else begin
      read_data[URA_PRS_FIELD_OFFSET_LSB+:9] = read_field.offset;
      read_data[URA_PRS_FIELD_WIDTH_LSB+:6] = read_field.width_m1;
      read_data[URA_PRS_FIELD_EN] = read_field.en;
    end
  end

endmodule
