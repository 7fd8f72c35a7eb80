// Cover points of the way prediction: ways read for a reason other than a match, and misses.
`include "mkl1_assert.svh"

module mkl1_cover_way_predict
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets  = DefSets,
    parameter int unsigned NumMshrs = DefMshrs
) (
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    // Word read in S0
    input logic      lookup_valid_i,
    input set_idx_t  lookup_set_i,
    input logic      enable_i,
    input way_mask_t valid_ways_i,
    input way_mask_t match_ways_i,
    input way_mask_t bad_ways_i,
    input way_mask_t read_ways_i,

    // Passes and state behind the forced ways
    input mshr_info_t [MaxMshrs-1:0] mshr_info_i,
    input tag_fix_t                  tag_fix_i,
    input pipe_op_t                  s1_op_i,
    input pipe_op_t                  s2_op_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Ways that the partial tag alone would read
  way_mask_t matched;
  way_mask_t sm_a_ways;
  way_mask_t rewrite_ways;
  way_mask_t fill_ways;
  logic      predicting;

  assign matched    = valid_ways_i & match_ways_i;
  assign predicting = lookup_valid_i && enable_i;

  always_comb begin
    sm_a_ways    = '0;
    rewrite_ways = '0;
    fill_ways    = '0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_info_i[mshr].valid && mshr_info_i[mshr].state == MshrSmA && set_of(
              mshr_info_i[mshr].line, NumSets
          ) == lookup_set_i) begin
        sm_a_ways[mshr_info_i[mshr].way] = 1'b1;
      end
    end
    if (tag_fix_i.valid && tag_fix_i.set == lookup_set_i) begin
      rewrite_ways[tag_fix_i.way] = 1'b1;
    end
    if (s1_op_i.kind == MainFill && s1_op_i.set == lookup_set_i) begin
      fill_ways[s1_op_i.fill.way] = 1'b1;
    end
    if (s2_op_i.kind == MainFill && s2_op_i.set == lookup_set_i) begin
      fill_ways[s2_op_i.fill.way] = 1'b1;
    end
  end

  // FORCED READS
  `MKL1_COVER(WayReadSmA, predicting && |(sm_a_ways & read_ways_i & ~matched))
  `MKL1_COVER(WayReadRewrite, predicting && |(rewrite_ways & read_ways_i & ~matched))
  `MKL1_COVER(WayReadFillAhead, predicting && |(fill_ways & read_ways_i & ~valid_ways_i))
  `MKL1_COVER(WayReadBadCopy,
              predicting && |(valid_ways_i & bad_ways_i & read_ways_i & ~match_ways_i))

  // MATCHES
  `MKL1_COVER(WordReadNoBank, predicting && read_ways_i == '0)
  `MKL1_COVER(PartialTagAlias, predicting && $countones(matched) > 1)

endmodule

bind mkl1_way_predict mkl1_cover_way_predict #(
    .NumSets (NumSets),
    .NumMshrs(NumMshrs)
) u_cover_way_predict (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_valid_i(lookup_valid_i),
    .lookup_set_i  (lookup_set_i),
    .enable_i      (enable_q),
    .valid_ways_i  (valid_ways_i),
    .match_ways_i  (match_ways),
    .bad_ways_i    (bad_ways),
    .read_ways_i   (read_ways_o),
    .mshr_info_i   (mshr_info_i),
    .tag_fix_i     (tag_fix_i),
    .s1_op_i       (s1_op_i),
    .s2_op_i       (s2_op_i)
);
