// Snoop table: lookup and data passes, waits, and the answers.
module mkl1_snoop_table
  import mkl1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Snoop link
    input  logic                         snp_in_valid_i,
    input  l2_snp_t                      snp_in_i,
    output logic    [CreditCntWidth-1:0] snp_in_free_o,

    // Pipeline passes and their results
    output logic         snp_lookup_valid_o,
    output snp_req_t     snp_lookup_o,
    input  logic         snp_lookup_ready_i,
    output logic         snp_data_valid_o,
    output snp_req_t     snp_data_o,
    input  logic         snp_data_ready_i,
    input  logic         snp_result_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // hit and old state are for the counters
    input  snp_result_t  snp_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_data_t   snp_line_data_i,
    input  line_poison_t snp_line_poison_i,
    input  logic         fill_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the line matters here
    input  fill_done_t   fill_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Thread control
    input  hold_entry_t [ HoldEntries-1:0] hold_i,
    output logic        [SnoopEntries-1:0] snp_wait_valid_o,
    output line_addr_t  [SnoopEntries-1:0] snp_wait_line_o,
    output logic        [SnoopEntries-1:0] snp_wait_held_o,   // a live hold has the entry's line

    // Write-back buffers
    output wbb_idx_t   wbb_query_idx_o,
    output line_addr_t wbb_query_line_o,
    input  logic       wbb_can_give_i,
    output logic       wbb_take_valid_o,
    output logic       wbb_release_valid_o,
    output wbb_idx_t   wbb_release_idx_o,

    // Response sender
    output logic    srsp_valid_o,
    output l1_rsp_t srsp_o,
    input  logic    srsp_ready_i,

    // Data sender
    input  logic         [SnoopIdxWidth-1:0] sdat_entry_i,
    input  logic                             sdat_beat_i,
    output logic                             sdat_from_wbb_o,
    output wbb_idx_t                         sdat_wbb_o,
    output line_addr_t                       sdat_line_o,
    output beat_data_t                       sdat_data_o,
    output beat_poison_t                     sdat_poison_o,
    input  logic                             sdat_done_valid_i
);

  `include "mkl1_assert.svh"

  typedef logic [SnoopIdxWidth-1:0] entry_idx_t;
  typedef logic [SnoopEntries-1:0] entry_mask_t;

  typedef enum logic [3:0] {
    SnpIdle,
    SnpLookup,       // waits for its lookup pass
    SnpLookupBusy,
    SnpWaitInstall,  // fill data received, line not yet installed
    SnpSettle,       // one cycle for the fill hold to start
    SnpWaitHold,     // the line is held; data pass once the hold ends
    SnpData,         // waits for its data pass
    SnpDataBusy,
    SnpAnswer        // answer decided, response and data going out
  } snp_state_e;

  snp_state_e [SnoopEntries-1:0] state_d, state_q;
  l2_snp_op_e [SnoopEntries-1:0] op_q;
  line_addr_t [SnoopEntries-1:0] line_q;
  way_idx_t [SnoopEntries-1:0] way_d, way_q;
  mesi_e [SnoopEntries-1:0] final_d, final_q;
  entry_mask_t follows_d, follows_q;  // data beats follow the response
  entry_mask_t dirty_d, dirty_q;
  entry_mask_t from_wbb_d, from_wbb_q;
  wbb_idx_t [SnoopEntries-1:0] wbb_d, wbb_q;
  entry_mask_t rsp_sent_d, rsp_sent_q;
  entry_mask_t dat_sent_d, dat_sent_q;
  line_data_t   [SnoopEntries-1:0] data_q;
  line_poison_t [SnoopEntries-1:0] poison_q;

  // older_q[i][j]: entry i arrived before entry j
  entry_mask_t  [SnoopEntries-1:0] older_q;

  function automatic entry_mask_t oldest(entry_mask_t eligible,
                                         entry_mask_t [SnoopEntries-1:0] older);
    entry_mask_t pick;
    pick = '0;
    for (int i = 0; i < SnoopEntries; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < SnoopEntries; j++) begin
        if (eligible[j] && older[j][i]) beaten = 1'b1;
      end
      pick[i] = eligible[i] && !beaten;
    end
    return pick;
  endfunction

  function automatic entry_idx_t encode(entry_mask_t mask);
    entry_idx_t idx;
    idx = '0;
    for (int i = 0; i < SnoopEntries; i++) begin
      if (mask[i]) idx = entry_idx_t'(i);
    end
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // ALLOCATION
  // ---------------------------------------------------------------------------
  entry_mask_t valid;
  entry_mask_t idle;
  logic        alloc_found;
  entry_idx_t  alloc_idx;

  always_comb begin
    for (int i = 0; i < SnoopEntries; i++) begin
      valid[i] = state_q[i] != SnpIdle;
      idle[i]  = !valid[i];
    end
    alloc_found = |idle;
    alloc_idx   = '0;
    for (int i = SnoopEntries - 1; i >= 0; i--) begin
      if (idle[i]) alloc_idx = entry_idx_t'(i);
    end
  end

  assign snp_in_free_o = CreditCntWidth'($countones(idle));

  // ---------------------------------------------------------------------------
  // HOLDS
  // ---------------------------------------------------------------------------
  entry_mask_t held;

  always_comb begin
    for (int i = 0; i < SnoopEntries; i++) begin
      held[i] = 1'b0;
      for (int k = 0; k < HoldEntries; k++) begin
        if (hold_i[k].valid && hold_i[k].line == line_q[i]) held[i] = 1'b1;
      end
    end
  end

  // Waiting snoops keep new holds off their lines, except while a fill of
  // the line is installed, whose hold must start.
  always_comb begin
    for (int i = 0; i < SnoopEntries; i++) begin
      snp_wait_valid_o[i] = state_q[i] inside {SnpLookup, SnpLookupBusy, SnpWaitHold, SnpData,
                                               SnpDataBusy};
      snp_wait_line_o[i] = line_q[i];
      snp_wait_held_o[i] = held[i];
    end
  end

  // ---------------------------------------------------------------------------
  // PASS REQUESTS
  // ---------------------------------------------------------------------------
  // The pipeline's data pass does not look at holds, and a held dirty line
  // comes back from its lookup as SnpActNeedData, so the data pass waits here.
  // Data passes that a lookup asked for go before those whose hold has
  // ended, oldest first in each class, and one of the first class takes the
  // place of an offered pass of the second. A held line has twice a dirty
  // line's time, so its data is the one that waits. An entry whose line has
  // been held at any time since its transfer is a snoop of a held line, even
  // when its lookup came back as SnpData, so the entry remembers the hold.
  entry_mask_t lookup_eligible, data_eligible;
  entry_mask_t data_asked, data_after_hold;
  entry_mask_t met_hold_d, met_hold_q;
  entry_mask_t lookup_pick, data_pick;
  logic lookup_presenting_q, data_presenting_q;
  entry_idx_t lookup_sel_q, data_sel_q;
  entry_idx_t lookup_sel, data_sel;
  logic data_keep;
  logic lookup_fire, data_fire;

  always_comb begin
    for (int i = 0; i < SnoopEntries; i++) begin
      lookup_eligible[i] = state_q[i] == SnpLookup;
      met_hold_d[i]      = !(snp_in_valid_i && alloc_found && alloc_idx == entry_idx_t'(i))
          && (met_hold_q[i] || (valid[i] && held[i]));
      data_asked[i]      = state_q[i] == SnpData && !held[i] && !met_hold_q[i];
      data_after_hold[i] = (state_q[i] == SnpWaitHold || (state_q[i] == SnpData && met_hold_q[i]))
          && !held[i];
    end
    data_eligible = data_asked | data_after_hold;
    lookup_pick = oldest(lookup_eligible, older_q);
    data_pick = (data_asked != '0) ? oldest(data_asked, older_q) : oldest(data_after_hold, older_q);
  end

  assign data_keep = data_presenting_q && (data_asked[data_sel_q] || data_asked == '0);
  assign lookup_sel = lookup_presenting_q ? lookup_sel_q : encode(lookup_pick);
  assign data_sel = data_keep ? data_sel_q : encode(data_pick);
  assign snp_lookup_valid_o = lookup_presenting_q || (|lookup_eligible);
  assign snp_data_valid_o = data_presenting_q || (|data_eligible);
  assign lookup_fire = snp_lookup_valid_o && snp_lookup_ready_i;
  assign data_fire = snp_data_valid_o && snp_data_ready_i;

  always_comb begin
    snp_lookup_o.entry = lookup_sel;
    snp_lookup_o.op    = op_q[lookup_sel];
    snp_lookup_o.line  = line_q[lookup_sel];
    snp_lookup_o.way   = '0;
    snp_data_o.entry   = data_sel;
    snp_data_o.op      = op_q[data_sel];
    snp_data_o.line    = line_q[data_sel];
    snp_data_o.way     = way_q[data_sel];
  end

  // ---------------------------------------------------------------------------
  // ANSWERS
  // ---------------------------------------------------------------------------
  entry_mask_t rsp_eligible, rsp_pick;
  entry_idx_t rsp_sel;
  entry_idx_t result_entry;

  always_comb begin
    for (int i = 0; i < SnoopEntries; i++) begin
      rsp_eligible[i] = state_q[i] == SnpAnswer && !rsp_sent_q[i];
    end
    rsp_pick = oldest(rsp_eligible, older_q);
    rsp_sel  = encode(rsp_pick);
  end

  assign srsp_valid_o = |rsp_eligible;

  always_comb begin
    srsp_o              = '0;
    srsp_o.op           = L1RspSnpResp;
    srsp_o.line         = line_q[rsp_sel];
    srsp_o.txn          = txn_id_t'(rsp_sel);
    srsp_o.final_state  = final_q[rsp_sel];
    srsp_o.data_follows = follows_q[rsp_sel];
    srsp_o.dirty        = dirty_q[rsp_sel];
  end

  // A line that has left the array is answered by its write-back buffer, once
  assign result_entry = snp_result_i.entry;
  assign wbb_query_idx_o = snp_result_i.wbb;
  assign wbb_query_line_o = line_q[result_entry];
  assign wbb_take_valid_o = snp_result_valid_i && snp_result_i.action == SnpActFromWbb
                            && wbb_can_give_i;

  // Data sender view of one entry
  assign sdat_from_wbb_o = from_wbb_q[sdat_entry_i];
  assign sdat_wbb_o = wbb_q[sdat_entry_i];
  assign sdat_line_o = line_q[sdat_entry_i];
  assign sdat_data_o     = sdat_beat_i ? data_q[sdat_entry_i][BeatWidth+:BeatWidth]
                                       : data_q[sdat_entry_i][0+:BeatWidth];
  assign sdat_poison_o   = sdat_beat_i ? poison_q[sdat_entry_i][WordsPerBeat+:WordsPerBeat]
                                       : poison_q[sdat_entry_i][0+:WordsPerBeat];

  assign wbb_release_valid_o = sdat_done_valid_i && from_wbb_q[sdat_entry_i];
  assign wbb_release_idx_o = wbb_q[sdat_entry_i];

  // ---------------------------------------------------------------------------
  // ENTRY STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d    = state_q;
    way_d      = way_q;
    final_d    = final_q;
    follows_d  = follows_q;
    dirty_d    = dirty_q;
    from_wbb_d = from_wbb_q;
    wbb_d      = wbb_q;
    rsp_sent_d = rsp_sent_q;
    dat_sent_d = dat_sent_q;

    if (snp_in_valid_i && alloc_found) begin
      state_d[alloc_idx]    = SnpLookup;
      follows_d[alloc_idx]  = 1'b0;
      dirty_d[alloc_idx]    = 1'b0;
      from_wbb_d[alloc_idx] = 1'b0;
      rsp_sent_d[alloc_idx] = 1'b0;
      dat_sent_d[alloc_idx] = 1'b0;
    end

    if (lookup_fire) state_d[lookup_sel] = SnpLookupBusy;
    if (data_fire) state_d[data_sel] = SnpDataBusy;

    for (int i = 0; i < SnoopEntries; i++) begin
      if (state_q[i] == SnpSettle) state_d[i] = SnpLookup;
      if (state_q[i] == SnpWaitInstall && fill_done_valid_i && fill_done_i.line == line_q[i]) begin
        state_d[i] = SnpSettle;
      end
    end

    // Pass results
    if (snp_result_valid_i) begin
      unique case (snp_result_i.action)
        SnpActAnswered: begin
          state_d[result_entry]   = SnpAnswer;
          final_d[result_entry]   = snp_result_i.final_state;
          follows_d[result_entry] = snp_result_i.data_pass && snp_result_i.dirty;
          dirty_d[result_entry]   = snp_result_i.data_pass && snp_result_i.dirty;
        end
        SnpActFromWbb: begin
          state_d[result_entry]    = SnpAnswer;
          final_d[result_entry]    = MesiI;
          follows_d[result_entry]  = wbb_can_give_i;
          dirty_d[result_entry]    = wbb_can_give_i;
          from_wbb_d[result_entry] = wbb_can_give_i;
          wbb_d[result_entry]      = snp_result_i.wbb;
        end
        SnpActNeedData: begin
          state_d[result_entry] = SnpData;
          way_d[result_entry]   = snp_result_i.way;
        end
        SnpActWaitHold: begin
          state_d[result_entry] = SnpWaitHold;
          way_d[result_entry]   = snp_result_i.way;
        end
        SnpActWaitInstall: begin
          state_d[result_entry] = SnpWaitInstall;
        end
        default: ;
      endcase
    end

    // Answer going out
    if (srsp_valid_o && srsp_ready_i) rsp_sent_d[rsp_sel] = 1'b1;
    if (sdat_done_valid_i) dat_sent_d[sdat_entry_i] = 1'b1;

    for (int i = 0; i < SnoopEntries; i++) begin
      if (state_q[i] == SnpAnswer && rsp_sent_d[i] && (!follows_q[i] || dat_sent_d[i])) begin
        state_d[i] = SnpIdle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= {SnoopEntries{SnpIdle}};
      op_q                <= {SnoopEntries{SnpShared}};
      line_q              <= '0;
      way_q               <= '0;
      final_q             <= {SnoopEntries{MesiI}};
      follows_q           <= '0;
      dirty_q             <= '0;
      from_wbb_q          <= '0;
      wbb_q               <= '0;
      rsp_sent_q          <= '0;
      dat_sent_q          <= '0;
      older_q             <= '0;
      lookup_presenting_q <= 1'b0;
      lookup_sel_q        <= '0;
      met_hold_q          <= '0;
      data_presenting_q   <= 1'b0;
      data_sel_q          <= '0;
    end else begin
      state_q             <= state_d;
      way_q               <= way_d;
      final_q             <= final_d;
      follows_q           <= follows_d;
      dirty_q             <= dirty_d;
      from_wbb_q          <= from_wbb_d;
      wbb_q               <= wbb_d;
      rsp_sent_q          <= rsp_sent_d;
      dat_sent_q          <= dat_sent_d;
      lookup_presenting_q <= snp_lookup_valid_o && !snp_lookup_ready_i;
      met_hold_q          <= met_hold_d;
      lookup_sel_q        <= lookup_sel;
      data_presenting_q   <= snp_data_valid_o && !snp_data_ready_i;
      data_sel_q          <= data_sel;
      if (snp_in_valid_i && alloc_found) begin
        op_q[alloc_idx]   <= snp_in_i.op;
        line_q[alloc_idx] <= snp_in_i.line;
        for (int j = 0; j < SnoopEntries; j++) begin
          older_q[j][alloc_idx] <= valid[j];
          older_q[alloc_idx][j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_result_valid_i && snp_result_i.action == SnpActAnswered && snp_result_i.data_pass
        && snp_result_i.dirty) begin
      data_q[result_entry]   <= snp_line_data_i;
      poison_q[result_entry] <= snp_line_poison_i;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic line_busy;

  always_comb begin
    line_busy = 1'b0;
    for (int i = 0; i < SnoopEntries; i++) begin
      if (valid[i] && line_q[i] == snp_in_i.line) line_busy = 1'b1;
    end
  end

  `MKL1_ASSERT(SnoopHasEntry, snp_in_valid_i |-> alloc_found)
  `MKL1_ASSERT(
      ResultExpected,
      snp_result_valid_i |-> state_q[result_entry] == (snp_result_i.data_pass ? SnpDataBusy : SnpLookupBusy))
  `MKL1_ASSERT(
      LookupAnswersClean,
      snp_result_valid_i && !snp_result_i.data_pass && snp_result_i.action == SnpActAnswered |-> !snp_result_i.dirty)
  `MKL1_ASSERT(
      FinalStateLegal,
      snp_result_valid_i && snp_result_i.action == SnpActAnswered |-> snp_result_i.final_state == MesiI || (snp_result_i.final_state == MesiS && op_q[result_entry] == SnpShared))
  `MKL1_ASSERT(LookupHeldSteady,
               snp_lookup_valid_o && !snp_lookup_ready_i |=> snp_lookup_valid_o && $stable
               (snp_lookup_o))
  logic data_sel_after_hold;

  assign data_sel_after_hold = data_after_hold[data_sel];

  `MKL1_ASSERT(
      DataHeldSteady,
      snp_data_valid_o && !snp_data_ready_i |=> snp_data_valid_o && ($stable(snp_data_o) || ($past(data_sel_after_hold) && data_asked[data_sel])))
  `MKL1_ASSERT(SnoopDataClassOrder, snp_data_valid_o && data_asked != '0 |-> data_asked[data_sel])
  `MKL1_ASSERT(
      DataDoneExpected,
      sdat_done_valid_i |-> state_q[sdat_entry_i] == SnpAnswer && follows_q[sdat_entry_i] && !dat_sent_q[sdat_entry_i])
  `MKL1_ASSERT(OneSnoopPerLine, snp_in_valid_i |-> !line_busy)
  `MKL1_ASSERT_ONEHOT0(RspOnePick, rsp_pick)

endmodule
