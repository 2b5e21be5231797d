// Reset from X on the synthesized sw_front_end, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_front_end;
  `include "sw_gate_mode.svh"

  logic [ADC_WORD_BITS-1:0] adc_i;
  logic fe_switch_i;

  logic [SAMPLE_WORD_BITS-1:0] sample_o;
  logic [LANE_W:0] clip_o;

  sw_front_end dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_rst_i   (soft_rst_i),
      .mode_ctrl_i  (mode_ctrl_i),
      .cfg_active_i (cfg_active_i),
      .cfg_pending_i(cfg_pending_i),
      .adc_i        (adc_i),
      .fe_switch_i  (fe_switch_i),
      .sample_o     (sample_o),
      .clip_o       (clip_o)
  );

  assign input_unknown = mode_inputs_unknown || (^{adc_i, fe_switch_i}) === 1'bx;

  // Control outputs: the sample valid and the clipped-lane count
  logic sample_valid;
  assign sample_valid = sample_o[SAMPLE_WORD_BITS-1];

  assign control_unknown = (^{sample_valid, clip_o}) === 1'bx;
  assign data_unknown = (^sample_o) === 1'bx;

  function automatic string control_text();
    return $sformatf("sample valid %b clip %b", sample_valid, clip_o);
  endfunction

  int valid_clocks = 0;
  int clip_clocks = 0;

  function automatic void check_outputs();
    if (sample_valid === 1'b1) valid_clocks++;
    if (clip_o !== '0) clip_clocks++;
  endfunction

  task automatic idle_inputs();
    idle_mode();
    adc_i <= '0;
    fe_switch_i <= 1'b0;
  endtask

  // Traffic: ADC words in 3 of 4 clocks with rare gain swaps and working-copy loads. Every
  // fifth block of 100 clocks pins the codes at full scale, alternately 0 and 255.
  task automatic traffic(int count);
    logic [ADC_WORD_BITS-1:0] word;
    random_mode_entries();
    for (int clock = 0; clock < count; clock++) begin
      @(posedge clk_i);
      word = random_bits(ADC_WORD_BITS);
      word[ADC_WORD_BITS-1] = ($urandom % 4) != 0;
      if ((clock / 100) % 5 == 4) word[ADC_WORD_BITS-2:0] = (clock / 500) % 2 ? '1 : '0;
      adc_i <= word;
      fe_switch_i <= ($urandom % 512) == 0;
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_front_end", $sformatf(
                 "%0d with a valid sample word, %0d with a lane clipped", valid_clocks, clip_clocks
                 ));
  end
endmodule
