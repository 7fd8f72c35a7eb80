// Cover points of the fill and write-back buffers, and resets in the middle of their work.
`include "mkl1_assert.svh"

module mkl1_cover_fill_evict
  import mkl1_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic       [CreditCntWidth-1:0] dat_in_free_i,
    input mshr_info_t [      MaxMshrs-1:0] mshr_info_i,
    input logic                            evict_req_valid_i,
    input logic                            evict_req_ready_i,
    input logic                            sweep_evict_req_valid_i,
    input logic                            sweep_evict_req_ready_i,
    input logic       [        MaxWbb-1:0] wbb_busy_i
);

  // A read MSHR still waiting for its data
  logic read_waits;

  always_comb begin
    read_waits = 1'b0;
    for (int unsigned index = 0; index < MaxMshrs; index++) begin
      read_waits |= mshr_info_i[index].valid && mshr_info_i[index].state inside {MshrIsD, MshrImD};
    end
  end

  // Every write-back buffer is busy when neither requester may be granted
  logic wbb_full;
  logic fill_data_held;

  assign wbb_full = !evict_req_ready_i && !sweep_evict_req_ready_i;
  assign fill_data_held = dat_in_free_i != CreditCntWidth'(L2DatCredits);

  `MKL1_COVER(FillBuffersFull, dat_in_free_i == '0 && read_waits)
  `MKL1_COVER(WbbFullVictimWaits, evict_req_valid_i && wbb_full)
  `MKL1_COVER(WbbFullSweepWaits, sweep_evict_req_valid_i && wbb_full)

  // RESET IN THE MIDDLE
  // The reset is what these points look at, so they are not disabled by it.
  // The first reset of a run meets flops that start from random values, so
  // a reset counts only once the unit has run out of reset.
  logic ran_q;

  initial ran_q = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) ran_q <= 1'b1;
  end

  `MKL1_COVER(ResetMidFill, ran_q && !rst_ni && $past(rst_ni) && $past(fill_data_held), clk_i, 1'b1)
  `MKL1_COVER(ResetMidEviction, ran_q && !rst_ni && $past(rst_ni) && $past(wbb_busy_i != '0),
              clk_i, 1'b1)

endmodule

bind mkl1_fill_evict mkl1_cover_fill_evict u_cover_fill_evict (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .dat_in_free_i          (dat_in_free_o),
    .mshr_info_i            (mshr_info_i),
    .evict_req_valid_i      (evict_req_valid_i),
    .evict_req_ready_i      (evict_req_ready_o),
    .sweep_evict_req_valid_i(sweep_evict_req_valid_i),
    .sweep_evict_req_ready_i(sweep_evict_req_ready_o),
    .wbb_busy_i             (wb_busy)
);
