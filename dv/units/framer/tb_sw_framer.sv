// File-driven unit testbench of sw_framer

`timescale 1ns / 1ps

module tb_sw_framer;

  import sw_pkg::*;

  localparam int MaxCycles = 400000;
  localparam int MaxReports = 20;
  localparam int PendingMode = 1;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic soft_rst_i = 1'b0;
  mode_ctrl_t mode_ctrl_i = '0;
  mode_cfg_t cfg_active_i = '0;
  mode_cfg_t cfg_pending_i = '0;
  detect_word_t detect_i = '0;
  logic word_kind_valid_i = 1'b0;
  lock_state_e word_kind_i = LOCK_FREQ_ACQ;
  quality_verdict_t verdict_i = '0;
  bit_index_t nco_index_i = '0;
  logic switch_ack_i;
  switch_req_t switch_req_o;
  logic out_valid_o;
  out_word_t out_word_o;
  sync_event_t sync_o;
  logic frame_locked_o;
  logic frame_confirmed_o;
  logic sync_found_o;
  logic sync_inserted_o;
  logic frame_lost_o;
  logic slip_o;
  logic switch_done_o;

  always #5 clk_i = ~clk_i;

  // The interpolator takes a request at once
  assign switch_ack_i = switch_req_o.valid;

  sw_framer dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_rst_i       (soft_rst_i),
      .mode_ctrl_i      (mode_ctrl_i),
      .cfg_active_i     (cfg_active_i),
      .cfg_pending_i    (cfg_pending_i),
      .detect_i         (detect_i),
      .word_kind_valid_i(word_kind_valid_i),
      .word_kind_i      (word_kind_i),
      .verdict_i        (verdict_i),
      .nco_index_i      (nco_index_i),
      .switch_req_o     (switch_req_o),
      .switch_ack_i     (switch_ack_i),
      .out_valid_o      (out_valid_o),
      .out_word_o       (out_word_o),
      .sync_o           (sync_o),
      .frame_locked_o   (frame_locked_o),
      .frame_confirmed_o(frame_confirmed_o),
      .sync_found_o     (sync_found_o),
      .sync_inserted_o  (sync_inserted_o),
      .frame_lost_o     (frame_lost_o),
      .slip_o           (slip_o),
      .switch_done_o    (switch_done_o)
  );

  string name;
  string dir;
  int stim_fd;
  int out_fd;
  int evt_fd;
  int errors = 0;
  bit trace;
  int cycles = 0;
  int words_checked = 0;
  int events_checked = 0;
  int requests = 0;
  int done_pulses = 0;
  logic expect_request;
  logic [15:0] expect_boundary;
  logic [15:0] later_boundaries[$];
  int expect_requests;
  int expect_done;
  logic armed_q = 1'b0;
  logic arm_last = 1'b0;
  logic done_last = 1'b0;
  logic confirmed_last = 1'b0;

  task automatic report(string text);
    errors++;
    if (errors <= MaxReports) $display("cycle %0d: %s", cycles, text);
  endtask

  task automatic finish_run();
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s %0d errors", name, errors);
    $finish;
  endtask

  task automatic fail_now(string reason);
    $display("%s", reason);
    errors++;
    finish_run();
  endtask

  // Framer fields: pattern mask sync_len tolerance window miss_limit frame_len acq_run_a
  // acq_run_b acq_run_tol acq_run_offset
  task automatic read_cfg(int fd, output framer_cfg_t cfg);
    logic [31:0] field[11];
    for (int i = 0; i < 11; i++) begin
      if ($fscanf(fd, "%h", field[i]) != 1) fail_now("bad cfg line");
    end
    cfg.pattern = field[0];
    cfg.mask = field[1];
    cfg.sync_len = field[2][5:0];
    cfg.tolerance = field[3][3:0];
    cfg.window = field[4][7:0];
    cfg.miss_limit = field[5][3:0];
    cfg.frame_len = field[6][15:0];
    cfg.acq_run_a = field[7][4:0];
    cfg.acq_run_b = field[8][4:0];
    cfg.acq_run_tol = field[9][1:0];
    cfg.acq_run_offset = field[10][5:0];
  endtask

  // Output word against the next expected line
  task automatic check_word();
    logic [31:0] field[9];
    for (int i = 0; i < 9; i++) begin
      if ($fscanf(out_fd, "%h", field[i]) != 1) begin
        report("output word beyond the expected stream");
        return;
      end
    end
    words_checked++;
    if (trace) $display("word %0d at clock %0d", words_checked, cycles - 1);
    if (out_word_o.last !== field[0][0] || out_word_o.user.count !== field[1][COUNT_W-1:0]
        || out_word_o.user.discontinuity !== field[2][0] || out_word_o.user.slip !== field[3][0]
        || out_word_o.user.frame_error !== field[4][0]
        || out_word_o.user.sync_found !== field[5][0] || out_word_o.user.frame_start !== field[6][0]
        || out_word_o.user.erase !== field[7] || out_word_o.data !== field[8]) begin
      report($sformatf(
             "word %0d: got last %0d count %0d disc %0d slip %0d error %0d found %0d start %0d erase %08x data %08x, expected %0h %0h %0h %0h %0h %0h %0h %08x %08x",
             words_checked,
             out_word_o.last,
             out_word_o.user.count,
             out_word_o.user.discontinuity,
             out_word_o.user.slip,
             out_word_o.user.frame_error,
             out_word_o.user.sync_found,
             out_word_o.user.frame_start,
             out_word_o.user.erase,
             out_word_o.data,
             field[0],
             field[1],
             field[2],
             field[3],
             field[4],
             field[5],
             field[6],
             field[7],
             field[8]
             ));
    end
  endtask

  // Event against the next expected line: kind index distance first
  task automatic check_event(string kind, logic [15:0] index, logic [15:0] distance, logic first);
    string expect_kind;
    logic [31:0] field[3];
    if ($fscanf(evt_fd, "%s %h %h %h", expect_kind, field[0], field[1], field[2]) != 4) begin
      report($sformatf("event %s beyond the expected stream", kind));
      return;
    end
    events_checked++;
    if (trace) $display("event %s at clock %0d", kind, cycles - 1);
    if (expect_kind != kind) begin
      report($sformatf("event %0d: got %s, expected %s", events_checked, kind, expect_kind));
    end else if (kind == "S" && (index !== field[0][15:0] || distance !== field[1][15:0]
                                 || first !== field[2][0])) begin
      report($sformatf(
             "event %0d: sync %04x %04x %0d, expected %04x %04x %0d",
             events_checked,
             index,
             distance,
             first,
             field[0][15:0],
             field[1][15:0],
             field[2][0]
             ));
    end
  endtask

  // Outputs seen in the middle of each clock
  task automatic monitor();
    if (out_valid_o) check_word();
    if (sync_o.valid) check_event("S", sync_o.index, sync_o.distance, sync_o.first);
    if (sync_found_o) check_event("F", '0, '0, 1'b0);
    if (slip_o) check_event("P", '0, '0, 1'b0);
    if (sync_inserted_o) check_event("I", '0, '0, 1'b0);
    if (frame_lost_o) check_event("L", '0, '0, 1'b0);
    if (frame_confirmed_o && !confirmed_last) check_event("C", '0, '0, 1'b0);
    confirmed_last = frame_confirmed_o;
    done_last = switch_done_o;
    if (switch_done_o) begin
      done_pulses++;
      if (trace) $display("switch_done at clock %0d", cycles - 1);
    end
    if (switch_req_o.valid && switch_ack_i) begin
      requests++;
      if (!expect_request) report("unexpected switch request");
      else if (switch_req_o.index !== expect_boundary || switch_req_o.mode !== mode_t'(PendingMode))
        report($sformatf(
               "switch request at %04x, expected %04x", switch_req_o.index, expect_boundary));
      if (later_boundaries.size() != 0) expect_boundary = later_boundaries.pop_front();
    end
  endtask

  // Clock line: rst_n soft switch_now load_active arm valid index bits erase tag_active
  // tag_lane kind nco verdict_valid verdict_last verdict_erase kind_valid
  task automatic drive_clock(output logic done);
    logic [31:0] field[17];
    done = 1'b0;
    if ($fscanf(stim_fd, "%h", field[0]) != 1) begin
      done = 1'b1;
      return;
    end
    for (int i = 1; i < 17; i++) begin
      if ($fscanf(stim_fd, "%h", field[i]) != 1) fail_now("bad clock line");
    end
    rst_ni = field[0][0];
    soft_rst_i = field[1][0];
    mode_ctrl_i.dp_reset = field[1][0];
    mode_ctrl_i.switch_now = field[2][0];
    mode_ctrl_i.load_active = field[3][0];
    mode_ctrl_i.frame_switch_armed = armed_q;
    mode_ctrl_i.pending_mode = mode_t'(PendingMode);
    detect_i.valid = field[5][0];
    detect_i.index = field[6][15:0];
    detect_i.bits = field[7][LANES-1:0];
    detect_i.erase = field[8][LANES-1:0];
    detect_i.tag.active = field[9][0];
    detect_i.tag.lane = field[10][LANE_W-1:0];
    detect_i.tag.mode = mode_t'(PendingMode);
    word_kind_valid_i = field[16][0];
    word_kind_i = lock_state_e'(field[11][2:0]);
    nco_index_i = field[12][15:0];
    verdict_i.valid = field[13][0];
    verdict_i.last = field[14][15:0];
    verdict_i.erase = field[15][0];
    arm_last = field[4][0];
  endtask

  initial begin
    framer_cfg_t active;
    framer_cfg_t pending;
    logic [31:0] field[3];
    int cfg_fd;
    logic done;
    string leftover;

    if (!$value$plusargs("name=%s", name)) name = "framer";
    if (!$value$plusargs("dir=%s", dir)) fail_now("no +dir");
    trace   = $test$plusargs("trace");
    cfg_fd  = $fopen({dir, "/", name, ".cfg"}, "r");
    stim_fd = $fopen({dir, "/", name, ".stim"}, "r");
    out_fd  = $fopen({dir, "/", name, ".out"}, "r");
    evt_fd  = $fopen({dir, "/", name, ".evt"}, "r");
    if (cfg_fd == 0 || stim_fd == 0 || out_fd == 0 || evt_fd == 0) fail_now("missing input file");

    read_cfg(cfg_fd, active);
    read_cfg(cfg_fd, pending);
    for (int i = 0; i < 3; i++) begin
      if ($fscanf(cfg_fd, "%h", field[i]) != 1) fail_now("bad cfg line");
    end
    expect_request = field[0][0];
    expect_boundary = field[1][15:0];
    expect_done = field[2];

    // Boundaries of later requests, one a line
    while ($fscanf(cfg_fd, "%h", field[0]) == 1) later_boundaries.push_back(field[0][15:0]);
    expect_requests = 1 + later_boundaries.size();
    cfg_active_i.framer = active;
    cfg_pending_i.framer = pending;

    forever begin
      @(posedge clk_i);
      cycles++;
      if (cycles > MaxCycles) fail_now("watchdog expired");

      // Registers raise armed after the arm and drop it after switch_done
      #1;
      if (done_last) armed_q = 1'b0;
      else if (arm_last) armed_q = 1'b1;

      drive_clock(done);
      if (done) break;
      @(negedge clk_i);
      monitor();
    end

    if ($fscanf(out_fd, "%h", field[0]) == 1) report("expected output words never came");
    if ($fscanf(evt_fd, "%s", leftover) == 1) report("expected events never came");
    if (expect_request && requests != expect_requests)
      report($sformatf("%0d switch requests", requests));
    if (done_pulses != expect_done) report($sformatf("%0d switch_done pulses", done_pulses));
    $display("%s: %0d words, %0d events checked", name, words_checked, events_checked);
    finish_run();
  end

endmodule
