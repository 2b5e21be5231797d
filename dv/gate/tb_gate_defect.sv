// Reset from X on the synthesized sw_defect, for Icarus

`timescale 1ns / 10ps

// Icarus cannot elaborate sw_pkg, so the ports are flat here with the widths of sw_pkg
module tb_gate_defect;
  localparam int ResetClocks = 8;
  localparam int IdleClocks = 64;
  localparam int TrafficClocks = 4000;
  localparam int ReportLimit = 20;
  localparam int ModeCtrlW = 6;
  localparam int ModeCfgW = 678;
  localparam int BitWordW = 66;
  localparam int DetectW = 30;
  localparam int DefectW = 36;

  logic clk_i = 1'b0;
  always #6.25 clk_i = ~clk_i;

  logic rst_ni;
  logic soft_rst_i;
  logic [ModeCtrlW-1:0] mode_ctrl_i;
  logic [ModeCfgW-1:0] cfg_active_i;
  logic [ModeCfgW-1:0] cfg_pending_i;
  logic [BitWordW-1:0] bit_word_i;
  logic [DetectW-1:0] detect_i;

  logic [DefectW-1:0] defect_o;
  logic [DetectW-1:0] detect_o;

  sw_defect dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .soft_rst_i   (soft_rst_i),
      .mode_ctrl_i  (mode_ctrl_i),
      .cfg_active_i (cfg_active_i),
      .cfg_pending_i(cfg_pending_i),
      .bit_word_i   (bit_word_i),
      .detect_i     (detect_i),
      .defect_o     (defect_o),
      .detect_o     (detect_o)
  );

  // Flags of defect_state_t (freeze, active, start, stop) and of detect_word_t (valid,
  // erase, tag)
  logic [3:0] defect_flags;
  logic detect_valid;
  logic [3:0] detect_erase;
  logic [4:0] detect_tag;
  assign defect_flags = defect_o[DefectW-1-:4];
  assign detect_valid = detect_o[DetectW-1];
  assign detect_erase = detect_o[8:5];
  assign detect_tag   = detect_o[4:0];

  // Control outputs fail the check, data outputs are counted only
  // Icarus 13 can report $isunknown wrongly on a concatenation, so X and Z are found by an
  // XOR reduction instead
  logic control_unknown;
  logic data_unknown;
  assign control_unknown = (^{defect_flags, detect_valid, detect_erase, detect_tag}) === 1'bx;
  assign data_unknown = (^{defect_o, detect_o}) === 1'bx;

  bit checking = 0;
  int clocks = 0;
  int errors = 0;
  int data_clocks = 0;
  int valid_clocks = 0;
  int defect_clocks = 0;

  always @(negedge clk_i) begin
    if (checking) begin
      clocks++;
      if (control_unknown) begin
        errors++;
        if (errors <= ReportLimit) begin
          $display("ERROR %t control output unknown: defect flags %b valid %b erase %b tag %b",
                   $realtime, defect_flags, detect_valid, detect_erase, detect_tag);
        end
      end
      if (data_unknown) data_clocks++;
      if (detect_valid === 1'b1) valid_clocks++;
      if (defect_flags[2] === 1'b1) defect_clocks++;
    end
  end

  // Random inputs
  function automatic logic [ModeCfgW-1:0] random_cfg();
    logic [ModeCfgW-1:0] bits;
    for (int i = 0; i < ModeCfgW; i++) bits[i] = $urandom % 2;
    return bits;
  endfunction

  function automatic logic [BitWordW-1:0] random_bits();
    logic [BitWordW-1:0] bits;
    for (int i = 0; i < BitWordW; i++) bits[i] = $urandom % 2;
    return bits;
  endfunction

  function automatic logic [DetectW-1:0] random_detect();
    logic [DetectW-1:0] bits;
    for (int i = 0; i < DetectW; i++) bits[i] = $urandom % 2;
    return bits;
  endfunction

  task automatic idle_inputs();
    soft_rst_i <= 1'b0;
    mode_ctrl_i <= '0;
    bit_word_i <= '0;
    detect_i <= '0;
  endtask

  // Traffic: random sample and decision words with rare working-copy loads. Every fifth
  // block of 200 clocks drives the samples to zero, so that the dropout detector fires.
  task automatic traffic(int count);
    cfg_active_i  <= random_cfg();
    cfg_pending_i <= random_cfg();
    for (int clock = 0; clock < count; clock++) begin
      @(posedge clk_i);
      bit_word_i <= random_bits();
      if ((clock / 200) % 5 == 4) bit_word_i[48:9] <= '0;
      detect_i <= random_detect();
      soft_rst_i <= ($urandom % 1024) == 0;
      mode_ctrl_i <= ($urandom % 256) == 0 ? ModeCtrlW'($urandom) : '0;
    end
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($urandom(seed));
    $timeformat(-9, 1, " ns", 0);

    // Every flop starts at X. Inputs are known from the start and rst_ni falls after 1 ns.
    // With +no_reset the first reset is left out, which must fail the check.
    rst_ni = 1'bx;
    cfg_active_i = '0;
    cfg_pending_i = '0;
    idle_inputs();
    #1 rst_ni = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    @(posedge clk_i);
    checking = 1;
    repeat (ResetClocks - 1) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (IdleClocks) @(posedge clk_i);
    traffic(TrafficClocks);

    // Reset under traffic
    rst_ni <= 1'b0;
    traffic(ResetClocks);
    rst_ni <= 1'b1;
    traffic(TrafficClocks);
    @(negedge clk_i);

    $display(
        "INFO %0d clocks checked, %0d with a data output unknown, %0d with a valid word, %0d in a defect",
        clocks, data_clocks, valid_clocks, defect_clocks);
    if (errors == 0) $display("PASS gate_reset sw_defect");
    else $display("FAIL gate_reset sw_defect %0d errors", errors);
    $finish;
  end
endmodule
