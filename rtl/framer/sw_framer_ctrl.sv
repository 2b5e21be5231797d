// Framing state, sync events and the frame-boundary switch request.
// Each correlated word is handled in one clock. The last match of a word waits as the
// pending match until no other match can lie within its own length, and only a match
// without such a neighbour gives an acquisition event or starts framing. Framed tracking
// words accept a slip inside the window at once, hold a sync at the expected start the
// same way until its neighbours are known, or pass the window end and insert or lose the
// frame. Holding words hold a sync at the expected start too, but take no slip and
// otherwise keep the flywheel turning. Every decision that moves a packet boundary leaves
// as a boundary record for the back of the delay line.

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
    output logic        frame_confirmed_o,
    output logic        sync_found_o,
    output logic        sync_inserted_o,
    output logic        frame_lost_o,
    output logic        slip_o
);

  ctrl_state_t state_q;
  ctrl_state_t state_d;

  // Framing state
  logic framed_d;
  logic confirmed_d;
  logic aligned_d;
  bit_index_t expected_d;
  logic [MISS_W-1:0] misses_d;
  logic guard_valid_d;
  bit_index_t guard_d;
  logic have_prev_d;
  bit_index_t prev_d;

  // Pending match and the last match of any stream
  logic pend_valid_d;
  bit_index_t pend_start_d;
  logic [LEN_W-1:0] pend_len_d;
  pend_kind_e pend_kind_d;
  logic pend_near_d;
  logic pend_eligible_d;
  logic last_valid_d;
  bit_index_t last_d;

  // Sync at d = 0 held until its neighbours are known
  logic held_d;
  logic held_near_d;
  logic [LEN_W-1:0] held_len_d;

  // Registered outputs
  logic record_valid_d;
  boundary_t record_d;
  sync_event_t sync_d;
  logic found_d, inserted_d, lost_d, slip_d;

  // Switch request
  req_state_e req_state_d;
  bit_index_t boundary_d;

  // Lane decisions
  logic signed [INDEX_W-1:0] offset[LANES];
  logic signed [INDEX_W:0] window;
  lane_mask_t candidate;
  logic [LANE_W-1:0] lowest_candidate;
  logic zero_candidate;
  lane_mask_t lane_near;
  logic signed [INDEX_W-1:0] near_limit;
  logic signed [INDEX_W-1:0] pair_gap;
  logic zero_near;
  logic signed [INDEX_W-1:0] held_gap;
  logic signed [INDEX_W-1:0] held_age;
  logic held_resolve;
  logic held_ambiguous;

  // Match stream and neighbours
  logic acq_rules;
  logic tracking;
  logic holding;
  lane_mask_t stream;
  bit_index_t [LANES-1:0] stream_start;
  logic [LANE_W-1:0] first_lane;
  logic [LANE_W-1:0] last_lane;
  logic [LANE_W-1:0] before_last_lane;
  logic stream_any;
  logic stream_many;
  logic first_near;
  logic resolve;
  logic new_near;
  logic act;
  logic report_event;
  logic frame_start;
  bit_index_t before_last;
  logic signed [INDEX_W-1:0] pend_age;
  logic signed [INDEX_W-1:0] first_gap;
  logic signed [INDEX_W-1:0] last_gap;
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
      offset[lane] = $signed(word_i.start[lane] - state_q.expected);
      candidate[lane] = word_i.match[lane] &&
          ($signed({offset[lane][INDEX_W-1], offset[lane]}) >= -window) &&
          ($signed({offset[lane][INDEX_W-1], offset[lane]}) <= window);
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

  // Highest lane of a set
  function automatic logic [LANE_W-1:0] highest(lane_mask_t lanes);
    logic [LANE_W-1:0] lane_index;
    lane_index = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane]) lane_index = LANE_W'(lane);
    end
    return lane_index;
  endfunction

  assign lowest_candidate = lowest(candidate);
  assign zero_candidate = (candidate != '0) && (offset[lowest_candidate] == '0);

  // Match stream, the run detector in acquisition when it is on
  assign tracking = word_i.kind == WORD_TRACK;
  assign holding = word_i.kind == WORD_HOLD;
  assign acq_rules = (word_i.kind == WORD_ACQ) || (holding && !state_q.framed);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (acq_rules && word_i.run_on[lane]) begin
        stream[lane] = word_i.run_match[lane];
        stream_start[lane] = word_i.run_start[lane];
      end else begin
        stream[lane] = word_i.match[lane];
        stream_start[lane] = word_i.start[lane];
      end
    end
  end

  assign first_lane = lowest(stream);
  assign last_lane = highest(stream);
  assign before_last_lane = highest(stream & ~(lane_mask_t'(1) << last_lane));
  assign stream_any = word_i.valid && (stream != '0);
  assign stream_many = stream_any && ((stream & (stream - lane_mask_t'(1))) != '0);

  // Neighbours and resolution of the pending match
  assign pend_age = $signed((word_i.index + INDEX_W'(LANES - 1)) - state_q.pend_start);
  assign first_gap = $signed(stream_start[first_lane] - state_q.pend_start);
  assign first_near = state_q.pend_valid && stream_any && (first_gap < $signed(
      {10'd0, state_q.pend_len}
  ));
  assign resolve = state_q.pend_valid && word_i.valid && (stream_any || (pend_age >= $signed(
      {9'd0, state_q.pend_len, 1'b0}
  ) - 16'sd2));
  assign act = resolve && !(state_q.pend_near || first_near);
  assign report_event = act && (state_q.pend_kind == PEND_REPORT);
  // A match from acquisition words starts framing too when it resolves in a tracking word.
  // Its frame stays unconfirmed and flagged, so its bits never count as proof.
  assign frame_start = act && (state_q.pend_kind != PEND_NONE) && tracking && !state_q.framed &&
      state_q.pend_eligible;

  assign before_last = stream_many ? stream_start[before_last_lane] : state_q.last;
  assign last_gap = $signed(stream_start[last_lane] - before_last);
  assign new_near = (stream_many || state_q.last_valid) && (last_gap < $signed(
      {10'd0, word_i.length[last_lane]}
  ));

  always_comb begin
    pend_valid_d = state_q.pend_valid;
    pend_start_d = state_q.pend_start;
    pend_len_d = state_q.pend_len;
    pend_kind_d = state_q.pend_kind;
    pend_near_d = state_q.pend_near || first_near;
    pend_eligible_d = state_q.pend_eligible;
    last_valid_d = state_q.last_valid;
    last_d = state_q.last;
    if (resolve) begin
      pend_valid_d = 1'b0;
    end
    if (stream_any) begin
      pend_valid_d = 1'b1;
      pend_start_d = stream_start[last_lane];
      pend_len_d = word_i.length[last_lane];
      pend_near_d = new_near;
      // A match in the word that loses frame lock predates the new guard, so it never frames
      pend_eligible_d = !state_q.framed &&
          (!state_q.guard_valid || ($signed(stream_start[last_lane] - state_q.guard) >= 0));
      if (acq_rules) begin
        pend_kind_d = PEND_REPORT;
      end else if (tracking && !state_q.framed) begin
        pend_kind_d = PEND_FRAME;
      end else begin
        pend_kind_d = PEND_NONE;
      end
      last_valid_d = 1'b1;
      last_d = stream_start[last_lane];
    end
  end

  // Neighbours of every lane in its own word and before it, for a candidate at d = 0
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      near_limit = $signed({10'd0, word_i.length[lane]});
      lane_near[lane] = state_q.last_valid &&
          ($signed(word_i.start[lane] - state_q.last) < near_limit);
      for (int other = 0; other < LANES; other++) begin
        if (other < lane) begin
          pair_gap = $signed(word_i.start[lane] - word_i.start[other]);
        end else begin
          pair_gap = $signed(word_i.start[other] - word_i.start[lane]);
        end
        if (other != lane && word_i.match[other] && pair_gap < near_limit) begin
          lane_near[lane] = 1'b1;
        end
      end
    end
  end

  assign zero_near = lane_near[lowest_candidate];

  assign held_gap = $signed(stream_start[first_lane] - state_q.expected);
  assign held_age = $signed((word_i.index + INDEX_W'(LANES - 1)) - state_q.expected);
  assign held_resolve = state_q.held && word_i.valid && (stream_any || (held_age >= $signed(
      {9'd0, state_q.held_len, 1'b0}
  ) - 16'sd2));
  assign held_ambiguous = state_q.held_near || (stream_any && (held_gap < $signed(
      {10'd0, state_q.held_len}
  )));

  assign window_passed = $signed({offset[LANES-1][INDEX_W-1], offset[LANES-1]}) >= window;
  assign guard_passed = $signed(word_i.start[LANES-1] - state_q.guard) >= 0;
  assign misses_next = (state_q.misses == '1) ? state_q.misses : state_q.misses + 1'b1;
  assign miss_lost = (frame_i.miss_limit != '0) && (misses_next >= frame_i.miss_limit);

  // Framing rules
  always_comb begin
    framed_d = state_q.framed;
    confirmed_d = state_q.confirmed;
    aligned_d = state_q.aligned;
    expected_d = state_q.expected;
    misses_d = state_q.misses;
    guard_valid_d = state_q.guard_valid;
    guard_d = state_q.guard;
    held_d = state_q.held;
    held_near_d = state_q.held_near;
    held_len_d = state_q.held_len;
    record_valid_d = 1'b0;
    record_d = '0;
    found_d = 1'b0;
    inserted_d = 1'b0;
    lost_d = 1'b0;
    slip_d = 1'b0;
    event_valid = 1'b0;
    event_index = state_q.pend_start;

    if (word_i.valid) begin
      if (state_q.guard_valid && guard_passed) begin
        guard_valid_d = 1'b0;
      end

      if (word_i.kind == WORD_ACQ) begin
        event_valid = report_event;
        if (state_q.framed) begin
          lost_d = 1'b1;
        end
      end else if (!state_q.framed) begin
        event_valid = report_event || frame_start;
        if (frame_start) begin
          found_d = 1'b1;
          framed_d = 1'b1;
          aligned_d = 1'b0;
          expected_d = state_q.pend_start + frame_i.frame_len;
          misses_d = '0;
          guard_valid_d = 1'b0;
          record_valid_d = 1'b1;
          record_d.first_out = state_q.pend_start;
          record_d.next_start = state_q.pend_start;
          record_d.framed = 1'b1;
          record_d.found = 1'b1;
          record_d.confirmed = state_q.confirmed;
        end
      end else if (state_q.held) begin
        // Held sync at d = 0, accepted once no neighbour can follow it
        held_near_d = held_ambiguous;
        if (held_resolve) begin
          held_d = 1'b0;
          event_valid = 1'b1;
          event_index = state_q.expected;
          found_d = 1'b1;
          expected_d = state_q.expected + frame_i.frame_len;
          misses_d = '0;
          aligned_d = !held_ambiguous;
          if (!held_ambiguous) begin
            confirmed_d = 1'b1;
          end
          record_valid_d = 1'b1;
          record_d.first_out = state_q.expected;
          record_d.next_start = state_q.expected;
          record_d.framed = 1'b1;
          record_d.found = 1'b1;
          record_d.error = held_ambiguous || !state_q.aligned;
          record_d.confirmed = confirmed_d;
        end
      end else if (zero_candidate) begin
        // Holding words too. The loop can hold a few words of clean bits before a defect,
        // and a sync found there proves the flywheel position.
        held_d = 1'b1;
        held_near_d = zero_near;
        held_len_d = word_i.length[lowest_candidate];
      end else if (holding) begin
        // Flywheel only, the bits of a defect take no slip and count no miss. The closed
        // frame is flagged, because its bits before the defect were never judged.
        if (window_passed) begin
          inserted_d = 1'b1;
          expected_d = state_q.expected + frame_i.frame_len;
          record_valid_d = 1'b1;
          record_d.first_out = state_q.expected;
          record_d.next_start = state_q.expected;
          record_d.framed = 1'b1;
          record_d.error = 1'b1;
          record_d.confirmed = state_q.confirmed;
        end
      end else if (candidate != '0) begin
        event_valid = 1'b1;
        event_index = word_i.start[lowest_candidate];
        found_d = 1'b1;
        expected_d = word_i.start[lowest_candidate] + frame_i.frame_len;
        misses_d = '0;
        aligned_d = 1'b0;
        record_valid_d = 1'b1;
        record_d.next_start = word_i.start[lowest_candidate];
        record_d.framed = 1'b1;
        record_d.found = 1'b1;
        record_d.slip = 1'b1;
        record_d.error = 1'b1;
        record_d.confirmed = state_q.confirmed;
        slip_d = 1'b1;
        if (offset[lowest_candidate] < 0) begin
          record_d.first_out = word_i.start[lowest_candidate];
          record_d.fill = FILL_W'(-offset[lowest_candidate]);
        end else begin
          record_d.first_out = state_q.expected;
        end
      end else if (window_passed) begin
        misses_d = misses_next;
        if (miss_lost) begin
          lost_d = 1'b1;
        end else begin
          inserted_d = 1'b1;
          aligned_d = 1'b0;
          expected_d = state_q.expected + frame_i.frame_len;
          record_valid_d = 1'b1;
          record_d.first_out = state_q.expected;
          record_d.next_start = state_q.expected;
          record_d.framed = 1'b1;
          record_d.error = 1'b1;
          record_d.confirmed = state_q.confirmed;
        end
      end

      // Loss of frame lock, the open frame still ends at the expected start
      if (lost_d) begin
        framed_d = 1'b0;
        confirmed_d = 1'b0;
        aligned_d = 1'b0;
        held_d = 1'b0;
        misses_d = '0;
        guard_valid_d = 1'b1;
        guard_d = state_q.expected + INDEX_W'(GUARD_BITS);
        record_valid_d = 1'b1;
        record_d = '0;
        record_d.first_out = state_q.expected;
        record_d.next_start = state_q.expected;
        record_d.error = 1'b1;
      end
    end
  end

  // Sync events
  always_comb begin
    have_prev_d = state_q.have_prev;
    prev_d = state_q.prev;
    sync_d = '0;
    if (event_valid) begin
      sync_d.valid = 1'b1;
      sync_d.index = event_index;
      sync_d.distance = event_index - state_q.prev;
      sync_d.first = !state_q.have_prev;
      have_prev_d = 1'b1;
      prev_d = event_index;
    end
  end

  // Frame-boundary switch request
  assign lead = $signed(state_q.boundary - nco_index_i);

  always_comb begin
    req_state_d = state_q.req_state;
    boundary_d  = state_q.boundary;
    unique case (state_q.req_state)
      REQ_IDLE: begin
        if (armed_i && state_q.framed) begin
          req_state_d = REQ_PREDICT;
          boundary_d  = state_q.expected;
        end
      end
      REQ_PREDICT: begin
        if (!armed_i || !state_q.framed) begin
          req_state_d = REQ_IDLE;
        end else if (lead >= $signed(INDEX_W'(SWITCH_LEAD_BITS))) begin
          req_state_d = REQ_REQUEST;
        end else begin
          boundary_d = state_q.boundary + copy_i.frame_len;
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

  // Next state
  assign state_d = '{
          framed: framed_d,
          confirmed: confirmed_d,
          aligned: aligned_d,
          expected: expected_d,
          misses: misses_d,
          guard_valid: guard_valid_d,
          guard: guard_d,
          have_prev: have_prev_d,
          prev: prev_d,
          pend_valid: pend_valid_d,
          pend_start: pend_start_d,
          pend_len: pend_len_d,
          pend_kind: pend_kind_d,
          pend_near: pend_near_d,
          pend_eligible: pend_eligible_d,
          last_valid: last_valid_d,
          last: last_d,
          held: held_d,
          held_near: held_near_d,
          held_len: held_len_d,
          record_valid: record_valid_d,
          record: record_d,
          sync: sync_d,
          found: found_d,
          inserted: inserted_d,
          lost: lost_d,
          slip: slip_d,
          req_state: req_state_d,
          boundary: boundary_d
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CTRL_STATE_RESET;
    end else if (flush_i) begin
      state_q <= CTRL_STATE_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  assign record_valid_o = state_q.record_valid;
  assign record_o = state_q.record;
  assign sync_o = state_q.sync;
  assign frame_locked_o = state_q.framed;
  assign frame_confirmed_o = state_q.framed && state_q.confirmed;
  assign sync_found_o = state_q.found;
  assign sync_inserted_o = state_q.inserted;
  assign frame_lost_o = state_q.lost;
  assign slip_o = state_q.slip;

  assign switch_req_o.valid = (state_q.req_state == REQ_REQUEST);
  assign switch_req_o.index = state_q.boundary;
  assign switch_req_o.mode = pending_mode_i;

  // Request handshake and pulses
  `SW_ASSERT(
      RequestHeldUntilAck_A,
      switch_req_o.valid && !switch_ack_i && armed_i && !flush_i |=> switch_req_o.valid && $stable
      (switch_req_o.index))
  `SW_ASSERT(OnePacketEventPerWord_A, $onehot0({state_q.found && !state_q.slip, state_q.inserted,
                                                state_q.lost, state_q.slip}))
  `SW_ASSERT(RecordWithBoundaryEvent_A,
             state_q.record_valid == (state_q.found || state_q.inserted || state_q.lost))
  `SW_ASSERT(FillOnlyOnSlip_A,
             !state_q.record_valid || state_q.record.fill == '0 || state_q.record.slip)
  `SW_ASSERT_KNOWN(RequestKnown_A, switch_req_o.valid)

  // Framing starts only on a resolved match without a neighbour
  `SW_ASSERT(
      FrameStartResolved_A,
      found_d && !state_q.framed |-> resolve && !state_q.pend_near && !first_near && state_q.pend_kind != PEND_NONE)
  `SW_ASSERT(
      NoBoundaryInHoldButInsert_A,
      word_i.valid && holding && state_q.framed && !state_q.held |-> !found_d && !lost_d && !slip_d)
  // A held sync accepted in a holding word clears the miss count like any accepted sync
  `SW_ASSERT(
      HoldKeepsMisses_A,
      word_i.valid && holding && state_q.framed |-> misses_d == ((state_q.held && held_resolve) ? '0 : state_q.misses))
  // Confirmation and frame errors
  `SW_ASSERT(
      ConfirmOnlyOnSync_A,
      !state_q.confirmed && confirmed_d |-> word_i.valid && state_q.framed && held_resolve && !held_ambiguous)
  `SW_ASSERT(ConfirmedOnlyFramed_A, state_q.confirmed |-> state_q.framed)
  `SW_ASSERT(
      RecordConfirmFollowsState_A,
      state_q.record_valid |-> state_q.record.confirmed == (state_q.framed && state_q.confirmed))
  `SW_ASSERT(AlignedOnlyConfirmed_A, state_q.aligned |-> state_q.confirmed)
  `SW_ASSERT(
      ErrorByRecordTable_A,
      record_valid_d |-> record_d.error == (record_d.slip || lost_d || inserted_d || (found_d && state_q.framed && (!state_q.aligned || held_ambiguous))))
  `SW_ASSERT(HeldOnlyFramed_A, state_q.held |-> state_q.framed)
  // A clean close needs a sync at d = 0 one frame after a start the flywheel proved
  `SW_ASSERT(
      CleanCloseProven_A,
      record_valid_d && state_q.framed && !record_d.error |-> held_resolve && !held_ambiguous && state_q.aligned && record_d.next_start == state_q.expected)
  `SW_ASSERT(
      AlignedOnlyByCleanSync_A,
      aligned_d && !(state_q.aligned && !record_valid_d) |-> (held_resolve && !held_ambiguous) || (inserted_d && holding && state_q.aligned))
  `SW_ASSERT(
      FlywheelByFrameLen_A,
      state_q.framed && framed_d && record_valid_d |-> expected_d == record_d.next_start + frame_i.frame_len)
  `SW_ASSERT(AcqWordLosesFrame_A,
             word_i.valid && word_i.kind == WORD_ACQ && state_q.framed |-> lost_d)
  `SW_ASSERT(FrameStartUnproven_A, found_d && !state_q.framed |-> !aligned_d && !record_d.confirmed)
  `SW_ASSERT(OneEventSource_A, !(report_event && (candidate != '0) && tracking && state_q.framed))

endmodule
