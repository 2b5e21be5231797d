// Working copies of the framer fields.
// The sync copy feeds the correlators and the frame copy the framing state. Each loads
// from the pending entry when the tagged word of a frame-boundary switch passes its own
// stage, so both switch at bit B and never inside a frame.

`include "sw_assert.svh"

module sw_framer_copies
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        load_active_i,
    input  logic        switch_now_i,
    input  framer_cfg_t active_i,
    input  framer_cfg_t pending_i,
    input  logic        sync_tag_i,
    input  logic        frame_tag_i,
    output sync_cfg_t   sync_copy_o,
    output sync_cfg_t   sync_pending_o,
    output frame_cfg_t  frame_copy_o,
    output frame_cfg_t  frame_used_o
);

  frame_cfg_t frame_pending;

  assign sync_pending_o = sync_fields(pending_i);
  assign frame_pending  = frame_fields(pending_i);

  sw_cfg_shadow #(
      .WIDTH($bits(sync_cfg_t))
  ) u_sync_copy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_active_i (load_active_i),
      .load_pending_i(switch_now_i || sync_tag_i),
      .active_i      (sync_fields(active_i)),
      .pending_i     (sync_pending_o),
      .q_o           (sync_copy_o)
  );

  sw_cfg_shadow #(
      .WIDTH($bits(frame_cfg_t))
  ) u_frame_copy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_active_i (load_active_i),
      .load_pending_i(switch_now_i || frame_tag_i),
      .active_i      (frame_fields(active_i)),
      .pending_i     (frame_pending),
      .q_o           (frame_copy_o)
  );

  // The tagged word already works with the pending fields
  assign frame_used_o = frame_tag_i ? frame_pending : frame_copy_o;

  `SW_ASSERT(SyncCopyOnlyOnLoad_A, !load_active_i && !switch_now_i && !sync_tag_i |=> $stable
                                   (sync_copy_o))
  `SW_ASSERT(FrameCopyOnlyOnLoad_A, !load_active_i && !switch_now_i && !frame_tag_i |=> $stable
                                    (frame_copy_o))
  `SW_ASSERT(TagTakesPending_A, !load_active_i && frame_tag_i |=> frame_copy_o == $past
                                (frame_pending))

endmodule
