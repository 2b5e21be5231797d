// Reset from X on the synthesized sw_timing_loop, for Icarus

`timescale 1ns / 10ps

// Icarus cannot elaborate sw_pkg, so the ports are flat here with the widths of sw_pkg
module tb_gate_timing_loop;
  localparam int ResetClocks = 8;
  localparam int IdleClocks = 64;
  localparam int TrafficClocks = 4000;
  localparam int ReportLimit = 20;
  localparam int ModeCtrlW = 6;
  localparam int ModeCfgW = 678;
  localparam int DecisionW = 118;
  localparam int SyncW = 34;
  localparam int NcoCtrlW = 45;
  localparam int LockStateW = 3;
  localparam int FreqW = 21;
  localparam int PhaseErrW = 13;

  logic clk_i = 1'b0;
  always #6.25 clk_i = ~clk_i;

  logic rst_ni;
  logic soft_rst_i;
  logic [ModeCtrlW-1:0] mode_ctrl_i;
  logic [ModeCfgW-1:0] cfg_active_i;
  logic [ModeCfgW-1:0] cfg_pending_i;
  logic [DecisionW-1:0] decision_i;
  logic [SyncW-1:0] sync_i;
  logic frame_lost_i;
  logic hold_req_i;

  logic [NcoCtrlW-1:0] nco_ctrl_o;
  logic [LockStateW-1:0] lock_state_o;
  logic [FreqW-1:0] freq_o;
  logic lock_acquired_o;
  logic lock_lost_o;
  logic hold_expired_o;
  logic [PhaseErrW-1:0] phase_err_o;

  sw_timing_loop dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soft_rst_i     (soft_rst_i),
      .mode_ctrl_i    (mode_ctrl_i),
      .cfg_active_i   (cfg_active_i),
      .cfg_pending_i  (cfg_pending_i),
      .decision_i     (decision_i),
      .sync_i         (sync_i),
      .frame_lost_i   (frame_lost_i),
      .hold_req_i     (hold_req_i),
      .nco_ctrl_o     (nco_ctrl_o),
      .lock_state_o   (lock_state_o),
      .freq_o         (freq_o),
      .lock_acquired_o(lock_acquired_o),
      .lock_lost_o    (lock_lost_o),
      .hold_expired_o (hold_expired_o),
      .phase_err_o    (phase_err_o)
  );

  // Valid flags of nco_ctrl_t and phase_err_t
  logic freq_valid;
  logic kick_valid;
  logic phase_valid;
  assign freq_valid  = nco_ctrl_o[NcoCtrlW-1];
  assign kick_valid  = nco_ctrl_o[22];
  assign phase_valid = phase_err_o[PhaseErrW-1];

  // Control outputs fail the check, data outputs are counted only
  // Icarus 13 can report $isunknown wrongly on a concatenation, so X and Z are found by an
  // XOR reduction instead
  logic control_unknown;
  logic data_unknown;
  assign control_unknown = (^{freq_valid, kick_valid, lock_state_o, lock_acquired_o, lock_lost_o, hold_expired_o, phase_valid}) === 1'bx;
  assign data_unknown = (^{nco_ctrl_o, freq_o, phase_err_o}) === 1'bx;

  bit checking = 0;
  int clocks = 0;
  int errors = 0;
  int data_clocks = 0;
  int valid_clocks = 0;
  int tracking_clocks = 0;

  always @(negedge clk_i) begin
    if (checking) begin
      clocks++;
      if (control_unknown) begin
        errors++;
        if (errors <= ReportLimit) begin
          $display(
              "ERROR %t control output unknown: freq_valid %b kick_valid %b lock_state %b acquired %b lost %b hold_expired %b phase_valid %b",
              $realtime, freq_valid, kick_valid, lock_state_o, lock_acquired_o, lock_lost_o,
              hold_expired_o, phase_valid);
        end
      end
      if (data_unknown) data_clocks++;
      if ((freq_valid | kick_valid | phase_valid) === 1'b1) valid_clocks++;
      if (lock_state_o !== 3'b000) tracking_clocks++;
    end
  end

  // Random inputs
  function automatic logic [ModeCfgW-1:0] random_cfg();
    logic [ModeCfgW-1:0] bits;
    for (int i = 0; i < ModeCfgW; i++) bits[i] = $urandom % 2;
    return bits;
  endfunction

  function automatic logic [DecisionW-1:0] random_decision();
    logic [DecisionW-1:0] bits;
    for (int i = 0; i < DecisionW; i++) bits[i] = $urandom % 2;
    return bits;
  endfunction

  // A sync event in one clock of 64
  function automatic logic [SyncW-1:0] random_sync();
    logic [SyncW-1:0] bits;
    for (int i = 0; i < SyncW; i++) bits[i] = $urandom % 2;
    bits[SyncW-1] = ($urandom % 64) == 0;
    return bits;
  endfunction

  task automatic idle_inputs();
    soft_rst_i <= 1'b0;
    mode_ctrl_i <= '0;
    decision_i <= '0;
    sync_i <= '0;
    frame_lost_i <= 1'b0;
    hold_req_i <= 1'b0;
  endtask

  // Traffic: random decisions and syncs, rare losses, hold requests and working-copy loads
  task automatic traffic(int count);
    cfg_active_i  <= random_cfg();
    cfg_pending_i <= random_cfg();
    repeat (count) begin
      @(posedge clk_i);
      decision_i <= random_decision();
      sync_i <= random_sync();
      frame_lost_i <= ($urandom % 512) == 0;
      hold_req_i <= ($urandom % 1024) < 40;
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
        "INFO %0d clocks checked, %0d with a data output unknown, %0d with a valid flag, %0d out of FREQ_ACQ",
        clocks, data_clocks, valid_clocks, tracking_clocks);
    if (errors == 0) $display("PASS gate_reset sw_timing_loop");
    else $display("FAIL gate_reset sw_timing_loop %0d errors", errors);
    $finish;
  end
endmodule
