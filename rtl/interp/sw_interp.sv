// Interpolator, NCO and compactor
//
// The NCO steps through each sample word and marks the bit instants with their sample
// position and fraction mu. Once the next word has arrived, four Farrow lanes interpolate
// the samples at those instants, and the compactor packs the results into dense bit
// words. Two period pipelines keep the active and the pending period ready, so a
// frame-boundary switch only flips which one is in use.

module sw_interp #(
    parameter int FE_LEAD_BITS = 32
) (
    input  logic                                     clk_i,
    // The assertion macros sample rst_ni in disable iff, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                     soft_rst_i,
    input  sw_pkg::mode_ctrl_t                       mode_ctrl_i,
    input  sw_pkg::mode_cfg_t                        cfg_active_i,
    input  sw_pkg::mode_cfg_t                        cfg_pending_i,
    input  sw_pkg::sample_word_t                     sample_i,
    input  sw_pkg::nco_ctrl_t                        nco_ctrl_i,
    input  sw_pkg::switch_req_t                      switch_req_i,
    output logic                                     switch_ack_o,
    output logic                                     fe_switch_o,
    output sw_pkg::bit_word_t                        bit_word_o,
    output sw_pkg::bit_index_t                       nco_index_o,
    output logic                 [sw_pkg::NCO_W-1:0] period_o,
    output logic                                     clamp_o
);

  import sw_pkg::*;

  `include "sw_assert.svh"

  localparam int STREAM_LEN = 2 * LANES + 2;

  logic clear;
  logic word_valid;
  logic load_active;
  logic switch_now;

  assign clear = soft_rst_i;
  assign word_valid = sample_i.valid && !clear;
  assign load_active = mode_ctrl_i.load_active && !clear;
  assign switch_now = mode_ctrl_i.switch_now && !clear;

  // Frequency register
  logic signed [FREQ_W-1:0] freq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
    end else if (clear) begin
      freq_q <= '0;
    end else if (nco_ctrl_i.freq_valid) begin
      freq_q <= nco_ctrl_i.freq;
    end
  end

  // Working copies. Pipeline role_q works from the working copy of the nominal period,
  // and the other one follows the pending entry, so a switch only flips the role.
  logic [1:0][NCO_W-1:0] nominal_q;
  logic role_q;
  target_e target_q;
  logic switch_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nominal_q <= '0;
      role_q <= 1'b0;
      target_q <= TARGET_ABA;
    end else if (clear) begin
      nominal_q <= '0;
      role_q <= 1'b0;
      target_q <= TARGET_ABA;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (p == int'(role_q)) begin
          if (load_active) begin
            nominal_q[p] <= cfg_active_i.nco.period;
          end else if (switch_now) begin
            nominal_q[p] <= cfg_pending_i.nco.period;
          end
        end else begin
          nominal_q[p] <= cfg_pending_i.nco.period;
        end
      end

      if (load_active) begin
        target_q <= cfg_active_i.detect.target;
      end else if (switch_now || switch_hit) begin
        target_q <= cfg_pending_i.detect.target;
      end

      if (switch_hit) begin
        role_q <= !role_q;
      end
    end
  end

  // Period pipelines
  logic [1:0][NCO_W-1:0] period;
  nco_period_t [1:0] multiples;

  for (genvar p = 0; p < 2; p++) begin : g_period
    sw_interp_period u_period (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear),
        .nominal_i  (nominal_q[p]),
        .freq_i     (freq_q),
        .period_o   (period[p]),
        .multiples_o(multiples[p])
    );
  end

  assign period_o = period[role_q];

  // Frame-boundary request
  logic armed;
  mode_t mode_q;
  mode_t tag_mode_q;
  bit_index_t boundary_q;
  logic fe_done_q;
  logic fe_check_q;
  logic take;
  logic fe_hit;
  bit_index_t fe_point;

  assign take = switch_req_i.valid && !armed && !switch_ack_o && !switch_now && !load_active
      && !clear;
  assign fe_point = boundary_q - INDEX_W'(FE_LEAD_BITS);
  assign fe_hit = armed && !switch_now && !load_active && !fe_done_q && fe_check_q && !index_behind(
      nco_index_o, fe_point
  );

  function automatic logic index_behind(bit_index_t index, bit_index_t point);
    bit_index_t difference;
    difference = index - point;
    return difference[INDEX_W-1];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q <= '0;
      mode_q <= '0;
      tag_mode_q <= '0;
      fe_done_q <= 1'b0;
      fe_check_q <= 1'b0;
      switch_ack_o <= 1'b0;
      fe_switch_o <= 1'b0;
    end else if (clear) begin
      boundary_q <= '0;
      mode_q <= '0;
      tag_mode_q <= '0;
      fe_done_q <= 1'b0;
      fe_check_q <= 1'b0;
      switch_ack_o <= 1'b0;
      fe_switch_o <= 1'b0;
    end else begin
      // The index is compared in the clock after the word, off the accumulator path
      fe_check_q   <= word_valid;
      switch_ack_o <= take;
      fe_switch_o  <= fe_hit;
      if (take) begin
        boundary_q <= switch_req_i.index;
        mode_q <= switch_req_i.mode;
        fe_done_q <= 1'b0;
      end
      if (fe_hit) begin
        fe_done_q <= 1'b1;
      end
      if (switch_hit) begin
        tag_mode_q <= mode_q;
      end
    end
  end

  // Time accumulator
  logic [LANES-1:0] nco_valid;
  logic signed [LANES-1:0][2:0] nco_position;
  logic [LANES-1:0][MU_W-1:0] nco_mu;
  logic [LANES-1:0] nco_tag;
  logic signed [NCO_TIME_W-1:0] nco_time;

  sw_interp_nco u_nco (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .word_valid_i   (word_valid),
      .active_i       (multiples[role_q]),
      .other_i        (multiples[!role_q]),
      .phase_old_i    (target_q == TARGET_ABA),
      .phase_new_i    (cfg_pending_i.detect.target == TARGET_ABA),
      .kick_valid_i   (nco_ctrl_i.kick_valid && !clear),
      .kick_i         (nco_ctrl_i.kick),
      .kick_clear_i   (switch_now),
      .arm_i          (take),
      .boundary_i     (switch_req_i.index),
      .cancel_i       (switch_now || load_active),
      .switch_o       (switch_hit),
      .armed_o        (armed),
      .index_o        (nco_index_o),
      .time_o         (nco_time),
      .lane_valid_o   (nco_valid),
      .lane_position_o(nco_position),
      .lane_mu_o      (nco_mu),
      .lane_tag_o     (nco_tag),
      .clamp_o        (clamp_o)
  );

  // Sample history, newest first. The zeros after a reset count as fresh samples.
  sample_t [1:0][LANES-1:0] history_q;
  lane_mask_t [1:0] history_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      history_fresh_q <= '1;
    end else if (clear) begin
      history_q <= '0;
      history_fresh_q <= '1;
    end else if (word_valid) begin
      history_q <= {history_q[0], sample_i.sample};
      history_fresh_q <= {history_fresh_q[0], sample_i.fresh};
    end
  end

  // Windows of the last word's instants, selected when the next word arrives. The stream
  // runs from sample -4 (word w-1) to sample 5 (lane 1 of word w+1).
  sample_t [STREAM_LEN-1:0] stream;
  logic [STREAM_LEN-1:0] stream_fresh;
  logic [LANES-1:0] window_fresh;
  logic [LANES-1:0] window_valid_q;
  logic [LANES-1:0] window_tag_q;
  logic [LANES-1:0] window_fresh_q;
  logic [LANES-1:0][MU_W-1:0] window_mu_q;
  sample_t [LANES-1:0][3:0] window_q;

  assign stream = {sample_i.sample[1:0], history_q[0], history_q[1]};
  assign stream_fresh = {sample_i.fresh[1:0], history_fresh_q[0], history_fresh_q[1]};

  // A bit is fresh when any of its four samples is
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window_fresh[lane] = |stream_fresh[4'(int'($signed(nco_position[lane]))+3)+:4];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
      window_tag_q   <= '0;
      window_fresh_q <= '0;
    end else if (clear) begin
      window_valid_q <= '0;
      window_tag_q   <= '0;
      window_fresh_q <= '0;
    end else begin
      window_valid_q <= word_valid ? nco_valid : '0;
      window_tag_q   <= word_valid ? nco_tag : '0;
      window_fresh_q <= word_valid ? (nco_valid & window_fresh) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        window_mu_q[lane] <= nco_mu[lane];
        window_q[lane] <= stream[4'(int'($signed(nco_position[lane]))+3)+:4];
      end
    end
  end

  // Farrow lanes
  logic [LANES-1:0] lane_valid;
  sample_t [LANES-1:0] lane_sample;
  logic [LANES-1:0] lane_boundary;
  logic [LANES-1:0] lane_fresh;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sw_interp_farrow u_farrow (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (clear),
        .valid_i   (window_valid_q[lane]),
        .mu_i      (window_mu_q[lane]),
        .window_i  (window_q[lane]),
        .boundary_i(window_tag_q[lane]),
        .fresh_i   (window_fresh_q[lane]),
        .valid_o   (lane_valid[lane]),
        .sample_o  (lane_sample[lane]),
        .boundary_o(lane_boundary[lane]),
        .fresh_o   (lane_fresh[lane])
    );
  end

  // Compactor
  /* verilator lint_off PINCONNECTEMPTY */  // held count is for the proofs
  sw_interp_compactor u_compactor (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .valid_i   (lane_valid),
      .sample_i  (lane_sample),
      .boundary_i(lane_boundary),
      .fresh_i   (lane_fresh),
      .mode_i    (tag_mode_q),
      .word_o    (bit_word_o),
      .held_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Checks
  logic waiting_q;

  // A request stays up until the acknowledge has been seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= switch_req_i.valid && !switch_ack_o && !clear;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `SW_ASSERT(WindowInReach_A, !(word_valid && nco_valid[lane]) || $signed(nco_position[lane]
               ) != -3'sd4)
  end
  `SW_ASSERT(TimeAtLeastReach_A, nco_time >= NCO_TIME_MIN)
  `SW_ASSERT(RequestHeld_A, !waiting_q || switch_req_i.valid || clear)
  `SW_ASSERT(RequestAhead_A, !take || index_behind(nco_index_o,
                                                   switch_req_i.index - INDEX_W'(FE_LEAD_BITS)))
  `SW_ASSERT_KNOWN(OutputsKnown_A, {switch_ack_o, fe_switch_o, bit_word_o.valid, clamp_o})
  `SW_ASSERT_KNOWN(IndexKnown_A, nco_index_o)

  // Mode fields of other units
  logic unused;
  assign unused = ^{mode_ctrl_i, cfg_active_i, cfg_pending_i};

endmodule
