// Framing starts only on a match without a neighbour within the sync length

module framer_neighbour_prop
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 valid_i,
    input word_kind_e           kind_i,
    input lane_mask_t           match_i,
    input logic       [LEN_W-1:0] length_i,
    input frame_cfg_t           frame_i,
    input logic                 armed_i,
    input bit_index_t           nco_index_i,
    input logic                 switch_ack_i,
    input logic                 switch_done_i,
    input bit_index_t           probe_i
);

  switch_req_t switch_req;
  logic record_valid;
  boundary_t record;
  sync_event_t sync_event;
  logic framed;
  logic found;
  logic inserted;
  logic lost;
  logic slip;

  `include "framer_words.svh"

  sw_framer_ctrl u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .word_i         (word),
      .frame_i        (frame_i),
      .copy_i         (frame_i),
      .armed_i        (armed_i),
      .pending_mode_i ('0),
      .nco_index_i    (nco_index_i),
      .switch_ack_i   (switch_ack_i),
      .switch_done_i  (switch_done_i),
      .switch_req_o   (switch_req),
      .record_valid_o (record_valid),
      .record_o       (record),
      .sync_o         (sync_event),
      .frame_locked_o (framed),
      .sync_found_o   (found),
      .sync_inserted_o(inserted),
      .frame_lost_o   (lost),
      .slip_o         (slip)
  );

  // Long frames and a constant probe
  bit_index_t probe_q;

  always_ff @(posedge clk_i) begin
    probe_q <= probe_i;
  end

  always_comb begin
    assume (frame_i.frame_len >= 16'd64);
    if (!first_q) assume (probe_i == probe_q);
  end

  // Every match within the sync length of the probe, seen since the last flush
  logic near_seen_q;
  logic framed_q;
  logic near_now;

  always_comb begin
    near_now = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (word.match[lane] && word.start[lane] != probe_i &&
          $signed(word.start[lane] - probe_i) < $signed({10'd0, length_i}) &&
          $signed(probe_i - word.start[lane]) < $signed({10'd0, length_i})) begin
        near_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_seen_q <= 1'b0;
      framed_q <= 1'b0;
    end else if (flush_i) begin
      near_seen_q <= 1'b0;
      framed_q <= 1'b0;
    end else begin
      near_seen_q <= near_seen_q || (valid_i && near_now);
      framed_q <= framed;
    end
  end

  // A framing start at the probe never had a neighbour
  always_comb begin
    if (rst_ni && !first_q) begin
      assert (!(framed && !framed_q && record_valid && record.next_start == probe_q) ||
              !near_seen_q);
    end
  end

endmodule
