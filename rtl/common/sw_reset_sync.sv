// Reset synchronizer wrapper: asynchronous assert, two-flop synchronous release

module sw_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_sync_no
);

  // The synchronized reset drives every unit, whose assertion macros read it in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_no = sync_q[1];

endmodule
