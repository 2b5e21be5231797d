// Decimator: averages D consecutive valid samples and packs the averages four to a word.
// A phase counter walks through the D valid input words of one output word, holding the
// averages made so far in a packing register (and, at D = 8, the first half-sum), and
// the word leaves through the output register with the last of them. Bubbles hold all
// state, and clear_i drops the partial word so that the next valid input starts a new one.

`include "sw_assert.svh"

module sw_fe_decim
  import sw_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  decim_e              decim_i,
    input  logic                in_valid_i,
    input  sample_t [LANES-1:0] in_sample_i,
    input  logic                in_switch_i,
    output logic                out_valid_o,
    output sample_t [LANES-1:0] out_sample_o,
    output logic                out_switch_o,
    output logic                switch_next_o
);

  localparam int PHASE_W = 3;
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int QUAD_W = SAMPLE_W + 2;
  localparam int OCT_W = SAMPLE_W + 3;
  localparam int PACK_LANES = LANES - 1;

  logic        [   PHASE_W-1:0] phase_q;
  logic        [   PHASE_W-1:0] phase_d;
  logic        [   PHASE_W-1:0] last_phase;
  logic                         last_word;
  logic signed [    QUAD_W-1:0] half_q;
  logic signed [    QUAD_W-1:0] half_d;
  sample_t     [PACK_LANES-1:0] pack_q;
  sample_t     [PACK_LANES-1:0] pack_d;
  logic                         group_switch_q;
  logic                         group_switch_d;
  logic                         out_valid_q;
  sample_t     [     LANES-1:0] out_sample_q;
  logic                         out_switch_q;

  logic signed [    PAIR_W-1:0] pair_low;
  logic signed [    PAIR_W-1:0] pair_high;
  logic signed [    QUAD_W-1:0] quad;
  logic signed [     OCT_W-1:0] oct;
  sample_t                      average_low2;
  sample_t                      average_high2;
  sample_t                      average4;
  sample_t                      average8;
  sample_t     [     LANES-1:0] word;

  // Sums and rounded averages
  assign pair_low = PAIR_W'(in_sample_i[0]) + PAIR_W'(in_sample_i[1]);
  assign pair_high = PAIR_W'(in_sample_i[2]) + PAIR_W'(in_sample_i[3]);
  assign quad = QUAD_W'(pair_low) + QUAD_W'(pair_high);
  assign oct = OCT_W'(half_q) + OCT_W'(quad);

  // The averages fit the sample width, so the top bits of each rounded sum only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic signed [PAIR_W-1:0] rounded_low2;
    logic signed [PAIR_W-1:0] rounded_high2;
    logic signed [QUAD_W-1:0] rounded4;
    logic signed [ OCT_W-1:0] rounded8;
    rounded_low2 = (pair_low + PAIR_W'(1)) >>> 1;
    rounded_high2 = (pair_high + PAIR_W'(1)) >>> 1;
    rounded4 = (quad + QUAD_W'(2)) >>> 2;
    rounded8 = (oct + OCT_W'(4)) >>> 3;
    average_low2 = rounded_low2[SAMPLE_W-1:0];
    average_high2 = rounded_high2[SAMPLE_W-1:0];
    average4 = rounded4[SAMPLE_W-1:0];
    average8 = rounded8[SAMPLE_W-1:0];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Phase of the current input word inside its output word
  always_comb begin
    unique case (decim_i)
      DECIM_1: last_phase = 3'd0;
      DECIM_2: last_phase = 3'd1;
      DECIM_4: last_phase = 3'd3;
      default: last_phase = 3'd7;
    endcase
  end

  assign last_word = (phase_q == last_phase);

  // Packing and the output word
  always_comb begin
    phase_d = phase_q;
    half_d = half_q;
    pack_d = pack_q;
    group_switch_d = group_switch_q;
    word = in_sample_i;

    unique case (decim_i)
      DECIM_1: word = in_sample_i;
      DECIM_2: begin
        if (phase_q[0] == 1'b0) begin
          pack_d[0] = average_low2;
          pack_d[1] = average_high2;
        end
        word = {average_high2, average_low2, pack_q[1], pack_q[0]};
      end
      DECIM_4: begin
        if (phase_q[1:0] != 2'd3) begin
          pack_d[phase_q[1:0]] = average4;
        end
        word = {average4, pack_q[2], pack_q[1], pack_q[0]};
      end
      default: begin
        if (phase_q[0] == 1'b0) begin
          half_d = quad;
        end else if (phase_q[2:1] != 2'd3) begin
          pack_d[phase_q[2:1]] = average8;
        end
        word = {average8, pack_q[2], pack_q[1], pack_q[0]};
      end
    endcase

    if (last_word) begin
      phase_d = '0;
      group_switch_d = 1'b0;
    end else begin
      phase_d = phase_q + PHASE_W'(1);
      group_switch_d = group_switch_q | in_switch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      half_q <= '0;
      pack_q <= '0;
      group_switch_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_sample_q <= '0;
      out_switch_q <= 1'b0;
    end else if (clear_i) begin
      phase_q <= '0;
      half_q <= '0;
      pack_q <= '0;
      group_switch_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_sample_q <= '0;
      out_switch_q <= 1'b0;
    end else begin
      out_valid_q  <= in_valid_i & last_word;
      out_switch_q <= in_valid_i & last_word & (group_switch_q | in_switch_i);
      if (in_valid_i) begin
        phase_q <= phase_d;
        half_q <= half_d;
        pack_q <= pack_d;
        group_switch_q <= group_switch_d;
      end
      if (in_valid_i && last_word) begin
        out_sample_q <= word;
      end
    end
  end

  // Lets the coefficient register load in the same edge as the marked word
  assign switch_next_o = in_valid_i & last_word & (group_switch_q | in_switch_i) & ~clear_i;

  assign out_valid_o   = out_valid_q;
  assign out_sample_o  = out_sample_q;
  assign out_switch_o  = out_switch_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int CHECK_COUNT_W = 8;

  logic [CHECK_COUNT_W-1:0] in_count_q;
  logic [CHECK_COUNT_W-1:0] out_count_q;

  // Word counts since the last clear, for the conservation check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else if (clear_i) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      in_count_q  <= in_count_q + CHECK_COUNT_W'(in_valid_i);
      out_count_q <= out_count_q + CHECK_COUNT_W'(out_valid_q);
    end
  end
`endif

  `SW_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `SW_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `SW_ASSERT_KNOWN(OutSampleKnown_A, out_sample_o)
  `SW_ASSERT(PhaseBelowD_A, phase_q <= last_phase)
  `SW_ASSERT(
      OneWordPerD_A,
      CHECK_COUNT_W'((out_count_q + CHECK_COUNT_W'(out_valid_q)) << decim_i) + CHECK_COUNT_W'(phase_q) == in_count_q)
  `SW_ASSERT(SwitchOnlyWithWord_A, !out_switch_o || out_valid_o)
  `SW_ASSERT(SwitchNextMatches_A, $past(switch_next_o) == out_switch_o)

endmodule
