// Reset from X on the synthesized sw_detect, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_detect;
  `include "sw_gate_mode.svh"

  logic [BIT_WORD_BITS-1:0] bit_word_i;
  logic [LOCK_STATE_W-1:0] lock_state_i;

  logic [DECISION_WORD_BITS-1:0] decision_o;
  logic [DETECT_WORD_BITS-1:0] detect_o;
  logic [LANE_W:0] rll_corrections_o;

  sw_detect dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_rst_i       (soft_rst_i),
      .mode_ctrl_i      (mode_ctrl_i),
      .cfg_active_i     (cfg_active_i),
      .cfg_pending_i    (cfg_pending_i),
      .bit_word_i       (bit_word_i),
      .lock_state_i     (lock_state_i),
      .decision_o       (decision_o),
      .detect_o         (detect_o),
      .rll_corrections_o(rll_corrections_o)
  );

  assign input_unknown = mode_inputs_unknown || (^{bit_word_i, lock_state_i}) === 1'bx;

  // Control outputs: both valids and the correction count in every clock, and the defect or
  // erase mask and the switch tag of a word whose valid is set. The delay line to the framer
  // does not reset its payload, so those flags are unknown in idle words after a reset.
  // Indices, samples, mid-points and bits are data.
  logic decision_valid;
  logic [LANES-1:0] decision_defect;
  logic [TAG_W-1:0] decision_tag;
  logic detect_valid;
  logic [LANES-1:0] detect_erase;
  logic [TAG_W-1:0] detect_tag;
  assign decision_valid = decision_o[DECISION_WORD_BITS-1];
  assign decision_defect = decision_o[MASK_LSB+:LANES];
  assign decision_tag = decision_o[TAG_W-1:0];
  assign detect_valid = detect_o[DETECT_WORD_BITS-1];
  assign detect_erase = detect_o[MASK_LSB+:LANES];
  assign detect_tag = detect_o[TAG_W-1:0];

  assign control_unknown = (^{decision_valid, detect_valid, rll_corrections_o}) === 1'bx
      || (decision_valid === 1'b1 && (^{decision_defect, decision_tag}) === 1'bx)
      || (detect_valid === 1'b1 && (^{detect_erase, detect_tag}) === 1'bx);
  assign data_unknown = (^{decision_o, detect_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "decision valid %b defect %b tag %b, detect valid %b erase %b tag %b, corrections %b",
        decision_valid,
        decision_defect,
        decision_tag,
        detect_valid,
        detect_erase,
        detect_tag,
        rll_corrections_o
    );
  endfunction

  int valid_clocks = 0;
  int correction_clocks = 0;

  function automatic void check_outputs();
    if (detect_valid === 1'b1) valid_clocks++;
    if (rll_corrections_o !== '0) correction_clocks++;
  endfunction

  task automatic idle_inputs();
    idle_mode();
    bit_word_i   <= '0;
    lock_state_i <= '0;
  endtask

  // Traffic: bit words in half the clocks, lock state changes and rare working-copy loads
  task automatic traffic(int count);
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      bit_word_i   <= random_tagged_word(BIT_WORD_BITS);
      lock_state_i <= next_lock_state(lock_state_i);
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check(
        "sw_detect", $sformatf(
        "%0d with a valid detect word, %0d with a correction", valid_clocks, correction_clocks));
  end
endmodule
