// Payload FIFO that shows its two oldest flits and pops up to two a cycle
//
// We shift the entries toward entry 0 instead of reading through pointers,
// so the framer sees the head and next flits straight from flops and no
// pointer register fans out to a word multiplexer. The pop count arrives
// late in the cycle, so every candidate is formed beforehand and the pop
// count only selects among them.
module ura_prs_fifo
  import ura_pkg::*;
  import ura_prs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic write_valid,
    input ura_prs_flit_t write_flit,
    output logic write_room,
    input logic [URA_PRS_POP_BITS-1:0] pop_count,
    output ura_prs_flit_t head_flit,
    output ura_prs_flit_t next_flit,
    output logic head_credit_next,
    output logic head_present,
    output logic next_present,
    output logic [URA_PRS_STRIP_COPIES-1:0] next_strip,
    output logic [URA_PRS_COUNT_BITS-1:0] count
);

  localparam int unsigned POP_OPTIONS = 3;

  ura_prs_flit_t entry_q[URA_PRS_FIFO_DEPTH];
  logic [URA_PRS_COUNT_BITS-1:0] count_q;
  logic [URA_PRS_COUNT_BITS-1:0] count_pushed;
  logic push;

  // Room and reads from registered state only
  assign write_room = (count_q != URA_PRS_COUNT_BITS'(URA_PRS_FIFO_DEPTH));
  assign push = write_valid && write_room;
  assign head_flit = entry_q[0];
  assign next_flit = entry_q[1];
  assign count = count_q;

  // Candidate for each entry and pop count
  ura_prs_flit_t candidate[POP_OPTIONS][URA_PRS_FIFO_DEPTH];
  logic [URA_PRS_FIFO_DEPTH-1:0] write_here_stay;

  for (genvar pop = 0; pop < POP_OPTIONS; pop++) begin : g_pop
    for (genvar index = 0; index < URA_PRS_FIFO_DEPTH; index++) begin : g_entry
      if (index + pop < URA_PRS_FIFO_DEPTH) begin : g_move
        logic write_here;

        assign write_here = push && (count_q == URA_PRS_COUNT_BITS'(index + pop));
        assign candidate[pop][index] = write_here ? write_flit : entry_q[index+pop];
        if (pop == 0) begin : g_stay
          assign write_here_stay[index] = write_here;
        end
      end else begin : g_tail
        // Nothing sits past the last entry, and a full FIFO takes no write
        assign candidate[pop][index] = write_flit;
      end
    end
  end

  // Credit flag of the head after this cycle's pop and write
  always_comb begin
    case (pop_count)
      2'd1: head_credit_next = candidate[1][0].credit;
      2'd2: head_credit_next = candidate[2][0].credit;
      default: head_credit_next = candidate[0][0].credit;
    endcase
  end

  // Occupancy
  assign count_pushed = count_q + URA_PRS_COUNT_BITS'(push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else begin
      count_q <= count_pushed - URA_PRS_COUNT_BITS'(pop_count);
    end
  end

  // Presence of head and next, and the credit strip select of next, for the
  // following cycle. They are formed for every pop count from the count and
  // the write, so the pop count only selects, and the count flop no longer
  // fans out into the framer and the join multiplexers.
  logic [POP_OPTIONS-1:0] head_after;
  logic [POP_OPTIONS-1:0] next_after;
  logic [POP_OPTIONS-1:0] strip_after;
  logic head_present_next;
  logic next_present_next;
  logic next_strip_next;

  for (genvar pop = 0; pop < POP_OPTIONS; pop++) begin : g_after
    assign head_after[pop]  = (count_pushed > URA_PRS_COUNT_BITS'(pop));
    assign next_after[pop]  = (count_pushed > URA_PRS_COUNT_BITS'(pop + 1));
    assign strip_after[pop] = next_after[pop] && candidate[pop][1].credit;
  end

  always_comb begin
    case (pop_count)
      2'd1: begin
        head_present_next = head_after[1];
        next_present_next = next_after[1];
        next_strip_next   = strip_after[1];
      end
      2'd2: begin
        head_present_next = head_after[2];
        next_present_next = next_after[2];
        next_strip_next   = strip_after[2];
      end
      default: begin
        head_present_next = head_after[0];
        next_present_next = next_after[0];
        next_strip_next   = strip_after[0];
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_present <= 1'b0;
      next_present <= 1'b0;
    end else if (clear) begin
      head_present <= 1'b0;
      next_present <= 1'b0;
    end else begin
      head_present <= head_present_next;
      next_present <= next_present_next;
    end
  end

  // Synthesis merges register bits with the same input, even within one
  // keep block, so every strip copy gets its own block.
  for (genvar copy = 0; copy < URA_PRS_STRIP_COPIES; copy++) begin : g_strip
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_strip[copy] <= 1'b0;
      end else if (clear) begin
        next_strip[copy] <= 1'b0;
      end else begin
        next_strip[copy] <= next_strip_next;
      end
    end
  end

  // Storage holds data only, so it needs no reset
  for (genvar index = 0; index < URA_PRS_FIFO_DEPTH; index++) begin : g_store
    logic load;
    ura_prs_flit_t load_flit;

    assign load = (pop_count != '0) || write_here_stay[index];

    always_comb begin
      case (pop_count)
        2'd1: load_flit = candidate[1][index];
        2'd2: load_flit = candidate[2][index];
        default: load_flit = candidate[0][index];
      endcase
    end

    always_ff @(posedge clk) begin
      if (load && !clear) begin
        entry_q[index] <= load_flit;
      end
    end
  end

endmodule
