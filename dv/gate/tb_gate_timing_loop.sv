// Reset from X on the synthesized sw_timing_loop, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_timing_loop;
  `include "sw_gate_mode.svh"

  logic [DECISION_WORD_BITS-1:0] decision_i;
  logic [SYNC_EVENT_BITS-1:0] sync_i;
  logic frame_lost_i;
  logic restart_i;
  logic hold_req_i;
  logic mark_valid_i;
  logic [INDEX_W-1:0] mark_index_i;
  logic defect_mark_i;

  logic [NCO_CTRL_BITS-1:0] nco_ctrl_o;
  logic [LOCK_STATE_W-1:0] lock_state_o;
  logic [FREQ_W-1:0] freq_o;
  logic lock_acquired_o;
  logic lock_lost_o;
  logic hold_expired_o;
  logic acq_restart_o;
  logic [PHASE_ERR_BITS-1:0] phase_err_o;
  logic [TIMING_RESIDUAL_BITS-1:0] residual_o;
  logic word_kind_valid_o;
  logic [LOCK_STATE_W-1:0] word_kind_o;

  sw_timing_loop dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_rst_i       (soft_rst_i),
      .mode_ctrl_i      (mode_ctrl_i),
      .cfg_active_i     (cfg_active_i),
      .cfg_pending_i    (cfg_pending_i),
      .decision_i       (decision_i),
      .sync_i           (sync_i),
      .frame_lost_i     (frame_lost_i),
      .restart_i        (restart_i),
      .hold_req_i       (hold_req_i),
      .mark_valid_i     (mark_valid_i),
      .mark_index_i     (mark_index_i),
      .defect_mark_i    (defect_mark_i),
      .nco_ctrl_o       (nco_ctrl_o),
      .lock_state_o     (lock_state_o),
      .freq_o           (freq_o),
      .lock_acquired_o  (lock_acquired_o),
      .lock_lost_o      (lock_lost_o),
      .hold_expired_o   (hold_expired_o),
      .acq_restart_o    (acq_restart_o),
      .phase_err_o      (phase_err_o),
      .residual_o       (residual_o),
      .word_kind_valid_o(word_kind_valid_o),
      .word_kind_o      (word_kind_o)
  );

  assign input_unknown = mode_inputs_unknown || (^{decision_i, sync_i, frame_lost_i, restart_i, hold_req_i,
                                                            mark_valid_i, mark_index_i, defect_mark_i}) === 1'bx;

  // Control outputs: the valids of nco_ctrl_t, phase_err_t and timing_residual_t, the lock
  // state and the four lock events in every clock, and the lock state and loss flag carried in
  // a valid residual word, and the kind of a valid kind word. Frequency, kick, phase error and
  // the residual sums are data.
  logic freq_valid;
  logic kick_valid;
  logic phase_valid;
  logic residual_valid;
  logic [LOCK_STATE_W-1:0] residual_lock_state;
  logic residual_lost;
  logic residual_offset;
  assign freq_valid = nco_ctrl_o[NCO_CTRL_BITS-1];
  assign kick_valid = nco_ctrl_o[KICK_W];
  assign phase_valid = phase_err_o[PHASE_ERR_BITS-1];
  assign residual_valid = residual_o[TIMING_RESIDUAL_BITS-1];
  assign residual_lock_state = residual_o[TIMING_RESIDUAL_BITS-1-INDEX_W-1-:LOCK_STATE_W];
  assign residual_lost = residual_o[1];
  assign residual_offset = residual_o[0];

  assign control_unknown = (^{freq_valid, kick_valid, lock_state_o, lock_acquired_o, lock_lost_o, hold_expired_o, acq_restart_o, phase_valid, residual_valid, word_kind_valid_o}) === 1'bx
      || (residual_valid === 1'b1 && (^{residual_lock_state, residual_lost, residual_offset}) === 1'bx)
      || (word_kind_valid_o === 1'b1 && (^word_kind_o) === 1'bx);
  assign data_unknown = (^{nco_ctrl_o, freq_o, phase_err_o, residual_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "freq_valid %b kick_valid %b lock_state %b acquired %b lost %b hold_expired %b acq_restart %b phase_valid %b residual valid %b lock state %b lost %b offset %b word kind valid %b kind %b",
        freq_valid,
        kick_valid,
        lock_state_o,
        lock_acquired_o,
        lock_lost_o,
        hold_expired_o,
        acq_restart_o,
        phase_valid,
        residual_valid,
        residual_lock_state,
        residual_lost,
        residual_offset,
        word_kind_valid_o,
        word_kind_o
    );
  endfunction

  int valid_clocks = 0;
  int tracking_clocks = 0;

  function automatic void check_outputs();
    if ((freq_valid | kick_valid | phase_valid) === 1'b1) valid_clocks++;
    if (lock_state_o !== 3'b000) tracking_clocks++;
  endfunction

  // A sync event in one clock of 64
  function automatic logic [SYNC_EVENT_BITS-1:0] random_sync();
    logic [SYNC_EVENT_BITS-1:0] bits;
    bits = random_bits(SYNC_EVENT_BITS);
    bits[SYNC_EVENT_BITS-1] = ($urandom % 64) == 0;
    return bits;
  endfunction

  task automatic idle_inputs();
    idle_mode();
    decision_i <= '0;
    sync_i <= '0;
    frame_lost_i <= 1'b0;
    restart_i <= 1'b0;
    hold_req_i <= 1'b0;
    mark_valid_i <= 1'b0;
    mark_index_i <= '0;
    defect_mark_i <= 1'b0;
  endtask

  // Traffic: random decisions and syncs, rare losses, hold requests and working-copy loads
  task automatic traffic(int count);
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      decision_i <= random_tagged_word(DECISION_WORD_BITS);
      sync_i <= random_sync();
      frame_lost_i <= ($urandom % 512) == 0;
      restart_i <= ($urandom % 2048) == 0;
      hold_req_i <= ($urandom % 1024) < 40;
      mark_valid_i <= $urandom % 2;
      mark_index_i <= INDEX_W'($urandom);
      defect_mark_i <= ($urandom % 8) == 0;
      random_mode_ctrl();
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_timing_loop", $sformatf(
                 "%0d with a valid flag, %0d out of FREQ_ACQ", valid_clocks, tracking_clocks));
  end
endmodule
