// Shared miss status holding registers with line merging, upgrades and victim ordering.
`include "mkl1_assert.svh"

module mkl1_mshr
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned SbDepth = DefSbDepth,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter int unsigned NumWbb = DefWbb
) (
    input logic clk_i,
    input logic rst_ni,

    // S2 miss events
    input  logic  miss_valid_i,
    input  miss_t miss_i,
    output logic  arrive_mshr_hit_o,

    // S1 match, completed with the miss queue's own match
    input  line_addr_t  miss_match_line_i,
    input  logic        mq_match_hit_i,
    input  logic        mq_match_own_i,
    input  logic        mq_match_upgrade_i,
    input  way_idx_t    mq_match_way_i,
    input  logic        mq_match_hw_only_i,
    output miss_match_t miss_match_o,

    // Allocation from the miss queues
    input  logic                   alloc_valid_i,
    input  miss_t                  alloc_i,
    input  logic                   alloc_own_i,
    output logic                   alloc_ready_o,
    output logic  [MshrIdxWidth:0] mshr_free_count_o,

    output mshr_info_t [MaxMshrs-1:0] mshr_info_o,

    // L2 request
    output logic     req_valid_o,
    output l2_send_t req_o,
    input  logic     req_ready_i,

    // Dirty victims
    output logic                        evict_req_valid_o,
    output evict_req_t                  evict_req_o,
    input  logic                        evict_req_ready_i,
    input  logic                        evict_req_done_valid_i,
    input  logic       [MshrIdxWidth:0] evict_req_done_tag_i,
    output logic                        evict_req_first_o,  // the victim is in the swept way

    // Way disable in progress
    input logic     sweep_busy_i,
    input way_idx_t sweep_way_i,

    // Fill path and pipeline events
    input logic       dat_received_valid_i,
    input mshr_idx_t  dat_received_mshr_i,
    input logic       fill_done_valid_i,
    input fill_done_t fill_done_i,
    input logic       line_removed_valid_i,
    input line_ref_t  line_removed_i,

    // Eviction reads decided and not yet run
    input owed_read_t [OwedReads-1:0] owed_reads_i
);

  localparam set_idx_t SetMask = set_idx_t'(NumSets - 1);

  // ---------------------------------------------------------------------------
  // BUILD CHECKS
  // ---------------------------------------------------------------------------
  if (NumMshrs > MaxMshrs || NumMshrs < 1) begin : g_bad_mshrs
    $error("NumMshrs out of range");
  end
  if (NumThreads > MaxThreads || MqDepth > MaxMqDepth || SbDepth > MaxSbDepth) begin : g_bad_queues
    $error("thread or queue count out of range");
  end
  if (NumSets > MaxSets || NumWays > MaxWays || NumWbb > MaxWbb) begin : g_bad_geometry
    $error("set, way or write-back buffer count out of range");
  end

  // ---------------------------------------------------------------------------
  // ENTRIES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    line_addr_t line;
    way_idx_t   way;
    logic       present;      // line held in S, upgrade by CleanUnique
    logic       own;          // a waiter needs the line in E or M
    logic       victim;       // dirty victim not yet in a write-back buffer
    logic       evict_sent;
    line_addr_t victim_line;
    logic       sent;
    logic       sent_unique;
    logic       received;
    logic       hw_only;      // made by a hardware prefetch and joined by nothing since
  } mshr_t;

  mshr_t [NumMshrs-1:0] mshr_q;
  mshr_t [NumMshrs-1:0] mshr_d;
  logic  [NumMshrs-1:0] req_mask_q;
  logic  [NumMshrs-1:0] req_mask_d;
  logic  [NumMshrs-1:0] evict_mask_q;
  logic  [NumMshrs-1:0] evict_mask_d;
  logic  [NumMshrs-1:0] owed_q;        // an eviction read is owed on the way
  logic  [NumMshrs-1:0] owed_d;

  function automatic logic joins_unique(miss_kind_e kind);
    return kind inside {MissStore, MissAmo, MissSc};
  endfunction

  function automatic logic is_prefetch(miss_kind_e kind);
    return kind inside {MissPrefetchR, MissPrefetchW};
  endfunction

  function automatic mshr_state_e state_of(logic received, logic present, logic victim, logic sent,
                                           logic sent_unique, logic own);
    if (received) return MshrFillPending;
    if (present) return MshrSmA;
    if (victim) return MshrWaitVictim;
    if (sent) return sent_unique ? MshrImD : MshrIsD;
    return own ? MshrImD : MshrIsD;
  endfunction

  function automatic mshr_idx_t index_of(logic [NumMshrs-1:0] onehot);
    mshr_idx_t index;
    index = '0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      if (onehot[i]) index |= mshr_idx_t'(i);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // ARRIVAL
  // ---------------------------------------------------------------------------
  logic [NumMshrs-1:0] arrive_hit;
  logic arrive_unique;
  logic arrive_join;

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      arrive_hit[i] = mshr_q[i].valid && mshr_q[i].line == miss_i.line;
    end
  end

  assign arrive_mshr_hit_o = |arrive_hit;
  assign arrive_unique = miss_valid_i && joins_unique(miss_i.kind);

  // A prefetch that meets a line in flight is not taken, so only another kind joins
  assign arrive_join = miss_valid_i && !is_prefetch(miss_i.kind);

  // ---------------------------------------------------------------------------
  // ALLOCATION
  // ---------------------------------------------------------------------------
  logic [NumMshrs-1:0] free;
  logic [NumMshrs-1:0] alloc_slot;
  logic alloc_fire;
  mshr_t new_mshr;

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      free[i] = !mshr_q[i].valid;
    end
    alloc_slot = free & (~free + 1'b1);
    mshr_free_count_o = '0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      mshr_free_count_o += (MshrIdxWidth + 1)'(free[i]);
    end
  end

  assign alloc_ready_o = |free;
  assign alloc_fire = alloc_valid_i && alloc_ready_o;

  // The miss queue grants with the state its entry had at the start of the
  // cycle. A store joining the line or a removal of its copy in the same
  // cycle is applied here, as it is to the entries already held.
  logic alloc_joined;
  logic alloc_any_joined;
  logic alloc_removed;

  assign alloc_joined = arrive_unique && miss_i.line == alloc_i.line;
  assign alloc_any_joined = arrive_join && miss_i.line == alloc_i.line;
  assign alloc_removed = line_removed_valid_i && alloc_i.upgrade && line_removed_i.way == alloc_i.way
      && (set_idx_t'(alloc_i.line[SetIdxWidth-1:0]) & SetMask) == line_removed_i.set;

  always_comb begin
    new_mshr = '0;
    new_mshr.valid = 1'b1;
    new_mshr.line = alloc_i.line;
    new_mshr.way = alloc_i.way;
    new_mshr.present = alloc_i.upgrade && !alloc_removed;
    new_mshr.own = alloc_own_i || alloc_i.upgrade || alloc_joined;
    new_mshr.victim = alloc_i.victim_dirty;
    new_mshr.victim_line = alloc_i.victim_line;
    new_mshr.hw_only = alloc_i.hw && !alloc_any_joined;
  end

  // ---------------------------------------------------------------------------
  // REQUEST AND EVICTION ARBITERS
  // ---------------------------------------------------------------------------
  logic [NumMshrs-1:0] can_send;
  logic [NumMshrs-1:0] req_masked;
  logic [NumMshrs-1:0] req_pick;
  logic req_fire;
  mshr_idx_t req_index;
  logic [NumMshrs-1:0] need_evict;
  logic [NumMshrs-1:0] need_evict_swept;
  logic [NumMshrs-1:0] evict_from;
  logic [NumMshrs-1:0] evict_masked;
  logic [NumMshrs-1:0] evict_pick;
  logic evict_fire;
  mshr_idx_t evict_index;

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      can_send[i] = mshr_q[i].valid && !mshr_q[i].sent && !mshr_q[i].victim && !mshr_q[i].received
                    && !owed_q[i];
      need_evict[i] = mshr_q[i].valid && mshr_q[i].victim && !mshr_q[i].evict_sent;
      need_evict_swept[i] = need_evict[i] && sweep_busy_i && mshr_q[i].way == sweep_way_i;
    end
    req_masked = can_send & req_mask_q;
    req_pick = |req_masked ? req_masked & (~req_masked + 1'b1) : can_send & (~can_send + 1'b1);

    // A victim in the swept way goes first, as the disable waits for it
    evict_from = |need_evict_swept ? need_evict_swept : need_evict;
    evict_masked = evict_from & evict_mask_q;
    evict_pick = |evict_masked ? evict_masked & (~evict_masked + 1'b1)
        : evict_from & (~evict_from + 1'b1);
    req_index = index_of(req_pick);
    evict_index = index_of(evict_pick);
  end

  assign req_valid_o = |can_send;
  assign req_fire = req_valid_o && req_ready_i;
  assign req_mask_d = req_fire ? ~(req_pick | (req_pick - 1'b1)) : req_mask_q;

  always_comb begin
    req_o = '0;
    if (mshr_q[req_index].present) begin
      req_o.op = ReqCleanUnique;
    end else if (mshr_q[req_index].own) begin
      req_o.op = ReqReadUnique;
    end else begin
      req_o.op = ReqReadShared;
    end
    req_o.line = mshr_q[req_index].line;
    req_o.txn  = {1'b0, req_index};
  end

  assign evict_req_valid_o = |need_evict;
  assign evict_req_first_o = |need_evict_swept;
  assign evict_fire = evict_req_valid_o && evict_req_ready_i;
  assign evict_mask_d = evict_fire ? ~(evict_pick | (evict_pick - 1'b1)) : evict_mask_q;

  always_comb begin
    evict_req_o = '0;
    evict_req_o.src = EvictVictim;
    evict_req_o.tag = {1'b0, evict_index};
    evict_req_o.set = set_idx_t'(mshr_q[evict_index].line[SetIdxWidth-1:0]) & SetMask;
    evict_req_o.way = mshr_q[evict_index].way;
    evict_req_o.line = mshr_q[evict_index].victim_line;
    evict_req_o.keep = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    mshr_d = mshr_q;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      if (arrive_unique && arrive_hit[i]) begin
        mshr_d[i].own = 1'b1;
      end
      if (arrive_join && arrive_hit[i]) begin
        mshr_d[i].hw_only = 1'b0;
      end
      if (req_fire && req_pick[i]) begin
        mshr_d[i].sent = 1'b1;
        mshr_d[i].sent_unique = mshr_q[i].own || mshr_q[i].present;
      end
      if (evict_fire && evict_pick[i]) begin
        mshr_d[i].evict_sent = 1'b1;
      end
      if (evict_req_done_valid_i && evict_req_done_tag_i == {1'b0, mshr_idx_t'(i)}) begin
        mshr_d[i].victim = 1'b0;
      end
      if (dat_received_valid_i && dat_received_mshr_i == mshr_idx_t'(i)) begin
        mshr_d[i].received = 1'b1;
      end

      // A removed copy turns the upgrade into IM_D in the same way
      if (line_removed_valid_i && mshr_q[i].present && mshr_q[i].way == line_removed_i.way
          && (set_idx_t'(mshr_q[i].line[SetIdxWidth-1:0]) & SetMask) == line_removed_i.set) begin
        mshr_d[i].present = 1'b0;
        mshr_d[i].own = 1'b1;
      end

      // A shared fill under a waiting store continues as an upgrade
      if (fill_done_valid_i && fill_done_i.mshr == mshr_idx_t'(i)) begin
        if (mshr_q[i].own && fill_done_i.grant == MesiS) begin
          mshr_d[i].present = 1'b1;
          mshr_d[i].way = fill_done_i.way;
          mshr_d[i].sent = 1'b0;
          mshr_d[i].sent_unique = 1'b0;
          mshr_d[i].received = 1'b0;
        end else begin
          mshr_d[i] = '0;
        end
      end

      if (alloc_fire && alloc_slot[i]) begin
        mshr_d[i] = new_mshr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OWED EVICTION READS
  // ---------------------------------------------------------------------------
  // An entry sends nothing while an eviction read is owed on its way. The
  // match is registered, which keeps the search off the request path. A read
  // decided in this cycle is missed for one cycle, and no entry can be on its
  // way then, since sweeps and maintenance skip reserved ways and upgrades.
  function automatic logic owed_on(set_idx_t set, way_idx_t way);
    logic found;
    found = 1'b0;
    for (int unsigned read = 0; read < OwedReads; read++) begin
      found |= owed_reads_i[read].valid && owed_reads_i[read].set == set
               && owed_reads_i[read].way == way;
    end
    return found;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      owed_d[i] = mshr_d[i].valid
                  && owed_on(set_idx_t'(mshr_d[i].line[SetIdxWidth-1:0]) & SetMask, mshr_d[i].way);
    end
  end

  // ---------------------------------------------------------------------------
  // S1 MATCH AND INFO
  // ---------------------------------------------------------------------------
  logic [NumMshrs-1:0] match_hit;
  mshr_idx_t match_index;

  always_comb begin
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      match_hit[i] = mshr_q[i].valid && mshr_q[i].line == miss_match_line_i;
    end
    match_index  = index_of(match_hit);
    miss_match_o = '0;
    if (|match_hit) begin
      miss_match_o.hit = 1'b1;
      miss_match_o.mshr_hit = 1'b1;
      miss_match_o.mshr = match_index;
      miss_match_o.state = state_of(
        mshr_q[match_index].received,
        mshr_q[match_index].present,
        mshr_q[match_index].victim,
        mshr_q[match_index].sent,
        mshr_q[match_index].sent_unique,
        mshr_q[match_index].own
      );
      miss_match_o.data_received = mshr_q[match_index].received;
      miss_match_o.own = mshr_q[match_index].own || mshr_q[match_index].present;
      miss_match_o.way = mshr_q[match_index].way;
      miss_match_o.hw_only = mshr_q[match_index].hw_only;
    end else if (mq_match_hit_i) begin
      miss_match_o.hit     = 1'b1;
      miss_match_o.state   = mq_match_upgrade_i ? MshrSmA : MshrIdle;
      miss_match_o.own     = mq_match_own_i;
      miss_match_o.way     = mq_match_way_i;
      miss_match_o.hw_only = mq_match_hw_only_i;
    end
  end

  always_comb begin
    mshr_info_o = '0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      if (mshr_q[i].valid) begin
        mshr_info_o[i].valid = 1'b1;
        mshr_info_o[i].state = state_of(
          mshr_q[i].received,
          mshr_q[i].present,
          mshr_q[i].victim,
          mshr_q[i].sent,
          mshr_q[i].sent_unique,
          mshr_q[i].own
        );
        mshr_info_o[i].line = mshr_q[i].line;
        mshr_info_o[i].way = mshr_q[i].way;
        mshr_info_o[i].own = mshr_q[i].own || mshr_q[i].present;
        mshr_info_o[i].hw_only = mshr_q[i].hw_only;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_q <= '0;
      req_mask_q <= '0;
      evict_mask_q <= '0;
      owed_q <= '0;
    end else begin
      mshr_q <= mshr_d;
      req_mask_q <= req_mask_d;
      evict_mask_q <= evict_mask_d;
      owed_q <= owed_d;
    end
  end

  // Arrivals and allocations are matched by line, fills by MSHR index or line
  // alone, and removals by set and way
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{
    miss_i.thread,
    miss_i.merge,
    miss_i.upgrade,
    miss_i.way,
    miss_i.victim_dirty,
    miss_i.victim_line,
    miss_i.wbb_wait,
    miss_i.wbb,
    miss_i.hw,
    alloc_i.thread,
    alloc_i.kind,
    alloc_i.merge,
    alloc_i.wbb_wait,
    alloc_i.wbb,
    fill_done_i.buffer,
    fill_done_i.with_data,
    fill_done_i.set,
    line_removed_i.line
  };
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic line_twice;
  logic alloc_line_held;

  always_comb begin
    line_twice = 1'b0;
    alloc_line_held = 1'b0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      alloc_line_held |= mshr_q[i].valid && mshr_q[i].line == alloc_i.line;
      for (int unsigned j = i + 1; j < NumMshrs; j++) begin
        line_twice |= mshr_q[i].valid && mshr_q[j].valid && mshr_q[i].line == mshr_q[j].line;
      end
    end
  end

  `MKL1_ASSERT(OneMshrPerLine, !line_twice)
  `MKL1_ASSERT(AllocNewLine, alloc_fire |-> !alloc_line_held)
  `MKL1_ASSERT(ArriveOneHit, $onehot0(arrive_hit))
  `MKL1_ASSERT(ReqAfterVictim, req_valid_o |-> !mshr_q[req_index].victim && mshr_q[req_index].valid)
  `MKL1_ASSERT(ReqTxnIsMshr, req_valid_o |-> !req_o.txn[TxnWbbBit])
  `MKL1_ASSERT(
      FillToLiveMshr,
      fill_done_valid_i |-> mshr_q[fill_done_i.mshr].valid && mshr_q[fill_done_i.mshr].line == fill_done_i.line)
  `MKL1_ASSERT(FillAfterRequest, fill_done_valid_i |-> mshr_q[fill_done_i.mshr].sent)
  `MKL1_ASSERT(
      DataToSentMshr,
      dat_received_valid_i |-> mshr_q[dat_received_mshr_i].valid && mshr_q[dat_received_mshr_i].sent)
  `MKL1_ASSERT(
      EvictDoneToVictim,
      evict_req_done_valid_i |-> !evict_req_done_tag_i[MshrIdxWidth] && mshr_q[evict_req_done_tag_i[MshrIdxWidth-1:0]].victim)
  `MKL1_ASSERT(
      ReqNotOwed,
      req_fire |-> !owed_on(set_idx_t'(mshr_q[req_index].line[SetIdxWidth-1:0]) & SetMask, mshr_q[req_index].way))
  `MKL1_ASSERT(FillNotOwed,
               fill_done_valid_i |-> !owed_on(fill_done_i.set, fill_done_i.way))
  `MKL1_ASSERT(
      UniqueFillIsOwned,
      fill_done_valid_i && mshr_q[fill_done_i.mshr].sent_unique |-> fill_done_i.grant == MesiM)

  // Hardware prefetch MSHRs
  logic hw_only_joined;

  always_comb begin
    hw_only_joined = 1'b0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      hw_only_joined |= arrive_join && arrive_hit[i] && mshr_d[i].hw_only;
    end
  end

  `MKL1_ASSERT(HwOnlyInherited, alloc_fire |-> !new_mshr.hw_only || alloc_i.hw)
  `MKL1_ASSERT(HwOnlyClearedByJoin, !hw_only_joined)
  `MKL1_ASSERT(HwMissIsNew, miss_valid_i && miss_i.hw |-> !arrive_mshr_hit_o)
  `MKL1_ASSERT(EvictFirstInSweptWay,
               evict_req_first_o |-> sweep_busy_i && evict_req_o.way == sweep_way_i)
  `MKL1_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `MKL1_ASSERT_KNOWN(EvictValidKnown, evict_req_valid_o)
  `MKL1_ASSERT_KNOWN(AllocReadyKnown, alloc_ready_o)
`endif

endmodule
