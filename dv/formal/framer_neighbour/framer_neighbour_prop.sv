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

  corr_word_t word;
  switch_req_t switch_req;
  logic record_valid;
  boundary_t record;
  sync_event_t sync_event;
  logic framed;
  logic found;
  logic inserted;
  logic lost;
  logic slip;

  // Correlator words with consecutive indices, the run detector off
  bit_index_t index_q;

  always_comb begin
    word = '0;
    word.valid = valid_i;
    word.index = index_q;
    word.kind = kind_i;
    word.match = valid_i ? match_i : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      word.length[lane] = length_i;
      word.start[lane] = index_q + INDEX_W'(lane) + INDEX_W'(1) - INDEX_W'(length_i);
    end
  end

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

  // Start in reset, keep the sync length and the probe constant
  logic first_q = 1'b1;
  logic [LEN_W-1:0] length_q;
  bit_index_t probe_q;

  always_ff @(posedge clk_i) begin
    first_q  <= 1'b0;
    length_q <= length_i;
    probe_q  <= probe_i;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (length_i >= LEN_W'(4) && length_i <= LEN_W'(8));
    assume (frame_i.frame_len >= 16'd64);
    if (!first_q) assume (length_i == length_q && probe_i == probe_q);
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
      index_q <= '0;
      near_seen_q <= 1'b0;
      framed_q <= 1'b0;
    end else if (flush_i) begin
      index_q <= '0;
      near_seen_q <= 1'b0;
      framed_q <= 1'b0;
    end else begin
      if (valid_i) index_q <= index_q + INDEX_W'(LANES);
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
