// Small FIFO in flops with a synchronous flush.
// The oldest entry is always on head_o, so a reader can look at it before it decides to pop.
// A push and a pop in the same clock are allowed at any fill, the push landing in the slot
// that the pop frees when the FIFO is full. DEPTH must be a power of two of at least 2.

`include "sw_assert.svh"

module sw_flop_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   push_i,
    input  logic [WIDTH-1:0]       data_i,
    input  logic                   pop_i,
    output logic [WIDTH-1:0]       head_o,
    output logic                   valid_o,
    output logic [$clog2(DEPTH):0] fill_o
);

  localparam int PTR_W = $clog2(DEPTH);

  if (DEPTH < 2 || DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("sw_flop_fifo: DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  logic [DEPTH-1:0][WIDTH-1:0] slots_q;
  logic [PTR_W-1:0] read_q;
  logic [PTR_W-1:0] write_q;
  logic [PTR_W:0] used_q;

  // Pointers and fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      write_q <= '0;
      used_q  <= '0;
    end else if (flush_i) begin
      read_q  <= '0;
      write_q <= '0;
      used_q  <= '0;
    end else begin
      if (push_i) begin
        write_q <= write_q + 1'b1;
      end
      if (pop_i) begin
        read_q <= read_q + 1'b1;
      end
      used_q <= used_q + (PTR_W + 1)'(push_i) - (PTR_W + 1)'(pop_i);
    end
  end

  // Slots need no reset because valid_o guards every read. A push during a flush still
  // writes its slot, and the flush drops it.
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      slots_q[write_q] <= data_i;
    end
  end

  assign head_o  = slots_q[read_q];
  assign valid_o = (used_q != '0);
  assign fill_o  = used_q;

  // Fill bounds. A push into a full FIFO is left to the writer to check against its own
  // sizing rule, and FillBound_A catches it a clock later otherwise.
  `SW_ASSERT(NoUnderflow_A, !(pop_i && !flush_i && used_q == '0))
  `SW_ASSERT(FillBound_A, used_q <= (PTR_W + 1)'(DEPTH))

endmodule
