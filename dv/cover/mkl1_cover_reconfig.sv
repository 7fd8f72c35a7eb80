// Cover points of reconfiguration: a sweep that meets a reserved way, lines passed over, and refused retirements.
`include "mkl1_assert.svh"

module mkl1_cover_reconfig
  import mkl1_pkg::*;
(
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        clk_i,
    input logic        rst_ni,
    input logic        way_busy_i,
    input logic        maint_busy_i,
    input way_mask_t   way_enabled_i,
    input logic        walk_fresh_i,
    input line_state_t walk_state_i,
    input logic        retire_valid_i,
    input way_idx_t    retire_way_i,
    input logic        retire_ready_i,
    input logic        way_refused_i,
    input logic        walk_defer_i,
    input logic        defer_early_i,
    input logic        lap_i,
    input logic        walk_issue_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic retire_refused;

  // A retirement taken alone is refused exactly when the refusal flag rises
  assign retire_refused = retire_valid_i && retire_ready_i && way_refused_i;

  `MKL1_COVER(SweepMeetsReservedWay, way_busy_i && walk_fresh_i && walk_state_i.reserved)
  `MKL1_COVER(SweepPassesOverUsedLine, walk_defer_i)
  `MKL1_COVER(SweepPassesOverEarly, walk_defer_i && defer_early_i)
  `MKL1_COVER(SweepSecondLapIssues, lap_i && walk_issue_i)
  `MKL1_COVER(RetireRefused, retire_refused)
  `MKL1_COVER(RetireRefusedBusy, retire_refused && (way_busy_i || maint_busy_i))
  `MKL1_COVER(RetireRefusedWayOff, retire_refused && !way_enabled_i[retire_way_i])
  `MKL1_COVER(RetireRefusedLastWay,
              retire_refused && way_enabled_i == way_mask_t'(way_mask_t'(1) << retire_way_i))

endmodule

bind mkl1_reconfig mkl1_cover_reconfig u_cover_reconfig (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .way_busy_i    (way_busy_o),
    .maint_busy_i  (maint_busy_o),
    .way_enabled_i (way_enabled_o),
    .walk_fresh_i  (walk_fresh),
    .walk_state_i  (walk_state),
    .retire_valid_i(retire_valid_i),
    .retire_way_i  (retire_way_i),
    .retire_ready_i(retire_ready_o),
    .way_refused_i (way_refused_o),
    .walk_defer_i  (walk_defer),
    .defer_early_i (defer_early),
    .lap_i         (lap_q),
    .walk_issue_i  (walk_issue)
);
