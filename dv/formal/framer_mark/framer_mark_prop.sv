// A bit leaves the mark stage unerased only inside a confirmed packet

module framer_mark_prop
  import sw_pkg::*;
  import sw_framer_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       record_valid_i,
    input boundary_t  record_i,
    input logic       word_valid_i,
    input lane_mask_t trans_i,
    input lane_mask_t erase_i,
    input lane_mask_t verdict_erase_i
);

  localparam int Records = 4;

  bit_index_t index_q;
  delay_word_t word;
  mark_word_t mark;
  logic done;

  always_comb begin
    word = '0;
    word.index = index_q;
    word.trans = trans_i;
    word.erase = erase_i;
  end

  sw_framer_mark u_mark (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .record_valid_i (record_valid_i),
      .record_i       (record_i),
      .word_valid_i   (word_valid_i),
      .word_i         (word),
      .verdict_erase_i(verdict_erase_i),
      .mark_o         (mark),
      .switch_done_o  (done)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Own copy of the confirmed flags of the queued records
  logic [Records-1:0] confirmed_q;
  logic [2:0] count_q;
  logic current_q;
  logic retire;
  logic [LANES-1:0] after_start;

  assign retire = mark.valid && (mark.start != '0);

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (record_valid_i && !flush_i) assume (count_q < 3'(Records) || retire);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      confirmed_q <= '0;
      count_q <= '0;
      current_q <= 1'b0;
    end else if (flush_i) begin
      index_q <= '0;
      confirmed_q <= '0;
      count_q <= '0;
      current_q <= 1'b0;
    end else begin
      if (word_valid_i) index_q <= index_q + INDEX_W'(LANES);
      if (retire) current_q <= confirmed_q[0];
      confirmed_q <= (retire ? confirmed_q >> 1 : confirmed_q) |
          (record_valid_i ? Records'(record_i.confirmed) << (count_q - 3'(retire)) : '0);
      count_q <= count_q + 3'(record_valid_i) - 3'(retire);
    end
  end

  always_comb begin
    after_start[0] = mark.start[0];
    for (int lane = 1; lane < LANES; lane++) begin
      after_start[lane] = after_start[lane-1] || mark.start[lane];
    end
  end

  // Lanes from a packet start on take the new record's flag, earlier lanes the old one
  always_comb begin
    if (rst_ni && !first_q && mark.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assert (!mark.keep[lane] || mark.erase[lane] ||
                (after_start[lane] ? confirmed_q[0] : current_q));
      end
    end
  end

endmodule
