// File-driven testbench of the timing loop

module tb_sw_timing_loop;
  import sw_pkg::*;

  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int CONFIG_FIELDS = 3;
  localparam int STIM_FIELDS = 25;
  localparam int EXPECT_FIELDS = 15;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic soft_rst;
  mode_ctrl_t mode_ctrl;
  mode_words_t active_words, pending_words;
  mode_cfg_t cfg_active, cfg_pending;
  decision_word_t decision;
  sync_event_t sync;
  logic frame_lost;
  logic restart;
  logic hold_req;
  logic mark_valid;
  bit_index_t mark_index;
  logic defect_mark;
  nco_ctrl_t nco_ctrl;
  lock_state_e lock_state;
  logic signed [FREQ_W-1:0] freq;
  logic lock_acquired, lock_lost, hold_expired, acq_restart;
  phase_err_t phase_err;
  timing_residual_t residual;
  logic word_kind_valid;
  lock_state_e word_kind;

  sw_timing_loop u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .soft_rst_i       (soft_rst),
      .mode_ctrl_i      (mode_ctrl),
      .cfg_active_i     (cfg_active),
      .cfg_pending_i    (cfg_pending),
      .decision_i       (decision),
      .sync_i           (sync),
      .frame_lost_i     (frame_lost),
      .restart_i        (restart),
      .hold_req_i       (hold_req),
      .mark_valid_i     (mark_valid),
      .mark_index_i     (mark_index),
      .defect_mark_i    (defect_mark),
      .nco_ctrl_o       (nco_ctrl),
      .lock_state_o     (lock_state),
      .freq_o           (freq),
      .lock_acquired_o  (lock_acquired),
      .lock_lost_o      (lock_lost),
      .hold_expired_o   (hold_expired),
      .acq_restart_o    (acq_restart),
      .phase_err_o      (phase_err),
      .residual_o       (residual),
      .word_kind_valid_o(word_kind_valid),
      .word_kind_o      (word_kind)
  );

  always #5 clk = ~clk;

  assign cfg_active  = mode_decode(active_words);
  assign cfg_pending = mode_decode(pending_words);

  `include "sw_unit_tb.svh"

  task automatic drive_idle();
    soft_rst = 1'b0;
    mode_ctrl = '0;
    decision = '0;
    sync = '0;
    frame_lost = 1'b0;
    restart = 1'b0;
    hold_req = 1'b0;
    mark_valid = 1'b0;
    mark_index = '0;
    defect_mark = 1'b0;
  endtask

  string kind;

  function automatic bit read_kind();
    return $fscanf(stim_fd, " %s", kind) == 1;
  endfunction

  initial begin
    open_vectors("timing_loop", WATCHDOG_CLOCKS, STIM_FIELDS, EXPECT_FIELDS);

    active_words  = '0;
    pending_words = '0;
    drive_idle();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Configuration lines C (entry, word, value) and clock lines K
    while (read_kind()) begin
      if (kind == "C") begin
        if (!read_stim(CONFIG_FIELDS)) stop("unparsed configuration line");
        if (stim[0] == 0) active_words[stim[1]] = stim[2][31:0];
        else pending_words[stim[1]] = stim[2][31:0];
        continue;
      end
      if (kind != "K") stop({"unknown line kind ", kind});
      if (!read_stim(STIM_FIELDS)) stop("unparsed stimulus line");
      if (!read_expected(EXPECT_FIELDS)) break;

      soft_rst = stim[0][0];
      mode_ctrl = '0;
      mode_ctrl.load_active = stim[1][0];
      mode_ctrl.switch_now = stim[2][0];
      hold_req = stim[3][0];
      sync = '0;
      sync.valid = stim[4][0];
      sync.first = stim[5][0];
      sync.distance = stim[6][15:0];
      frame_lost = stim[7][0];
      restart = stim[20][0];
      decision = '0;
      decision.valid = stim[8][0];
      decision.index = stim[21][INDEX_W-1:0];
      mark_valid = stim[22][0];
      mark_index = stim[23][INDEX_W-1:0];
      defect_mark = stim[24][0];
      decision.tag.active = stim[9][0];
      decision.raw = stim[10][3:0];
      decision.bits = stim[11][3:0];
      for (int lane = 0; lane < LANES; lane++) begin
        decision.sample[lane]   = stim[12+lane][SAMPLE_W-1:0];
        decision.crossing[lane] = stim[16+lane][SAMPLE_W-1:0];
      end

      // Outputs are registered, so they are checked in the middle of the clock
      @(negedge clk);
      check("nco_ctrl.freq_valid", 32'(nco_ctrl.freq_valid), 32'(expected[0][0]));
      check("nco_ctrl.freq", 32'(nco_ctrl.freq[FREQ_W-1:0]), 32'(expected[1][FREQ_W-1:0]));
      check("nco_ctrl.kick_valid", 32'(nco_ctrl.kick_valid), 32'(expected[2][0]));
      check("nco_ctrl.kick", 32'(nco_ctrl.kick[KICK_W-1:0]), 32'(expected[3][KICK_W-1:0]));
      check("lock_state", 32'(lock_state), 32'(expected[4][2:0]));
      check("lock_acquired", 32'(lock_acquired), 32'(expected[5][0]));
      check("lock_lost", 32'(lock_lost), 32'(expected[6][0]));
      check("hold_expired", 32'(hold_expired), 32'(expected[7][0]));
      check("freq", 32'(freq), 32'(nco_ctrl.freq));
      check("acq_restart", 32'(acq_restart), 32'(expected[10][0]));
      check("residual.lost", 32'(residual.valid && residual.lost), 32'(expected[11][0]));
      check("residual.offset", 32'(residual.valid && residual.offset), 32'(expected[12][0]));

      // Kind of the word at the framer input, its value only while valid
      check("word_kind_valid", 32'(word_kind_valid), 32'(expected[13][0]));
      if (expected[13][0]) check("word_kind", 32'(word_kind), 32'(expected[14][2:0]));

      // Phase error, its value only while valid
      check("phase_err.valid", 32'(phase_err.valid), 32'(expected[8][0]));
      if (expected[8][0]) begin
        check("phase_err.error", 32'(phase_err.error[PHASE_ERR_W-1:0]),
              32'(expected[9][PHASE_ERR_W-1:0]));
      end
      line++;

      @(posedge clk);
      #1;
    end

    report($sformatf(" (%0d clocks checked)", line));
  end

endmodule
