// Count conservation of the front-end decimator

module front_end_decim_prop
  import sw_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,
    input decim_e              decim_next_i,
    input logic                in_valid_i,
    input sample_t [LANES-1:0] in_sample_i,
    input logic                in_switch_i
);

  localparam int CHECK_COUNT_W = 8;

  logic                        started_q = 1'b0;
  decim_e                      decim_q;
  logic    [CHECK_COUNT_W-1:0] in_count_q;
  logic    [CHECK_COUNT_W-1:0] out_count_q;
  logic                        out_valid;
  sample_t [        LANES-1:0] out_sample;
  logic                        out_switch;
  logic    [CHECK_COUNT_W-1:0] emitted;

  // Start in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // D changes only together with a clear, as in sw_front_end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decim_q <= DECIM_1;
    end else if (clear_i) begin
      decim_q <= decim_next_i;
    end
  end

  sw_fe_decim u_decim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .decim_i     (decim_q),
      .in_valid_i  (in_valid_i),
      .in_sample_i (in_sample_i),
      .in_switch_i (in_switch_i),
      .out_valid_o (out_valid),
      .out_sample_o(out_sample),
      .out_switch_o(out_switch)
  );

  // Word counts since the last clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else if (clear_i) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      in_count_q  <= in_count_q + CHECK_COUNT_W'(in_valid_i);
      out_count_q <= out_count_q + CHECK_COUNT_W'(out_valid);
    end
  end

  assign emitted = out_count_q + CHECK_COUNT_W'(out_valid);

  // Every D valid inputs give exactly one word, and the phase stays below D
  always_comb begin
    if (rst_ni && started_q) begin
      assert (CHECK_COUNT_W'(emitted << decim_q) + CHECK_COUNT_W'(u_decim.phase_q) == in_count_q);
      assert (u_decim.phase_q <= u_decim.last_phase);
      assert (!out_switch || out_valid);
    end
  end

endmodule
