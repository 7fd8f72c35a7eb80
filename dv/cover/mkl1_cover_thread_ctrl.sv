// Cover points of thread control: an LR that replaces its hold while every LR hold is in use.
`include "mkl1_assert.svh"

module mkl1_cover_thread_ctrl
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads
) (
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          outcome_valid_i,
    input s2_outcome_t                   outcome_i,
    input hold_entry_t [HoldEntries-1:0] hold_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic lr_holds_full;

  always_comb begin
    lr_holds_full = 1'b1;
    for (int unsigned index = 0; index < NumThreads; index++) begin
      lr_holds_full &= hold_i[FillHoldEntries+index].valid;
    end
  end

  `MKL1_COVER(
      LrHoldsFullNewLr,
      lr_holds_full && outcome_valid_i && outcome_i.op == OpLr && outcome_i.outcome == OutComplete)

endmodule

bind mkl1_thread_ctrl mkl1_cover_thread_ctrl #(
    .NumThreads(NumThreads)
) u_cover_thread_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .outcome_valid_i(outcome_valid_i),
    .outcome_i      (outcome_i),
    .hold_i         (hold_o)
);
