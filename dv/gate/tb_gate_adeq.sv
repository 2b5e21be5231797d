// Reset from X on the synthesized sw_adeq, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_adeq;
  `include "sw_gate_mode.svh"
  `include "sw_gate_adapt.svh"

  logic [BIT_WORD_BITS-1:0] bit_word_i;
  logic [DECISION_WORD_BITS-1:0] decision_i;

  logic [BIT_WORD_BITS-1:0] eq_word_o;
  logic [DETECTOR_ERROR_BITS-1:0] error_o;
  logic [EQ_TAPS*EQ_TAP_W-1:0] tap_o;

  sw_adeq dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_rst_i   (soft_rst_i),
      .mode_ctrl_i  (mode_ctrl_i),
      .cfg_active_i (cfg_active_i),
      .cfg_pending_i(cfg_pending_i),
      .adapt_ctrl_i (adapt_ctrl_i),
      .defect_i     (defect_i),
      .bit_word_i   (bit_word_i),
      .decision_i   (decision_i),
      .reinit_i     (reinit_i),
      .eq_word_o    (eq_word_o),
      .error_o      (error_o),
      .tap_o        (tap_o)
  );

  assign input_unknown = mode_inputs_unknown || adapt_inputs_unknown || (^{bit_word_i, decision_i}) === 1'bx;

  // Control outputs: the word and error valids in every clock, the defect mask and switch tag
  // of a valid word, and the lane mask of a valid error word. Index, samples, errors and
  // taps are data.
  logic eq_valid;
  logic [LANES-1:0] eq_defect;
  logic [TAG_W-1:0] eq_tag;
  logic error_valid;
  logic [LANES-1:0] error_used;
  assign eq_valid = eq_word_o[BIT_WORD_BITS-1];
  assign eq_defect = eq_word_o[MASK_LSB+:LANES];
  assign eq_tag = eq_word_o[TAG_W-1:0];
  assign error_valid = error_o[DETECTOR_ERROR_BITS-1];
  assign error_used = error_o[LANES-1:0];

  assign control_unknown = (^{eq_valid, error_valid}) === 1'bx
      || (eq_valid === 1'b1 && (^{eq_defect, eq_tag}) === 1'bx)
      || (error_valid === 1'b1 && (^error_used) === 1'bx);
  assign data_unknown = (^{eq_word_o, error_o, tap_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "valid %b defect %b tag %b, error valid %b used %b",
        eq_valid,
        eq_defect,
        eq_tag,
        error_valid,
        error_used
    );
  endfunction

  int valid_clocks = 0;

  function automatic void check_outputs();
    if (eq_valid === 1'b1) valid_clocks++;
  endfunction

  task automatic idle_inputs();
    idle_mode();
    idle_adapt();
    bit_word_i <= '0;
    decision_i <= '0;
  endtask

  // Traffic: bit words and decision words in half the clocks each, freezes, defects, re-init
  // requests and rare working-copy loads
  task automatic traffic(int count);
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      bit_word_i <= random_tagged_word(BIT_WORD_BITS);
      decision_i <= random_tagged_word(DECISION_WORD_BITS);
      random_adapt();
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_adeq", $sformatf("%0d with a valid equalized word", valid_clocks));
  end
endmodule
