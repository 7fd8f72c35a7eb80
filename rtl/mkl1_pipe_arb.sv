// Pipeline arbiter: one main and one side operation a cycle, and the core's ready.
`include "mkl1_assert.svh"

module mkl1_pipe_arb
  import mkl1_pkg::*;
#(
    parameter int unsigned NumWays        = DefWays,
    parameter int unsigned LockSlots      = 8,
    parameter int unsigned SnpSlots       = SnoopEntries + 2,
    parameter bit          EnablePrefetch = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Core request
    input  logic     core_valid_i,
    input  logic     core_reads_word_i,
    input  logic     core_group_i,
    input  logic     core_rmw_i,         // an AMO or SC
    input  set_idx_t core_set_i,
    input  logic     core_held_i,        // the request's thread holds a snooped line
    output logic     core_ready_o,
    output logic     core_accept_o,
    output logic     core_yield_o,       // the request taken replays and locks nothing

    // Main requesters
    input  logic     snp_lookup_valid_i,
    output logic     snp_lookup_ready_o,
    input  logic     snp_data_valid_i,
    input  set_idx_t snp_data_set_i,
    input  way_idx_t snp_data_way_i,
    output logic     snp_data_ready_o,

    // Snoops that have not yet reached their data pass
    input logic snp_arrive_i,  // a snoop is transferred in this cycle
    input set_idx_t snp_arrive_set_i,
    input logic snp_lookup_more_i,  // another lookup waits behind the one offered
    input logic snp_lookup_s2_i,  // its data pass may be offered next cycle
    input logic snp_waiting_i,  // any snoop waits, held lines included
    input logic [SnpSlots-1:0] snp_set_valid_i,
    input logic [SnpSlots-1:0] snp_set_held_i,  // a live hold has the snooped line
    input set_idx_t [SnpSlots-1:0] snp_set_i,
    input logic fill_valid_i,
    input logic fill_with_data_i,
    input way_idx_t fill_way_i,
    output logic fill_ready_o,
    input logic evict_valid_i,
    input set_idx_t evict_set_i,
    input way_idx_t evict_way_i,
    input logic evict_hold_i,
    output logic evict_ready_o,
    input logic own_valid_i,
    input set_idx_t own_set_i,
    input logic own_hold_i,
    output logic own_ready_o,
    input logic sweep_valid_i,
    input set_idx_t sweep_set_i,
    input logic sweep_hold_i,
    output logic sweep_ready_o,
    input logic pf_valid_i,
    input set_idx_t pf_set_i,
    output logic pf_ready_o,

    // Side requesters, in priority order
    input  logic      rmw_write_valid_i,
    input  way_idx_t  rmw_write_way_i,
    input  word_idx_t rmw_write_word_i,
    output logic      rmw_write_go_o,
    input  logic      drain_valid_i,
    input  logic      drain_forced_i,
    input  logic      drain_full_i,
    input  set_idx_t  drain_set_i,
    input  way_idx_t  drain_way_i,
    input  word_idx_t drain_word_i,
    output logic      drain_go_o,
    input  logic      scrub_valid_i,
    input  set_idx_t  scrub_set_i,
    input  way_idx_t  scrub_way_i,
    input  word_idx_t scrub_word_i,
    output logic      scrub_go_o,

    // A new read-modify-write may start, and the core's next request has
    // room for a write half
    input logic rmw_room_i,
    input logic rmw_core_room_i,

    // Sets that a main operation in S1 or S2 reads out, removes or downgrades
    input logic     s1_remove_valid_i,
    input set_idx_t s1_remove_set_i,
    input logic     s2_remove_valid_i,
    input set_idx_t s2_remove_set_i,

    // Words read and not yet written back by a read-modify-write. A lock of
    // an AMO or SC pass in S1 or S2 covers every way of its set.
    input logic      [LockSlots-1:0] lock_valid_i,
    input logic      [LockSlots-1:0] lock_any_way_i,
    input set_idx_t  [LockSlots-1:0] lock_set_i,
    input way_idx_t  [LockSlots-1:0] lock_way_i,
    input word_idx_t [LockSlots-1:0] lock_word_i,

    // Choice for this cycle
    output main_op_e main_op_o,
    output side_op_e side_op_o,
    output logic     side_in_main_o
);

  // BANK USE
  localparam int unsigned Groups = 2;
  localparam int unsigned Rows = WordsPerLine / Groups;
  localparam int unsigned Banks = (NumWays < Rows) ? Rows : NumWays;
  localparam int unsigned BankBits = $clog2(Banks);

  typedef logic [Groups-1:0][Banks-1:0] bank_mask_t;

  function automatic bank_mask_t word_banks(way_idx_t way, word_idx_t word);
    bank_mask_t mask;
    logic [BankBits-1:0] bank;
    mask = '0;
    bank = BankBits'(int'(way) + int'(word[2:1]));
    mask[word[0]][bank] = 1'b1;
    return mask;
  endfunction

  function automatic bank_mask_t line_banks(way_idx_t way);
    bank_mask_t mask;
    mask = '0;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      mask = mask | word_banks(way, word_idx_t'(word));
    end
    return mask;
  endfunction

  // A word read takes every bank of its group
  function automatic bank_mask_t group_banks(logic group);
    bank_mask_t mask;
    mask = '0;
    mask[group] = '1;
    return mask;
  endfunction

  // SIDE CANDIDATES
  logic       drain_blocked;
  logic       scrub_blocked;
  logic       drain_locked;
  logic       scrub_locked;
  logic       evict_locked;
  logic       snp_data_locked;
  bank_mask_t rmw_write_banks;
  bank_mask_t drain_banks;
  bank_mask_t scrub_banks;

  // An eviction read or snoop data pass reads out one line, so a side lock
  // of another way of its set does not stop it.
  always_comb begin
    drain_locked = 1'b0;
    scrub_locked = 1'b0;
    evict_locked = 1'b0;
    snp_data_locked = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      if (lock_valid_i[slot]) begin
        drain_locked |= lock_set_i[slot] == drain_set_i && lock_word_i[slot] == drain_word_i;
        scrub_locked |= lock_set_i[slot] == scrub_set_i && lock_word_i[slot] == scrub_word_i;
        evict_locked |= lock_set_i[slot] == evict_set_i
            && (lock_any_way_i[slot] || lock_way_i[slot] == evict_way_i);
        snp_data_locked |= lock_set_i[slot] == snp_data_set_i
            && (lock_any_way_i[slot] || lock_way_i[slot] == snp_data_way_i);
      end
    end
  end

  // A drain or scrub never touches a set that an older main operation is
  // reading out or taking away, and never a word with a merge in flight.
  // A read half also needs room in the read-modify-write tracking.
  // Nor does it start on a set whose eviction read or snoop data pass waits
  // for the set's locks to clear, or a stream of them would keep it waiting.
  // The same holds from the cycle after a snoop's transfer to its data
  // pass, because a lock of the snooped line taken then would still be held
  // when the data pass is offered. The transfer itself comes from the port
  // too late for the side grant.
  logic drain_set_waited;
  logic scrub_set_waited;
  logic core_set_snooped;
  logic core_set_open;  // a snoop of the set may need its data pass soon
  logic drain_set_snooped;
  logic scrub_set_snooped;

  always_comb begin
    core_set_open     = 1'b0;
    core_set_snooped  = snp_arrive_i && snp_arrive_set_i == core_set_i;
    drain_set_snooped = 1'b0;
    scrub_set_snooped = 1'b0;
    for (int unsigned slot = 0; slot < SnpSlots; slot++) begin
      if (snp_set_valid_i[slot]) begin
        core_set_snooped |= snp_set_i[slot] == core_set_i;
        core_set_open |= !snp_set_held_i[slot] && snp_set_i[slot] == core_set_i;
        drain_set_snooped |= snp_set_i[slot] == drain_set_i;
        scrub_set_snooped |= snp_set_i[slot] == scrub_set_i;
      end
    end
  end

  assign drain_set_waited = (evict_valid_i && evict_set_i == drain_set_i)
      || (snp_data_valid_i && snp_data_set_i == drain_set_i) || drain_set_snooped;
  assign scrub_set_waited = (evict_valid_i && evict_set_i == scrub_set_i)
      || (snp_data_valid_i && snp_data_set_i == scrub_set_i) || scrub_set_snooped;

  assign drain_blocked = drain_locked || drain_set_waited
      || (s1_remove_valid_i && s1_remove_set_i == drain_set_i)
      || (s2_remove_valid_i && s2_remove_set_i == drain_set_i)
      || (!drain_full_i && !rmw_room_i);
  assign scrub_blocked = scrub_locked || scrub_set_waited
      || (s1_remove_valid_i && s1_remove_set_i == scrub_set_i)
      || (s2_remove_valid_i && s2_remove_set_i == scrub_set_i)
      || !rmw_room_i;

  assign rmw_write_banks = word_banks(rmw_write_way_i, rmw_write_word_i);
  assign drain_banks = word_banks(drain_way_i, drain_word_i);
  assign scrub_banks = word_banks(scrub_way_i, scrub_word_i);

  // While an eviction read waits, no lower pass is issued on its set, since
  // that pass would hold the read back from S1 in the next cycle.
  logic own_waits_evict;
  logic sweep_waits_evict;
  logic pf_waits_evict;

  assign own_waits_evict = evict_valid_i && own_set_i == evict_set_i;
  assign sweep_waits_evict = evict_valid_i && sweep_set_i == evict_set_i;
  assign pf_waits_evict = evict_valid_i && pf_set_i == evict_set_i;

  logic drain_eligible;
  logic scrub_eligible;
  logic evict_free;
  logic evict_eligible;
  logic own_eligible;
  logic sweep_eligible;
  logic snp_data_eligible;

  // A held lookup waits one cycle for the pass on its set to leave S1, and
  // still counts as waiting when the core's next slot is decided.
  assign drain_eligible = drain_valid_i && !drain_blocked;
  assign scrub_eligible = scrub_valid_i && !scrub_blocked;
  assign evict_free = evict_valid_i && !evict_locked;
  assign evict_eligible = evict_free && !evict_hold_i;
  assign own_eligible = own_valid_i && !own_hold_i && !own_waits_evict;
  assign sweep_eligible = sweep_valid_i && !sweep_hold_i && !sweep_waits_evict;
  assign snp_data_eligible = snp_data_valid_i && !snp_data_locked;

  // Hardware prefetch candidates exist only in builds with the prefetcher.
  // One on the set of a waiting eviction read keeps aging but is not issued.
  logic pf_valid;
  logic pf_eligible;

  assign pf_valid = EnablePrefetch && pf_valid_i;
  assign pf_eligible = pf_valid && !pf_waits_evict;

  // READY AND AGING STATE
  logic       ready_q;
  logic       ready_d;
  logic [1:0] low_run_q;
  logic [1:0] low_run_d;
  logic [2:0] sweep_wait_q;
  logic [2:0] sweep_wait_d;
  logic       sweep_turn_q;
  logic       sweep_turn_d;
  logic [1:0] rmw_write_wait_q;  // side slots the head write half has missed
  logic [1:0] rmw_write_wait_d;
  logic       pf_turn_q;
  logic       pf_turn_d;

  assign core_ready_o = ready_q;
  assign core_accept_o = ready_q && core_valid_i;

  // An AMO or SC on the set of a waiting eviction read or snoop data pass
  // would lock that set in S1 and S2. The core only gets the slot in its
  // forced cycle or the cycle the read is offered, and a locking pass there
  // each time could keep the read out for good, so the pass replays instead.
  // It also replays on the set of a snoop between its transfer and its data
  // pass, since its locks or write half would still be held when that pass
  // is offered. A thread that a hold of a snooped line waits for is let
  // through there while the line of every snoop of the set is held, or a
  // snoop would take the held line from every SC woken or paired for it.
  // A snoop of the set that may still need its data pass soon stops it. A
  // snoop in its transfer cycle comes from the port too late to be compared
  // with the holds, and a holder's request taken then acts as one taken a
  // cycle before the transfer, whose locks clear before any data pass.
  assign core_yield_o = core_accept_o && core_rmw_i
      && ((evict_valid_i && core_set_i == evict_set_i)
          || (snp_data_valid_i && core_set_i == snp_data_set_i)
          || core_set_open
          || (core_set_snooped && !core_held_i));

  // MAIN SLOT
  // A core request taken with ready owns the slot. Otherwise the order is
  // snoop lookup, snoop data, forced side, fill, eviction read, ownership
  // lookup, hardware prefetch and sweep, except that a sweep or prefetch
  // whose turn came takes the slot right after the forced side operations.
  // A prefetch's turn yields to an eviction read. Turns come every third
  // cycle, and an eviction read held back behind them keeps its write-back
  // buffer longer, which slows a way disable past its bound.
  logic       forced_write;
  logic       forced_drain;
  bank_mask_t main_banks;
  main_op_e   main_op;

  // A write half takes the main slot once it has missed WriteGrace side
  // slots. One extra slot of grace keeps most write halves off the core's
  // cycles, since a load blocks a whole word group, and adds at most one cycle
  // to a lock.
  localparam logic [1:0] WriteGrace = 2'd2;

  // The grace is dropped while a snoop data pass or an eviction read waits,
  // since either may be waiting for this very lock, and while any snoop
  // waits, since a write half of a held line ends just as its hold does.
  logic write_urgent;

  assign write_urgent = snp_data_valid_i || evict_valid_i || snp_waiting_i;
  assign forced_write = rmw_write_valid_i
      && (rmw_write_wait_q == WriteGrace || (write_urgent && rmw_write_wait_q != '0));
  assign forced_drain = drain_eligible && drain_forced_i;

  always_comb begin
    main_op = MainNone;
    if (core_accept_o) begin
      main_op = MainCore;
    end else if (snp_lookup_valid_i) begin
      main_op = MainSnpLookup;
    end else if (snp_data_eligible) begin
      main_op = MainSnpData;
    end else if (forced_write || forced_drain) begin
      main_op = MainSide;
    end else if (sweep_turn_q && sweep_eligible) begin
      main_op = MainSweep;
    end else if (pf_turn_q && pf_eligible && !evict_eligible) begin
      main_op = MainPrefetch;
    end else if (fill_valid_i) begin
      main_op = MainFill;
    end else if (evict_eligible) begin
      main_op = MainEvict;
    end else if (own_eligible) begin
      main_op = MainSbOwn;
    end else if (pf_eligible) begin
      main_op = MainPrefetch;
    end else if (sweep_eligible) begin
      main_op = MainSweep;
    end
  end

  always_comb begin
    unique case (main_op)
      MainCore: main_banks = core_reads_word_i ? group_banks(core_group_i) : '0;
      MainSnpData: main_banks = line_banks(snp_data_way_i);
      MainFill: main_banks = fill_with_data_i ? line_banks(fill_way_i) : '0;
      MainEvict: main_banks = line_banks(evict_way_i);
      default: main_banks = '0;
    endcase
  end

  // SIDE SLOT
  // With a forced side operation in the main slot, that operation is the
  // side access. A write half goes first, then a drain, then a scrub read.
  side_op_e side_op;
  logic     rmw_write_go;
  logic     drain_go;
  logic     scrub_go;

  always_comb begin
    side_op = SideNone;
    rmw_write_go = 1'b0;
    drain_go = 1'b0;
    scrub_go = 1'b0;
    if (main_op == MainSide) begin
      if (forced_write) begin
        side_op = SideRmwWrite;
        rmw_write_go = 1'b1;
      end else begin
        side_op  = drain_full_i ? SideDrainWrite : SideDrainRead;
        drain_go = 1'b1;
      end
    end else if (rmw_write_valid_i && !(|(rmw_write_banks & main_banks))) begin
      side_op = SideRmwWrite;
      rmw_write_go = 1'b1;
    end else if (drain_eligible && !(|(drain_banks & main_banks))) begin
      side_op  = drain_full_i ? SideDrainWrite : SideDrainRead;
      drain_go = 1'b1;
    end else if (scrub_eligible && !(|(scrub_banks & main_banks))) begin
      side_op  = SideScrubRead;
      scrub_go = 1'b1;
    end
  end

  assign main_op_o          = main_op;
  assign side_op_o          = side_op;
  assign side_in_main_o     = main_op == MainSide;
  assign rmw_write_go_o     = rmw_write_go;
  assign drain_go_o         = drain_go;
  assign scrub_go_o         = scrub_go;
  assign snp_lookup_ready_o = main_op == MainSnpLookup;
  assign snp_data_ready_o   = main_op == MainSnpData;
  assign fill_ready_o       = main_op == MainFill;
  assign evict_ready_o      = main_op == MainEvict;
  assign own_ready_o        = main_op == MainSbOwn;
  assign sweep_ready_o      = main_op == MainSweep;
  assign pf_ready_o         = main_op == MainPrefetch;

  // NEXT READY
  // Ready for the next cycle goes low while a requester that outranks the
  // core is still waiting after this cycle. Three low cycles in a row force
  // it high. An aged sweep takes a cycle that would have been the core's,
  // and so does an aged prefetch when no sweep takes that cycle.
  // The forced cycle goes to the core even over an aged sweep or prefetch.
  // Neither resets its wait, so the deferred turn is taken in the next cycle,
  // or one later for a prefetch behind a sweep's turn.
  logic outranks_core;
  logic core_forced;
  logic core_turn;
  logic sweep_due;
  logic sweep_aged;
  logic pf_due;
  logic pf_aged;

  // A snoop is looked up in the cycle after its transfer, and its data pass
  // in the cycle after its lookup leaves S2, so the core is held off for
  // both cycles. A queue of lookups keeps the core off until the last one
  // is issued.
  assign outranks_core = (snp_lookup_valid_i && !snp_lookup_ready_o)
      || snp_arrive_i || snp_lookup_more_i || snp_lookup_s2_i
      || (snp_data_eligible && !snp_data_ready_o)
      || (rmw_write_valid_i && !rmw_write_go
          && (rmw_write_wait_q >= WriteGrace - 2'd1 || write_urgent))
      || (forced_drain && !drain_go)
      || (fill_valid_i && !fill_ready_o)
      || (evict_free && !evict_ready_o)
      // AMO and SC passes lock their set in S1 and S2 even when they replay,
      // so a core stream of them could keep an eviction or snoop data pass
      // locked out for good. Holding the core off lets the locks clear.
      || (evict_valid_i && evict_locked)
      || (snp_data_valid_i && snp_data_locked)
      || (own_valid_i && !own_ready_o);

  // Without write-half room the core cannot take the forced cycle, so an
  // aged turn keeps it.
  assign core_forced = low_run_q == 2'd3 && rmw_core_room_i;
  assign sweep_due = sweep_valid_i && !sweep_ready_o && !sweep_turn_q
      && (sweep_wait_q >= 3'(SweepAgeCycles - 1));
  assign sweep_aged = sweep_due && !core_forced;
  assign core_turn = !outranks_core || (low_run_q == 2'd3);

  // The run of low cycles counts the current one. Write-half room overrides
  // the forced turn, since a push into the full queue would lose a store.
  always_comb begin
    ready_d = core_turn && !sweep_aged && !pf_aged && rmw_core_room_i;
    sweep_turn_d = sweep_aged;
    pf_turn_d = pf_aged;
    low_run_d = ready_d ? 2'd0 : (low_run_q == 2'd3 ? 2'd3 : low_run_q + 2'd1);
    if (!sweep_valid_i || sweep_ready_o) begin
      sweep_wait_d = '0;
    end else if (sweep_wait_q != 3'd7) begin
      sweep_wait_d = sweep_wait_q + 3'd1;
    end else begin
      sweep_wait_d = sweep_wait_q;
    end
    if (!rmw_write_valid_i || rmw_write_go) begin
      rmw_write_wait_d = '0;
    end else if (rmw_write_wait_q == WriteGrace) begin
      rmw_write_wait_d = rmw_write_wait_q;
    end else begin
      rmw_write_wait_d = rmw_write_wait_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q          <= 1'b0;
      low_run_q        <= 2'd1;
      sweep_wait_q     <= '0;
      sweep_turn_q     <= 1'b0;
      rmw_write_wait_q <= '0;
      pf_turn_q        <= 1'b0;
    end else begin
      ready_q          <= ready_d;
      low_run_q        <= low_run_d;
      sweep_wait_q     <= sweep_wait_d;
      sweep_turn_q     <= sweep_turn_d;
      rmw_write_wait_q <= rmw_write_wait_d;
      pf_turn_q        <= pf_turn_d;
    end
  end

  // PREFETCH AGING
  // The wait counts the cycles in which a candidate is offered and not
  // taken, whichever thread's candidate it is. A turn ends the wait even when
  // a snoop, forced side operation or eviction read takes its slot, so the
  // prefetcher lowers ready at most once in three cycles.
  localparam int unsigned PfWaitWidth = $clog2(PrefetchWaitCycles);
  localparam logic [PfWaitWidth-1:0] PfWaitLimit = PfWaitWidth'(PrefetchWaitCycles - 1);

  if (EnablePrefetch) begin : g_pf_age
    logic [PfWaitWidth-1:0] pf_wait_q;
    logic [PfWaitWidth-1:0] pf_wait_d;

    assign pf_due  = pf_valid && !pf_ready_o && !pf_turn_q && pf_wait_q == PfWaitLimit;
    assign pf_aged = pf_due && !sweep_due && !core_forced;

    always_comb begin
      if (!pf_valid || pf_ready_o || pf_turn_q) begin
        pf_wait_d = '0;
      end else if (pf_wait_q != PfWaitLimit) begin
        pf_wait_d = pf_wait_q + 1'b1;
      end else begin
        pf_wait_d = pf_wait_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pf_wait_q <= '0;
      end else begin
        pf_wait_q <= pf_wait_d;
      end
    end
  end else begin : g_no_pf_age
    assign pf_due  = 1'b0;
    assign pf_aged = 1'b0;
  end

  // ASSERTIONS
  `MKL1_ASSERT(
      ArbSideBanksFree,
      side_op != SideNone && main_op != MainSide |-> !(|(main_banks & (rmw_write_go ? rmw_write_banks : drain_go ? drain_banks : scrub_banks))))
  `MKL1_ASSERT(ArbOneSideGrant, $onehot0({rmw_write_go, drain_go, scrub_go}))
  `MKL1_ASSERT(ArbCoreTakesSlot, core_ready_o && core_valid_i |-> main_op == MainCore)
  `MKL1_ASSERT(ArbCoreForcedTurn, low_run_q == 2'd3 && !ready_d |-> !rmw_core_room_i)
  `MKL1_ASSERT(
      ArbSnoopHoldsCore,
      (snp_arrive_i || snp_lookup_more_i || snp_lookup_s2_i) && low_run_q != 2'd3 |-> !ready_d)
  `MKL1_ASSERT(
      ArbSnoopedSetYields,
      core_accept_o && core_rmw_i && core_set_snooped && (core_set_open || !core_held_i) |-> core_yield_o)
  `MKL1_ASSERT(ArbOneAgedTurn, !(sweep_turn_d && pf_turn_d))
  `MKL1_ASSERT(ArbPrefetchOnlyWhenOffered, pf_ready_o |-> pf_valid)
  `MKL1_ASSERT(
      ArbForcedWriteServed,
      forced_write && main_op != MainSnpLookup && main_op != MainSnpData && !core_accept_o |-> rmw_write_go)

`ifndef SYNTHESIS
  // READY LOW FOR ROOM
  // Cycles with a queued write half and no snoop in the main slot, in a run
  // of cycles whose ready fell for room
  localparam int unsigned RoomLowCycles = 32'(WriteGrace) + 2;

  logic       room_low_q;
  logic [2:0] room_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_low_q <= 1'b0;
      room_run_q <= '0;
    end else begin
      room_low_q <= !rmw_core_room_i;
      if (!room_low_q) begin
        room_run_q <= '0;
      end else if (rmw_write_valid_i && !(main_op inside {MainSnpLookup, MainSnpData})
                   && room_run_q != '1) begin
        room_run_q <= room_run_q + 3'd1;
      end
    end
  end

  `MKL1_ASSERT(ArbRoomLowBounded, room_low_q |-> 32'(room_run_q) < RoomLowCycles)

  // CORE SLOT BOUNDS
  // Prefetch turns come at least PrefetchWaitCycles + 1 cycles apart. While
  // the write-half queue has room, ready falls at most three times in a row,
  // since the forced cycle also beats an aged sweep or prefetch. The debt
  // gains one for every low cycle and loses three for every core slot, so it
  // stays bounded only at one slot in four.
  localparam int unsigned PfGapWidth = $clog2(PrefetchWaitCycles + 1);
  localparam int unsigned CoreLowLimit = 3;
  localparam int unsigned CoreShare = 4;

  logic [PfGapWidth-1:0] pf_gap_q;
  logic [           2:0] core_low_run_q;
  logic [           3:0] core_debt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_gap_q       <= PfGapWidth'(PrefetchWaitCycles);
      core_low_run_q <= '0;
      core_debt_q    <= '0;
    end else begin
      if (pf_turn_d) begin
        pf_gap_q <= '0;
      end else if (32'(pf_gap_q) != PrefetchWaitCycles) begin
        pf_gap_q <= pf_gap_q + 1'b1;
      end
      if (ready_d || !rmw_core_room_i) begin
        core_low_run_q <= '0;
      end else if (core_low_run_q != '1) begin
        core_low_run_q <= core_low_run_q + 3'd1;
      end
      if (!rmw_core_room_i) begin
        core_debt_q <= '0;
      end else if (ready_d) begin
        core_debt_q <= 32'(core_debt_q) > CoreShare - 1 ? core_debt_q - 4'(CoreShare - 1) : '0;
      end else if (core_debt_q != '1) begin
        core_debt_q <= core_debt_q + 4'd1;
      end
    end
  end

  `MKL1_ASSERT(ArbPrefetchTurnsApart, pf_turn_d |-> 32'(pf_gap_q) == PrefetchWaitCycles)
  `MKL1_ASSERT(ArbCoreLowBounded,
               !ready_d && rmw_core_room_i |-> 32'(core_low_run_q) < CoreLowLimit)
  `MKL1_ASSERT(ArbCoreShare, 32'(core_debt_q) <= CoreLowLimit)

  // DEFERRED TURNS
  // Cycles in a row in which a due sweep or prefetch gets no turn. A sweep
  // gives way only to the forced cycle, which cannot come twice in a row. A
  // prefetch also gives way to a sweep's turn, and the longest run is a
  // sweep's turn, the forced cycle and the sweep's next turn.
  localparam int unsigned SweepLateLimit = 1;
  localparam int unsigned PfLateLimit = 3;

  logic [1:0] sweep_late_q;
  logic [1:0] pf_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_late_q <= '0;
      pf_late_q    <= '0;
    end else begin
      if (!sweep_due || sweep_turn_d) begin
        sweep_late_q <= '0;
      end else if (sweep_late_q != '1) begin
        sweep_late_q <= sweep_late_q + 2'd1;
      end
      if (!pf_due || pf_turn_d) begin
        pf_late_q <= '0;
      end else if (pf_late_q != '1) begin
        pf_late_q <= pf_late_q + 2'd1;
      end
    end
  end

  `MKL1_ASSERT(
      ArbSnpLookupWaitsOnce,
      snp_lookup_valid_i && !snp_lookup_ready_o |=> snp_lookup_ready_o || !snp_lookup_valid_i)

  `MKL1_ASSERT(ArbSweepTurnLate, sweep_due && !sweep_turn_d |-> 32'(sweep_late_q) < SweepLateLimit)
  `MKL1_ASSERT(ArbPrefetchTurnLate, pf_due && !pf_turn_d |-> 32'(pf_late_q) < PfLateLimit)
  `MKL1_ASSERT(ArbSweepTurnKept,
               sweep_due && !sweep_turn_d |=> sweep_due || !sweep_valid_i || sweep_ready_o)
  `MKL1_ASSERT(ArbPrefetchTurnKept, pf_due && !pf_turn_d |=> pf_due || !pf_valid || pf_ready_o)
`endif

endmodule
