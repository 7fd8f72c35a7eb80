// Block-level properties of the cache, bound into mkl1_top for the proofs and the testbench.
`include "mkl1_assert.svh"

module mkl1_props
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter bit EnablePrefetch = 1'b1,
    parameter int unsigned PrefetchAge = PrefetchAgeCycles,
    localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1,
    localparam int unsigned TagWidth = LineAddrWidth - SetBits
) (
    input logic clk_i,
    input logic rst_ni, // internal reset, after the synchronizer

    // Core
    input logic                       core_req_valid_i,
    input logic                       core_req_ready_i,
    input core_req_t                  core_req_i,
    input logic                       core_rsp_valid_i,
    input core_rsp_t                  core_rsp_i,
    input logic      [NumThreads-1:0] core_wake_i,

    // Link wires as the L2 side sees them
    input logic l2_req_valid_i,
    input logic l2_req_credit_i,
    input logic l1_rsp_valid_i,
    input logic l1_rsp_credit_i,
    input logic l1_dat_valid_i,
    input logic l1_dat_credit_i,
    input logic l2_rsp_valid_i,
    input logic l2_rsp_credit_i,
    input logic l2_dat_valid_i,
    input logic l2_dat_credit_i,
    input logic l2_snp_valid_i,
    input logic l2_snp_credit_i,

    // Link messages, for the home's view of one line
    input l2_req_t l2_req_i,
    input l2_rsp_t l2_rsp_i,
    input l2_dat_t l2_dat_i,
    input l1_rsp_t l1_rsp_i,
    input l1_dat_t l1_dat_i,

    // Credit counters inside the links
    input logic [CreditCntWidth-1:0] req_credit_i,
    input logic [CreditCntWidth-1:0] l1_rsp_credit_count_i,
    input logic [CreditCntWidth-1:0] l1_dat_credit_count_i,
    input logic [CreditCntWidth-1:0] rsp_granted_i,
    input logic [CreditCntWidth-1:0] dat_granted_i,
    input logic [CreditCntWidth-1:0] snp_granted_i,
    input logic [CreditCntWidth-1:0] rsp_free_i,
    input logic [CreditCntWidth-1:0] dat_free_i,
    input logic [CreditCntWidth-1:0] snp_free_i,

    // Line state and MSHRs
    input line_state_t [ MaxWays-1:0] line_state_i[NumSets],
    input mshr_info_t  [MaxMshrs-1:0] mshr_info_i
);

  // ---------------------------------------------------------------------------
  // CREDITS AS THE L2 SIDE COUNTS THEM
  // ---------------------------------------------------------------------------
  // Outbound links: credits the home has returned and not yet seen used.
  // Inbound links: credits the home holds. Both are zero in reset, as on the
  // home's side.
  typedef logic [CreditCntWidth:0] count_t;

  count_t home_req_q, home_rsp_q, home_dat_q;
  count_t home_held_rsp_q, home_held_dat_q, home_held_snp_q;

  function automatic count_t step(count_t count, logic up, logic down);
    return count + count_t'(up) - count_t'(down);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_req_q      <= '0;
      home_rsp_q      <= '0;
      home_dat_q      <= '0;
      home_held_rsp_q <= '0;
      home_held_dat_q <= '0;
      home_held_snp_q <= '0;
    end else begin
      home_req_q      <= step(home_req_q, l2_req_credit_i, l2_req_valid_i);
      home_rsp_q      <= step(home_rsp_q, l1_rsp_credit_i, l1_rsp_valid_i);
      home_dat_q      <= step(home_dat_q, l1_dat_credit_i, l1_dat_valid_i);
      home_held_rsp_q <= step(home_held_rsp_q, l2_rsp_credit_i, l2_rsp_valid_i);
      home_held_dat_q <= step(home_held_dat_q, l2_dat_credit_i, l2_dat_valid_i);
      home_held_snp_q <= step(home_held_snp_q, l2_snp_credit_i, l2_snp_valid_i);
    end
  end

  // Outbound: the counter and the message on the wire add up to what the home
  // has handed out, so no credit is lost or made up.
  logic req_credits_kept, rsp_credits_kept, dat_credits_kept;
  assign req_credits_kept = count_t'(req_credit_i) + count_t'(l2_req_valid_i) == home_req_q;
  assign rsp_credits_kept = count_t'(l1_rsp_credit_count_i) + count_t'(l1_rsp_valid_i) == home_rsp_q;
  assign dat_credits_kept = count_t'(l1_dat_credit_count_i) + count_t'(l1_dat_valid_i) == home_dat_q;

  // Inbound: the home's credits and the pulse on the wire add up to what the
  // receiver has granted, which stays within its buffer.
  logic rsp_credits_match, dat_credits_match, snp_credits_match;
  logic rsp_within, dat_within, snp_within;
  assign rsp_credits_match = home_held_rsp_q + count_t'(l2_rsp_credit_i) == count_t'(rsp_granted_i);
  assign dat_credits_match = home_held_dat_q + count_t'(l2_dat_credit_i) == count_t'(dat_granted_i);
  assign snp_credits_match = home_held_snp_q + count_t'(l2_snp_credit_i) == count_t'(snp_granted_i);
  assign rsp_within = rsp_granted_i <= rsp_free_i && rsp_free_i <= CreditCntWidth'(L2RspCredits);
  assign dat_within = dat_granted_i <= dat_free_i && dat_free_i <= CreditCntWidth'(L2DatCredits);
  assign snp_within = snp_granted_i <= snp_free_i && snp_free_i <= CreditCntWidth'(L2SnpCredits);

  // ---------------------------------------------------------------------------
  // LINES AND MSHRS
  // ---------------------------------------------------------------------------
  // The tag RAMs are reached upward from the bound instance, because a bind
  // cannot connect a port per generated way. This needs the behavioural RAM
  // model, not the macros.
  logic [TagWidth-1:0] tag_i[NumSets][NumWays];
  logic tag_parity_ok[NumSets][NumWays];

  for (genvar way = 0; way < NumWays; way++) begin : g_tag
    for (genvar set = 0; set < NumSets; set++) begin : g_set
      assign tag_i[set][way] = u_pipe.u_tags.g_way[way].g_used.u_ram.g_flops.mem_q[set][TagWidth-1:0];
      assign tag_parity_ok[set][way] = !(^u_pipe.u_tags.g_way[way].g_used.u_ram.g_flops.mem_q[set]);
    end
  end

  function automatic logic [TagWidth-1:0] tag_of(line_addr_t line);
    return line[LineAddrWidth-1:SetBits];
  endfunction

  function automatic int unsigned set_of(line_addr_t line);
    return int'(line[SetBits-1:0]) & (NumSets - 1);
  endfunction

  function automatic logic present(int unsigned set, int unsigned way);
    return line_state_i[set][way].mesi != MesiI;
  endfunction

  // Lines held by the ways
  // A way whose tag fails parity never hits, so it holds no line until a
  // lookup drops it. Under an upgrade it keeps the MSHR's line until the tag
  // is rewritten.
  logic upgrading[NumSets][NumWays];
  logic [TagWidth-1:0] upgrade_tag[NumSets][NumWays];
  logic line_valid[NumSets][NumWays];
  logic [TagWidth-1:0] line_tag[NumSets][NumWays];

  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        upgrading[set][way]   = 1'b0;
        upgrade_tag[set][way] = '0;
      end
    end
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_info_i[mshr].valid && mshr_info_i[mshr].state inside {MshrSmA, MshrFillPending} &&
          int'(mshr_info_i[mshr].way) < NumWays) begin
        upgrading[set_of(mshr_info_i[mshr].line)][mshr_info_i[mshr].way]   = 1'b1;
        upgrade_tag[set_of(mshr_info_i[mshr].line)][mshr_info_i[mshr].way] = tag_of(mshr_info_i[mshr].line);
      end
    end
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        line_valid[set][way] = present(set, way) && (tag_parity_ok[set][way] || upgrading[set][way]);
        line_tag[set][way]   = tag_parity_ok[set][way] ? tag_i[set][way] : upgrade_tag[set][way];
      end
    end
  end

  function automatic logic holds_tag(int unsigned set, int unsigned way, logic [TagWidth-1:0] tag);
    return line_valid[set][way] && line_tag[set][way] == tag;
  endfunction

  // Two valid ways of a set never hold one tag
  logic two_ways_valid;

  always_comb begin
    two_ways_valid = 1'b0;
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        for (int unsigned other = way + 1; other < NumWays; other++) begin
          if (line_valid[set][way] && holds_tag(set, other, line_tag[set][way])) begin
            two_ways_valid = 1'b1;
          end
        end
      end
    end
  end

  // A line under an MSHR is valid in no way but the MSHR's own
  logic pending_elsewhere;

  always_comb begin
    pending_elsewhere = 1'b0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        if (mshr_info_i[mshr].valid && way_idx_t'(way) != mshr_info_i[mshr].way &&
            holds_tag(set_of(mshr_info_i[mshr].line), way, tag_of(mshr_info_i[mshr].line))) begin
          pending_elsewhere = 1'b1;
        end
      end
    end
  end

  // No two MSHRs hold one line
  logic mshr_twice;

  always_comb begin
    mshr_twice = 1'b0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      for (int unsigned other = mshr + 1; other < NumMshrs; other++) begin
        if (mshr_info_i[mshr].valid && mshr_info_i[other].valid &&
            mshr_info_i[mshr].line == mshr_info_i[other].line) begin
          mshr_twice = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ONE WRITER OR SEVERAL READERS
  // ---------------------------------------------------------------------------
  // The home's view of one watched line: the state it has granted this cache
  // and not yet taken back by a snoop answer or a write-back. A peer may hold
  // whatever the home has not granted here, so the cache must never hold more.
  // The watch takes the line of the next ReadShared or ReadUnique while idle,
  // when the cache holds no copy, and ends once the view is back to I with no
  // request open and no dirty copy held. A WriteBack or a snoop answer takes
  // the grant back before its data leaves, so the watch must outlive the
  // grant for the dirty-data checks to follow the data to the link.
  logic watch_q, watch_open_q;
  line_addr_t                watch_line_q;
  mesi_e                     granted_q;
  line_addr_t [MaxMshrs-1:0] txn_line_q;
  logic watch_d, watch_open_d;
  logic  dirty_held;
  mesi_e granted_d;
  mshr_idx_t req_mshr, rsp_mshr, dat_mshr;
  logic req_reads, dat_watched, comp_watched;

  assign req_mshr = mshr_idx_t'(l2_req_i.txn[MshrIdxWidth-1:0]);
  assign rsp_mshr = mshr_idx_t'(l2_rsp_i.txn[MshrIdxWidth-1:0]);
  assign dat_mshr = mshr_idx_t'(l2_dat_i.txn[MshrIdxWidth-1:0]);
  assign req_reads = l2_req_valid_i && l2_req_i.op inside {ReqReadShared, ReqReadUnique};
  assign dat_watched = l2_dat_valid_i && l2_dat_i.beat && !l2_dat_i.txn[TxnWbbBit] &&
      txn_line_q[dat_mshr] == watch_line_q;
  assign comp_watched = l2_rsp_valid_i && l2_rsp_i.op == RspComp && !l2_rsp_i.txn[TxnWbbBit] &&
      txn_line_q[rsp_mshr] == watch_line_q;

  always_comb begin
    watch_d      = watch_q;
    watch_open_d = watch_open_q;
    granted_d    = granted_q;
    if (watch_q) begin
      if (dat_watched) begin
        granted_d    = l2_dat_i.grant;
        watch_open_d = 1'b0;
      end
      if (comp_watched) begin
        granted_d    = MesiM;
        watch_open_d = 1'b0;
      end
      if (l1_rsp_valid_i && l1_rsp_i.op == L1RspSnpResp && l1_rsp_i.line == watch_line_q) begin
        granted_d = (l1_rsp_i.final_state == MesiS && granted_q != MesiI) ? MesiS : MesiI;
      end
      if (l2_req_valid_i && l2_req_i.line == watch_line_q) begin
        if (l2_req_i.op == ReqWriteBack) granted_d = MesiI;
        if (l2_req_i.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique}) watch_open_d = 1'b1;
      end
      if (granted_d == MesiI && !watch_open_d && !dirty_held) watch_d = 1'b0;
    end else if (req_reads) begin
      watch_d      = 1'b1;
      watch_open_d = 1'b1;
      granted_d    = MesiI;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= 1'b0;
      watch_open_q <= 1'b0;
      watch_line_q <= '0;
      granted_q    <= MesiI;
      txn_line_q   <= '0;
    end else begin
      watch_q      <= watch_d;
      watch_open_q <= watch_open_d;
      granted_q    <= granted_d;
      if (!watch_q && req_reads) watch_line_q <= l2_req_i.line;
      if (l2_req_valid_i && !l2_req_i.txn[TxnWbbBit]) txn_line_q[req_mshr] <= l2_req_i.line;
    end
  end

  logic beyond_grant;

  always_comb begin
    beyond_grant = 1'b0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (watch_q && holds_tag(set_of(watch_line_q), way, tag_of(watch_line_q))) begin
        if (granted_q == MesiI) beyond_grant = 1'b1;
        if (line_state_i[set_of(
                watch_line_q
            )][way].mesi inside {MesiE, MesiM} && !(granted_q inside {MesiE, MesiM})) begin
          beyond_grant = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTCOMES
  // ---------------------------------------------------------------------------
  localparam int unsigned OutcomeDelay = 3;

  logic       [OutcomeDelay-1:0] taken_q;
  thread_id_t [OutcomeDelay-1:0] taken_thread_q;
  logic                          outcome_on_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q        <= '0;
      taken_thread_q <= '0;
    end else begin
      taken_q        <= {taken_q[OutcomeDelay-2:0], core_req_valid_i && core_req_ready_i};
      taken_thread_q <= {taken_thread_q[OutcomeDelay-2:0], core_req_i.thread};
    end
  end

  // A park, or a replay that is not itself bound by this rule, stops its
  // thread: every request of the thread taken from the cycle after the stopped
  // request up to and including the cycle of its outcome must replay. Such a
  // following replay stops nothing. The core re-issues a replayed request from
  // the cycle after its outcome and a parked one from the cycle after its
  // wake, so a stopping replay and a wake start a new program order (epoch):
  // requests of a later epoch are older than those still in flight from an
  // earlier one, and only requests of the stopped request's epoch are held to
  // the rule.
  typedef logic [2:0] epoch_t;

  epoch_t [  MaxThreads-1:0]                   epoch_q;
  epoch_t [OutcomeDelay-1:0]                   taken_epoch_q;
  logic   [OutcomeDelay-1:0]                   taken_stopped_q;
  logic   [  MaxThreads-1:0][OutcomeDelay-1:0] stopped_q;
  epoch_t [  MaxThreads-1:0][OutcomeDelay-1:0] stopped_epoch_q;
  logic   [  MaxThreads-1:0]                   stopping;
  logic   [  MaxThreads-1:0]                   new_epoch;
  logic                                        order_bound;  // the outcome must be a replay
  logic                                        order_kept;
  logic                                        doomed_q;  // the pass shown now was doomed in S2
  logic                                        doom_bound;

  always_comb begin
    for (int unsigned thread = 0; thread < MaxThreads; thread++) begin
      stopping[thread] = core_rsp_valid_i && core_rsp_i.outcome != OutComplete &&
          core_rsp_i.thread == thread_id_t'(thread) && !order_bound;
      new_epoch[thread] = stopping[thread] && core_rsp_i.outcome == OutReplay;
      if (thread < NumThreads && core_wake_i[thread]) new_epoch[thread] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q         <= '0;
      taken_epoch_q   <= '0;
      taken_stopped_q <= '0;
      stopped_q       <= '0;
      stopped_epoch_q <= '0;
    end else begin
      taken_epoch_q <= {taken_epoch_q[OutcomeDelay-2:0], epoch_q[core_req_i.thread]};
      taken_stopped_q <= {
        taken_stopped_q[OutcomeDelay-2:0],
        core_req_valid_i && core_req_ready_i && stopping[core_req_i.thread]
      };
      for (int unsigned thread = 0; thread < MaxThreads; thread++) begin
        if (new_epoch[thread]) epoch_q[thread] <= epoch_q[thread] + 1'b1;
        stopped_q[thread] <= {stopped_q[thread][OutcomeDelay-2:0], stopping[thread]};
        stopped_epoch_q[thread] <= {
          stopped_epoch_q[thread][OutcomeDelay-2:0], taken_epoch_q[OutcomeDelay-1]
        };
      end
    end
  end

  always_comb begin
    order_bound = core_rsp_valid_i && taken_stopped_q[OutcomeDelay-1];
    for (int unsigned age = 0; age < OutcomeDelay; age++) begin
      if (core_rsp_valid_i && stopped_q[core_rsp_i.thread][age] &&
          stopped_epoch_q[core_rsp_i.thread][age] == taken_epoch_q[OutcomeDelay-1]) begin
        order_bound = 1'b1;
      end
    end
  end

  assign order_kept = !order_bound || core_rsp_i.outcome == OutReplay;

  // The pipeline dooms a pass only where the rule binds it, so a re-issue at
  // the earliest cycle is never replayed by a following replay.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doomed_q <= 1'b0;
    end else begin
      doomed_q <= u_pipe.s2_q.kind == MainCore && u_pipe.s2_doomed_q;
    end
  end

  assign doom_bound = !doomed_q || order_bound;

  assign outcome_on_time = core_rsp_valid_i == taken_q[OutcomeDelay-1] &&
      (!core_rsp_valid_i || core_rsp_i.thread == taken_thread_q[OutcomeDelay-1]);

  // ---------------------------------------------------------------------------
  // DIRTY DATA OF THE WATCHED LINE
  // ---------------------------------------------------------------------------
  // The dirty copy of the watched line may sit in the array (M and not
  // copied by a WriteClean since its last write), in a write-back buffer
  // that has loaded the line and owes its data beats (a buffer before that
  // holds nothing, and is dropped when a snoop has taken the line first), or
  // in a snoop table entry
  // whose answer carries data. Every copy leaves only with its data on the
  // L1-to-L2 data link, so once a holder exists, a cycle without any holder
  // must follow the last data beat of the line.
  localparam int unsigned SnpAnswerState = 8;  // SnpAnswer in the snoop table's encoding
  localparam int unsigned WbLoadedState = 3;  // WbLoaded in the write-back buffers' encoding

  logic array_dirty, array_dirty_settled;
  logic [MaxWbb-1:0] wbb_owes, wbb_loaded;
  logic snoop_owes;
  logic dirty_left;
  logic dirty_held_q, dirty_left_q;
  logic dirty_twice;

  always_comb begin
    array_dirty = 1'b0;
    array_dirty_settled = 1'b0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (watch_q && line_state_i[set_of(watch_line_q)][way].mesi == MesiM &&
          !line_state_i[set_of(watch_line_q)][way].clean_pending &&
          tag_i[set_of(watch_line_q)][way] == tag_of(watch_line_q)) begin
        array_dirty = 1'b1;
        if (!line_state_i[set_of(watch_line_q)][way].evicting) array_dirty_settled = 1'b1;
      end
    end
    for (int unsigned buffer = 0; buffer < MaxWbb; buffer++) begin
      wbb_owes[buffer] = watch_q &&
          int'(u_coherence.u_fill_evict.wb_state_q[buffer]) == WbLoadedState &&
          u_coherence.u_fill_evict.wb_line_q[buffer] == watch_line_q &&
          !u_coherence.u_fill_evict.wb_dat_sent_q[buffer] &&
          !u_coherence.u_fill_evict.wb_given_q[buffer];
      wbb_loaded[buffer] = wbb_owes[buffer] && !u_coherence.u_fill_evict.wb_keep_q[buffer];
    end
    snoop_owes = 1'b0;
    for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
      if (watch_q && int'(u_coherence.u_snoop_table.state_q[entry]) == SnpAnswerState &&
          u_coherence.u_snoop_table.line_q[entry] == watch_line_q &&
          u_coherence.u_snoop_table.follows_q[entry] &&
          !u_coherence.u_snoop_table.dat_sent_q[entry]) begin
        snoop_owes = 1'b1;
      end
    end
    dirty_held = array_dirty || (|wbb_owes) || snoop_owes;
    dirty_left = watch_q && l1_dat_valid_i && l1_dat_i.beat && l1_dat_i.line == watch_line_q;
    dirty_twice = ($countones(wbb_loaded) > 1) || ((|wbb_loaded) && array_dirty_settled);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_held_q <= 1'b0;
      dirty_left_q <= 1'b0;
    end else begin
      dirty_held_q <= dirty_held && watch_d;
      dirty_left_q <= dirty_left;
    end
  end

  // A tag parity error drops a dirty line and reports it as uncorrectable,
  // so a holder may end in the cycle after such a report.
  logic parity_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_drop_q <= 1'b0;
    end else begin
      parity_drop_q <= u_pipe.err_valid_o && u_pipe.err_o.kind inside {ErrTagParity, ErrTagParityDirty};
    end
  end

  logic dirty_kept;
  assign dirty_kept = !dirty_held_q || dirty_held || dirty_left_q || dirty_left || parity_drop_q;

  // ---------------------------------------------------------------------------
  // PIPELINE RULES
  // ---------------------------------------------------------------------------
  // No side write goes to a word that an SC or AMO in S1 or S2 has read,
  // unless the pass replays or parks, or is misaligned, and so drops what it
  // read. A write
  // while the pass is in S1 is carried to its S2, where the outcome is known.
  function automatic logic rmw_kind(main_op_e kind, op_e op);
    return kind == MainCore && op inside {OpSc, OpAmo};
  endfunction

  // A misaligned SC or AMO completes with the error flag and no effect
  function automatic logic aligned(size_e size, logic [2:0] byte_offset);
    return (byte_offset & 3'((1 << size) - 1)) == '0;
  endfunction

  logic side_on_s1, side_on_s2, side_on_s1_q;
  logic side_write_on_rmw;

  always_comb begin
    side_on_s1 = u_pipe.side_valid && u_pipe.side_write &&
        rmw_kind(u_pipe.s1_q.kind, u_pipe.s1_q.core.op) && u_pipe.s1_q.set == u_pipe.side_set &&
        u_pipe.s1_q.core.offset[LineOffsetWidth-1:3] == u_pipe.side_word &&
        u_pipe.s1_hit_ways[u_pipe.side_way];
    side_on_s2 = u_pipe.side_valid && u_pipe.side_write &&
        rmw_kind(u_pipe.s2_q.kind, u_pipe.s2_q.core.op) && u_pipe.s2_q.set == u_pipe.side_set &&
        u_pipe.s2_q.core.offset[LineOffsetWidth-1:3] == u_pipe.side_word &&
        u_pipe.s2_res_q.hit && u_pipe.s2_res_q.way == u_pipe.side_way;
    side_write_on_rmw = (side_on_s1_q || side_on_s2) && rmw_kind(u_pipe.s2_q.kind, u_pipe.s2_q.core.op) &&
        aligned(u_pipe.s2_q.core.size, u_pipe.s2_q.core.offset[2:0]) &&
        u_pipe.outcome_valid_o && u_pipe.outcome_o.outcome == OutComplete;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_on_s1_q <= 1'b0;
    end else begin
      side_on_s1_q <= side_on_s1;
    end
  end

  // An SC or AMO may complete while a snoop data pass is owed on its line.
  // Its write half holds the word lock, and no data pass reads a line while a
  // word lock of it is held, so the write lands before the line is given up.
  // An SC or AMO pass in S1 or S2 locks its whole set, because its way is not
  // known in S0, unless it yielded to a read-out of its set and replays.
  // Scrubs carry no bytes of their own and are left out, because correcting
  // a clean copy in place is allowed.
  localparam int unsigned SideLocks = 10;  // write-half queue and both side read halves

  logic side_write_owned_line;
  logic side_write_unowned;

  always_comb begin
    side_write_owned_line = line_state_i[int'(u_pipe.side_set) & (NumSets - 1)][u_pipe.side_way].mesi
        inside {MesiE, MesiM} && tag_i[int'(u_pipe.side_set) & (NumSets - 1)][u_pipe.side_way] ==
        tag_of(u_pipe.u_rmw.performed.rec.line);
    side_write_unowned = u_pipe.side_valid && u_pipe.side_write &&
        (u_pipe.u_rmw.performed.rec.drain || u_pipe.u_rmw.performed.rec.mask != '0) &&
        !side_write_owned_line;
  end

  // Word locks: an SC or AMO pass in S1 or S2 has read its word, and the side
  // unit lists every word read and not yet written back.
  logic [SideLocks-1:0] side_lock_valid;
  set_idx_t [SideLocks-1:0] side_lock_set;
  way_idx_t [SideLocks-1:0] side_lock_way;
  set_idx_t data_pass_set;
  way_idx_t data_pass_way;
  logic data_pass_read;
  logic data_pass_locked;

  assign side_lock_valid = u_pipe.rmw_lock_valid;
  assign side_lock_set = u_pipe.rmw_lock_set;
  assign side_lock_way = u_pipe.rmw_lock_way;
  assign data_pass_set = u_pipe.s0_op.set;
  assign data_pass_way = u_pipe.s0_op.snp.way;
  assign data_pass_read = u_pipe.s0_op.kind == MainSnpData && u_pipe.u_data.main_line_read_i;

  always_comb begin
    data_pass_locked = 1'b0;
    if (data_pass_read) begin
      if (rmw_kind(u_pipe.s1_q.kind, u_pipe.s1_q.core.op) && !u_pipe.u_s0.s1_yield_q
          && u_pipe.s1_q.set == data_pass_set) begin
        data_pass_locked = 1'b1;
      end
      if (rmw_kind(u_pipe.s2_q.kind, u_pipe.s2_q.core.op) && !u_pipe.u_s0.s2_yield_q
          && u_pipe.s2_q.set == data_pass_set) begin
        data_pass_locked = 1'b1;
      end
      for (int unsigned slot = 0; slot < SideLocks; slot++) begin
        if (side_lock_valid[slot] && side_lock_set[slot] == data_pass_set
            && side_lock_way[slot] == data_pass_way) begin
          data_pass_locked = 1'b1;
        end
      end
    end
  end

  // A fill writes its data in its S0 slot: the cycle the pipeline takes a
  // fill with data is the cycle its line is written into the data array.
  logic fill_taken, fill_written;

  assign fill_taken = u_pipe.fill_valid_i && u_pipe.fill_ready_o && u_pipe.fill_i.with_data;
  assign fill_written = u_pipe.u_data.main_line_write_i &&
      u_pipe.u_data.main_set_i == set_idx_t'(set_of(u_pipe.fill_i.line)) &&
      u_pipe.u_data.main_way_i == u_pipe.fill_i.way;

  // A fill hold whose woken access is an SC lasts until that SC is back in
  // S2, which is the thread's next outcome, or until the hold's 16 cycles are
  // up, or its 9 once a snoop to its line waits. The SCs a hold wakes are
  // those parked on their miss or upgrade to the hold's line when it starts.
  // Fill holds are the first entries of the table.
  logic [MaxThreads-1:0] sc_parked_q;
  line_addr_t [MaxThreads-1:0] sc_line_q;
  logic [HoldEntries-1:0] hold_valid_q;
  logic [HoldEntries-1:0][4:0] hold_age_q;
  logic [HoldEntries-1:0][MaxThreads-1:0] hold_sc_q, hold_sc;
  logic [HoldEntries-1:0] hold_owed, hold_owed_q;
  logic [HoldEntries-1:0] hold_snooped, hold_snooped_q;
  line_addr_t [HoldEntries-1:0] hold_owed_line_q;
  logic [MaxThreads-1:0] outcome_now;
  logic hold_kept;

  always_comb begin
    outcome_now = '0;
    if (u_pipe.outcome_valid_o) outcome_now[u_pipe.outcome_o.thread] = 1'b1;
    hold_kept = 1'b1;
    for (int unsigned hold = 0; hold < HoldEntries; hold++) begin
      hold_sc[hold] = hold_sc_q[hold];
      if (u_thread_ctrl.hold_o[hold].valid && !hold_valid_q[hold]) begin
        hold_sc[hold] = '0;
        for (int unsigned thread = 0; thread < NumThreads; thread++) begin
          hold_sc[hold][thread] = hold < FillHoldEntries && sc_parked_q[thread] &&
              sc_line_q[thread] == u_thread_ctrl.hold_o[hold].line;
        end
      end
      hold_sc[hold] &= ~outcome_now;
      hold_owed[hold] = u_thread_ctrl.hold_o[hold].valid && (|hold_sc[hold]);
      hold_snooped[hold] = 1'b0;
      for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
        hold_snooped[hold] |= u_thread_ctrl.snp_wait_valid_i[entry] &&
            u_thread_ctrl.snp_wait_line_i[entry] == u_thread_ctrl.hold_o[hold].line;
      end
      if (hold_owed_q[hold] && int'(hold_age_q[hold]) < HoldCycles &&
          !(hold_snooped_q[hold] && int'(hold_age_q[hold]) >= SnoopedHoldCycles) &&
          !(u_thread_ctrl.hold_o[hold].valid &&
            u_thread_ctrl.hold_o[hold].line == hold_owed_line_q[hold])) begin
        hold_kept = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_parked_q      <= '0;
      sc_line_q        <= '0;
      hold_valid_q     <= '0;
      hold_age_q       <= '0;
      hold_sc_q        <= '0;
      hold_owed_q      <= '0;
      hold_snooped_q   <= '0;
      hold_owed_line_q <= '0;
    end else begin
      if (u_pipe.outcome_valid_o) begin
        sc_parked_q[u_pipe.outcome_o.thread] <= u_pipe.outcome_o.op == OpSc &&
            u_pipe.outcome_o.outcome == OutPark && u_pipe.outcome_o.reason == ParkMiss;
        sc_line_q[u_pipe.outcome_o.thread] <= u_pipe.outcome_o.line;
      end
      hold_owed_q <= hold_owed;
      hold_snooped_q <= hold_snooped;
      for (int unsigned hold = 0; hold < HoldEntries; hold++) begin
        hold_valid_q[hold]     <= u_thread_ctrl.hold_o[hold].valid;
        if (!u_thread_ctrl.hold_o[hold].valid || !hold_valid_q[hold]) hold_age_q[hold] <= 5'd1;
        else if (hold_age_q[hold] != '1) hold_age_q[hold] <= hold_age_q[hold] + 1'b1;
        hold_sc_q[hold]        <= hold_sc[hold];
        hold_owed_line_q[hold] <= u_thread_ctrl.hold_o[hold].line;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FILL HOLDS
  // ---------------------------------------------------------------------------
  // Fill holds live at once, and one starting now, never exceed the table.
  // The bound rests on fill completions coming FillPassSpacing cycles apart,
  // which is proved of the whole block. The bound itself is proved on thread
  // control alone under that spacing (mkl1_formal_holds), and both are
  // asserted here in simulation.
  localparam int unsigned FillCountWidth = $clog2(FillHoldEntries + 2);

  logic [FillCountWidth-1:0] fill_holds_live;
  logic fill_hold_starting;
  logic [FillPassSpacing-2:0] fill_completed_q;
  logic fill_completions_close;
  logic fill_holds_bounded;

  always_comb begin
    fill_holds_live = '0;
    for (int unsigned entry = 0; entry < FillHoldEntries; entry++) begin
      fill_holds_live += FillCountWidth'(u_thread_ctrl.hold_o[entry].valid);
    end
    fill_hold_starting = u_thread_ctrl.fill_start && !u_thread_ctrl.fill_snoop_waits;
    fill_completions_close = u_thread_ctrl.mshr_wake_valid_i && (|fill_completed_q);
    fill_holds_bounded = fill_holds_live + FillCountWidth'(fill_hold_starting) <=
        FillCountWidth'(FillHoldEntries);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_completed_q <= '0;
    end else begin
      fill_completed_q <= (FillPassSpacing - 1)'({fill_completed_q, u_thread_ctrl.mshr_wake_valid_i});
    end
  end

  // STRIDE PREFETCHER
  // ---------------------------------------------------------------------------
  // A MainPrefetch pass makes no core outcome, and counts in S2 as exactly
  // one of sent and dropped, sent exactly when it hands a miss to the queue.
  // The response port is registered after S2, so it is checked a cycle later.
  logic pf_in_s2, pf_in_s2_q;
  logic pf_no_outcome;
  logic pf_counted;

  assign pf_in_s2 = u_pipe.s2_q.kind == MainPrefetch;
  assign pf_no_outcome = !(pf_in_s2 && u_pipe.outcome_valid_o) && !(pf_in_s2_q && core_rsp_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_in_s2_q <= 1'b0;
    end else begin
      pf_in_s2_q <= pf_in_s2;
    end
  end
  assign pf_counted = u_pipe.pf_events_o.pass == pf_in_s2 &&
      (u_pipe.pf_events_o.sent || u_pipe.pf_events_o.drop) == pf_in_s2 &&
      !(u_pipe.pf_events_o.sent && u_pipe.pf_events_o.drop) &&
      u_pipe.pf_events_o.sent == (u_pipe.miss_valid_o && u_pipe.miss_o.hw);

  // Every reserved way is named by a valid MSHR or by a primary miss queue
  // entry still waiting for one, so no pass leaves a way reserved for a miss
  // that was never sent.
  localparam int unsigned QueueEntries = NumThreads * MqDepth;

  logic [NumSets-1:0][NumWays-1:0] way_named;
  logic reserved_unnamed;

  always_comb begin
    way_named = '0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_info_i[mshr].valid) begin
        way_named[set_of(mshr_info_i[mshr].line)][mshr_info_i[mshr].way] = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < QueueEntries; entry++) begin
      if (u_miss_queue.entry_q[entry].valid && u_miss_queue.entry_q[entry].pending) begin
        way_named[set_of(u_miss_queue.entry_q[entry].line)][u_miss_queue.entry_q[entry].way] = 1'b1;
      end
    end
    reserved_unnamed = 1'b0;
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        if (line_state_i[set][way].reserved && !way_named[set][way]) reserved_unnamed = 1'b1;
      end
    end
  end

  // A quiesced thread has no candidate waiting and no pass in S0 to S2
  thread_mask_t pf_candidate;
  thread_mask_t pf_passing;
  logic quiesced_busy;

  if (EnablePrefetch) begin : g_pf_candidate
    assign pf_candidate = g_prefetch.u_prefetch.full_q;
  end else begin : g_no_pf_candidate
    assign pf_candidate = '0;
  end

  always_comb begin
    pf_passing = '0;
    if (u_pipe.s0_op.kind == MainPrefetch) pf_passing[u_pipe.s0_op.pf.thread] = 1'b1;
    if (u_pipe.s1_q.kind == MainPrefetch) pf_passing[u_pipe.s1_q.pf.thread] = 1'b1;
    if (pf_in_s2) pf_passing[u_pipe.s2_q.pf.thread] = 1'b1;
    quiesced_busy = |(u_thread_ctrl.quiesced_o & (pf_candidate | pf_passing));
  end

  // ---------------------------------------------------------------------------
  // PREFETCH AND OWNERSHIP ROOM
  // ---------------------------------------------------------------------------
  // The rooms that S2 and the prefetcher must read, rebuilt from the entries.
  // A thread's used entries are those valid in the cycle before or in this
  // one, so a release counts a cycle late and an arrival at once. The spare
  // MSHRs are those free in the cycle before, less the primaries queued then
  // and the primary that arrived then.
  localparam int unsigned MinFreeMshrs = prefetch_min_free(NumMshrs);

  typedef logic [7:0] room_t;
  typedef logic signed [8:0] spare_t;

  logic [QueueEntries-1:0] entry_valid_q;
  logic [QueueEntries-1:0] entry_pending_q;
  logic [NumMshrs-1:0] mshr_valid_q;
  room_t [NumThreads-1:0] thread_free;
  room_t [NumThreads-1:0] thread_free_now;
  spare_t mshr_spare_seen;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      thread_free[thread] = room_t'(MqDepth);
      thread_free_now[thread] = room_t'(MqDepth);
      for (int unsigned entry = 0; entry < MqDepth; entry++) begin
        if (entry_valid_q[thread*MqDepth+entry] || u_miss_queue.entry_q[thread*MqDepth+entry].valid) begin
          thread_free[thread] = thread_free[thread] - 1'b1;
        end
        if (u_miss_queue.entry_q[thread*MqDepth+entry].valid) begin
          thread_free_now[thread] = thread_free_now[thread] - 1'b1;
        end
      end
    end
    mshr_spare_seen = spare_t'(NumMshrs);
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_valid_q[mshr]) mshr_spare_seen = mshr_spare_seen - 1'b1;
    end
    for (int unsigned entry = 0; entry < QueueEntries; entry++) begin
      if (entry_pending_q[entry]) mshr_spare_seen = mshr_spare_seen - 1'b1;
      if (!entry_valid_q[entry] && u_miss_queue.entry_q[entry].valid &&
          u_miss_queue.entry_q[entry].pending) begin
        mshr_spare_seen = mshr_spare_seen - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= '0;
      entry_pending_q <= '0;
      mshr_valid_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < QueueEntries; entry++) begin
        entry_valid_q[entry]   <= u_miss_queue.entry_q[entry].valid;
        entry_pending_q[entry] <= u_miss_queue.entry_q[entry].valid && u_miss_queue.entry_q[entry].pending;
      end
      for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
        mshr_valid_q[mshr] <= mshr_info_i[mshr].valid;
      end
    end
  end

  // A hardware prefetch miss arrives only with its thread's room and the
  // MSHR room, and neither it nor a store's ownership request takes one of
  // the thread's last MqMinFreeEntries - 1 entries.
  logic hw_miss_arrives;
  logic own_miss_arrives;
  logic hw_miss_without_room;
  logic last_entry_taken;
  thread_id_t miss_thread;

  assign miss_thread = u_miss_queue.miss_i.thread;
  assign hw_miss_arrives = u_miss_queue.miss_valid_i && u_miss_queue.miss_i.hw;
  assign own_miss_arrives = u_miss_queue.miss_valid_i && u_miss_queue.miss_i.kind == MissStore;
  assign hw_miss_without_room = hw_miss_arrives &&
      (thread_free[miss_thread] < room_t'(MqMinFreeEntries) ||
       mshr_spare_seen < spare_t'(MinFreeMshrs));
  assign last_entry_taken = (hw_miss_arrives || own_miss_arrives) &&
      (thread_free[miss_thread] < room_t'(MqMinFreeEntries) ||
       thread_free_now[miss_thread] < room_t'(MqMinFreeEntries));

  // Give-back. A MainPrefetch pass in S2 that S2 drops for room alone gives
  // back the thread and line that the pipeline took two cycles before, and
  // no other pass gives anything back.
  logic [1:0] pf_take_q;
  pf_req_t [1:0] pf_take_req_q;
  logic pf_fetchable;
  logic pf_room_short;
  logic giveback_owed;
  logic giveback_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_take_q     <= '0;
      pf_take_req_q <= '0;
    end else begin
      pf_take_q     <= {pf_take_q[0], u_pipe.pf_valid_i && u_pipe.pf_ready_o};
      pf_take_req_q <= {pf_take_req_q[0], u_pipe.pf_i};
    end
  end

  if (EnablePrefetch) begin : g_pf_lookup
    logic present;
    logic hazard;

    assign present = u_pipe.u_s2.g_pf.u_pf.hit_i && (!u_pipe.u_s2.g_pf.u_pf.write_i ||
        u_pipe.u_s2.g_pf.u_pf.mesi_i inside {MesiE, MesiM});
    assign hazard = u_pipe.u_s2.g_pf.u_pf.conflict_i || u_pipe.u_s2.g_pf.u_pf.parity_error_i != '0 ||
        u_pipe.u_s2.g_pf.u_pf.join_i || (u_pipe.u_s2.g_pf.u_pf.hit_i && u_pipe.u_s2.g_pf.u_pf.evicting_i);
    assign pf_fetchable = pf_in_s2 && !present && !hazard &&
        (u_pipe.u_s2.g_pf.u_pf.hit_i || !u_pipe.u_s2.g_pf.u_pf.victim_none_i);
  end else begin : g_no_pf_lookup
    assign pf_fetchable = 1'b0;
  end

  assign pf_room_short = thread_free[pf_take_req_q[1].thread] < room_t'(MqMinFreeEntries) ||
      mshr_spare_seen < spare_t'(MinFreeMshrs);
  assign giveback_owed = pf_fetchable && pf_room_short;
  assign giveback_wrong = u_pipe.pf_giveback_valid_o != giveback_owed ||
      (u_pipe.pf_giveback_valid_o && !(pf_take_q[1] && u_pipe.pf_events_o.drop &&
       u_pipe.pf_giveback_o.thread == pf_take_req_q[1].thread &&
       u_pipe.pf_giveback_o.line == pf_take_req_q[1].line));

  // Aging. A prefetch whose miss arrived in cycle c and still waits for an
  // MSHR in cycle c + PrefetchAge + 1 is allocated as an ownership request.
  // Once it may ask, the queue asks for a grant whatever the MSHR room, and
  // never offers a prefetch that is neither aged nor raised by a join.
  localparam int unsigned WaitWidth = $clog2(PrefetchAge + 1);
  localparam int unsigned PrefetchClass = 2;  // ClassPrefetch in the miss queue's encoding

  logic [QueueEntries-1:0][WaitWidth-1:0] queued_q;
  logic [QueueEntries-1:0] entry_waiting;
  logic [QueueEntries-1:0] entry_offered;
  logic aged_waiting;
  logic other_waiting;
  logic young_offered;
  logic mshr_idle;
  logic aged_unasked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < QueueEntries; entry++) begin
        if (!(u_miss_queue.entry_q[entry].valid && u_miss_queue.entry_q[entry].pending)) begin
          queued_q[entry] <= '0;
        end else if (int'(queued_q[entry]) != PrefetchAge) begin
          queued_q[entry] <= queued_q[entry] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    aged_waiting  = 1'b0;
    other_waiting = 1'b0;
    young_offered = 1'b0;
    mshr_idle     = 1'b0;
    for (int unsigned entry = 0; entry < QueueEntries; entry++) begin
      entry_waiting[entry] = u_miss_queue.entry_q[entry].valid &&
          u_miss_queue.entry_q[entry].pending && !u_miss_queue.entry_q[entry].wbb_wait;
      entry_offered[entry] = u_miss_queue.alloc_valid_o && entry_waiting[entry] &&
          u_miss_queue.alloc_o.thread == thread_id_t'(entry / MqDepth) &&
          u_miss_queue.alloc_o.line == u_miss_queue.entry_q[entry].line;
      if (entry_waiting[entry]) begin
        if (!(u_miss_queue.entry_q[entry].kind inside {MissPrefetchR, MissPrefetchW})) begin
          other_waiting = 1'b1;
        end else if (int'(queued_q[entry]) == PrefetchAge) begin
          aged_waiting = 1'b1;
        end else if (int'(u_miss_queue.entry_q[entry].alloc_class) == PrefetchClass &&
                     entry_offered[entry]) begin
          young_offered = 1'b1;
        end
      end
    end
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (!mshr_info_i[mshr].valid) mshr_idle = 1'b1;
    end
    aged_unasked = aged_waiting && (!u_miss_queue.alloc_valid_o || young_offered);
  end

  // ---------------------------------------------------------------------------
  // WAY PREDICTION
  // ---------------------------------------------------------------------------
  // A word-reading core pass in S1 takes the word of its hit way, so S0 must
  // have asked for that way and read, not written, the bank that holds its
  // word for the pass's row. The bank is counted here as the architecture
  // places words (row plus way, modulo the banks of a group, which are at
  // least four), not taken from the data array.
  localparam int unsigned DataBanks = (NumWays < 4) ? 4 : NumWays;
  localparam way_mask_t BuildWays = way_mask_t'((1 << NumWays) - 1);

  logic [1:0][DataBanks-1:0] bank_read_q;
  logic s1_word_pass;
  logic [2:0] s1_word;
  logic hit_way_unasked;
  logic hit_bank_unread;
  logic hit_with_way_skipped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_read_q <= '0;
    end else begin
      bank_read_q <= u_pipe.u_data.bank_req & ~u_pipe.u_data.bank_we;
    end
  end

  assign s1_word_pass = u_pipe.s1_q.kind == MainCore && reads_word(u_pipe.s1_q.core.op);
  assign s1_word = u_pipe.s1_q.core.offset[LineOffsetWidth-1:3];

  always_comb begin
    hit_way_unasked = 1'b0;
    hit_bank_unread = 1'b0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (s1_word_pass && u_pipe.s1_hit_ways[way]) begin
        hit_way_unasked |= !u_pipe.s1_read_ways_q[way];
        hit_bank_unread |= !bank_read_q[s1_word[0]][(way+int'(s1_word[2:1]))&(DataBanks-1)];
      end
    end
  end

  // Reach: a hit whose S0 left another way of the build unread
  assign hit_with_way_skipped = s1_word_pass && |u_pipe.s1_hit_ways &&
      (BuildWays & ~u_pipe.s1_read_ways_q) != '0;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
`ifndef FORMAL
  // SNOOP LOOKUP TIME
  // A snoop is looked up within three cycles of its transfer, as
  // arb_snoop_lookup proves on the arbiter alone. The first cycle after the
  // transfer counts as one. An entry sent back to its lookup after a fill
  // install is not timed again.
  localparam int unsigned SnpLookupState = 1;
  localparam int unsigned SnoopLookupBy = 3;

  logic [SnoopEntries-1:0]      snoop_timed_q;  // transferred, first lookup not yet issued
  logic [SnoopEntries-1:0][2:0] snoop_age_q;
  logic [SnoopEntries-1:0]      snoop_new;
  logic [SnoopEntries-1:0]      snoop_looked_up;

  always_comb begin
    for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
      snoop_new[entry] = u_coherence.u_snoop_table.snp_in_valid_i
          && u_coherence.u_snoop_table.alloc_found
          && 32'(u_coherence.u_snoop_table.alloc_idx) == entry;
      snoop_looked_up[entry] = u_coherence.u_snoop_table.lookup_fire
          && 32'(u_coherence.u_snoop_table.lookup_sel) == entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_timed_q <= '0;
      snoop_age_q   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
        if (snoop_new[entry]) begin
          snoop_timed_q[entry] <= 1'b1;
          snoop_age_q[entry]   <= 3'd1;
        end else begin
          if (snoop_looked_up[entry]) snoop_timed_q[entry] <= 1'b0;
          if (snoop_age_q[entry] != '1) snoop_age_q[entry] <= snoop_age_q[entry] + 3'd1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < SnoopEntries; entry++) begin : g_snoop_lookup
    `MKL1_ASSERT(SnoopLookupInTime,
                 snoop_timed_q[entry] && int'(u_coherence.u_snoop_table.state_q[entry]) == SnpLookupState
                 && !snoop_looked_up[entry] |-> 32'(snoop_age_q[entry]) < SnoopLookupBy)
  end

  // SNOOP DATA PASS TIME
  // A snoop whose line no hold has had since its transfer, and whose lookup
  // asks for a data pass, has that pass in S0 within six cycles of its
  // transfer and five of its lookup, as arb_snoop_bound proves on the
  // arbiter alone. The other entry's lookups and data passes do not count,
  // nor do cycles in which the offered data pass waits for a lock of its
  // line. An entry back from a fill install is not timed.
  localparam int unsigned SnpLookupBusyState = 2;
  localparam int unsigned SnpWaitInstallState = 3;
  localparam int unsigned SnpDataState = 6;
  localparam int unsigned SnoopDataBy = 6;
  localparam int unsigned SnoopDataAfterLookup = 5;

  logic [SnoopEntries-1:0]      snoop_clear_q;  // no hold had the line, no install
  logic [SnoopEntries-1:0]      snoop_asked_q;  // the lookup asked for a data pass
  logic [SnoopEntries-1:0][3:0] snoop_own_age_q;
  logic [SnoopEntries-1:0][3:0] snoop_own_lookup_q;
  logic [SnoopEntries-1:0]      snoop_line_held;
  logic [SnoopEntries-1:0]      snoop_data_fired;
  logic [SnoopEntries-1:0]      snoop_other_pass;
  logic [SnoopEntries-1:0]      snoop_timed_state;
  logic [SnoopEntries-1:0]      snoop_counts;
  logic                         snoop_arrive_held;
  logic                         snoop_data_held_back;

  always_comb begin
    snoop_arrive_held = 1'b0;
    for (int unsigned hold = 0; hold < HoldEntries; hold++) begin
      snoop_arrive_held |= u_coherence.u_snoop_table.hold_i[hold].valid
          && u_coherence.u_snoop_table.hold_i[hold].line == u_coherence.u_snoop_table.snp_in_i.line;
    end
    snoop_data_held_back = u_pipe.u_s0.u_arb.snp_data_valid_i && u_pipe.u_s0.u_arb.snp_data_locked;
    for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
      snoop_line_held[entry] = 1'b0;
      for (int unsigned hold = 0; hold < HoldEntries; hold++) begin
        snoop_line_held[entry] |= u_coherence.u_snoop_table.hold_i[hold].valid
            && u_coherence.u_snoop_table.hold_i[hold].line == u_coherence.u_snoop_table.line_q[entry];
      end
      snoop_data_fired[entry] = u_coherence.u_snoop_table.data_fire
          && 32'(u_coherence.u_snoop_table.data_sel) == entry;
      snoop_other_pass[entry] = (u_coherence.u_snoop_table.lookup_fire && !snoop_looked_up[entry])
          || (u_coherence.u_snoop_table.data_fire && !snoop_data_fired[entry]);
      snoop_timed_state[entry] = int'(u_coherence.u_snoop_table.state_q[entry])
          inside {SnpLookupState, SnpLookupBusyState, SnpDataState};
      snoop_counts[entry] = snoop_timed_state[entry] && !snoop_data_held_back
          && !snoop_other_pass[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_clear_q      <= '0;
      snoop_asked_q      <= '0;
      snoop_own_age_q    <= '0;
      snoop_own_lookup_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
        if (snoop_new[entry]) begin
          snoop_clear_q[entry]   <= !snoop_arrive_held;
          snoop_asked_q[entry]   <= 1'b0;
          snoop_own_age_q[entry] <= 4'd1;
        end else begin
          if (snoop_line_held[entry]
              || int'(u_coherence.u_snoop_table.state_q[entry]) == SnpWaitInstallState) begin
            snoop_clear_q[entry] <= 1'b0;
          end
          if (u_coherence.u_snoop_table.snp_result_valid_i
              && 32'(u_coherence.u_snoop_table.snp_result_i.entry) == entry
              && u_coherence.u_snoop_table.snp_result_i.action == SnpActNeedData) begin
            snoop_asked_q[entry] <= 1'b1;
          end
          if (snoop_counts[entry] && snoop_own_age_q[entry] != '1) begin
            snoop_own_age_q[entry] <= snoop_own_age_q[entry] + 4'd1;
          end
        end
        if (snoop_looked_up[entry]) begin
          snoop_own_lookup_q[entry] <= 4'd1;
        end else if (snoop_counts[entry] && snoop_own_lookup_q[entry] != '1) begin
          snoop_own_lookup_q[entry] <= snoop_own_lookup_q[entry] + 4'd1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < SnoopEntries; entry++) begin : g_snoop_data
    `MKL1_ASSERT(SnoopDataInTime,
                 snoop_clear_q[entry] && !snoop_line_held[entry] && snoop_asked_q[entry]
                 && int'(u_coherence.u_snoop_table.state_q[entry]) == SnpDataState
                 && !snoop_data_fired[entry] && snoop_counts[entry]
                 |-> 32'(snoop_own_age_q[entry]) < SnoopDataBy
                 && 32'(snoop_own_lookup_q[entry]) < SnoopDataAfterLookup)
  end

  // HELD THREADS
  // A thread that S0 may let through on a snooped set is one that a hold
  // younger than SnoopedHoldTakeCycles waits for, so that the thread's SC or
  // AMO reaches S2 under the hold. No thread is named while a hold of a line
  // that a snoop waited for in the cycle before is older, since S0 matches
  // the set and not the line. The age is counted
  // here from the hold's first cycle, and again after an LR outcome of an LR
  // hold's thread.
  localparam int unsigned FillHolds = HoldEntries - MaxThreads;

  logic [HoldEntries-1:0]      held_snooped;
  logic [HoldEntries-1:0]      held_snooped_q;
  logic [HoldEntries-1:0]      held_valid_q;
  logic [HoldEntries-1:0]      held_restart_q;
  logic [HoldEntries-1:0][4:0] held_age_q;
  logic [HoldEntries-1:0][4:0] held_age;
  logic [HoldEntries-1:0]      held_restart;
  logic [MaxThreads-1:0]       held_young;
  logic                        held_old;  // a snooped hold too old for a pass

  always_comb begin
    held_young = '0;
    held_old = 1'b0;
    for (int unsigned hold = 0; hold < HoldEntries; hold++) begin
      held_snooped[hold] = 1'b0;
      for (int unsigned entry = 0; entry < SnoopEntries; entry++) begin
        held_snooped[hold] |= u_thread_ctrl.hold_o[hold].valid && u_thread_ctrl.snp_wait_valid_i[entry]
            && u_thread_ctrl.snp_wait_line_i[entry] == u_thread_ctrl.hold_o[hold].line;
      end
      held_age[hold] = (held_valid_q[hold] && !held_restart_q[hold]) ? held_age_q[hold] + 5'd1 : '0;
      held_restart[hold] = 1'b0;
      held_old |= u_thread_ctrl.hold_o[hold].valid && held_snooped_q[hold]
          && 32'(held_age[hold]) >= SnoopedHoldTakeCycles;
    end
    for (int unsigned hold = 0; hold < FillHolds; hold++) begin
      if (u_thread_ctrl.hold_o[hold].valid && 32'(held_age[hold]) < SnoopedHoldTakeCycles) begin
        held_young |= MaxThreads'(u_thread_ctrl.fill_pending_q[hold]);
      end
    end
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      held_restart[FillHolds+t] = u_thread_ctrl.outcome_valid_i && u_thread_ctrl.outcome_i.op == OpLr
          && 32'(u_thread_ctrl.outcome_i.thread) == t;
      if (u_thread_ctrl.hold_o[FillHolds+t].valid
          && 32'(held_age[FillHolds+t]) < SnoopedHoldTakeCycles) begin
        held_young[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_snooped_q <= '0;
      held_valid_q   <= '0;
      held_restart_q <= '0;
      held_age_q     <= '0;
    end else begin
      held_snooped_q <= held_snooped;
      held_restart_q <= held_restart;
      held_age_q     <= held_age;
      for (int unsigned hold = 0; hold < HoldEntries; hold++) begin
        held_valid_q[hold] <= u_thread_ctrl.hold_o[hold].valid;
      end
    end
  end

  `MKL1_ASSERT(HeldThreadsTakeInTime, (MaxThreads'(u_thread_ctrl.hold_threads_o) & ~held_young) == '0)
  `MKL1_ASSERT(OldHoldStopsPasses, held_old |-> u_thread_ctrl.hold_threads_o == '0)
`endif

`ifdef FORMAL
  // The proofs take one group at a time, so a failure in one group does not
  // end the search in the others.
`ifndef MKL1_PROPS
  `define MKL1_PROPS 32'hffffffff
`endif
`ifndef MKL1_REACH
  `define MKL1_REACH 32'hffffffff
`endif
  localparam logic [31:0] Groups = `MKL1_PROPS;
  localparam logic [31:0] ReachCovers = `MKL1_REACH;

  always_comb begin
    if (rst_ni) begin
      if (Groups[0]) LineOneWay : assert (!two_ways_valid);
      if (Groups[1]) LinePendingOneWay : assert (!pending_elsewhere);
      if (Groups[2]) MshrOneLine : assert (!mshr_twice);
      if (Groups[3])
        CreditsOutKept : assert (req_credits_kept && rsp_credits_kept && dat_credits_kept);
      if (Groups[4])
        CreditsInKept : assert (rsp_credits_match && dat_credits_match && snp_credits_match);
      if (Groups[5]) CreditsInLimit : assert (rsp_within && dat_within && snp_within);
      if (Groups[6]) OutcomeOnTime : assert (outcome_on_time);
      if (Groups[7]) OutcomeOrder : assert (order_kept);
      if (Groups[7]) DoomOnlyBound : assert (doom_bound);
      if (Groups[8]) OneWriter : assert (!beyond_grant);
      if (Groups[9]) DirtyKept : assert (dirty_kept);
      if (Groups[10]) DirtyOnce : assert (!dirty_twice);
      if (Groups[11]) SideWriteSparesRmw : assert (!side_write_on_rmw);
      if (Groups[12]) SideWriteOwnsLine : assert (!side_write_unowned);
      if (Groups[13]) FillWritesInS0 : assert (!fill_taken || fill_written);
      if (Groups[14]) ScHoldKept : assert (hold_kept);
      if (Groups[15]) DataPassUnlocked : assert (!data_pass_locked);
      if (Groups[16]) FillCompletionsSpaced : assert (!fill_completions_close);
      if (Groups[17]) PrefetchNoOutcome : assert (pf_no_outcome);
      if (Groups[18]) PrefetchCounted : assert (pf_counted);
      if (Groups[19]) ReservedWayNamed : assert (!reserved_unnamed);
      if (Groups[20]) QuiescedPrefetchIdle : assert (!quiesced_busy);
      if (Groups[21]) HwMissHasRoom : assert (!hw_miss_without_room);
      if (Groups[22]) LastEntryLeft : assert (!last_entry_taken);
      if (Groups[23]) PrefetchGivenBack : assert (!giveback_wrong);
      if (Groups[24]) AgedPrefetchAsksGrant : assert (!aged_unasked);
      if (Groups[26]) HitWayAsked : assert (!hit_way_unasked);
      if (Groups[26]) HitBankRead : assert (!hit_bank_unread);
      if (ReachCovers[7]) OrderReached : cover (order_bound);
      if (ReachCovers[8]) WatchExclusive : cover (watch_q && granted_q inside {MesiE, MesiM});
      if (ReachCovers[22]) AgedPrefetchWaits : cover (aged_waiting);
      if (ReachCovers[23]) AgedPrefetchAsksFull : cover (aged_waiting && !other_waiting && !mshr_idle);
      if (ReachCovers[24]) HitWithWaySkipped : cover (hit_with_way_skipped);
    end
  end
`else
  `MKL1_ASSERT(LineOneWay, !two_ways_valid)
  `MKL1_ASSERT(LinePendingOneWay, !pending_elsewhere)
  `MKL1_ASSERT(MshrOneLine, !mshr_twice)
  `MKL1_ASSERT(CreditsOutKept, req_credits_kept && rsp_credits_kept && dat_credits_kept)
  `MKL1_ASSERT(CreditsInKept, rsp_credits_match && dat_credits_match && snp_credits_match)
  `MKL1_ASSERT(CreditsInLimit, rsp_within && dat_within && snp_within)
  `MKL1_ASSERT(
      OutcomeAfterThree,
      core_req_valid_i && core_req_ready_i |-> ##OutcomeDelay core_rsp_valid_i && core_rsp_i.thread == $past
      (core_req_i.thread, OutcomeDelay))
  `MKL1_ASSERT(OutcomeOnlyWhenTaken, core_rsp_valid_i |-> taken_q[OutcomeDelay-1])
  `MKL1_ASSERT(OutcomeOrder, order_kept)
  `MKL1_ASSERT(DoomOnlyBound, doom_bound)
  `MKL1_ASSERT(OneWriter, !beyond_grant)
  `MKL1_ASSERT(DirtyKept, dirty_kept)
  `MKL1_ASSERT(DirtyOnce, !dirty_twice)
  `MKL1_ASSERT(SideWriteSparesRmw, !side_write_on_rmw)
  `MKL1_ASSERT(SideWriteOwnsLine, !side_write_unowned)
  `MKL1_ASSERT(DataPassUnlocked, !data_pass_locked)
  `MKL1_ASSERT(FillWritesInS0, fill_taken |-> fill_written)
  `MKL1_ASSERT(ScHoldKept, hold_kept)
  `MKL1_ASSERT(FillHoldsWithinTable, fill_holds_bounded)
  `MKL1_ASSERT(FillCompletionsSpaced, !fill_completions_close)
  `MKL1_ASSERT(PrefetchNoOutcome, pf_in_s2 |-> !u_pipe.outcome_valid_o ##1 !core_rsp_valid_i)
  `MKL1_ASSERT(PrefetchCounted, pf_counted)
  `MKL1_ASSERT(ReservedWayNamed, !reserved_unnamed)
  `MKL1_ASSERT(QuiescedPrefetchIdle, !quiesced_busy)
  `MKL1_ASSERT(HwMissHasRoom, !hw_miss_without_room)
  `MKL1_ASSERT(LastEntryLeft, !last_entry_taken)
  `MKL1_ASSERT(PrefetchGivenBack, giveback_owed |-> u_pipe.pf_giveback_valid_o)
  `MKL1_ASSERT(
      GivebackOwnPass,
      u_pipe.pf_giveback_valid_o |-> giveback_owed && u_pipe.pf_events_o.drop && $past(
          u_pipe.pf_valid_i && u_pipe.pf_ready_o, 2
      ) && u_pipe.pf_giveback_o.thread == $past(
          u_pipe.pf_i.thread, 2
      ) && u_pipe.pf_giveback_o.line == $past(
          u_pipe.pf_i.line, 2
      ))
  `MKL1_ASSERT(AgedPrefetchAsksGrant, !aged_unasked)
  `MKL1_ASSERT(HitWayAsked, !hit_way_unasked)
  `MKL1_ASSERT(HitBankRead, !hit_bank_unread)
`endif

endmodule
