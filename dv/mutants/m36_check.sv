// Wherever thread control reads a parked thread's wake condition, its reason is one of the five.
module mkl1_park_reason_check
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads
) (
    input logic         clk_i,
    input logic         rst_ni,
    input thread_mask_t park_active_i,
    input thread_mask_t park_now_i,
    input park_reason_e reason_i     [NumThreads]
);

  // The proof starts in reset, as the block does.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (started_q && park_active_i[t] && !park_now_i[t]) begin
        assert (reason_i[t] inside {ParkMiss, ParkSbFull, ParkSbDrain, ParkMaint, ParkConfig});
      end
    end
  end

endmodule

bind mkl1_thread_ctrl mkl1_park_reason_check #(
    .NumThreads(NumThreads)
) u_park_reason_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .park_active_i(park_active_q),
    .park_now_i   (park_now),
    .reason_i     (reason_q)
);
