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

  entry_t entry;
  logic [PTR_W:0] queued;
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
  assign entry = '{last: verdict_i.last, erase: verdict_i.erase};

  sw_flop_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_entries (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push),
      .data_i (entry),
      .pop_i  (pop),
      .head_o (head),
      .valid_o(head_valid),
      .fill_o (queued)
  );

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

  // Queue bound and coverage
  `SW_ASSERT(VerdictNoOverflow_A, !(push && !pop && queued == (PTR_W + 1)'(DEPTH)))
  `SW_ASSERT(VerdictCovered_A, uncovered_o == '0)

endmodule
