// Exhaustive check of the NCO step and reciprocal pipeline over the clamped range

module tb_sw_interp_recip;

  import sw_pkg::*;

  localparam int Latency = 6;
  localparam int MaxErrors = 20;
  localparam int Extra = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NCO_W-1:0] nominal;
  logic [NCO_W-1:0] step;
  logic [RECIP_W-1:0] recip;
  logic clamped;

  always #5 clk = !clk;

  sw_interp_step dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .clear_i  (1'b0),
      .nominal_i(nominal),
      .freq_i   ('0),
      .step_o   (step),
      .recip_o  (recip),
      .clamped_o(clamped)
  );

  // Values outside the clamp range follow the in-range sweep
  logic [NCO_W-1:0] outside[Extra] = '{
      24'd0,
      24'd1,
      NCO_STEP_MIN - 1,
      24'd524288,
      NCO_STEP_MAX + 1,
      24'hFFFFFF,
      24'd16600000,
      24'd777
  };

  function automatic logic [NCO_W-1:0] input_at(longint n);
    longint span;
    span = longint'(NCO_STEP_MAX) - longint'(NCO_STEP_MIN) + 1;
    if (n < span) return NCO_W'(longint'(NCO_STEP_MIN) + n);
    return outside[int'(n-span)];
  endfunction

  initial begin
    longint span;
    longint total;
    longint n;
    logic [NCO_W-1:0] history[Latency+1];
    logic [NCO_W-1:0] expect_step;
    logic [RECIP_W-1:0] expect_recip;
    logic expect_clamped;
    int errors;
    longint checked;

    errors = 0;
    checked = 0;
    span = longint'(NCO_STEP_MAX) - longint'(NCO_STEP_MIN) + 1;
    total = span + Extra;
    nominal = '0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    for (n = 0; n < total + Latency; n++) begin
      @(negedge clk);
      if (n >= Latency) begin
        logic [NCO_W-1:0] applied;
        applied = input_at(n - Latency);
        expect_clamped = applied < NCO_STEP_MIN || applied > NCO_STEP_MAX;
        expect_step = applied < NCO_STEP_MIN ? NCO_STEP_MIN :
            applied > NCO_STEP_MAX ? NCO_STEP_MAX : applied;
        expect_recip = RECIP_W'((64'd1 << 40) / 64'(expect_step));
        checked++;
        if (step !== expect_step || recip !== expect_recip || clamped !== expect_clamped) begin
          errors++;
          if (errors <= MaxErrors) begin
            $display("r %0d: got (%0d, %0d, %0b), expected (%0d, %0d, %0b)", applied, step, recip,
                     clamped, expect_step, expect_recip, expect_clamped);
          end
        end
      end
      nominal = n < total ? input_at(n) : '0;
    end

    $display("%0d steps checked", checked);
    if (errors == 0 && checked == total) $display("PASS interp_recip");
    else $display("FAIL interp_recip %0d errors", errors == 0 ? 1 : errors);
    $finish;
  end

endmodule
