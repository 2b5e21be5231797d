// Top-level testbench of sw_prml_top

module tb_sw_prml_top;
  import sw_pkg::*;
  import sw_tb_pkg::*;

  localparam realtime ClockPeriod = 12.5ns;

  logic clk_i = 1'b0;
  always #(ClockPeriod / 2) clk_i = ~clk_i;

  sw_tb_if bus (.clk_i(clk_i));

  sw_prml_top dut (
      .clk_i          (clk_i),
      .rst_ni         (bus.rst_ni),
      .adc_valid_i    (bus.adc_valid_i),
      .adc_data_i     (bus.adc_data_i),
      .m_axis_tvalid_o(bus.m_axis_tvalid_o),
      .m_axis_tready_i(bus.m_axis_tready_i),
      .m_axis_tdata_o (bus.m_axis_tdata_o),
      .m_axis_tuser_o (bus.m_axis_tuser_o),
      .m_axis_tlast_o (bus.m_axis_tlast_o),
      .psel_i         (bus.psel_i),
      .penable_i      (bus.penable_i),
      .pwrite_i       (bus.pwrite_i),
      .paddr_i        (bus.paddr_i),
      .pwdata_i       (bus.pwdata_i),
      .pstrb_i        (bus.pstrb_i),
      .pprot_i        (bus.pprot_i),
      .prdata_o       (bus.prdata_o),
      .pready_o       (bus.pready_o),
      .pslverr_o      (bus.pslverr_o),
      .irq_o          (bus.irq_o)
  );

  // Testbench components
  sw_apb_driver apb;
  sw_adc_driver adc;
  sw_axi_sink sink;
  sw_scoreboard board;

  // Run state
  string test_name;
  bit streaming;
  int stream_clock;
  longint clock_count;
  longint last_beat_clock;
  longint max_clocks;
  longint watchdog;
  int tail_clocks;
  bit trace_beats;
  bit check_reads;

  // The internal reset ends at the second rising edge after rst_ni rises
  int reset_age;
  logic in_reset;
  always @(posedge clk_i) reset_age <= bus.rst_ni !== 1'b1 ? 0 : reset_age < 2 ? reset_age + 1 : 2;
  assign in_reset = bus.rst_ni !== 1'b1 || reset_age < 2;

  // Register programming in C
  import "DPI-C" function int sw_tb_config_open(input string path);
  import "DPI-C" context function void sw_tb_config_setup();
  import "DPI-C" context function void sw_tb_config_timed(input int stream_clock);
  import "DPI-C" function int sw_tb_config_last_clock();
  import "DPI-C" context function int sw_tb_reg_test(input string name);
  import "DPI-C" context function int sw_tb_reads_run(input string path);

  export "DPI-C" function sw_apb_write;
  export "DPI-C" function sw_apb_read;
  export "DPI-C" function sw_apb_access;
  export "DPI-C" function sw_apb_timed_write;
  export "DPI-C" function sw_apb_idle;
  export "DPI-C" function sw_apb_reset;
  export "DPI-C" function sw_apb_expect_irq;
  export "DPI-C" function sw_tb_error;

  // Exported tasks may not wait on the clock in this simulator, so these calls only queue
  // transfers and the clocked driver below runs them in order.
  function automatic apb_op_t new_op(apb_kind_e kind);
    apb_op_t op;
    op.kind = kind;
    op.addr = '0;
    op.data = '0;
    op.strb = 4'hF;
    op.prot = 3'b000;
    op.check_mask = '0;
    op.expect_err = 0;
    op.cycles = 0;
    op.late_clock = -1;
    return op;
  endfunction

  function automatic void sw_apb_access(input int write, input int addr, input int data,
                                        input int strb, input int prot, input int check_mask,
                                        input int expect_err);
    apb_op_t op;
    op = new_op(write != 0 ? APB_WRITE : APB_READ);
    op.addr = addr[APB_ADDR_W-1:0];
    op.data = data;
    op.strb = strb[3:0];
    op.prot = prot[2:0];
    op.check_mask = check_mask;
    op.expect_err = expect_err;
    apb.push(op);
  endfunction

  function automatic void sw_apb_write(input int addr, input int data);
    sw_apb_access(1, addr, data, 'hF, 0, 0, 0);
  endfunction

  function automatic void sw_apb_read(input int addr, input int expected, input int check_mask);
    sw_apb_access(0, addr, expected, 0, 0, check_mask, 0);
  endfunction

  function automatic void sw_apb_timed_write(input int clock, input int addr, input int data);
    apb_op_t op;
    op = new_op(APB_WRITE);
    op.addr = addr[APB_ADDR_W-1:0];
    op.data = data;
    op.late_clock = clock;
    apb.push(op);
  endfunction

  function automatic void sw_apb_idle(input int cycles);
    apb_op_t op;
    op = new_op(APB_IDLE);
    op.cycles = cycles;
    apb.push(op);
  endfunction

  function automatic void sw_apb_reset(input int cycles);
    apb_op_t op;
    op = new_op(APB_RESET);
    op.cycles = cycles;
    apb.push(op);
  endfunction

  function automatic void sw_apb_expect_irq(input int level);
    apb_op_t op;
    op = new_op(APB_IRQ_CHECK);
    op.data = level;
    apb.push(op);
  endfunction

  function void sw_tb_error(input string message);
    sw_tb_log::error(message);
  endfunction

  // Output sampling
  always @(negedge clk_i) begin
    apb.sample();
    if (in_reset) begin
      if (bus.m_axis_tvalid_o !== 1'b0 || bus.m_axis_tdata_o !== '0 ||
          bus.m_axis_tuser_o !== '0 || bus.m_axis_tlast_o !== 1'b0 || bus.prdata_o !== '0 ||
          bus.pready_o !== 1'b0 || bus.pslverr_o !== 1'b0 || bus.irq_o !== 1'b0) begin
        sw_tb_log::error($sformatf(
                         "output not low in reset: tvalid %b tdata %h tuser %h tlast %b prdata %h pready %b pslverr %b irq %b",
                         bus.m_axis_tvalid_o,
                         bus.m_axis_tdata_o,
                         bus.m_axis_tuser_o,
                         bus.m_axis_tlast_o,
                         bus.prdata_o,
                         bus.pready_o,
                         bus.pslverr_o,
                         bus.irq_o
                         ));
      end
    end else if (bus.m_axis_tvalid_o === 1'b1 && bus.m_axis_tready_i === 1'b1) begin
      beat_t beat;
      beat.data = bus.m_axis_tdata_o;
      beat.user = bus.m_axis_tuser_o;
      beat.last = bus.m_axis_tlast_o;
      if (trace_beats) $display("BEAT %0d %0d", board.received, stream_clock - 1);
      board.check(beat);
      last_beat_clock = clock_count;
    end
  end

  // One clock of every driver, after the rising edge
  task automatic tick();
    @(posedge clk_i);
    clock_count++;
    apb.complete();
    if (!streaming && apb.stream_start) begin
      apb.stream_start = 0;
      streaming = 1;
      stream_clock = 0;
    end
    if (streaming) begin
      adc.step();
      sw_tb_config_timed(stream_clock);
    end
    apb.issue(streaming ? stream_clock : -1);
    sink.step(streaming);
    if (streaming) stream_clock++;
    if (clock_count > max_clocks) begin
      sw_tb_log::error($sformatf("watchdog: %0d clocks in total", clock_count));
      finish_test();
    end
  endtask

  task automatic finish_test();
    if (sw_tb_log::errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s %0d errors", test_name, sw_tb_log::errors);
    $finish;
  endtask

  task automatic settle_apb();
    while (apb.busy()) tick();
  endtask

  // Program config.txt and run adc.txt against expect.txt, or stop at stream clock stop_at
  task automatic run_case(string directory, int stop_at);
    if (!board.load({directory, "/expect.txt"})) begin
      sw_tb_log::error({"cannot read ", directory, "/expect.txt"});
      return;
    end
    if (!adc.open({directory, "/adc.txt"})) begin
      sw_tb_log::error({"cannot read ", directory, "/adc.txt"});
      return;
    end
    if (sw_tb_config_open({directory, "/config.txt"}) < 0) begin
      sw_tb_log::error({"cannot use ", directory, "/config.txt"});
      return;
    end
    void'(sink.open({directory, "/ready.txt"}));
    board.prefix_only = stop_at >= 0;

    sw_tb_config_setup();
    apb.push(new_op(APB_MARK));
    streaming = 0;
    while (!streaming) begin
      if (!apb.busy() && !apb.stream_start) begin
        sw_tb_log::error("configuration ended without releasing the stream");
        return;
      end
      tick();
    end

    // Stream
    while (!adc.done) begin
      if (stop_at >= 0 && stream_clock >= stop_at) return;
      tick();
    end

    // Drain
    last_beat_clock = clock_count;
    while (!board.complete()) begin
      if (clock_count - last_beat_clock > watchdog) begin
        sw_tb_log::error($sformatf(
                         "watchdog: no beat for %0d clocks, %0d of %0d beats received",
                         watchdog,
                         board.received,
                         board.expected.size()
                         ));
        return;
      end
      tick();
    end
    repeat (tail_clocks) tick();
    settle_apb();
    if (stream_clock <= sw_tb_config_last_clock()) begin
      sw_tb_log::error("a timed register write lies beyond the end of the stream");
    end

    // Monitor state read back against the model once the datapath is quiet
    if (check_reads) begin
      if (sw_tb_reads_run({directory, "/reads.txt"}) <= 0) begin
        sw_tb_log::error({"no read-back lines in ", directory, "/reads.txt"});
      end
      settle_apb();
    end
  endtask

  // Scenario
  initial begin
    string case_path;
    string second_case;
    string reg_test;
    int seed;
    int ready_percent;
    int reset_at;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready_pct=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20000;
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 64'd50_000_000;
    if (!$value$plusargs("tail=%d", tail_clocks)) tail_clocks = 200;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("case=%s", case_path)) case_path = "";
    if (!$value$plusargs("case2=%s", second_case)) second_case = "";
    if (!$value$plusargs("regtest=%s", reg_test)) reg_test = "";
    if (!$value$plusargs("name=%s", test_name)) test_name = "top";
    if ($test$plusargs("build_only")) begin
      $display("PASS %s", test_name);
      $finish;
    end
    void'($urandom(seed));

    apb = new(bus);
    apb.trace = $test$plusargs("trace_apb");
    trace_beats = $test$plusargs("trace_beats");
    check_reads = $test$plusargs("reads");
    adc = new(bus);
    sink = new(bus, ready_percent);
    board = new(test_name);
    streaming = 0;
    clock_count = 0;
    last_beat_clock = 0;

    // Reset, with a falling edge even when rst_ni starts low
    bus.rst_ni = 1'b1;
    #1;
    bus.rst_ni = 1'b0;
    apb.drive_idle();
    adc.drive_idle();
    bus.m_axis_tready_i = 1'b0;
    repeat (8) tick();

    if (reg_test != "") begin
      // The first setup phase is sampled at the first rising edge with rst_ni high
      if (sw_tb_reg_test(reg_test) != 0) begin
        sw_tb_log::error({"unknown register test ", reg_test});
      end else begin
        apb.release_reset = 1;
        settle_apb();
        repeat (4) tick();
      end
    end else if (case_path == "") begin
      sw_tb_log::error("no +case or +regtest given");
    end else begin
      bus.rst_ni <= 1'b1;
      tick();
      run_case(case_path, second_case != "" ? reset_at : -1);

      // Reset under traffic, then a fresh case
      if (second_case != "") begin
        if (board.received == 0) sw_tb_log::error("no beat before the reset under traffic");
        $display("INFO %0d beats of the first case matched before the reset", board.received);
        bus.rst_ni <= 1'b0;
        streaming = 0;
        adc.done  = 1;
        apb.queue.delete();
        apb.state = sw_apb_driver::IDLE;
        repeat (8) tick();
        bus.rst_ni <= 1'b1;
        tick();
        board.name = {test_name, " after reset"};
        run_case(second_case, -1);
      end
    end
    finish_test();
  end

  // Port state for the checks
  logic [AXIS_DATA_W+AXIS_USER_W:0] axis_payload;
  logic [AXIS_DATA_W+AXIS_USER_W:0] axis_payload_q;
  logic axis_unknown;
  logic apb_unknown;
  assign axis_payload = {bus.m_axis_tdata_o, bus.m_axis_tuser_o, bus.m_axis_tlast_o};
  always @(posedge clk_i) axis_payload_q <= axis_payload;

  always_comb begin
    axis_unknown = $isunknown(bus.m_axis_tvalid_o);
    if (bus.m_axis_tvalid_o === 1'b1) axis_unknown = $isunknown(axis_payload);
    apb_unknown = $isunknown({bus.pready_o, bus.irq_o});
    if (bus.psel_i && bus.penable_i && !apb_unknown) begin
      apb_unknown = $isunknown({bus.prdata_o, bus.pslverr_o});
    end
  end

  // AXI4-Stream holds its beat under backpressure
  axis_hold_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      bus.m_axis_tvalid_o && !bus.m_axis_tready_i |=>
      bus.m_axis_tvalid_o && axis_payload == axis_payload_q)
  else sw_tb_log::error("AXI4-Stream beat changed or withdrawn under backpressure");

  // Known outputs out of reset
  axis_known_a :
  assert property (@(posedge clk_i) disable iff (in_reset) !axis_unknown)
  else sw_tb_log::error("AXI4-Stream output unknown");

  apb_known_a :
  assert property (@(posedge clk_i) disable iff (in_reset) !apb_unknown)
  else sw_tb_log::error("APB response or irq_o unknown");

  apb_idle_zero_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !(bus.psel_i && bus.penable_i) |-> bus.prdata_o == '0 && !bus.pslverr_o)
  else
    sw_tb_log::error(
        $sformatf(
        "prdata_o %h or pslverr_o %b outside the access phase", bus.prdata_o, bus.pslverr_o));

  // Wait states: two on the monitor ranges, and one more for a transfer whose setup phase
  // fell in reset. Nothing else may hold PREADY low.
  function automatic bit monitor_range(logic [APB_ADDR_W-1:0] addr);
    return (addr >= 16'h0500 && addr <= 16'h05FF) || (addr >= 16'h1000 && addr <= 16'h1FFF);
  endfunction

  bit apb_setup_in_reset;
  int apb_waits;

  always @(posedge clk_i) begin
    if (bus.psel_i === 1'b1 && bus.penable_i === 1'b0) begin
      apb_setup_in_reset <= in_reset;
      apb_waits <= 0;
    end else if (bus.psel_i === 1'b1 && bus.penable_i === 1'b1 && !in_reset) begin
      if (bus.pready_o !== 1'b1) begin
        apb_waits <= apb_waits + 1;
      end else begin
        apb_ready_a :
        assert (apb_waits == 2 * int'(monitor_range(bus.paddr_i)) + int'(apb_setup_in_reset))
        else
          sw_tb_log::error($sformatf("APB access to %h took %0d wait states", bus.paddr_i, apb_waits
                           ));
      end
    end
  end

  // A frame error only appears on tlast
  axis_frame_error_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !bus.m_axis_tvalid_o || bus.m_axis_tlast_o || !bus.m_axis_tuser_o[AXIS_DATA_W+4])
  else sw_tb_log::error("frame_error on a word other than tlast");

  // A frame start begins a word and a count only appears on tlast
  axis_count_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !bus.m_axis_tvalid_o || bus.m_axis_tlast_o ||
      bus.m_axis_tuser_o[AXIS_USER_W-1-:COUNT_W] == COUNT_W'(AXIS_DATA_W))
  else sw_tb_log::error("valid-bit count not 32 on a word other than tlast");

  // Cover points of the test plan
  axis_stall_c :
  cover property (@(posedge clk_i) disable iff (in_reset)
      bus.m_axis_tvalid_o && !bus.m_axis_tready_i);
  axis_short_last_c :
  cover property (@(posedge clk_i) disable iff (in_reset)
      bus.m_axis_tvalid_o && bus.m_axis_tready_i && bus.m_axis_tlast_o &&
      bus.m_axis_tuser_o[AXIS_USER_W-1-:COUNT_W] < COUNT_W'(AXIS_DATA_W));
  axis_discontinuity_c :
  cover property (@(posedge clk_i) disable iff (in_reset)
      bus.m_axis_tvalid_o && bus.m_axis_tready_i && bus.m_axis_tuser_o[AXIS_DATA_W+3]);
  axis_slip_c :
  cover property (@(posedge clk_i) disable iff (in_reset)
      bus.m_axis_tvalid_o && bus.m_axis_tready_i && bus.m_axis_tuser_o[AXIS_DATA_W+2]);
  axis_inserted_c :
  cover property (@(posedge clk_i) disable iff (in_reset)
      bus.m_axis_tvalid_o && bus.m_axis_tready_i && bus.m_axis_tuser_o[AXIS_DATA_W] &&
      !bus.m_axis_tuser_o[AXIS_DATA_W+1]);
  axis_frame_error_c :
  cover property (@(posedge clk_i) disable iff (in_reset)
      bus.m_axis_tvalid_o && bus.m_axis_tready_i && bus.m_axis_tlast_o &&
      bus.m_axis_tuser_o[AXIS_DATA_W+4]);
  apb_error_c :
  cover property (@(posedge clk_i) disable iff (in_reset)
      bus.psel_i && bus.penable_i && bus.pslverr_o);
  irq_rise_c :
  cover property (@(posedge clk_i) disable iff (in_reset) $rose(bus.irq_o));
  adc_bubble_c :
  cover property (@(posedge clk_i) disable iff (in_reset) streaming && !bus.adc_valid_i);
endmodule
