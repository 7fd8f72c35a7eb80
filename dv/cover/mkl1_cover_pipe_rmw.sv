// Cover points of the side unit: a full scrub queue, a write-half queue taken up with an AMO or SC in flight, and the errors of side reads.
`include "mkl1_assert.svh"

module mkl1_cover_pipe_rmw
  import mkl1_pkg::*;
#(
    parameter int unsigned WriteDepth = 8,
    parameter int unsigned TakenWidth = 4
) (
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         scrub_req_valid_i,
    input logic                         scrub_valid_i,
    input logic                         err_valid_i,
    input err_report_t                  err_i,
    input logic        [TakenWidth-1:0] write_taken_i,
    input logic                         main_rmw_s1_i,
    input logic                         main_rmw_s2_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `MKL1_COVER(ScrubQueueFullWordDropped, scrub_req_valid_i && scrub_valid_i)
  `MKL1_COVER(ErrDataCorrectedSideRead, err_valid_i && err_i.kind == ErrDataCorrected)
  `MKL1_COVER(ErrDataUncorrectableSideRead, err_valid_i && err_i.kind == ErrDataUncorrectable)

  // Every entry queued or on its way, with an AMO or SC pass among the pushes
  `MKL1_COVER(WriteQueueFullMainWriteInFlight,
              32'(write_taken_i) == WriteDepth && (main_rmw_s1_i || main_rmw_s2_i))

endmodule

bind mkl1_pipe_rmw mkl1_cover_pipe_rmw #(
    .WriteDepth(WriteDepth),
    .TakenWidth(TakenWidth)
) u_cover_pipe_rmw (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .scrub_req_valid_i(scrub_req_valid_i),
    .scrub_valid_i    (scrub_valid_o),
    .err_valid_i      (err_valid_o),
    .err_i            (err_o),
    .write_taken_i    (write_taken),
    .main_rmw_s1_i    (main_rmw_s1_i),
    .main_rmw_s2_i    (main_rmw_s2_i)
);
