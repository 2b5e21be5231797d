// Register block testbench: APB transfers and hardware stimulus from a case file

module tb_sw_regs;
  import sw_pkg::*;

  localparam int WATCHDOG_CLOCKS = 200_000;

  import "DPI-C" function int sw_reg_address(input string name);

  logic clk = 1'b0;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  hw_events_t events;
  hw_events_t access_events;
  hw_status_t status;
  mode_ctrl_t mode_ctrl;
  mode_cfg_t cfg_active;
  mode_cfg_t cfg_pending;
  logic irq;
  reg_req_t qmon_req;
  reg_rsp_t qmon_rsp;
  adapt_ctrl_t adapt_ctrl;

  always #5 clk = ~clk;

  sw_regs u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .events_i     (events),
      .status_i     (status),
      .mode_ctrl_o  (mode_ctrl),
      .cfg_active_o (cfg_active),
      .cfg_pending_o(cfg_pending),
      .qmon_req_o   (qmon_req),
      .qmon_rsp_i   (qmon_rsp),
      .adapt_ctrl_o (adapt_ctrl),
      .irq_o        (irq)
  );

  // Quality-monitor stand-in: words at an address with bit 2 set answer an error, the others
  // return a tag built from the address. A forwarded write is recorded for the case file.
  logic [APB_DATA_W-1:0] qmon_last_write;

  always_comb begin
    qmon_rsp.error = qmon_req.addr[2];
    qmon_rsp.rdata = qmon_req.access && !qmon_req.write ? {16'hC0DE, qmon_req.addr} : '0;
  end

  always_ff @(posedge clk) begin
    if (qmon_req.access && qmon_req.write && !qmon_rsp.error) begin
      qmon_last_write <= qmon_req.wdata;
    end
  end

  `include "sw_unit_tb.svh"

  int   checks = 0;
  int   wait_states = 0;
  logic release_on_access = 1'b0;

  function automatic void expect_value(string what, logic [63:0] seen, logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      $display("ERROR line %0d: %s is %h, expected %h", line, what, seen, expected);
      errors++;
    end
  endfunction

  function automatic void set_event(ref hw_events_t target, input string name,
                                    input logic [31:0] value);
    case (name)
      "adc_clip": target.adc_clip = value[LANE_W:0];
      "fifo_overflow": target.fifo_overflow = value[0];
      "switch_done": target.switch_done = value[0];
      "fe_switch": target.fe_switch = value[0];
      "nco_clamp": target.nco_clamp = value[0];
      "lock_acquired": target.lock_acquired = value[0];
      "lock_lost": target.lock_lost = value[0];
      "hold_expired": target.hold_expired = value[0];
      "acq_restart": target.acq_restart = value[0];
      "sync_found": target.sync_found = value[0];
      "sync_inserted": target.sync_inserted = value[0];
      "frame_lost": target.frame_lost = value[0];
      "slip": target.slip = value[0];
      "rll_corrections": target.rll_corrections = value[LANE_W:0];
      "defect_start": target.defect_start = value[0];
      "defect_end": target.defect_end = value[0];
      "capture_done": target.capture_done = value[0];
      "vit_disagree": target.vit_disagree = value[LANE_W:0];
      "quality_fail": target.quality_fail = value[0];
      "quality_reinit": target.quality_reinit = value[0];
      "quality_restart": target.quality_restart = value[0];
      "cfg_refused": target.cfg_refused = value[0];
      default: begin
        $display("ERROR line %0d: unknown event %s", line, name);
        errors++;
      end
    endcase
  endfunction

  function automatic void set_status(string name, logic [31:0] value);
    case (name)
      "lock_state": status.lock_state = lock_state_e'(value[2:0]);
      "frame_locked": status.frame_locked = value[0];
      "nco_clamped": status.nco_clamped = value[0];
      "switch_in_flight": status.switch_in_flight = value[0];
      "defect_active": status.defect_active = value[0];
      "quality_ok": status.quality_ok = value[0];
      "frame_confirmed": status.frame_confirmed = value[0];
      "nco_period": status.nco_period = value[NCO_W-1:0];
      "freq": status.freq = value[FREQ_W-1:0];
      "defect_first": status.defect_first = value[INDEX_W-1:0];
      "defect_last": status.defect_last = value[INDEX_W-1:0];
      "baseline": status.baseline = value[SAMPLE_W-1:0];
      "eq_tap0": status.eq_tap[0] = value[EQ_TAP_W-1:0];
      "eq_tap10": status.eq_tap[10] = value[EQ_TAP_W-1:0];
      "vit_level0": status.vit_level[0] = value[VIT_LEVEL_W-1:0];
      "vit_level9": status.vit_level[9] = value[VIT_LEVEL_W-1:0];
      default: begin
        $display("ERROR line %0d: unknown status %s", line, name);
        errors++;
      end
    endcase
  endfunction

  function automatic void check_signal(string name, logic [31:0] value);
    case (name)
      "load_active": expect_value(name, 64'(mode_ctrl.load_active), 64'(value));
      "switch_now": expect_value(name, 64'(mode_ctrl.switch_now), 64'(value));
      "armed": expect_value(name, 64'(mode_ctrl.frame_switch_armed), 64'(value));
      "pending_mode": expect_value(name, 64'(mode_ctrl.pending_mode), 64'(value));
      "dp_reset": expect_value(name, 64'(mode_ctrl.dp_reset), 64'(value));
      "irq": expect_value(name, 64'(irq), 64'(value));
      "adapt": expect_value(name, 64'(adapt_ctrl), 64'(value));
      "qmon_write": expect_value(name, 64'(qmon_last_write), 64'(value));
      "pready": expect_value(name, 64'(pready), 64'(value));
      "waits": expect_value(name, 64'(wait_states), 64'(value));
      "act_period": expect_value(name, 64'(cfg_active.nco.period), 64'(value));
      "pend_period": expect_value(name, 64'(cfg_pending.nco.period), 64'(value));
      "act_decim": expect_value(name, 64'(cfg_active.fe.decim), 64'(value));
      "pend_decim": expect_value(name, 64'(cfg_pending.fe.decim), 64'(value));
      "act_gain": expect_value(name, 64'(cfg_active.fe.gain), 64'(value));
      "act_frame_len": expect_value(name, 64'(cfg_active.framer.frame_len), 64'(value));
      "pend_frame_len": expect_value(name, 64'(cfg_pending.framer.frame_len), 64'(value));
      "act_coef14": expect_value(name, 64'(cfg_active.fe.coef[14]), 64'(value));
      "act_eq_tap10": expect_value(name, 64'(cfg_active.eq.tap_init[10]), 64'(value));
      "act_post_guard": expect_value(name, 64'(cfg_active.defect.post_guard), 64'(value));
      "act_mu_shift": expect_value(name, 64'(cfg_active.eq.mu_shift), 64'(value));
      "act_bright": expect_value(name, 64'(cfg_active.defect.bright_level), 64'(value));
      "act_dropout": expect_value(name, 64'(cfg_active.defect.dropout_level), 64'(value));
      "act_window_shift": expect_value(name, 64'(cfg_active.lqc.window_shift), 64'(value));
      "act_settle": expect_value(name, 64'(cfg_active.lqc.settle_windows), 64'(value));
      "act_viol_limit": expect_value(name, 64'(cfg_active.lqc.viol_limit), 64'(value));
      "act_mean_limit": expect_value(name, 64'(cfg_active.lqc.mean_limit), 64'(value));
      "act_msq_limit": expect_value(name, 64'(cfg_active.lqc.msq_limit), 64'(value));
      "act_phase_limit": expect_value(name, 64'(cfg_active.lqc.phase_limit), 64'(value));
      "act_acq_shift": expect_value(name, 64'(cfg_active.asym.acq_shift), 64'(value));
      "act_baseline_shift": expect_value(name, 64'(cfg_active.asym.baseline_shift), 64'(value));
      "act_cross_shift": expect_value(name, 64'(cfg_active.asym.cross_shift), 64'(value));
      "act_acq_words": expect_value(name, 64'(cfg_active.asym.acq_words), 64'(value));
      "act_sync_len": expect_value(name, 64'(cfg_active.framer.sync_len), 64'(value));
      "pend_tolerance": expect_value(name, 64'(cfg_pending.framer.tolerance), 64'(value));
      default: begin
        $display("ERROR line %0d: unknown signal %s", line, name);
        errors++;
      end
    endcase
  endfunction

  // Counter preset for the saturation cases. The forced value stays in the flop after the
  // release until the next clock edge updates it.
  task automatic preset_counter(string name, logic [63:0] value);
    case (name)
      "clip": begin
        force u_dut.u_clip_counter.count_q = value[47:0];
        #1 release u_dut.u_clip_counter.count_q;
      end
      "rll": begin
        force u_dut.u_rll_counter.count_q = value[47:0];
        #1 release u_dut.u_rll_counter.count_q;
      end
      "overflow": begin
        force u_dut.u_overflow_counter.count_q = value[31:0];
        #1 release u_dut.u_overflow_counter.count_q;
      end
      "slip": begin
        force u_dut.u_slip_counter.count_q = value[31:0];
        #1 release u_dut.u_slip_counter.count_q;
      end
      "quality_fail": begin
        force u_dut.u_quality_fail_counter.count_q = value[31:0];
        #1 release u_dut.u_quality_fail_counter.count_q;
      end
      default: begin
        $display("ERROR line %0d: unknown counter %s", line, name);
        errors++;
      end
    endcase
  endtask

  // One APB transfer, with its wait states counted. The task returns at the falling edge
  // after the edge that ends the access.
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] data,
                              input logic [APB_DATA_W/8-1:0] strobe,
                              output logic [APB_DATA_W-1:0] read_data, output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : '0;
    pprot = 3'($urandom);
    @(negedge clk);
    if (release_on_access) begin
      rst_n = 1'b1;
      release_on_access = 1'b0;
    end
    penable = 1'b1;
    events = access_events;
    access_events = '0;
    #1;
    wait_states = 0;
    while (!pready) begin
      wait_states++;
      @(negedge clk);
      #1;
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    events = '0;
  endtask

  initial begin
    string command;
    string item;
    int fields;
    int address;
    logic [31:0] first_value;
    logic [31:0] second_value;
    logic [31:0] third_value;
    logic [APB_DATA_W-1:0] read_data;
    logic error;

    open_cases("tb_sw_regs", WATCHDOG_CLOCKS);

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    events = '0;
    access_events = '0;
    status = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (read_case()) begin
      first_value  = '0;
      second_value = '0;
      third_value  = '0;
      if ($sscanf(case_line, "%s", command) != 1) continue;
      if (command == "W" || command == "R") begin
        fields = $sscanf(case_line, "%s %s %h %h %h", command, item, first_value, second_value,
                         third_value);
      end else begin
        fields = $sscanf(case_line, "%s %s %h", command, item, first_value);
      end

      case (command)
        "W", "R": begin
          if (fields != 5) begin
            $display("ERROR line %0d: unparsed: %s", line, case_line);
            errors++;
            continue;
          end
          address = sw_reg_address(item);
          if (address < 0) begin
            $display("ERROR line %0d: unknown register %s", line, item);
            errors++;
            continue;
          end
          if (command == "W") begin
            apb_transfer(1'b1, address[APB_ADDR_W-1:0], first_value, second_value[3:0], read_data,
                         error);
          end else begin
            apb_transfer(1'b0, address[APB_ADDR_W-1:0], '0, '0, read_data, error);
            if (third_value[0]) begin
              expect_value({item, " read data on error"}, 64'(read_data), 64'd0);
            end else begin
              expect_value(item, 64'(read_data & second_value), 64'(first_value));
            end
          end
          expect_value({item, " pslverr"}, 64'(error), 64'(third_value[0]));
        end
        "E": begin
          if (fields < 3) begin
            $display("ERROR line %0d: unparsed: %s", line, case_line);
            errors++;
            continue;
          end
          set_event(events, item, first_value);
          @(negedge clk);
          events = '0;
        end
        "A": begin
          if (fields < 3) begin
            $display("ERROR line %0d: unparsed: %s", line, case_line);
            errors++;
            continue;
          end
          set_event(access_events, item, first_value);
        end
        "S": begin
          if (fields < 3) begin
            $display("ERROR line %0d: unparsed: %s", line, case_line);
            errors++;
            continue;
          end
          set_status(item, first_value);
        end
        "K": begin
          if (fields < 3) begin
            $display("ERROR line %0d: unparsed: %s", line, case_line);
            errors++;
            continue;
          end
          // PREADY follows PENABLE combinationally, so let the outputs settle first
          #1;
          check_signal(item, first_value);
        end
        "C": begin
          int count;
          if ($sscanf(case_line, "%s %d", command, count) != 2) begin
            $display("ERROR line %0d: unparsed: %s", line, case_line);
            errors++;
            continue;
          end
          repeat (count) @(negedge clk);
        end
        "F": begin
          logic [63:0] preset;
          if ($sscanf(case_line, "%s %s %h", command, item, preset) != 3) begin
            $display("ERROR line %0d: unparsed: %s", line, case_line);
            errors++;
            continue;
          end
          preset_counter(item, preset);
        end
        "X": begin
          int count;
          int access_follows;
          if ($sscanf(case_line, "%s %d %d", command, count, access_follows) != 3) begin
            $display("ERROR line %0d: unparsed: %s", line, case_line);
            errors++;
            continue;
          end
          rst_n = 1'b0;
          #1;
          expect_value("pready in reset", 64'(pready), 64'd0);
          expect_value("irq in reset", 64'(irq), 64'd0);

          // A transfer held in reset sees no data and no error
          psel = 1'b1;
          penable = 1'b1;
          pwrite = 1'b0;
          paddr = 16'h0002;
          #1;
          expect_value("pslverr in reset", 64'(pslverr), 64'd0);
          paddr = 16'h0000;
          #1;
          expect_value("prdata in reset", 64'(prdata), 64'd0);
          psel = 1'b0;
          penable = 1'b0;
          repeat (count) @(negedge clk);
          if (access_follows != 0) begin
            release_on_access = 1'b1;
          end else begin
            rst_n = 1'b1;
          end
        end
        default: begin
          $display("ERROR line %0d: unknown command %s", line, command);
          errors++;
        end
      endcase
    end

    if (checks == 0) begin
      $display("ERROR no check was made");
      errors++;
    end
    $display("lines %0d checks %0d", line, checks);
    report();
  end

endmodule
