// Word-gated delay line: a word leaves WORDS valid words plus CLOCKS clocks after it entered.
// Either part may be zero, which makes that part a wire. The output valid is low in a soft
// reset clock even when both parts are zero.

`include "sw_assert.svh"

module sw_word_delay #(
    parameter int WORDS  = 12,
    parameter int CLOCKS = 4,
    parameter int WIDTH  = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             soft_rst_i,
    input  logic             in_valid_i,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    output logic [WIDTH-1:0] out_data_o
);

  logic word_valid;
  logic [WIDTH-1:0] word_data;

  // Word slots
  if (WORDS == 0) begin : g_no_words
    assign word_valid = in_valid_i && !soft_rst_i;
    assign word_data  = in_data_i;
  end else begin : g_words
    logic [WORDS-1:0] slot_valid_q;
    logic [WORDS-1:0][WIDTH-1:0] slot_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q <= '0;
      end else if (soft_rst_i) begin
        slot_valid_q <= '0;
      end else if (in_valid_i) begin
        slot_valid_q[0] <= 1'b1;
        for (int slot = 1; slot < WORDS; slot++) slot_valid_q[slot] <= slot_valid_q[slot-1];
      end
    end

    // Slot data needs no reset because every slot carries its own valid
    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        slot_data_q[0] <= in_data_i;
        for (int slot = 1; slot < WORDS; slot++) slot_data_q[slot] <= slot_data_q[slot-1];
      end
    end

    assign word_valid = in_valid_i && slot_valid_q[WORDS-1] && !soft_rst_i;
    assign word_data  = slot_data_q[WORDS-1];
  end

  // Clock stages
  if (CLOCKS == 0) begin : g_no_clocks
    assign out_valid_o = word_valid;
    assign out_data_o  = word_data;
  end else begin : g_clocks
    logic [CLOCKS-1:0] stage_valid_q;
    logic [CLOCKS-1:0][WIDTH-1:0] stage_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q <= '0;
        stage_data_q  <= '0;
      end else if (soft_rst_i) begin
        stage_valid_q <= '0;
        stage_data_q  <= '0;
      end else begin
        stage_valid_q[0] <= word_valid;
        stage_data_q[0]  <= word_data;
        for (int stage = 1; stage < CLOCKS; stage++) begin
          stage_valid_q[stage] <= stage_valid_q[stage-1];
          stage_data_q[stage]  <= stage_data_q[stage-1];
        end
      end
    end

    assign out_valid_o = stage_valid_q[CLOCKS-1];
    assign out_data_o  = stage_data_q[CLOCKS-1];
  end

  // The disable iff of the assertion macros reads rst_ni as a synchronous signal
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  // Words entered since reset, saturating at WORDS
  localparam int FILL_W = (WORDS > 0) ? $clog2(WORDS + 1) : 1;
  logic [FILL_W-1:0] filled_q;
  logic leaving;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (soft_rst_i) begin
      filled_q <= '0;
    end else if (in_valid_i && filled_q != FILL_W'(WORDS)) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  // An entry into a full line pushes the oldest word out of the slots
  assign leaving = in_valid_i && !soft_rst_i && filled_q == FILL_W'(WORDS);

  if (CLOCKS == 0) begin : g_wire_checks
    `SW_ASSERT(leaves_after_words_and_clocks, out_valid_o == leaving)
  end else begin : g_stage_checks
    logic [CLOCKS-1:0] soft_history_q;

    // A hard reset counts as a soft reset, so the checks wait CLOCKS clocks after it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        soft_history_q <= '1;
      end else begin
        soft_history_q <= CLOCKS'({soft_history_q, soft_rst_i});
      end
    end

    // A word leaves exactly CLOCKS clocks after the entry that pushed it out
    `SW_ASSERT(leaves_after_words_and_clocks, out_valid_o |-> $past(leaving, CLOCKS))
    `SW_ASSERT(full_line_delivers, $past(leaving, CLOCKS) && (soft_history_q == '0) |-> out_valid_o)
    `SW_ASSERT(leaves_in_order, out_valid_o |-> out_data_o == $past(word_data, CLOCKS))
  end
`endif

  `SW_ASSERT_KNOWN(out_valid_known, out_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
