// Cover points of the miss queues: one fill for two threads, and the aged prefetch.
`include "mkl1_assert.svh"

module mkl1_cover_miss_queue
  import mkl1_pkg::*;
(
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  clk_i,
    input logic  rst_ni,
    input logic  mshr_wake_valid_i,
    input wake_t mshr_wake_i,
    input logic  aged_grant_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // One fill wakes a demand miss of one thread and grants the store
  // ownership of another, so both waited on one MSHR
  logic two_threads;

  always_comb begin
    two_threads = 1'b0;
    for (int unsigned load = 0; load < MaxThreads; load++) begin
      for (int unsigned store = 0; store < MaxThreads; store++) begin
        two_threads |= load != store && mshr_wake_i.threads[load] && mshr_wake_i.own_threads[store];
      end
    end
  end

  `MKL1_COVER(LoadStoreOneFill, mshr_wake_valid_i && two_threads)

  // A prefetch granted as an ownership request after waiting its full age
  `MKL1_COVER(PrefetchAgedGrant, aged_grant_i)

endmodule

bind mkl1_miss_queue mkl1_cover_miss_queue u_cover_miss_queue (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .mshr_wake_valid_i(mshr_wake_valid_o),
    .mshr_wake_i      (mshr_wake_o),
    .aged_grant_i     (aged_grant)
);
