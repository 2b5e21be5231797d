// Internal word formats of the threshold detector

package sw_detect_pkg;

  import sw_pkg::*;

  typedef logic [SAMPLE_W-1:0] magnitude_t;

  // Working copy of the detector mode fields
  typedef struct packed {
    target_e target;
    rll_e rll;
    logic rll_enable;
  } detect_mode_t;

  // Mode fields each bit carries through the corrector
  typedef struct packed {
    target_e target;
    rll_e rll;
    logic rll_enable;
    logic fresh;
  } bit_mode_t;

  // Word after slicing and rule A
  typedef struct packed {
    logic valid;
    bit_index_t index;
    sample_t [LANES-1:0] sample;
    sample_t [LANES-1:0] midpoint;
    lane_mask_t raw;
    lane_mask_t bits;
    lane_mask_t flip_a;
    magnitude_t [LANES-1:0] magnitude;
    bit_mode_t [LANES-1:0] mode;
    lane_mask_t defect;
    switch_tag_t tag;
  } sliced_word_t;

endpackage
