// File-driven testbench of the timing loop

module tb_sw_timing_loop;
  import sw_pkg::*;

  localparam int WATCHDOG_CLOCKS = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic soft_rst;
  mode_ctrl_t mode_ctrl;
  mode_words_t active_words, pending_words;
  mode_cfg_t cfg_active, cfg_pending;
  decision_word_t decision;
  sync_event_t sync;
  logic frame_lost;
  logic hold_req;
  nco_ctrl_t nco_ctrl;
  lock_state_e lock_state;
  logic signed [FREQ_W-1:0] freq;
  logic lock_acquired, lock_lost, hold_expired;
  phase_err_t phase_err;

  sw_timing_loop u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .soft_rst_i     (soft_rst),
      .mode_ctrl_i    (mode_ctrl),
      .cfg_active_i   (cfg_active),
      .cfg_pending_i  (cfg_pending),
      .decision_i     (decision),
      .sync_i         (sync),
      .frame_lost_i   (frame_lost),
      .hold_req_i     (hold_req),
      .nco_ctrl_o     (nco_ctrl),
      .lock_state_o   (lock_state),
      .freq_o         (freq),
      .lock_acquired_o(lock_acquired),
      .lock_lost_o    (lock_lost),
      .hold_expired_o (hold_expired),
      .phase_err_o    (phase_err)
  );

  always #5 clk = ~clk;

  assign cfg_active  = mode_decode(active_words);
  assign cfg_pending = mode_decode(pending_words);

  string name;
  string stim_path, expect_path;
  int stim_fd, expect_fd;
  int errors = 0;
  int clocks = 0;

  // Watchdog
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("FAIL %s watchdog", name);
    $finish;
  end

  task automatic drive_idle();
    soft_rst = 1'b0;
    mode_ctrl = '0;
    decision = '0;
    sync = '0;
    frame_lost = 1'b0;
    hold_req = 1'b0;
  endtask

  initial begin
    string kind;
    int entry, word, count;
    logic [31:0] value;
    logic [3:0] f_soft, f_load, f_switch, f_hold, f_sync, f_first, f_lost, f_valid, f_tag;
    logic [3:0] f_raw, f_bits;
    logic [15:0] f_distance;
    logic [9:0] f_sample[4], f_mid[4];
    logic [3:0] e_fvalid, e_kvalid, e_state, e_acq, e_lost, e_exp, e_pvalid;
    logic [23:0] e_freq, e_kick;
    logic [15:0] e_phase;

    if (!$value$plusargs("name=%s", name)) name = "timing_loop";
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $display("FAIL %s missing +stim or +expect", name);
      $finish;
    end
    stim_fd   = $fopen(stim_path, "r");
    expect_fd = $fopen(expect_path, "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $display("FAIL %s cannot open input files", name);
      $finish;
    end

    active_words  = '0;
    pending_words = '0;
    drive_idle();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (!$feof(
        stim_fd
    )) begin
      count = $fscanf(stim_fd, " %s", kind);
      if (count != 1) break;

      if (kind == "C") begin
        count = $fscanf(stim_fd, " %h %h %h", entry, word, value);
        if (count != 3) begin
          $display("ERROR unparsed config line");
          errors++;
          break;
        end
        if (entry == 0) active_words[word] = value;
        else pending_words[word] = value;
        continue;
      end

      if (kind != "K") begin
        $display("ERROR unknown line kind %s", kind);
        errors++;
        break;
      end

      count = $fscanf(
          stim_fd,
          " %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          f_soft,
          f_load,
          f_switch,
          f_hold,
          f_sync,
          f_first,
          f_distance,
          f_lost,
          f_valid,
          f_tag,
          f_raw,
          f_bits,
          f_sample[0],
          f_sample[1],
          f_sample[2],
          f_sample[3],
          f_mid[0],
          f_mid[1],
          f_mid[2],
          f_mid[3]
      );
      if (count != 20) begin
        $display("ERROR unparsed stimulus line at clock %0d", clocks);
        errors++;
        break;
      end

      soft_rst = f_soft[0];
      mode_ctrl = '0;
      mode_ctrl.load_active = f_load[0];
      mode_ctrl.switch_now = f_switch[0];
      hold_req = f_hold[0];
      sync = '0;
      sync.valid = f_sync[0];
      sync.first = f_first[0];
      sync.distance = f_distance;
      frame_lost = f_lost[0];
      decision = '0;
      decision.valid = f_valid[0];
      decision.tag.active = f_tag[0];
      decision.raw = f_raw;
      decision.bits = f_bits;
      for (int lane = 0; lane < LANES; lane++) begin
        decision.sample[lane]   = f_sample[lane];
        decision.midpoint[lane] = f_mid[lane];
      end

      // Outputs are registered, so they are checked in the middle of the clock
      @(negedge clk);
      count = $fscanf(
          expect_fd,
          " %h %h %h %h %h %h %h %h %h %h",
          e_fvalid,
          e_freq,
          e_kvalid,
          e_kick,
          e_state,
          e_acq,
          e_lost,
          e_exp,
          e_pvalid,
          e_phase
      );
      if (count != 10) begin
        $display("ERROR expected file ends at clock %0d", clocks);
        errors++;
        break;
      end
      if (nco_ctrl.freq_valid !== e_fvalid[0] || nco_ctrl.freq !== e_freq[FREQ_W-1:0] ||
          nco_ctrl.kick_valid !== e_kvalid[0] || nco_ctrl.kick !== e_kick[KICK_W-1:0] ||
          lock_state !== lock_state_e'(e_state[2:0]) || lock_acquired !== e_acq[0] ||
          lock_lost !== e_lost[0] || hold_expired !== e_exp[0] || freq !== nco_ctrl.freq) begin
        if (errors < 20) begin
          $display("ERROR clock %0d: got %b %h %b %h %0d %b%b%b, expected %h %h %h %h %0d %h%h%h",
                   clocks, nco_ctrl.freq_valid, nco_ctrl.freq, nco_ctrl.kick_valid, nco_ctrl.kick,
                   lock_state, lock_acquired, lock_lost, hold_expired, e_fvalid, e_freq, e_kvalid,
                   e_kick, e_state, e_acq, e_lost, e_exp);
        end
        errors++;
      end

      // Phase error, its value only while valid
      if (phase_err.valid !== e_pvalid[0] ||
          (e_pvalid[0] && phase_err.error !== e_phase[PHASE_ERR_W-1:0])) begin
        if (errors < 20) begin
          $display("ERROR clock %0d: phase error got %b %h, expected %h %h", clocks,
                   phase_err.valid, phase_err.error, e_pvalid, e_phase);
        end
        errors++;
      end
      clocks++;
      @(posedge clk);
      #1;
    end

    if (clocks == 0) begin
      $display("ERROR no stimulus was read");
      errors++;
    end
    $display("%0d clocks checked", clocks);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  end

endmodule
