// Clamps and joint rules of the register block, against free APB traffic

module regs_safe_prop
  import sw_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [  APB_ADDR_W-1:0] paddr_i,
    input logic [  APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    input hw_events_t              events_i,
    input hw_status_t              status_i,
    input reg_rsp_t                qmon_rsp_i
);

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  reg_req_t qmon_req;
  adapt_ctrl_t adapt_ctrl;
  mode_ctrl_t mode_ctrl;
  mode_cfg_t cfg_active;
  mode_cfg_t cfg_pending;
  logic irq;

  sw_regs dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (3'd0),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .events_i     (events_i),
      .status_i     (status_i),
      .qmon_req_o   (qmon_req),
      .qmon_rsp_i   (qmon_rsp_i),
      .adapt_ctrl_o (adapt_ctrl),
      .mode_ctrl_o  (mode_ctrl),
      .cfg_active_o (cfg_active),
      .cfg_pending_o(cfg_pending),
      .irq_o        (irq)
  );

  // Rules written again from the interface page, on decoded fields
  function automatic logic in_range(mode_cfg_t cfg);
    return cfg.eq.mu_shift >= 5'd8
        && $signed(cfg.defect.bright_level) >= 10'sd50
        && $signed(cfg.defect.bright_level) <= 10'sd225
        && cfg.defect.decay_shift <= 5'd2
        && cfg.defect.dropout_level >= 10'd144
        && cfg.defect.pre_guard >= 8'd56
        && cfg.defect.post_guard >= 12'd64
        && cfg.tl.kp_track <= 5'd14
        && cfg.tl.loss_viol_limit <= 8'd16
        && cfg.tl.loss_window <= 8'd64
        && cfg.tl.loss_phase_level <= 8'd40
        && cfg.defect.dropout_hyst >= 10'd96
        && cfg.defect.bright_hyst >= 10'd64
        && cfg.lqc.window_shift >= 3'd3 && cfg.lqc.window_shift <= 3'd5
        && cfg.lqc.settle_windows >= 4'd1
        && cfg.lqc.mean_limit >= 8'd1 && cfg.lqc.mean_limit <= 8'd12
        && cfg.lqc.msq_limit >= 8'd1
        && cfg.lqc.phase_limit >= 8'd1 && cfg.lqc.phase_limit <= 8'd64
        && (cfg.asym.baseline_shift == 5'd0 || cfg.asym.baseline_shift >= 5'd8)
        && cfg.asym.cross_shift >= 5'd6 && cfg.asym.cross_shift <= 5'd8;
  endfunction

  function automatic logic joint_ok(mode_cfg_t cfg);
    logic [31:0] care;
    int count;
    int peak;
    care = cfg.framer.sync_len >= 6'd32 ? cfg.framer.mask
        : cfg.framer.mask & ~(32'hFFFF_FFFF << cfg.framer.sync_len);
    count = $countones(care);
    peak = 2 * int'(cfg.detect.level_a)
        + (cfg.detect.target == TARGET_ABBA ? 2 : 1) * int'(cfg.detect.level_b);
    return count >= 8 * (int'(cfg.framer.tolerance) + 1)
        && int'(cfg.lqc.viol_limit) <= (1 << cfg.lqc.window_shift)
        && (cfg.detect.detector != DET_VITERBI
            || (cfg.detect.level_b >= cfg.detect.level_a && peak >= 128 && peak <= 511));
  endfunction

  mode_cfg_t entry_cfg[MODES];

  for (genvar mode = 0; mode < MODES; mode++) begin : g_decode
    assign entry_cfg[mode] = mode_decode(dut.entry_q[mode]);
  end

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // History of the written entry and the flags
  logic past_valid_q = 1'b0;
  logic past_write_q;
  mode_t past_mode_q;
  logic past_written_safe_q;
  logic [MODES-1:0] past_safe_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    past_write_q <= dut.entry_write_q;
    past_mode_q <= dut.write_mode_q;
    past_written_safe_q <= dut.written_safe;
    past_safe_q <= dut.safe_q;
  end

  // Stored entries hold clamped fields
  for (genvar mode = 0; mode < MODES; mode++) begin : g_entry
    always_comb begin
      if (!first_q) begin
        assert (in_range(entry_cfg[mode]));
      end
    end

    // A flag changes only with a write to its entry, and then takes the written result
    always_comb begin
      if (past_valid_q && rst_ni) begin
        if (past_write_q && past_mode_q == mode) begin
          assert (dut.safe_q[mode] == past_written_safe_q);
        end else begin
          assert (dut.safe_q[mode] == past_safe_q[mode]);
        end
      end
    end
  end

  // The written result follows the rules on the words as they are stored at the same edge
  mode_cfg_t written_cfg;

  assign written_cfg = mode_decode(dut.entry_d[dut.write_mode_q]);

  always_comb begin
    if (!first_q && rst_ni && dut.entry_write_q) begin
      assert (dut.written_safe == joint_ok(written_cfg));
    end
  end

  // The one-hot read selects follow the address register
  always_comb begin
    if (!first_q) begin
      assert (dut.read_word_q == MODE_WORDS'(1) << dut.addr_word);
      assert (dut.read_mode_q == (dut.is_mode ? MODES'(1) << dut.addr_mode : '0));
    end
  end

  // The decoded outputs are the entries that the selects name
  always_comb begin
    if (!first_q && rst_ni) begin
      assert (cfg_active == entry_cfg[dut.active_q]);
      assert (cfg_pending == entry_cfg[dut.next_mode_q]);
    end
  end

  // Flags start true on safe reset values
  always_comb begin
    if (!first_q && !past_valid_q) begin
      assert (dut.safe_q == '1);
      for (int mode = 0; mode < MODES; mode++) assert (joint_ok(entry_cfg[mode]));
    end
  end

  // A load or an armed switch only ever uses an entry whose flag is set
  always_comb begin
    if (!first_q && rst_ni) begin
      assert (!mode_ctrl.load_active || dut.safe_q[dut.active_q]);
      assert (!mode_ctrl.switch_now || dut.safe_q[mode_ctrl.pending_mode]);
      assert (!mode_ctrl.frame_switch_armed || dut.safe_q[mode_ctrl.pending_mode]);
    end
  end

  // A clamped word reads back in range. The address is the one taken in the setup phase.
  always_comb begin
    if (!first_q && rst_ni && dut.complete && !pwrite_i && !pslverr
        && dut.addr_q == 16'h0100 + 16'(MW_LQC_LIMIT * 4)) begin
      assert (prdata[7:0] >= 8'd1 && prdata[7:0] <= 8'd31);
    end
  end

  always_comb begin
    if (!first_q && rst_ni && dut.complete && !pwrite_i && !pslverr
        && dut.addr_q[7:0] == 8'(MW_ASYM_CTRL * 4) && dut.addr_q >= 16'h0100
        && dut.addr_q < 16'h0500) begin
      assert (prdata[12:8] >= 5'd6 && prdata[12:8] <= 5'd8);
      assert (prdata[4:0] == 5'd0 || prdata[4:0] >= 5'd8);
    end
  end

  // Each write of an unsafe shift stores the clamp of the merged value. The write is posted,
  // so the merge is taken from the bus in the access clock and the stored value checked in
  // the next one.
  logic [4:0] merged_baseline;
  logic [4:0] merged_cross;
  logic asym_write_q = 1'b0;
  mode_t asym_mode_q;
  logic [4:0] asym_baseline_q;
  logic [4:0] asym_cross_q;

  assign merged_baseline = pstrb_i[0] ? pwdata_i[4:0] : dut.entry_q[dut.addr_mode][MW_ASYM_CTRL][4:0];
  assign merged_cross = pstrb_i[1] ? pwdata_i[12:8] : dut.entry_q[dut.addr_mode][MW_ASYM_CTRL][12:8];

  always_ff @(posedge clk_i) begin
    asym_write_q <= rst_ni && dut.write_entry && 32'(dut.addr_word) == MW_ASYM_CTRL;
    asym_mode_q <= dut.addr_mode;
    asym_baseline_q <= merged_baseline;
    asym_cross_q <= merged_cross;
  end

  always_comb begin
    if (!first_q && rst_ni && asym_write_q) begin
      assert (dut.entry_write_q && dut.write_mode_q == asym_mode_q);
      if (asym_baseline_q >= 5'd1 && asym_baseline_q <= 5'd7) begin
        assert (dut.entry_d[asym_mode_q][MW_ASYM_CTRL][4:0] == 5'd8);
      end else begin
        assert (dut.entry_d[asym_mode_q][MW_ASYM_CTRL][4:0] == asym_baseline_q);
      end
      if (asym_cross_q < 5'd6) begin
        assert (dut.entry_d[asym_mode_q][MW_ASYM_CTRL][12:8] == 5'd6);
      end else if (asym_cross_q > 5'd8) begin
        assert (dut.entry_d[asym_mode_q][MW_ASYM_CTRL][12:8] == 5'd8);
      end else begin
        assert (dut.entry_d[asym_mode_q][MW_ASYM_CTRL][12:8] == asym_cross_q);
      end
    end
  end

endmodule
