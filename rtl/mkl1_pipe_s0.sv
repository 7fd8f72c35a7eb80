// Pipeline S0: arbitration of the main and side requesters and the main pass it selects.
`include "mkl1_assert.svh"

module mkl1_pipe_s0
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets        = DefSets,
    parameter int unsigned NumWays        = DefWays,
    parameter int unsigned RmwLocks       = 10,
    parameter bit          EnablePrefetch = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Requesters
    input  logic                            core_req_valid_i,
    input  core_req_t                       core_req_i,
    output logic                            core_req_ready_o,
    input  logic                            snp_lookup_valid_i,
    input  snp_req_t                        snp_lookup_i,
    output logic                            snp_lookup_ready_o,
    input  logic                            snp_data_valid_i,
    input  snp_req_t                        snp_data_i,
    output logic                            snp_data_ready_o,
    input  logic                            snp_arrive_i,        // transfer on the snoop link
    input  line_addr_t                      snp_arrive_line_i,
    input  logic         [SnoopEntries-1:0] snp_wait_valid_i,    // entries before their answer
    input  line_addr_t   [SnoopEntries-1:0] snp_wait_line_i,
    input  logic         [SnoopEntries-1:0] snp_wait_held_i,     // a live hold has the entry's line
    input  thread_mask_t                    hold_threads_i,      // threads a hold of a snooped line waits for
    input  logic                            fill_valid_i,
    input  fill_req_t                       fill_i,
    output logic                            fill_ready_o,
    input  logic                            evict_valid_i,
    input  evict_pass_t                     evict_i,
    output logic                            evict_ready_o,
    input  logic                            sb_own_valid_i,
    input  sb_own_t                         sb_own_i,
    output logic                            sb_own_ready_o,
    input  logic                            sweep_valid_i,
    input  maint_req_t                      sweep_i,
    output logic                            sweep_ready_o,
    input  logic                            pf_valid_i,
    input  pf_req_t                         pf_i,
    output logic                            pf_ready_o,
    input  logic                            sb_drain_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_drain_t                       sb_drain_i,          // data goes to the side unit
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            drain_go_o,

    // Side unit
    input logic                     rmw_write_valid_i,
    input way_idx_t                 rmw_write_way_i,
    input word_idx_t                rmw_write_word_i,
    input logic                     rmw_scrub_valid_i,
    input set_idx_t                 rmw_scrub_set_i,
    input way_idx_t                 rmw_scrub_way_i,
    input word_idx_t                rmw_scrub_word_i,
    input logic                     rmw_room_i,
    input logic                     rmw_core_room_i,
    input logic      [RmwLocks-1:0] rmw_lock_valid_i,
    input set_idx_t  [RmwLocks-1:0] rmw_lock_set_i,
    input way_idx_t  [RmwLocks-1:0] rmw_lock_way_i,
    input word_idx_t [RmwLocks-1:0] rmw_lock_word_i,

    // Passes in S1 and S2, whole records of which S0 reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t   s1_op_i,
    input line_addr_t s1_line_i,
    input pipe_op_t   s2_op_i,
    input line_addr_t s2_line_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Core outcomes and wakes, for requests taken behind a park or replay
    input  logic         outcome_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  s2_outcome_t  outcome_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         outcome_doomed_i,  // a following replay, which stops nothing
    input  thread_mask_t wake_i,
    output logic         accept_doomed_o,
    output logic         s2_yield_o,        // the AMO or SC in S2 yielded to a read-out

    // Selected operations
    output pipe_op_t s0_op_o,
    output side_op_e side_op_o
);

  localparam int unsigned ArbLocks = RmwLocks + 2;

  // ---------------------------------------------------------------------------
  // WORD LOCKS
  // ---------------------------------------------------------------------------
  main_op_e                 arb_main_op;
  logic                     arb_side_in_main;
  logic                     core_accept;
  // The side operation code already carries these two grants
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     rmw_write_go;
  logic                     scrub_go;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     core_yield;
  logic                     s1_yield_q;
  logic                     s2_yield_q;

  logic      [ArbLocks-1:0] lock_valid;
  logic      [ArbLocks-1:0] lock_any_way;
  set_idx_t  [ArbLocks-1:0] lock_set;
  way_idx_t  [ArbLocks-1:0] lock_way;
  word_idx_t [ArbLocks-1:0] lock_word;

  logic                     s1_remove;
  logic                     s2_remove;
  logic                     s1_rmw;
  logic                     s2_rmw;

  function automatic logic removes(main_op_e kind);
    return kind inside {MainSnpLookup, MainSnpData, MainEvict, MainSweep};
  endfunction

  assign s1_remove = removes(s1_op_i.kind);
  assign s2_remove = removes(s2_op_i.kind);
  // A pass that yielded to a read-out of its set replays in S2 and writes
  // nothing
  assign s1_rmw = s1_op_i.kind == MainCore && s1_op_i.core.op inside {OpAmo, OpSc} && !s1_yield_q;
  assign s2_rmw = s2_op_i.kind == MainCore && s2_op_i.core.op inside {OpAmo, OpSc} && !s2_yield_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_yield_q <= 1'b0;
      s2_yield_q <= 1'b0;
    end else begin
      s1_yield_q <= core_yield;
      s2_yield_q <= s1_yield_q;
    end
  end

  assign s2_yield_o = s2_yield_q;

  // AMO and SC passes in S1 and S2 lock their word like a side read half.
  // Their hit way is not known in time for S0, so they cover every way.
  always_comb begin
    lock_valid = {s2_rmw, s1_rmw, rmw_lock_valid_i};
    lock_any_way = {2'b11, RmwLocks'(0)};
    lock_set = {s2_op_i.set, s1_op_i.set, rmw_lock_set_i};
    lock_way = {way_idx_t'(0), way_idx_t'(0), rmw_lock_way_i};
    lock_word = {
      s2_op_i.core.offset[LineOffsetWidth-1:3],
      s1_op_i.core.offset[LineOffsetWidth-1:3],
      rmw_lock_word_i
    };
  end

  // A drain claims the reservation port at its start, which an AMO or SC in
  // S2 may already be using. Nor does a drain start on a word that a store of
  // its thread in S1 or S2 will write into the store buffer, so that store
  // never joins an entry that is leaving.
  logic drain_offer_valid;
  logic drain_store_clash;

  assign drain_store_clash = (s1_op_i.kind == MainCore && s1_op_i.core.op == OpStore
      && s1_op_i.core.thread == sb_drain_i.thread && s1_line_i == sb_drain_i.line
      && s1_op_i.core.offset[LineOffsetWidth-1:3] == sb_drain_i.word)
      || (s2_op_i.kind == MainCore && s2_op_i.core.op == OpStore
      && s2_op_i.core.thread == sb_drain_i.thread && s2_line_i == sb_drain_i.line
      && s2_op_i.core.offset[LineOffsetWidth-1:3] == sb_drain_i.word);
  assign drain_offer_valid = sb_drain_valid_i && !s2_rmw && !drain_store_clash;

  // MAIN OPERATIONS HELD BEHIND S1
  // Line state is read in S1 without the write of the pass in S2. A snoop
  // corrects its S1 answer in S2 from that registered write, and a core
  // access replays on it. The other lookups are not issued behind a pass on
  // their set, so they always read the state that pass leaves.
  logic s1_busy;
  logic evict_hold;
  logic own_hold;
  logic sweep_hold;

  set_idx_t core_set;
  set_idx_t sweep_set;

  assign core_set = set_idx_t'(core_req_i.offset[PageOffsetWidth-1:LineOffsetWidth])
      & set_idx_t'(NumSets - 1);
  assign sweep_set = sweep_i.by_addr ? set_of(sweep_i.line, NumSets) : sweep_i.set;

  assign s1_busy = s1_op_i.kind != MainNone;
  assign evict_hold = s1_busy && evict_i.set == s1_op_i.set;
  assign own_hold = s1_busy && set_of(sb_own_i.line, NumSets) == s1_op_i.set;
  assign sweep_hold = s1_busy && sweep_set == s1_op_i.set;

  // SNOOPS BEFORE THEIR DATA PASS
  // An entry that starts to wait has yet to be looked up, whether it is new
  // or back from a fill install. Its lookup is issued once, so the entries
  // that wait and have not been looked up are the queue of lookups. Those
  // looked up and without a data pass yet wait for their hold or their data
  // pass, or are answered from their lookup soon.
  localparam int unsigned SnpSlots = SnoopEntries + 2;

  typedef logic [SnoopEntries-1:0] snp_mask_t;

  snp_mask_t                snp_looked_q;
  snp_mask_t                snp_looked_d;
  snp_mask_t                snp_pending;
  snp_mask_t                snp_data_fired_q;
  snp_mask_t                snp_data_fired_d;
  snp_mask_t                snp_offered;
  logic                     snp_lookup_more;
  logic                     snp_lookup_s2;
  logic      [SnpSlots-1:0] snp_set_valid;
  logic      [SnpSlots-1:0] snp_set_held;
  set_idx_t  [SnpSlots-1:0] snp_set;

  always_comb begin
    snp_offered = '0;
    if (snp_lookup_valid_i) snp_offered[snp_lookup_i.entry] = 1'b1;
    for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
      snp_pending[entry] = snp_wait_valid_i[entry] && !snp_looked_q[entry];
      snp_looked_d[entry] = snp_wait_valid_i[entry]
          && (snp_looked_q[entry] || (snp_lookup_ready_o && snp_offered[entry]));
      snp_data_fired_d[entry] = snp_wait_valid_i[entry] && (snp_data_fired_q[entry]
          || (snp_data_ready_o && snp_data_i.entry == SnoopIdxWidth'(entry)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_looked_q     <= '0;
      snp_data_fired_q <= '0;
    end else begin
      snp_looked_q     <= snp_looked_d;
      snp_data_fired_q <= snp_data_fired_d;
    end
  end

  assign snp_lookup_more = |(snp_pending & ~snp_offered);
  assign snp_lookup_s2   = s2_op_i.kind == MainSnpLookup;

  // Sets of snoops from the cycle after their transfer to their data pass:
  // the waiting entries, and the lookups in S1 and S2
  always_comb begin
    for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
      snp_set_valid[entry] = snp_wait_valid_i[entry] && !snp_data_fired_q[entry];
      snp_set_held[entry] = snp_wait_held_i[entry];
      snp_set[entry] = set_of(snp_wait_line_i[entry], NumSets);
    end
    snp_set_valid[SnoopEntries] = s1_op_i.kind == MainSnpLookup;
    snp_set_held[SnoopEntries] = snp_wait_held_i[s1_op_i.snp.entry];
    snp_set[SnoopEntries] = s1_op_i.set;
    snp_set_valid[SnoopEntries+1] = snp_lookup_s2;
    snp_set_held[SnoopEntries+1] = snp_wait_held_i[s2_op_i.snp.entry];
    snp_set[SnoopEntries+1] = s2_op_i.set;
  end

  // ---------------------------------------------------------------------------
  // ARBITER
  // ---------------------------------------------------------------------------
  mkl1_pipe_arb #(
      .NumWays       (NumWays),
      .LockSlots     (ArbLocks),
      .SnpSlots      (SnpSlots),
      .EnablePrefetch(EnablePrefetch)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_valid_i      (core_req_valid_i),
      .core_reads_word_i (reads_word(core_req_i.op)),
      .core_group_i      (core_req_i.offset[3]),
      .core_rmw_i        (core_req_i.op inside {OpAmo, OpSc}),
      .core_set_i        (core_set),
      .core_held_i       (hold_threads_i[core_req_i.thread]),
      .core_ready_o      (core_req_ready_o),
      .core_accept_o     (core_accept),
      .core_yield_o      (core_yield),
      .snp_lookup_valid_i(snp_lookup_valid_i),
      .snp_lookup_ready_o(snp_lookup_ready_o),
      .snp_data_valid_i  (snp_data_valid_i),
      .snp_data_set_i    (set_of(snp_data_i.line, NumSets)),
      .snp_data_way_i    (snp_data_i.way),
      .snp_data_ready_o  (snp_data_ready_o),
      .snp_arrive_i      (snp_arrive_i),
      .snp_arrive_set_i  (set_of(snp_arrive_line_i, NumSets)),
      .snp_lookup_more_i (snp_lookup_more),
      .snp_lookup_s2_i   (snp_lookup_s2),
      .snp_waiting_i     (|snp_wait_valid_i),
      .snp_set_valid_i   (snp_set_valid),
      .snp_set_held_i    (snp_set_held),
      .snp_set_i         (snp_set),
      .fill_valid_i      (fill_valid_i),
      .fill_with_data_i  (fill_i.with_data),
      .fill_way_i        (fill_i.way),
      .fill_ready_o      (fill_ready_o),
      .evict_valid_i     (evict_valid_i),
      .evict_set_i       (evict_i.set),
      .evict_way_i       (evict_i.way),
      .evict_hold_i      (evict_hold),
      .evict_ready_o     (evict_ready_o),
      .own_valid_i       (sb_own_valid_i),
      .own_set_i         (set_of(sb_own_i.line, NumSets)),
      .own_hold_i        (own_hold),
      .own_ready_o       (sb_own_ready_o),
      .sweep_valid_i     (sweep_valid_i),
      .sweep_set_i       (sweep_set),
      .sweep_hold_i      (sweep_hold),
      .sweep_ready_o     (sweep_ready_o),
      .pf_valid_i        (pf_valid_i),
      .pf_set_i          (set_of(pf_i.line, NumSets)),
      .pf_ready_o        (pf_ready_o),
      .rmw_write_valid_i (rmw_write_valid_i),
      .rmw_write_way_i   (rmw_write_way_i),
      .rmw_write_word_i  (rmw_write_word_i),
      .rmw_write_go_o    (rmw_write_go),
      .drain_valid_i     (drain_offer_valid),
      .drain_forced_i    (sb_drain_i.forced),
      .drain_full_i      (sb_drain_i.mask == '1),
      .drain_set_i       (set_of(sb_drain_i.line, NumSets)),
      .drain_way_i       (sb_drain_i.way),
      .drain_word_i      (sb_drain_i.word),
      .drain_go_o        (drain_go_o),
      .scrub_valid_i     (rmw_scrub_valid_i),
      .scrub_set_i       (rmw_scrub_set_i),
      .scrub_way_i       (rmw_scrub_way_i),
      .scrub_word_i      (rmw_scrub_word_i),
      .scrub_go_o        (scrub_go),
      .rmw_room_i        (rmw_room_i),
      .rmw_core_room_i   (rmw_core_room_i),
      .s1_remove_valid_i (s1_remove),
      .s1_remove_set_i   (s1_op_i.set),
      .s2_remove_valid_i (s2_remove),
      .s2_remove_set_i   (s2_op_i.set),
      .lock_valid_i      (lock_valid),
      .lock_any_way_i    (lock_any_way),
      .lock_set_i        (lock_set),
      .lock_way_i        (lock_way),
      .lock_word_i       (lock_word),
      .main_op_o         (arb_main_op),
      .side_op_o         (side_op_o),
      .side_in_main_o    (arb_side_in_main)
  );

  // ---------------------------------------------------------------------------
  // MAIN PASS
  // ---------------------------------------------------------------------------
  always_comb begin
    s0_op_o = '0;
    s0_op_o.kind = arb_side_in_main ? MainNone : arb_main_op;
    unique case (arb_main_op)
      MainCore: begin
        s0_op_o.core = core_req_i;
        s0_op_o.set  = set_idx_t'(core_req_i.offset[PageOffsetWidth-1:LineOffsetWidth])
                       & set_idx_t'(NumSets - 1);
      end
      MainSnpLookup: begin
        s0_op_o.snp = snp_lookup_i;
        s0_op_o.set = set_of(snp_lookup_i.line, NumSets);
      end
      MainSnpData: begin
        s0_op_o.snp = snp_data_i;
        s0_op_o.set = set_of(snp_data_i.line, NumSets);
      end
      MainFill: begin
        s0_op_o.fill = fill_i;
        s0_op_o.set  = set_of(fill_i.line, NumSets);
      end
      MainEvict: begin
        s0_op_o.evict = evict_i;
        s0_op_o.set   = evict_i.set;
      end
      MainSbOwn: begin
        s0_op_o.own = sb_own_i;
        s0_op_o.set = set_of(sb_own_i.line, NumSets);
      end
      MainSweep: begin
        s0_op_o.maint = sweep_i;
        s0_op_o.set   = sweep_i.by_addr ? set_of(sweep_i.line, NumSets) : sweep_i.set;
      end
      MainPrefetch: begin
        s0_op_o.pf  = pf_i;
        s0_op_o.set = set_of(pf_i.line, NumSets);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // REQUESTS TAKEN BEHIND AN OUTCOME
  // ---------------------------------------------------------------------------
  // A request taken while its thread waits for a wake, or in the cycle a
  // replay of its thread is shown, was issued before the core saw that
  // outcome, so it replays too. The re-issue comes from the cycle after the
  // wake. A doomed pass replays only behind an outcome the core has already
  // seen, so its replay dooms nothing. Otherwise a core that re-issues in the
  // cycle after each outcome would see every re-issue doomed for good.
  thread_mask_t wait_wake_q;
  thread_mask_t replay_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_wake_q    <= '0;
      replay_shown_q <= '0;
    end else begin
      wait_wake_q    <= wait_wake_q & ~wake_i;
      replay_shown_q <= '0;
      if (outcome_valid_i && outcome_i.outcome == OutPark) begin
        wait_wake_q[outcome_i.thread] <= 1'b1;
      end
      if (outcome_valid_i && !outcome_doomed_i && outcome_i.outcome == OutReplay) begin
        replay_shown_q[outcome_i.thread] <= 1'b1;
      end
    end
  end

  assign accept_doomed_o = s0_op_o.kind == MainCore
      && (wait_wake_q[s0_op_o.core.thread] || replay_shown_q[s0_op_o.core.thread]);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(PipeCoreAcceptIsMain, core_accept |-> arb_main_op == MainCore)
  `MKL1_ASSERT(PipeDrainOwned, drain_go_o |-> sb_drain_valid_i)

