// Cover points across units: fills held back for hold room, and LR/SC with an intervening snoop.
`include "mkl1_assert.svh"

module mkl1_cover_top
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads
) (
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         fill_valid_i,
    input logic                         fill_hold_room_i,
    input logic                         snp_result_valid_i,
    input logic                         line_removed_valid_i,
    input line_ref_t                    line_removed_i,
    input logic                         outcome_valid_i,
    input s2_outcome_t                  outcome_i,
    input logic        [NumThreads-1:0] rsv_valid_i,
    input line_addr_t                   rsv_line_i          [NumThreads]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // A snoop pass whose S2 removes a line that a thread holds a reservation on
  logic [NumThreads-1:0] lost_now;

  always_comb begin
    for (int unsigned index = 0; index < NumThreads; index++) begin
      lost_now[index] = snp_result_valid_i && line_removed_valid_i && rsv_valid_i[index]
          && rsv_line_i[index] == line_removed_i.line;
    end
  end

  // Per thread since its last LR: the reservation went to a snoop, and
  // another thread had an access in between
  logic [NumThreads-1:0] lost_q;
  logic [NumThreads-1:0] switched_q;
  logic                  own_lr;
  logic                  own_sc;

  assign own_lr = outcome_valid_i && outcome_i.op == OpLr && outcome_i.outcome == OutComplete;
  assign own_sc = outcome_valid_i && outcome_i.op == OpSc && outcome_i.outcome == OutComplete;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q     <= '0;
      switched_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumThreads; index++) begin
        if ((own_lr || own_sc) && outcome_i.thread == thread_id_t'(index)) begin
          lost_q[index]     <= 1'b0;
          switched_q[index] <= 1'b0;
        end else begin
          if (lost_now[index]) lost_q[index] <= 1'b1;
          if (outcome_valid_i && outcome_i.thread != thread_id_t'(index)) switched_q[index] <= 1'b1;
        end
      end
    end
  end

  `MKL1_COVER(FillWithheldForHolds, fill_valid_i && !fill_hold_room_i)
  `MKL1_COVER(RsvLostToSnoop, lost_now != '0)
  `MKL1_COVER(ScAfterRsvLostToSnoop,
              own_sc && lost_q[outcome_i.thread] && switched_q[outcome_i.thread])

endmodule

bind mkl1_top mkl1_cover_top #(
    .NumThreads(NumThreads)
) u_cover_top (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .fill_valid_i        (fill_valid),
    .fill_hold_room_i    (fill_hold_room),
    .snp_result_valid_i  (snp_result_valid),
    .line_removed_valid_i(line_removed_valid),
    .line_removed_i      (line_removed),
    .outcome_valid_i     (outcome_valid),
    .outcome_i           (outcome),
    .rsv_valid_i         (u_atomics.valid_q),
    .rsv_line_i          (u_atomics.line_q)
);
