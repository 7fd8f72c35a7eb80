// In a build without the prefetcher no MainPrefetch pass reaches S2.
module mkl1_no_prefetch_pass_check
  import mkl1_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input main_op_e s2_kind_i
);

  // The proof starts in reset, as the block does.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assert (s2_kind_i != MainPrefetch);
  end

endmodule

bind mkl1_pipe mkl1_no_prefetch_pass_check u_no_prefetch_pass_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .s2_kind_i(s2_q.kind)
);
