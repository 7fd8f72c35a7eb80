// Formal harness of thread control alone, with fill completions spaced as the block spaces them.
module mkl1_formal_holds
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                            outcome_valid_i,
    input s2_outcome_t                     outcome_i,
    input logic                            outcome_misaligned_i,
    input logic                            mshr_wake_valid_i,
    input wake_t                           mshr_wake_i,
    input thread_mask_t                    sb_freed_i,
    input thread_mask_t                    sb_empty_i,
    input thread_mask_t                    maint_idle_i,
    input thread_mask_t                    miss_idle_i,
    input thread_mask_t                    config_park_i,
    input set_idx_t                        hold_query_set_i,
    input logic         [SnoopEntries-1:0] snp_wait_valid_i,
    input line_addr_t   [SnoopEntries-1:0] snp_wait_line_i
);

  localparam int unsigned FillCountWidth = $clog2(FillHoldEntries + 2);

  thread_mask_t                   wake;
  thread_mask_t                   thread_parked;
  thread_mask_t                   config_stop;
  thread_mask_t                   drain_urgent;
  thread_mask_t                   quiesced;
  way_mask_t                      hold_query_ways;
  hold_entry_t  [HoldEntries-1:0] hold;
  logic                           hold_expired;

  mkl1_thread_ctrl #(
      .NumThreads(NumThreads)
  ) u_thread_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .outcome_valid_i  (outcome_valid_i),
      .outcome_i        (outcome_i),
      .misaligned_i     (outcome_misaligned_i),
      .wake_o           (wake),
      .thread_parked_o  (thread_parked),
      .config_stop_o    (config_stop),
      .drain_urgent_o   (drain_urgent),
      .mshr_wake_valid_i(mshr_wake_valid_i),
      .mshr_wake_i      (mshr_wake_i),
      .sb_freed_i       (sb_freed_i),
      .sb_empty_i       (sb_empty_i),
      .maint_idle_i     (maint_idle_i),
      .miss_idle_i      (miss_idle_i),
      .config_park_i    (config_park_i),
      .quiesced_o       (quiesced),
      .hold_query_set_i (hold_query_set_i),
      .hold_query_ways_o(hold_query_ways),
      .hold_o           (hold),
      .hold_expired_o   (hold_expired),
      .snp_wait_valid_i (snp_wait_valid_i),
      .snp_wait_line_i  (snp_wait_line_i)
  );

  // ---------------------------------------------------------------------------
  // RESET AND INPUTS
  // ---------------------------------------------------------------------------
  // One reset in the first cycle. Completions come FillPassSpacing cycles
  // apart, which the formal task fill_spacing proves of the whole block.
  logic started_q = 1'b0;
  logic [FillPassSpacing-2:0] completed_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
    end else begin
      completed_q <= (FillPassSpacing - 1)'({completed_q, mshr_wake_valid_i});
    end
  end

  // ---------------------------------------------------------------------------
  // FILL HOLD BOUND
  // ---------------------------------------------------------------------------
  logic [FillCountWidth-1:0] fill_holds_live;
  logic fill_hold_starting;

  always_comb begin
    fill_holds_live = '0;
    for (int unsigned entry = 0; entry < FillHoldEntries; entry++) begin
      fill_holds_live += FillCountWidth'(hold[entry].valid);
    end
    fill_hold_starting = u_thread_ctrl.fill_start && !u_thread_ctrl.fill_snoop_waits;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assume (!(mshr_wake_valid_i && (|completed_q)));
      FillHoldsWithinTable :
      assert (fill_holds_live + FillCountWidth'(fill_hold_starting) <= FillCountWidth'(FillHoldEntries));
    end
  end

  // Only the hold table is checked here.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{wake, thread_parked, config_stop, drain_urgent, quiesced, hold_query_ways,
                            hold_expired};
  // verilator lint_on UNUSEDSIGNAL

endmodule
