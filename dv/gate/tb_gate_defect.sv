// Reset from X on the synthesized sw_defect, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_defect;
  `include "sw_gate_mode.svh"

  logic [BIT_WORD_BITS-1:0] bit_word_i;
  logic [DETECT_WORD_BITS-1:0] detect_i;

  logic [DEFECT_STATE_BITS-1:0] defect_o;
  logic [DETECT_WORD_BITS-1:0] detect_o;
  logic [SAMPLE_W-1:0] envelope_mid_o;
  logic defect_mark_o;

  sw_defect dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soft_rst_i    (soft_rst_i),
      .mode_ctrl_i   (mode_ctrl_i),
      .cfg_active_i  (cfg_active_i),
      .cfg_pending_i (cfg_pending_i),
      .bit_word_i    (bit_word_i),
      .detect_i      (detect_i),
      .defect_o      (defect_o),
      .detect_o      (detect_o),
      .envelope_mid_o(envelope_mid_o),
      .defect_mark_o (defect_mark_o)
  );

  assign input_unknown = mode_inputs_unknown || (^{bit_word_i, detect_i}) === 1'bx;

  // Control outputs: the flags of defect_state_t (freeze, active, start, stop) and the valid
  // of detect_word_t in every clock, and the erase mask and switch tag of a valid word
  logic [3:0] defect_flags;
  logic detect_valid;
  logic [3:0] detect_erase;
  logic [4:0] detect_tag;
  assign defect_flags = defect_o[DEFECT_STATE_BITS-1-:4];
  assign detect_valid = detect_o[DETECT_WORD_BITS-1];
  assign detect_erase = detect_o[MASK_LSB+:LANES];
  assign detect_tag = detect_o[TAG_W-1:0];

  assign control_unknown = (^{defect_flags, detect_valid, defect_mark_o}) === 1'bx
      || (detect_valid === 1'b1 && (^{detect_erase, detect_tag}) === 1'bx);
  assign data_unknown = (^{defect_o, detect_o, envelope_mid_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "defect flags %b valid %b erase %b tag %b",
        defect_flags,
        detect_valid,
        detect_erase,
        detect_tag
    );
  endfunction

  int valid_clocks = 0;
  int defect_clocks = 0;

  function automatic void check_outputs();
    if (detect_valid === 1'b1) valid_clocks++;
    if (defect_flags[2] === 1'b1) defect_clocks++;
  endfunction

  task automatic idle_inputs();
    idle_mode();
    bit_word_i <= '0;
    detect_i   <= '0;
  endtask

  // Traffic: random sample and decision words with rare working-copy loads. Every fifth
  // block of 200 clocks drives the samples to zero, so that the dropout detector fires.
  task automatic traffic(int count);
    random_mode_entries();
    for (int clock = 0; clock < count; clock++) begin
      @(posedge clk_i);
      bit_word_i <= random_tagged_word(BIT_WORD_BITS);
      if ((clock / 200) % 5 == 4) bit_word_i[48:9] <= '0;
      detect_i <= random_tagged_word(DETECT_WORD_BITS);
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_defect", $sformatf(
                 "%0d with a valid word, %0d in a defect", valid_clocks, defect_clocks));
  end
endmodule
