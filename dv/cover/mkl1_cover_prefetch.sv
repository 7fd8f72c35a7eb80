// Cover points of the stride prefetcher and of its lines' use.
`include "mkl1_assert.svh"

module mkl1_cover_prefetch
  import mkl1_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         fill_i,
    input logic signed  [StrideWidth:0] fill_pointer_i,
    input stride_t                      fill_stride_i,
    input logic                         replace_i,
    input thread_mask_t                 spent_i,
    input thread_mask_t                 full_i,
    input thread_mask_t                 thread_held_i,
    input logic                         mshr_held_i,
    input logic                         giveback_apply_i
);

  // The candidate is the last line of its page in the stride's direction
  logic signed [StrideWidth:0] next_pointer;
  logic                        page_end;

  assign next_pointer = fill_pointer_i + (StrideWidth + 1)'(fill_stride_i);
  assign page_end = fill_i
      && (next_pointer < 0 || next_pointer >= (StrideWidth + 1)'(1 << PageLineWidth));

  `MKL1_COVER(PfCandidateAtPageEnd, page_end)
  `MKL1_COVER(PfStreamReplaced, replace_i)
  `MKL1_COVER(PfCandidateSpent, spent_i != '0)
  `MKL1_COVER(PfHeldForThreadRoom, (full_i & thread_held_i) != '0 && !mshr_held_i)
  `MKL1_COVER(PfHeldForMshrRoom, full_i != '0 && mshr_held_i)
  `MKL1_COVER(PfGivebackApplied, giveback_apply_i)

endmodule

bind mkl1_prefetch mkl1_cover_prefetch u_cover_prefetch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .fill_i          (fill_any),
    .fill_pointer_i  (stream_q[fill_thread][fill_stream].pointer),
    .fill_stride_i   (stream_q[fill_thread][fill_stream].stride),
    .replace_i       (train_apply && !train_hit_any && selected[train_victim].valid),
    .spent_i         (spent),
    .full_i          (full_q),
    .thread_held_i   (thread_held_q),
    .mshr_held_i     (mshr_held_q),
    .giveback_apply_i(giveback_apply)
);

// Useful and late lines are seen where S2 counts them
module mkl1_cover_prefetch_use
  import mkl1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic useful_i,
    input logic late_i
);

  `MKL1_COVER(PfUsefulPrefetch, useful_i)
  `MKL1_COVER(PfLatePrefetch, late_i)

endmodule

bind mkl1_pipe_s2_pf mkl1_cover_prefetch_use u_cover_prefetch_use (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .useful_i(events_o.useful),
    .late_i  (events_o.late)
);
