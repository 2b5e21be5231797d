// Interpolator, NCO and compactor
//
// The NCO steps through each sample word and marks the bit instants with their fraction
// mu, four Farrow lanes interpolate the samples at those instants once the next word has
// arrived, and the compactor packs the results into dense bit words. Two step pipelines
// keep the active and the pending (step, reciprocal) pair ready, so a frame-boundary
// switch can swap them at the wrap of bit B.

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
    output logic                 [sw_pkg::NCO_W-1:0] step_o,
    output logic                                     clamp_o
);

  import sw_pkg::*;

  `include "sw_assert.svh"

  localparam int ScaleW = 16;
  localparam int ScaleCopies = 2 * LANES + 1;
  localparam int NcoCopies = 16;
  localparam int CopyNominal = NcoCopies;
  localparam int CopyStep = NcoCopies + 1;
  localparam int CopyReciprocal = NcoCopies + 2;
  localparam int SelectCopies = NcoCopies + 3;
  localparam int ScaleProductW = NCO_W + RECIP_W;
  localparam int ScaleShift = 28;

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

  // Working copies and the pipeline select. The select is kept in several copies that
  // each toggle on their own output, so synthesis cannot merge them back into one flop.
  logic [1:0][NCO_W-1:0] nominal_q;
  logic [SelectCopies-1:0] select_q;
  target_e target_q;
  target_e target_d;
  logic switch_hit;
  logic step_forward_q;
  logic step_backward_q;

  // The step direction is registered from the next target, which keeps the pending entry
  // port off the phase loop. The pending entry is locked while a switch is armed, so the
  // registered value is the one of the current clock whenever it is used.
  always_comb begin
    target_d = target_q;
    if (load_active) begin
      target_d = cfg_active_i.detect.target;
    end else if (switch_now || switch_hit) begin
      target_d = cfg_pending_i.detect.target;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nominal_q <= '0;
      select_q <= '0;
      target_q <= TARGET_ABA;
      step_forward_q <= 1'b0;
      step_backward_q <= 1'b0;
    end else if (clear) begin
      nominal_q <= '0;
      select_q <= '0;
      target_q <= TARGET_ABA;
      step_forward_q <= 1'b0;
      step_backward_q <= 1'b0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (p == int'(select_q[CopyNominal])) begin
          if (load_active) begin
            nominal_q[p] <= cfg_active_i.nco.step;
          end else if (switch_now) begin
            nominal_q[p] <= cfg_pending_i.nco.step;
          end
        end else begin
          nominal_q[p] <= cfg_pending_i.nco.step;
        end
      end

      target_q <= target_d;
      step_forward_q <= cfg_pending_i.detect.target != target_d && target_d == TARGET_ABA;
      step_backward_q <= cfg_pending_i.detect.target != target_d && target_d == TARGET_ABBA;

      if (switch_hit) begin
        for (int copy = 0; copy < SelectCopies; copy++) begin
          select_q[copy] <= !select_q[copy];
        end
      end
    end
  end

  // Step pipelines, two for the rate and one for the nominal reciprocal
  logic [1:0][NCO_W-1:0] step;
  logic [1:0][RECIP_W-1:0] recip;
  logic [1:0] clamped;
  logic [NCO_W-1:0] nominal_step;
  logic [RECIP_W-1:0] nominal_recip;

  for (genvar p = 0; p < 2; p++) begin : g_rate
    sw_interp_step u_step (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (clear),
        .nominal_i(nominal_q[p]),
        .freq_i   (freq_q),
        .step_o   (step[p]),
        .recip_o  (recip[p]),
        .clamped_o(clamped[p])
    );
  end

  /* verilator lint_off PINCONNECTEMPTY */  // only the reciprocal of the nominal step is used
  sw_interp_step u_nominal (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear),
      .nominal_i(nominal_q[select_q[CopyReciprocal]]),
      .freq_i   ('0),
      .step_o   (nominal_step),
      .recip_o  (nominal_recip),
      .clamped_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Residue scale for the switch, new over old nominal step in units of 2^-12
  logic [NCO_W-1:0] pending_clamped;
  logic [ScaleProductW-1:0] scale_product;
  logic [ScaleW-1:0] scale_next;
  logic [ScaleCopies-1:0][ScaleW-1:0] scale_q;

  always_comb begin
    pending_clamped = cfg_pending_i.nco.step;
    if (pending_clamped < NCO_STEP_MIN) pending_clamped = NCO_STEP_MIN;
    if (pending_clamped > NCO_STEP_MAX) pending_clamped = NCO_STEP_MAX;
  end

  assign scale_product = ScaleProductW'(pending_clamped) * ScaleProductW'(nominal_recip);
  assign scale_next = scale_product[ScaleShift+:ScaleW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q <= '0;
    end else if (clear) begin
      scale_q <= '0;
    end else begin
      // Each copy loads only when it differs, so synthesis keeps the copies apart
      for (int copy = 0; copy < ScaleCopies; copy++) begin
        if (scale_q[copy] != scale_next) begin
          scale_q[copy] <= scale_next;
        end
      end
    end
  end

  // Frame-boundary request
  logic armed_q;
  bit_index_t boundary_q;
  mode_t mode_q;
  mode_t tag_mode_q;
  logic fe_done_q;
  logic fe_check_q;
  logic take;
  logic fe_hit;
  logic armed;
  bit_index_t fe_point;

  assign take = switch_req_i.valid && !armed_q && !switch_ack_o && !switch_now && !load_active
      && !clear;
  assign armed = armed_q && !switch_now && !load_active;
  assign fe_point = boundary_q - INDEX_W'(FE_LEAD_BITS);
  assign fe_hit = armed && !fe_done_q && fe_check_q && !index_behind(nco_index_o, fe_point);

  function automatic logic index_behind(bit_index_t index, bit_index_t point);
    bit_index_t difference;
    difference = index - point;
    return difference[INDEX_W-1];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      boundary_q <= '0;
      mode_q <= '0;
      tag_mode_q <= '0;
      fe_done_q <= 1'b0;
      fe_check_q <= 1'b0;
      switch_ack_o <= 1'b0;
      fe_switch_o <= 1'b0;
    end else if (clear) begin
      armed_q <= 1'b0;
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
        armed_q <= 1'b1;
        boundary_q <= switch_req_i.index;
        mode_q <= switch_req_i.mode;
        fe_done_q <= 1'b0;
      end else if (switch_now || load_active || switch_hit) begin
        armed_q <= 1'b0;
      end
      if (fe_hit) begin
        fe_done_q <= 1'b1;
      end
      if (switch_hit) begin
        tag_mode_q <= mode_q;
      end
    end
  end

  // Phase accumulator
  logic [LANES-1:0][2:0] crossing;
  logic [LANES-1:0] nco_bit;
  logic [LANES-1:0][MU_W-1:0] nco_mu;
  logic [LANES-1:0] nco_boundary;
  logic signed [NCO_W:0] phase;

  sw_interp_nco #(
      .SELECT_COPIES(NcoCopies)
  ) u_nco (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .word_valid_i   (word_valid),
      .sample_valid_i (sample_i.valid),
      .step_i         (step),
      .recip_i        (recip),
      .clamped_i      (clamped),
      .select_i       (select_q[NcoCopies-1:0]),
      .kick_valid_i   (nco_ctrl_i.kick_valid && !clear),
      .kick_i         (nco_ctrl_i.kick),
      .kick_clear_i   (switch_now),
      .scale_i        (scale_q),
      .armed_i        (armed_q),
      .cancel_i       (switch_now || load_active),
      .boundary_i     (boundary_q),
      .step_forward_i (step_forward_q),
      .step_backward_i(step_backward_q),
      .switch_o       (switch_hit),
      .index_o        (nco_index_o),
      .phase_o        (phase),
      .crossing_o     (crossing),
      .bit_o          (nco_bit),
      .mu_o           (nco_mu),
      .boundary_o     (nco_boundary),
      .clamp_o        (clamp_o)
  );

  assign step_o = step[select_q[CopyStep]];

  // Sample history, newest first
  sample_t [2:0][LANES-1:0] history_q;
  logic start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      start_q   <= 1'b0;
    end else if (clear) begin
      history_q <= '0;
      start_q   <= 1'b0;
    end else begin
      start_q <= word_valid;
      if (word_valid) begin
        history_q <= {history_q[1:0], sample_i.sample};
      end
    end
  end

  // Farrow lanes for the word before the newest one
  sample_t [2*LANES-2:0] stream;
  logic [LANES-1:0] lane_valid;
  sample_t [LANES-1:0] lane_sample;
  logic [LANES-1:0] lane_boundary;

  assign stream = {history_q[0][0], history_q[1], history_q[2][3:2]};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sw_interp_farrow u_farrow (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (clear),
        .valid_i   (start_q && nco_bit[lane]),
        .mu_i      (nco_mu[lane]),
        .window_i  (stream[lane+:4]),
        .boundary_i(nco_boundary[lane]),
        .valid_o   (lane_valid[lane]),
        .sample_o  (lane_sample[lane]),
        .boundary_o(lane_boundary[lane])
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
    `SW_ASSERT(OneBitPerSample_A, !word_valid || crossing[lane] <= 3'd1)
  end
  `SW_ASSERT(PhaseInRange_A, phase >= -(NCO_W + 1)'(1 << (NCO_W - 1)))
  `SW_ASSERT(SelectCopiesAgree_A, select_q == '0 || select_q == '1)
  `SW_ASSERT(RequestHeld_A, !waiting_q || switch_req_i.valid || clear)
  `SW_ASSERT(RequestAhead_A, !take || index_behind(nco_index_o,
                                                   switch_req_i.index - INDEX_W'(FE_LEAD_BITS)))
  `SW_ASSERT_KNOWN(OutputsKnown_A, {switch_ack_o, fe_switch_o, bit_word_o.valid, clamp_o})
  `SW_ASSERT_KNOWN(IndexKnown_A, nco_index_o)

  // Mode fields of other units and product bits below the scale
  logic unused;
  assign unused = ^{nominal_step, scale_product[ScaleShift-1:0], scale_product[ScaleProductW-1],
                    mode_ctrl_i, cfg_active_i, cfg_pending_i};

endmodule
