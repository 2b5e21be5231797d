// A bit leaves the verdict stage unerased only when the verdict that covers it passed it

module framer_verdict_prop
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input quality_verdict_t verdict_i,
    input logic             word_valid_i,
    input bit_index_t       probe_i
);

  localparam int Depth = 4;

  bit_index_t index_q;
  lane_mask_t erase;
  lane_mask_t uncovered;

  sw_framer_verdict #(
      .DEPTH(Depth)
  ) u_verdict (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .verdict_i   (verdict_i),
      .word_valid_i(word_valid_i),
      .word_index_i(index_q),
      .erase_o     (erase),
      .uncovered_o (uncovered)
  );

  // Start in reset, keep the probe constant
  logic first_q = 1'b1;
  bit_index_t probe_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    probe_q <= probe_i;
  end

  // Verdicts in bit order, within 1024 bits of the back as the delay line keeps them, and
  // never more than the queue holds
  logic any_q;
  bit_index_t prev_last_q;
  logic [2:0] waiting_q;
  logic push;
  logic pop;

  assign push = verdict_i.valid && !flush_i;
  assign pop = u_verdict.pop;

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (probe_i == probe_q);
    if (push && any_q) assume ($signed(verdict_i.last - prev_last_q) > 0);
    if (push) assume ($signed(verdict_i.last - index_q) <= 16'sd1024);
    if (push) assume ($signed(verdict_i.last - index_q) >= -16'sd1024);
    if (push && !pop) assume (waiting_q < 3'(Depth));
  end

  // The verdict that covers the probe, by the page's rule
  logic cover_valid_q;
  logic cover_erase_q;
  logic takes_probe;

  assign takes_probe = push && !cover_valid_q &&
      (!any_q || $signed(probe_q - prev_last_q) > 0) && $signed(verdict_i.last - probe_q) >= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      any_q <= 1'b0;
      prev_last_q <= '0;
      waiting_q <= '0;
      cover_valid_q <= 1'b0;
      cover_erase_q <= 1'b0;
    end else begin
      if (word_valid_i) index_q <= index_q + INDEX_W'(LANES);
      if (flush_i) begin
        any_q <= 1'b0;
        waiting_q <= '0;
        cover_valid_q <= 1'b0;
      end else begin
        waiting_q <= waiting_q + 3'(push) - 3'(pop);
        if (push) begin
          any_q <= 1'b1;
          prev_last_q <= verdict_i.last;
        end
        if (takes_probe) begin
          cover_valid_q <= 1'b1;
          cover_erase_q <= verdict_i.erase;
        end
      end
    end
  end

  // The probe's lane in the word at the back
  logic probe_here;
  logic [1:0] probe_lane;
  bit_index_t probe_offset;

  assign probe_offset = probe_q - index_q;
  assign probe_lane = probe_offset[1:0];
  assign probe_here = word_valid_i && probe_offset < INDEX_W'(LANES);

  always_comb begin
    if (rst_ni && !first_q) begin
      assert (!probe_here || erase[probe_lane] || (cover_valid_q && !cover_erase_q));
      assert (!probe_here || uncovered[probe_lane] || cover_valid_q);
    end
  end

endmodule
