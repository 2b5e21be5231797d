// Register decode of the quality monitor: QM_CTRL and CAP_CTRL, the commands of their writes,
// the window request and the read data of every monitor register

module sw_qmon_regs
  import sw_pkg::*;
  import sw_qmon_pkg::*;
(
    input logic clk_i,
    // Assertions sample rst_ni in their disable clause, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Averages
    output logic [LOG2_W-1:0] jitter_log2_o,
    output logic [LOG2_W-1:0] margin_log2_o,
    output logic restart_o,
    output logic clear_o,
    input logic [JITTER_OUT_W-1:0] jitter_i,
    input logic jitter_valid_i,
    input logic [VIT_MARGIN_W-1:0] margin_i,
    input logic margin_valid_i,

    // Histograms
    input hist_bins_t mark_bins_i,
    input hist_bins_t space_bins_i,

    // Capture
    output cap_cfg_t cap_cfg_o,
    output cap_cmd_t cap_cmd_o,
    output window_req_t window_req_o,
    input cap_status_t cap_status_i,
    input logic window_error_i,
    input logic [CAP_WORD_W-1:0] window_rdata_i
);

  `include "sw_assert.svh"

  typedef logic [APB_DATA_W-1:0] word_t;

  localparam int WORD_LSB = 2;
  localparam int BIN_W = 4;
  localparam int WINDOW_LSB = CAP_ADDR_W + WORD_LSB;

  // Decode
  logic aligned;
  logic is_window;
  logic is_monitor;
  logic is_mark;
  logic is_space;
  logic [BIN_W-1:0] bin;
  logic bin_mapped;
  logic access;
  logic write;

  assign aligned = reg_req_i.addr[WORD_LSB-1:0] == '0;
  assign is_window = reg_req_i.addr[APB_ADDR_W-1:WINDOW_LSB]
      == ADDR_WINDOW[APB_ADDR_W-1:WINDOW_LSB];
  assign is_monitor = reg_req_i.addr[APB_ADDR_W-1:8] == ADDR_QM_CTRL[APB_ADDR_W-1:8];
  assign is_mark = is_monitor && reg_req_i.addr[7:6] == ADDR_HIST_MARK[7:6];
  assign is_space = is_monitor && reg_req_i.addr[7:6] == ADDR_HIST_SPACE[7:6];
  assign bin = reg_req_i.addr[WORD_LSB+:BIN_W];
  assign bin_mapped = 32'(bin) < HIST_BINS;
  assign access = reg_req_i.access && aligned;
  assign write = access && reg_req_i.write;

  // Control registers
  logic [LOG2_W-1:0] jitter_log2_q;
  logic [LOG2_W-1:0] margin_log2_q;
  cap_cfg_t cap_cfg_q;
  logic write_qm_ctrl;
  logic write_cap_ctrl;

  assign write_qm_ctrl  = write && reg_req_i.addr == ADDR_QM_CTRL;
  assign write_cap_ctrl = write && reg_req_i.addr == ADDR_CAP_CTRL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jitter_log2_q <= '0;
      margin_log2_q <= '0;
      cap_cfg_q <= '0;
    end else begin
      if (write_qm_ctrl && reg_req_i.strb[0]) begin
        jitter_log2_q <= reg_req_i.wdata[QM_JITTER_LOG2_LSB+:LOG2_W];
      end
      if (write_qm_ctrl && reg_req_i.strb[1]) begin
        margin_log2_q <= reg_req_i.wdata[QM_MARGIN_LOG2_LSB+:LOG2_W];
      end
      if (write_cap_ctrl && reg_req_i.strb[0]) begin
        cap_cfg_q.tap <= reg_req_i.wdata[CAP_TAP_LSB+:3];
        cap_cfg_q.trigger <= cap_trigger_e'(reg_req_i.wdata[CAP_TRIGGER_LSB+:2]);
      end
      if (write_cap_ctrl && reg_req_i.strb[2]) begin
        cap_cfg_q.pre_count[7:0] <= reg_req_i.wdata[CAP_PRE_COUNT_LSB+:8];
      end
      if (write_cap_ctrl && reg_req_i.strb[3]) begin
        cap_cfg_q.pre_count[CAP_ADDR_W-1:8] <= reg_req_i.wdata[CAP_PRE_COUNT_LSB+8+:CAP_ADDR_W-8];
      end
    end
  end

  // Commands act in the clock of their write
  assign restart_o = write_qm_ctrl;
  assign clear_o = write_qm_ctrl && reg_req_i.strb[3] && reg_req_i.wdata[QM_CLEAR_BIT];
  assign cap_cmd_o.arm = write_cap_ctrl && reg_req_i.strb[3] && reg_req_i.wdata[CAP_ARM_BIT];
  assign cap_cmd_o.soft_trigger = write_cap_ctrl && reg_req_i.strb[3]
      && reg_req_i.wdata[CAP_SOFT_TRIGGER_BIT];
  assign cap_cmd_o.stop = write_cap_ctrl && reg_req_i.strb[3] && reg_req_i.wdata[CAP_STOP_BIT];

  assign jitter_log2_o = jitter_log2_q;
  assign margin_log2_o = margin_log2_q;
  assign cap_cfg_o = cap_cfg_q;

  // Window request
  assign window_req_o.setup = reg_req_i.setup && aligned && is_window;
  assign window_req_o.access = access && is_window;
  assign window_req_o.write = reg_req_i.write;
  assign window_req_o.word = reg_req_i.addr[WORD_LSB+:CAP_ADDR_W];

  // Read data and errors
  logic  mapped;
  logic  read_only;
  word_t rdata;

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b1;
    rdata = '0;
    if (is_window) begin
      rdata = window_rdata_i;
    end else if (is_mark) begin
      mapped = bin_mapped;
      rdata  = mark_bins_i[bin];
    end else if (is_space) begin
      mapped = bin_mapped;
      rdata  = space_bins_i[bin];
    end else begin
      unique case (reg_req_i.addr)
        ADDR_QM_CTRL: begin
          read_only = 1'b0;
          rdata[QM_JITTER_LOG2_LSB+:LOG2_W] = jitter_log2_q;
          rdata[QM_MARGIN_LOG2_LSB+:LOG2_W] = margin_log2_q;
        end
        ADDR_QM_JITTER: rdata[JITTER_OUT_W-1:0] = jitter_i;
        ADDR_QM_MARGIN: rdata[VIT_MARGIN_W-1:0] = margin_i;
        ADDR_QM_STATUS: rdata[1:0] = {margin_valid_i, jitter_valid_i};
        ADDR_CAP_CTRL: begin
          read_only = 1'b0;
          rdata[CAP_TAP_LSB+:3] = cap_cfg_q.tap;
          rdata[CAP_TRIGGER_LSB+:2] = cap_cfg_q.trigger;
          rdata[CAP_PRE_COUNT_LSB+:CAP_ADDR_W] = cap_cfg_q.pre_count;
        end
        ADDR_CAP_STATUS: begin
          rdata[1:0] = cap_status_i.state;
          rdata[CAP_STATUS_TRIGGERED_BIT] = cap_status_i.triggered;
          rdata[CAP_STATUS_COUNT_LSB+:CAP_COUNT_W] = cap_status_i.count;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  always_comb begin
    reg_rsp_o.error = 1'b0;
    if (reg_req_i.access) begin
      if (!aligned || !(is_window || is_monitor)) begin
        reg_rsp_o.error = 1'b1;
      end else if (is_window) begin
        reg_rsp_o.error = window_error_i;
      end else begin
        reg_rsp_o.error = !mapped || (reg_req_i.write && read_only);
      end
    end
  end

  assign reg_rsp_o.rdata = (reg_req_i.access && !reg_req_i.write && !reg_rsp_o.error) ? rdata : '0;

  // Assertions
  `SW_ASSERT(ErrorOnlyInAccess_A, reg_rsp_o.error |-> reg_req_i.access)
  `SW_ASSERT(ErrorReadsZero_A, reg_rsp_o.error |-> reg_rsp_o.rdata == '0)
  `SW_ASSERT(SetupNotAccess_A, !(reg_req_i.setup && reg_req_i.access))
  `SW_ASSERT(ClearOnlyByWrite_A, clear_o |-> restart_o)
  `SW_ASSERT_KNOWN(ResponseKnown_A, reg_rsp_o)

endmodule
