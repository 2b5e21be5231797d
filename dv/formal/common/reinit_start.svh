// Start-up and index order shared by the re-init request harnesses

  // Reset in the first clock only
  logic [1:0] start_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 1'b1;
  end

  assign rst_n = (start_q != 2'd0);

  function automatic logic index_before(bit_index_t index, bit_index_t limit);
    bit_index_t difference;
    difference = index - limit;
    return difference[INDEX_W-1];
  endfunction
