// Random single-port RAM traffic against a reference array

module tb_sw_sp_ram;

  localparam int RAM_DEPTH = 1024;
  localparam int RAM_WIDTH = 32;
  localparam int ADDR_W = $clog2(RAM_DEPTH);
  localparam int ACCESSES = 20000;
  localparam int WATCHDOG_CLOCKS = 4 * ACCESSES;

  logic clk;
  logic rst_n;
  logic req;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [RAM_WIDTH-1:0] wdata;
  logic [RAM_WIDTH-1:0] rdata;

  logic [RAM_WIDTH-1:0] reference[RAM_DEPTH];
  logic [RAM_DEPTH-1:0] written;
  int errors;
  int reads;
  int clocks;

  sw_sp_ram #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cycle watchdog
  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("FAIL sp_ram watchdog after %0d clocks", clocks);
      $finish;
    end
  end

  // Drive one access on the falling edge, check a read one clock later
  task automatic access (input logic write, input logic [ADDR_W-1:0] address,
                         input logic [RAM_WIDTH-1:0] data);
    @(negedge clk);
    req   = 1'b1;
    we    = write;
    addr  = address;
    wdata = data;
    @(negedge clk);
    req = 1'b0;
    we  = 1'b0;
    if (write) begin
      reference[address] = data;
      written[address]   = 1'b1;
    end else begin
      reads++;
      if (written[address] && rdata !== reference[address]) begin
        errors++;
        $display("ERROR read %0d gave %08x, expected %08x", address, rdata, reference[address]);
      end
    end
  endtask

  initial begin
    int seed;
    logic [ADDR_W-1:0] address;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    reads = 0;
    clocks = 0;
    written = '0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Fill, then random traffic with idle clocks
    for (int word = 0; word < RAM_DEPTH; word++) begin
      access (1'b1, ADDR_W'(word), $urandom);
    end
    for (int count = 0; count < ACCESSES; count++) begin
      address = ADDR_W'($urandom_range(RAM_DEPTH - 1));
      access ($urandom_range(1) == 1, address, $urandom);
      repeat ($urandom_range(1)) @(negedge clk);
    end

    if (errors == 0 && reads > 0) begin
      $display("PASS sp_ram");
    end else begin
      $display("FAIL sp_ram %0d errors", errors);
    end
    $finish;
  end

endmodule
