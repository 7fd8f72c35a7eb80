// Thread park and wake, configuration park and the line hold tables.
module mkl1_thread_ctrl
  import mkl1_pkg::*;
// Every unit takes the same count parameters, and this one needs only some.
// verilator lint_off UNUSEDPARAM
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned SbDepth = DefSbDepth,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter int unsigned NumWbb = DefWbb
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic rst_ni,

    // S2 outcomes
    input logic        outcome_valid_i,
    input s2_outcome_t outcome_i,
    input logic        misaligned_i,     // the outcome's request is misaligned

    // Park and wake
    output thread_mask_t wake_o,
    output thread_mask_t thread_parked_o,
    output thread_mask_t config_stop_o,
    output thread_mask_t drain_urgent_o,

    // Wake conditions
    input logic         mshr_wake_valid_i,
    input wake_t        mshr_wake_i,
    input thread_mask_t sb_freed_i,
    input thread_mask_t sb_empty_i,
    input thread_mask_t maint_idle_i,
    input thread_mask_t miss_idle_i,
    input thread_mask_t pf_idle_i,

    // Configuration park
    input  thread_mask_t config_park_i,
    output thread_mask_t quiesced_o,

    // Holds
    input  set_idx_t                        hold_query_set_i,
    output way_mask_t                       hold_query_ways_o,
    output hold_entry_t  [ HoldEntries-1:0] hold_o,
    output logic                            hold_expired_o,
    output thread_mask_t                    hold_threads_o,     // threads a young hold waits for
    input  logic         [SnoopEntries-1:0] snp_wait_valid_i,
    input  line_addr_t   [SnoopEntries-1:0] snp_wait_line_i
);

  `include "mkl1_assert.svh"

  localparam int unsigned ThreadBits = (NumThreads > 1) ? $clog2(NumThreads) : 1;
  localparam int unsigned FillBits = $clog2(FillHoldEntries);
  localparam int unsigned AgeWidth = $clog2(HoldCycles);
  localparam int unsigned HistoryDepth = 2;  // cycles a wake event is remembered
  localparam int unsigned ParkedTail = 3;  // cycles a park keeps the thread's requests replaying
  localparam thread_mask_t ThreadsPresent = thread_mask_t'((1 << NumThreads) - 1);

  typedef logic [ThreadBits-1:0] thread_sel_t;
  typedef logic [FillBits-1:0] fill_sel_t;
  typedef logic [AgeWidth-1:0] age_t;

  // ---------------------------------------------------------------------------
  // PARK STATE
  // ---------------------------------------------------------------------------
  thread_mask_t park_active_q;
  thread_mask_t park_active_d;
  park_reason_e reason_q              [  NumThreads];
  thread_mask_t fence_q;
  line_addr_t   line_q                [  NumThreads];
  thread_mask_t recent_park_q         [ParkedTail-1];
  thread_mask_t parked_q;
  thread_mask_t parked_d;
  thread_mask_t urgent_q;
  thread_mask_t urgent_d;
  thread_mask_t wake_q;
  thread_mask_t wake_d;
  thread_mask_t config_stop_q;
  thread_mask_t quiesced_q;
  thread_mask_t quiesced_d;

  // Wake events of the last cycles, for parks that were still in the pipeline
  logic         mshr_history_valid_q  [HistoryDepth];
  thread_mask_t mshr_history_threads_q[HistoryDepth];
  line_addr_t   mshr_history_line_q   [HistoryDepth];
  thread_mask_t freed_history_q       [HistoryDepth];

  logic         parking;
  thread_sel_t  park_thread;
  thread_mask_t park_now;
  thread_mask_t fence_new;

  assign parking = outcome_valid_i && (outcome_i.outcome == OutPark);
  assign park_thread = thread_sel_t'(outcome_i.thread);

  always_comb begin
    park_now = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      park_now[t] = parking && (32'(park_thread) == t);
    end
    fence_new = {MaxThreads{outcome_i.op == OpFence}};
  end

  // ---------------------------------------------------------------------------
  // WAKE CONDITIONS
  // ---------------------------------------------------------------------------
  // The outcome of S2 arrives late in the cycle. Every condition is formed
  // twice, for a park already recorded and for one being recorded now, and
  // the outcome only picks between them at the end.
  logic wake_line_new;  // this cycle's MSHR completion is on the outcome's line
  logic history_line_new[HistoryDepth];
  thread_mask_t miss_old;
  thread_mask_t miss_new;
  thread_mask_t woken_now;  // threads whose park on this cycle's completed line ends
  thread_mask_t condition_old;
  thread_mask_t condition_new;

  always_comb begin
    wake_line_new = mshr_wake_i.line == outcome_i.line;
    for (int unsigned h = 0; h < HistoryDepth; h++) begin
      history_line_new[h] = mshr_history_line_q[h] == outcome_i.line;
    end

    miss_old = '0;
    miss_new = '0;
    woken_now = '0;
    condition_old = '0;
    condition_new = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      logic completes_old;
      logic completes_new;
      logic freed_event;
      completes_old = mshr_wake_valid_i && mshr_wake_i.threads[t] && (mshr_wake_i.line == line_q[t]);
      completes_new = mshr_wake_valid_i && mshr_wake_i.threads[t] && wake_line_new;
      miss_old[t] = completes_old;
      miss_new[t] = completes_new;
      freed_event = sb_freed_i[t];
      for (int unsigned h = 0; h < HistoryDepth; h++) begin
        miss_old[t] |= mshr_history_valid_q[h] && mshr_history_threads_q[h][t]
            && (mshr_history_line_q[h] == line_q[t]);
        miss_new[t] |= mshr_history_valid_q[h] && mshr_history_threads_q[h][t]
            && history_line_new[h];
        freed_event |= freed_history_q[h][t];
      end
      woken_now[t] = park_now[t] ? completes_new : (park_active_q[t] && completes_old);

      unique case (reason_q[t])
        ParkMiss: condition_old[t] = miss_old[t];
        ParkSbFull: condition_old[t] = freed_event;
        ParkSbDrain: condition_old[t] = sb_empty_i[t] && (!fence_q[t] || maint_idle_i[t]);
        ParkMaint: condition_old[t] = maint_idle_i[t];
        ParkConfig: condition_old[t] = !config_park_i[t];
        default: condition_old[t] = 1'b1;
      endcase

      unique case (outcome_i.reason)
        ParkMiss: condition_new[t] = miss_new[t];
        ParkSbFull: condition_new[t] = freed_event;
        ParkSbDrain: condition_new[t] = sb_empty_i[t] && (!fence_new[t] || maint_idle_i[t]);
        ParkMaint: condition_new[t] = maint_idle_i[t];
        ParkConfig: condition_new[t] = !config_park_i[t];
        default: condition_new[t] = 1'b1;
      endcase
    end

    // The wake leaves from a register, so it is never shown before the cycle
    // in which the core sees the park outcome.
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      wake_d[t] = park_now[t] ? condition_new[t] : (park_active_q[t] && condition_old[t]);
      park_active_d[t] = park_now[t] ? !condition_new[t] : (park_active_q[t] && !condition_old[t]);
    end
  end

  // ---------------------------------------------------------------------------
  // CONFIGURATION PARK
  // ---------------------------------------------------------------------------
  // The stop is shown from a register, so a request that reaches S2 once it
  // is up parks, and anything the thread sent before is visible in the miss
  // queue and store buffer levels by then.
  always_comb begin
    quiesced_d = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      quiesced_d[t] = config_park_i[t] && config_stop_q[t] && miss_idle_i[t] && sb_empty_i[t]
          && maint_idle_i[t] && pf_idle_i[t] && !(park_active_q[t] && (reason_q[t] != ParkConfig));
    end
  end

  // Parked and urgent leave from registers too, so the store buffer and the
  // pipeline see no logic of this unit in front of them.
  always_comb begin
    urgent_d = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      park_reason_e reason_next;
      reason_next = park_now[t] ? outcome_i.reason : reason_q[t];
      urgent_d[t] = park_active_d[t] && ((reason_next == ParkSbFull) || (reason_next == ParkSbDrain));
    end
    parked_d = park_active_d | park_now;
    for (int unsigned k = 0; k < ParkedTail - 1; k++) begin
      parked_d |= recent_park_q[k];
    end
  end

  // ---------------------------------------------------------------------------
  // PARK REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_active_q <= '0;
      fence_q <= '0;
      wake_q <= '0;
      parked_q <= '0;
      urgent_q <= '0;
      config_stop_q <= '0;
      quiesced_q <= '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        reason_q[t] <= ParkNone;
      end
      for (int unsigned k = 0; k < ParkedTail - 1; k++) begin
        recent_park_q[k] <= '0;
      end
      for (int unsigned h = 0; h < HistoryDepth; h++) begin
        mshr_history_valid_q[h] <= 1'b0;
        freed_history_q[h] <= '0;
      end
    end else begin
      park_active_q <= park_active_d & ThreadsPresent;
      wake_q <= wake_d;
      parked_q <= parked_d & ThreadsPresent;
      urgent_q <= urgent_d;
      config_stop_q <= config_park_i & ThreadsPresent;
      quiesced_q <= quiesced_d;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (park_now[t]) begin
          reason_q[t] <= outcome_i.reason;
          fence_q[t]  <= fence_new[t];
        end
      end
      recent_park_q[0] <= park_now;
      for (int unsigned k = 1; k < ParkedTail - 1; k++) begin
        recent_park_q[k] <= recent_park_q[k-1];
      end
      mshr_history_valid_q[0] <= mshr_wake_valid_i;
      freed_history_q[0] <= sb_freed_i & ThreadsPresent;
      for (int unsigned h = 1; h < HistoryDepth; h++) begin
        mshr_history_valid_q[h] <= mshr_history_valid_q[h-1];
        freed_history_q[h] <= freed_history_q[h-1];
      end
    end
  end

  // Lines and thread lists are qualified by the registers above.
  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (park_now[t]) begin
        line_q[t] <= outcome_i.line;
      end
    end
    mshr_history_threads_q[0] <= mshr_wake_i.threads;
    mshr_history_line_q[0] <= mshr_wake_i.line;
    for (int unsigned h = 1; h < HistoryDepth; h++) begin
      mshr_history_threads_q[h] <= mshr_history_threads_q[h-1];
      mshr_history_line_q[h] <= mshr_history_line_q[h-1];
    end
  end

  assign wake_o = wake_q;
  assign thread_parked_o = parked_q;
  assign drain_urgent_o = urgent_q;
  assign config_stop_o = config_stop_q;
  assign quiesced_o = quiesced_q;

  // ---------------------------------------------------------------------------
  // FILL HOLDS
  // ---------------------------------------------------------------------------
  // A fill hold waits for the threads whose demand miss or store ownership the
  // fill completes. A line may carry a fill hold and LR holds at once, and
  // each ends on its own. The table has an entry for every hold that can be
  // live, because fill passes come at least FillPassSpacing cycles apart and
  // each hold ends within HoldCycles, so a fill never waits for room. A snoop
  // waiting on the line cuts the hold to SnoopedHoldCycles, as for LR holds.
  logic [FillHoldEntries-1:0] fill_valid_q;
  logic [FillHoldEntries-1:0] fill_valid_d;
  line_addr_t fill_line_q[FillHoldEntries];
  set_idx_t fill_set_q[FillHoldEntries];
  way_idx_t fill_way_q[FillHoldEntries];
  thread_mask_t fill_pending_q[FillHoldEntries];  // threads the hold waits for
  thread_mask_t fill_pending_d[FillHoldEntries];
  thread_mask_t fill_woken_q[FillHoldEntries];  // pending threads parked on the line
  thread_mask_t fill_woken_d[FillHoldEntries];
  age_t fill_age_q[FillHoldEntries];
  logic [FillHoldEntries-1:0] fill_expire;
  logic [FillHoldEntries-1:0] fill_snooped;  // a snoop to the line waits
  logic [FillHoldEntries-1:0] fill_line_done;  // an outcome on the line completes

  logic completion;
  thread_mask_t completer;
  thread_mask_t store_progress;
  logic fill_start;
  logic fill_snoop_waits;
  logic fill_allocate;
  fill_sel_t fill_slot;

  assign completion = outcome_valid_i && (outcome_i.outcome == OutComplete);
  assign fill_start = mshr_wake_valid_i
      && (((mshr_wake_i.threads | mshr_wake_i.own_threads) & ThreadsPresent) != '0);

  always_comb begin
    completer = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      completer[t] = 32'(park_thread) == t;
    end
    store_progress = (sb_freed_i | sb_empty_i) & ThreadsPresent;

    fill_snoop_waits = 1'b0;
    fill_snooped = '0;
    for (int unsigned s = 0; s < SnoopEntries; s++) begin
      fill_snoop_waits |= snp_wait_valid_i[s] && (snp_wait_line_i[s] == mshr_wake_i.line);
      for (int unsigned f = 0; f < FillHoldEntries; f++) begin
        fill_snooped[f] |= snp_wait_valid_i[s] && (snp_wait_line_i[s] == fill_line_q[f]);
      end
    end

    // The lowest free entry takes the next fill
    fill_slot = '0;
    for (int f = FillHoldEntries - 1; f >= 0; f--) begin
      if (!fill_valid_q[f]) fill_slot = fill_sel_t'(f);
    end
    fill_allocate = fill_start && !fill_snoop_waits && !fill_valid_q[fill_slot];
  end

  // A woken thread releases the hold by completing an access to the line, and
  // a waiter that was not parked on it by draining its store buffer. The
  // completion is late, so it is applied last: the hold ends if nothing else
  // is pending or only the completing thread is.
  always_comb begin
    for (int unsigned f = 0; f < FillHoldEntries; f++) begin
      thread_mask_t rest;
      rest = fill_pending_q[f] & ~(~fill_woken_q[f] & store_progress);
      fill_line_done[f] = outcome_i.line == fill_line_q[f];
      fill_expire[f] = fill_valid_q[f] && (32'(fill_age_q[f]) == HoldCycles - 1
          || (fill_snooped[f] && 32'(fill_age_q[f]) >= SnoopedHoldCycles - 1));
      fill_pending_d[f] = rest & ~((completion && fill_line_done[f]) ? completer : '0);
      fill_woken_d[f] = fill_woken_q[f];
      if (fill_valid_q[f]) begin
        fill_valid_d[f] = !fill_expire[f] && (rest != '0)
            && !(completion && fill_line_done[f] && (rest == completer));
      end else begin
        fill_valid_d[f]   = fill_allocate && (fill_slot == fill_sel_t'(f));
        fill_pending_d[f] = (mshr_wake_i.threads | mshr_wake_i.own_threads) & ThreadsPresent;
        fill_woken_d[f]   = woken_now;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= '0;
      for (int unsigned f = 0; f < FillHoldEntries; f++) begin
        fill_age_q[f] <= '0;
      end
    end else begin
      fill_valid_q <= fill_valid_d;
      for (int unsigned f = 0; f < FillHoldEntries; f++) begin
        fill_age_q[f] <= fill_valid_q[f] ? fill_age_q[f] + 1'b1 : '0;
      end
    end
  end

  // Each free entry loads the completion's fields, whether or not it starts.
  always_ff @(posedge clk_i) begin
    for (int unsigned f = 0; f < FillHoldEntries; f++) begin
      fill_pending_q[f] <= fill_pending_d[f];
      fill_woken_q[f]   <= fill_woken_d[f];
      if (!fill_valid_q[f]) begin
        fill_line_q[f] <= mshr_wake_i.line;
        fill_set_q[f]  <= mshr_wake_i.set;
        fill_way_q[f]  <= mshr_wake_i.way;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LR HOLDS
  // ---------------------------------------------------------------------------
  // One per thread, like the reservation, so an LR never lacks an entry. A
  // thread's next LR replaces the hold, and its next completed SC ends it.
  thread_mask_t lr_valid_q;
  thread_mask_t lr_valid_d;
  line_addr_t   lr_line_q                                            [NumThreads];
  set_idx_t     lr_set_q                                             [NumThreads];
  way_idx_t     lr_way_q                                             [NumThreads];
  age_t         lr_age_q                                             [NumThreads];
  thread_mask_t lr_expire;
  thread_mask_t lr_in_s2;  // an LR of the thread has its outcome now
  logic         lr_start;
  logic         lr_snoop_waits;
  logic         sc_done;
  thread_mask_t lr_snooped;

  assign sc_done  = completion && (outcome_i.op == OpSc);
  // A misaligned LR reads no line, so it starts no hold
  assign lr_start = completion && (outcome_i.op == OpLr) && !misaligned_i;

  always_comb begin
    lr_snoop_waits = 1'b0;
    for (int unsigned s = 0; s < SnoopEntries; s++) begin
      lr_snoop_waits |= snp_wait_valid_i[s] && (snp_wait_line_i[s] == outcome_i.line);
    end

    lr_in_s2   = '0;
    lr_expire  = '0;
    lr_valid_d = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      lr_in_s2[t] = outcome_valid_i && (outcome_i.op == OpLr) && completer[t];
      lr_expire[t] = lr_valid_q[t] && (32'(lr_age_q[t]) == HoldCycles - 1
          || (lr_snooped[t] && 32'(lr_age_q[t]) >= SnoopedHoldCycles - 1));
      if (lr_in_s2[t]) begin
        lr_valid_d[t] = 1'b0;
        if (lr_start && !lr_snoop_waits) begin
          lr_valid_d[t] = 1'b1;
        end
      end else begin
        lr_valid_d[t] = lr_valid_q[t] && !lr_expire[t] && !(sc_done && completer[t]);
      end
    end
  end

  // A snoop waiting on the line cuts its LR hold to SnoopedHoldCycles, so
  // that the write half of its SC and the data passes that the end of the
  // hold lets go still fit in the snoop's time.
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      lr_snooped[t] = 1'b0;
      for (int unsigned s = 0; s < SnoopEntries; s++) begin
        lr_snooped[t] |= snp_wait_valid_i[s] && (snp_wait_line_i[s] == lr_line_q[t]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lr_valid_q <= '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        lr_age_q[t] <= '0;
      end
    end else begin
      lr_valid_q <= lr_valid_d;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        lr_age_q[t] <= (lr_valid_q[t] && !lr_in_s2[t]) ? lr_age_q[t] + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (lr_in_s2[t]) begin
        lr_line_q[t] <= outcome_i.line;
        lr_set_q[t]  <= outcome_i.set;
        lr_way_q[t]  <= outcome_i.way;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // HOLD OUTPUTS
  // ---------------------------------------------------------------------------
  always_comb begin
    hold_query_ways_o = '0;
    for (int unsigned f = 0; f < FillHoldEntries; f++) begin
      hold_o[f].valid = fill_valid_q[f];
      hold_o[f].line  = fill_line_q[f];
      hold_o[f].set   = fill_set_q[f];
      hold_o[f].way   = fill_way_q[f];
      if (fill_valid_q[f] && (fill_set_q[f] == hold_query_set_i)) begin
        hold_query_ways_o[fill_way_q[f]] = 1'b1;
      end
    end
    // Entries of threads that the build leaves out stay empty
    for (int unsigned t = NumThreads; t < MaxThreads; t++) begin
      hold_o[FillHoldEntries+t] = '0;
    end
    for (int unsigned t = 0; t < NumThreads; t++) begin
      hold_o[FillHoldEntries+t].valid = lr_valid_q[t];
      hold_o[FillHoldEntries+t].line  = lr_line_q[t];
      hold_o[FillHoldEntries+t].set   = lr_set_q[t];
      hold_o[FillHoldEntries+t].way   = lr_way_q[t];
      if (lr_valid_q[t] && (lr_set_q[t] == hold_query_set_i)) begin
        hold_query_ways_o[lr_way_q[t]] = 1'b1;
      end
    end
  end

  assign hold_expired_o = (fill_expire != '0) || (lr_expire != '0);

  // S0 lets an SC or AMO through on a snooped set only for a thread that a
  // young hold waits for, so that the pass reaches S2 by the hold's last
  // cycle even when a snoop cuts the hold. Taken later, its write half would
  // land after the hold and push the snoop's data pass back. Holds of lines
  // without a waiting snoop count too, since a snoop transferred in this or
  // the last cycle is not yet among the waiting lines, and the woken SC
  // right after an upgrade meets the snoop that follows the CompAck.
  //
  // S0 checks the set and the thread, not the line, so a thread named by one
  // hold could lock the set of another snooped line just as that line's
  // hold runs out. The list is empty while any snooped hold is too old for
  // a pass. It is registered for S0's timing, so it is formed from each
  // hold's state in the next cycle.
  thread_mask_t hold_threads_d;
  thread_mask_t hold_threads_q;
  logic         snooped_hold_old;  // a snooped hold lasts into a cycle too late for a pass

  always_comb begin
    hold_threads_d   = '0;
    snooped_hold_old = 1'b0;
    for (int unsigned f = 0; f < FillHoldEntries; f++) begin
      if (fill_valid_q[f] && fill_valid_d[f]) begin
        if (32'(fill_age_q[f]) + 1 < SnoopedHoldTakeCycles) begin
          hold_threads_d |= fill_pending_d[f];
        end else if (fill_snooped[f]) begin
          snooped_hold_old = 1'b1;
        end
      end
    end
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (lr_valid_q[t] && lr_valid_d[t] && !lr_in_s2[t]) begin
        if (32'(lr_age_q[t]) + 1 < SnoopedHoldTakeCycles) begin
          hold_threads_d[t] = 1'b1;
        end else if (lr_snooped[t]) begin
          snooped_hold_old = 1'b1;
        end
      end
    end
    if (snooped_hold_old) hold_threads_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_threads_q <= '0;
    end else begin
      hold_threads_q <= hold_threads_d & ThreadsPresent;
    end
  end

  assign hold_threads_o = hold_threads_q;

  // A small build reads only the low thread bits.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{outcome_i.thread, outcome_i.reissue};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(ParkHasReason, parking |-> (outcome_i.reason != ParkNone))
  `MKL1_ASSERT(NoParkWhileParked, (park_now & park_active_q) == '0)
  `MKL1_ASSERT(WakeOnlyParked, (wake_o & ~ThreadsPresent) == '0)
  `MKL1_ASSERT_KNOWN(WakeKnown, {wake_o, thread_parked_o, drain_urgent_o, quiesced_o})

  // The table size rests on the spacing of fill completions
  for (genvar k = 1; k < FillPassSpacing; k++) begin : gen_fill_spacing
    `MKL1_ASSERT(FillPassesSpaced, mshr_wake_valid_i |-> !$past(mshr_wake_valid_i, k))
  end
  `MKL1_ASSERT(FillHoldFound, fill_start && !fill_snoop_waits |-> !fill_valid_q[fill_slot])
  `MKL1_ASSERT(LrHoldStarts, lr_start && !lr_snoop_waits |=> lr_valid_q[$past(park_thread)])
  `MKL1_COVER(FillHoldsAtLimit, fill_allocate && $countones(fill_valid_q) == FillHoldEntries - 1)
  `MKL1_COVER(FillHoldTableFull, fill_valid_q == '1)
  `MKL1_COVER(OwnershipFillHold, fill_allocate && (mshr_wake_i.threads == '0))
  `MKL1_COVER(LrHoldEveryThread, lr_valid_q == ThreadsPresent)
  `MKL1_COVER(SnoopedFillHoldCut, |(fill_expire & fill_snooped))
  `MKL1_ASSERT(HeldThreadsPresent, (hold_threads_o & ~ThreadsPresent) == '0)

`ifndef SYNTHESIS
  // Every thread named to S0 has a live hold young enough for its pass
  thread_mask_t young_held;
  always_comb begin
    young_held = '0;
    for (int unsigned f = 0; f < FillHoldEntries; f++) begin
      if (fill_valid_q[f] && 32'(fill_age_q[f]) < SnoopedHoldTakeCycles)
        young_held |= fill_pending_q[f];
    end
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (lr_valid_q[t] && 32'(lr_age_q[t]) < SnoopedHoldTakeCycles) young_held[t] = 1'b1;
    end
  end
  `MKL1_ASSERT(HeldThreadsYoung, (hold_threads_o & ~young_held) == '0)
`endif

  for (genvar f = 0; f < FillHoldEntries; f++) begin : gen_fill_rules
    // Every hold ends within HoldCycles of its start
    `MKL1_ASSERT(FillHoldBounded, fill_expire[f] |=> !fill_valid_q[f])
    `MKL1_ASSERT(FillSnoopedHoldCut,
                 fill_valid_q[f] && fill_snooped[f] |=> !fill_valid_q[f] || 32'(fill_age_q[f]) < SnoopedHoldCycles)
    `MKL1_ASSERT(FillHoldAgeBounded, fill_valid_q[f] |-> 32'(fill_age_q[f]) < HoldCycles)

    // A pass let through on a snooped set while the hold was young reaches S2
    // two cycles later, before the hold can run out.
    `MKL1_ASSERT(FillExpiresAfterTake,
                 fill_expire[f] |-> 32'(fill_age_q[f]) >= SnoopedHoldTakeCycles + 1)
    // Formed from registered state only, because the simulators were seen to
    // sample the next-state terms differently. A hold live now at an age of
    // one or more was live in the last cycle too.
    `MKL1_ASSERT(FillOldHoldStopsPasses,
                 $past(
                     fill_valid_q[f] && fill_snooped[f]
                 ) && fill_valid_q[f] &&
                     32'(fill_age_q[f]) >= SnoopedHoldTakeCycles |-> hold_threads_o == '0)

    // A thread woken by the fill keeps the hold until it completes an access
    // to the line, a woken SC included, or the hold reaches its limit.
    for (genvar t = 0; t < NumThreads; t++) begin : gen_woken
      `MKL1_ASSERT(WokenHoldLasts,
                   fill_valid_q[f] && fill_woken_q[f][t] && fill_pending_q[f][t] && !fill_expire[f]
          && !(completion && completer[t] && fill_line_done[f]) |=> fill_valid_q[f])
    end
  end

  for (genvar t = 0; t < NumThreads; t++) begin : gen_lr_rules
    `MKL1_ASSERT(LrHoldBounded, lr_expire[t] && !lr_in_s2[t] |=> !lr_valid_q[t])
    `MKL1_ASSERT(LrHoldAgeBounded, lr_valid_q[t] |-> 32'(lr_age_q[t]) < HoldCycles)
    `MKL1_ASSERT(LrExpiresAfterTake, lr_expire[t] |-> 32'(lr_age_q[t]) >= SnoopedHoldTakeCycles + 1)
    `MKL1_ASSERT(LrOldHoldStopsPasses,
                 $past(
                     lr_valid_q[t] && lr_snooped[t]
                 ) && lr_valid_q[t] &&
                     32'(lr_age_q[t]) >= SnoopedHoldTakeCycles |-> hold_threads_o == '0)
    `MKL1_ASSERT(
        LrSnoopedHoldCut,
        lr_valid_q[t] && lr_snooped[t] |=> !lr_valid_q[t] || 32'(lr_age_q[t]) < SnoopedHoldCycles)
  end

endmodule
