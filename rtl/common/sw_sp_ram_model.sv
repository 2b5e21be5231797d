// Behavioural single-port RAM with the macro's timing: read data one clock after a read

module sw_sp_ram_model #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] memory_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // The read register keeps its value through writes and idle clocks, like the macro
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      memory_q[addr_i] <= wdata_i;
    end else if (req_i) begin
      rdata_q <= memory_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
