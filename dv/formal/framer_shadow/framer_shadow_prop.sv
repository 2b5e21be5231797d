// Framer working copies change only at bit B of a frame-boundary switch or on a load

module framer_shadow_prop
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        load_active_i,
    input logic        switch_now_i,
    input framer_cfg_t active_i,
    input framer_cfg_t pending_i,
    input logic        sync_tag_i,
    input logic        frame_tag_i
);

  sync_cfg_t  sync_copy;
  sync_cfg_t  sync_pending;
  frame_cfg_t frame_copy;
  frame_cfg_t frame_used;

  sw_framer_copies u_copies (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_active_i (load_active_i),
      .switch_now_i  (switch_now_i),
      .active_i      (active_i),
      .pending_i     (pending_i),
      .sync_tag_i    (sync_tag_i),
      .frame_tag_i   (frame_tag_i),
      .sync_copy_o   (sync_copy),
      .sync_pending_o(sync_pending),
      .frame_copy_o  (frame_copy),
      .frame_used_o  (frame_used)
  );

  // History
  logic past_valid_q = 1'b0;
  logic past_active_load_q;
  logic past_now_q;
  logic past_sync_tag_q;
  logic past_frame_tag_q;
  sync_cfg_t past_sync_copy_q;
  frame_cfg_t past_frame_copy_q;
  sync_cfg_t past_sync_pending_q;
  framer_cfg_t past_pending_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    past_active_load_q <= load_active_i;
    past_now_q <= switch_now_i;
    past_sync_tag_q <= sync_tag_i;
    past_frame_tag_q <= frame_tag_i;
    past_sync_copy_q <= sync_copy;
    past_frame_copy_q <= frame_copy;
    past_sync_pending_q <= sync_pending;
    past_pending_q <= pending_i;
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // A copy moves only after a load or its own tag
  assert property (@(posedge clk_i) !(past_valid_q && rst_ni) || past_active_load_q || past_now_q
                   || past_sync_tag_q || sync_copy == past_sync_copy_q);
  assert property (@(posedge clk_i) !(past_valid_q && rst_ni) || past_active_load_q || past_now_q
                   || past_frame_tag_q || frame_copy == past_frame_copy_q);

  // The tag and the command switch take the pending entry
  assert property (@(posedge clk_i) !(past_valid_q && rst_ni && !past_active_load_q
                   && (past_now_q || past_sync_tag_q)) || sync_copy == past_sync_pending_q);
  assert property (@(posedge clk_i) !(past_valid_q && rst_ni && !past_active_load_q
                   && (past_now_q || past_frame_tag_q))
                   || frame_copy == frame_fields(
      past_pending_q
  ));

  // The tagged word itself already uses the pending frame fields
  assert property (@(posedge clk_i) !frame_tag_i || frame_used == frame_fields(pending_i));
  assert property (@(posedge clk_i) frame_tag_i || frame_used == frame_copy);

endmodule
