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
  thread_mask_t                   hold_threads;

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
      .hold_threads_o   (hold_threads),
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
      assume (32'(outcome_i.thread) < NumThreads);
      FillHoldsWithinTable :
      assert (fill_holds_live + FillCountWidth'(fill_hold_starting) <= FillCountWidth'(FillHoldEntries));
    end
  end

  // ---------------------------------------------------------------------------
  // SNOOPED HOLDS
  // ---------------------------------------------------------------------------
  // Each hold's age is counted here from its start: zero in the first cycle
  // its entry is valid, and again after an LR outcome of the entry's thread,
  // which replaces its LR hold. A hold that was valid with a snoop to its line
  // waiting must end by age SnoopedHoldCycles - 1, or at once if older. A
  // thread named to S0 must be waited for by a hold young enough that its SC
  // or AMO taken now reaches S2 under the hold, and none is named while a
  // snooped hold is older than that, since S0 matches the set and not the
  // line. A snoop in its transfer cycle or the next is not yet among the
  // waiting lines, so the young hold need not be a snooped one.
  localparam int unsigned AgeWidth = $clog2(HoldCycles + 2);

  logic [HoldEntries-1:0]               hold_snooped;
  logic [HoldEntries-1:0]               hold_snooped_q;
  logic [HoldEntries-1:0]               hold_valid_q;
  logic [HoldEntries-1:0]               hold_restart_q;
  logic [HoldEntries-1:0][AgeWidth-1:0] hold_age_q;
  logic [HoldEntries-1:0][AgeWidth-1:0] hold_age;
  logic [HoldEntries-1:0]               hold_restart;
  logic [HoldEntries-1:0][AgeWidth-1:0] design_age;
  thread_mask_t [HoldEntries-1:0]       hold_waits_for;
  thread_mask_t                         young;  // threads that a young hold waits for
  logic                                 old_snooped;  // a snooped hold too old for a pass

  always_comb begin
    young = '0;
    old_snooped = 1'b0;
    for (int unsigned entry = 0; entry < HoldEntries; entry++) begin
      hold_snooped[entry] = 1'b0;
      for (int unsigned snoop = 0; snoop < SnoopEntries; snoop++) begin
        hold_snooped[entry] |= hold[entry].valid && snp_wait_valid_i[snoop]
            && snp_wait_line_i[snoop] == hold[entry].line;
      end
      hold_age[entry] = (hold_valid_q[entry] && !hold_restart_q[entry]) ? hold_age_q[entry] + 1'b1
          : '0;
      hold_restart[entry] = 1'b0;
      hold_waits_for[entry] = '0;
      design_age[entry] = '0;
    end
    for (int unsigned entry = 0; entry < FillHoldEntries; entry++) begin
      hold_waits_for[entry] = u_thread_ctrl.fill_pending_q[entry];
      design_age[entry] = AgeWidth'(u_thread_ctrl.fill_age_q[entry]);
    end
    for (int unsigned t = 0; t < NumThreads; t++) begin
      hold_restart[FillHoldEntries+t] = outcome_valid_i && outcome_i.op == OpLr
          && 32'(outcome_i.thread) == t;
      hold_waits_for[FillHoldEntries+t][t] = 1'b1;
      design_age[FillHoldEntries+t] = AgeWidth'(u_thread_ctrl.lr_age_q[t]);
    end
    for (int unsigned entry = 0; entry < HoldEntries; entry++) begin
      if (hold[entry].valid && 32'(hold_age[entry]) < SnoopedHoldTakeCycles) begin
        young |= hold_waits_for[entry];
      end
      old_snooped |= hold[entry].valid && hold_snooped_q[entry]
          && 32'(hold_age[entry]) >= SnoopedHoldTakeCycles;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_snooped_q <= '0;
      hold_valid_q   <= '0;
      hold_restart_q <= '0;
      hold_age_q     <= '0;
    end else begin
      hold_snooped_q <= hold_snooped;
      hold_restart_q <= hold_restart;
      hold_age_q     <= hold_age;
      for (int unsigned entry = 0; entry < HoldEntries; entry++) begin
        hold_valid_q[entry] <= hold[entry].valid;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned entry = 0; entry < HoldEntries; entry++) begin
        if (hold[entry].valid) begin
          assert (hold_age[entry] == design_age[entry]);
          if (hold_snooped_q[entry]) begin
            assert (32'(hold_age[entry]) < SnoopedHoldCycles);
          end
        end
      end
      HeldThreadsTakeInTime : assert ((hold_threads & ~young) == '0);
      if (old_snooped) OldHoldStopsPasses : assert (hold_threads == '0);
    end
  end

  // Only the hold table is checked here.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{wake, thread_parked, config_stop, drain_urgent, quiesced, hold_query_ways,
                            hold_expired};
  // verilator lint_on UNUSEDSIGNAL

endmodule
