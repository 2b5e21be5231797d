// Confirmation and frame errors of the framing records

module framer_confirm_prop
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   flush_i,
    input logic                   valid_i,
    input word_kind_e             kind_i,
    input lane_mask_t             match_i,
    input logic       [LEN_W-1:0] length_i,
    input frame_cfg_t             frame_i,
    input bit_index_t             probe_i
);

  `include "framer_ctrl_alone.svh"

  // Defined word kinds, short frames and a narrow window
  always_comb begin
    assume (kind_i != word_kind_e'(2'd3));
    assume (frame_i.frame_len >= 16'd24 && frame_i.frame_len <= 16'd40);
    assume (frame_i.window <= 8'd4);
  end

  // Every match within the sync length of a constant probe index
  bit_index_t probe_q;
  logic near_seen_q;
  logic near_now;

  always_ff @(posedge clk_i) begin
    probe_q <= probe_i;
  end

  always_comb begin
    if (!first_q) assume (probe_i == probe_q);
    near_now = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (word.match[lane] && word.start[lane] != probe_i &&
          $signed(word.start[lane] - probe_i) < $signed({10'd0, length_i}) &&
          $signed(probe_i - word.start[lane]) < $signed({10'd0, length_i})) begin
        near_now = 1'b1;
      end
    end
  end

  // State before the word that made this clock's record
  logic framed_q;
  logic confirmed_q;
  logic flush_q;
  logic tracking_q;
  logic aligned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framed_q <= 1'b0;
      confirmed_q <= 1'b0;
      flush_q <= 1'b0;
      tracking_q <= 1'b0;
      aligned_q <= 1'b0;
      near_seen_q <= 1'b0;
    end else begin
      near_seen_q <= !flush_i && (near_seen_q || (valid_i && near_now));
      framed_q <= framed;
      confirmed_q <= confirmed;
      flush_q <= flush_i;
      tracking_q <= valid_i && kind_i == WORD_TRACK;
      if (flush_i || lost || slip || (found && !framed_q) || (inserted && tracking_q)) begin
        aligned_q <= 1'b0;
      end else if (found && framed_q) begin
        aligned_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      // Only a sync found at d = 0 while framed hands out the first confirmed record
      assert (!record_valid || !record.confirmed || confirmed_q ||
              (framed_q && record.framed && record.found && !record.slip));

      // The status level rises with that sync and falls only with frame lock or a flush
      assert (!(confirmed && !confirmed_q) || (found && !slip && framed_q));
      assert (!(confirmed_q && !confirmed) || lost || flush_q);

      // A frame is clean only when a sync at d = 0 closes it and the flywheel was aligned.
      assert (!record_valid || !(record.slip || lost || inserted) || record.error);
      assert (!record_valid || record.error || (found && (!framed_q || aligned_q)));
      assert (!record_valid || framed_q || !found || !record.error);

      // A sync with another match within its length never closes a frame clean
      assert (!(framed_q && record_valid && record.found && !record.error &&
                record.next_start == probe_q) || !near_seen_q);
    end
  end

endmodule
