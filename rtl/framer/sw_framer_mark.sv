// Boundary records applied to the delayed words.
// Records wait in a small FIFO until the bits they describe come out of the delay line.
// Each lane is compared with the oldest record to mark it kept, dropped, last of its
// packet or first of the next one. A record retires on its first bit. Bits of a packet
// that is not confirmed and bits that the quality verdicts erase leave erased.

`include "sw_assert.svh"

module sw_framer_mark
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  logic        record_valid_i,
    input  boundary_t   record_i,
    input  logic        word_valid_i,
    input  delay_word_t word_i,
    input  lane_mask_t  verdict_erase_i,
    output mark_word_t  mark_o,
    output logic        switch_done_o
);

  localparam int RECORDS = 4;
  localparam int PTR_W = $clog2(RECORDS);

  logic [PTR_W:0] queued;
  logic pop;
  boundary_t head;
  logic head_valid;

  logic [LANES-1:0] active;
  lane_mask_t hit;
  bit_index_t [LANES-1:0] bit_index;
  lane_mask_t last;
  lane_mask_t drop;
  lane_mask_t start;
  lane_mask_t unconfirmed;
  logic confirmed_q;
  mark_word_t mark_q;
  logic done_q;

  // Record FIFO
  sw_flop_fifo #(
      .DEPTH(RECORDS),
      .WIDTH($bits(boundary_t))
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (record_valid_i),
      .data_i (record_i),
      .pop_i  (pop),
      .head_o (head),
      .valid_o(head_valid),
      .fill_o (queued)
  );

  // Lane marks
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      bit_index[lane] = word_i.index + INDEX_W'(lane);
      hit[lane] = word_valid_i && head_valid && (bit_index[lane] == head.next_start);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      active[lane] = word_valid_i && head_valid;
      for (int lower = 0; lower < lane; lower++) begin
        if (hit[lower]) active[lane] = 1'b0;
      end
      last[lane] = active[lane] && (bit_index[lane] == head.first_out - INDEX_W'(1));
      drop[lane] = active[lane]
                   && ((bit_index[lane] - head.first_out) < (head.next_start - head.first_out));
      start[lane] = active[lane] && hit[lane];
    end
  end

  assign pop = (start != '0);

  // Confirmation changes at the first bit of the new packet
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unconfirmed[lane] = !confirmed_q;
      for (int lower = 0; lower <= lane; lower++) begin
        if (start[lower]) unconfirmed[lane] = !head.confirmed;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
      done_q <= 1'b0;
      confirmed_q <= 1'b0;
    end else if (flush_i) begin
      mark_q <= '0;
      done_q <= 1'b0;
      confirmed_q <= 1'b0;
    end else begin
      if (pop) begin
        confirmed_q <= head.confirmed;
      end
      mark_q.valid <= word_valid_i;
      mark_q.data <= word_i.trans;
      mark_q.erase <= word_i.erase | verdict_erase_i | unconfirmed;
      mark_q.keep <= ~drop;
      mark_q.last <= last;
      mark_q.start <= start;
      mark_q.framed <= head.framed;
      mark_q.found <= head.found;
      mark_q.fill <= head.fill;
      mark_q.slip <= head.slip;
      mark_q.error <= head.error;
      done_q <= word_valid_i && word_i.tag.active;
    end
  end

  assign mark_o = mark_q;
  assign switch_done_o = done_q;

`ifndef SYNTHESIS
  // Lanes of an unconfirmed packet, as registered with the word
  lane_mask_t unconfirmed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unconfirmed_q <= '0;
    end else begin
      unconfirmed_q <= flush_i ? '0 : unconfirmed;
    end
  end

  `SW_ASSERT(UnconfirmedErased_A,
             !mark_o.valid || (mark_o.keep & ~mark_o.erase & unconfirmed_q) == '0)
`endif

  // A record never arrives at a full FIFO
  `SW_ASSERT(RecordNoOverflow_A, !(record_valid_i && queued == (PTR_W + 1)'(RECORDS)))
  `SW_ASSERT(DropNeverMarked_A,
             (mark_o.last & ~mark_o.keep) == '0 && (mark_o.start & ~mark_o.keep) == '0)
  `SW_ASSERT_KNOWN(MarkValidKnown_A, mark_o.valid)

endmodule
