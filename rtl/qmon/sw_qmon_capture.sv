// Capture buffer: the selected tap is written into a single-port RAM used as a ring, from the
// arming write until a trigger plus DEPTH - PRE_COUNT words, or until a stop. A taken word is
// written one clock later, and the state leaves triggered only after the last write, so every
// write falls in armed or triggered. Window reads launch the RAM read in the APB setup phase
// and are launched only outside armed and triggered, which keeps the two off the one port.

module sw_qmon_capture
  import sw_pkg::*;
  import sw_qmon_pkg::*;
#(
    parameter  int DEPTH  = CAP_DEPTH,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int FILL_W = ADDR_W + 1
) (
    input logic clk_i,
    // Assertions sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Settings and commands from CAP_CTRL
    input logic         [       2:0] tap_i,
    input cap_trigger_e              trigger_i,
    input logic         [ADDR_W-1:0] pre_count_i,
    input cap_cmd_t                  cmd_i,

    // Taps and trigger events; the defect and fresh flags and switch tags are not captured
    input adc_word_t    adc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input sample_word_t fe_i,
    input bit_word_t    interp_i,
    input bit_word_t    eq_i,
    input detect_word_t detect_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         defect_start_i,
    input logic         lock_lost_i,
    input logic         slip_i,

    // Window
    input  logic              win_setup_i,
    input  logic              win_access_i,
    input  logic              win_write_i,
    input  logic [ADDR_W-1:0] win_word_i,
    output logic              win_error_o,
    output logic [      31:0] win_rdata_o,

    // Status
    output cap_state_e              state_o,
    output logic                    triggered_o,
    output logic       [FILL_W-1:0] count_o,
    output logic                    capture_done_o
);

  `include "sw_assert.svh"

  localparam logic [FILL_W-1:0] FULL = FILL_W'(DEPTH);
  localparam int SAMPLE_MSB = SAMPLE_W - 1;
  localparam int SAMPLE_LSB = SAMPLE_W - ADC_W;

  // Tap select and capture word format. A sample tap keeps the top ADC_W bits of each
  // sample, lane 0 in the low byte.
  function automatic logic [CAP_WORD_W-1:0] sample_codes(sample_t [LANES-1:0] sample);
    sample_codes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      sample_codes[lane*ADC_W+:ADC_W] = sample[lane][SAMPLE_MSB:SAMPLE_LSB];
    end
  endfunction

  logic tap_valid;
  logic [CAP_WORD_W-1:0] tap_data;

  always_comb begin
    tap_valid = 1'b0;
    tap_data  = '0;
    unique case (tap_i)
      TAP_ADC: begin
        tap_valid = adc_i.valid;
        tap_data  = adc_i.code;
      end
      TAP_FRONT_END: begin
        tap_valid = fe_i.valid;
        tap_data  = sample_codes(fe_i.sample);
      end
      TAP_INTERP: begin
        tap_valid = interp_i.valid;
        tap_data  = sample_codes(interp_i.sample);
      end
      TAP_EQUALIZER: begin
        tap_valid = eq_i.valid;
        tap_data  = sample_codes(eq_i.sample);
      end
      TAP_DECISIONS: begin
        tap_valid = detect_i.valid;
        tap_data  = {detect_i.index, 8'h00, detect_i.erase, detect_i.bits};
      end
      default: ;
    endcase
  end

  // Trigger and take decisions
  cap_state_e state_q;
  logic triggered_q;
  logic [FILL_W-1:0] post_left_q;
  logic capturing;
  logic blocked;
  logic arm;
  logic stop;
  logic trigger_event;
  logic trigger_take;
  logic take;
  logic last_written;
  logic [FILL_W-1:0] post_words;

  assign capturing = state_q == CAP_ARMED || state_q == CAP_TRIGGERED;
  assign blocked = cmd_i.arm || cmd_i.stop;
  assign arm = cmd_i.arm && !cmd_i.stop;
  assign stop = cmd_i.stop && capturing;

  always_comb begin
    trigger_event = cmd_i.soft_trigger;
    unique case (trigger_i)
      TRIGGER_DEFECT: trigger_event = trigger_event || defect_start_i;
      TRIGGER_LOCK_LOSS: trigger_event = trigger_event || lock_lost_i;
      TRIGGER_SLIP: trigger_event = trigger_event || slip_i;
      default: ;
    endcase
  end

  assign trigger_take = state_q == CAP_ARMED && trigger_event && !blocked;
  assign take = tap_valid && !blocked
      && (state_q == CAP_ARMED || (state_q == CAP_TRIGGERED && post_left_q != '0));
  assign last_written = state_q == CAP_TRIGGERED && post_left_q == '0;
  assign post_words = FULL - FILL_W'(pre_count_i);

  // Capture state
  logic capture_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CAP_IDLE;
      triggered_q <= 1'b0;
      post_left_q <= '0;
      capture_done_q <= 1'b0;
    end else begin
      capture_done_q <= 1'b0;
      if (arm) begin
        state_q <= CAP_ARMED;
        triggered_q <= 1'b0;
        post_left_q <= '0;
      end else if (stop) begin
        state_q <= CAP_DONE;
        capture_done_q <= 1'b1;
      end else if (trigger_take) begin
        state_q <= CAP_TRIGGERED;
        triggered_q <= 1'b1;
        post_left_q <= post_words - FILL_W'(take);
      end else if (last_written) begin
        state_q <= CAP_DONE;
        capture_done_q <= 1'b1;
      end else if (state_q == CAP_TRIGGERED && take) begin
        post_left_q <= post_left_q - 1'b1;
      end
    end
  end

  // Write stage and ring pointers
  logic write_q;
  logic [CAP_WORD_W-1:0] write_data_q;
  logic [ADDR_W-1:0] write_ptr_q;
  logic [ADDR_W-1:0] oldest_q;
  logic [FILL_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_data_q <= '0;
    end else begin
      write_q <= take;
      if (take) begin
        write_data_q <= tap_data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      oldest_q <= '0;
      count_q <= '0;
    end else if (arm) begin
      write_ptr_q <= '0;
      oldest_q <= '0;
      count_q <= '0;
    end else if (write_q) begin
      write_ptr_q <= write_ptr_q + 1'b1;
      if (count_q == FULL) begin
        oldest_q <= oldest_q + 1'b1;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Window read, launched in the setup phase
  logic read_launch;
  logic launched_q;
  logic refused_q;
  logic [ADDR_W-1:0] read_addr;
  logic ram_req;
  logic [ADDR_W-1:0] ram_addr;
  logic [CAP_WORD_W-1:0] ram_rdata;
  logic word_held;

  assign read_launch = win_setup_i && !win_write_i && !capturing;
  assign read_addr   = oldest_q + win_word_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launched_q <= 1'b0;
      refused_q  <= 1'b0;
    end else begin
      launched_q <= read_launch;
      refused_q  <= win_setup_i && capturing;
    end
  end

  assign ram_req  = write_q || read_launch;
  assign ram_addr = write_q ? write_ptr_q : read_addr;

  sw_sp_ram #(
      .DEPTH(DEPTH),
      .WIDTH(CAP_WORD_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (write_q),
      .addr_i (ram_addr),
      .wdata_i(write_data_q),
      .rdata_o(ram_rdata)
  );

  assign word_held = FILL_W'(win_word_i) < count_q;
  assign win_error_o = win_access_i && (win_write_i || capturing || refused_q);
  assign win_rdata_o = (win_access_i && !win_error_o && launched_q && word_held) ? ram_rdata : '0;

  assign state_o = state_q;
  assign triggered_o = triggered_q;
  assign count_o = count_q;
  assign capture_done_o = capture_done_q;

  // Words written since the trigger and the count they must reach
`ifndef SYNTHESIS
  logic [FILL_W-1:0] post_writes_q;
  logic [FILL_W-1:0] post_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_writes_q <= '0;
      post_target_q <= '0;
    end else if (trigger_take) begin
      post_writes_q <= '0;
      post_target_q <= post_words;
    end else if (write_q && state_q == CAP_TRIGGERED) begin
      post_writes_q <= post_writes_q + 1'b1;
    end
  end
`endif

  // Assertions
  `SW_ASSERT(RamWriteOrRead_A, !(write_q && read_launch))
  `SW_ASSERT(WriteWhileCapturing_A, write_q |-> capturing)
  `SW_ASSERT(WindowBusyRefused_A, win_access_i && capturing |-> win_error_o)
  `SW_ASSERT(CountBounded_A, count_q <= FULL)
  `SW_ASSERT(RingConsistent_A, count_q == FULL || oldest_q == '0)
  `SW_ASSERT(PostWordsExact_A,
             last_written && !stop && !arm |-> post_writes_q + 1'b1 == post_target_q)
  `SW_ASSERT(LastWordWritten_A, last_written |-> write_q)
  `SW_ASSERT(DonePulse_A, capture_done_q |-> state_q == CAP_DONE)
  `SW_ASSERT(ErrorReadsZero_A, win_error_o |-> win_rdata_o == '0)
  `SW_ASSERT_KNOWN(StatusKnown_A, {state_o, triggered_o, count_o, capture_done_o})
  `SW_ASSERT_KNOWN(WindowKnown_A, {win_error_o, win_rdata_o})

endmodule
