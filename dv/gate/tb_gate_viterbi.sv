// Reset from X on the synthesized sw_viterbi, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_viterbi;
  `include "sw_gate_mode.svh"
  `include "sw_gate_adapt.svh"

  logic [BIT_WORD_BITS-1:0] eq_word_i;

  logic [DETECT_WORD_BITS-1:0] detect_o;
  logic [VIT_MARGIN_BITS-1:0] margin_o;
  logic [DETECTOR_ERROR_BITS-1:0] error_o;
  logic [VIT_LEVELS*VIT_LEVEL_W-1:0] levels_o;

  sw_viterbi dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_rst_i   (soft_rst_i),
      .mode_ctrl_i  (mode_ctrl_i),
      .cfg_active_i (cfg_active_i),
      .cfg_pending_i(cfg_pending_i),
      .adapt_ctrl_i (adapt_ctrl_i),
      .defect_i     (defect_i),
      .reinit_i     (reinit_i),
      .eq_word_i    (eq_word_i),
      .detect_o     (detect_o),
      .margin_o     (margin_o),
      .error_o      (error_o),
      .levels_o     (levels_o)
  );

  assign input_unknown = mode_inputs_unknown || adapt_inputs_unknown || (^{eq_word_i}) === 1'bx;

  // Control outputs: the detect and margin valids in every clock, and the erase mask and
  // switch tag of a valid detect word. Index, bits, margin and levels are data.
  logic detect_valid;
  logic [LANES-1:0] detect_erase;
  logic [TAG_W-1:0] detect_tag;
  logic margin_valid;
  logic error_valid;
  assign detect_valid = detect_o[DETECT_WORD_BITS-1];
  assign detect_erase = detect_o[MASK_LSB+:LANES];
  assign detect_tag = detect_o[TAG_W-1:0];
  assign margin_valid = margin_o[VIT_MARGIN_BITS-1];
  assign error_valid = error_o[DETECTOR_ERROR_BITS-1];

  assign control_unknown = (^{detect_valid, margin_valid, error_valid}) === 1'bx
      || (detect_valid === 1'b1 && (^{detect_erase, detect_tag}) === 1'bx);
  assign data_unknown = (^{detect_o, margin_o, error_o, levels_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "detect valid %b erase %b tag %b, margin valid %b, error valid %b",
        detect_valid,
        detect_erase,
        detect_tag,
        margin_valid,
        error_valid
    );
  endfunction

  int valid_clocks = 0;
  int erased_clocks = 0;

  function automatic void check_outputs();
    if (detect_valid === 1'b1) valid_clocks++;
    if (detect_valid === 1'b1 && detect_erase !== '0) erased_clocks++;
  endfunction

  task automatic idle_inputs();
    idle_mode();
    idle_adapt();
    eq_word_i <= '0;
  endtask

  // Traffic: equalized words in half the clocks, freezes, defects, re-init requests and rare
  // working-copy loads
  task automatic traffic(int count);
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      eq_word_i <= random_tagged_word(BIT_WORD_BITS);
      random_adapt();
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check(
        "sw_viterbi", $sformatf(
        "%0d with a valid detect word, %0d of them with an erasure", valid_clocks, erased_clocks));
  end
endmodule
