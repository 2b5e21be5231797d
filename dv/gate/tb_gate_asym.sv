// Reset from X on the synthesized sw_asym, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_asym;
  `include "sw_gate_mode.svh"
  `include "sw_gate_adapt.svh"

  logic [LOCK_STATE_W-1:0] lock_state_i;
  logic [DECISION_WORD_BITS-1:0] decision_i;
  logic [SAMPLE_W-1:0] envelope_mid_i;
  logic [BIT_WORD_BITS-1:0] bit_word_i;

  logic [BIT_WORD_BITS-1:0] corrected_o;
  logic [BIT_WORD_BITS-1:0] limited_o;
  logic [SAMPLE_W-1:0] baseline_o;

  sw_asym dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soft_rst_i    (soft_rst_i),
      .mode_ctrl_i   (mode_ctrl_i),
      .cfg_active_i  (cfg_active_i),
      .cfg_pending_i (cfg_pending_i),
      .adapt_ctrl_i  (adapt_ctrl_i),
      .defect_i      (defect_i),
      .lock_state_i  (lock_state_i),
      .decision_i    (decision_i),
      .reinit_i      (reinit_i),
      .envelope_mid_i(envelope_mid_i),
      .bit_word_i    (bit_word_i),
      .corrected_o   (corrected_o),
      .limited_o     (limited_o),
      .baseline_o    (baseline_o)
  );

  assign input_unknown = mode_inputs_unknown || adapt_inputs_unknown || (^{lock_state_i, decision_i, envelope_mid_i, bit_word_i}) === 1'bx;

  // Control outputs: both word valids in every clock, and the defect mask and switch tag of
  // a valid word. Indices, samples and the baseline are data.
  logic corrected_valid;
  logic [LANES-1:0] corrected_defect;
  logic [TAG_W-1:0] corrected_tag;
  logic limited_valid;
  logic [LANES-1:0] limited_defect;
  logic [TAG_W-1:0] limited_tag;
  assign corrected_valid = corrected_o[BIT_WORD_BITS-1];
  assign corrected_defect = corrected_o[MASK_LSB+:LANES];
  assign corrected_tag = corrected_o[TAG_W-1:0];
  assign limited_valid = limited_o[BIT_WORD_BITS-1];
  assign limited_defect = limited_o[MASK_LSB+:LANES];
  assign limited_tag = limited_o[TAG_W-1:0];

  assign control_unknown = (^{corrected_valid, limited_valid}) === 1'bx
      || (corrected_valid === 1'b1 && (^{corrected_defect, corrected_tag}) === 1'bx)
      || (limited_valid === 1'b1 && (^{limited_defect, limited_tag}) === 1'bx);
  assign data_unknown = (^{corrected_o, limited_o, baseline_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "corrected valid %b defect %b tag %b, limited valid %b defect %b tag %b",
        corrected_valid,
        corrected_defect,
        corrected_tag,
        limited_valid,
        limited_defect,
        limited_tag
    );
  endfunction

  int corrected_clocks = 0;
  int limited_clocks = 0;

  function automatic void check_outputs();
    if (corrected_valid === 1'b1) corrected_clocks++;
    if (limited_valid === 1'b1) limited_clocks++;
  endfunction

  task automatic idle_inputs();
    idle_mode();
    idle_adapt();
    lock_state_i <= '0;
    decision_i <= '0;
    envelope_mid_i <= '0;
    bit_word_i <= '0;
  endtask

  // Traffic: bit words and decision words in half the clocks each, a random envelope
  // mid-point, lock state changes, freezes, defects, re-init requests and rare working-copy
  // loads
  task automatic traffic(int count);
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      bit_word_i <= random_tagged_word(BIT_WORD_BITS);
      decision_i <= random_tagged_word(DECISION_WORD_BITS);
      envelope_mid_i <= SAMPLE_W'($urandom);
      lock_state_i <= next_lock_state(lock_state_i);
      random_adapt();
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_asym", $sformatf(
                 "%0d with a valid corrected word, %0d with a valid limited word",
                 corrected_clocks,
                 limited_clocks
                 ));
  end
endmodule
