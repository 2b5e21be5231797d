// Quality verdicts held until their bits reach the back of the delay line.
// Verdicts from the lock-quality check queue up in arrival order, and each lane of the
// delayed word is compared with the oldest one only. A lane that it covers takes its
// erase flag, and a lane that no verdict covers yet is erased.

`include "sw_assert.svh"

module sw_framer_verdict
  import sw_pkg::*;
  import sw_framer_pkg::*;
#(
    parameter int DEPTH = VERDICTS
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  quality_verdict_t verdict_i,
    input  logic             word_valid_i,
    input  bit_index_t       word_index_i,
    output lane_mask_t       erase_o,
    output lane_mask_t       uncovered_o
);

  localparam int PTR_W = $clog2(DEPTH);

  typedef struct packed {
    bit_index_t last;
    logic       erase;
  } entry_t;

  entry_t [DEPTH-1:0] entries_q;
  logic [PTR_W-1:0] read_q;
  logic [PTR_W-1:0] write_q;
  logic [PTR_W:0] used_q;
  logic push;
  logic pop;
  entry_t head;
  logic head_valid;

  bit_index_t [LANES-1:0] bit_index;
  logic signed [INDEX_W-1:0] head_ahead[LANES];
  lane_mask_t covered;
  logic signed [INDEX_W-1:0] head_end;

  // Verdict queue
  assign push = verdict_i.valid && !flush_i;
  assign head = entries_q[read_q];
  assign head_valid = (used_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      used_q  <= '0;
    end else if (flush_i) begin
      read_q  <= '0;
      write_q <= '0;
      used_q  <= '0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      used_q <= used_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  // Entries need no reset because used_q guards every read
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_q] <= '{last: verdict_i.last, erase: verdict_i.erase};
    end
  end

  // Lane coverage by the oldest verdict
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      bit_index[lane] = word_index_i + INDEX_W'(lane);
      head_ahead[lane] = $signed(head.last - bit_index[lane]);
      covered[lane] = head_valid && (head_ahead[lane] >= 0);
    end
  end

  // The head retires with the word that holds its last bit, or with any later word
  assign head_end = head_ahead[LANES-1];
  assign pop = word_valid_i && head_valid && (head_end <= 0);

  assign erase_o = ~covered | {LANES{head.erase}};
  assign uncovered_o = word_valid_i ? ~covered : '0;

  // Queue bounds and coverage
  `SW_ASSERT(VerdictNoOverflow_A, !(push && !pop && used_q == (PTR_W + 1)'(DEPTH)))
  `SW_ASSERT(VerdictQueueBound_A, used_q <= (PTR_W + 1)'(DEPTH))
  `SW_ASSERT(VerdictCovered_A, uncovered_o == '0)

endmodule
