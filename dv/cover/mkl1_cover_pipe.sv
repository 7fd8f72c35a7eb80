// Cover points of the pipeline: a fill that lands in a way whose disable has begun.
`include "mkl1_assert.svh"

module mkl1_cover_pipe
  import mkl1_pkg::*;
(
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       clk_i,
    input logic       rst_ni,
    input logic       fill_done_valid_i,
    input fill_done_t fill_done_i,
    input way_mask_t  way_disabled_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `MKL1_COVER(FillIntoDisabledWay, fill_done_valid_i && way_disabled_i[fill_done_i.way])

endmodule

bind mkl1_pipe mkl1_cover_pipe u_cover_pipe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .fill_done_valid_i(fill_done_valid_o),
    .fill_done_i      (fill_done_o),
    .way_disabled_i   (way_disabled_i)
);
