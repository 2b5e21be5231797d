// Reset from X on the synthesized sw_out_fifo, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_out_fifo;
  `include "sw_gate_unit.svh"

  logic dp_reset_i;
  logic in_valid_i;
  logic [OUT_WORD_BITS-1:0] in_word_i;
  logic m_axis_tready_i;

  logic m_axis_tvalid_o;
  logic [AXIS_DATA_W-1:0] m_axis_tdata_o;
  logic [AXIS_USER_W-1:0] m_axis_tuser_o;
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

  assign input_unknown = (^{dp_reset_i, in_valid_i, in_word_i, m_axis_tready_i}) === 1'bx;

  // Control outputs: tvalid, tuser, tlast and the overflow flag in every clock, because these
  // are ports of the block and the interface defines them as zero when idle
  assign control_unknown = (^{m_axis_tvalid_o, m_axis_tuser_o, m_axis_tlast_o, overflow_o}) === 1'bx;
  assign data_unknown = (^m_axis_tdata_o) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "tvalid %b tuser %h tlast %b overflow %b",
        m_axis_tvalid_o,
        m_axis_tuser_o,
        m_axis_tlast_o,
        overflow_o
    );
  endfunction

  int beats = 0;
  int overflows = 0;

  function automatic void check_outputs();
    if ((m_axis_tvalid_o & m_axis_tready_i) === 1'b1) beats++;
    if (overflow_o === 1'b1) overflows++;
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
      in_word_i <= random_bits(OUT_WORD_BITS);
      m_axis_tready_i <= ($urandom % 10) < ((clock / 500) % 2 == 0 ? 3 : 9);
      dp_reset_i <= ($urandom % 1024) == 0;
    end
  endtask

  initial begin
    reset_from_x();
    run_traffic();
    finish_check("sw_out_fifo", $sformatf("%0d beats, %0d overflows", beats, overflows));
  end
endmodule
