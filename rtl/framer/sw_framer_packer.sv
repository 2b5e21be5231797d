// Output packer: marked bits in, 32-bit words out.
// Kept bits wait in a 64-bit queue. Each clock the word former takes up to the next 32
// bits, stopping after the last bit of a packet, or adds fill bits to a closing frame,
// and emits at most one word. A packet always starts at bit 0 of a word.

`include "sw_assert.svh"

module sw_framer_packer
  import sw_pkg::*;
  import sw_framer_pkg::*;
#(
    // Smaller words and queue only serve the proof
    parameter int WORD_BITS  = AXIS_DATA_W,
    parameter int QUEUE_BITS = 64
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  mark_word_t                   mark_i,
    output logic                         out_valid_o,
    output out_word_t                    out_word_o,
    // Fill positions of the emitted word and bits held inside, used by the proof
    output logic       [AXIS_DATA_W-1:0] out_fill_o,
    output logic       [            7:0] held_o
);

  localparam int QCOUNT_W = $clog2(QUEUE_BITS + 1);
  localparam int ENTRY_W = QCOUNT_W + 3;
  localparam int POS_W = $clog2(WORD_BITS + 1);
  localparam int CLOSES = 4;
  localparam int CPTR_W = $clog2(CLOSES);

  typedef struct packed {
    logic data;
    logic erase;
    logic last;
    logic start;
    logic framed;
    logic found;
  } entry_t;

  typedef struct packed {
    logic [FILL_W-1:0] fill;
    logic              slip;
    logic              error;
  } close_t;

  // Registers of the queue, the word former and the output
  typedef struct packed {
    entry_t [QUEUE_BITS-1:0] entries;
    logic [QCOUNT_W-1:0] count;
    logic [WORD_BITS-1:0] word_data;
    logic [WORD_BITS-1:0] word_erase;
    logic [WORD_BITS-1:0] word_fill;
    logic [POS_W-1:0] pos;
    logic [FILL_W-1:0] fill_left;
    logic fill_slip;
    logic fill_error;
    logic framed;
    logic found;
    logic first;
    logic disc;
    logic out_valid;
    out_word_t out_word;
    logic [AXIS_DATA_W-1:0] out_fill;
  } packer_state_t;

  localparam packer_state_t PACKER_RESET = '{
      entries: '0,
      count: '0,
      word_data: '0,
      word_erase: '0,
      word_fill: '0,
      pos: '0,
      fill_left: '0,
      fill_slip: 1'b0,
      fill_error: 1'b0,
      framed: 1'b0,
      found: 1'b0,
      first: 1'b1,
      disc: 1'b0,
      out_valid: 1'b0,
      out_word: '0,
      out_fill: '0
  };

  packer_state_t state_q;
  packer_state_t state_d;

  // Bit queue, entry 0 oldest
  entry_t [QUEUE_BITS-1:0] queue_d;
  logic [QCOUNT_W-1:0] count_d;

  // Closing info of packets in the queue
  close_t close_in;
  logic [CPTR_W:0] close_used;
  logic close_valid;
  logic close_push;
  logic close_pop;
  close_t close_head;

  // Word under construction
  logic [WORD_BITS-1:0] built_data;
  logic [WORD_BITS-1:0] built_erase;
  logic [WORD_BITS-1:0] built_fill;
  logic [POS_W-1:0] pos_d;
  logic [FILL_W-1:0] fill_left_d;
  logic fill_slip_d;
  logic fill_error_d;
  logic framed_d;
  logic found_d;
  logic first_d;

  // Emitted word
  logic emit;
  logic emit_last;
  logic emit_slip;
  logic emit_error;
  logic [POS_W-1:0] emit_count;
  out_word_t emit_word;

  // Incoming kept bits, packed to the front
  entry_t [LANES-1:0] incoming;
  logic [2:0] incoming_count;

  // Former decisions
  logic [POS_W-1:0] room;
  logic [QCOUNT_W-1:0] take;
  logic [QCOUNT_W-1:0] last_stop;
  logic [QCOUNT_W-1:0] start_stop;
  logic cut;
  logic took_last;
  logic [FILL_W-1:0] fill_now;
  entry_t [QUEUE_BITS-1:0] shifted;
  entry_t [QUEUE_BITS-1:0] incoming_vector;
  logic [WORD_BITS-1:0] head_data;
  logic [WORD_BITS-1:0] head_erase;
  logic [WORD_BITS-1:0] take_mask;
  logic [WORD_BITS-1:0] fill_mask;

  always_comb begin
    incoming = '0;
    incoming_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (mark_i.valid && mark_i.keep[lane]) begin
        incoming[incoming_count].data = mark_i.data[lane];
        incoming[incoming_count].erase = mark_i.erase[lane];
        incoming[incoming_count].last = mark_i.last[lane];
        incoming[incoming_count].start = mark_i.start[lane];
        incoming[incoming_count].framed = mark_i.framed;
        incoming[incoming_count].found = mark_i.found;
        incoming_count = incoming_count + 3'd1;
      end
    end
  end

  // Close FIFO
  assign close_push = mark_i.valid && ((mark_i.last & mark_i.keep) != '0);
  assign close_in = '{fill: mark_i.fill, slip: mark_i.slip, error: mark_i.error};

  sw_flop_fifo #(
      .DEPTH(CLOSES),
      .WIDTH($bits(close_t))
  ) u_closes (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (close_push),
      .data_i (close_in),
      .pop_i  (close_pop),
      .head_o (close_head),
      .valid_o(close_valid),
      .fill_o (close_used)
  );

  // Where the next take must stop
  always_comb begin
    last_stop  = QCOUNT_W'(QUEUE_BITS);
    start_stop = QCOUNT_W'(QUEUE_BITS);
    for (int bit_pos = WORD_BITS - 1; bit_pos >= 0; bit_pos--) begin
      if (QCOUNT_W'(bit_pos) < state_q.count && state_q.entries[bit_pos].last) begin
        last_stop = QCOUNT_W'(bit_pos + 1);
      end
      if (bit_pos > 0 && QCOUNT_W'(bit_pos) < state_q.count && state_q.entries[bit_pos].start) begin
        start_stop = QCOUNT_W'(bit_pos);
      end
    end
  end

  assign room = POS_W'(WORD_BITS) - state_q.pos;
  assign cut = (state_q.fill_left == '0) && (state_q.count != '0) && state_q.entries[0].start &&
      (state_q.pos != '0);

  always_comb begin
    take = state_q.count;
    if (QCOUNT_W'(room) < take) take = QCOUNT_W'(room);
    if (last_stop < take) take = last_stop;
    if (start_stop < take) take = start_stop;
    if (state_q.fill_left != '0 || cut) take = '0;
  end

  assign took_last = (take != '0) && (take == last_stop);
  assign close_pop = took_last;
  assign fill_now  = (state_q.fill_left < FILL_W'(room)) ? state_q.fill_left : FILL_W'(room);

  // Head of the queue and the masks placed at the word position
  always_comb begin
    for (int bit_pos = 0; bit_pos < WORD_BITS; bit_pos++) begin
      head_data[bit_pos]  = state_q.entries[bit_pos].data;
      head_erase[bit_pos] = state_q.entries[bit_pos].erase;
    end
  end

  assign take_mask = ~({WORD_BITS{1'b1}} << take);
  assign fill_mask = ~({WORD_BITS{1'b1}} << fill_now) << state_q.pos;

  // Word former
  always_comb begin
    built_data = state_q.word_data;
    built_erase = state_q.word_erase;
    built_fill = state_q.word_fill;
    pos_d = state_q.pos;
    fill_left_d = state_q.fill_left;
    fill_slip_d = state_q.fill_slip;
    fill_error_d = state_q.fill_error;
    framed_d = state_q.framed;
    found_d = state_q.found;
    first_d = state_q.first;
    emit = 1'b0;
    emit_last = 1'b0;
    emit_slip = 1'b0;
    emit_error = 1'b0;
    emit_count = POS_W'(WORD_BITS);

    if (state_q.fill_left != '0) begin
      built_erase = state_q.word_erase | fill_mask;
      built_fill = state_q.word_fill | fill_mask;
      pos_d = state_q.pos + POS_W'(fill_now);
      fill_left_d = state_q.fill_left - fill_now;
      emit = 1'b1;
      if (fill_left_d == '0) begin
        emit_last  = 1'b1;
        emit_slip  = state_q.fill_slip;
        emit_error = state_q.fill_error;
        emit_count = pos_d;
      end
    end else if (cut) begin
      // A packet that lost its last mark closes where the next one starts
      emit = 1'b1;
      emit_last = 1'b1;
      emit_count = state_q.pos;
    end else begin
      if (take != '0 && state_q.entries[0].start) begin
        framed_d = state_q.entries[0].framed;
        found_d  = state_q.entries[0].found;
        first_d  = 1'b1;
      end
      built_data = state_q.word_data | ((head_data & take_mask) << state_q.pos);
      built_erase = state_q.word_erase | ((head_erase & take_mask) << state_q.pos);
      pos_d = state_q.pos + POS_W'(take);
      if (took_last && close_head.fill == '0) begin
        emit = 1'b1;
        emit_last = 1'b1;
        emit_slip = close_head.slip;
        emit_error = close_head.error;
        emit_count = pos_d;
      end else begin
        if (took_last) begin
          fill_left_d  = close_head.fill;
          fill_slip_d  = close_head.slip;
          fill_error_d = close_head.error;
        end
        emit = (pos_d == POS_W'(WORD_BITS));
      end
    end
  end

  // Word leaving this clock
  always_comb begin
    emit_word = '0;
    emit_word.data = AXIS_DATA_W'(built_data);
    emit_word.user.erase = AXIS_DATA_W'(built_erase);
    emit_word.user.frame_start = framed_d && first_d;
    emit_word.user.sync_found = framed_d && first_d && found_d;
    emit_word.user.slip = emit_slip;
    emit_word.user.frame_error = emit_error;
    emit_word.user.discontinuity = state_q.disc;
    emit_word.user.count = COUNT_W'(emit_count);
    emit_word.last = emit_last;
  end

  // Queue update: take from the front, append behind what is left. Entries at and above
  // state_q.count are always zero, so the new bits can be ORed in.
  always_comb begin
    incoming_vector = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      incoming_vector[lane] = incoming[lane];
    end
    shifted = state_q.entries >> ENTRY_W'({take, 2'b00} + {take, 1'b0});
    count_d = state_q.count - take;
    queue_d = shifted | (incoming_vector << ENTRY_W'({count_d, 2'b00} + {count_d, 1'b0}));
    count_d = count_d + QCOUNT_W'(incoming_count);
  end

  // Next state
  assign state_d = '{
          entries: queue_d,
          count: count_d,
          word_data: emit ? '0 : built_data,
          word_erase: emit ? '0 : built_erase,
          word_fill: emit ? '0 : built_fill,
          pos: emit ? '0 : pos_d,
          fill_left: fill_left_d,
          fill_slip: fill_slip_d,
          fill_error: fill_error_d,
          framed: framed_d,
          found: found_d,
          first: emit ? 1'b0 : first_d,
          disc: emit ? 1'b0 : state_q.disc,
          out_valid: emit,
          out_word: emit ? emit_word : '0,
          out_fill: emit ? AXIS_DATA_W'(built_fill) : '0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PACKER_RESET;
    end else if (flush_i) begin
      // Only a flush marks the next word as a discontinuity, a reset does not
      state_q <= PACKER_RESET;
      state_q.disc <= 1'b1;
    end else begin
      state_q <= state_d;
    end
  end

  assign out_valid_o = state_q.out_valid;
  assign out_word_o = state_q.out_word;
  assign out_fill_o = state_q.out_fill;
  assign held_o = 8'(state_q.count) + 8'(state_q.pos) - 8'($countones(state_q.word_fill));

`ifndef SYNTHESIS
  // Kept bits in against real bits out, with what is still held
  logic [31:0] kept_total_q;
  logic [31:0] real_out_q;
  logic [31:0] real_emit;

  assign real_emit = emit ? 32'(emit_count) - 32'($countones(built_fill)) : 32'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_total_q <= '0;
      real_out_q   <= '0;
    end else if (flush_i) begin
      kept_total_q <= '0;
      real_out_q   <= '0;
    end else begin
      kept_total_q <= kept_total_q + 32'(incoming_count);
      real_out_q   <= real_out_q + real_emit;
    end
  end

  `SW_ASSERT(BitsConserved_A,
             kept_total_q == real_out_q + 32'(state_q.count) + 32'(state_q.pos) - 32'($countones
             (state_q.word_fill)))
`endif

  // Queue and close bounds
  // Fill bits leave erased
  `SW_ASSERT(FillErased_A, !out_valid_o || (out_word_o.user.erase & out_fill_o) == out_fill_o)

  `SW_ASSERT(QueueTailClear_A, (state_q.entries >> ($bits(entry_t) * 32'(state_q.count))) == '0)
  `SW_ASSERT(QueueNoOverflow_A, 32'(state_q.count) - 32'(take) + 32'(incoming_count) <= QUEUE_BITS)
  `SW_ASSERT(CloseNoOverflow_A, !(close_push && !close_pop && close_used == (CPTR_W + 1)'(CLOSES)))
  `SW_ASSERT(CloseBeforeUse_A, !took_last || close_valid)
  `SW_ASSERT(WordNeverOverfills_A, emit || pos_d < POS_W'(WORD_BITS))
  `SW_ASSERT(
      CountInRange_A,
      !out_valid_o || (out_word_o.user.count != '0 && out_word_o.user.count <= COUNT_W'(WORD_BITS)))
  `SW_ASSERT(FrameErrorOnLast_A, !out_valid_o || !out_word_o.user.frame_error || out_word_o.last)
  `SW_ASSERT(FullUnlessLast_A,
             !out_valid_o || out_word_o.last || out_word_o.user.count == COUNT_W'(WORD_BITS))
  `SW_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
