// Reset from X on the synthesized sw_out_fifo, for Icarus

`timescale 1ns / 10ps

// Icarus cannot elaborate sw_pkg, so the ports are flat here with the widths of sw_pkg
module tb_gate_out_fifo;
  localparam int ResetClocks = 8;
  localparam int IdleClocks = 64;
  localparam int TrafficClocks = 4000;
  localparam int ReportLimit = 20;
  localparam int WordW = 75;

  logic clk_i = 1'b0;
  always #6.25 clk_i = ~clk_i;

  logic rst_ni;
  logic dp_reset_i;
  logic in_valid_i;
  logic [WordW-1:0] in_word_i;
  logic m_axis_tready_i;

  logic m_axis_tvalid_o;
  logic [31:0] m_axis_tdata_o;
  logic [41:0] m_axis_tuser_o;
  logic m_axis_tlast_o;
  logic overflow_o;

  sw_out_fifo dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_reset_i     (dp_reset_i),
      .in_valid_i     (in_valid_i),
      .in_word_i      (in_word_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .overflow_o     (overflow_o)
  );

  // Icarus 13 can report $isunknown wrongly on a concatenation, so X and Z are found by an
  // XOR reduction instead
  logic control_unknown;
  logic data_unknown;
  assign control_unknown = (^{m_axis_tvalid_o, m_axis_tuser_o, m_axis_tlast_o, overflow_o}) === 1'bx;
  assign data_unknown = (^m_axis_tdata_o) === 1'bx;

  // Control outputs fail the check, data outputs are counted only
  bit checking = 0;
  int clocks = 0;
  int errors = 0;
  int data_clocks = 0;
  int beats = 0;
  int overflows = 0;

  always @(negedge clk_i) begin
    if (checking) begin
      clocks++;
      if (control_unknown) begin
        errors++;
        if (errors <= ReportLimit) begin
          $display("ERROR %t control output unknown: tvalid %b tuser %h tlast %b overflow %b",
                   $realtime, m_axis_tvalid_o, m_axis_tuser_o, m_axis_tlast_o, overflow_o);
        end
      end
      if (data_unknown) data_clocks++;
      if ((m_axis_tvalid_o & m_axis_tready_i) === 1'b1) beats++;
      if (overflow_o === 1'b1) overflows++;
    end
  end

  // Random inputs
  function automatic logic [WordW-1:0] random_word();
    logic [WordW-1:0] bits;
    for (int i = 0; i < WordW; i++) bits[i] = $urandom % 2;
    return bits;
  endfunction

  task automatic idle_inputs();
    dp_reset_i <= 1'b0;
    in_valid_i <= 1'b0;
    in_word_i <= '0;
    m_axis_tready_i <= 1'b0;
  endtask

  // Traffic: words in half the clocks, and a ready that alternates between blocks of 500
  // clocks at 30 % and at 90 %, so that the FIFO both fills to overflow and drains
  task automatic traffic(int count);
    for (int clock = 0; clock < count; clock++) begin
      @(posedge clk_i);
      in_valid_i <= ($urandom % 2) != 0;
      in_word_i <= random_word();
      m_axis_tready_i <= ($urandom % 10) < ((clock / 500) % 2 == 0 ? 3 : 9);
      dp_reset_i <= ($urandom % 1024) == 0;
    end
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($urandom(seed));
    $timeformat(-9, 1, " ns", 0);

    // Every flop starts at X. Inputs are known from the start and rst_ni falls after 1 ns.
    // With +no_reset the first reset is left out, which must fail the check.
    rst_ni = 1'bx;
    idle_inputs();
    #1 rst_ni = $test$plusargs("no_reset") ? 1'b1 : 1'b0;
    @(posedge clk_i);
    checking = 1;
    repeat (ResetClocks - 1) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (IdleClocks) @(posedge clk_i);
    traffic(TrafficClocks);

    // Reset under traffic
    rst_ni <= 1'b0;
    traffic(ResetClocks);
    rst_ni <= 1'b1;
    traffic(TrafficClocks);
    @(negedge clk_i);

    $display("INFO %0d clocks checked, %0d with a data output unknown, %0d beats, %0d overflows",
             clocks, data_clocks, beats, overflows);
    if (errors == 0) $display("PASS gate_reset sw_out_fifo");
    else $display("FAIL gate_reset sw_out_fifo %0d errors", errors);
    $finish;
  end
endmodule
