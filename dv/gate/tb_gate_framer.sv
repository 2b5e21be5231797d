// Reset from X on the synthesized sw_framer, for Icarus

`timescale 1ns / 10ps
`default_nettype none

module tb_gate_framer;
  `include "sw_gate_mode.svh"

  logic [DETECT_WORD_BITS-1:0] detect_i;
  logic word_kind_valid_i;
  logic [LOCK_STATE_W-1:0] word_kind_i;
  logic [QUALITY_VERDICT_BITS-1:0] verdict_i;
  logic [INDEX_W-1:0] nco_index_i;
  logic switch_ack_i;

  logic [SWITCH_REQ_BITS-1:0] switch_req_o;
  logic out_valid_o;
  logic [OUT_WORD_BITS-1:0] out_word_o;
  logic [SYNC_EVENT_BITS-1:0] sync_o;
  logic frame_locked_o;
  logic frame_confirmed_o;
  logic sync_found_o;
  logic sync_inserted_o;
  logic frame_lost_o;
  logic slip_o;
  logic switch_done_o;

  sw_framer dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .soft_rst_i       (soft_rst_i),
      .mode_ctrl_i      (mode_ctrl_i),
      .cfg_active_i     (cfg_active_i),
      .cfg_pending_i    (cfg_pending_i),
      .detect_i         (detect_i),
      .word_kind_valid_i(word_kind_valid_i),
      .word_kind_i      (word_kind_i),
      .verdict_i        (verdict_i),
      .nco_index_i      (nco_index_i),
      .switch_req_o     (switch_req_o),
      .switch_ack_i     (switch_ack_i),
      .out_valid_o      (out_valid_o),
      .out_word_o       (out_word_o),
      .sync_o           (sync_o),
      .frame_locked_o   (frame_locked_o),
      .frame_confirmed_o(frame_confirmed_o),
      .sync_found_o     (sync_found_o),
      .sync_inserted_o  (sync_inserted_o),
      .frame_lost_o     (frame_lost_o),
      .slip_o           (slip_o),
      .switch_done_o    (switch_done_o)
  );

  assign input_unknown = mode_inputs_unknown || (^{detect_i, word_kind_valid_i, word_kind_i, verdict_i, nco_index_i, switch_ack_i}) === 1'bx;

  // Control outputs: the switch request valid, the output valid, the sync event valid, the
  // framing levels and events in every clock, and the last flag and the whole sideband (flags,
  // count and erasures) of a valid output word. Indices, distances and data bits are data.
  logic request_valid;
  logic sync_valid;
  logic [AXIS_USER_W:0] out_control;
  assign request_valid = switch_req_o[SWITCH_REQ_BITS-1];
  assign sync_valid = sync_o[SYNC_EVENT_BITS-1];
  assign out_control = out_word_o[OUT_WORD_BITS-1:AXIS_DATA_W];

  assign control_unknown = (^{request_valid, out_valid_o, sync_valid, frame_locked_o, frame_confirmed_o, sync_found_o, sync_inserted_o, frame_lost_o, slip_o, switch_done_o}) === 1'bx
      || (out_valid_o === 1'b1 && (^out_control) === 1'bx);
  assign data_unknown = (^{switch_req_o, out_word_o, sync_o}) === 1'bx;

  function automatic string control_text();
    return $sformatf(
        "request %b out valid %b last and user %h sync %b locked %b confirmed %b found %b inserted %b lost %b slip %b switch_done %b",
        request_valid,
        out_valid_o,
        out_control,
        sync_valid,
        frame_locked_o,
        frame_confirmed_o,
        sync_found_o,
        sync_inserted_o,
        frame_lost_o,
        slip_o,
        switch_done_o
    );
  endfunction

  int words = 0;
  int syncs_found = 0;
  int locked_clocks = 0;

  function automatic void check_outputs();
    if (out_valid_o === 1'b1) words++;
    if (sync_found_o === 1'b1) syncs_found++;
    if (frame_locked_o === 1'b1) locked_clocks++;
  endfunction

  // The NCO side acknowledges a switch request after a few clocks
  always @(posedge clk_i) begin
    switch_ack_i <= request_valid === 1'b1 && !switch_ack_i && ($urandom % 4) == 0;
  end

  // A window verdict in about one clock of 16, ending at a random bit index and erasing in one
  // verdict of four. Fields in quality_verdict_t order (valid, last, erase).
  function automatic logic [QUALITY_VERDICT_BITS-1:0] random_verdict();
    return {($urandom % 16) == 0, INDEX_W'($urandom), ($urandom % 4) == 0};
  endfunction

  task automatic idle_inputs();
    idle_mode();
    detect_i <= '0;
    word_kind_valid_i <= 1'b0;
    word_kind_i <= '0;
    verdict_i <= '0;
    nco_index_i <= '0;
  endtask

  // Traffic: detect words in half the clocks, window verdicts, an NCO index that runs ahead of
  // them, word kinds, switch acknowledgements and rare working-copy loads
  task automatic traffic(int count);
    random_mode_entries();
    repeat (count) begin
      @(posedge clk_i);
      detect_i <= random_tagged_word(DETECT_WORD_BITS);
      verdict_i <= random_verdict();
      nco_index_i <= nco_index_i + INDEX_W'($urandom % (LANES + 1));
      word_kind_valid_i <= ($urandom % 8) != 0;
      word_kind_i <= next_lock_state(word_kind_i);
      random_mode_ctrl();
    end
  endtask

  initial begin
    switch_ack_i = 1'b0;
    reset_from_x();
    run_traffic();
    finish_check("sw_framer", $sformatf(
                 "%0d output words, %0d syncs found, %0d clocks with frame lock",
                 words,
                 syncs_found,
                 locked_clocks
                 ));
  end
endmodule
