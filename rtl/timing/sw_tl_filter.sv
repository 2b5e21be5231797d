// Loop filter and frequency detectors of the timing loop.
// A proportional-integral update per word gives the phase kick and the integrator, a
// relative frequency. Stage 1 adds windowed run-length and slip evidence in FREQ_ACQ.
// Stage 2 turns a sync distance and the average integrator over the same interval into
// a frequency estimate through a three-word pipeline. A delay line keeps the HOLD copy.

`include "sw_assert.svh"

module sw_tl_filter
  import sw_pkg::*;
  import sw_tl_pkg::*;
(
    input  logic        clk_i,
    // The assertion macros sample rst_ni in their disable clause, which is not a flop
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        clear_i,
    input  logic        restart_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the counts for the state machine are not needed here
    input  tl_meas_t    meas_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lock_state_e state_i,
    input  lock_state_e state_next_i,
    input  logic        held_i,
    input  logic        hold_entry_i,
    input  logic        reacquire_i,
    /* verilator lint_off UNUSEDSIGNAL */  // detector and state machine fields are used elsewhere
    input  tl_work_t    work_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        fd2_apply_o,
    output logic        fd2_launch_o,
    output nco_ctrl_t   nco_ctrl_o
);

  typedef logic signed [FREQ_W-1:0] freq_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  localparam int WIDE_W = 48;
  localparam int TARGET_W = 42;
  localparam logic signed [WIDE_W-1:0] DELTA_MAX = WIDE_W'((1 << (DELTA_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] DELTA_MIN = -WIDE_W'(1 << (DELTA_W - 1));

  function automatic freq_t clamp_freq(input logic signed [TARGET_W-1:0] value);
    if (value > TARGET_W'(2 ** (FREQ_W - 1) - 1)) return freq_t'(2 ** (FREQ_W - 1) - 1);
    if (value < -TARGET_W'(2 ** (FREQ_W - 1))) return freq_t'(-(2 ** (FREQ_W - 1)));
    return freq_t'(value);
  endfunction

  function automatic delta_t clamp_delta(input logic signed [WIDE_W-1:0] value);
    if (value > DELTA_MAX) return delta_t'(DELTA_MAX);
    if (value < DELTA_MIN) return delta_t'(DELTA_MIN);
    return delta_t'(value);
  endfunction

  freq_t integ_q, integ_d;
  logic signed [KICK_W-1:0] kick_q, kick_d;
  logic strobe_q;

  logic signed [FD1_ACC_W-1:0] fd1_acc_q, fd1_acc_d;
  logic [7:0] fd1_count_q, fd1_count_d;

  logic [SUM_W-1:0] sum_q, sum_d;
  logic [SUM_W-1:0] snap_q, snap_d;
  logic primed_q, primed_d;
  logic stage1_q, stage1_d;
  logic stage2_q, stage2_d;
  logic stage3_q, stage3_d;
  logic signed [FD2_DS_W-1:0] fd2_ds_q, fd2_ds_d;
  logic signed [DIST_W-1:0] fd2_de_q, fd2_de_d;
  logic signed [FD2_DS_W+INDEX_W:0] fd2_pa_q, fd2_pa_d;
  logic signed [DIST_W+INDEX_W:0] fd2_pc_q, fd2_pc_d;
  freq_t fd2_target_q, fd2_target_d;

  freq_t copy_q[DEFECT_DETECT_WORDS];
  freq_t hold_copy;

  logic word;
  logic acquiring;
  logic [4:0] kp, ki;
  delta_t kick_wide, delta_i, delta_f;
  logic fd1_end;
  logic signed [FD1_ACC_W-1:0] fd1_sum;
  freq_t integ_pi, integ_fd2;
  logic signed [SUM_W-1:0] sum_diff;
  logic signed [DIST_W-1:0] distance_error;
  logic [DIST_W-1:0] distance_mag;
  logic launch;

  assign word = meas_i.valid;
  assign acquiring = (state_i == LOCK_FREQ_ACQ) || (state_i == LOCK_PHASE_ACQ);
  assign kp = (state_i == LOCK_TRACK) ? work_i.tl.kp_track : work_i.tl.kp_acq;
  assign ki = (state_i == LOCK_TRACK) ? work_i.tl.ki_track : work_i.tl.ki_acq;

  // Proportional and integral terms
  always_comb begin
    logic signed [WIDE_W-1:0] error_wide;
    error_wide = WIDE_W'(meas_i.error_sum);
    kick_wide = clamp_delta(error_wide <<< kp);
    delta_i = clamp_delta(error_wide <<< ki);
  end

  // Stage 1 window
  always_comb begin
    logic signed [FD1_ACC_W-1:0] evidence;
    evidence = $signed(FD1_ACC_W'(meas_i.short_runs)) + $signed(FD1_ACC_W'(meas_i.slow_slips)) -
        $signed(FD1_ACC_W'(meas_i.long_runs)) - $signed(FD1_ACC_W'(meas_i.fast_slips));
    fd1_sum = fd1_acc_q + evidence;
    fd1_end = (state_i == LOCK_FREQ_ACQ) && (9'(fd1_count_q) + 9'd1 >= 9'(work_i.tl.fd1_window));
    delta_f = fd1_end ? clamp_delta(WIDE_W'(fd1_sum) <<< work_i.tl.fd1_shift) : '0;
  end

  // Integrator update
  always_comb begin
    logic signed [DELTA_W:0] step;
    integ_pi = clamp_freq(TARGET_W'(integ_q) + TARGET_W'(delta_i) + TARGET_W'(delta_f));
    step = (DELTA_W + 1)'(fd2_target_q) - (DELTA_W + 1)'(integ_q);
    integ_fd2 = clamp_freq(TARGET_W'(integ_q) + TARGET_W'(step >>> work_i.tl.fd2_shift));
  end

  // Stage 2 launch
  always_comb begin
    sum_diff = $signed(sum_q - snap_q);
    distance_error = $signed({1'b0, meas_i.sync_distance}) - $signed({1'b0, work_i.frame_len});
    distance_mag = distance_error[DIST_W-1] ? DIST_W'(-distance_error) : DIST_W'(distance_error);
    launch = word && meas_i.sync_found && acquiring && !held_i && primed_q &&
        !meas_i.sync_first && distance_mag <= DIST_W'(work_i.tl.fd2_range);
  end

  always_comb begin
    logic signed [SUM_W-1:0] ds_shifted;
    logic signed [FD2_DS_W+INDEX_W:0] pa_shifted;
    logic signed [DIST_W+INDEX_W:0] pc_shifted;

    integ_d = integ_q;
    kick_d = '0;
    fd1_acc_d = fd1_acc_q;
    fd1_count_d = fd1_count_q;
    sum_d = sum_q;
    snap_d = snap_q;
    primed_d = primed_q;
    stage1_d = stage1_q;
    stage2_d = stage2_q;
    stage3_d = stage3_q;
    fd2_ds_d = fd2_ds_q;
    fd2_de_d = fd2_de_q;
    fd2_pa_d = fd2_pa_q;
    fd2_pc_d = fd2_pc_q;
    fd2_target_d = fd2_target_q;

    ds_shifted = sum_diff >>> FD2_DS_SHIFT;
    pa_shifted = fd2_pa_q >>> FD2_AVG_SHIFT;
    pc_shifted = fd2_pc_q >>> 1;

    if (word) begin
      sum_d = sum_q + SUM_W'(integ_q);

      // Loop filter
      if (hold_entry_i) begin
        integ_d = hold_copy;
      end else if (!held_i) begin
        kick_d  = kick_wide;
        integ_d = fd2_apply_o ? integ_fd2 : integ_pi;
      end

      // Stage 1 accumulator
      if (held_i || state_next_i != state_i || state_i != LOCK_FREQ_ACQ || fd1_end) begin
        fd1_acc_d   = '0;
        fd1_count_d = '0;
      end else begin
        fd1_acc_d   = fd1_sum;
        fd1_count_d = fd1_count_q + 8'd1;
      end

      // Stage 2 pipeline
      if (meas_i.sync_found) begin
        snap_d   = sum_q;
        primed_d = 1'b1;
      end
      stage1_d = launch;
      stage2_d = stage1_q;
      stage3_d = stage2_q;
      if (launch) begin
        if (ds_shifted > SUM_W'(2 ** (FD2_DS_W - 1) - 1)) begin
          fd2_ds_d = FD2_DS_W'(2 ** (FD2_DS_W - 1) - 1);
        end else if (ds_shifted < -SUM_W'(2 ** (FD2_DS_W - 1))) begin
          fd2_ds_d = FD2_DS_W'(-(2 ** (FD2_DS_W - 1)));
        end else begin
          fd2_ds_d = FD2_DS_W'(ds_shifted);
        end
        fd2_de_d = distance_error;
      end
      if (stage1_q) begin
        fd2_pa_d = fd2_ds_q * $signed({1'b0, work_i.tl.frame_recip});
        fd2_pc_d = fd2_de_q * $signed({1'b0, work_i.tl.frame_recip});
      end
      if (stage2_q) begin
        fd2_target_d = clamp_freq(TARGET_W'(pa_shifted) - TARGET_W'(pc_shifted));
      end
    end

    // Restart from the nominal period
    if (word && reacquire_i) begin
      integ_d = '0;
      kick_d  = '0;
    end

    if (restart_i || (word && reacquire_i)) begin
      fd1_acc_d = '0;
      fd1_count_d = '0;
      primed_d = 1'b0;
      stage1_d = 1'b0;
      stage2_d = 1'b0;
      stage3_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      kick_q <= '0;
      strobe_q <= 1'b0;
      fd1_acc_q <= '0;
      fd1_count_q <= '0;
      sum_q <= '0;
      snap_q <= '0;
      primed_q <= 1'b0;
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
      stage3_q <= 1'b0;
      fd2_ds_q <= '0;
      fd2_de_q <= '0;
      fd2_pa_q <= '0;
      fd2_pc_q <= '0;
      fd2_target_q <= '0;
    end else if (clear_i) begin
      integ_q <= '0;
      kick_q <= '0;
      strobe_q <= 1'b0;
      fd1_acc_q <= '0;
      fd1_count_q <= '0;
      sum_q <= '0;
      snap_q <= '0;
      primed_q <= 1'b0;
      stage1_q <= 1'b0;
      stage2_q <= 1'b0;
      stage3_q <= 1'b0;
      fd2_ds_q <= '0;
      fd2_de_q <= '0;
      fd2_pa_q <= '0;
      fd2_pc_q <= '0;
      fd2_target_q <= '0;
    end else begin
      integ_q <= integ_d;
      kick_q <= kick_d;
      strobe_q <= word;
      fd1_acc_q <= fd1_acc_d;
      fd1_count_q <= fd1_count_d;
      sum_q <= sum_d;
      snap_q <= snap_d;
      primed_q <= primed_d;
      stage1_q <= stage1_d;
      stage2_q <= stage2_d;
      stage3_q <= stage3_d;
      fd2_ds_q <= fd2_ds_d;
      fd2_de_q <= fd2_de_d;
      fd2_pa_q <= fd2_pa_d;
      fd2_pc_q <= fd2_pc_d;
      fd2_target_q <= fd2_target_d;
    end
  end

  // HOLD copy, the integrator after each of the last words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < DEFECT_DETECT_WORDS; slot++) copy_q[slot] <= '0;
    end else if (clear_i || (word && reacquire_i)) begin
      for (int slot = 0; slot < DEFECT_DETECT_WORDS; slot++) copy_q[slot] <= '0;
    end else if (word) begin
      copy_q[0] <= integ_d;
      for (int slot = 1; slot < DEFECT_DETECT_WORDS; slot++) copy_q[slot] <= copy_q[slot-1];
    end
  end

  assign hold_copy = copy_q[DEFECT_DETECT_WORDS-1];

  // Stage-2 result replaces the PI update of this word
  assign fd2_apply_o = word && !held_i && stage3_q && acquiring;
  assign fd2_launch_o = launch;

  always_comb begin
    nco_ctrl_o.freq_valid = strobe_q;
    nco_ctrl_o.freq = integ_q;
    nco_ctrl_o.kick_valid = strobe_q;
    nco_ctrl_o.kick = kick_q;
  end

  `SW_ASSERT_KNOWN(IntegKnown_A, integ_q)
  `SW_ASSERT(KickOnlyWithStrobe_A, strobe_q || kick_q == '0)
  `SW_ASSERT(NoKickWhenHeld_A, (word && held_i) |=> kick_q == '0)
  `SW_ASSERT(HoldEntryRestoresCopy_A,
             word && hold_entry_i && !reacquire_i && !restart_i && !clear_i |=>
             integ_q == $past(hold_copy))
  `SW_ASSERT(HeldKeepsIntegrator_A,
             word && held_i && !hold_entry_i && !reacquire_i && !restart_i && !clear_i |=>
             $stable(integ_q))
  `SW_ASSERT(ReacquireFromNominal_A,
             word && reacquire_i && !clear_i |=> integ_q == '0 && kick_q == '0 && !primed_q)

endmodule
