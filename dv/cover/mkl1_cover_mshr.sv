// Cover points of the MSHR file: full with a miss waiting, and a store joining a read.
`include "mkl1_assert.svh"

module mkl1_cover_mshr
  import mkl1_pkg::*;
(
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      miss_valid_i,
    input miss_t                     miss_i,
    input logic                      alloc_valid_i,
    input logic                      alloc_ready_i,
    input mshr_info_t [MaxMshrs-1:0] mshr_info_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A store, SC or AMO miss that joins an MSHR still reading a shared copy
  logic joins_read;

  always_comb begin
    joins_read = 1'b0;
    for (int unsigned index = 0; index < MaxMshrs; index++) begin
      joins_read |= mshr_info_i[index].valid && mshr_info_i[index].line == miss_i.line
          && mshr_info_i[index].state == MshrIsD && !mshr_info_i[index].own;
    end
  end

  `MKL1_COVER(MshrFullAllocWaits, alloc_valid_i && !alloc_ready_i)
  `MKL1_COVER(MshrStoreJoinsRead,
              miss_valid_i && miss_i.kind inside {MissStore, MissSc, MissAmo} && joins_read)

endmodule

bind mkl1_mshr mkl1_cover_mshr u_cover_mshr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .miss_valid_i (miss_valid_i),
    .miss_i       (miss_i),
    .alloc_valid_i(alloc_valid_i),
    .alloc_ready_i(alloc_ready_o),
    .mshr_info_i  (mshr_info_o)
);
