// Pipeline S1: tag compare, way select and the answers to the queries of the pass.
`include "mkl1_assert.svh"

module mkl1_pipe_s1
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned RmwLocks = 10,
    parameter bit EnableSecded = 1'b1,
    localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1,
    localparam int unsigned TagWidth = LineAddrWidth - SetBits
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S1 and the arrays read for it in S0. Records come whole.
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t                                op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input ppn_t                                    ppn_i,
    input logic        [MaxWays-1:0][TagWidth-1:0] tag_rdata_i,
    input way_mask_t                               tag_parity_error_i,
    input line_state_t [MaxWays-1:0]               state_i,
    input code_word_t  [MaxWays-1:0]               word_rdata_i,
    input tag_fix_t                                tag_fix_i,
    input logic        [MaxMshrs-1:0]              tag_seen_i,         // bad tag reported, no rewrite
    input way_mask_t                               tag_s2_ways_i,      // may be reported by S2 now

    // Unit queries and their answers
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_info_t [MaxMshrs-1:0] mshr_info_i,
    input sb_fwd_t sb_fwd_i,  // draining_hit is for the store buffer itself
    /* verilator lint_on UNUSEDSIGNAL */
    input way_mask_t upgrade_ways_i,
    input owed_read_t [OwedReads-1:0] owed_reads_i,
    input logic sweep_owed_i,  // the sweep pass in S2 may owe a read on this set
    input way_idx_t sweep_way_i,
    input way_mask_t hold_query_ways_i,
    input way_mask_t way_disabled_i,
    input miss_match_t miss_match_i,
    input wbb_match_t wbb_match_i,
    input logic rsv_query_valid_i,
    input way_idx_t repl_victim_i,
    input logic repl_none_i,
    input logic [RmwLocks-1:0] rmw_lock_valid_i,
    input set_idx_t [RmwLocks-1:0] rmw_lock_set_i,
    input way_idx_t [RmwLocks-1:0] rmw_lock_way_i,
    input word_idx_t [RmwLocks-1:0] rmw_lock_word_i,

    // Store of the pass in S2
    input logic       s2_store_fwd_i,
    input byte_mask_t s2_store_mask_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input core_req_t  s2_core_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input line_addr_t s2_line_i,

    output line_addr_t line_o,
    output way_mask_t  hit_ways_o,
    output way_mask_t  repl_valid_ways_o,
    output way_mask_t  repl_exclude_o,
    output s1_result_t result_o,
    output tag_err_t   tag_err_o
);

  `include "mkl1_ecc.svh"

  // ---------------------------------------------------------------------------
  // TAG HELPERS
  // ---------------------------------------------------------------------------
  typedef logic [TagWidth-1:0] tag_t;

  // Set bits past the build's count are unused in small builds
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tag_t tag_of(line_addr_t line);
    logic [SetBits-1:0] unused_set;
    unused_set = line[SetBits-1:0];
    return line[LineAddrWidth-1:SetBits];
  endfunction

  function automatic line_addr_t line_from(tag_t tag, set_idx_t set);
    return {tag, set[SetBits-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // TAG COMPARE
  // ---------------------------------------------------------------------------
  // Tags as S1 compares them. The MSHR's tag stands in for an SM_A way
  // whether or not the stored one fails parity, because the two are equal
  // while the MSHR waits, and this keeps the parity tree off the select.
  way_mask_t               fix_ways;
  tag_t      [MaxWays-1:0] fix_tag;
  mshr_idx_t [MaxWays-1:0] fix_mshr;
  way_mask_t               known_ways;
  tag_t      [MaxWays-1:0] tag;

  // A pass that read no tags (a fill) compares what the port last gave, so no
  // MSHR tag may stand in there and make a second way hit.
  always_comb begin
    fix_ways   = '0;
    fix_tag    = '0;
    fix_mshr   = '0;
    known_ways = '0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (reads_tags(
              op_i.kind
          ) && mshr_info_i[mshr].valid && mshr_info_i[mshr].state == MshrSmA && set_of(
              mshr_info_i[mshr].line, NumSets
          ) == op_i.set) begin
        fix_ways[mshr_info_i[mshr].way]   = 1'b1;
        fix_tag[mshr_info_i[mshr].way]    = tag_of(mshr_info_i[mshr].line);
        fix_mshr[mshr_info_i[mshr].way]   = mshr_idx_t'(mshr);
        known_ways[mshr_info_i[mshr].way] = tag_seen_i[mshr];
      end
    end
    if (reads_tags(op_i.kind) && tag_fix_i.valid && tag_fix_i.set == op_i.set) begin
      fix_ways[tag_fix_i.way]   = 1'b1;
      fix_tag[tag_fix_i.way]    = tag_of(tag_fix_i.line);
      known_ways[tag_fix_i.way] = 1'b1;
    end
    for (int unsigned way = 0; way < MaxWays; way++) begin
      tag[way] = fix_ways[way] ? fix_tag[way] : tag_rdata_i[way];
    end
  end

  // Line addressed by the pass
  way_idx_t given_way;

  always_comb begin
    given_way = '0;
    unique case (op_i.kind)
      MainCore: line_o = {ppn_i, op_i.core.offset[PageOffsetWidth-1:LineOffsetWidth]};
      MainSnpLookup, MainSnpData: line_o = op_i.snp.line;
      MainFill: line_o = op_i.fill.line;
      MainSbOwn: line_o = op_i.own.line;
      MainPrefetch: line_o = op_i.pf.line;
      MainEvict: begin
        given_way = op_i.evict.way;
        line_o = line_from(tag[op_i.evict.way], op_i.set);
      end
      MainSweep: begin
        given_way = op_i.maint.way;
        line_o = op_i.maint.by_addr ? op_i.maint.line : line_from(tag[op_i.maint.way], op_i.set);
      end
      default: line_o = '0;
    endcase
  end

  // Tag compare against the late page index
  way_mask_t valid_ways;
  way_mask_t parity_ways;
  logic      by_way;

  assign by_way = op_i.kind == MainEvict || (op_i.kind == MainSweep && !op_i.maint.by_addr);

  always_comb begin
    valid_ways  = '0;
    hit_ways_o  = '0;
    parity_ways = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      valid_ways[way] = state_i[way].mesi != MesiI;
      parity_ways[way] = valid_ways[way] && tag_parity_error_i[way] && !fix_ways[way];
      hit_ways_o[way] = valid_ways[way] && (!tag_parity_error_i[way] || fix_ways[way]) &&
          tag[way] == tag_of(line_o);
    end
    if (by_way) begin
      hit_ways_o = '0;
      hit_ways_o[given_way] = valid_ways[given_way];
      parity_ways = '0;
    end
    if (op_i.kind == MainSnpData) begin
      hit_ways_o = hit_ways_o & (way_mask_t'(1) << op_i.snp.way);
    end
  end

  way_idx_t hit_way;

  always_comb begin
    hit_way = given_way;
    for (int way = int'(NumWays) - 1; way >= 0; way--) begin
      if (hit_ways_o[way]) hit_way = way_idx_t'(way);
    end
  end

  // The syndrome of every way is formed beside the tag compare, and the hit
  // ways pick word and syndrome directly.
  ecc_t       [MaxWays-1:0] way_syndrome;
  code_word_t               word_code;
  ecc_t                     syndrome;

  always_comb begin
    word_code = '0;
    syndrome  = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      way_syndrome[way] = EnableSecded ? ecc_syndrome(
          word_rdata_i[way][WordWidth-1:0], word_rdata_i[way][CodeWidth-1:WordWidth]) : '0;
      if (hit_ways_o[way]) begin
        word_code |= word_rdata_i[way];
        syndrome |= way_syndrome[way];
      end
    end
    for (int unsigned way = NumWays; way < MaxWays; way++) begin
      way_syndrome[way] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // REPLACEMENT
  // ---------------------------------------------------------------------------
  way_mask_t sm_a_ways;
  way_mask_t upgrade_ways;
  way_mask_t reserved_ways;
  way_mask_t evicting_ways;

  always_comb begin
    sm_a_ways     = '0;
    reserved_ways = '0;
    evicting_ways = '0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_info_i[mshr].valid && mshr_info_i[mshr].state == MshrSmA && set_of(
              mshr_info_i[mshr].line, NumSets
          ) == op_i.set) begin
        sm_a_ways[mshr_info_i[mshr].way] = 1'b1;
      end
    end
    // The miss queues show an upgrade's way from the cycle after it leaves
    // S2. A core access in S1 in that very cycle replays if it picks it.
    upgrade_ways = upgrade_ways_i;
    // A shared fill in S2 under a waiting store turns its MSHR into an
    // upgrade of the fill's way. A core access that picks that way replays
    // in S2, as on any way the pass ahead wrote.
    for (int unsigned way = 0; way < NumWays; way++) begin
      reserved_ways[way] = state_i[way].reserved;
      evicting_ways[way] = state_i[way].evicting;
    end
  end

  // No miss takes a way with an eviction read owed. A read that the sweep
  // pass in S2 decides now reaches its queue only in the next cycle, so its
  // way is left out here already.
  way_mask_t owed_ways;

  always_comb begin
    owed_ways = '0;
    for (int unsigned read = 0; read < OwedReads; read++) begin
      if (owed_reads_i[read].valid && owed_reads_i[read].set == op_i.set) begin
        owed_ways[owed_reads_i[read].way] = 1'b1;
      end
    end
    if (sweep_owed_i) begin
      owed_ways[sweep_way_i] = 1'b1;
    end
  end

  assign repl_valid_ways_o = valid_ways | reserved_ways;
  assign repl_exclude_o = reserved_ways | evicting_ways | hold_query_ways_i | sm_a_ways
                          | upgrade_ways | way_disabled_i | owed_ways;

  // ---------------------------------------------------------------------------
  // FORWARDING AND WORD LOCKS
  // ---------------------------------------------------------------------------
  // Queries answer from registers, so the store of the S2 pass of this cycle
  // is folded in here.
  byte_mask_t fwd_mask;
  word_t      fwd_data;
  logic       locked;
  way_mask_t  locked_ways;

  always_comb begin
    fwd_mask = sb_fwd_i.mask;
    fwd_data = sb_fwd_i.data;
    if (s2_store_fwd_i && s2_core_i.thread == op_i.core.thread && s2_line_i == line_o
        && s2_core_i.offset[LineOffsetWidth-1:3] == op_i.core.offset[LineOffsetWidth-1:3]) begin
      fwd_data = merge_bytes(fwd_data, s2_core_i.data, s2_store_mask_i);
      fwd_mask = fwd_mask | s2_store_mask_i;
    end

    locked = 1'b0;
    locked_ways = '0;
    for (int unsigned slot = 0; slot < RmwLocks; slot++) begin
      locked |= rmw_lock_valid_i[slot] && rmw_lock_set_i[slot] == op_i.set
                && rmw_lock_word_i[slot] == op_i.core.offset[LineOffsetWidth-1:3];
      if (rmw_lock_valid_i[slot] && rmw_lock_set_i[slot] == op_i.set) begin
        locked_ways[rmw_lock_way_i[slot]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT RECORD
  // ---------------------------------------------------------------------------
  always_comb begin
    result_o = '0;
    result_o.line = line_o;
    result_o.hit = |hit_ways_o;
    result_o.way = hit_way;
    result_o.state = state_i[hit_way];
    result_o.parity_error = parity_ways;
    // An upgrade still in a miss queue, or leaving S2 now, counts as SM_A
    result_o.sm_a = miss_match_i.hit && miss_match_i.state == MshrSmA;
    result_o.upgrade_ways = upgrade_ways;
    result_o.miss = miss_match_i;
    result_o.joined = miss_match_i.hit;
    result_o.wbb = wbb_match_i;
    result_o.held = hold_query_ways_i;
    // The S2 pass and the drain of this cycle are folded in from their
    // registered records in S2
    result_o.rsv_valid = rsv_query_valid_i;
    result_o.fwd_mask = fwd_mask;
    result_o.fwd_data = fwd_data;
    result_o.coalesce_hit = sb_fwd_i.coalesce_hit;
    result_o.locked = locked;
    result_o.locked_ways = locked_ways;
    result_o.victim = repl_victim_i;
    result_o.victim_none = repl_none_i;
    result_o.victim_state = state_i[repl_victim_i];
    result_o.victim_line = line_from(tag[repl_victim_i], op_i.set);
    result_o.word_code = word_code;
    result_o.syndrome = syndrome;
  end

  // ---------------------------------------------------------------------------
  // TAG ERRORS
  // ---------------------------------------------------------------------------
  // A pass reports one error, so with several bad SM_A tags in the set it
  // must name one that is neither pending nor reported, or the others stay
  // hidden behind it until their Comps write them. The way that the pass in
  // S2 may report in this cycle comes last, because S2 marks it only now.
  way_idx_t  bad_way;
  way_mask_t pick_ways;

  always_comb begin
    tag_err_o = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      tag_err_o.fixed_ways[way] = !by_way && valid_ways[way] && tag_parity_error_i[way]
          && fix_ways[way];
    end
    tag_err_o.fresh_ways = tag_err_o.fixed_ways & ~known_ways;
    pick_ways = tag_err_o.fresh_ways & ~tag_s2_ways_i;
    if (pick_ways == '0) pick_ways = tag_err_o.fresh_ways;
    if (pick_ways == '0) pick_ways = tag_err_o.fixed_ways;
    for (int way = int'(NumWays) - 1; way >= 0; way--) begin
      if (pick_ways[way]) tag_err_o.fix_way = way_idx_t'(way);
    end
    bad_way = tag_err_o.fix_way;
    for (int way = int'(NumWays) - 1; way >= 0; way--) begin
      if (parity_ways[way]) bad_way = way_idx_t'(way);
    end
    tag_err_o.fix_line  = line_from(tag[tag_err_o.fix_way], op_i.set);
    tag_err_o.fix_mshr  = fix_mshr[tag_err_o.fix_way];
    tag_err_o.fix_known = tag_err_o.fresh_ways == '0;
    tag_err_o.bad_line  = line_from(tag_rdata_i[bad_way], op_i.set);
    tag_err_o.bad_dirty = state_i[bad_way].mesi == MesiM;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // A pass that read no tags (an empty slot, a fill) compares the last set
  // read against its own set's state, and its hit ways are never used
  `MKL1_ASSERT(PipeOneHitWay, reads_tags(op_i.kind) |-> $onehot0(hit_ways_o))

  // The way handed to S2 is a fresh one whenever the pass sees any
  `MKL1_ASSERT(PipeTagFixFresh,
               tag_err_o.fresh_ways != '0 |-> tag_err_o.fresh_ways[tag_err_o.fix_way])

  // An eviction read finds its way holding the line it was decided for, or
  // no line. A tag that fails parity is left to the error reports.
  `MKL1_ASSERT(PipeEvictLineKept,
               op_i.kind == MainEvict && valid_ways[given_way] && !tag_parity_error_i[given_way]
               |-> line_o == op_i.evict.line)

  // A queued upgrade's way holds its line until a removal, which reserves the
  // way for the fill and ends the upgrade in the same cycle
  `MKL1_ASSERT(PipeUpgradeWayHeld,
               reads_tags(op_i.kind) |-> (upgrade_ways_i & ~valid_ways & ~reserved_ways) == '0)

endmodule
