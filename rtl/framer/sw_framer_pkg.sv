// Types shared inside the framer

package sw_framer_pkg;

  import sw_pkg::*;

  localparam int SYNC_MAX = 32;
  localparam int FILL_W = 8;
  localparam int DELAY_WORDS = 72;
  localparam int VERDICTS = 16;
  localparam int GUARD_BITS = 8;
  localparam int MISS_W = 4;
  localparam int LEN_W = 6;
  localparam int RUN_W = 6;
  localparam int RUN_SAT = 63;

  // Lock state of a word as the framing rules see it
  typedef enum logic [1:0] {
    WORD_ACQ,
    WORD_HOLD,
    WORD_TRACK
  } word_kind_e;

  // What a pending match does once it resolves
  typedef enum logic [1:0] {
    PEND_NONE,
    PEND_REPORT,
    PEND_FRAME
  } pend_kind_e;

  // Sync fields of the working copy
  typedef struct packed {
    logic [31:0] pattern;
    logic [31:0] mask;
    logic [5:0]  sync_len;
    logic [3:0]  tolerance;
    logic [4:0]  acq_run_a;
    logic [4:0]  acq_run_b;
    logic [1:0]  acq_run_tol;
    logic [5:0]  acq_run_offset;
  } sync_cfg_t;

  // Frame fields of the working copy
  typedef struct packed {
    logic [7:0]         window;
    logic [MISS_W-1:0]  miss_limit;
    logic [INDEX_W-1:0] frame_len;
  } frame_cfg_t;

  // Transition word between the front stages
  typedef struct packed {
    logic        valid;
    bit_index_t  index;
    lane_mask_t  trans;
    lane_mask_t  erase;
    switch_tag_t tag;
    word_kind_e  kind;
  } trans_word_t;

  // Correlated word entering the framing state
  typedef struct packed {
    logic                        valid;
    bit_index_t                  index;
    lane_mask_t                  trans;
    lane_mask_t                  erase;
    switch_tag_t                 tag;
    word_kind_e                  kind;
    lane_mask_t                  match;
    bit_index_t [LANES-1:0]      start;
    logic [LANES-1:0][LEN_W-1:0] length;
    lane_mask_t                  run_on;
    lane_mask_t                  run_match;
    bit_index_t [LANES-1:0]      run_start;
  } corr_word_t;

  // Word held in the delay line
  typedef struct packed {
    bit_index_t  index;
    lane_mask_t  trans;
    lane_mask_t  erase;
    switch_tag_t tag;
  } delay_word_t;

  // Packet boundary decided at the front, applied at the back
  typedef struct packed {
    bit_index_t        first_out;
    bit_index_t        next_start;
    logic [FILL_W-1:0] fill;
    logic              slip;
    logic              framed;
    logic              found;
    logic              error;
    logic              confirmed;
  } boundary_t;

  // Marked bits entering the packer
  typedef struct packed {
    logic              valid;
    lane_mask_t        data;
    lane_mask_t        erase;
    lane_mask_t        keep;
    lane_mask_t        last;
    lane_mask_t        start;
    logic              framed;
    logic              found;
    logic [FILL_W-1:0] fill;
    logic              slip;
    logic              error;
  } mark_word_t;

  // States of the frame-boundary switch request
  typedef enum logic [2:0] {
    REQ_IDLE,
    REQ_PREDICT,
    REQ_REQUEST,
    REQ_WAIT_TAG,
    REQ_WAIT_DISARM
  } req_state_e;

  // Registered state of the framing control
  typedef struct packed {
    logic              framed;
    logic              confirmed;
    logic              aligned;
    bit_index_t        expected;
    logic [MISS_W-1:0] misses;
    logic              guard_valid;
    bit_index_t        guard;
    logic              have_prev;
    bit_index_t        prev;
    logic              pend_valid;
    bit_index_t        pend_start;
    logic [LEN_W-1:0]  pend_len;
    pend_kind_e        pend_kind;
    logic              pend_near;
    logic              pend_eligible;
    logic              last_valid;
    bit_index_t        last;
    logic              held;
    logic              held_near;
    logic [LEN_W-1:0]  held_len;
    logic              record_valid;
    boundary_t         record;
    sync_event_t       sync;
    logic              found;
    logic              inserted;
    logic              lost;
    logic              slip;
    req_state_e        req_state;
    bit_index_t        boundary;
  } ctrl_state_t;

  // Framing control after a reset or a flush
  localparam ctrl_state_t CTRL_STATE_RESET = '{
      framed: 1'b0,
      confirmed: 1'b0,
      aligned: 1'b0,
      expected: '0,
      misses: '0,
      guard_valid: 1'b0,
      guard: '0,
      have_prev: 1'b0,
      prev: '0,
      pend_valid: 1'b0,
      pend_start: '0,
      pend_len: '0,
      pend_kind: PEND_NONE,
      pend_near: 1'b0,
      pend_eligible: 1'b0,
      last_valid: 1'b0,
      last: '0,
      held: 1'b0,
      held_near: 1'b0,
      held_len: '0,
      record_valid: 1'b0,
      record: '0,
      sync: '0,
      found: 1'b0,
      inserted: 1'b0,
      lost: 1'b0,
      slip: 1'b0,
      req_state: REQ_IDLE,
      boundary: '0
  };

  /* verilator lint_off UNUSEDSIGNAL */  // each function picks its own subset of the fields
  function automatic sync_cfg_t sync_fields(framer_cfg_t cfg);
    sync_cfg_t fields;
    fields.pattern = cfg.pattern;
    fields.mask = cfg.mask;
    fields.sync_len = cfg.sync_len;
    fields.tolerance = cfg.tolerance;
    fields.acq_run_a = cfg.acq_run_a;
    fields.acq_run_b = cfg.acq_run_b;
    fields.acq_run_tol = cfg.acq_run_tol;
    fields.acq_run_offset = cfg.acq_run_offset;
    return fields;
  endfunction

  function automatic frame_cfg_t frame_fields(framer_cfg_t cfg);
    frame_cfg_t fields;
    fields.window = cfg.window;
    fields.miss_limit = cfg.miss_limit;
    fields.frame_len = cfg.frame_len;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
