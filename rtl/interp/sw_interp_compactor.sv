// Compactor: packs 0 to 4 samples per clock into dense bit words
//
// The samples of one clock are packed in lane order behind the ones already held. When
// four or more are then present, the first four leave as one word and the rest stay, so
// at most three are held between clocks and never more than seven within one.

module sw_interp_compactor (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic              [sw_pkg::LANES-1:0] valid_i,
    input  sw_pkg::sample_t   [sw_pkg::LANES-1:0] sample_i,
    input  logic              [sw_pkg::LANES-1:0] boundary_i,
    input  logic              [sw_pkg::LANES-1:0] fresh_i,
    input  sw_pkg::mode_t                         mode_i,
    output sw_pkg::bit_word_t                     word_o,
    output logic              [              2:0] held_o
);

  import sw_pkg::*;

  `include "sw_assert.svh"

  localparam int SLOTS = 2 * LANES - 1;
  localparam int KEEP = LANES - 1;

  logic [2:0] held_q;
  sample_t [KEEP-1:0] held_sample_q;
  logic [KEEP-1:0] held_boundary_q;
  logic [KEEP-1:0] held_fresh_q;
  bit_index_t index_q;

  // Incoming samples packed in lane order
  sample_t [LANES-1:0] packed_sample;
  logic [LANES-1:0] packed_boundary;
  logic [LANES-1:0] packed_fresh;
  logic [2:0] incoming;

  always_comb begin
    packed_sample = '0;
    packed_boundary = '0;
    packed_fresh = '0;
    incoming = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (valid_i[lane]) begin
        packed_sample[incoming[1:0]] = sample_i[lane];
        packed_boundary[incoming[1:0]] = boundary_i[lane];
        packed_fresh[incoming[1:0]] = fresh_i[lane];
        incoming = incoming + 1'b1;
      end
    end
  end

  // Held samples first, then the new ones
  sample_t [SLOTS-1:0] slot_sample;
  logic [SLOTS-1:0] slot_boundary;
  logic [SLOTS-1:0] slot_fresh;
  logic [3:0] total;
  logic emit;

  always_comb begin
    logic [2:0] offset;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_sample[slot] = '0;
      slot_boundary[slot] = 1'b0;
      slot_fresh[slot] = 1'b0;
      offset = 3'(slot) - held_q;
      if (3'(slot) < held_q) begin
        slot_sample[slot]   = held_sample_q[slot%KEEP];
        slot_boundary[slot] = held_boundary_q[slot%KEEP];
        slot_fresh[slot]    = held_fresh_q[slot%KEEP];
      end else if (offset < incoming) begin
        slot_sample[slot]   = packed_sample[offset[1:0]];
        slot_boundary[slot] = packed_boundary[offset[1:0]];
        slot_fresh[slot]    = packed_fresh[offset[1:0]];
      end
    end
  end

  assign total = {1'b0, held_q} + {1'b0, incoming};
  assign emit  = total >= 4'(LANES);

  // Output word and the new held state
  bit_word_t word_d;

  always_comb begin
    word_d = '0;
    word_d.valid = emit;
    word_d.index = index_q;
    for (int lane = 0; lane < LANES; lane++) begin
      word_d.sample[lane] = slot_sample[lane];
      word_d.fresh[lane]  = slot_fresh[lane];
      if (slot_boundary[lane]) begin
        word_d.tag.active = 1'b1;
        word_d.tag.lane   = LANE_W'(lane);
        word_d.tag.mode   = mode_i;
      end
    end
    if (!emit) begin
      word_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_sample_q <= '0;
      held_boundary_q <= '0;
      held_fresh_q <= '0;
      index_q <= '0;
      word_o <= '0;
    end else if (clear_i) begin
      held_q <= '0;
      held_sample_q <= '0;
      held_boundary_q <= '0;
      held_fresh_q <= '0;
      index_q <= '0;
      word_o <= '0;
    end else begin
      word_o <= word_d;
      if (emit) begin
        held_q  <= 3'(total - 4'(LANES));
        index_q <= index_q + INDEX_W'(LANES);
        for (int slot = 0; slot < KEEP; slot++) begin
          held_sample_q[slot]   <= slot_sample[slot+LANES];
          held_boundary_q[slot] <= slot_boundary[slot+LANES];
          held_fresh_q[slot]    <= slot_fresh[slot+LANES];
        end
      end else begin
        held_q <= total[2:0];
        for (int slot = 0; slot < KEEP; slot++) begin
          held_sample_q[slot]   <= slot_sample[slot];
          held_boundary_q[slot] <= slot_boundary[slot];
          held_fresh_q[slot]    <= slot_fresh[slot];
        end
      end
    end
  end

  assign held_o = held_q;

  // Checks
  `SW_ASSERT(HeldBelowFour_A, held_q < 3'(LANES))
  `SW_ASSERT(AtMostSeven_A, total <= 4'(SLOTS))
  `SW_ASSERT(OneBoundaryPerWord_A, $countones(slot_boundary[LANES-1:0]) <= 1 || !emit)
  `SW_ASSERT_KNOWN(WordKnown_A, word_o)

`ifndef SYNTHESIS
  // Every sample taken is either sent or held
  bit_index_t taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (clear_i) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q + INDEX_W'(incoming);
    end
  end

  `SW_ASSERT(Conserved_A, taken_q == index_q + INDEX_W'(held_q))

  // Every 64th sample is followed to its place in the output
  logic track_q;
  bit_index_t track_number_q;
  sample_t track_value_q;
  bit_index_t track_offset;

  assign track_offset = track_number_q - word_o.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_number_q <= '0;
      track_value_q <= '0;
    end else if (clear_i) begin
      track_q <= 1'b0;
    end else begin
      if (track_q && word_o.valid && track_offset < INDEX_W'(LANES)) begin
        track_q <= 1'b0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        bit_index_t number;
        number = taken_q;
        for (int other = 0; other < lane; other++) begin
          number = number + INDEX_W'(valid_i[other]);
        end
        if (valid_i[lane] && number[5:0] == 6'd0) begin
          track_q <= 1'b1;
          track_number_q <= number;
          track_value_q <= sample_i[lane];
        end
      end
    end
  end

  `SW_ASSERT(
      TrackedInOrder_A,
      !(track_q && word_o.valid && track_offset < INDEX_W'(LANES)) || word_o.sample[track_offset[LANE_W-1:0]] == track_value_q)
  `SW_ASSERT(TrackedNotSkipped_A, !(track_q && word_o.valid) || track_offset[INDEX_W-1] == 1'b0)
`endif

endmodule