`ifndef SYNTHESIS
  // READ-OUT WAITS
  // The count of an eviction read starts again whenever a requester that
  // outranks it takes the slot, and skips the cycle after, when that pass may
  // hold it from S1, and the cycles with a side lock of its own line. The
  // count of a snoop data pass runs while one entry's pass is offered, and
  // skips the cycles in which a lock of its line holds it.
  localparam int unsigned EvictWaitLimit = 4;
  localparam int unsigned SnpDataWaitLimit = 2;

  logic           evict_line_side_locked;
  logic           evict_outranked;
  logic           evict_outranked_q;
  logic           evict_counted;
  logic           snp_data_counted;
  logic     [2:0] evict_wait_q;
  logic     [2:0] snp_data_wait_q;
  logic     [SnoopIdxWidth-1:0] snp_data_entry_q;

  always_comb begin
    evict_line_side_locked = 1'b0;
    for (int unsigned slot = 0; slot < ArbLocks; slot++) begin
      if (lock_valid[slot] && !lock_any_way[slot]) begin
        evict_line_side_locked |= lock_set[slot] == evict_i.set && lock_way[slot] == evict_i.way;
      end
    end
  end

  assign evict_outranked = arb_main_op inside {MainSnpLookup, MainSnpData, MainSide, MainFill}
      || (arb_main_op == MainSweep && u_arb.sweep_turn_q);
  assign evict_counted = evict_valid_i && !evict_ready_o && !evict_outranked
      && !evict_outranked_q && !evict_line_side_locked;
  assign snp_data_counted = snp_data_valid_i && !snp_data_ready_o && !u_arb.snp_data_locked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_outranked_q <= 1'b0;
      evict_wait_q      <= '0;
      snp_data_wait_q   <= '0;
      snp_data_entry_q  <= '0;
    end else begin
      evict_outranked_q <= evict_outranked;
      if (!evict_valid_i || evict_ready_o || evict_outranked) begin
        evict_wait_q <= '0;
      end else if (evict_counted && evict_wait_q != '1) begin
        evict_wait_q <= evict_wait_q + 3'd1;
      end
      snp_data_entry_q <= snp_data_i.entry;
      if (!snp_data_valid_i || snp_data_ready_o) begin
        snp_data_wait_q <= '0;
      end else if (snp_data_i.entry != snp_data_entry_q) begin
        snp_data_wait_q <= 3'(snp_data_counted);
      end else if (snp_data_counted && snp_data_wait_q != '1) begin
        snp_data_wait_q <= snp_data_wait_q + 3'd1;
      end
    end
  end

  // LOOKUP WAITS
  // A snoop waits for its lookup from the cycle after its transfer, behind
  // the other entry's lookup and the core's forced slot only, so it is
  // issued by the third cycle after the transfer.
  localparam int unsigned SnpLookupWaitLimit = 2;

  logic [1:0] snp_lookup_age_q[SnoopEntries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
        snp_lookup_age_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
        if (!snp_pending[entry] || snp_looked_d[entry]) begin
          snp_lookup_age_q[entry] <= '0;
        end else if (snp_lookup_age_q[entry] != '1) begin
          snp_lookup_age_q[entry] <= snp_lookup_age_q[entry] + 2'd1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < SnoopEntries; entry++) begin : gen_lookup_wait
    `MKL1_ASSERT(PipeSnpLookupBounded,
                 snp_pending[entry] |-> 32'(snp_lookup_age_q[entry]) < SnpLookupWaitLimit
                 || snp_looked_d[entry])
  end

  `MKL1_ASSERT(PipeEvictWaitBounded, evict_counted |-> 32'(evict_wait_q) < EvictWaitLimit)
  `MKL1_ASSERT(
      PipeSnpDataWaitBounded,
      snp_data_counted && snp_data_i.entry == snp_data_entry_q |-> 32'(snp_data_wait_q) < SnpDataWaitLimit)
`endif

endmodule
