// Working copy changes only after a load and takes the loaded entry

module cfg_shadow_prop (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       load_active_i,
    input logic       load_pending_i,
    input logic [7:0] active_i,
    input logic [7:0] pending_i
);

  logic [7:0] copy;

  sw_cfg_shadow #(
      .WIDTH(8)
  ) u_shadow (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_active_i (load_active_i),
      .load_pending_i(load_pending_i),
      .active_i      (active_i),
      .pending_i     (pending_i),
      .q_o           (copy)
  );

  // History
  logic       past_valid_q = 1'b0;
  logic       past_load_active_q;
  logic       past_load_pending_q;
  logic [7:0] past_active_q;
  logic [7:0] past_pending_q;
  logic [7:0] past_copy_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    past_load_active_q <= load_active_i;
    past_load_pending_q <= load_pending_i;
    past_active_q <= active_i;
    past_pending_q <= pending_i;
    past_copy_q <= copy;
  end

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Properties
  assert property (@(posedge clk_i) !(past_valid_q && rst_ni) || past_load_active_q
                   || past_load_pending_q || copy == past_copy_q);
  assert property (@(posedge clk_i) !(past_valid_q && rst_ni && past_load_active_q)
                   || copy == past_active_q);
  assert property (@(posedge clk_i) !(past_valid_q && rst_ni && !past_load_active_q
                   && past_load_pending_q) || copy == past_pending_q);

endmodule
