// Cover points of the S2 decision: snoops against transient states, park and replay causes, errors.
`include "mkl1_assert.svh"

module mkl1_cover_pipe_s2
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads
) (
    // Records come whole, and the points read only some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    // Pass in S2 and its S1 results
    input main_op_e    kind_i,
    input snp_req_t    snp_i,
    input sb_own_t     own_i,
    input logic        doomed_i,
    input logic        conflict_i,
    input logic        hit_i,
    input way_idx_t    way_i,
    input line_state_t state_i,
    input way_mask_t   parity_error_i,
    input logic        sm_a_i,
    input miss_match_t miss_match_i,
    input logic        join_i,
    input wbb_match_t  wbb_i,
    input way_mask_t   held_i,
    input logic        locked_i,
    input logic        victim_none_i,
    input logic        capture_hit_i,
    input pf_req_t     pf_i,

    // Unit levels
    input thread_mask_t mq_room_i,
    input logic         prefetch_ok_i,
    input thread_mask_t mq_demand_free_i,
    input thread_mask_t own_room_i,
    input logic         mshr_room_i,

    // Decision
    input logic        outcome_valid_i,
    input s2_outcome_t outcome_i,
    input logic        sb_write_valid_i,
    input sb_write_t   sb_write_i,
    input logic        err_valid_i,
    input err_report_t err_i,
    input logic        tag_fix_valid_i,
    input logic        prefetch_drop_i,
    input logic        pf_giveback_valid_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // SNOOP LOOKUPS AGAINST TRANSIENT STATES
  // ---------------------------------------------------------------------------
  logic lookup_shared;
  logic lookup_unique;
  logic in_is_d;
  logic in_im_d;
  logic in_sm_a;
  logic in_wb_a;
  logic in_wc_a;
  logic in_reserved;
  logic in_evicting;
  logic in_clean_pending;

  assign lookup_shared    = kind_i == MainSnpLookup && snp_i.op == SnpShared;
  assign lookup_unique    = kind_i == MainSnpLookup && snp_i.op == SnpUnique;
  assign in_is_d          = !hit_i && miss_match_i.mshr_hit && miss_match_i.state == MshrIsD;
  assign in_im_d          = !hit_i && miss_match_i.mshr_hit && miss_match_i.state == MshrImD;
  assign in_sm_a          = hit_i && sm_a_i;
  assign in_wb_a          = wbb_i.hit && wbb_i.state == WbbWbA;
  assign in_wc_a          = wbb_i.hit && wbb_i.state == WbbWcA;
  assign in_reserved      = hit_i && state_i.reserved;
  assign in_evicting      = hit_i && state_i.evicting;
  assign in_clean_pending = hit_i && state_i.clean_pending;

  `MKL1_COVER(SnpSharedIsD, lookup_shared && in_is_d)
  `MKL1_COVER(SnpUniqueIsD, lookup_unique && in_is_d)
  `MKL1_COVER(SnpSharedImD, lookup_shared && in_im_d)
  `MKL1_COVER(SnpUniqueImD, lookup_unique && in_im_d)
  `MKL1_COVER(SnpSharedSmA, lookup_shared && in_sm_a)
  `MKL1_COVER(SnpUniqueSmA, lookup_unique && in_sm_a)
  `MKL1_COVER(SnpSharedWbA, lookup_shared && in_wb_a)
  `MKL1_COVER(SnpUniqueWbA, lookup_unique && in_wb_a)
  `MKL1_COVER(SnpSharedWcA, lookup_shared && in_wc_a)
  `MKL1_COVER(SnpUniqueWcA, lookup_unique && in_wc_a)
  `MKL1_COVER(SnpSharedReserved, lookup_shared && in_reserved)
  `MKL1_COVER(SnpUniqueReserved, lookup_unique && in_reserved)
  `MKL1_COVER(SnpSharedEvicting, lookup_shared && in_evicting)
  `MKL1_COVER(SnpUniqueEvicting, lookup_unique && in_evicting)
  `MKL1_COVER(SnpSharedCleanPending, lookup_shared && in_clean_pending)
  `MKL1_COVER(SnpUniqueCleanPending, lookup_unique && in_clean_pending)

  // ---------------------------------------------------------------------------
  // SNOOP AND FILL RACE
  // ---------------------------------------------------------------------------
  // Fill data collected but not installed, and a filled line still held for
  // the threads it woke
  `MKL1_COVER(
      SnpUniqueBeforeInstall,
      lookup_unique && !hit_i && !wbb_i.hit && miss_match_i.mshr_hit && miss_match_i.data_received)
  `MKL1_COVER(SnpUniqueOnFillHold, lookup_unique && hit_i && held_i[way_i] && state_i.mesi != MesiM)

  // ---------------------------------------------------------------------------
  // CORE OUTCOMES
  // ---------------------------------------------------------------------------
  thread_id_t thread;
  op_e        op;
  logic       core_pass;
  logic       parked;
  logic       replayed;
  logic       demand_op;
  logic       conflict_replay;
  logic       replay_tag_clean;  // past the doom, conflict and tag parity causes
  logic       replay_late;  // past every replay cause ahead of the miss checks
  logic       evicting;

  assign thread = outcome_i.thread;
  assign op = outcome_i.op;
  assign core_pass = outcome_valid_i && kind_i == MainCore;
  assign parked = core_pass && outcome_i.outcome == OutPark;
  assign replayed = core_pass && outcome_i.outcome == OutReplay;
  assign demand_op = op inside {OpLoad, OpLr, OpSc, OpAmo};
  assign evicting = hit_i && state_i.evicting;
  assign conflict_replay = conflict_i && !(op == OpLoad && capture_hit_i);
  assign replay_tag_clean = replayed && !doomed_i && !conflict_replay && parity_error_i == '0;
  assign replay_late = replay_tag_clean && !locked_i && !evicting;

  // Park causes
  `MKL1_COVER(ParkMissJoin, parked && outcome_i.reason == ParkMiss && join_i)
  `MKL1_COVER(ParkMissUpgrade,
              parked && outcome_i.reason == ParkMiss && !join_i && hit_i && state_i.mesi == MesiS)
  `MKL1_COVER(ParkMissNewLine, parked && outcome_i.reason == ParkMiss && !join_i && !hit_i)
  `MKL1_COVER(ParkStoreBufferFull, parked && outcome_i.reason == ParkSbFull)
  `MKL1_COVER(ParkDrainFence, parked && outcome_i.reason == ParkSbDrain && op == OpFence)
  `MKL1_COVER(ParkDrainAtomic,
              parked && outcome_i.reason == ParkSbDrain && op inside {OpLr, OpSc, OpAmo})
  `MKL1_COVER(ParkDrainCbo,
              parked && outcome_i.reason == ParkSbDrain && op inside {OpCboClean, OpCboInval})
  `MKL1_COVER(ParkMaintBusy, parked && outcome_i.reason == ParkMaint)
  `MKL1_COVER(ParkConfigStop, parked && outcome_i.reason == ParkConfig)

  // Replay causes, each past the ones ahead of it
  `MKL1_COVER(ReplayDoomed, replayed && doomed_i)
  `MKL1_COVER(ReplayConflict, replayed && !doomed_i && conflict_replay)
  `MKL1_COVER(ReplayTagParity, replayed && !doomed_i && !conflict_replay && parity_error_i != '0)
  `MKL1_COVER(ReplayLocked, replay_tag_clean && locked_i && reads_word(op))
  `MKL1_COVER(ReplayEvictingStore, replay_tag_clean && op == OpStore && evicting)
  `MKL1_COVER(ReplayEvictingRmw,
              replay_tag_clean && !locked_i && op inside {OpSc, OpAmo} && evicting)
  `MKL1_COVER(ReplayNoVictim, replay_late && demand_op && mq_demand_free_i[thread] && victim_none_i)

  // A woken load answered from its fill capture after its line has gone
  `MKL1_COVER(
      WokenLoadLineGone,
      core_pass && outcome_i.outcome == OutComplete && op == OpLoad && capture_hit_i && !hit_i)

  // ---------------------------------------------------------------------------
  // MISS QUEUE FULL BY CLASS
  // ---------------------------------------------------------------------------
  // A demand miss that finds its thread's demand slot taken replays. A store
  // or prefetch that finds no room for another entry goes on without one.
  thread_mask_t demand_busy;
  thread_mask_t own_full;
  thread_mask_t prefetch_full;
  logic         prefetch_misses;
  logic         own_lookup_misses;

  assign prefetch_misses = core_pass && outcome_i.outcome == OutComplete
      && op inside {OpPrefetchR, OpPrefetchW} && !join_i && !evicting
      && (!hit_i || (op == OpPrefetchW && state_i.mesi == MesiS));
  assign own_lookup_misses = kind_i == MainSbOwn && !evicting
      && !(hit_i && state_i.mesi inside {MesiE, MesiM});

  always_comb begin
    demand_busy   = '0;
    own_full      = '0;
    prefetch_full = '0;
    for (int unsigned index = 0; index < NumThreads; index++) begin
      if (thread == thread_id_t'(index)) begin
        demand_busy[index] = replay_late && demand_op && !mq_demand_free_i[index];
        own_full[index] = core_pass && op == OpStore && sb_write_valid_i && !sb_write_i.owned
            && !mq_room_i[index];
        prefetch_full[index] = prefetch_misses && !mq_room_i[index];
      end
    end
  end

  `MKL1_COVER(MqDemandBusyThread0, demand_busy[0])
  `MKL1_COVER(MqDemandBusyThread1, demand_busy[1])
  `MKL1_COVER(MqDemandBusyThread2, demand_busy[2])
  `MKL1_COVER(MqDemandBusyThread3, demand_busy[3])
  `MKL1_COVER(MqDemandBusyThread4, demand_busy[4])
  `MKL1_COVER(MqDemandBusyThread5, demand_busy[5])
  `MKL1_COVER(MqDemandBusyThread6, demand_busy[6])
  `MKL1_COVER(MqDemandBusyThread7, demand_busy[7])

  `MKL1_COVER(MqOwnFullThread0, own_full[0])
  `MKL1_COVER(MqOwnFullThread1, own_full[1])
  `MKL1_COVER(MqOwnFullThread2, own_full[2])
  `MKL1_COVER(MqOwnFullThread3, own_full[3])
  `MKL1_COVER(MqOwnFullThread4, own_full[4])
  `MKL1_COVER(MqOwnFullThread5, own_full[5])
  `MKL1_COVER(MqOwnFullThread6, own_full[6])
  `MKL1_COVER(MqOwnFullThread7, own_full[7])

  `MKL1_COVER(MqPrefetchFullThread0, prefetch_full[0])
  `MKL1_COVER(MqPrefetchFullThread1, prefetch_full[1])
  `MKL1_COVER(MqPrefetchFullThread2, prefetch_full[2])
  `MKL1_COVER(MqPrefetchFullThread3, prefetch_full[3])
  `MKL1_COVER(MqPrefetchFullThread4, prefetch_full[4])
  `MKL1_COVER(MqPrefetchFullThread5, prefetch_full[5])
  `MKL1_COVER(MqPrefetchFullThread6, prefetch_full[6])
  `MKL1_COVER(MqPrefetchFullThread7, prefetch_full[7])

  // A prefetch that would take one of the last free MSHRs, and a store
  // buffer's ownership lookup that finds its thread's miss queue full
  `MKL1_COVER(PrefetchFewMshrs, prefetch_misses && mq_room_i[thread] && !prefetch_ok_i)
  `MKL1_COVER(OwnLookupQueueFull, own_lookup_misses && !mq_room_i[own_i.thread])

  // An ownership request held back for the thread's last two entries while
  // the queue still had room for a prefetch, and a core prefetch dropped
  `MKL1_COVER(OwnLookupNoThreadRoom,
              own_lookup_misses && mq_room_i[own_i.thread] && !own_room_i[own_i.thread])
  `MKL1_COVER(CorePrefetchDropped, prefetch_drop_i)

  // ---------------------------------------------------------------------------
  // MAINPREFETCH DROPS
  // ---------------------------------------------------------------------------
  // Each reason a MainPrefetch pass sends no miss, past the ones ahead of it
  logic pf_pass;
  logic pf_present;
  logic pf_fetchable;

  assign pf_pass = kind_i == MainPrefetch;
  assign pf_present = hit_i && (!pf_i.write || state_i.mesi inside {MesiE, MesiM});
  assign pf_fetchable = pf_pass && !pf_present && !join_i && !conflict_i && parity_error_i == '0
      && !evicting && (hit_i || !victim_none_i);

  `MKL1_COVER(PfDropPresent, pf_pass && pf_present)
  `MKL1_COVER(PfDropInFlight, pf_pass && !pf_present && join_i)
  `MKL1_COVER(PfDropConflict, pf_pass && !pf_present && !join_i && conflict_i)
  `MKL1_COVER(PfDropTagParity,
              pf_pass && !pf_present && !join_i && !conflict_i && parity_error_i != '0)
  `MKL1_COVER(PfDropEvicting, pf_pass && !join_i && !conflict_i && parity_error_i == '0 && evicting)
  `MKL1_COVER(
      PfDropNoVictim,
      pf_pass && !pf_present && !join_i && !conflict_i && parity_error_i == '0 && !hit_i && victim_none_i)
  `MKL1_COVER(PfDropMshrRoom, pf_fetchable && !mshr_room_i)
  `MKL1_COVER(PfDropThreadRoom, pf_fetchable && mshr_room_i && !own_room_i[pf_i.thread])
  `MKL1_COVER(PfGiveback, pf_giveback_valid_i)

  // ---------------------------------------------------------------------------
  // ERRORS BY ARRAY AND SOURCE
  // ---------------------------------------------------------------------------
  logic data_corrected;
  logic data_uncorrectable;
  logic tag_clean;
  logic tag_dirty;

  assign data_corrected     = err_valid_i && err_i.kind == ErrDataCorrected;
  assign data_uncorrectable = err_valid_i && err_i.kind == ErrDataUncorrectable;
  assign tag_clean          = err_valid_i && err_i.kind == ErrTagParity && !tag_fix_valid_i;
  assign tag_dirty          = err_valid_i && err_i.kind == ErrTagParityDirty;

  `MKL1_COVER(ErrDataCorrectedCore, kind_i == MainCore && data_corrected)
  `MKL1_COVER(ErrDataUncorrectableCore, kind_i == MainCore && data_uncorrectable)
  `MKL1_COVER(ErrDataCorrectedSnoop, kind_i == MainSnpData && data_corrected)
  `MKL1_COVER(ErrDataUncorrectableSnoop, kind_i == MainSnpData && data_uncorrectable)
  `MKL1_COVER(ErrDataCorrectedEvict, kind_i == MainEvict && data_corrected)
  `MKL1_COVER(ErrDataUncorrectableEvict, kind_i == MainEvict && data_uncorrectable)
  `MKL1_COVER(ErrTagCleanCore, kind_i == MainCore && tag_clean)
  `MKL1_COVER(ErrTagDirtyCore, kind_i == MainCore && tag_dirty)
  `MKL1_COVER(ErrTagCleanSnoop, kind_i == MainSnpLookup && tag_clean)
  `MKL1_COVER(ErrTagDirtySnoop, kind_i == MainSnpLookup && tag_dirty)
  `MKL1_COVER(ErrTagRewrite, tag_fix_valid_i)
  `MKL1_COVER(ErrPoisonInFill, kind_i == MainFill && err_valid_i && err_i.kind == ErrPoisonIn)

endmodule

bind mkl1_pipe_s2 mkl1_cover_pipe_s2 #(
    .NumThreads(NumThreads)
) u_cover_pipe_s2 (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .kind_i             (kind_i),
    .snp_i              (snp_i),
    .own_i              (own_i),
    .doomed_i           (doomed_i),
    .conflict_i         (conflict_i),
    .hit_i              (hit_i),
    .way_i              (way_i),
    .state_i            (state_i),
    .parity_error_i     (parity_error_i),
    .sm_a_i             (sm_a_i),
    .miss_match_i       (miss_match_i),
    .join_i             (join_i),
    .wbb_i              (wbb_i),
    .held_i             (held_i),
    .locked_i           (locked_i),
    .victim_none_i      (victim_none_i),
    .capture_hit_i      (capture_hit),
    .pf_i               (pf_i),
    .mq_room_i          (mq_room_i),
    .prefetch_ok_i      (prefetch_ok_i),
    .mq_demand_free_i   (mq_demand_free_i),
    .own_room_i         (own_room),
    .mshr_room_i        (mshr_room),
    .outcome_valid_i    (outcome_valid_o),
    .outcome_i          (outcome_o),
    .sb_write_valid_i   (sb_write_valid_o),
    .sb_write_i         (sb_write_o),
    .err_valid_i        (err_valid_o),
    .err_i              (err_o),
    .tag_fix_valid_i    (tag_fix_valid_o),
    .prefetch_drop_i    (prefetch_drop_o),
    .pf_giveback_valid_i(pf_giveback_valid_o)
);
