// Wherever the prefetcher reads its training store flag, the flag holds the store of the last cycle's event.
module mkl1_train_store_check
  import mkl1_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         train_store_i,
    input thread_mask_t train_select_i,
    input logic         train_store_q_i
);

  // The proof starts in reset, as the block does.
  logic started_q = 1'b0;
  logic last_store_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    last_store_q <= train_store_i;
  end

  // Every read of the flag is qualified by a set bit of the select
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && train_select_i != '0) begin
      assert (train_store_q_i == last_store_q);
    end
  end

endmodule

bind mkl1_prefetch mkl1_train_store_check u_train_store_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .train_store_i  (train_i.store),
    .train_select_i (train_select_q),
    .train_store_q_i(train_store_q)
);
