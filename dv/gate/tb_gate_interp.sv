// Reset from X on the synthesized sw_interp, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_interp;
  `include "sw_gate_mode.svh"

  logic [SAMPLE_WORD_BITS-1:0] sample_i;
  logic [NCO_CTRL_BITS-1:0] nco_ctrl_i;
  logic [SWITCH_REQ_BITS-1:0] switch_req_i;

  logic switch_ack_o;
  logic fe_switch_o;
  logic [BIT_WORD_BITS-1:0] bit_word_o;
  logic [INDEX_W-1:0] nco_index_o;
  logic [NCO_W-1:0] period_o;
  logic clamp_o;

  sw_interp dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_rst_i   (soft_rst_i),
      .mode_ctrl_i  (mode_ctrl_i),
      .cfg_active_i (cfg_active_i),
      .cfg_pending_i(cfg_pending_i),
      .sample_i     (sample_i),
      .nco_ctrl_i   (nco_ctrl_i),
      .switch_req_i (switch_req_i),
      .switch_ack_o (switch_ack_o),
      .fe_switch_o  (fe_switch_o),
      .bit_word_o   (bit_word_o),
      .nco_index_o  (nco_index_o),
      .period_o     (period_o),
      .clamp_o      (clamp_o)
  );

  assign input_unknown = mode_inputs_unknown || (^{sample_i, nco_ctrl_i, switch_req_i}) === 1'bx;

  // Control outputs: the switch handshake, the word valid and the NCO clamp flag in every
  // clock, and the defect mask and switch tag of a valid word. The bit index, the samples and
  // the period are data.
  logic word_valid;
  logic [LANES-1:0] word_defect;
  logic [TAG_W-1:0] word_tag;
  assign word_valid = bit_word_o[BIT_WORD_BITS-1];
  assign word_defect = bit_word_o[MASK_LSB+:LANES];
  assign word_tag = bit_word_o[TAG_W-1:0];

  assign control_unknown = (^{switch_ack_o, fe_switch_o, word_valid, clamp_o}) === 1'bx
      || (word_valid === 1'b1 && (^{word_defect, word_tag}) === 1'bx);
  assign data_unknown = (^{bit_word_o, nco_index_o, period_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "switch_ack %b fe_switch %b valid %b defect %b tag %b clamp %b",
        switch_ack_o,
        fe_switch_o,
        word_valid,
        word_defect,
        word_tag,
        clamp_o
    );
  endfunction

  int valid_clocks = 0;
  int switch_acks = 0;
  int clamp_clocks = 0;

  function automatic void check_outputs();
    if (word_valid === 1'b1) valid_clocks++;
    if (switch_ack_o === 1'b1) switch_acks++;
    if (clamp_o === 1'b1) clamp_clocks++;
  endfunction

  // Switch requests are held until acknowledged and dropped by either reset
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1 || soft_rst_i === 1'b1) begin
      switch_req_i[SWITCH_REQ_BITS-1] <= 1'b0;
    end else if (switch_req_i[SWITCH_REQ_BITS-1] === 1'b1) begin
      if (switch_ack_o === 1'b1) switch_req_i[SWITCH_REQ_BITS-1] <= 1'b0;
    end else if (checking && ($urandom % 700) == 0) begin
      switch_req_i <= {1'b1, (SWITCH_REQ_BITS - 1)'($urandom)};
    end
  end

  task automatic idle_inputs();
    idle_mode();
    sample_i <= '0;
    nco_ctrl_i <= '0;
    switch_req_i <= '0;
  endtask

  // Small frequency steps and phase kicks of either sign, so that the NCO moves around its
  // period rather than sitting at a clamp
  function automatic logic [NCO_CTRL_BITS-1:0] random_nco_ctrl();
    logic signed [FREQ_W-1:0] freq;
    logic signed [KICK_W-1:0] kick;
    freq = FREQ_W'($signed(12'($urandom)));
    kick = KICK_W'($signed(16'($urandom)));
    return {($urandom % 16) == 0, freq, ($urandom % 16) == 0, kick};
  endfunction

  // Traffic: sample words in half the clocks, NCO corrections, switch requests and rare
  // working-copy loads
  task automatic traffic(int count);
    logic [SAMPLE_WORD_BITS-1:0] word;
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      word = random_bits(SAMPLE_WORD_BITS);
      word[SAMPLE_WORD_BITS-1] = ($urandom % 2) != 0;
      sample_i   <= word;
      nco_ctrl_i <= random_nco_ctrl();
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_interp", $sformatf(
                 "%0d with a valid bit word, %0d switch acknowledgements, %0d clamped",
                 valid_clocks,
                 switch_acks,
                 clamp_clocks
                 ));
  end
endmodule
