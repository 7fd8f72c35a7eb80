// Cover points of four collisions that only directed top-level tests reach.
`include "mkl1_assert.svh"

// Each point also records its cycles here, by the set or line it met on, so
// that the test aimed at it can fail when it was not reached. Tests read
// these records only to tell whether their case occurred.
package mkl1_cover_reach_pkg;

  import mkl1_pkg::*;

  set_idx_t drain_cancel_sets[$];
  line_addr_t clean_superseded_lines[$];
  line_addr_t shared_wait_rmw_lines[$];
  line_addr_t snoop_behind_fill_lines[$];

  function automatic int unsigned count_set(ref set_idx_t sets[$], input set_idx_t set);
    int unsigned found = 0;
    foreach (sets[i]) if (sets[i] == set) found++;
    return found;
  endfunction

  function automatic int unsigned count_line(ref line_addr_t lines[$], input line_addr_t line);
    int unsigned found = 0;
    foreach (lines[i]) if (lines[i] == line) found++;
    return found;
  endfunction

endpackage

module mkl1_cover_reach
  import mkl1_pkg::*;
#(
    parameter  int unsigned WriteDepth = 8,
    localparam int unsigned PtrWidth   = (WriteDepth > 1) ? $clog2(WriteDepth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Side unit: write-half queue
    input logic     [WriteDepth-1:0] queue_cancel_i,
    input logic                      write_pop_i,
    input logic     [  PtrWidth-1:0] queue_head_i,
    input set_idx_t                  removed_set_i,

    // Write-back buffers
    input logic                                    clean_read_done_i,
    input wbb_idx_t                                clean_read_wbb_i,
    input line_addr_t                              clean_read_line_i,
    input logic       [MaxWbb-1:0][    MaxWbb-1:0] wbb_same_slot_i,
    input logic       [MaxWbb-1:0][MshrIdxWidth:0] wbb_tag_i,

    // S2 snoop result
    input logic        snp_result_valid_i,
    input snp_result_t snp_result_i,
    input l2_snp_op_e  snp_op_i,
    input line_addr_t  snp_line_i,

    // S2 hazard: snoop behind a fill of its line
    input logic     snoop_in_s2_i,
    input main_op_e s2_kind_i,
    input way_idx_t s2_snp_way_i,
    input logic     same_line_q_i,
    input logic     prev_fill_q_i,
    input logic     prev_write_q_i,
    input way_idx_t prev_way_q_i
);

  // DRAIN CANCELLED IN THE QUEUE
  // A slot popped in the cycle of its cancel is not counted, because it no
  // longer waits.
  logic [WriteDepth-1:0] popped_slot;
  logic                  drain_cancel_queued;

  always_comb begin
    popped_slot = '0;
    if (write_pop_i) popped_slot[queue_head_i] = 1'b1;
  end

  assign drain_cancel_queued = |(queue_cancel_i & ~popped_slot);

  // CLEAN COPY SUPERSEDED, BOTH FROM THE WALKER
  // The top bit of a buffer's tag marks a register command's walker.
  logic [MaxWbb-1:0] wbb_walker;
  logic              clean_superseded_by_walker;

  always_comb begin
    for (int unsigned w = 0; w < MaxWbb; w++) wbb_walker[w] = wbb_tag_i[w][MshrIdxWidth];
  end

  always_comb begin
    clean_superseded_by_walker = 1'b0;
    for (int unsigned w = 0; w < MaxWbb; w++) begin
      if (clean_read_done_i && wbb_same_slot_i[w][clean_read_wbb_i] && wbb_walker[w]
          && wbb_walker[clean_read_wbb_i]) begin
        clean_superseded_by_walker = 1'b1;
      end
    end
  end

  // SNPSHARED LOOKUP WAITS FOR A WORD LOCK
  logic shared_wait_rmw;

  assign shared_wait_rmw = snp_result_valid_i && !snp_result_i.data_pass
      && snp_result_i.action == SnpActNeedData && snp_result_i.old_state == MesiE
      && snp_op_i == SnpShared;

  // SNOOP TAKES THE STATE OF A FILL ONE CYCLE AHEAD
  logic snoop_behind_fill;

  assign snoop_behind_fill = snoop_in_s2_i && same_line_q_i && prev_fill_q_i && prev_write_q_i
      && (s2_kind_i == MainSnpLookup || prev_way_q_i == s2_snp_way_i);

  `MKL1_COVER(DrainCancelQueued, drain_cancel_queued)
  `MKL1_COVER(CleanSupersededByWalker, clean_superseded_by_walker)
  `MKL1_COVER(SharedLookupWaitRmw, shared_wait_rmw)
  `MKL1_COVER(SnoopBehindFill, snoop_behind_fill)

  // COUNTS FOR THE TESTS
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (drain_cancel_queued) mkl1_cover_reach_pkg::drain_cancel_sets.push_back(removed_set_i);
      if (clean_superseded_by_walker) begin
        mkl1_cover_reach_pkg::clean_superseded_lines.push_back(clean_read_line_i);
      end
      if (shared_wait_rmw) mkl1_cover_reach_pkg::shared_wait_rmw_lines.push_back(snp_line_i);
      if (snoop_behind_fill) mkl1_cover_reach_pkg::snoop_behind_fill_lines.push_back(snp_line_i);
    end
  end

endmodule

// Bound into the pipeline, where three of the points sit. The write-back
// buffers are reached through the top, by its module name.
bind mkl1_pipe mkl1_cover_reach u_cover_reach (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .queue_cancel_i    (u_rmw.queue_cancel),
    .write_pop_i       (u_rmw.write_pop),
    .queue_head_i      (u_rmw.u_write_fifo.head_q),
    .removed_set_i     (line_removed_o.set),
    .clean_read_done_i (mkl1_top.u_coherence.u_fill_evict.clean_read_done),
    .clean_read_wbb_i  (mkl1_top.u_coherence.u_fill_evict.evict_done_i.wbb),
    .clean_read_line_i (mkl1_top.u_coherence.u_fill_evict.evict_done_i.line),
    .wbb_same_slot_i   (mkl1_top.u_coherence.u_fill_evict.wb_same_slot),
    .wbb_tag_i         (mkl1_top.u_coherence.u_fill_evict.wb_tag_q),
    .snp_result_valid_i(u_s2.snp_result_valid_o),
    .snp_result_i      (u_s2.snp_result_o),
    .snp_op_i          (s2_q.snp.op),
    .snp_line_i        (s2_q.snp.line),
    .snoop_in_s2_i     (u_hazard.snoop_in_s2),
    .s2_kind_i         (s2_q.kind),
    .s2_snp_way_i      (s2_q.snp.way),
    .same_line_q_i     (u_hazard.same_line_q),
    .prev_fill_q_i     (u_hazard.prev_q.fill),
    .prev_write_q_i    (u_hazard.prev_q.write),
    .prev_way_q_i      (u_hazard.prev_q.way)
);
