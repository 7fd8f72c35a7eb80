// Cover points of the snoop table: full, answers from a write-back buffer, and reset mid-snoop.
`include "mkl1_assert.svh"

module mkl1_cover_snoop_table
  import mkl1_pkg::*;
(
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic        [CreditCntWidth-1:0] snp_in_free_i,
    input logic                             snp_result_valid_i,
    input snp_result_t                      snp_result_i,
    input logic                             wbb_can_give_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic from_wbb;
  logic snoop_busy;

  assign from_wbb   = snp_result_valid_i && snp_result_i.action == SnpActFromWbb;
  assign snoop_busy = snp_in_free_i != CreditCntWidth'(SnoopEntries);

  `MKL1_COVER(SnoopTableFull, snp_in_free_i == '0)
  `MKL1_COVER(SnoopTakesWbbData, from_wbb && wbb_can_give_i)
  `MKL1_COVER(SnoopAfterWbAck, from_wbb && !wbb_can_give_i)

  // RESET IN THE MIDDLE
  // The reset is what this point looks at, so it is not disabled by it. The
  // first reset of a run meets flops that start from random values, so a
  // reset counts only once the unit has run out of reset.
  logic ran_q;

  initial ran_q = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) ran_q <= 1'b1;
  end

  `MKL1_COVER(ResetMidSnoop, ran_q && !rst_ni && $past(rst_ni) && $past(snoop_busy), clk_i, 1'b1)

endmodule

bind mkl1_snoop_table mkl1_cover_snoop_table u_cover_snoop_table (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .snp_in_free_i     (snp_in_free_o),
    .snp_result_valid_i(snp_result_valid_i),
    .snp_result_i      (snp_result_i),
    .wbb_can_give_i    (wbb_can_give_i)
);
