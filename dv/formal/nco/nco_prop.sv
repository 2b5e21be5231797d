// The NCO phase stays in range, no lane passes two bits and mu stays below 1024

module nco_prop
  import sw_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  clear_i,
    input logic                                  word_valid_i,
    input logic                                  sample_valid_i,
    input logic        [       1:0][  NCO_W-1:0] step_i,
    input logic        [       1:0][RECIP_W-1:0] recip_i,
    input logic        [       1:0]              clamped_i,
    input logic        [      15:0]              select_i,
    input logic                                  kick_valid_i,
    input logic signed [KICK_W-1:0]              kick_i,
    input logic                                  kick_clear_i,
    input logic        [ 2*LANES:0][       15:0] scale_i,
    input logic                                  armed_i,
    input logic                                  cancel_i,
    input bit_index_t                            boundary_i,
    input logic                                  step_forward_i,
    input logic                                  step_backward_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Operands as the step pipelines deliver them
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (step_i[0] >= NCO_STEP_MIN && step_i[0] <= NCO_STEP_MAX);
    assume (step_i[1] >= NCO_STEP_MIN && step_i[1] <= NCO_STEP_MAX);
    assume (!(step_forward_i && step_backward_i));
    assume (select_i == '0 || select_i == '1);
    assume (word_valid_i == (sample_valid_i && !clear_i));
    for (int copy = 1; copy <= 2 * LANES; copy++) begin
      assume (scale_i[copy] == scale_i[0]);
    end
  end

  logic switch_hit;
  bit_index_t index;
  bit_index_t index_before_q;
  logic signed [NCO_W:0] phase;
  logic [LANES-1:0][2:0] crossing;
  logic [LANES-1:0] bits;
  logic [LANES-1:0][MU_W-1:0] mu;
  logic [LANES-1:0] boundary;
  logic clamp;

  sw_interp_nco u_nco (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .word_valid_i   (word_valid_i),
      .sample_valid_i (sample_valid_i),
      .step_i         (step_i),
      .recip_i        (recip_i),
      .clamped_i      (clamped_i),
      .select_i       (select_i),
      .kick_valid_i   (kick_valid_i),
      .kick_i         (kick_i),
      .kick_clear_i   (kick_clear_i),
      .scale_i        (scale_i),
      .armed_i        (armed_i),
      .cancel_i       (cancel_i),
      .boundary_i     (boundary_i),
      .step_forward_i (step_forward_i),
      .step_backward_i(step_backward_i),
      .switch_o       (switch_hit),
      .index_o        (index),
      .phase_o        (phase),
      .crossing_o     (crossing),
      .bit_o          (bits),
      .mu_o           (mu),
      .boundary_o     (boundary),
      .clamp_o        (clamp)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_before_q <= '0;
    end else if (clear_i) begin
      index_before_q <= '0;
    end else begin
      index_before_q <= index;
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      assert (phase >= -(NCO_W + 1)'(1 << (NCO_W - 1)));
      for (int lane = 0; lane < LANES; lane++) begin
        assert (crossing[lane] <= 3'd1);
        assert ({1'b0, mu[lane]} < (MU_W + 1)'(1024));
      end
      assert (index - index_before_q <= 16'd4);
    end
  end

endmodule
