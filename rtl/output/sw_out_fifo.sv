// Output FIFO between the framer and the AXI4-Stream port.
// Words from the framer are never stalled: a word that finds the FIFO full is dropped and
// the next accepted word carries the discontinuity flag. The FIFO sits outside the
// datapath soft reset, so queued words keep draining while dp_reset_i is high and only new
// words are held off.

module sw_out_fifo
  import sw_pkg::*;
#(
    parameter int DEPTH = OUT_FIFO_DEPTH
) (
    input logic clk_i,
    // Assertions with $past sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic dp_reset_i,

    input logic      in_valid_i,
    input out_word_t in_word_i,

    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic [AXIS_USER_W-1:0] m_axis_tuser_o,
    output logic                   m_axis_tlast_o,

    output logic overflow_o
);

  `include "sw_assert.svh"

  localparam int PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W:0] ptr_t;

  out_word_t [DEPTH-1:0] entry_q;
  ptr_t write_ptr_q;
  ptr_t read_ptr_q;
  ptr_t level;
  logic lost_q;
  logic lost_d;
  logic overflow_q;

  logic empty;
  logic full;
  logic pop;
  logic arrive;
  logic push;
  logic drop;
  out_word_t stored_word;
  out_word_t head_word;

  // Occupancy
  assign level = write_ptr_q - read_ptr_q;
  assign empty = write_ptr_q == read_ptr_q;
  assign full = level[PTR_W];

  assign pop = !empty && m_axis_tready_i;
  assign arrive = in_valid_i && !dp_reset_i;
  assign push = arrive && !full;
  assign drop = arrive && full;

  // Discontinuity marking
  always_comb begin
    stored_word = in_word_i;
    stored_word.user.discontinuity = in_word_i.user.discontinuity | lost_q;
  end

  always_comb begin
    lost_d = lost_q;
    if (dp_reset_i || drop) begin
      lost_d = 1'b1;
    end else if (push) begin
      lost_d = 1'b0;
    end
  end

  // Pointers and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      lost_q      <= 1'b0;
      overflow_q  <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      lost_q     <= lost_d;
      overflow_q <= drop;
    end
  end

  // Storage is not reset because the output gating hides stale entries.
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q[PTR_W-1:0]] <= stored_word;
    end
  end

  // AXI4-Stream port
  assign head_word = empty ? '0 : entry_q[read_ptr_q[PTR_W-1:0]];

  assign m_axis_tvalid_o = !empty;
  assign m_axis_tdata_o = head_word.data;
  assign m_axis_tuser_o = head_word.user;
  assign m_axis_tlast_o = head_word.last;
  assign overflow_o = overflow_q;

  // Handshake and occupancy checks
  `SW_ASSERT(LevelInRange_A, level <= ptr_t'(DEPTH))
  `SW_ASSERT(ValidHeldUnderStall_A, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  `SW_ASSERT(PayloadHeldUnderStall_A, m_axis_tvalid_o && !m_axis_tready_i |=> $stable
                                      ({m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o}))
  `SW_ASSERT(NoEntryInSoftReset_A, dp_reset_i |-> !push)
  `SW_ASSERT(OverflowOnlyWhenFull_A, !(full && arrive) |=> !overflow_o)
  `SW_ASSERT_KNOWN(ValidKnown_A, m_axis_tvalid_o)
  `SW_ASSERT_KNOWN(PayloadKnown_A,
                   m_axis_tvalid_o ? {m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o} : '0)
  `SW_ASSERT_KNOWN(OverflowKnown_A, overflow_o)

endmodule
