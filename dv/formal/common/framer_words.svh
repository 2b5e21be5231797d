// Word stream and start-up assumptions shared by the framing-control harnesses

  // Correlator words with consecutive indices, the run detector off
  corr_word_t word;
  bit_index_t index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else begin
      index_q <= flush_i ? '0 : (valid_i ? index_q + INDEX_W'(LANES) : index_q);
    end
  end

  always_comb begin
    word = '0;
    word.valid = valid_i;
    word.index = index_q;
    word.kind = kind_i;
    word.match = valid_i ? match_i : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      word.length[lane] = length_i;
      word.start[lane] = index_q + INDEX_W'(lane) + INDEX_W'(1) - INDEX_W'(length_i);
    end
  end

  // Start in reset, keep the sync length constant at 4 to 8
  logic first_q = 1'b1;
  logic [LEN_W-1:0] length_q;

  always_ff @(posedge clk_i) begin
    first_q  <= 1'b0;
    length_q <= length_i;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (length_i >= LEN_W'(4) && length_i <= LEN_W'(8));
    if (!first_q) assume (length_i == length_q);
  end
