// Thread park and wake, configuration park and the line hold table.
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

    // Configuration park
    input  thread_mask_t config_park_i,
    output thread_mask_t quiesced_o,

    // Holds
    input  set_idx_t                       hold_query_set_i,
    output way_mask_t                      hold_query_ways_o,
    output hold_entry_t [ HoldEntries-1:0] hold_o,
    output logic                           hold_expired_o,
    input  logic        [SnoopEntries-1:0] snp_wait_valid_i,
    input  line_addr_t [SnoopEntries-1:0]  snp_wait_line_i
);

  `include "mkl1_assert.svh"

  localparam int unsigned ThreadBits = (NumThreads > 1) ? $clog2(NumThreads) : 1;
  localparam int unsigned HoldBits = $clog2(HoldEntries);
  localparam int unsigned AgeWidth = $clog2(HoldCycles);
  localparam int unsigned HistoryDepth = 2;  // cycles a wake event is remembered
  localparam int unsigned ParkedTail = 3;  // cycles a park keeps the thread's requests replaying
  localparam thread_mask_t ThreadsPresent = thread_mask_t'((1 << NumThreads) - 1);

  typedef logic [ThreadBits-1:0] thread_sel_t;
  typedef logic [HoldBits-1:0] hold_sel_t;
  typedef logic [AgeWidth-1:0] age_t;

  // ---------------------------------------------------------------------------
  // PARK STATE
  // ---------------------------------------------------------------------------
  thread_mask_t park_active_q;
  thread_mask_t park_active_d;
  park_reason_e reason_q                                             [  NumThreads];
  thread_mask_t fence_q;
  line_addr_t   line_q                                               [  NumThreads];
  thread_mask_t recent_park_q                                        [  ParkedTail];
  thread_mask_t wake_q;
  thread_mask_t wake_d;
  thread_mask_t config_stop_q;
  thread_mask_t quiesced_q;
  thread_mask_t quiesced_d;

  // Wake events of the last cycles, for parks that were still in the pipeline
  logic         mshr_history_valid_q                                 [HistoryDepth];
  thread_mask_t mshr_history_threads_q                               [HistoryDepth];
  line_addr_t   mshr_history_line_q                                  [HistoryDepth];
  thread_mask_t freed_history_q                                      [HistoryDepth];

  logic         parking;
  thread_sel_t  park_thread;
  thread_mask_t park_now;
  thread_mask_t waiting;
  thread_mask_t miss_event;
  thread_mask_t miss_event_now;  // from this cycle's MSHR completion
  thread_mask_t condition;
  park_reason_e reason                                               [  NumThreads];
  thread_mask_t fence;
  line_addr_t   park_line                                            [  NumThreads];

  assign parking = outcome_valid_i && (outcome_i.outcome == OutPark);
  assign park_thread = thread_sel_t'(outcome_i.thread);

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      park_now[t] = parking && (32'(park_thread) == t);
      reason[t] = park_now[t] ? outcome_i.reason : reason_q[t];
      fence[t] = park_now[t] ? (outcome_i.op == OpFence) : fence_q[t];
      park_line[t] = park_now[t] ? outcome_i.line : line_q[t];
      waiting[t] = park_now[t] || park_active_q[t];
    end
    for (int unsigned t = NumThreads; t < MaxThreads; t++) begin
      park_now[t] = 1'b0;
      fence[t] = 1'b0;
      waiting[t] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // WAKE CONDITIONS
  // ---------------------------------------------------------------------------
  always_comb begin
    miss_event = '0;
    miss_event_now = '0;
    condition = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      logic freed_event;
      miss_event_now[t] = mshr_wake_valid_i && mshr_wake_i.threads[t]
          && (mshr_wake_i.line == park_line[t]);
      miss_event[t] = miss_event_now[t];
      freed_event = sb_freed_i[t];
      for (int unsigned h = 0; h < HistoryDepth; h++) begin
        miss_event[t] |= mshr_history_valid_q[h] && mshr_history_threads_q[h][t]
            && (mshr_history_line_q[h] == park_line[t]);
        freed_event |= freed_history_q[h][t];
      end

      unique case (reason[t])
        ParkMiss: condition[t] = miss_event[t];
        ParkSbFull: condition[t] = freed_event;
        ParkSbDrain: condition[t] = sb_empty_i[t] && (!fence[t] || maint_idle_i[t]);
        ParkMaint: condition[t] = maint_idle_i[t];
        ParkConfig: condition[t] = !config_park_i[t];
        default: condition[t] = 1'b1;
      endcase
    end

    // The wake leaves from a register, so it is never shown before the cycle
    // in which the core sees the park outcome.
    wake_d = waiting & condition;
    park_active_d = waiting & ~condition;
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
          && maint_idle_i[t] && !(park_active_q[t] && (reason_q[t] != ParkConfig));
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
      config_stop_q <= '0;
      quiesced_q <= '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        reason_q[t] <= ParkNone;
      end
      for (int unsigned k = 0; k < ParkedTail; k++) begin
        recent_park_q[k] <= '0;
      end
      for (int unsigned h = 0; h < HistoryDepth; h++) begin
        mshr_history_valid_q[h] <= 1'b0;
        freed_history_q[h] <= '0;
      end
    end else begin
      park_active_q <= park_active_d;
      wake_q <= wake_d;
      config_stop_q <= config_park_i & ThreadsPresent;
      quiesced_q <= quiesced_d;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (park_now[t]) begin
          reason_q[t] <= outcome_i.reason;
          fence_q[t]  <= fence[t];
        end
      end
      recent_park_q[0] <= park_now;
      for (int unsigned k = 1; k < ParkedTail; k++) begin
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

  always_comb begin
    thread_mask_t recent;
    recent = '0;
    for (int unsigned k = 0; k < ParkedTail; k++) begin
      recent |= recent_park_q[k];
    end
    thread_parked_o = park_active_q | recent;
    drain_urgent_o  = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      drain_urgent_o[t] = park_active_q[t]
          && ((reason_q[t] == ParkSbFull) || (reason_q[t] == ParkSbDrain));
    end
  end

  assign wake_o = wake_q;
  assign config_stop_o = config_stop_q;
  assign quiesced_o = quiesced_q;

  // ---------------------------------------------------------------------------
  // HOLD TABLE
  // ---------------------------------------------------------------------------
  logic [HoldEntries-1:0] hold_valid_q;
  logic [HoldEntries-1:0] hold_valid_d;
  logic [HoldEntries-1:0] hold_lr_q;  // LR hold, else fill hold
  logic [HoldEntries-1:0] hold_lr_d;
  line_addr_t hold_line_q[HoldEntries];
  line_addr_t hold_line_d[HoldEntries];
  set_idx_t hold_set_q[HoldEntries];
  set_idx_t hold_set_d[HoldEntries];
  way_idx_t hold_way_q[HoldEntries];
  way_idx_t hold_way_d[HoldEntries];
  thread_sel_t hold_thread_q[HoldEntries];  // the LR's thread
  thread_sel_t hold_thread_d[HoldEntries];
  thread_mask_t hold_pending_q[HoldEntries];  // threads whose access the hold waits for
  thread_mask_t hold_pending_d[HoldEntries];
  thread_mask_t hold_woken_q[HoldEntries];  // pending threads that were parked on the line
  thread_mask_t hold_woken_d[HoldEntries];
  age_t hold_age_q[HoldEntries];
  age_t hold_age_d[HoldEntries];

  logic fill_start;
  logic lr_start;
  logic fill_snoop_waits;
  logic lr_snoop_waits;
  logic [HoldEntries-1:0] fill_line_held;
  logic [HoldEntries-1:0] lr_line_held;
  logic [HoldEntries-1:0] hold_free;
  hold_sel_t fill_slot;
  hold_sel_t lr_slot;
  logic fill_allocate;
  logic lr_allocate;
  logic completion;
  logic sc_done;

  assign completion = outcome_valid_i && (outcome_i.outcome == OutComplete);
  assign sc_done = completion && (outcome_i.op == OpSc);
  assign lr_start = completion && (outcome_i.op == OpLr);
  assign fill_start = mshr_wake_valid_i && ((mshr_wake_i.threads & ThreadsPresent) != '0);

  always_comb begin
    fill_snoop_waits = 1'b0;
    lr_snoop_waits   = 1'b0;
    for (int unsigned s = 0; s < SnoopEntries; s++) begin
      fill_snoop_waits |= snp_wait_valid_i[s] && (snp_wait_line_i[s] == mshr_wake_i.line);
      lr_snoop_waits |= snp_wait_valid_i[s] && (snp_wait_line_i[s] == outcome_i.line);
    end
    for (int unsigned h = 0; h < HoldEntries; h++) begin
      fill_line_held[h] = hold_valid_q[h] && (hold_line_q[h] == mshr_wake_i.line);
      lr_line_held[h]   = hold_valid_q[h] && (hold_line_q[h] == outcome_i.line);
    end
    hold_free = ~hold_valid_q;

    // Fills take the lowest free entry and LR holds the highest, so both can
    // start in one cycle. With one entry left the fill gets it.
    fill_slot = '0;
    for (int h = HoldEntries - 1; h >= 0; h--) begin
      if (hold_free[h]) fill_slot = hold_sel_t'(h);
    end
    lr_slot = '0;
    for (int unsigned h = 0; h < HoldEntries; h++) begin
      if (hold_free[h]) lr_slot = hold_sel_t'(h);
    end

    // An LR on the line of a new fill takes the line's one hold.
    fill_allocate = fill_start && !fill_snoop_waits && !(|fill_line_held) && (|hold_free)
        && !(lr_start && !lr_snoop_waits && (outcome_i.line == mshr_wake_i.line));
    lr_allocate = lr_start && !lr_snoop_waits && !(|lr_line_held) && (|hold_free)
        && !(fill_allocate && (fill_slot == lr_slot));
  end

  // A woken thread releases the hold by completing an access to the line, and
  // a waiter that was not parked on it by draining its store buffer.
  thread_mask_t completer;
  thread_mask_t store_progress;
  thread_mask_t hold_release[HoldEntries];

  always_comb begin
    completer = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      completer[t] = completion && (32'(park_thread) == t);
    end
    store_progress = (sb_freed_i | sb_empty_i) & ThreadsPresent;
    for (int unsigned h = 0; h < HoldEntries; h++) begin
      hold_release[h] = (~hold_woken_q[h] & store_progress)
          | ((outcome_i.line == hold_line_q[h]) ? completer : '0);
    end
  end

  always_comb begin
    hold_valid_d = hold_valid_q;
    hold_lr_d = hold_lr_q;
    hold_line_d = hold_line_q;
    hold_set_d = hold_set_q;
    hold_way_d = hold_way_q;
    hold_thread_d = hold_thread_q;
    hold_pending_d = hold_pending_q;
    hold_woken_d = hold_woken_q;
    hold_age_d = hold_age_q;

    // Ageing and ending of the holds in place
    hold_expired_o = 1'b0;
    for (int unsigned h = 0; h < HoldEntries; h++) begin
      if (hold_valid_q[h]) begin
        hold_pending_d[h] = hold_pending_q[h] & ~hold_release[h];
        hold_age_d[h] = hold_age_q[h] + 1'b1;
        if (32'(hold_age_q[h]) == HoldCycles - 1) begin
          hold_expired_o = 1'b1;
        end
        if ((32'(hold_age_q[h]) == HoldCycles - 1)
            || (!hold_lr_q[h] && (hold_pending_d[h] == '0))
            || (hold_lr_q[h] && sc_done && (thread_sel_t'(outcome_i.thread) == hold_thread_q[h])))
        begin
          hold_valid_d[h] = 1'b0;
        end
      end
    end

    // An LR that completes on a held line turns that hold into its own and
    // restarts it. No snoop waits on the line, so nothing is delayed past the
    // bound that a snoop sees.
    if (lr_start && !lr_snoop_waits) begin
      for (int unsigned h = 0; h < HoldEntries; h++) begin
        if (lr_line_held[h] || (lr_allocate && (32'(lr_slot) == h))) begin
          hold_valid_d[h] = 1'b1;
          hold_lr_d[h] = 1'b1;
          hold_line_d[h] = outcome_i.line;
          hold_set_d[h] = outcome_i.set;
          hold_way_d[h] = outcome_i.way;
          hold_thread_d[h] = thread_sel_t'(outcome_i.thread);
          hold_pending_d[h] = '0;
          hold_woken_d[h] = '0;
          hold_age_d[h] = '0;
        end
      end
    end

    if (fill_allocate) begin
      hold_valid_d[fill_slot] = 1'b1;
      hold_lr_d[fill_slot] = 1'b0;
      hold_line_d[fill_slot] = mshr_wake_i.line;
      hold_set_d[fill_slot] = mshr_wake_i.set;
      hold_way_d[fill_slot] = mshr_wake_i.way;
      hold_thread_d[fill_slot] = '0;
      hold_pending_d[fill_slot] = mshr_wake_i.threads & ThreadsPresent;
      hold_woken_d[fill_slot] = miss_event_now & waiting;
      hold_age_d[fill_slot] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= hold_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_lr_q <= hold_lr_d;
    hold_line_q <= hold_line_d;
    hold_set_q <= hold_set_d;
    hold_way_q <= hold_way_d;
    hold_thread_q <= hold_thread_d;
    hold_pending_q <= hold_pending_d;
    hold_woken_q <= hold_woken_d;
    hold_age_q <= hold_age_d;
  end

  always_comb begin
    hold_query_ways_o = '0;
    for (int unsigned h = 0; h < HoldEntries; h++) begin
      hold_o[h].valid = hold_valid_q[h];
      hold_o[h].line  = hold_line_q[h];
      hold_o[h].set   = hold_set_q[h];
      hold_o[h].way   = hold_way_q[h];
      if (hold_valid_q[h] && (hold_set_q[h] == hold_query_set_i)) begin
        hold_query_ways_o[hold_way_q[h]] = 1'b1;
      end
    end
  end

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
  `MKL1_COVER(HoldTableFull, fill_start && !fill_snoop_waits && !(|fill_line_held) && !(|hold_free))
  `MKL1_ASSERT_KNOWN(WakeKnown, {wake_o, thread_parked_o, drain_urgent_o, quiesced_o})

  // One hold per line
  for (genvar a = 0; a < HoldEntries; a++) begin : gen_one_hold
    for (genvar b = a + 1; b < HoldEntries; b++) begin : gen_pair
      `MKL1_ASSERT(OneHoldPerLine,
                   !(hold_valid_q[a] && hold_valid_q[b] && (hold_line_q[a] == hold_line_q[b])))
    end
  end

endmodule
