// Unit testbench of the miss queues and the MSHR file against a reference model.
module tb_mshr
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned SbDepth = DefSbDepth,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter int unsigned NumWbb = DefWbb,
    parameter int unsigned PrefetchAge = PrefetchAgeCycles
);

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned PoolLines = NumMshrs * 2 + 8;
  localparam bit FullBuild = NumThreads == 8 && NumMshrs == 16 && MqDepth == 4 && NumWbb == 4;
  // MSHRs a prefetch needs spare after the queued misses: two, or one in a
  // build of fewer than eight
  localparam int unsigned PrefetchReserve = NumMshrs < 8 ? 1 : 2;
  // Too few MSHRs leave prefetch_ok low for good, so no hardware prefetch enters
  localparam bit HwPrefetchPossible = NumMshrs >= PrefetchReserve;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic miss_valid;
  miss_t miss;
  line_addr_t match_line;
  miss_match_t match;
  thread_mask_t mq_room;
  thread_mask_t mq_demand_free;
  thread_mask_t miss_idle;
  logic prefetch_ok;
  logic prefetch_drop;
  mshr_info_t [MaxMshrs-1:0] info;
  logic req_valid;
  l2_send_t req;
  logic req_ready;
  logic evict_valid;
  evict_req_t evict;
  logic evict_ready;
  logic evict_first;
  logic sweep_busy;
  way_idx_t sweep_way;
  logic evict_done_valid;
  logic [MshrIdxWidth:0] evict_done_tag;
  logic dat_valid;
  mshr_idx_t dat_mshr;
  logic [MaxWbb-1:0] wbb_free;
  logic fill_valid;
  fill_done_t fill;
  logic removed_valid;
  line_ref_t removed;
  owed_read_t [OwedReads-1:0] owed_reads = '0;
  logic wake_valid;
  wake_t wake;

  // miss queue to MSHR file
  logic arrive_mshr_hit;
  logic mq_match_hit;
  logic mq_match_own;
  logic mq_match_upgrade;
  way_idx_t mq_match_way;
  logic mq_match_hw_only;
  mq_count_t [MaxThreads-1:0] mq_free;
  mshr_count_t mshr_spare;
  set_idx_t upgrade_set;
  way_mask_t upgrade_ways;
  logic alloc_valid;
  miss_t alloc;
  logic alloc_own;
  logic alloc_ready;
  logic [MshrIdxWidth:0] free_count;

  always #5 clk = !clk;

  mkl1_miss_queue #(
      .NumThreads(NumThreads),
      .NumSets(NumSets),
      .NumWays(NumWays),
      .NumMshrs(NumMshrs),
      .SbDepth(SbDepth),
      .MqDepth(MqDepth),
      .NumWbb(NumWbb),
      .PrefetchAge(PrefetchAge)
  ) u_miss_queue (
      .clk_i(clk),
      .rst_ni(rst_n),
      .miss_valid_i(miss_valid),
      .miss_i(miss),
      .arrive_mshr_hit_i(arrive_mshr_hit),
      .prefetch_ok_o(prefetch_ok),
      .prefetch_drop_o(prefetch_drop),
      .miss_match_line_i(match_line),
      .mq_match_hit_o(mq_match_hit),
      .mq_match_own_o(mq_match_own),
      .mq_match_upgrade_o(mq_match_upgrade),
      .mq_match_way_o(mq_match_way),
      .mq_match_hw_only_o(mq_match_hw_only),
      .upgrade_set_i(upgrade_set),
      .upgrade_ways_o(upgrade_ways),
      .mq_room_o(mq_room),
      .mq_demand_free_o(mq_demand_free),
      .miss_idle_o(miss_idle),
      .mq_free_o(mq_free),
      .mshr_spare_o(mshr_spare),
      .alloc_valid_o(alloc_valid),
      .alloc_o(alloc),
      .alloc_own_o(alloc_own),
      .alloc_ready_i(alloc_ready),
      .mshr_free_count_i(free_count),
      .fill_done_valid_i(fill_valid),
      .fill_done_i(fill),
      .line_removed_valid_i(removed_valid),
      .line_removed_i(removed),
      .wbb_free_i(wbb_free),
      .mshr_wake_valid_o(wake_valid),
      .mshr_wake_o(wake)
  );

  mkl1_mshr #(
      .NumThreads(NumThreads),
      .NumSets(NumSets),
      .NumWays(NumWays),
      .NumMshrs(NumMshrs),
      .SbDepth(SbDepth),
      .MqDepth(MqDepth),
      .NumWbb(NumWbb)
  ) u_mshr (
      .clk_i(clk),
      .rst_ni(rst_n),
      .miss_valid_i(miss_valid),
      .miss_i(miss),
      .arrive_mshr_hit_o(arrive_mshr_hit),
      .miss_match_line_i(match_line),
      .mq_match_hit_i(mq_match_hit),
      .mq_match_own_i(mq_match_own),
      .mq_match_upgrade_i(mq_match_upgrade),
      .mq_match_way_i(mq_match_way),
      .mq_match_hw_only_i(mq_match_hw_only),
      .miss_match_o(match),
      .alloc_valid_i(alloc_valid),
      .alloc_i(alloc),
      .alloc_own_i(alloc_own),
      .alloc_ready_o(alloc_ready),
      .mshr_free_count_o(free_count),
      .mshr_info_o(info),
      .req_valid_o(req_valid),
      .req_o(req),
      .req_ready_i(req_ready),
      .evict_req_valid_o(evict_valid),
      .evict_req_o(evict),
      .evict_req_ready_i(evict_ready),
      .evict_req_done_valid_i(evict_done_valid),
      .evict_req_done_tag_i(evict_done_tag),
      .evict_req_first_o(evict_first),
      .sweep_busy_i(sweep_busy),
      .sweep_way_i(sweep_way),
      .dat_received_valid_i(dat_valid),
      .dat_received_mshr_i(dat_mshr),
      .fill_done_valid_i(fill_valid),
      .fill_done_i(fill),
      .line_removed_valid_i(removed_valid),
      .line_removed_i(removed),
      .owed_reads_i(owed_reads)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // The model keeps each thread's queue as a list in arrival order and
  // predicts every output of the two units cycle by cycle.
  typedef struct {
    bit primary_wait;  // primary without an MSHR yet
    miss_kind_e kind;
    line_addr_t line;
    way_idx_t way;
    bit upgrade;
    bit victim_dirty;
    line_addr_t victim_line;
    bit wbb_wait;
    wbb_idx_t wbb;
    bit own;
    int rank;  // class in allocation: 0 demand, 1 ownership, 2 prefetch
    bit hw_only;
    int age;  // cycles queued, held at PrefetchAge
    longint seq;
  } model_entry_t;

  typedef struct {
    bit valid;
    line_addr_t line;
    way_idx_t way;
    bit present;
    bit own;
    bit victim;
    bit evict_sent;
    line_addr_t victim_line;
    bit sent;
    bit sent_unique;
    bit received;
    bit hw_only;
    bit owed;  // an eviction read was owed on the way in the cycle before
  } model_mshr_t;

  model_entry_t model_queue[NumThreads][$];
  model_mshr_t model_mshr[NumMshrs];
  int model_rr_last;
  int model_mq_free[MaxThreads];
  int model_spare;  // MSHRs free less queued primaries, registered, may be negative
  bit model_drop;
  bit model_wake_valid;
  wake_t model_wake;
  bit [MaxWbb-1:0] model_wbb_free_prev;
  longint model_seq;

  // how often the model saw each case, to show that random traffic reaches it
  int stat_full;
  int stat_follow;
  int stat_cross_thread;
  int stat_continue;
  int stat_lost_upgrade;
  int stat_wbb_wait;
  int stat_victim;
  int stat_clean_unique;
  int stat_grant_event;
  int stat_hw_sent;
  int stat_hw_joined;
  int stat_hw_no_room;
  int stat_hw_filled;
  int stat_aged;
  int stat_pf_held;

  function automatic bit kind_joins_unique(miss_kind_e kind);
    return kind == MissStore || kind == MissAmo || kind == MissSc;
  endfunction

  function automatic bit kind_unique(miss_kind_e kind);
    return kind == MissStore || kind == MissAmo || kind == MissSc || kind == MissPrefetchW;
  endfunction

  function automatic bit kind_demand(miss_kind_e kind);
    return kind == MissLoad || kind == MissLr || kind == MissAmo || kind == MissSc;
  endfunction

  function automatic bit kind_prefetch(miss_kind_e kind);
    return kind == MissPrefetchR || kind == MissPrefetchW;
  endfunction

  function automatic int kind_class(miss_kind_e kind);
    if (kind_demand(kind)) return 0;
    if (kind == MissStore) return 1;
    return 2;
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < NumThreads; t++) model_queue[t].delete();
    for (int i = 0; i < NumMshrs; i++) model_mshr[i] = '{default: 0};
    model_rr_last = NumThreads - 1;
    for (int t = 0; t < MaxThreads; t++) model_mq_free[t] = 0;
    model_spare = 0;
    model_drop = 0;
    model_wake_valid = 0;
    model_wake = '0;
    model_wbb_free_prev = '0;
    model_seq = 0;
  endfunction

  function automatic int model_mshr_of(line_addr_t line);
    for (int i = 0; i < NumMshrs; i++) begin
      if (model_mshr[i].valid && model_mshr[i].line == line) return i;
    end
    return -1;
  endfunction

  function automatic bit model_primary_of(line_addr_t line, output int thread, output int pos);
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 0; k < model_queue[t].size(); k++) begin
        if (model_queue[t][k].primary_wait && model_queue[t][k].line == line) begin
          thread = t;
          pos = k;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  function automatic mshr_state_e model_state(int i);
    model_mshr_t m = model_mshr[i];
    if (!m.valid) return MshrIdle;
    if (m.received) return MshrFillPending;
    if (m.present) return MshrSmA;
    if (m.victim) return MshrWaitVictim;
    if (m.sent) return m.sent_unique ? MshrImD : MshrIsD;
    return m.own ? MshrImD : MshrIsD;
  endfunction

  function automatic bit model_room(int t);
    int others = 0;
    for (int k = 0; k < model_queue[t].size(); k++)
    if (!kind_demand(model_queue[t][k].kind)) others++;
    return others < MqDepth - 1;
  endfunction

  function automatic bit model_demand_free(int t);
    for (int k = 0; k < model_queue[t].size(); k++)
    if (kind_demand(model_queue[t][k].kind)) return 0;
    return 1;
  endfunction

  // A prefetch arrives while PrefetchReserve MSHRs are spare, and is granted
  // while that many stay free after the other queued misses
  function automatic bit model_pf_ok();
    return model_spare >= int'(PrefetchReserve);
  endfunction

  function automatic bit model_pf_grant_ok();
    return model_spare + 1 >= int'(PrefetchReserve);
  endfunction

  function automatic miss_match_t model_match(line_addr_t line);
    miss_match_t result = '0;
    int m = model_mshr_of(line);
    if (m >= 0) begin
      result.hit = 1;
      result.mshr_hit = 1;
      result.mshr = mshr_idx_t'(m);
      result.state = model_state(m);
      result.data_received = model_mshr[m].received;
      result.own = model_mshr[m].own || model_mshr[m].present;
      result.way = model_mshr[m].way;
      result.hw_only = model_mshr[m].hw_only;
      return result;
    end
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 0; k < model_queue[t].size(); k++) begin
        model_entry_t e = model_queue[t][k];
        if (e.line != line) continue;
        result.hit = 1;
        result.own |= e.own || kind_joins_unique(e.kind);
        if (e.primary_wait) begin
          result.way = e.way;
          result.hw_only = e.hw_only;
          if (e.upgrade) result.state = MshrSmA;
        end
      end
    end
    return result;
  endfunction

  // Ways of queued upgrades in the set, which the pipeline keeps from victim choice
  function automatic way_mask_t model_upgrade_ways(set_idx_t set);
    way_mask_t result = '0;
    for (int t = 0; t < NumThreads; t++) begin
      foreach (model_queue[t][k]) begin
        model_entry_t e = model_queue[t][k];
        if (e.primary_wait && e.upgrade && int'(e.line) % NumSets == int'(set)) result[e.way] = 1;
      end
    end
    return result;
  endfunction

  function automatic bit model_sendable(int i);
    return model_mshr[i].valid && !model_mshr[i].sent && !model_mshr[i].victim
        && !model_mshr[i].received && !model_mshr[i].owed;
  endfunction

  function automatic bit model_owed_on(line_addr_t line, way_idx_t way);
    for (int k = 0; k < OwedReads; k++) begin
      if (owed_reads[k].valid && owed_reads[k].set == set_of(line) && owed_reads[k].way == way) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic l2_req_op_e model_req_op(int i);
    if (model_mshr[i].present) return ReqCleanUnique;
    if (model_mshr[i].own) return ReqReadUnique;
    return ReqReadShared;
  endfunction

  function automatic bit model_needs_evict(int i);
    return model_mshr[i].valid && model_mshr[i].victim && !model_mshr[i].evict_sent;
  endfunction

  // A prefetch queued for PrefetchAge cycles is allocated as an ownership request
  function automatic int model_rank(model_entry_t e);
    if (e.rank == 2 && e.age >= PrefetchAge) return 1;
    return e.rank;
  endfunction

  // Demand before ownership before prefetch, by the most urgent request that
  // has joined the entry, round robin over threads after the last grant,
  // oldest entry first within the thread
  function automatic bit model_eligible(model_entry_t e);
    return e.primary_wait && !e.wbb_wait && (model_rank(e) < 2 || model_pf_grant_ok());
  endfunction

  function automatic bit model_candidate(output int thread, output int pos);
    int best_class = 3;
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 0; k < model_queue[t].size(); k++) begin
        model_entry_t e = model_queue[t][k];
        if (model_eligible(e) && model_rank(e) < best_class) best_class = model_rank(e);
        if (e.primary_wait && !e.wbb_wait && model_rank(e) == 2 && !model_pf_grant_ok()) begin
          stat_pf_held++;
        end
      end
    end
    if (best_class == 3) return 0;
    for (int step = 1; step <= NumThreads; step++) begin
      int t = (model_rr_last + step) % NumThreads;
      longint oldest = -1;
      int oldest_pos = -1;
      for (int k = 0; k < model_queue[t].size(); k++) begin
        model_entry_t e = model_queue[t][k];
        if (model_eligible(e) && model_rank(e) == best_class) begin
          if (oldest_pos < 0 || e.seq < oldest) begin
            oldest = e.seq;
            oldest_pos = k;
          end
        end
      end
      if (oldest_pos >= 0) begin
        thread = t;
        pos = oldest_pos;
        return 1;
      end
    end
    return 0;
  endfunction

  // One clock edge of the model. req_index and evict_index name the MSHRs
  // whose request or eviction left in this cycle, or -1.
  function automatic void model_step(
      bit in_miss_valid, miss_t in_miss, bit in_fill_valid, fill_done_t in_fill,
      bit in_removed_valid, line_ref_t in_removed, bit in_dat_valid, mshr_idx_t in_dat_mshr,
      bit in_evict_done_valid, logic [MshrIdxWidth:0] in_evict_done_tag,
      bit [MaxWbb-1:0] in_wbb_free, int req_index, int evict_index);
    model_mshr_t next_mshr[NumMshrs];
    int free_count_now = 0;
    int pending_now = 0;
    int free_slot = -1;
    int primary_thread;
    int primary_pos;
    bit follower;
    bit take;
    bit unique_join;
    bit any_join;
    bit alloc_fire;
    int cand_thread;
    int cand_pos;
    model_entry_t cand;
    thread_mask_t wake_threads = '0;
    thread_mask_t own_threads = '0;

    for (int i = 0; i < NumMshrs; i++) begin
      if (!model_mshr[i].valid) begin
        free_count_now++;
        if (free_slot < 0) free_slot = i;
      end
    end
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 0; k < model_queue[t].size(); k++)
      if (model_queue[t][k].primary_wait) pending_now++;
    end

    follower = in_miss_valid && (model_mshr_of(in_miss.line) >= 0 ||
                                 model_primary_of(in_miss.line, primary_thread, primary_pos));
    if (follower) stat_follow++;
    if (follower && kind_joins_unique(in_miss.kind)) begin
      for (int t = 0; t < NumThreads; t++) begin
        if (t == int'(in_miss.thread)) continue;
        for (int k = 0; k < model_queue[t].size(); k++) begin
          if (model_queue[t][k].line == in_miss.line && !kind_unique(model_queue[t][k].kind)) begin
            stat_cross_thread++;
          end
        end
      end
    end
    take = in_miss_valid && !(kind_prefetch(in_miss.kind) && (follower || !model_pf_ok()));
    model_drop = in_miss_valid && kind_prefetch(in_miss.kind) && !follower && !model_pf_ok();
    unique_join = in_miss_valid && kind_joins_unique(in_miss.kind);
    any_join = in_miss_valid && !kind_prefetch(in_miss.kind);
    if (any_join && model_match(in_miss.line).hw_only) stat_hw_joined++;
    for (int t = 0; t < MaxThreads; t++) begin
      bit arrive = take && int'(in_miss.thread) == t;
      model_mq_free[t] = t < NumThreads ? MqDepth - model_queue[t].size() - arrive : 0;
      if (t < NumThreads && model_mq_free[t] < MqMinFreeEntries) stat_hw_no_room++;
    end
    if (in_miss_valid && !follower && take && in_miss.wbb_wait) stat_wbb_wait++;
    if (in_miss_valid && !follower && take && in_miss.victim_dirty) stat_victim++;
    alloc_fire = model_candidate(cand_thread, cand_pos) && free_count_now > 0;
    if (free_count_now == 0 && pending_now > 0) stat_full++;
    if (alloc_fire) cand = model_queue[cand_thread][cand_pos];

    // MSHRs
    for (int i = 0; i < NumMshrs; i++) begin
      model_mshr_t m = model_mshr[i];
      next_mshr[i] = m;
      if (!m.valid) continue;
      if (unique_join && m.line == in_miss.line) next_mshr[i].own = 1;
      if (any_join && m.line == in_miss.line) next_mshr[i].hw_only = 0;
      if (req_index == i) begin
        next_mshr[i].sent = 1;
        next_mshr[i].sent_unique = m.own || m.present;
      end
      if (evict_index == i) next_mshr[i].evict_sent = 1;
      if (in_evict_done_valid && in_evict_done_tag == {1'b0, mshr_idx_t'(i)}) begin
        next_mshr[i].victim = 0;
      end
      if (in_dat_valid && in_dat_mshr == mshr_idx_t'(i)) next_mshr[i].received = 1;
      if (in_removed_valid && m.present && removes(in_removed, m.line, m.way)) begin
        stat_lost_upgrade++;
        next_mshr[i].present = 0;
        next_mshr[i].own = 1;
      end
      if (in_fill_valid && in_fill.mshr == mshr_idx_t'(i)) begin
        if (m.hw_only) stat_hw_filled++;
        if (m.own && in_fill.grant == MesiS) begin
          stat_continue++;
          next_mshr[i].present = 1;
          next_mshr[i].way = in_fill.way;
          next_mshr[i].sent = 0;
          next_mshr[i].sent_unique = 0;
          next_mshr[i].received = 0;
        end else begin
          next_mshr[i] = '{default: 0};
        end
      end
    end
    if (alloc_fire) begin
      model_mshr_t m = '{default: 0};
      if ((unique_join && in_miss.line == cand.line)
          || (in_removed_valid && cand.upgrade && removes(in_removed, cand.line, cand.way))) begin
        stat_grant_event++;
      end
      m.valid = 1;
      m.line = cand.line;
      m.way = cand.way;
      m.present = cand.upgrade && !(in_removed_valid && removes(in_removed, cand.line, cand.way));
      m.own = cand.own || cand.upgrade || (unique_join && in_miss.line == cand.line);
      m.victim = cand.victim_dirty && !cand.upgrade;
      m.victim_line = cand.victim_line;
      m.hw_only = cand.hw_only && !(any_join && in_miss.line == cand.line);
      next_mshr[free_slot] = m;
      model_rr_last = cand_thread;
    end

    // Queues
    for (int t = 0; t < NumThreads; t++) begin
      model_entry_t kept[$];
      for (int k = 0; k < model_queue[t].size(); k++) begin
        model_entry_t e = model_queue[t][k];
        bit released;
        released = in_fill_valid && !e.primary_wait && e.line == in_fill.line &&
            (!kind_unique(e.kind) || in_fill.grant != MesiS);
        if (released) begin
          if (kind_demand(e.kind)) wake_threads[t] = 1;
          if (e.kind == MissStore) own_threads[t] = 1;
          continue;
        end
        if (e.wbb_wait && in_wbb_free[e.wbb]) e.wbb_wait = 0;
        if (in_removed_valid && e.primary_wait && e.upgrade && removes(in_removed, e.line, e.way)) begin
          e.upgrade = 0;
        end
        if (unique_join && e.primary_wait && e.line == in_miss.line) e.own = 1;
        if (any_join && e.line == in_miss.line) e.hw_only = 0;
        if (take && follower && e.primary_wait && e.line == in_miss.line
            && kind_class(in_miss.kind) < e.rank) begin
          e.rank = kind_class(in_miss.kind);
        end
        if (e.primary_wait && e.age < PrefetchAge) e.age++;
        if (alloc_fire && t == cand_thread && k == cand_pos) begin
          if (model_rank(cand) != cand.rank) stat_aged++;
          e.primary_wait = 0;
        end
        kept.push_back(e);
      end
      model_queue[t] = kept;
    end
    if (take) begin
      model_entry_t e;
      e.primary_wait = 0;
      e.way = '0;
      e.upgrade = 0;
      e.victim_dirty = 0;
      e.victim_line = '0;
      e.wbb_wait = 0;
      e.wbb = '0;
      e.own = 0;
      e.kind = in_miss.kind;
      e.line = in_miss.line;
      e.rank = kind_class(in_miss.kind);
      e.hw_only = 0;
      e.age = 0;
      e.seq = model_seq++;
      if (!follower) begin
        e.primary_wait = 1;
        e.way = in_miss.way;
        e.upgrade = in_miss.upgrade;
        e.victim_dirty = in_miss.victim_dirty && !in_miss.upgrade;
        e.victim_line = in_miss.victim_line;
        e.wbb_wait = in_miss.wbb_wait && !in_wbb_free[in_miss.wbb]
            && !model_wbb_free_prev[in_miss.wbb];
        e.wbb = in_miss.wbb;
        e.own = kind_unique(in_miss.kind);
        e.hw_only = in_miss.hw;
      end
      if (in_miss.hw) stat_hw_sent++;
      model_queue[in_miss.thread].push_back(e);
    end

    model_spare = free_count_now - pending_now - (take && !follower);
    for (int i = 0; i < NumMshrs; i++) begin
      next_mshr[i].owed = next_mshr[i].valid && model_owed_on(next_mshr[i].line, next_mshr[i].way);
    end
    model_wbb_free_prev = in_wbb_free;
    model_wake_valid = in_fill_valid;
    if (in_fill_valid) begin
      model_wake.threads = wake_threads;
      model_wake.own_threads = own_threads;
      model_wake.line = in_fill.line;
      model_wake.set = in_fill.set;
      model_wake.way = in_fill.way;
    end
    model_mshr = next_mshr;
  endfunction

  // ---------------------------------------------------------------------------
  // ENVIRONMENT STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    int index;
    l2_req_op_e op;
    line_addr_t line;
    longint due;
  } home_item_t;

  typedef struct {
    int index;
    mesi_e grant;
    bit with_data;
    longint dat_due;
    longint fill_due;
    bit dat_sent;
  } response_t;

  typedef struct {
    logic [MshrIdxWidth:0] tag;
    longint due;
  } evict_item_t;

  typedef struct {
    int thread;
    miss_kind_e kind;
    line_addr_t line;
    bit victim_dirty;
    bit wbb_wait;
    int wbb;
    bit issued;
    bit hw;
  } inject_t;

  typedef struct {
    longint cycle;
    l2_req_op_e op;
    line_addr_t line;
    int index;
  } req_record_t;

  typedef struct {
    longint cycle;
    line_addr_t line;
    int index;
  } alloc_record_t;

  typedef struct {
    longint cycle;
    thread_mask_t threads;
    line_addr_t line;
  } wake_record_t;

  longint cycle;
  int errors;
  bit running;

  // lines in the array: state and way
  mesi_e array_state[line_addr_t];
  way_idx_t array_way[line_addr_t];
  mesi_e last_grant[line_addr_t];
  bit home_busy[line_addr_t];

  home_item_t home_queue[$];
  response_t responses[$];
  evict_item_t evict_queue[$];
  inject_t injections[$];
  line_ref_t removals[$];

  bit parked[NumThreads];
  line_addr_t parked_line[NumThreads];
  miss_kind_e parked_kind[NumThreads];
  bit victim_open[line_addr_t];
  int wbb_open[line_addr_t];
  bit wbb_busy[NumWbb];
  longint wbb_until[NumWbb];
  longint wbb_since[NumWbb];
  bit wbb_freed[NumWbb];
  bit wbb_pulses;

  req_record_t req_log[$];
  alloc_record_t alloc_log[$];
  wake_record_t wake_log[$];
  int drop_count;
  mshr_info_t [MaxMshrs-1:0] info_prev;


  // knobs
  bit random_traffic;
  bit random_removals;
  bit random_wbb;
  bit l2_hold;
  int l2_release;
  int req_ready_mode;  // 0 random, 1 low, 2 high
  int evict_ready_mode;
  bit evict_done_hold;
  bit shared_grants;
  bit match_focus_on;
  line_addr_t match_focus;

  function automatic set_idx_t set_of(line_addr_t line);
    return set_idx_t'(line[SetIdxWidth-1:0]) & set_idx_t'(NumSets - 1);
  endfunction

  // A removal names the set and way it empties, since a tag parity drop
  // cannot name its line
  function automatic bit removes(line_ref_t removed, line_addr_t line, way_idx_t way);
    return removed.set == set_of(line) && removed.way == way;
  endfunction

  function automatic line_addr_t pool_line(int k);
    // spread over a few sets with distinct tags
    int value = k % 8 + 64 * (k / 8 + 1) + 'h100000;
    return line_addr_t'(value);
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // MISS BUILDER
  // ---------------------------------------------------------------------------
  // Builds the S2 miss as the pipeline would: a hit makes no miss, a line
  // already under a miss joins it, and any other miss reserves a way.
  function automatic bit build_miss(int thread, miss_kind_e kind, line_addr_t line,
                                    bit victim_dirty, bit wbb_wait, int wbb, output miss_t result,
                                    input bit hw = 0);
    miss_match_t found = model_match(line);
    bit present = array_state.exists(line);
    mesi_e state = present ? array_state[line] : MesiI;
    bit owned = present && (state == MesiE || state == MesiM);
    result = '0;
    if (kind_demand(kind)) begin
      if (!model_demand_free(thread) || parked[thread]) return 0;
    end else if (!model_room(thread)) begin
      return 0;
    end
    case (kind)
      MissLoad, MissLr, MissPrefetchR: if (present) return 0;
      MissSc: if (!present || owned) return 0;
      default: if (owned) return 0;
    endcase
    // a hardware prefetch pass is dropped in S2 on a match and for MSHR or
    // queue room, and a store's ownership request waits for queue room, so
    // neither reaches the queues then
    if (hw && (found.hit || !prefetch_ok || mq_free[thread] < MqMinFreeEntries)) return 0;
    if (kind == MissStore && mq_free[thread] < MqMinFreeEntries) return 0;
    result.hw = hw;
    result.thread = thread_id_t'(thread);
    result.kind = kind;
    result.line = line;
    result.upgrade = present;
    if (found.hit) begin
      result.merge = 1;
      result.way   = found.way;
    end else if (present) begin
      result.way = array_way[line];
    end else if (!(kind_prefetch(kind) && !prefetch_ok)) begin
      result.way = way_idx_t'($urandom_range(NumWays - 1));
      result.victim_dirty = victim_dirty;
      result.victim_line = line_addr_t'(42'h200000) + line_addr_t'($urandom_range(4095));
      // the buffer must have held the line when the pipeline looked in S1
      if (wbb_wait && wbb_busy[wbb] && wbb_since[wbb] + 2 <= cycle) begin
        result.wbb_wait = 1;
        result.wbb = wbb_idx_t'(wbb);
      end
    end
    return 1;
  endfunction

  function automatic miss_kind_e random_kind();
    int pick = $urandom_range(99);
    if (pick < 34) return MissLoad;
    if (pick < 58) return MissStore;
    if (pick < 64) return MissLr;
    if (pick < 72) return MissAmo;
    if (pick < 76) return MissSc;
    if (pick < 88) return MissPrefetchR;
    return MissPrefetchW;
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE ENGINE
  // ---------------------------------------------------------------------------
  function automatic void drive_idle();
    miss_valid = 0;
    miss = '0;
    fill_valid = 0;
    fill = '0;
    removed_valid = 0;
    removed = '0;
    dat_valid = 0;
    dat_mshr = '0;
    evict_done_valid = 0;
    evict_done_tag = '0;
    req_ready = 0;
    evict_ready = 0;
    sweep_busy = 0;
    sweep_way = '0;
    wbb_free = '1;
    match_line = pool_line(0);
    upgrade_set = '0;
  endfunction

  function automatic bit fill_ready(output int slot);
    foreach (responses[k]) begin
      if ((responses[k].dat_sent || !responses[k].with_data) && responses[k].fill_due <= cycle)
      begin
        slot = k;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void drive_cycle();
    int slot;
    bit s2_busy = 0;
    miss_t built;
    drive_idle();

    // S2 slot: injected miss, fill, removal, then random traffic
    if (injections.size() > 0) begin
      inject_t item = injections[0];
      if (build_miss(
              item.thread,
              item.kind,
              item.line,
              item.victim_dirty,
              item.wbb_wait,
              item.wbb,
              built,
              item.hw
          )) begin
        miss_valid = 1;
        miss = built;
        s2_busy = 1;
      end
    end
    if (!s2_busy && fill_ready(slot)) begin
      response_t r = responses[slot];
      fill_valid = 1;
      fill.mshr = mshr_idx_t'(r.index);
      fill.with_data = r.with_data;
      fill.line = model_mshr[r.index].line;
      fill.set = set_of(model_mshr[r.index].line);
      fill.way = model_mshr[r.index].way;
      fill.grant = r.grant;
      s2_busy = 1;
    end
    if (!s2_busy && removals.size() > 0) begin
      removed_valid = 1;
      removed = removals[0];
      s2_busy = 1;
    end
    if (!s2_busy && random_removals && $urandom_range(99) < 6 && array_state.size() > 0) begin
      line_addr_t lines[$];
      foreach (array_state[l]) if (!home_busy.exists(l)) lines.push_back(l);
      if (lines.size() > 0) begin
        line_addr_t victim = lines[$urandom_range(lines.size()-1)];
        removed_valid = 1;
        removed.line = victim;
        removed.set = set_of(victim);
        removed.way = array_way[victim];
        s2_busy = 1;
      end
    end
    if (!s2_busy && random_traffic && $urandom_range(99) < 55) begin
      int thread = $urandom_range(NumThreads - 1);
      miss_kind_e kind = random_kind();
      if (build_miss(
              thread,
              kind,
              pool_line(
                  $urandom_range(PoolLines - 1)
              ),
              $urandom_range(
                  99
              ) < 30,
              $urandom_range(
                  99
              ) < 20,
              $urandom_range(
                  NumWbb - 1
              ),
              built,
              kind_prefetch(
                  kind
              ) && $urandom_range(
                  1
              ) == 1
          )) begin
        miss_valid = 1;
        miss = built;
      end
    end

    // data received, one a cycle
    foreach (responses[k]) begin
      if (responses[k].with_data && !responses[k].dat_sent && responses[k].dat_due <= cycle) begin
        dat_valid = 1;
        dat_mshr  = mshr_idx_t'(responses[k].index);
        break;
      end
    end

    // eviction completions
    if (!evict_done_hold && evict_queue.size() > 0 && evict_queue[0].due <= cycle) begin
      evict_done_valid = 1;
      evict_done_tag   = evict_queue[0].tag;
    end

    req_ready   = req_ready_mode == 2 || (req_ready_mode == 0 && $urandom_range(99) < 80);
    evict_ready = evict_ready_mode == 2 || (evict_ready_mode == 0 && $urandom_range(99) < 60);
    // a way disable now and then, on a way that victims may already have
    if ($urandom_range(99) < 2) begin
      sweep_busy = !sweep_busy;
      sweep_way  = way_idx_t'($urandom_range(NumWays - 1));
    end
    // a freed buffer shows as a level, or as a pulse in the cycle after it frees
    for (int k = 0; k < NumWbb; k++) wbb_free[k] = wbb_pulses ? wbb_freed[k] : !wbb_busy[k];

    // query a line of interest or a random pool line
    if (match_focus_on) begin
      match_line = match_focus;
    end else if (miss_valid && $urandom_range(1) == 1) begin
      match_line = miss.line;
    end else begin
      match_line = pool_line($urandom_range(PoolLines - 1));
    end
    upgrade_set = set_idx_t'(int'(match_line) % NumSets);
  endfunction

  // ---------------------------------------------------------------------------
  // OUTPUT CHECKS
  // ---------------------------------------------------------------------------
  function automatic void check_outputs();
    miss_match_t expect_match;
    for (int t = 0; t < MaxThreads; t++) begin
      bit exist = t < NumThreads;
      bit room = exist && model_room(t);
      bit demand_free = exist && model_demand_free(t);
      bit idle = exist && model_queue[t].size() == 0;
      if (mq_room[t] !== room || mq_demand_free[t] !== demand_free || miss_idle[t] !== idle) begin
        fail($sformatf(
             "thread %0d levels room %b/%b demand %b/%b idle %b/%b",
             t,
             mq_room[t],
             room,
             mq_demand_free[t],
             demand_free,
             miss_idle[t],
             idle
             ));
      end
    end
    if (prefetch_ok !== model_pf_ok())
      fail($sformatf("prefetch_ok %b, model %b", prefetch_ok, model_pf_ok()));
    if (mshr_spare !== mshr_count_t'(model_spare < 0 ? 0 : model_spare))
      fail($sformatf("mshr_spare %0d, model %0d", mshr_spare, model_spare));
    for (int t = 0; t < MaxThreads; t++) begin
      if (mq_free[t] !== mq_count_t'(model_mq_free[t]))
        fail($sformatf("thread %0d mq_free %0d, model %0d", t, mq_free[t], model_mq_free[t]));
    end
    if (prefetch_drop !== model_drop)
      fail($sformatf("prefetch_drop %b, model %b", prefetch_drop, model_drop));
    if (wake_valid !== model_wake_valid) begin
      fail($sformatf("wake valid %b, model %b", wake_valid, model_wake_valid));
    end else if (wake_valid && wake !== model_wake) begin
      fail($sformatf(
           "wake threads %b line %h way %0d, model %b line %h way %0d",
           wake.threads,
           wake.line,
           wake.way,
           model_wake.threads,
           model_wake.line,
           model_wake.way
           ));
    end
    for (int i = 0; i < MaxMshrs; i++) begin
      mshr_info_t expect_info = '0;
      if (i < NumMshrs && model_mshr[i].valid) begin
        expect_info.valid = 1;
        expect_info.state = model_state(i);
        expect_info.line  = model_mshr[i].line;
        expect_info.way   = model_mshr[i].way;
        expect_info.own   = model_mshr[i].own || model_mshr[i].present;
        expect_info.hw_only = model_mshr[i].hw_only;
      end
      if (info[i] !== expect_info) begin
        fail($sformatf(
             "MSHR %0d info v%b %s %h w%0d o%b hw%b, model v%b %s %h w%0d o%b hw%b",
             i,
             info[i].valid,
             info[i].state.name(),
             info[i].line,
             info[i].way,
             info[i].own,
             info[i].hw_only,
             expect_info.valid,
             expect_info.state.name(),
             expect_info.line,
             expect_info.way,
             expect_info.own,
             expect_info.hw_only
             ));
      end
    end
    if (upgrade_ways !== model_upgrade_ways(upgrade_set)) begin
      fail($sformatf(
           "upgrade ways of set %0d %b, model %b",
           upgrade_set,
           upgrade_ways,
           model_upgrade_ways(
               upgrade_set
           )
           ));
    end
    expect_match = model_match(match_line);
    if (match !== expect_match) begin
      fail($sformatf(
           "match %h: hit %b mshr %b/%0d %s own %b way %0d hw %b, model hit %b mshr %b/%0d %s own %b way %0d hw %b",
           match_line,
           match.hit,
           match.mshr_hit,
           match.mshr,
           match.state.name(),
           match.own,
           match.way,
           match.hw_only,
           expect_match.hit,
           expect_match.mshr_hit,
           expect_match.mshr,
           expect_match.state.name(),
           expect_match.own,
           expect_match.way,
           expect_match.hw_only
           ));
    end
    begin
      bit any_send = 0;
      bit any_evict = 0;
      bit any_swept = 0;
      for (int i = 0; i < NumMshrs; i++) begin
        any_send |= model_sendable(i);
        any_evict |= model_needs_evict(i);
        any_swept |= model_needs_evict(i) && sweep_busy && model_mshr[i].way == sweep_way;
      end
      if (evict_first !== any_swept) fail($sformatf("evict_req_first %b, model %b", evict_first, any_swept));
      if (any_swept && evict_valid === 1'b1 && evict.way !== sweep_way) begin
        fail($sformatf("victim of way %0d offered while one of the swept way %0d waits", evict.way, sweep_way));
      end
      if (req_valid !== any_send) fail($sformatf("req_valid %b, model %b", req_valid, any_send));
      if (req_valid === 1'b1) begin
        int index = int'(req.txn[MshrIdxWidth-1:0]);
        if (req.txn[TxnWbbBit] !== 1'b0) fail("request ID has the write-back bit set");
        if (!model_sendable(index)) begin
          fail($sformatf("request from MSHR %0d that may not send", index));
        end else if (req.op !== model_req_op(index) || req.line !== model_mshr[index].line) begin
          fail($sformatf(
               "request %s %h from MSHR %0d, model %s %h",
               req.op.name(),
               req.line,
               index,
               model_req_op(
                   index
               ).name(),
               model_mshr[index].line
               ));
        end
      end
      if (evict_valid !== any_evict) begin
        fail($sformatf("evict_req_valid %b, model %b", evict_valid, any_evict));
      end
      if (evict_valid === 1'b1) begin
        int index = int'(evict.tag[MshrIdxWidth-1:0]);
        if (evict.tag[MshrIdxWidth] !== 1'b0 || !model_needs_evict(index)) begin
          fail($sformatf("eviction request with tag %0d", evict.tag));
        end else if (evict.src !== EvictVictim || evict.keep !== 1'b0
                     || evict.line !== model_mshr[index].victim_line
                     || evict.way !== model_mshr[index].way
                     || evict.set !== set_of(
                model_mshr[index].line
            )) begin
          fail($sformatf("eviction request fields for MSHR %0d", index));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ENVIRONMENT UPDATE
  // ---------------------------------------------------------------------------
  function automatic void observe(output int req_index, output int evict_index);
    req_index   = -1;
    evict_index = -1;

    // wake against parked threads
    if (wake_valid) begin
      wake_log.push_back('{cycle, wake.threads, wake.line});
      for (int t = 0; t < NumThreads; t++) begin
        if (!wake.threads[t]) continue;
        if (!parked[t] || parked_line[t] != wake.line) begin
          fail($sformatf(
               "thread %0d woken for %h, parked %b on %h", t, wake.line, parked[t], parked_line[t]
               ));
        end else if (kind_unique(parked_kind[t]) && last_grant[wake.line] == MesiS) begin
          fail($sformatf("thread %0d woken for %s on a shared fill", t, parked_kind[t].name()));
        end
        parked[t] = 0;
      end
    end

    // allocations seen at the info port
    for (int i = 0; i < NumMshrs; i++) begin
      if (info[i].valid && !info_prev[i].valid) alloc_log.push_back('{cycle, info[i].line, i});
    end
    info_prev = info;

    if (req_valid && req_ready) begin
      req_index = int'(req.txn[MshrIdxWidth-1:0]);
      req_log.push_back('{cycle, req.op, req.line, req_index});
      if (req.op == ReqCleanUnique) stat_clean_unique++;
      if (victim_open.exists(req.line))
        fail($sformatf("request for %h before its victim left", req.line));
      if (wbb_open.exists(req.line)) begin
        fail($sformatf("request for %h while its write-back buffer is busy", req.line));
      end
      home_queue.push_back('{req_index, req.op, req.line, cycle + longint'($urandom_range(3, 30))});
    end
    if (evict_valid && evict_ready) begin
      evict_index = int'(evict.tag[MshrIdxWidth-1:0]);
      evict_queue.push_back('{evict.tag, cycle + longint'($urandom_range(1, 12))});
    end

    if (miss_valid) begin
      if (injections.size() > 0 && injections[0].line == miss.line
          && injections[0].thread == int'(miss.thread)) begin
        void'(injections.pop_front());
      end
      if (kind_demand(miss.kind)) begin
        parked[miss.thread] = 1;
        parked_line[miss.thread] = miss.line;
        parked_kind[miss.thread] = miss.kind;
      end
      if (!miss.merge && miss.victim_dirty) victim_open[miss.line] = 1;
      if (!miss.merge && miss.wbb_wait) wbb_open[miss.line] = int'(miss.wbb);
      if (kind_prefetch(miss.kind) && !miss.merge && !prefetch_ok) drop_count++;
    end
    if (evict_done_valid) begin
      victim_open.delete(model_mshr[evict_done_tag[MshrIdxWidth-1:0]].line);
      void'(evict_queue.pop_front());
    end
    if (dat_valid) begin
      foreach (responses[k]) begin
        if (responses[k].index == int'(dat_mshr) && responses[k].with_data
            && !responses[k].dat_sent) begin
          responses[k].dat_sent = 1;
          break;
        end
      end
    end
    if (fill_valid) begin
      foreach (responses[k]) begin
        if (responses[k].index == int'(fill.mshr)) begin
          responses.delete(k);
          break;
        end
      end
      array_state[fill.line] = fill.grant;
      array_way[fill.line]   = fill.way;
      last_grant[fill.line]  = fill.grant;
      home_busy.delete(fill.line);
      wbb_open.delete(fill.line);
    end
    if (removed_valid) begin
      array_state.delete(removed.line);
      if (removals.size() > 0 && removals[0] == removed) void'(removals.pop_front());
    end
  endfunction

  // The home answers in order. A CleanUnique from a cache that lost its copy
  // gets CompData M.
  function automatic void home_step();
    while (home_queue.size() > 0 && (l2_release > 0 || (!l2_hold && home_queue[0].due <= cycle)))
    begin
      home_item_t item = home_queue.pop_front();
      response_t  r;
      r.index = item.index;
      r.dat_sent = 0;
      r.dat_due = cycle + longint'($urandom_range(1, 6));
      r.fill_due = r.dat_due + longint'($urandom_range(1, 6));
      r.with_data = 1;
      case (item.op)
        ReqReadShared: r.grant = (shared_grants || $urandom_range(1) == 1) ? MesiS : MesiE;
        ReqReadUnique: r.grant = MesiM;
        default: begin
          r.grant = MesiM;
          r.with_data = !model_mshr[item.index].present;
        end
      endcase
      if (l2_release > 0) l2_release--;
      home_busy[item.line] = 1;
      responses.push_back(r);
    end
  endfunction

  function automatic void wbb_step();
    // a waiting miss may go once its buffer has been free for a cycle
    line_addr_t freed[$];
    for (int k = 0; k < NumWbb; k++) wbb_freed[k] = wbb_busy[k] && wbb_until[k] <= cycle;
    foreach (wbb_open[l]) if (!wbb_busy[wbb_open[l]]) freed.push_back(l);
    foreach (freed[k]) wbb_open.delete(freed[k]);
    for (int k = 0; k < NumWbb; k++) begin
      if (wbb_busy[k] && wbb_until[k] <= cycle) wbb_busy[k] = 0;
      else if (random_wbb && !wbb_busy[k] && $urandom_range(99) < 3) begin
        wbb_busy[k]  = 1;
        wbb_since[k] = cycle + 1;
        wbb_until[k] = cycle + longint'($urandom_range(5, 40));
      end
    end
  endfunction

  initial begin
    int req_index;
    int evict_index;
    drive_idle();
    model_reset();
    errors  = 0;
    cycle   = 0;
    running = 0;
    wait (running);
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > longint'(WatchdogCycles)) $fatal(1, "watchdog: %0d cycles", cycle);
      if (!rst_n) begin
        drive_idle();
        continue;
      end
      drive_cycle();
      #1;
      check_outputs();
      observe(req_index, evict_index);
      model_step(miss_valid, miss, fill_valid, fill, removed_valid, removed, dat_valid, dat_mshr,
                 evict_done_valid, evict_done_tag, wbb_free, req_index, evict_index);
      home_step();
      wbb_step();
    end
  end

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic inject(int thread, miss_kind_e kind, line_addr_t line, bit victim_dirty = 0,
                        bit wbb_wait = 0, int wbb = 0, bit hw = 0);
    int waited = 0;
    injections.push_back('{thread, kind, line, victim_dirty, wbb_wait, wbb, 0, hw});
    while (injections.size() > 0) begin
      clocks(1);
      if (++waited > 2000) $fatal(1, "injection of %h for thread %0d never issued", line, thread);
    end
  endtask

  task automatic wait_idle(int limit = 5000);
    int waited = 0;
    while (!(miss_idle == thread_mask_t'((1 << NumThreads) - 1) && responses.size() == 0
             && home_queue.size() == 0 && injections.size() == 0)) begin
      clocks(1);
      if (++waited > limit) $fatal(1, "not idle after %0d cycles", limit);
    end
    clocks(2);
    for (int i = 0; i < NumMshrs; i++) begin
      if (info[i].valid) fail($sformatf("MSHR %0d still valid when idle", i));
    end
    for (int t = 0; t < NumThreads; t++) begin
      if (parked[t]) fail($sformatf("thread %0d still parked when idle", t));
    end
  endtask

  task automatic wait_request(line_addr_t line, output req_record_t record, input int limit = 500);
    int start = req_log.size();
    int waited = 0;
    forever begin
      for (int k = start; k < req_log.size(); k++) begin
        if (req_log[k].line == line) begin
          record = req_log[k];
          return;
        end
      end
      clocks(1);
      if (++waited > limit) $fatal(1, "no request for %h", line);
    end
  endtask

  function automatic int count_requests(line_addr_t line, int from);
    int count = 0;
    for (int k = from; k < req_log.size(); k++) if (req_log[k].line == line) count++;
    return count;
  endfunction

  function automatic int info_index(line_addr_t line);
    for (int i = 0; i < NumMshrs; i++) if (info[i].valid && info[i].line == line) return i;
    return -1;
  endfunction

  task automatic expect_true(bit condition, string message);
    if (!condition) fail(message);
  endtask

  function automatic bit has_room(int thread);
    return mq_free[thread] >= mq_count_t'(MqMinFreeEntries);
  endfunction

  task automatic quiet_knobs();
    random_traffic = 0;
    random_removals = 0;
    random_wbb = 0;
    l2_hold = 0;
    l2_release = 0;
    req_ready_mode = 2;
    evict_ready_mode = 2;
    evict_done_hold = 0;
    shared_grants = 0;
    wbb_pulses = 0;
    match_focus_on = 0;
  endtask

  task automatic forget_array();
    array_state.delete();
    array_way.delete();
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED TESTS
  // ---------------------------------------------------------------------------
  // Full MSHRs, queued misses of every class, prefetch drop, and the
  // allocation order as MSHRs free one at a time
  task automatic test_alloc_order();
    line_addr_t queued[6];
    int thread_of[6] = '{2, 3, 5, 6, 0, 1};
    miss_kind_e kind_of[6] = '{MissAmo, MissLoad, MissLoad, MissStore, MissStore, MissStore};
    int first_alloc;
    int drops;
    $display("test: allocation order");
    quiet_knobs();
    forget_array();
    l2_hold = 1;
    for (int k = 0; k < 16; k++) begin
      inject(k % 8, MissStore, line_addr_t'(42'h1000 + k * 64));
    end
    clocks(3);
    for (int i = 0; i < NumMshrs; i++) expect_true(info[i].valid, "MSHRs not all busy");
    expect_true(!prefetch_ok, "prefetch_ok with every MSHR busy");
    drops = drop_count;
    inject(6, MissPrefetchR, line_addr_t'(42'h3000));
    clocks(2);
    expect_true(drop_count == drops + 1, "prefetch not dropped with every MSHR busy");

    // queue in an order that differs from the expected grant order
    queued = '{42'h2000, 42'h2040, 42'h2080, 42'h20c0, 42'h2100, 42'h2140};
    inject(1, MissStore, queued[5]);
    inject(3, MissLoad, queued[1]);
    inject(0, MissStore, queued[4]);
    inject(5, MissLoad, queued[2]);
    inject(2, MissAmo, queued[0]);
    inject(6, MissStore, queued[3]);
    clocks(3);
    expect_true(mq_room[1] == 0, "thread 1 should have no room left");
    first_alloc = alloc_log.size();

    // free one MSHR at a time; thread 7 had the last grant, so demand misses
    // go 2, 3, 5 and ownership requests 6, 0, 1
    for (int k = 0; k < 6; k++) begin
      int waited = 0;
      l2_release = 1;
      while (alloc_log.size() == first_alloc + k) begin
        clocks(1);
        if (++waited > 200) $fatal(1, "no allocation after release %0d", k);
      end
      clocks(2);
      expect_true(alloc_log[first_alloc+k].line == queued[k], $sformatf(
                  "grant %0d went to %h, expected thread %0d %s %h",
                  k,
                  alloc_log[first_alloc+k].line,
                  thread_of[k],
                  kind_of[k].name(),
                  queued[k]
                  ));
    end
    l2_hold = 0;
    wait_idle();
  endtask

  // A load and a store of two threads in one MSHR, before and after the
  // request has left
  task automatic test_merge_upgrade();
    req_record_t record;
    int start;
    int first_wake;
    line_addr_t line_a = 42'h4000;
    line_addr_t line_b = 42'h4040;
    line_addr_t line_c = 42'h4080;
    $display("test: merge and upgrade");
    quiet_knobs();
    forget_array();

    // store joins before the request leaves: one ReadUnique
    start = req_log.size();
    req_ready_mode = 1;
    inject(0, MissLoad, line_a);
    inject(1, MissStore, line_a);
    clocks(2);
    req_ready_mode = 2;
    wait_request(line_a, record);
    expect_true(record.op == ReqReadUnique, $sformatf("merged store sent %s", record.op.name()));
    wait_idle();
    expect_true(count_requests(line_a, start) == 1, "more than one request for one line");

    // store joins after a ReadShared: shared fill wakes the load, then
    // CleanUnique and Comp release the store
    start = req_log.size();
    shared_grants = 1;
    l2_hold = 1;
    inject(2, MissLoad, line_b);
    wait_request(line_b, record);
    expect_true(record.op == ReqReadShared, $sformatf("load sent %s", record.op.name()));
    inject(3, MissStore, line_b);
    first_wake = wake_log.size();
    l2_hold = 0;
    wait_idle();
    expect_true(count_requests(line_b, start) == 2, "upgrade did not send a second request");
    expect_true(req_log[req_log.size()-1].op == ReqCleanUnique, $sformatf(
                "upgrade sent %s", req_log[req_log.size()-1].op.name()));
    expect_true(wake_log.size() >= first_wake + 2, "expected two wakes");
    expect_true(wake_log[first_wake].threads == 8'b0000_0100, "shared fill should wake thread 2");
    expect_true(wake_log[first_wake+1].threads == 8'b0, "Comp should wake no thread");

    // an AMO joining a shared read is woken only by the owned fill
    start   = req_log.size();
    l2_hold = 1;
    inject(5, MissLoad, line_c);
    wait_request(line_c, record);
    inject(4, MissAmo, line_c);
    first_wake = wake_log.size();
    l2_hold = 0;
    wait_idle();
    expect_true(wake_log[first_wake].threads == 8'b0010_0000, "shared fill should wake thread 5");
    expect_true(wake_log[first_wake+1].threads == 8'b0001_0000, "Comp should wake thread 4");
    shared_grants = 0;
  endtask

  // Prefetches allocate while enough MSHRs are free and fetch by kind
  task automatic test_prefetch();
    req_record_t record;
    int drops;
    $display("test: prefetch");
    quiet_knobs();
    forget_array();
    clocks(2);
    drops = drop_count;
    inject(0, MissPrefetchR, 42'h5000);
    wait_request(42'h5000, record);
    expect_true(record.op == ReqReadShared, "PREFETCH.R must read shared");
    inject(1, MissPrefetchW, 42'h5040);
    wait_request(42'h5040, record);
    expect_true(record.op == ReqReadUnique, "PREFETCH.W must read unique");
    wait_idle();
    expect_true(drop_count == drops, "prefetch dropped with free MSHRs");

    // LR reads shared, AMO reads unique, SC and AMO on a shared line upgrade
    inject(2, MissLr, 42'h5080);
    wait_request(42'h5080, record);
    expect_true(record.op == ReqReadShared, "LR must read shared");
    inject(3, MissAmo, 42'h50c0);
    wait_request(42'h50c0, record);
    expect_true(record.op == ReqReadUnique, "AMO must read unique");
    array_state[42'h5100] = MesiS;
    array_way[42'h5100]   = 3'd3;
    inject(4, MissSc, 42'h5100);
    wait_request(42'h5100, record);
    expect_true(record.op == ReqCleanUnique, "SC on a shared line must send CleanUnique");
    wait_idle();
    forget_array();

    // with the reserve free a prefetch still allocates, and with one MSHR
    // fewer it is dropped
    l2_hold = 1;
    for (int k = 0; k < NumMshrs - PrefetchReserve; k++) begin
      inject(k % 8, MissStore, line_addr_t'(42'h5100 + k * 64));
    end
    clocks(3);
    inject(2, MissPrefetchR, 42'h5800);
    clocks(3);
    expect_true(info_index(42'h5800) >= 0, "prefetch with the reserve free not allocated");
    expect_true(drop_count == drops, "prefetch with the reserve free dropped");
    inject(3, MissPrefetchR, 42'h5840);
    clocks(3);
    expect_true(drop_count == drops + 1, "prefetch short of the reserve not dropped");
    expect_true(info_index(42'h5840) < 0, "dropped prefetch holds an MSHR");
    l2_hold = 0;
    wait_idle();
  endtask

  // No request before the dirty victim is in a write-back buffer
  task automatic test_victim_order();
    line_addr_t line = 42'h6000;
    int start = req_log.size();
    int index;
    $display("test: victim ordering");
    quiet_knobs();
    forget_array();
    evict_ready_mode = 1;
    inject(0, MissLoad, line, 1);
    clocks(20);
    index = info_index(line);
    expect_true(index >= 0 && info[index].state == MshrWaitVictim, "MSHR not waiting for victim");
    expect_true(evict_valid && evict.tag == {1'b0, mshr_idx_t'(index)}, "no eviction request");
    expect_true(count_requests(line, start) == 0, "request before the eviction was taken");
    evict_done_hold  = 1;
    evict_ready_mode = 2;
    clocks(20);
    expect_true(!evict_valid, "eviction request repeated after it was taken");
    expect_true(count_requests(line, start) == 0, "request before the victim was written back");
    evict_done_hold = 0;
    wait_idle();
    expect_true(count_requests(line, start) == 1, "exactly one request after the victim");
  endtask

  // An MSHR whose way has an eviction read owed sends nothing until the read
  // has run (Marikina-L1D protocol, Decisions). Every way of the set is owed
  // here, since the miss picks its victim at random.
  task automatic test_owed_read();
    line_addr_t line = 42'h6200;
    int start = req_log.size();
    int index;
    $display("test: owed eviction read");
    quiet_knobs();
    forget_array();
    // The list is an input of the cycle, so it changes where drive_cycle
    // drives, before the model steps
    @(negedge clk);
    for (int way = 0; way < NumWays; way++) begin
      owed_reads[way] = '{valid: 1'b1, set: set_of(line), way: way_idx_t'(way)};
    end
    inject(0, MissLoad, line);
    clocks(20);
    index = info_index(line);
    expect_true(index >= 0 && info[index].state == MshrIsD, "MSHR not allocated");
    expect_true(count_requests(line, start) == 0, "request sent while a read was owed");
    @(negedge clk);
    owed_reads = '0;
    wait_idle();
    expect_true(count_requests(line, start) == 1, "exactly one request after the read");
  endtask

  // A miss to a line in a busy write-back buffer waits for that buffer
  task automatic test_wbb_wait();
    line_addr_t line = 42'h6400;
    int start = req_log.size();
    $display("test: write-back buffer wait");
    quiet_knobs();
    forget_array();
    wbb_busy[2]  = 1;
    wbb_since[2] = cycle;
    wbb_until[2] = cycle + 1000000;
    clocks(3);
    inject(1, MissLoad, line, 0, 1, 2);
    clocks(30);
    expect_true(count_requests(line, start) == 0, "request while the write-back buffer is busy");
    expect_true(info_index(line) < 0, "MSHR allocated while the write-back buffer is busy");
    wbb_until[2] = cycle;
    wait_idle();
    expect_true(count_requests(line, start) == 1, "no request after the buffer freed");
  endtask

  // An upgrade that loses its copy continues as IM_D in its way
  task automatic test_sm_a_to_im_d();
    line_addr_t line_a = 42'h7000;
    line_addr_t line_b = 42'h7040;
    req_record_t record;
    int index;
    int start = req_log.size();
    $display("test: SM_A to IM_D");
    quiet_knobs();
    forget_array();

    // CleanUnique out, then a snoop takes the line
    array_state[line_a] = MesiS;
    array_way[line_a] = 3'd5;
    l2_hold = 1;
    inject(0, MissStore, line_a);
    wait_request(line_a, record);
    expect_true(record.op == ReqCleanUnique, "store to a shared line must send CleanUnique");
    index = info_index(line_a);
    expect_true(index >= 0 && info[index].state == MshrSmA, "upgrade not in SM_A");
    removals.push_back('{line_a, set_of(line_a), 3'd5});
    clocks(3);
    expect_true(info[index].state == MshrImD && info[index].way == 3'd5,
                "upgrade did not continue as IM_D in its way");
    l2_hold = 0;
    wait_idle();
    expect_true(last_grant[line_a] == MesiM && array_way[line_a] == 3'd5,
                "lost upgrade not filled in M into its way");

    // line lost before the request left: ReadUnique instead
    array_state[line_b] = MesiS;
    array_way[line_b] = 3'd2;
    req_ready_mode = 1;
    inject(1, MissAmo, line_b);
    clocks(2);
    removals.push_back('{line_b, set_of(line_b), 3'd2});
    clocks(3);
    index = info_index(line_b);
    expect_true(index >= 0 && info[index].state == MshrImD, "queued upgrade not IM_D");
    req_ready_mode = 2;
    wait_request(line_b, record);
    expect_true(record.op == ReqReadUnique, "lost upgrade must send ReadUnique");
    wait_idle();
    expect_true(count_requests(line_a, start) == 1 && count_requests(line_b, start) == 1,
                "one request per lost upgrade");

    // line lost in the cycle its queued upgrade takes an MSHR
    array_state[line_a] = MesiS;
    array_way[line_a] = 3'd1;
    req_ready_mode = 1;
    inject(2, MissStore, line_a);
    removals.push_back('{line_a, set_of(line_a), 3'd1});
    clocks(4);
    index = info_index(line_a);
    expect_true(index >= 0 && info[index].state == MshrImD,
                "upgrade lost while allocating is not IM_D");
    req_ready_mode = 2;
    wait_request(line_a, record);
    expect_true(record.op == ReqReadUnique, "upgrade lost while allocating must read unique");
    wait_idle();

    // line lost while the upgrade waits for a free MSHR
    l2_hold = 1;
    for (int k = 0; k < 16; k++) inject(k % 8, MissStore, line_addr_t'(42'h7400 + k * 64));
    array_state[line_b] = MesiS;
    array_way[line_b]   = 3'd6;
    inject(3, MissPrefetchW, line_b);
    inject(4, MissStore, line_b);
    clocks(2);
    removals.push_back('{line_b, set_of(line_b), 3'd6});
    clocks(3);
    expect_true(info_index(line_b) < 0, "upgrade allocated with every MSHR busy");
    start = req_log.size();
    l2_release = 1;
    wait_request(line_b, record, 2000);
    expect_true(record.op == ReqReadUnique, "upgrade lost in the queue must read unique");
    l2_hold = 0;
    wait_idle();
  endtask

  // A queued prefetch that a store or a demand miss joins is allocated in
  // the class of that request. Each prefetch waits for a write-back buffer
  // while every MSHR fills, so it is still queued when the request joins.
  task automatic hold_wbb(int wbb);
    wbb_busy[wbb]  = 1;
    wbb_since[wbb] = cycle;
    wbb_until[wbb] = cycle + 1000000;
    clocks(3);
  endtask

  task automatic next_alloc(output alloc_record_t record, input int from);
    int waited = 0;
    l2_release = 1;
    while (alloc_log.size() == from) begin
      clocks(1);
      if (++waited > 400) $fatal(1, "no allocation after an MSHR was released");
    end
    record = alloc_log[from];
  endtask

  task automatic test_join_class();
    line_addr_t line_b = 42'h8000;
    line_addr_t line_c = 42'h8040;
    int others[7] = '{0, 1, 3, 4, 5, 6, 7};
    int fillers[6] = '{0, 1, 3, 5, 6, 7};
    alloc_record_t record;
    int first;
    $display("test: class of a joined prefetch entry");
    quiet_knobs();
    forget_array();

    // Store of thread 2 joins its own queued PREFETCH.W. Thread 1 has the
    // last grant, so the round robin comes to thread 2 before the later
    // ownership requests of threads 3 to 7.
    hold_wbb(1);
    inject(2, MissPrefetchW, line_b, 0, 1, 1);
    clocks(2);
    expect_true(info_index(line_b) < 0, "prefetch allocated while its write-back buffer is busy");
    l2_hold = 1;
    for (int k = 0; k < 14; k++) inject(others[k%7], MissStore, line_addr_t'(42'h8400 + k * 64));
    inject(0, MissStore, 42'h8800);
    inject(1, MissStore, 42'h8840);
    clocks(3);
    for (int i = 0; i < NumMshrs; i++) expect_true(info[i].valid, "MSHRs not all busy");
    inject(2, MissStore, line_b);
    for (int k = 2; k < 7; k++) inject(others[k], MissStore, line_addr_t'(42'h8c00 + k * 64));
    wbb_until[1] = cycle;
    clocks(4);
    expect_true(info_index(line_b) < 0, "joined prefetch allocated with every MSHR busy");
    first = alloc_log.size();
    next_alloc(record, first);
    expect_true(record.line == line_b, $sformatf(
                "first grant after the join went to %h, expected the joined prefetch %h",
                record.line, line_b));

    // the later ownership requests keep coming while the rest drain
    for (int k = 1; k < 6; k++) begin
      next_alloc(record, first + k);
      clocks(2);
    end
    l2_hold = 0;
    wait_idle();

    // Load of thread 6 joins a queued PREFETCH.R of thread 4, which then
    // goes ahead of the ownership requests queued before the join
    forget_array();
    hold_wbb(2);
    inject(4, MissPrefetchR, line_c, 0, 1, 2);
    clocks(2);
    l2_hold = 1;
    for (int k = 0; k < 16; k++) inject(fillers[k%6], MissStore, line_addr_t'(42'h9000 + k * 64));
    clocks(3);
    for (int i = 0; i < NumMshrs; i++) expect_true(info[i].valid, "MSHRs not all busy");
    inject(6, MissStore, 42'h9800);
    inject(7, MissStore, 42'h9840);
    inject(4, MissStore, 42'h9880);
    inject(6, MissLoad, line_c);
    wbb_until[2] = cycle;
    clocks(4);
    first = alloc_log.size();
    next_alloc(record, first);
    expect_true(record.line == line_c, $sformatf(
                "first grant after the load joined went to %h, expected the joined prefetch %h",
                record.line, line_c));
    l2_hold = 0;
    wait_idle();
  endtask

  // Hardware prefetch entries: the hw_only mark, its clearing by a join
  // before and after the MSHR is taken, and the room a thread leaves for them
  task automatic test_hw_prefetch();
    line_addr_t line_a = 42'ha000;
    line_addr_t line_b = 42'ha040;
    line_addr_t line_c = 42'ha080;
    line_addr_t line_d = 42'ha0c0;
    int index;
    $display("test: hardware prefetch entries");
    quiet_knobs();
    forget_array();
    clocks(2);
    expect_true(has_room(4) && has_room(6), "idle queues without room");

    // a demand load joins the MSHR of a hardware prefetch
    match_focus_on = 1;
    match_focus = line_a;
    req_ready_mode = 1;
    inject(3, MissPrefetchR, line_a, 0, 0, 0, 1);
    clocks(3);
    index = info_index(line_a);
    expect_true(index >= 0 && info[index].hw_only, "hardware prefetch MSHR not hw_only");
    expect_true(match.mshr_hit && match.hw_only, "S1 match does not show hw_only");
    inject(5, MissLoad, line_a);
    clocks(2);
    expect_true(!info[index].hw_only && !match.hw_only, "joined MSHR still hw_only");
    req_ready_mode = 2;
    wait_idle();

    // a store joins a hardware prefetch still in the queue
    match_focus = line_b;
    hold_wbb(1);
    inject(2, MissPrefetchW, line_b, 0, 1, 1, 1);
    clocks(2);
    expect_true(match.hit && !match.mshr_hit && match.hw_only, "queued prefetch not hw_only");
    inject(2, MissStore, line_b);
    clocks(2);
    expect_true(!match.hw_only, "joined queue entry still hw_only");
    wbb_until[1] = cycle;
    clocks(4);
    index = info_index(line_b);
    expect_true(index >= 0 && !info[index].hw_only, "MSHR of a joined entry is hw_only");
    wait_idle();

    // thread 4 takes three hardware prefetches and then has no room, and
    // thread 6 takes ownership requests only while two entries are free
    match_focus_on = 0;
    l2_hold = 1;
    inject(4, MissPrefetchR, line_c, 0, 0, 0, 1);
    inject(4, MissPrefetchR, line_d, 0, 0, 0, 1);
    clocks(2);
    expect_true(has_room(4), "no room after two hardware prefetches");
    inject(4, MissPrefetchR, 42'ha100, 0, 0, 0, 1);
    clocks(2);
    expect_true(!has_room(4), "room after three hardware prefetches");
    inject(6, MissStore, 42'ha400);
    inject(6, MissStore, 42'ha440);
    clocks(2);
    expect_true(has_room(6), "no room with two free entries");
    inject(6, MissStore, 42'ha480);
    clocks(2);
    expect_true(!has_room(6), "room with one free entry");
    expect_true(mq_demand_free[6] && mq_free[6] == 1, "last entry not left for the demand miss");
    inject(6, MissLoad, 42'ha4c0);
    clocks(10);
    expect_true(mq_free[4] == 1 && mq_free[6] == 0, "room came back with nothing released");
    l2_hold = 0;
    wait_idle();
    expect_true(has_room(4) && has_room(6), "room not back once idle");
  endtask

  // Stores of seven threads keep ownership requests queued ahead of thread
  // 0's prefetch. The prefetch waits for its write-back buffer until the
  // MSHRs are full, and must then be granted as an ownership request once it
  // has been queued for PrefetchAge cycles, while other ownership requests
  // still wait.
  task automatic test_aged(bit hw);
    line_addr_t line_p = hw ? 42'hc040 : 42'hc000;
    int next_line = 0;
    int arrival;
    int granted = -1;
    int owners_waiting = 0;
    int aged_before = stat_aged;
    $display("test: aged %s prefetch", hw ? "hardware" : "core");
    quiet_knobs();
    forget_array();
    hold_wbb(1);
    inject(0, MissPrefetchR, line_p, 0, 1, 1, hw);
    arrival = int'(cycle);
    expect_true(model_queue[0].size() == 1, "prefetch not queued");
    l2_hold = 1;
    for (int k = 0; k < 21; k++) begin
      inject(1 + k % 7, MissStore, line_addr_t'(42'hc400 + 64 * next_line));
      next_line++;
    end
    clocks(3);
    for (int i = 0; i < NumMshrs; i++) expect_true(info[i].valid, "MSHRs not all busy");
    wbb_until[1] = cycle;

    // one MSHR completes every four cycles, and each thread refills its queue
    for (int step = 0; step < 400 && granted < 0; step++) begin
      if (step % 4 == 0) l2_release = 1;
      if (injections.size() == 0) begin
        for (int t = 1; t < NumThreads; t++) begin
          if (model_room(t)) begin
            injections.push_back('{t, MissStore, line_addr_t'(42'hc400 + 64 * next_line), 1'b0,
                                   1'b0, 0, 1'b0, 1'b0});
            next_line++;
            break;
          end
        end
      end
      clocks(1);
      if (info_index(line_p) >= 0) begin
        granted = int'(cycle);
        for (int t = 1; t < NumThreads; t++) begin
          foreach (model_queue[t][k]) owners_waiting += model_queue[t][k].primary_wait;
        end
      end
    end
    $display("  prefetch queued at cycle %0d, granted at %0d with %0d ownership requests waiting",
             arrival, granted, owners_waiting);
    expect_true(granted >= 0, "aged prefetch never granted while ownership requests kept coming");
    expect_true(granted - arrival >= int'(PrefetchAge),
                "prefetch granted ahead of ownership requests before it aged");
    expect_true(owners_waiting > 0, "no ownership request waited when the aged prefetch was granted");
    expect_true(stat_aged > aged_before, "the model saw no aged grant");
    injections.delete();
    l2_hold = 0;
    wait_idle();
  endtask

  // A queued prefetch with no other miss ahead of it still waits while
  // fewer than PrefetchReserve MSHRs would stay free after the other queued
  // misses, and is granted as soon as one more MSHR is free
  task automatic test_mshr_room();
    line_addr_t line_p = 42'hd000;
    int arrival;
    int released;
    int held_before = stat_pf_held;
    $display("test: prefetch held for MSHR room");
    quiet_knobs();
    forget_array();
    hold_wbb(1);
    inject(0, MissPrefetchR, line_p, 0, 1, 1);
    arrival = int'(cycle);
    l2_hold = 1;
    for (int k = 0; k < NumMshrs - 1; k++) begin
      inject(1 + k % 7, MissStore, line_addr_t'(42'hd400 + 64 * k));
    end
    wbb_until[1] = cycle;
    clocks(8);
    expect_true(mshr_spare == 0, $sformatf("spare %0d with one MSHR free and the prefetch queued",
                                           mshr_spare));
    expect_true(info_index(line_p) < 0, "prefetch granted the last free MSHR");
    expect_true(stat_pf_held > held_before, "the model saw no prefetch held for room");
    l2_release = 1;
    released = int'(cycle);
    while (info_index(line_p) < 0 && int'(cycle) < released + 40) clocks(1);
    $display("  prefetch queued at cycle %0d, an MSHR released at %0d, prefetch granted by %0d",
             arrival, released, cycle);
    expect_true(info_index(line_p) >= 0, "prefetch not granted once two MSHRs were free");
    expect_true(int'(cycle) - arrival < int'(PrefetchAge),
                "the test let the prefetch age before the release");
    l2_hold = 0;
    wait_idle();
  endtask

  // Reset both units under traffic. The environment forgets everything in
  // flight, as the rest of the block would after its own reset.
  task automatic mid_reset();
    int live = 0;
    for (int i = 0; i < NumMshrs; i++) live += info[i].valid;
    $display("  reset at cycle %0d with %0d MSHRs busy", cycle, live);
    #2 rst_n = 0;
    model_reset();
    home_queue.delete();
    responses.delete();
    evict_queue.delete();
    injections.delete();
    removals.delete();
    victim_open.delete();
    wbb_open.delete();
    home_busy.delete();
    forget_array();
    info_prev = '0;
    for (int t = 0; t < NumThreads; t++) parked[t] = 0;
    clocks(3);
    #1;
    for (int i = 0; i < NumMshrs; i++) expect_true(!info[i].valid, "MSHR valid in reset");
    expect_true(!req_valid && !evict_valid && !alloc_valid, "request offered in reset");
    expect_true(!prefetch_ok && !wake_valid, "prefetch_ok or wake in reset");
    expect_true(mq_free == '0 && mshr_spare == '0, "rooms not empty in reset");
    injections.push_back('{0, MissLoad, pool_line(1), 1'b0, 1'b0, 0, 1'b0, 1'b0});
    @(posedge clk);
    #2 rst_n = 1;
    @(posedge clk);
    expect_true(injections.size() == 0, "no miss in the first cycle after reset");
  endtask

  // Random traffic with every knob moving
  task automatic test_random(int cycles);
    int full = stat_full;
    int follow = stat_follow;
    int crossed = stat_cross_thread;
    int continued = stat_continue;
    int lost = stat_lost_upgrade;
    int waits = stat_wbb_wait;
    int victims = stat_victim;
    int cleans = stat_clean_unique;
    int granted = stat_grant_event;
    int hw_sent = stat_hw_sent;
    int hw_joined = stat_hw_joined;
    int hw_no_room = stat_hw_no_room;
    int hw_filled = stat_hw_filled;
    int pf_held = stat_pf_held;
    int aged = stat_aged;
    int drops = drop_count;
    $display("test: random traffic, %0d cycles", cycles);
    quiet_knobs();
    forget_array();
    random_traffic = 1;
    random_removals = 1;
    random_wbb = 1;
    req_ready_mode = 0;
    evict_ready_mode = 0;
    for (int phase = 0; phase < cycles / 500; phase++) begin
      // stretches of a slow L2 fill the MSHRs and the queues
      l2_hold = (phase % 4) == 3;
      wbb_pulses = (phase % 8) >= 4;
      clocks(500);

      // one reset in mid-traffic, with a miss in the first cycle after it
      if (phase == ((cycles / 1000) | 3)) mid_reset();
    end
    random_traffic = 0;
    random_removals = 0;
    random_wbb = 0;
    wbb_pulses = 0;
    l2_hold = 0;
    wait_idle(20000);
    $display(
        "  full-MSHR cycles %0d, followers %0d, cross-thread upgrades %0d, shared fills continued %0d",
        stat_full - full, stat_follow - follow, stat_cross_thread - crossed,
        stat_continue - continued);
    $display("  lost upgrades %0d, buffer waits %0d, dirty victims %0d, CleanUnique %0d, drops %0d",
             stat_lost_upgrade - lost, stat_wbb_wait - waits, stat_victim - victims,
             stat_clean_unique - cleans, drop_count - drops);
    $display("  grants meeting a joining store or a removal %0d", stat_grant_event - granted);
    $display("  hardware prefetches %0d, joined %0d, filled alone %0d, thread-cycles without room %0d",
             stat_hw_sent - hw_sent, stat_hw_joined - hw_joined, stat_hw_filled - hw_filled,
             stat_hw_no_room - hw_no_room);
    $display("  prefetch entry-cycles held for MSHR room %0d, aged grants %0d", stat_pf_held - pf_held,
             stat_aged - aged);
    expect_true(
        stat_full > full && stat_follow > follow && stat_cross_thread > crossed
                && stat_continue > continued && stat_lost_upgrade > lost
                && stat_wbb_wait > waits && stat_victim > victims
                && stat_clean_unique > cleans && stat_grant_event > granted
                && stat_hw_no_room > hw_no_room
                && (!HwPrefetchPossible || (stat_hw_sent > hw_sent && stat_hw_joined > hw_joined
                                            && stat_hw_filled > hw_filled))
                && drop_count > drops,
        "random traffic missed a case");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    automatic int seed = 1;
    automatic int random_cycles = 20000;
    automatic string test_name = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", random_cycles));
    void'($urandom(seed));
    quiet_knobs();
    drop_count = 0;
    stat_full = 0;
    stat_follow = 0;
    stat_cross_thread = 0;
    stat_continue = 0;
    stat_lost_upgrade = 0;
    stat_wbb_wait = 0;
    stat_victim = 0;
    stat_clean_unique = 0;
    stat_grant_event = 0;
    stat_hw_sent = 0;
    stat_hw_joined = 0;
    stat_hw_no_room = 0;
    stat_hw_filled = 0;
    stat_aged = 0;
    stat_pf_held = 0;
    info_prev = '0;
    for (int k = 0; k < NumWbb; k++) begin
      wbb_busy[k]  = 0;
      wbb_until[k] = 0;
      wbb_since[k] = 0;
      wbb_freed[k] = 0;
    end
    for (int t = 0; t < NumThreads; t++) parked[t] = 0;
    rst_n   = 0;
    running = 1;
    clocks(4);
    #2 rst_n = 1;
    clocks(2);

    // the directed cases count MSHRs, threads and queue entries of the full build
    if (test_name != "") begin
      if (!FullBuild) $fatal(1, "test %s needs the full build", test_name);
      case (test_name)
        "pf_join_class": test_join_class();
        "pf_hw_entries": test_hw_prefetch();
        "pf_mshr_room": test_mshr_room();
        "pf_aged": begin
          test_aged(0);
          test_aged(1);
        end
        default: $fatal(1, "no test named %s", test_name);
      endcase
    end else if (FullBuild) begin
      test_alloc_order();
      test_merge_upgrade();
      test_prefetch();
      test_victim_order();
      test_owed_read();
      test_wbb_wait();
      test_sm_a_to_im_d();
      test_hw_prefetch();
    end
    if (test_name == "") test_random(random_cycles);

    $display("requests %0d, allocations %0d, wakes %0d, dropped prefetches %0d", req_log.size(),
             alloc_log.size(), wake_log.size(), drop_count);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
