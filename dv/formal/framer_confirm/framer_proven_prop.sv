// A frame closes without frame_error only when the flywheel proves it aligned at both ends

module framer_proven_prop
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

  // Free word kinds, so a match may come from acquisition words, with fixed frame fields
  frame_cfg_t frame_q;

  always_ff @(posedge clk_i) begin
    frame_q <= frame_i;
  end

  always_comb begin
    assume (kind_i != word_kind_e'(2'd3));
    assume (frame_i.frame_len >= 16'd24 && frame_i.frame_len <= 16'd40);
    assume (frame_i.window <= 8'd4);
    if (!first_q) assume (frame_i == frame_q);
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

  // The word that made this clock's record, the state before it, and whether the last
  // match before that word came from an acquisition word
  logic framed_q;
  logic word_acq_q;
  logic word_hold_q;
  logic match_acq_q;
  logic pending_acq_q;

  // The frame in progress: its first bit, whether its start is proven, the last sync found
  // where the flywheel expected it, and whether an acquisition word came since it opened
  logic open_q;
  bit_index_t open_start_q;
  logic open_proven_q;
  bit_index_t anchor_q;
  logic acq_since_q;

  logic word_acq;
  logic closes;
  logic clean_sync;
  logic held_insert;

  assign word_acq = valid_i && kind_i == WORD_ACQ;
  assign closes = record_valid && open_q;
  assign clean_sync = closes && found && !slip && framed_q && !word_acq_q &&
      record.first_out == record.next_start &&
      record.next_start == open_start_q + frame_q.frame_len;
  assign held_insert = closes && inserted && word_hold_q && open_proven_q &&
      record.next_start == open_start_q + frame_q.frame_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_seen_q <= 1'b0;
      framed_q <= 1'b0;
      word_acq_q <= 1'b0;
      word_hold_q <= 1'b0;
      match_acq_q <= 1'b0;
      pending_acq_q <= 1'b0;
      open_q <= 1'b0;
      open_start_q <= '0;
      open_proven_q <= 1'b0;
      anchor_q <= '0;
      acq_since_q <= 1'b0;
    end else begin
      near_seen_q <= !flush_i && (near_seen_q || (valid_i && near_now));
      framed_q <= framed;
      word_acq_q <= word_acq;
      word_hold_q <= valid_i && kind_i == WORD_HOLD;
      if (valid_i) begin
        pending_acq_q <= match_acq_q;
        if (word.match != '0) match_acq_q <= word_acq;
      end
      acq_since_q <= (record_valid ? 1'b0 : acq_since_q) || word_acq;
      if (flush_i) begin
        open_q <= 1'b0;
        open_proven_q <= 1'b0;
      end else if (record_valid) begin
        open_q <= record.framed;
        open_start_q <= record.next_start;
        open_proven_q <= clean_sync || held_insert;
        if (clean_sync) anchor_q <= record.next_start;
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      // A clean close is a sync accepted exactly one frame after a proven start
      assert (!closes || record.error || clean_sync);
      assert (!closes || record.error || open_proven_q);
      assert (!closes || record.error || !acq_since_q);

      // Neither the closing sync nor the sync that proved the start has a neighbour
      assert (!closes || record.error || !(record.next_start == probe_q && near_seen_q));
      assert (!closes || record.error || !(anchor_q == probe_q && near_seen_q));

      // A framing start, whatever words its match came from, opens an erased frame
      assert (!record_valid || !found || framed_q || !record.confirmed);

      cover (closes && !record.error);
      cover (record_valid && found && !framed_q && pending_acq_q);
    end
  end

endmodule
