// Formal harness of the pipeline arbiter, bounding the core's share of main slots.
module mkl1_formal_arb
  import mkl1_pkg::*;
#(
    parameter int unsigned LockSlots  = 3,
    parameter bit          AgedTurns  = 1'b1,  // sweeps and hardware prefetches may ask
    parameter bit          Loop       = 1'b0,  // holds and AMO locks follow the grants
    parameter bit          Queue      = 1'b0,  // snoops come from a table kept here
    parameter int unsigned SnoopCheck = 0,     // lookups, data passes, or data passes in all
    // The table's entries and its lookup in S1 and S2, or two free sets
    parameter int unsigned SnpSlots   = Queue ? SnoopEntries + 2 : 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     core_reads_word_i,
    input logic     core_group_i,
    input logic     core_rmw_i,
    input set_idx_t core_set_i,
    input logic     core_held_i,
    input set_idx_t own_set_i,
    input set_idx_t sweep_set_i,
    input set_idx_t pf_set_i,
    input set_idx_t other_set_i,  // set of a snoop lookup or fill granted

    input logic     snp_lookup_valid_i,
    input logic     snp_data_valid_i,
    input logic     snp_arrive_i,
    input set_idx_t snp_arrive_set_i,
    input logic     snp_lookup_more_i,
    input logic     snp_lookup_s2_i,
    input logic     snp_waiting_i,
    input logic     [SnpSlots-1:0] snp_set_valid_i,
    input logic     [SnpSlots-1:0] snp_set_held_i,
    input set_idx_t [SnpSlots-1:0] snp_set_i,
    input set_idx_t snp_data_set_i,
    input way_idx_t snp_data_way_i,
    input way_idx_t snp_arrive_way_i,
    input logic     snp_dirty_i,  // the lookup in S2 finds its line dirty
    input logic     snp_install_i,  // the lookup in S2 finds the line's fill not yet installed
    input logic     snp_held_at_arrive_i,  // the snooped line is held at the transfer
    input logic     [SnoopEntries-1:0] snp_hold_end_i,
    input logic     [SnoopEntries-1:0] snp_install_done_i,
    input logic     [SnoopEntries-1:0] snp_install_held_i,  // the installed fill starts a hold
    input logic     [SnoopEntries-1:0] snp_free_i,
    input logic     fill_valid_i,
    input logic     fill_with_data_i,
    input way_idx_t fill_way_i,
    input logic     evict_valid_i,
    input set_idx_t evict_set_i,
    input way_idx_t evict_way_i,
    input logic     evict_hold_i,
    input logic     own_valid_i,
    input logic     own_hold_i,
    input logic     sweep_valid_i,
    input logic     sweep_hold_i,
    input logic     pf_valid_i,

    input logic      rmw_write_valid_i,
    input way_idx_t  rmw_write_way_i,
    input word_idx_t rmw_write_word_i,
    input logic      drain_valid_i,
    input logic      drain_forced_i,
    input logic      drain_full_i,
    input set_idx_t  drain_set_i,
    input way_idx_t  drain_way_i,
    input word_idx_t drain_word_i,
    input logic      scrub_valid_i,
    input set_idx_t  scrub_set_i,
    input way_idx_t  scrub_way_i,
    input word_idx_t scrub_word_i,

    input logic rmw_room_i,
    input logic rmw_core_room_i,

    input logic     s1_remove_valid_i,
    input set_idx_t s1_remove_set_i,
    input logic     s2_remove_valid_i,
    input set_idx_t s2_remove_set_i,

    input logic      [LockSlots-1:0] lock_valid_i,
    input logic      [LockSlots-1:0] lock_any_way_i,
    input set_idx_t  [LockSlots-1:0] lock_set_i,
    input way_idx_t  [LockSlots-1:0] lock_way_i,
    input word_idx_t [LockSlots-1:0] lock_word_i
);

  // BOUNDS
  // The core gets one slot in four and waits at most three cycles, with or
  // without aged sweeps and prefetches. A due sweep waits at most one cycle
  // for its turn and a due prefetch at most three.
  localparam int unsigned LowLimit = 3;
  localparam int unsigned Share = 4;
  localparam int unsigned SweepLate = 1;
  localparam int unsigned PrefetchLate = 3;
  localparam int unsigned EvictWait = 4;
  // An offered snoop data read waits at most two counted cycles, for the
  // other snoop's lookup or data read and the forced slot.
  localparam int unsigned SnpDataWait = 2;
  // A snoop is looked up within three cycles of its transfer, and a dirty
  // line's data read is in S0 by the seventh. Without the other snoop's
  // passes, only forced slots come in the way, at most two of them, so the
  // data read comes within six cycles of the transfer and five of the lookup.
  localparam int unsigned LookupBy = 3;
  localparam int unsigned DataAfterLookup = 5;
  localparam int unsigned DataByOwn = 6;
  localparam int unsigned DataByTotal = 7;

  // PIPELINE LOOP
  // With Loop set, S1 and S2 follow the grants: the pass in S1 holds an
  // eviction read, ownership lookup or sweep of its set, and an AMO or SC
  // that did not yield locks its set from S1 and S2 in slots 0 and 1. The
  // other slots stay side locks of one way.
  logic                     core_yield;
  logic                     s1_pass_q;
  logic                     s1_rmw_q;
  logic                     s2_rmw_q;
  set_idx_t                 s1_set_q;
  set_idx_t                 s2_set_q;
  set_idx_t                 granted_set;
  logic                     evict_hold;
  logic                     own_hold;
  logic                     sweep_hold;
  logic     [LockSlots-1:0] lock_valid;
  logic     [LockSlots-1:0] lock_any_way;
  set_idx_t [LockSlots-1:0] lock_set;

  always_comb begin
    lock_valid = lock_valid_i;
    lock_any_way = lock_any_way_i;
    lock_set = lock_set_i;
    evict_hold = evict_hold_i;
    own_hold = own_hold_i;
    sweep_hold = sweep_hold_i;
    if (Loop) begin
      lock_valid[0] = s1_rmw_q;
      lock_set[0] = s1_set_q;
      lock_valid[1] = s2_rmw_q;
      lock_set[1] = s2_set_q;
      lock_any_way = '0;
      lock_any_way[1:0] = 2'b11;
      evict_hold = s1_pass_q && s1_set_q == evict_set_i;
      own_hold = s1_pass_q && s1_set_q == own_set_i;
      sweep_hold = s1_pass_q && s1_set_q == sweep_set_i;
    end
  end


  // SNOOP TABLE
  // With Queue set, snoops come from a table kept as the snoop table keeps
  // it. An entry asks for its lookup from the cycle after its transfer,
  // oldest first. The lookup's S2 finds the line's fill not yet installed,
  // the line held, the line dirty or none of these. An entry back from an
  // install asks for its lookup again and finds its line held or clean,
  // since the install starts the line's fill hold. Data reads go in two
  // classes, first those that a lookup asked for on a line that no hold had
  // since the transfer, then the others once their hold has ended, oldest
  // first in each, and an offered read of the second class is withdrawn when
  // one of the first class appears. Holds end at any time, and none starts
  // on a line that a snoop waits for but the install's. Credits go back as
  // the link receiver gives them, one a cycle in the cycle after an entry is
  // free, and the home sends a snoop in any cycle in which it holds one. An
  // answered entry is freed at any time.
  typedef enum logic [2:0] {
    QIdle,
    QLookup,
    QLookupBusy,
    QData,
    QDataBusy,
    QAnswer,
    QWaitHold,
    QWaitInstall
  } queue_state_e;

  typedef logic [SnoopEntries-1:0] entry_mask_t;
  typedef logic [SnoopIdxWidth-1:0] entry_idx_t;

  logic snp_lookup_ready;
  logic snp_data_ready;

  queue_state_e [SnoopEntries-1:0] queue_state_q;
  queue_state_e [SnoopEntries-1:0] queue_state_d;
  set_idx_t     [SnoopEntries-1:0] queue_set_q;
  way_idx_t     [SnoopEntries-1:0] queue_way_q;
  entry_mask_t  [SnoopEntries-1:0] older_q;  // older_q[i][j]: entry i came before entry j
  entry_mask_t                     held_q;  // a hold of the entry's line is live
  entry_mask_t                     installed_q;  // back from an install
  entry_mask_t                     held_seen_q;  // a hold had the line since the transfer
  entry_mask_t                     queue_idle;
  entry_mask_t                     queue_waiting;  // the RTL's snp_wait_valid
  entry_mask_t                     lookup_eligible;
  entry_mask_t                     data_first;
  entry_mask_t                     data_second;
  entry_idx_t                      alloc_idx;
  entry_idx_t                      lookup_sel;
  entry_idx_t                      data_pick;
  entry_idx_t                      data_sel;
  logic                            data_presenting_q;
  entry_idx_t                      data_sel_q;
  logic                            data_withdrawn;
  logic                            lookup_s1_q;
  logic                            lookup_s2_q;
  entry_idx_t                      lookup_s1_entry_q;
  entry_idx_t                      lookup_s2_entry_q;
  logic                            data_s1_q;
  logic                            data_s2_q;
  entry_idx_t                      data_s1_entry_q;
  entry_idx_t                      data_s2_entry_q;

  function automatic entry_idx_t oldest(entry_mask_t eligible,
                                        entry_mask_t [SnoopEntries-1:0] older);
    entry_idx_t pick;
    pick = '0;
    for (int i = 0; i < SnoopEntries; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < SnoopEntries; j++) begin
        if (eligible[j] && older[j][i]) beaten = 1'b1;
      end
      if (eligible[i] && !beaten) pick = entry_idx_t'(i);
    end
    return pick;
  endfunction

  always_comb begin
    alloc_idx = '0;
    for (int i = 0; i < SnoopEntries; i++) begin
      queue_idle[i] = queue_state_q[i] == QIdle;
      queue_waiting[i] = queue_state_q[i] inside {QLookup, QLookupBusy, QWaitHold, QData,
                                                  QDataBusy};
      lookup_eligible[i] = queue_state_q[i] == QLookup;
      data_first[i] = queue_state_q[i] == QData && !held_seen_q[i];
      data_second[i] = (queue_state_q[i] == QWaitHold
                        || (queue_state_q[i] == QData && held_seen_q[i])) && !held_q[i];
    end
    for (int i = SnoopEntries - 1; i >= 0; i--) begin
      if (queue_idle[i]) alloc_idx = entry_idx_t'(i);
    end
    lookup_sel = oldest(lookup_eligible, older_q);
    data_pick = |data_first ? oldest(data_first, older_q) : oldest(data_second, older_q);
    data_withdrawn = data_presenting_q && !data_first[data_sel_q] && |data_first;
    data_sel = data_presenting_q && !data_withdrawn ? data_sel_q : data_pick;
  end

  // The arbiter's snoop inputs, from the table or free
  logic                          snp_lookup_valid;
  logic                          snp_data_valid;
  set_idx_t                      snp_data_set;
  way_idx_t                      snp_data_way;
  logic                          snp_arrive;
  logic                          snp_lookup_more;
  logic                          snp_lookup_s2;
  logic                          snp_waiting;
  logic          [SnpSlots-1:0]  snp_set_valid;
  logic          [SnpSlots-1:0]  snp_set_held;  // a live hold has the snooped line
  set_idx_t      [SnpSlots-1:0]  snp_set;
  entry_mask_t                   lookup_pending;

  always_comb begin
    snp_arrive = snp_arrive_i;
    if (Queue) begin
      lookup_pending = lookup_eligible;
      lookup_pending[lookup_sel] = 1'b0;
      snp_lookup_valid = |lookup_eligible;
      snp_data_valid = data_presenting_q || |data_first || |data_second;
      snp_data_set = queue_set_q[data_sel];
      snp_data_way = queue_way_q[data_sel];
      snp_lookup_more = |lookup_pending;
      snp_lookup_s2 = lookup_s2_q;
      snp_waiting = |queue_waiting;
      snp_set_valid = '0;
      snp_set_held = '0;
      snp_set = '0;
      for (int i = 0; i < SnoopEntries; i++) begin
        snp_set_valid[i] = queue_state_q[i] inside {QLookup, QLookupBusy, QWaitHold, QData};
        snp_set_held[i] = held_q[i];
        snp_set[i] = queue_set_q[i];
      end
      snp_set_valid[SnoopEntries] = lookup_s1_q;
      snp_set_held[SnoopEntries] = held_q[lookup_s1_entry_q];
      snp_set[SnoopEntries] = queue_set_q[lookup_s1_entry_q];
      snp_set_valid[SnoopEntries+1] = lookup_s2_q;
      snp_set_held[SnoopEntries+1] = held_q[lookup_s2_entry_q];
      snp_set[SnoopEntries+1] = queue_set_q[lookup_s2_entry_q];
    end else begin
      lookup_pending = '0;
      snp_lookup_valid = snp_lookup_valid_i;
      snp_data_valid = snp_data_valid_i;
      snp_data_set = snp_data_set_i;
      snp_data_way = snp_data_way_i;
      snp_lookup_more = snp_lookup_more_i;
      snp_lookup_s2 = snp_lookup_s2_i;
      snp_waiting = snp_waiting_i;
      snp_set_valid = snp_set_valid_i;
      snp_set_held = snp_set_held_i;
      snp_set = snp_set_i;
    end
  end

  // Credits of the snoop link
  logic [2:0] credit_granted_q;
  logic [2:0] home_credits_q;
  logic       credit_q;
  logic       credit_give;

  assign credit_give = 32'($countones(queue_idle)) > 32'(credit_granted_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_granted_q <= '0;
      home_credits_q   <= '0;
      credit_q         <= 1'b0;
    end else begin
      credit_granted_q <= credit_granted_q + 3'(credit_give) - 3'(snp_arrive_i);
      home_credits_q   <= home_credits_q + 3'(credit_q) - 3'(snp_arrive_i);
      credit_q         <= credit_give;
    end
  end

  always_comb begin
    queue_state_d = queue_state_q;
    for (int i = 0; i < SnoopEntries; i++) begin
      if (queue_state_q[i] == QAnswer && snp_free_i[i]) queue_state_d[i] = QIdle;
    end
    for (int i = 0; i < SnoopEntries; i++) begin
      if (queue_state_q[i] == QWaitInstall && snp_install_done_i[i]) queue_state_d[i] = QLookup;
    end
    if (snp_arrive_i && |queue_idle) queue_state_d[alloc_idx] = QLookup;
    if (snp_lookup_ready) queue_state_d[lookup_sel] = QLookupBusy;
    if (snp_data_ready) queue_state_d[data_sel] = QDataBusy;
    if (lookup_s2_q) begin
      if (snp_install_i) begin
        queue_state_d[lookup_s2_entry_q] = QWaitInstall;
      end else if (held_q[lookup_s2_entry_q]) begin
        queue_state_d[lookup_s2_entry_q] = QWaitHold;
      end else if (snp_dirty_i) begin
        queue_state_d[lookup_s2_entry_q] = QData;
      end else begin
        queue_state_d[lookup_s2_entry_q] = QAnswer;
      end
    end
    if (data_s2_q) queue_state_d[data_s2_entry_q] = QAnswer;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_state_q     <= {SnoopEntries{QIdle}};
      queue_set_q       <= '0;
      queue_way_q       <= '0;
      older_q           <= '0;
      lookup_s1_q       <= 1'b0;
      lookup_s2_q       <= 1'b0;
      lookup_s1_entry_q <= '0;
      lookup_s2_entry_q <= '0;
      data_s1_q         <= 1'b0;
      data_s2_q         <= 1'b0;
      data_s1_entry_q   <= '0;
      data_s2_entry_q   <= '0;
      held_q            <= '0;
      installed_q       <= '0;
      held_seen_q       <= '0;
      data_presenting_q <= 1'b0;
      data_sel_q        <= '0;
    end else if (Queue) begin
      data_presenting_q <= snp_data_valid && !snp_data_ready;
      data_sel_q        <= data_sel;
      for (int i = 0; i < SnoopEntries; i++) begin
        if (snp_hold_end_i[i]) held_q[i] <= 1'b0;
        if (queue_state_q[i] == QWaitInstall && snp_install_done_i[i]) begin
          installed_q[i] <= 1'b1;
          held_q[i] <= snp_install_held_i[i];
          held_seen_q[i] <= held_seen_q[i] || snp_install_held_i[i];
        end
      end
      queue_state_q     <= queue_state_d;
      lookup_s1_q       <= snp_lookup_ready;
      lookup_s2_q       <= lookup_s1_q;
      lookup_s1_entry_q <= lookup_sel;
      lookup_s2_entry_q <= lookup_s1_entry_q;
      data_s1_q         <= snp_data_ready;
      data_s2_q         <= data_s1_q;
      data_s1_entry_q   <= data_sel;
      data_s2_entry_q   <= data_s1_entry_q;
      if (snp_arrive_i && |queue_idle) begin
        queue_set_q[alloc_idx] <= snp_arrive_set_i;
        queue_way_q[alloc_idx] <= snp_arrive_way_i;
        held_q[alloc_idx]      <= snp_held_at_arrive_i;
        held_seen_q[alloc_idx] <= snp_held_at_arrive_i;
        installed_q[alloc_idx] <= 1'b0;
        for (int j = 0; j < SnoopEntries; j++) begin
          older_q[j][alloc_idx] <= !queue_idle[j];
          older_q[alloc_idx][j] <= 1'b0;
        end
      end
    end
  end

  // ARBITER
  // The core always has a request, so every slot that ready gives it is used.
  logic     core_ready;
  logic     core_accept;
  logic     fill_ready;
  logic     evict_ready;
  logic     own_ready;
  logic     sweep_ready;
  logic     pf_ready;
  logic     rmw_write_go;
  logic     drain_go;
  logic     scrub_go;
  main_op_e main_op;
  side_op_e side_op;
  logic     side_in_main;

  mkl1_pipe_arb #(
      .LockSlots     (LockSlots),
      .SnpSlots      (SnpSlots),
      .EnablePrefetch(1'b1)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_valid_i      (1'b1),
      .core_reads_word_i (core_reads_word_i),
      .core_group_i      (core_group_i),
      .core_rmw_i        (core_rmw_i),
      .core_set_i        (core_set_i),
      .core_held_i       (core_held_i),
      .core_ready_o      (core_ready),
      .core_accept_o     (core_accept),
      .core_yield_o      (core_yield),
      .snp_lookup_valid_i(snp_lookup_valid),
      .snp_lookup_ready_o(snp_lookup_ready),
      .snp_data_valid_i  (snp_data_valid),
      .snp_data_set_i    (snp_data_set),
      .snp_data_way_i    (snp_data_way),
      .snp_data_ready_o  (snp_data_ready),
      .snp_arrive_i      (snp_arrive),
      .snp_arrive_set_i  (snp_arrive_set_i),
      .snp_lookup_more_i (snp_lookup_more),
      .snp_lookup_s2_i   (snp_lookup_s2),
      .snp_waiting_i     (snp_waiting),
      .snp_set_valid_i   (snp_set_valid),
      .snp_set_held_i    (snp_set_held),
      .snp_set_i         (snp_set),
      .fill_valid_i      (fill_valid_i),
      .fill_with_data_i  (fill_with_data_i),
      .fill_way_i        (fill_way_i),
      .fill_ready_o      (fill_ready),
      .evict_valid_i     (evict_valid_i),
      .evict_set_i       (evict_set_i),
      .evict_way_i       (evict_way_i),
      .evict_hold_i      (evict_hold),
      .evict_ready_o     (evict_ready),
      .own_valid_i       (own_valid_i),
      .own_set_i         (own_set_i),
      .own_hold_i        (own_hold),
      .own_ready_o       (own_ready),
      .sweep_valid_i     (sweep_valid_i && AgedTurns),
      .sweep_set_i       (sweep_set_i),
      .sweep_hold_i      (sweep_hold),
      .sweep_ready_o     (sweep_ready),
      .pf_valid_i        (pf_valid_i && AgedTurns),
      .pf_set_i          (pf_set_i),
      .pf_ready_o        (pf_ready),
      .rmw_write_valid_i (rmw_write_valid_i),
      .rmw_write_way_i   (rmw_write_way_i),
      .rmw_write_word_i  (rmw_write_word_i),
      .rmw_write_go_o    (rmw_write_go),
      .drain_valid_i     (drain_valid_i),
      .drain_forced_i    (drain_forced_i),
      .drain_full_i      (drain_full_i),
      .drain_set_i       (drain_set_i),
      .drain_way_i       (drain_way_i),
      .drain_word_i      (drain_word_i),
      .drain_go_o        (drain_go),
      .scrub_valid_i     (scrub_valid_i),
      .scrub_set_i       (scrub_set_i),
      .scrub_way_i       (scrub_way_i),
      .scrub_word_i      (scrub_word_i),
      .scrub_go_o        (scrub_go),
      .rmw_room_i        (rmw_room_i),
      .rmw_core_room_i   (rmw_core_room_i),
      .s1_remove_valid_i (s1_remove_valid_i),
      .s1_remove_set_i   (s1_remove_set_i),
      .s2_remove_valid_i (s2_remove_valid_i),
      .s2_remove_set_i   (s2_remove_set_i),
      .lock_valid_i      (lock_valid),
      .lock_any_way_i    (lock_any_way),
      .lock_set_i        (lock_set),
      .lock_way_i        (lock_way_i),
      .lock_word_i       (lock_word_i),
      .main_op_o         (main_op),
      .side_op_o         (side_op),
      .side_in_main_o    (side_in_main)
  );

  always_comb begin
    unique case (main_op)
      MainCore: granted_set = core_set_i;
      MainSbOwn: granted_set = own_set_i;
      MainSweep: granted_set = sweep_set_i;
      MainPrefetch: granted_set = pf_set_i;
      MainEvict: granted_set = evict_set_i;
      MainSnpData: granted_set = snp_data_set;
      MainSnpLookup: granted_set = Queue ? queue_set_q[lookup_sel] : other_set_i;
      default: granted_set = other_set_i;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_pass_q <= 1'b0;
      s1_rmw_q  <= 1'b0;
      s2_rmw_q  <= 1'b0;
      s1_set_q  <= '0;
      s2_set_q  <= '0;
    end else begin
      s1_pass_q <= !(main_op inside {MainNone, MainSide});
      s1_rmw_q  <= core_accept && core_rmw_i && !core_yield;
      s2_rmw_q  <= s1_rmw_q;
      s1_set_q  <= granted_set;
      s2_set_q  <= s1_set_q;
    end
  end

  // READ-OUT WAITS
  // Counted as the pipeline's assertions count them: an eviction read starts
  // again when a requester that outranks it takes the slot, and skips the
  // cycle after and the cycles with a side lock of its own line. A snoop
  // data pass starts again at each snoop lookup and skips its side locks.
  logic       evict_line_side_locked;
  logic       snp_data_line_side_locked;
  logic       evict_outranked;
  logic       evict_outranked_q;
  logic       evict_counted;
  logic       snp_data_counted;
  logic [2:0] evict_wait_q;
  logic [2:0] snp_data_wait_q;

  always_comb begin
    evict_line_side_locked = 1'b0;
    snp_data_line_side_locked = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      if (lock_valid[slot] && !lock_any_way[slot]) begin
        evict_line_side_locked |= lock_set[slot] == evict_set_i && lock_way_i[slot] == evict_way_i;
        snp_data_line_side_locked |= lock_set[slot] == snp_data_set
            && lock_way_i[slot] == snp_data_way;
      end
    end
  end

  assign evict_outranked = main_op inside {MainSnpLookup, MainSnpData, MainSide, MainFill}
      || (main_op == MainSweep && u_arb.sweep_turn_q);
  assign evict_counted = evict_valid_i && !evict_ready && !evict_outranked && !evict_outranked_q
      && !evict_line_side_locked;
  // Lookups count against a snoop data read, and the cycles in which a lock
  // of its line holds it back do not. The count starts again when the
  // table offers another entry's read.
  logic [2:0] snp_data_wait_now;
  logic       snp_data_changed;

  assign snp_data_changed = Queue && data_presenting_q && data_sel != data_sel_q;
  assign snp_data_counted = snp_data_valid && !snp_data_ready && !u_arb.snp_data_locked;
  assign snp_data_wait_now = snp_data_changed ? '0 : snp_data_wait_q;

  // Requests held until granted, as in the pipeline. No side lock of the
  // line of a waiting read starts, because drains and scrubs keep off its set
  // and an AMO or SC yields, but the write half of an AMO or SC that was in
  // S2 when the read was offered may follow its lock there.
  logic     evict_side_locked_q;
  logic     snp_data_side_locked_q;
  logic     s2_rmw_evict_q;
  logic     s2_rmw_snp_data_q;
  logic     evict_waiting_q;
  set_idx_t evict_set_q;
  way_idx_t evict_way_q;
  logic     snp_data_waiting_q;
  set_idx_t snp_data_set_q;
  way_idx_t snp_data_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_outranked_q  <= 1'b0;
      evict_side_locked_q <= 1'b0;
      snp_data_side_locked_q <= 1'b0;
      s2_rmw_evict_q     <= 1'b0;
      s2_rmw_snp_data_q  <= 1'b0;
      evict_wait_q       <= '0;
      snp_data_wait_q    <= '0;
      evict_waiting_q    <= 1'b0;
      evict_set_q        <= '0;
      evict_way_q        <= '0;
      snp_data_waiting_q <= 1'b0;
      snp_data_set_q     <= '0;
      snp_data_way_q     <= '0;
    end else begin
      evict_outranked_q  <= evict_outranked;
      evict_side_locked_q <= evict_line_side_locked;
      snp_data_side_locked_q <= snp_data_line_side_locked;
      s2_rmw_evict_q     <= s2_rmw_q && s2_set_q == evict_set_i;
      s2_rmw_snp_data_q  <= s2_rmw_q && s2_set_q == snp_data_set;
      evict_waiting_q    <= evict_valid_i && !evict_ready;
      evict_set_q        <= evict_set_i;
      evict_way_q        <= evict_way_i;
      snp_data_waiting_q <= snp_data_valid && !snp_data_ready;
      snp_data_set_q     <= snp_data_set;
      snp_data_way_q     <= snp_data_way;
      if (!evict_valid_i || evict_ready || evict_outranked) begin
        evict_wait_q <= '0;
      end else if (evict_counted && evict_wait_q != '1) begin
        evict_wait_q <= evict_wait_q + 3'd1;
      end
      if (!snp_data_valid || snp_data_ready) begin
        snp_data_wait_q <= '0;
      end else if (snp_data_counted && snp_data_wait_now != '1) begin
        snp_data_wait_q <= snp_data_wait_now + 3'd1;
      end else begin
        snp_data_wait_q <= snp_data_wait_now;
      end
    end
  end


  // SNOOP TIMES
  // Per entry, the cycles from its transfer (one in the first cycle it asks
  // for its lookup), and from its transfer and from its lookup's issue
  // without the cycles that other snoops' lookups and data passes take. As
  // for the data read above, a cycle in which the data read offered waits for
  // a side word lock of its line counts in none of them, for every entry
  // still timed, since the read offered may be another snoop's that goes
  // ahead of this one.
  logic [SnoopEntries-1:0]      lookup_fire;
  logic [SnoopEntries-1:0]      data_fire;
  logic [SnoopEntries-1:0]      queue_line_locked;
  logic                         data_side_locked;
  logic [SnoopEntries-1:0][3:0] queue_age_q;
  logic [SnoopEntries-1:0][3:0] queue_own_age_q;  // other snoops' passes left out
  logic [SnoopEntries-1:0][3:0] queue_own_since_lookup_q;
  logic [SnoopEntries-1:0]      other_snoop_pass;

  always_comb begin
    data_side_locked = 1'b0;
    for (int unsigned slot = 0; slot < LockSlots; slot++) begin
      if (lock_valid[slot] && !lock_any_way[slot]) begin
        data_side_locked |= snp_data_valid && lock_set[slot] == snp_data_set
            && lock_way_i[slot] == snp_data_way;
      end
    end
    for (int i = 0; i < SnoopEntries; i++) begin
      lookup_fire[i] = snp_lookup_ready && lookup_sel == entry_idx_t'(i);
      data_fire[i] = snp_data_ready && data_sel == entry_idx_t'(i);
      queue_line_locked[i] = queue_state_q[i] inside {QLookup, QLookupBusy, QData}
          && data_side_locked;
      other_snoop_pass[i] = (snp_lookup_ready && lookup_sel != entry_idx_t'(i))
          || (snp_data_ready && data_sel != entry_idx_t'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_age_q              <= '0;
      queue_own_age_q          <= '0;
      queue_own_since_lookup_q <= '0;
    end else begin
      for (int i = 0; i < SnoopEntries; i++) begin
        if (snp_arrive_i && |queue_idle && alloc_idx == entry_idx_t'(i)) begin
          queue_age_q[i] <= 4'd1;
        end else if (queue_state_q[i] inside {QLookup, QLookupBusy, QData}
                     && !queue_line_locked[i] && queue_age_q[i] != '1) begin
          queue_age_q[i] <= queue_age_q[i] + 4'd1;
        end
        if (snp_arrive_i && |queue_idle && alloc_idx == entry_idx_t'(i)) begin
          queue_own_age_q[i] <= 4'd1;
        end else if (queue_state_q[i] inside {QLookup, QLookupBusy, QData}
                     && !queue_line_locked[i] && !other_snoop_pass[i]
                     && queue_own_age_q[i] != '1) begin
          queue_own_age_q[i] <= queue_own_age_q[i] + 4'd1;
        end
        if (lookup_fire[i]) begin
          queue_own_since_lookup_q[i] <= 4'd1;
        end else if (queue_state_q[i] inside {QLookupBusy, QData}
                     && !queue_line_locked[i] && !other_snoop_pass[i]
                     && queue_own_since_lookup_q[i] != '1) begin
          queue_own_since_lookup_q[i] <= queue_own_since_lookup_q[i] + 4'd1;
        end
      end
    end
  end

  // CORE SLOTS AT THE PORT
  // Ready in a cycle was decided in the cycle before, with that cycle's
  // write-half room. A cycle decided without room ends both counts, since
  // the room rule may hold the core off for as long as the queue is full.
  logic       room_q;
  logic [3:0] low_run_q;
  logic [3:0] debt_q;  // one for a low cycle, Share - 1 off for a core slot

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q    <= 1'b0;
      low_run_q <= '0;
      debt_q    <= '0;
    end else begin
      room_q <= rmw_core_room_i;
      if (!room_q || core_ready) begin
        low_run_q <= '0;
      end else if (low_run_q != '1) begin
        low_run_q <= low_run_q + 4'd1;
      end
      if (!room_q) begin
        debt_q <= '0;
      end else if (core_ready) begin
        debt_q <= 32'(debt_q) > Share - 1 ? debt_q - 4'(Share - 1) : '0;
      end else if (debt_q != '1) begin
        debt_q <= debt_q + 4'd1;
      end
    end
  end

  // DEFERRED TURNS
  // Cycles in a row in which a sweep or prefetch whose wait has run out is
  // given no turn
  logic       sweep_due;
  logic       sweep_turn;
  logic       pf_due;
  logic       pf_turn;
  logic [2:0] sweep_late_q;
  logic [2:0] pf_late_q;
  logic       sweep_kept_q;  // a due sweep got no turn in the cycle before
  logic       pf_kept_q;

  assign sweep_due  = u_arb.sweep_due;
  assign sweep_turn = u_arb.sweep_turn_d;
  assign pf_due     = u_arb.pf_due;
  assign pf_turn    = u_arb.pf_turn_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_late_q <= '0;
      pf_late_q    <= '0;
      sweep_kept_q <= 1'b0;
      pf_kept_q    <= 1'b0;
    end else begin
      sweep_kept_q <= sweep_due && !sweep_turn;
      pf_kept_q    <= pf_due && !pf_turn;
      if (!sweep_due || sweep_turn) begin
        sweep_late_q <= '0;
      end else if (sweep_late_q != '1) begin
        sweep_late_q <= sweep_late_q + 3'd1;
      end
      if (!pf_due || pf_turn) begin
        pf_late_q <= '0;
      end else if (pf_late_q != '1) begin
        pf_late_q <= pf_late_q + 3'd1;
      end
    end
  end

  // SNOOP HOLD-OFF
  // Ready that follows a snoop's transfer, a queued lookup or a lookup in S2
  // is low unless it is the core's forced slot.
  logic snoop_hold_q;
  logic forced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_hold_q <= 1'b0;
      forced_q     <= 1'b0;
    end else begin
      snoop_hold_q <= snp_arrive || snp_lookup_more || snp_lookup_s2;
      forced_q     <= u_arb.low_run_q == 2'd3;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(low_run_q) <= LowLimit);
      assert (32'(debt_q) <= LowLimit);
      assert (32'(sweep_late_q) <= SweepLate);
      assert (32'(pf_late_q) <= PrefetchLate);
      if (snoop_hold_q && !forced_q) assert (!core_ready);
      // An AMO or SC on a snooped set locks nothing unless a hold has the
      // line of every snoop of the set and its thread is named as held. A
      // snoop in its transfer cycle counts as held.
      if (core_accept && core_rmw_i) begin
        if (snp_arrive_i && snp_arrive_set_i == core_set_i && !core_held_i) assert (core_yield);
        for (int unsigned slot = 0; slot < SnpSlots; slot++) begin
          if (snp_set_valid[slot] && snp_set[slot] == core_set_i
              && (!snp_set_held[slot] || !core_held_i)) begin
            assert (core_yield);
          end
        end
      end
      // A deferred turn is not lost while its requester still asks
      if (sweep_kept_q && sweep_valid_i && !sweep_ready) assert (sweep_due);
      if (pf_kept_q && pf_valid_i && !pf_ready) assert (pf_due);
      LowRunReached : cover (32'(low_run_q) == LowLimit);
      SweepLateReached : cover (32'(sweep_late_q) == SweepLate);
      PrefetchLateReached : cover (32'(pf_late_q) == PrefetchLate);
    end
  end

  // An eviction read and a snoop data pass are served within their bounds
  if (Loop) begin : g_loop
    always_comb begin
      if (rst_ni) begin
        if (evict_waiting_q) begin
          assume (evict_valid_i && evict_set_i == evict_set_q && evict_way_i == evict_way_q);
          if (evict_line_side_locked) assume (evict_side_locked_q || s2_rmw_evict_q);
        end
        if (snp_data_waiting_q && !Queue) begin
          assume (snp_data_valid && snp_data_set == snp_data_set_q
                  && snp_data_way == snp_data_way_q);
        end
        if (snp_data_waiting_q && snp_data_valid && snp_data_set == snp_data_set_q
            && snp_data_way == snp_data_way_q && snp_data_line_side_locked) begin
          assume (snp_data_side_locked_q || s2_rmw_snp_data_q);
        end
        assert (!(evict_counted && 32'(evict_wait_q) >= EvictWait));
        EvictWaitReached : cover (evict_counted && 32'(evict_wait_q) == EvictWait - 1);
        // The table alone keeps the snoop passes that count against a data read
        if (Queue && SnoopCheck == 0) begin
          assert (!(snp_data_counted && !snp_data_changed && 32'(snp_data_wait_q) >= SnpDataWait));
          SnpDataWaitReached : cover (snp_data_counted && 32'(snp_data_wait_now) == SnpDataWait - 1);
        end
      end
    end
  end

  // Each snoop is looked up and a dirty line's data read issued within their
  // bounds. SnoopCheck 0 checks the first lookups and the wait of an offered
  // data read, 1 the data reads of dirty lines without the cycles of the
  // other snoop's passes, and 2 the data reads counting every cycle. A
  // lookup after an install is not timed, and a data read is timed only for
  // a snoop whose line no hold had since its transfer, since any other is a
  // snoop to a held line with the held line's bound.
  logic                    lookup_late;
  logic                    data_late;
  logic [SnoopEntries-1:0] data_timed;

  always_comb begin
    lookup_late = 1'b0;
    data_late = 1'b0;
    for (int i = 0; i < SnoopEntries; i++) begin
      data_timed[i] = data_first[i] && !installed_q[i];
      lookup_late |= lookup_fire[i] && !installed_q[i] && 32'(queue_age_q[i]) == LookupBy;
      data_late |= data_fire[i] && data_timed[i] && 32'(queue_age_q[i]) == DataByTotal;
    end
  end

  if (Queue) begin : g_queue
    always_comb begin
      if (rst_ni) begin
        if (snp_arrive_i) assume (home_credits_q != '0);
        if (lookup_s2_q && installed_q[lookup_s2_entry_q]) begin
          assume (!snp_install_i && (held_q[lookup_s2_entry_q] || !snp_dirty_i));
        end
        assert (!snp_arrive_i || |queue_idle);
        // The bound of 7 leaves out side word locks of the snooped lines,
        // since a write half queued at the transfer can hold a data read
        // back for longer. Counting those cycles out instead would leave room
        // for a third forced slot and a third snoop.
        if (SnoopCheck == 2) begin
          for (int unsigned slot = 0; slot < LockSlots; slot++) begin
            for (int i = 0; i < SnoopEntries; i++) begin
              if (lock_valid[slot] && !lock_any_way[slot]
                  && queue_state_q[i] inside {QLookup, QLookupBusy, QData}
                  && !held_seen_q[i] && !installed_q[i]) begin
                assume (lock_set[slot] != queue_set_q[i] || lock_way_i[slot] != queue_way_q[i]);
              end
            end
          end
        end
        for (int i = 0; i < SnoopEntries; i++) begin
          if (SnoopCheck == 0 && lookup_eligible[i] && !lookup_fire[i] && !installed_q[i]) begin
            assert (32'(queue_age_q[i]) < LookupBy);
          end
          if (data_timed[i] && !data_fire[i] && !queue_line_locked[i]) begin
            if (SnoopCheck == 2) assert (32'(queue_age_q[i]) < DataByTotal);
            if (SnoopCheck == 1 && !other_snoop_pass[i]) begin
              assert (32'(queue_own_since_lookup_q[i]) < DataAfterLookup);
              assert (32'(queue_own_age_q[i]) < DataByOwn);
            end
          end
        end
        LookupWaitReached : cover (lookup_late);
        DataWaitReached : cover (data_late);
      end
    end
  end
`endif

  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{
    core_accept,
    snp_lookup_ready,
    snp_data_ready,
    fill_ready,
    evict_ready,
    own_ready,
    sweep_ready,
    pf_ready,
    rmw_write_go,
    drain_go,
    scrub_go,
    main_op,
    side_op,
    side_in_main
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
