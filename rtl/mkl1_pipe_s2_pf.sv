// Pipeline S2: the MainPrefetch decision, training events and prefetch events.
`include "mkl1_assert.svh"

module mkl1_pipe_s2_pf
  import mkl1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MainPrefetch pass in S2 and its S1 results
    input logic         pass_i,
    input thread_id_t   thread_i,
    input logic         write_i,         // store stream
    input logic         conflict_i,
    input logic         hit_i,
    input mesi_e        mesi_i,
    input logic         evicting_i,
    input way_mask_t    parity_error_i,
    input logic         join_i,
    input logic         victim_none_i,
    input thread_mask_t thread_room_i,   // MqMinFreeEntries free in the thread's queue
    input logic         mshr_room_i,     // prefetch_min_free MSHRs spare

    // Decision of the pass
    output logic       miss_go_o,
    output miss_kind_e miss_kind_o,
    output logic       victim_go_o,
    output logic       upgrade_go_o,
    output logic       giveback_o,    // dropped for room alone

    // Demand access of a core request in S2, as its own decision left it
    input logic       demand_hit_i,
    input logic       demand_miss_i,
    input thread_id_t demand_thread_i,
    input logic       demand_store_i,
    input line_addr_t line_i,
    input logic       prefetched_i,     // the hit way's prefetched bit

    // Any miss of the cycle that joins another
    input logic miss_join_i,
    input logic joined_hw_only_i,

    output logic       clear_prefetched_o,
    output logic       train_valid_o,
    output pf_train_t  train_o,
    output pf_events_t events_o
);

  // ---------------------------------------------------------------------------
  // MAINPREFETCH DECISION
  // ---------------------------------------------------------------------------
  // The pass is a core PREFETCH.R or PREFETCH.W of its thread, except that
  // every reason to replay or to stop short of a miss drops it, and that it
  // needs its thread's room as well. A pass that had everything but room
  // gives its line back to the prefetcher.
  logic present;
  logic room;
  logic drop_hazard;
  logic fetchable;

  assign present = hit_i && (!write_i || mesi_i inside {MesiE, MesiM});
  assign room = thread_room_i[thread_i] && mshr_room_i;
  assign drop_hazard = conflict_i || parity_error_i != '0 || join_i || (hit_i && evicting_i);
  assign fetchable = pass_i && !drop_hazard && !present && (hit_i || !victim_none_i);

  assign upgrade_go_o = fetchable && room && hit_i;
  assign victim_go_o = fetchable && room && !hit_i;
  assign miss_go_o = upgrade_go_o || victim_go_o;
  assign miss_kind_o = write_i ? MissPrefetchW : MissPrefetchR;
  assign giveback_o = fetchable && !room;

  // ---------------------------------------------------------------------------
  // TRAINING AND EVENTS
  // ---------------------------------------------------------------------------
  // The first demand hit on a prefetched line uses it up
  assign clear_prefetched_o = demand_hit_i && prefetched_i;

  assign train_valid_o = demand_miss_i || clear_prefetched_o;
  assign train_o = '{thread: demand_thread_i, line: line_i, store: demand_store_i};

  always_comb begin
    events_o = '0;
    events_o.pass = pass_i;
    events_o.sent = pass_i && miss_go_o;
    events_o.drop = pass_i && !miss_go_o;
    events_o.useful = clear_prefetched_o;
    events_o.late = miss_join_i && joined_hw_only_i;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(PfSentOrDropped, events_o.pass |-> events_o.sent ^ events_o.drop)
  `MKL1_ASSERT(PfEventsOnlyOnPass, !events_o.pass |-> !events_o.sent && !events_o.drop)
  `MKL1_ASSERT(PfMissHasRoom, miss_go_o |-> thread_room_i[thread_i] && mshr_room_i)
  `MKL1_ASSERT(PfGivebackIsDrop, giveback_o |-> events_o.drop)
  `MKL1_ASSERT(PfMissNotPresent, miss_go_o |-> !join_i && !(hit_i && mesi_i != MesiS))
  `MKL1_ASSERT(PfNotDemand, pass_i |-> !demand_hit_i && !demand_miss_i && !miss_join_i)
  `MKL1_ASSERT(PfUsefulIsHit, events_o.useful |-> demand_hit_i && !demand_miss_i)

endmodule
