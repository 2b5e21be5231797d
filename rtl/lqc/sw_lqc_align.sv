// Word-gated delay of one input stream of the check: a word leaves WORDS words plus CLOCKS
// clocks after it entered, and either part may be zero

`include "sw_assert.svh"

module sw_lqc_align #(
    parameter int WORDS  = 12,
    parameter int CLOCKS = 2,
    parameter int WIDTH  = 8
) (
    input  logic             clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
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

  `SW_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
