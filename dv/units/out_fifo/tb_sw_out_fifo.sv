// Output FIFO testbench: file-driven inputs against a reference queue

module tb_sw_out_fifo;
  import sw_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic dp_reset;
  logic in_valid;
  out_word_t in_word;
  logic tvalid;
  logic tready;
  logic [AXIS_DATA_W-1:0] tdata;
  logic [AXIS_USER_W-1:0] tuser;
  logic tlast;
  logic overflow;

  always #5 clk = ~clk;

  sw_out_fifo u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dp_reset_i     (dp_reset),
      .in_valid_i     (in_valid),
      .in_word_i      (in_word),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .overflow_o     (overflow)
  );

  // Tracked-word assertions, with a word picked at random
  logic track;

  always @(negedge clk) track = 1'($urandom_range(0, 3) == 0);

  sw_out_fifo_track_sva u_track (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .dp_reset_i(dp_reset),
      .in_valid_i(in_valid),
      .in_word_i (in_word),
      .tvalid_i  (tvalid),
      .tready_i  (tready),
      .tdata_i   (tdata),
      .tuser_i   (tuser),
      .tlast_i   (tlast),
      .overflow_i(overflow),
      .track_i   (track)
  );

  `include "sw_unit_tb.svh"

  // Reference model
  out_word_t queue[$];
  logic lost;
  logic dropped;
  int clocks = 0;
  int delivered = 0;
  int drops = 0;
  int overflow_pulses = 0;
  int flagged = 0;

  // A reset in the clock after a drop swallows its overflow pulse.
  task automatic model_reset();
    if (dropped) drops--;
    queue.delete();
    lost = 1'b0;
    dropped = 1'b0;
  endtask

  task automatic check_outputs();
    out_word_t seen;
    seen = {tlast, tuser, tdata};
    if (!rst_n) begin
      if (tvalid || seen != '0 || overflow) begin
        $display("ERROR clock %0d: output high during reset", clocks);
        errors++;
      end
      return;
    end
    if (tvalid !== (queue.size() != 0)) begin
      $display("ERROR clock %0d: tvalid %b, model holds %0d words", clocks, tvalid, queue.size());
      errors++;
    end else if (tvalid && seen !== queue[0]) begin
      $display("ERROR clock %0d: word %h, expected %h", clocks, seen, queue[0]);
      errors++;
    end else if (!tvalid && seen !== '0) begin
      $display("ERROR clock %0d: payload %h while tvalid is low", clocks, seen);
      errors++;
    end
    if (overflow !== dropped) begin
      $display("ERROR clock %0d: overflow %b, expected %b", clocks, overflow, dropped);
      errors++;
    end
  endtask

  task automatic model_clock();
    out_word_t stored;
    logic arrive;
    logic full;
    if (!rst_n) return;
    full   = queue.size() >= OUT_FIFO_DEPTH;
    arrive = in_valid && !dp_reset;
    if (tvalid && tready) begin
      void'(queue.pop_front());
      delivered++;
    end
    dropped = arrive && full;
    if (arrive && !full) begin
      stored = in_word;
      stored.user.discontinuity = in_word.user.discontinuity | lost;
      if (lost) flagged++;
      queue.push_back(stored);
      lost = 1'b0;
    end
    if (dp_reset || dropped) lost = 1'b1;
    if (dropped) drops++;
    if (overflow) overflow_pulses++;
  endtask

  // Stimulus
  initial begin
    int fields;
    int rst_value;
    int dp_value;
    int ready_value;
    int valid_value;
    logic [$bits(out_word_t)-1:0] word_value;

    open_cases("tb_sw_out_fifo", 2_000_000);

    rst_n = 1'b0;
    dp_reset = 1'b0;
    in_valid = 1'b0;
    in_word = '0;
    tready = 1'b0;
    model_reset();

    while (read_case()) begin
      fields = $sscanf(case_line, "%d %d %d %d %h", rst_value, dp_value, ready_value, valid_value,
                       word_value);
      if (fields != 5) begin
        $display("ERROR unparsed line: %s", case_line);
        errors++;
        continue;
      end

      @(negedge clk);
      rst_n = rst_value[0];
      dp_reset = dp_value[0];
      tready = ready_value[0];
      in_valid = valid_value[0];
      in_word = word_value;
      if (!rst_n) model_reset();
      #1;
      check_outputs();

      @(posedge clk);
      model_clock();
      clocks++;
    end

    if (clocks == 0 || delivered == 0) begin
      $display("ERROR no stimulus was applied or no word was delivered");
      errors++;
    end
    if (overflow_pulses != drops) begin
      $display("ERROR %0d overflow pulses for %0d drops", overflow_pulses, drops);
      errors++;
    end
    $display("clocks %0d delivered %0d drops %0d flagged %0d", clocks, delivered, drops, flagged);
    report();
  end

endmodule
