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

  // Loop filter and detector registers, cleared together
  typedef struct packed {
    freq_t integ;
    logic signed [KICK_W-1:0] kick;
    logic strobe;
    logic signed [FD1_ACC_W-1:0] fd1_acc;
    logic [7:0] fd1_count;
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] snap;
    logic primed;
    logic stage1;
    logic stage2;
    logic stage3;
    logic signed [FD2_DS_W-1:0] fd2_ds;
    logic signed [DIST_W-1:0] fd2_de;
    logic signed [FD2_DS_W+INDEX_W:0] fd2_pa;
    logic signed [DIST_W+INDEX_W:0] fd2_pc;
    freq_t fd2_target;
  } filter_state_t;

  filter_state_t state_q;
  filter_state_t state_d;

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
    fd1_sum = state_q.fd1_acc + evidence;
    fd1_end = (state_i == LOCK_FREQ_ACQ) &&
        (9'(state_q.fd1_count) + 9'd1 >= 9'(work_i.tl.fd1_window));
    delta_f = fd1_end ? clamp_delta(WIDE_W'(fd1_sum) <<< work_i.tl.fd1_shift) : '0;
  end

  // Integrator update
  always_comb begin
    logic signed [DELTA_W:0] step;
    integ_pi = clamp_freq(TARGET_W'(state_q.integ) + TARGET_W'(delta_i) + TARGET_W'(delta_f));
    step = (DELTA_W + 1)'(state_q.fd2_target) - (DELTA_W + 1)'(state_q.integ);
    integ_fd2 = clamp_freq(TARGET_W'(state_q.integ) + TARGET_W'(step >>> work_i.tl.fd2_shift));
  end

  // Stage 2 launch
  always_comb begin
    sum_diff = $signed(state_q.sum - state_q.snap);
    distance_error = $signed({1'b0, meas_i.sync_distance}) - $signed({1'b0, work_i.frame_len});
    distance_mag = distance_error[DIST_W-1] ? DIST_W'(-distance_error) : DIST_W'(distance_error);
    launch = word && meas_i.sync_found && acquiring && !held_i && state_q.primed &&
        !meas_i.sync_first && distance_mag <= DIST_W'(work_i.tl.fd2_range);
  end

  always_comb begin
    logic signed [SUM_W-1:0] ds_shifted;
    logic signed [FD2_DS_W+INDEX_W:0] pa_shifted;
    logic signed [DIST_W+INDEX_W:0] pc_shifted;

    state_d = state_q;
    state_d.kick = '0;
    state_d.strobe = word;

    ds_shifted = sum_diff >>> FD2_DS_SHIFT;
    pa_shifted = state_q.fd2_pa >>> FD2_AVG_SHIFT;
    pc_shifted = state_q.fd2_pc >>> 1;

    if (word) begin
      state_d.sum = state_q.sum + SUM_W'(state_q.integ);

      // Loop filter
      if (hold_entry_i) begin
        state_d.integ = hold_copy;
      end else if (!held_i) begin
        state_d.kick  = kick_wide;
        state_d.integ = fd2_apply_o ? integ_fd2 : integ_pi;
      end

      // Stage 1 accumulator
      if (held_i || state_next_i != state_i || state_i != LOCK_FREQ_ACQ || fd1_end) begin
        state_d.fd1_acc   = '0;
        state_d.fd1_count = '0;
      end else begin
        state_d.fd1_acc   = fd1_sum;
        state_d.fd1_count = state_q.fd1_count + 8'd1;
      end

      // Stage 2 pipeline
      if (meas_i.sync_found) begin
        state_d.snap   = state_q.sum;
        state_d.primed = 1'b1;
      end
      state_d.stage1 = launch;
      state_d.stage2 = state_q.stage1;
      state_d.stage3 = state_q.stage2;
      if (launch) begin
        if (ds_shifted > SUM_W'(2 ** (FD2_DS_W - 1) - 1)) begin
          state_d.fd2_ds = FD2_DS_W'(2 ** (FD2_DS_W - 1) - 1);
        end else if (ds_shifted < -SUM_W'(2 ** (FD2_DS_W - 1))) begin
          state_d.fd2_ds = FD2_DS_W'(-(2 ** (FD2_DS_W - 1)));
        end else begin
          state_d.fd2_ds = FD2_DS_W'(ds_shifted);
        end
        state_d.fd2_de = distance_error;
      end
      if (state_q.stage1) begin
        state_d.fd2_pa = state_q.fd2_ds * $signed({1'b0, work_i.tl.frame_recip});
        state_d.fd2_pc = state_q.fd2_de * $signed({1'b0, work_i.tl.frame_recip});
      end
      if (state_q.stage2) begin
        state_d.fd2_target = clamp_freq(TARGET_W'(pa_shifted) - TARGET_W'(pc_shifted));
      end
    end

    // Restart from the nominal period
    if (word && reacquire_i) begin
      state_d.integ = '0;
      state_d.kick  = '0;
    end

    if (restart_i || (word && reacquire_i)) begin
      state_d.fd1_acc = '0;
      state_d.fd1_count = '0;
      state_d.primed = 1'b0;
      state_d.stage1 = 1'b0;
      state_d.stage2 = 1'b0;
      state_d.stage3 = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (clear_i) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  // HOLD copy, the integrator after each of the last words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < DEFECT_DETECT_WORDS; slot++) copy_q[slot] <= '0;
    end else if (clear_i || (word && reacquire_i)) begin
      for (int slot = 0; slot < DEFECT_DETECT_WORDS; slot++) copy_q[slot] <= '0;
    end else if (word) begin
      copy_q[0] <= state_d.integ;
      for (int slot = 1; slot < DEFECT_DETECT_WORDS; slot++) copy_q[slot] <= copy_q[slot-1];
    end
  end

  assign hold_copy = copy_q[DEFECT_DETECT_WORDS-1];

  // Stage-2 result replaces the PI update of this word
  assign fd2_apply_o = word && !held_i && state_q.stage3 && acquiring;
  assign fd2_launch_o = launch;

  always_comb begin
    nco_ctrl_o.freq_valid = state_q.strobe;
    nco_ctrl_o.freq = state_q.integ;
    nco_ctrl_o.kick_valid = state_q.strobe;
    nco_ctrl_o.kick = state_q.kick;
  end

  `SW_ASSERT_KNOWN(IntegKnown_A, state_q.integ)
  `SW_ASSERT(KickOnlyWithStrobe_A, state_q.strobe || state_q.kick == '0)
  `SW_ASSERT(NoKickWhenHeld_A, (word && held_i) |=> state_q.kick == '0)
  `SW_ASSERT(HoldEntryRestoresCopy_A,
             word && hold_entry_i && !reacquire_i && !restart_i && !clear_i |=>
             state_q.integ == $past(hold_copy))
  `SW_ASSERT(HeldKeepsIntegrator_A,
             word && held_i && !hold_entry_i && !reacquire_i && !restart_i && !clear_i |=>
             $stable(state_q.integ))
  `SW_ASSERT(ReacquireFromNominal_A,
             word && reacquire_i && !clear_i |=>
             state_q.integ == '0 && state_q.kick == '0 && !state_q.primed)

endmodule
