// Random single-port RAM traffic against a reference array

module tb_sw_sp_ram;

  localparam int Depth = 1024;
  localparam int Width = 32;
  localparam int AddrW = $clog2(Depth);
  localparam int Accesses = 20000;
  localparam int WatchdogClocks = 4 * Accesses;

  logic clk;
  logic rst_n;
  logic req;
  logic we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  logic [Width-1:0] reference[Depth];
  logic [Depth-1:0] written;
  int errors;
  int reads;
  int clocks;

  sw_sp_ram #(
      .DEPTH(Depth),
      .WIDTH(Width)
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
    if (clocks > WatchdogClocks) begin
      $display("FAIL sp_ram watchdog after %0d clocks", clocks);
      $finish;
    end
  end

  // Drive one access on the falling edge, check a read one clock later
  task automatic access (input logic write, input logic [AddrW-1:0] address,
                         input logic [Width-1:0] data);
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
    logic [AddrW-1:0] address;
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
    for (int word = 0; word < Depth; word++) begin
      access (1'b1, AddrW'(word), $urandom);
    end
    for (int count = 0; count < Accesses; count++) begin
      address = AddrW'($urandom_range(Depth - 1));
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
