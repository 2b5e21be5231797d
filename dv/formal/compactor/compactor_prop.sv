// A chosen sample leaves the compactor once, in order and with its value and fresh flag,
// and no sample is lost or added

module compactor_prop
  import sw_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic    [ LANES-1:0] valid_i,
    input sample_t [ LANES-1:0] sample_i,
    input logic    [ LANES-1:0] boundary_i,
    input logic    [ LANES-1:0] fresh_i,
    input mode_t                mode_i,
    input logic                 pick_i,
    input logic    [LANE_W-1:0] pick_lane_i
);

  logic started_q = 1'b0;
  bit_word_t word;
  logic [2:0] held;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  sw_interp_compactor u_compactor (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .valid_i   (valid_i),
      .sample_i  (sample_i),
      .boundary_i(boundary_i),
      .fresh_i   (fresh_i),
      .mode_i    (mode_i),
      .word_o    (word),
      .held_o    (held)
  );

  // Position of the chosen sample among those not yet sent
  logic [2:0] incoming;
  logic [2:0] ahead;
  logic [3:0] total;
  logic take;

  always_comb begin
    incoming = '0;
    ahead = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      incoming = incoming + 3'(valid_i[lane]);
      if (lane < int'(pick_lane_i)) begin
        ahead = ahead + 3'(valid_i[lane]);
      end
    end
  end

  assign total = {1'b0, held} + {1'b0, incoming};

  logic picked_q;
  logic sent_q;
  logic check_q;
  logic [3:0] place_q;
  logic [LANE_W-1:0] check_lane_q;
  sample_t value_q;
  logic fresh_q;
  logic [3:0] place;
  logic emit;

  assign take  = pick_i && !picked_q && valid_i[pick_lane_i] && !clear_i;
  assign emit  = total >= 4'd4 && !clear_i;
  assign place = take ? {1'b0, held} + {1'b0, ahead} : place_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= 1'b0;
      sent_q <= 1'b0;
      check_q <= 1'b0;
      place_q <= '0;
      check_lane_q <= '0;
      value_q <= '0;
      fresh_q <= 1'b0;
    end else begin
      check_q <= 1'b0;
      if (clear_i) begin
        sent_q <= sent_q || picked_q;
      end else if (take || (picked_q && !sent_q)) begin
        picked_q <= 1'b1;
        if (take) value_q <= sample_i[pick_lane_i];
        if (take) fresh_q <= fresh_i[pick_lane_i];
        if (emit && place < 4'd4) begin
          sent_q <= 1'b1;
          check_q <= 1'b1;
          check_lane_q <= place[LANE_W-1:0];
        end else if (emit) begin
          place_q <= place - 4'd4;
        end else begin
          place_q <= place;
        end
      end
    end
  end

  // Index of consecutive words
  logic seen_word_q;
  bit_index_t last_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_word_q  <= 1'b0;
      last_index_q <= '0;
    end else if (clear_i) begin
      seen_word_q <= 1'b0;
    end else if (word.valid) begin
      seen_word_q  <= 1'b1;
      last_index_q <= word.index;
    end
  end

  // Samples taken since the reset, against those sent and held
  bit_index_t taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (clear_i) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q + 16'(incoming);
    end
  end

  // The last four checks tie the harness to the held samples and the word count, so that
  // induction starts only from states the compactor can reach
  always_comb begin
    if (rst_ni && started_q) begin
      assert (taken_q == u_compactor.index_q + 16'(held));
      assert (!(picked_q && !sent_q) || u_compactor.held_sample_q[place_q[1:0]] == value_q);
      assert (!(picked_q && !sent_q) || u_compactor.held_fresh_q[place_q[1:0]] == fresh_q);
      assert (!seen_word_q || word.valid || u_compactor.index_q == last_index_q + 16'd4);
      assert (!word.valid || word.index == u_compactor.index_q - 16'd4);
      assert (held < 3'd4);
      assert (total <= 4'd7);
      assert (!check_q || (word.valid && word.sample[check_lane_q] == value_q));
      assert (!check_q || word.fresh[check_lane_q] == fresh_q);
      assert (!(picked_q && !sent_q) || place_q < {1'b0, held});
      assert (!(word.valid && seen_word_q) || word.index == last_index_q + 16'd4);
    end
  end

endmodule
