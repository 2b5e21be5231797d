// Drivers, sink and scoreboard of the top-level testbench

package sw_tb_pkg;
  import sw_pkg::*;

  // Error count shared by every checker
  class sw_tb_log;
    static int errors = 0;
    static int max_reports = 20;

    static function void error(string message);
      errors++;
      if (errors <= max_reports) $display("ERROR %0t %s", $time, message);
      else if (errors == max_reports + 1) $display("ERROR further errors not shown");
    endfunction
  endclass

  typedef enum int {
    APB_WRITE,
    APB_READ,
    APB_IDLE,
    APB_IRQ_CHECK,
    APB_RESET,
    APB_MARK
  } apb_kind_e;

  // One queued APB transfer or control step
  typedef struct {
    apb_kind_e kind;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
    logic [3:0] strb;
    logic [2:0] prot;
    logic [APB_DATA_W-1:0] check_mask;
    int expect_err;
    int cycles;
    int late_clock;
  } apb_op_t;

  // APB requester stepped once per clock by the testbench top
  class sw_apb_driver;
    typedef enum int {
      IDLE,
      SETUP,
      ACCESS,
      WAIT
    } state_e;

    virtual sw_tb_if bus;
    apb_op_t queue[$];
    apb_op_t current;
    state_e state = IDLE;
    int wait_left;
    bit in_reset;
    bit release_reset;
    bit stream_start;
    int transfers;
    int access_cycles;
    logic sampled_ready;
    logic sampled_error;
    logic [APB_DATA_W-1:0] sampled_data;
    logic sampled_irq;
    logic [APB_DATA_W-1:0] last_read;
    bit trace;

    function new(virtual sw_tb_if bus);
      this.bus = bus;
    endfunction

    function void push(apb_op_t op);
      queue.push_back(op);
    endfunction

    function bit busy();
      return queue.size() != 0 || state != IDLE;
    endfunction

    // Outputs are sampled at the falling edge, so they hold what the next rising edge sees
    function void sample ();
      sampled_ready = bus.pready_o;
      sampled_error = bus.pslverr_o;
      sampled_data  = bus.prdata_o;
      sampled_irq   = bus.irq_o;
    endfunction

    function void drive_idle();
      bus.psel_i <= 1'b0;
      bus.penable_i <= 1'b0;
      bus.pwrite_i <= 1'b0;
      bus.paddr_i <= '0;
      bus.pwdata_i <= '0;
      bus.pstrb_i <= '0;
      bus.pprot_i <= '0;
    endfunction

    // Check the access phase that the current rising edge completed
    function void complete();
      if (state != ACCESS) return;
      access_cycles++;
      if (sampled_ready !== 1'b1) begin
        if (access_cycles > 16) begin
          sw_tb_log::error($sformatf("APB no PREADY after 16 cycles at %h", current.addr));
          state = IDLE;
        end
        return;
      end
      transfers++;
      if (trace) begin
        $display("APB %0t %s %h %h err %b", $time, current.kind == APB_WRITE ? "W" : "R",
                 current.addr, current.kind == APB_WRITE ? current.data : sampled_data,
                 sampled_error);
      end
      if (current.expect_err >= 0 && sampled_error !== current.expect_err[0]) begin
        sw_tb_log::error($sformatf(
                         "APB %s %h PSLVERR %b, expected %0d",
                         current.kind == APB_WRITE ? "write" : "read",
                         current.addr,
                         sampled_error,
                         current.expect_err
                         ));
      end
      if (current.kind == APB_READ) begin
        last_read = sampled_data;
        if (((sampled_data ^ current.data) & current.check_mask) != 0) begin
          sw_tb_log::error($sformatf(
                           "APB read %h gave %h, expected %h under mask %h",
                           current.addr,
                           sampled_data,
                           current.data,
                           current.check_mask
                           ));
        end
      end
      state = IDLE;

      // A stream mark right behind a transfer starts the stream in the next clock
      if (queue.size() != 0 && queue[0].kind == APB_MARK) begin
        void'(queue.pop_front());
        stream_start = 1;
      end
    endfunction

    // Drive the next phase for the coming rising edge
    function void issue(int stream_clock);
      if (release_reset) begin
        bus.rst_ni <= 1'b1;
        release_reset = 0;
      end
      if (state == SETUP) begin
        bus.penable_i <= 1'b1;
        state = ACCESS;
        access_cycles = 0;
        return;
      end
      if (state == ACCESS) return;
      if (state == WAIT) begin
        wait_left--;
        if (wait_left > 0) return;
        state = IDLE;

        // Release the reset on the edge before the next setup phase
        if (in_reset) begin
          bus.rst_ni <= 1'b1;
          in_reset = 0;
        end
      end
      while (queue.size() != 0) begin
        current = queue.pop_front();
        if (current.late_clock >= 0 && stream_clock != current.late_clock) begin
          sw_tb_log::error($sformatf(
                           "timed APB write to %h starts at clock %0d, due at %0d",
                           current.addr,
                           stream_clock,
                           current.late_clock
                           ));
        end
        case (current.kind)
          APB_MARK: begin
            stream_start = 1;
            continue;
          end
          APB_RESET: begin
            drive_idle();
            bus.rst_ni <= 1'b0;
            in_reset = 1;
            wait_left = current.cycles > 0 ? current.cycles : 1;
            state = WAIT;
            return;
          end
          APB_IRQ_CHECK: begin
            if (sampled_irq !== current.data[0]) begin
              sw_tb_log::error($sformatf("irq_o is %b, expected %b", sampled_irq, current.data[0]));
            end
            continue;
          end
          APB_IDLE: begin
            drive_idle();
            if (current.cycles > 1) begin
              wait_left = current.cycles;
              state = WAIT;
            end
            return;
          end
          default: begin
            bus.psel_i <= 1'b1;
            bus.penable_i <= 1'b0;
            bus.pwrite_i <= current.kind == APB_WRITE;
            bus.paddr_i <= current.addr;
            bus.pwdata_i <= current.kind == APB_WRITE ? current.data : '0;
            bus.pstrb_i <= current.kind == APB_WRITE ? current.strb : 4'h0;
            bus.pprot_i <= current.prot;
            state = SETUP;
            return;
          end
        endcase
      end
      drive_idle();
    endfunction
  endclass

  // ADC stream from adc.txt, one line per clock
  class sw_adc_driver;
    virtual sw_tb_if bus;
    int file;
    int line;
    bit done;

    function new(virtual sw_tb_if bus);
      this.bus = bus;
      file = 0;
      done = 1;
    endfunction

    function bit open(string path);
      file = $fopen(path, "r");
      line = 0;
      done = file == 0;
      return file != 0;
    endfunction

    function void drive_idle();
      bus.adc_valid_i <= 1'b0;
      bus.adc_data_i  <= '0;
    endfunction

    function void step();
      int valid;
      int code[LANES];
      int fields;
      adc_code_t [LANES-1:0] word;
      if (done) begin
        drive_idle();
        return;
      end
      fields = $fscanf(file, "%h %h %h %h %h\n", valid, code[0], code[1], code[2], code[3]);
      if (fields <= 0) begin
        done = 1;
        $fclose(file);
        drive_idle();
        return;
      end
      if (fields != 5) begin
        sw_tb_log::error($sformatf("adc.txt line %0d has %0d fields", line + 1, fields));
        done = 1;
        $fclose(file);
        drive_idle();
        return;
      end
      for (int lane = 0; lane < LANES; lane++) word[lane] = adc_code_t'(code[lane]);
      bus.adc_valid_i <= valid[0];
      bus.adc_data_i  <= word;
      line++;
    endfunction
  endclass

  // Ready source for the AXI4-Stream port
  class sw_axi_sink;
    virtual sw_tb_if bus;
    int ready_percent;
    int ready_file;
    bit ready_from_file;

    function new(virtual sw_tb_if bus, int ready_percent);
      this.bus = bus;
      this.ready_percent = ready_percent;
      ready_file = 0;
      ready_from_file = 0;
    endfunction

    // A ready file replaces the random source, one 0 or 1 per clock from stream clock 0
    function bit open(string path);
      ready_file = $fopen(path, "r");
      ready_from_file = ready_file != 0;
      return ready_from_file;
    endfunction

    function void step(bit stream_running);
      int ready;
      if (ready_from_file && stream_running) begin
        if ($fscanf(ready_file, "%h\n", ready) != 1) ready = 1;
        bus.m_axis_tready_i <= ready[0];
        return;
      end
      bus.m_axis_tready_i <= $urandom_range(99) < ready_percent;
    endfunction
  endclass

  typedef struct {
    logic [AXIS_DATA_W-1:0] data;
    logic [AXIS_USER_W-1:0] user;
    logic last;
  } beat_t;

  // In-order comparison of AXI beats with expect.txt
  class sw_scoreboard;
    string name;
    beat_t expected[$];
    int received;
    int mismatches;
    bit prefix_only;

    function new(string name);
      this.name = name;
    endfunction

    function bit load(string path);
      int file;
      int fields;
      int last;
      beat_t beat;
      expected.delete();
      received = 0;
      mismatches = 0;
      prefix_only = 0;
      file = $fopen(path, "r");
      if (file == 0) return 0;
      forever begin
        fields = $fscanf(file, "%h %h %h\n", beat.data, beat.user, last);
        if (fields <= 0) break;
        if (fields != 3) begin
          sw_tb_log::error($sformatf("%s line %0d has %0d fields", path, expected.size() + 1, fields
                           ));
          break;
        end
        beat.last = last[0];
        expected.push_back(beat);
      end
      $fclose(file);
      return 1;
    endfunction

    function bit complete();
      return received >= expected.size();
    endfunction

    static function int first_bit(logic [AXIS_USER_W-1:0] diff);
      for (int position = 0; position < AXIS_USER_W; position++) begin
        if (diff[position]) return position;
      end
      return -1;
    endfunction

    // tuser field of a bit position, in the order of axis_user_t
    static function string user_field(int position);
      if (position < 0) return "none";
      if (position < AXIS_DATA_W) return $sformatf("erase[%0d]", position);
      if (position == AXIS_DATA_W) return "frame_start";
      if (position == AXIS_DATA_W + 1) return "sync_found";
      if (position == AXIS_DATA_W + 2) return "slip";
      if (position == AXIS_DATA_W + 3) return "discontinuity";
      if (position == AXIS_DATA_W + 4) return "frame_error";
      return "count";
    endfunction

    function void check(beat_t beat);
      beat_t want;
      if (received >= expected.size()) begin
        sw_tb_log::error(
            $sformatf(
            "%s beat %0d not expected: %h %h %b", name, received, beat.data, beat.user, beat.last));
        received++;
        return;
      end
      want = expected[received];
      if (beat.data !== want.data || beat.user !== want.user || beat.last !== want.last) begin
        mismatches++;
        sw_tb_log::error($sformatf(
                         "%s beat %0d: got %h %h %b, expected %h %h %b, first data bit %0d, first tuser field %s",
                         name,
                         received,
                         beat.data,
                         beat.user,
                         beat.last,
                         want.data,
                         want.user,
                         want.last,
                         first_bit(
                             AXIS_USER_W'(beat.data ^ want.data)
                         ),
                         user_field(
                             first_bit(
                                 beat.user ^ want.user
                             )
                         )
                         ));
      end
      received++;
    endfunction
  endclass
endpackage
