// Framing state, sync events and the frame-boundary switch request.
// Each correlated word is handled in one clock: acquisition words report their first
// match, tracking words start framing, accept a sync inside the window, or pass the
// window end and insert or lose the frame. Every decision that moves a packet boundary
// leaves as a boundary record for the back of the delay line.

`include "sw_assert.svh"

module sw_framer_ctrl
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the data fields only pass by into the delay line
    input  corr_word_t  word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  frame_cfg_t  frame_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the request only needs frame_len of the copy
    input  frame_cfg_t  copy_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        armed_i,
    input  mode_t       pending_mode_i,
    input  bit_index_t  nco_index_i,
    input  logic        switch_ack_i,
    input  logic        switch_done_i,
    output switch_req_t switch_req_o,
    output logic        record_valid_o,
    output boundary_t   record_o,
    output sync_event_t sync_o,
    output logic        frame_locked_o,
    output logic        sync_found_o,
    output logic        sync_inserted_o,
    output logic        frame_lost_o,
    output logic        slip_o
);

  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_PREDICT,
    REQ_REQUEST,
    REQ_WAIT_TAG,
    REQ_WAIT_DISARM
  } req_state_e;

  // Framing state
  logic framed_q, framed_d;
  bit_index_t expect_q, expect_d;
  logic [MISS_W-1:0] misses_q, misses_d;
  logic guard_valid_q, guard_valid_d;
  bit_index_t guard_q, guard_d;
  logic have_prev_q, have_prev_d;
  bit_index_t prev_q, prev_d;

  // Registered outputs
  logic record_valid_d;
  boundary_t record_d;
  sync_event_t sync_d;
  logic found_d, inserted_d, lost_d, slip_d;
  logic record_valid_q;
  boundary_t record_q;
  sync_event_t sync_q;
  logic found_q, inserted_q, lost_q, slip_q;

  // Switch request
  req_state_e req_state_q, req_state_d;
  bit_index_t boundary_q, boundary_d;

  // Lane decisions
  logic signed [INDEX_W-1:0] offset[LANES];
  logic signed [INDEX_W:0] window;
  lane_mask_t candidate;
  lane_mask_t eligible;
  logic [LANE_W-1:0] lowest_match;
  logic [LANE_W-1:0] lowest_candidate;
  logic [LANE_W-1:0] lowest_eligible;
  logic window_passed;
  logic guard_passed;
  logic [MISS_W-1:0] misses_next;
  logic miss_lost;
  logic event_valid;
  bit_index_t event_index;
  logic signed [INDEX_W-1:0] lead;

  assign window = $signed({9'd0, frame_i.window});

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      offset[lane] = $signed(word_i.start[lane] - expect_q);
      candidate[lane] = word_i.match[lane] &&
          ($signed({offset[lane][INDEX_W-1], offset[lane]}) >= -window) &&
          ($signed({offset[lane][INDEX_W-1], offset[lane]}) <= window);
      eligible[lane] = word_i.match[lane] &&
          (!guard_valid_q || ($signed(word_i.start[lane] - guard_q) >= 0));
    end
  end

  // Lowest lane of each kind
  function automatic logic [LANE_W-1:0] lowest(lane_mask_t lanes);
    logic [LANE_W-1:0] lane_index;
    lane_index = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lanes[lane]) lane_index = LANE_W'(lane);
    end
    return lane_index;
  endfunction

  assign lowest_match = lowest(word_i.match);
  assign lowest_candidate = lowest(candidate);
  assign lowest_eligible = lowest(eligible);
  assign window_passed = $signed({offset[LANES-1][INDEX_W-1], offset[LANES-1]}) >= window;
  assign guard_passed = $signed(word_i.start[LANES-1] - guard_q) >= 0;
  assign misses_next = (misses_q == '1) ? misses_q : misses_q + 1'b1;
  assign miss_lost = (frame_i.miss_limit != '0) && (misses_next >= frame_i.miss_limit);

  // Framing rules
  always_comb begin
    framed_d = framed_q;
    expect_d = expect_q;
    misses_d = misses_q;
    guard_valid_d = guard_valid_q;
    guard_d = guard_q;
    record_valid_d = 1'b0;
    record_d = '0;
    found_d = 1'b0;
    inserted_d = 1'b0;
    lost_d = 1'b0;
    slip_d = 1'b0;
    event_valid = 1'b0;
    event_index = word_i.start[lowest_match];

    if (word_i.valid) begin
      if (guard_valid_q && guard_passed) begin
        guard_valid_d = 1'b0;
      end

      if (!word_i.track) begin
        event_valid = (word_i.match != '0);
        if (framed_q) begin
          lost_d = 1'b1;
        end
      end else if (!framed_q) begin
        if (eligible != '0) begin
          event_valid = 1'b1;
          event_index = word_i.start[lowest_eligible];
          found_d = 1'b1;
          framed_d = 1'b1;
          expect_d = word_i.start[lowest_eligible] + frame_i.frame_len;
          misses_d = '0;
          guard_valid_d = 1'b0;
          record_valid_d = 1'b1;
          record_d.first_out = word_i.start[lowest_eligible];
          record_d.next_start = word_i.start[lowest_eligible];
          record_d.framed = 1'b1;
          record_d.found = 1'b1;
        end
      end else if (candidate != '0) begin
        event_valid = 1'b1;
        event_index = word_i.start[lowest_candidate];
        found_d = 1'b1;
        expect_d = word_i.start[lowest_candidate] + frame_i.frame_len;
        misses_d = '0;
        record_valid_d = 1'b1;
        record_d.next_start = word_i.start[lowest_candidate];
        record_d.framed = 1'b1;
        record_d.found = 1'b1;
        record_d.slip = (offset[lowest_candidate] != 0);
        slip_d = record_d.slip;
        if (offset[lowest_candidate] < 0) begin
          record_d.first_out = word_i.start[lowest_candidate];
          record_d.fill = FILL_W'(-offset[lowest_candidate]);
        end else begin
          record_d.first_out = expect_q;
        end
      end else if (window_passed) begin
        misses_d = misses_next;
        if (miss_lost) begin
          lost_d = 1'b1;
        end else begin
          inserted_d = 1'b1;
          expect_d = expect_q + frame_i.frame_len;
          record_valid_d = 1'b1;
          record_d.first_out = expect_q;
          record_d.next_start = expect_q;
          record_d.framed = 1'b1;
        end
      end

      // Loss of frame lock, the open frame still ends at the expected start
      if (lost_d) begin
        framed_d = 1'b0;
        misses_d = '0;
        guard_valid_d = 1'b1;
        guard_d = expect_q + INDEX_W'(GUARD_BITS);
        record_valid_d = 1'b1;
        record_d = '0;
        record_d.first_out = expect_q;
        record_d.next_start = expect_q;
      end
    end
  end

  // Sync events
  always_comb begin
    have_prev_d = have_prev_q;
    prev_d = prev_q;
    sync_d = '0;
    if (event_valid) begin
      sync_d.valid = 1'b1;
      sync_d.index = event_index;
      sync_d.distance = event_index - prev_q;
      sync_d.first = !have_prev_q;
      have_prev_d = 1'b1;
      prev_d = event_index;
    end
  end

  // Frame-boundary switch request
  assign lead = $signed(boundary_q - nco_index_i);

  always_comb begin
    req_state_d = req_state_q;
    boundary_d  = boundary_q;
    unique case (req_state_q)
      REQ_IDLE: begin
        if (armed_i && framed_q) begin
          req_state_d = REQ_PREDICT;
          boundary_d  = expect_q;
        end
      end
      REQ_PREDICT: begin
        if (!armed_i || !framed_q) begin
          req_state_d = REQ_IDLE;
        end else if (lead >= $signed(INDEX_W'(SWITCH_LEAD_BITS))) begin
          req_state_d = REQ_REQUEST;
        end else begin
          boundary_d = boundary_q + copy_i.frame_len;
        end
      end
      REQ_REQUEST: begin
        if (!armed_i) begin
          req_state_d = REQ_IDLE;
        end else if (switch_ack_i) begin
          req_state_d = REQ_WAIT_TAG;
        end
      end
      REQ_WAIT_TAG: begin
        if (switch_done_i) begin
          req_state_d = REQ_WAIT_DISARM;
        end
      end
      REQ_WAIT_DISARM: begin
        if (!armed_i) begin
          req_state_d = REQ_IDLE;
        end
      end
      default: req_state_d = REQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framed_q <= 1'b0;
      expect_q <= '0;
      misses_q <= '0;
      guard_valid_q <= 1'b0;
      guard_q <= '0;
      have_prev_q <= 1'b0;
      prev_q <= '0;
      record_valid_q <= 1'b0;
      record_q <= '0;
      sync_q <= '0;
      found_q <= 1'b0;
      inserted_q <= 1'b0;
      lost_q <= 1'b0;
      slip_q <= 1'b0;
      req_state_q <= REQ_IDLE;
      boundary_q <= '0;
    end else if (flush_i) begin
      framed_q <= 1'b0;
      expect_q <= '0;
      misses_q <= '0;
      guard_valid_q <= 1'b0;
      guard_q <= '0;
      have_prev_q <= 1'b0;
      prev_q <= '0;
      record_valid_q <= 1'b0;
      record_q <= '0;
      sync_q <= '0;
      found_q <= 1'b0;
      inserted_q <= 1'b0;
      lost_q <= 1'b0;
      slip_q <= 1'b0;
      req_state_q <= REQ_IDLE;
      boundary_q <= '0;
    end else begin
      framed_q <= framed_d;
      expect_q <= expect_d;
      misses_q <= misses_d;
      guard_valid_q <= guard_valid_d;
      guard_q <= guard_d;
      have_prev_q <= have_prev_d;
      prev_q <= prev_d;
      record_valid_q <= record_valid_d;
      record_q <= record_d;
      sync_q <= sync_d;
      found_q <= found_d;
      inserted_q <= inserted_d;
      lost_q <= lost_d;
      slip_q <= slip_d;
      req_state_q <= req_state_d;
      boundary_q <= boundary_d;
    end
  end

  assign record_valid_o = record_valid_q;
  assign record_o = record_q;
  assign sync_o = sync_q;
  assign frame_locked_o = framed_q;
  assign sync_found_o = found_q;
  assign sync_inserted_o = inserted_q;
  assign frame_lost_o = lost_q;
  assign slip_o = slip_q;

  assign switch_req_o.valid = (req_state_q == REQ_REQUEST);
  assign switch_req_o.index = boundary_q;
  assign switch_req_o.mode = pending_mode_i;

  // Request handshake and pulses
  `SW_ASSERT(
      RequestHeldUntilAck_A,
      switch_req_o.valid && !switch_ack_i && armed_i && !flush_i |=> switch_req_o.valid && $stable
      (switch_req_o.index))
  `SW_ASSERT(OnePacketEventPerWord_A, $onehot0({found_q && !slip_q, inserted_q, lost_q, slip_q}))
  `SW_ASSERT(RecordWithBoundaryEvent_A, record_valid_q == (found_q || inserted_q || lost_q))
  `SW_ASSERT(FillOnlyOnSlip_A, !record_valid_q || record_q.fill == '0 || record_q.slip)
  `SW_ASSERT_KNOWN(RequestKnown_A, switch_req_o.valid)

endmodule
