// Unit testbench of the stride prefetcher against a cycle model of its stream table.
module tb_prefetch;
  import mkl1_pkg::*;

  parameter int unsigned NumThreads = DefThreads;
  parameter int unsigned NumMshrs = DefMshrs;

  localparam int unsigned Pairs = NumThreads * PrefetchStreams;
  localparam int unsigned PageLines = 1 << PageLineWidth;
  localparam int unsigned MaxConfidence = (1 << ConfidenceWidth) - 1;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned PassStages = 3;  // S0 to S2
  localparam int unsigned MshrNeed = prefetch_min_free(NumMshrs);

  logic clk;
  logic rst_n;
  thread_mask_t enable;
  distance_t distance;
  logic train_valid;
  pf_train_t train;
  logic cand_valid;
  pf_req_t cand;
  logic cand_ready;
  thread_mask_t idle;
  mq_count_t [MaxThreads-1:0] mq_free;
  mshr_count_t mshr_spare;
  logic giveback_valid;
  pf_req_t giveback;

  mkl1_prefetch #(
      .NumThreads(NumThreads),
      .NumMshrs  (NumMshrs)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(enable),
      .distance_i(distance),
      .train_valid_i(train_valid),
      .train_i(train),
      .cand_valid_o(cand_valid),
      .cand_o(cand),
      .cand_ready_i(cand_ready),
      .idle_o(idle),
      .mq_free_i(mq_free),
      .mshr_spare_i(mshr_spare),
      .giveback_valid_i(giveback_valid),
      .giveback_i(giveback)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  string test_name;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  function automatic void fail(string what);
    errors++;
    $error("seed %0d cycle %0d: %s", seed, cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bit   valid;
    ppn_t page;
    int   last;
    int   stride;
    int   confidence;
    int   count;
    bit   store;
  } stream_t;

  typedef struct packed {
    bit full;
    int entry;
    line_addr_t line;
    bit write;
  } candidate_t;

  // A take of the last cycles, which is a pass in S0 to S2
  typedef struct packed {
    bit valid;
    int thread;
    int entry;
    bit stale;  // its give-back is ignored
    pf_req_t request;
  } take_t;

  stream_t streams[MaxThreads][PrefetchStreams];
  bit older[MaxThreads];
  candidate_t candidates[MaxThreads];
  int fill_pointer;
  int offer_pointer;
  bit event_valid;
  pf_train_t event_q;
  take_t takes[PassStages];  // takes of the cycles before this one, latest first
  bit held_thread[MaxThreads];
  bit held_mshr;

  // Scenario counts, so that a run shows what it reached
  typedef enum int {
    SeenFill,
    SeenTake,
    SeenKillStride,
    SeenKillPage,
    SeenTakeMatch,
    SeenTakeMatchAtZero,
    SeenTakeNewStride,
    SeenTakeNewPage,
    SeenTakeZeroDelta,
    SeenMatch,
    SeenMatchAtZero,
    SeenZeroDelta,
    SeenNewStride,
    SeenReplaceOlder,
    SeenEventIgnored,
    SeenEnableClear,
    SeenTakeAtEnableFall,
    SeenPageEdge,
    SeenDistanceReached,
    SeenEventBlocksFill,
    SeenPassBlocksFill,
    SeenSeveralEligible,
    SeenOfferWraps,
    SeenHeldThread,
    SeenHeldMshr,
    SeenHeldOfferFalls,
    SeenSpent,
    SeenGivebackApplied,
    SeenGivebackTakesBack,
    SeenGivebackWithTake,
    SeenGivebackWithMatch,
    SeenGivebackAtZero,
    SeenGivebackRenewed,
    SeenGivebackDisabled,
    SeenGivebackOfStaleTake,
    SeenReset,
    SeenMissSent,
    SeenDropOther,
    SeenDropThreadRoom,
    SeenDropMshrRoom,
    SeenKinds
  } seen_e;
  int unsigned seen[SeenKinds];

  function automatic int pointer_of(stream_t stream);
    return stream.last + (stream.count + 1) * stream.stride;
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < int'(MaxThreads); t++) begin
      for (int e = 0; e < int'(PrefetchStreams); e++) streams[t][e] = '0;
      older[t] = 1'b0;
      candidates[t] = '0;
      held_thread[t] = 1'b0;
    end
    for (int k = 0; k < int'(PassStages); k++) takes[k] = '0;
    held_mshr = 1'b0;
    fill_pointer = 0;
    offer_pointer = 0;
    event_valid = 1'b0;
    event_q = '0;
  endfunction

  function automatic bit offerable(int t);
    return candidates[t].full && !held_thread[t] && !held_mshr;
  endfunction

  function automatic int offered_thread();
    for (int k = 0; k < int'(NumThreads); k++) begin
      int t;
      t = (offer_pointer + k) % NumThreads;
      if (offerable(t)) return t;
    end
    return -1;
  endfunction

  // Every rule but the thread's own event, pass and register
  function automatic bit stream_ready(int t, int e, int limit);
    stream_t stream;
    int pointer;
    stream  = streams[t][e];
    pointer = pointer_of(stream);
    return stream.valid && stream.confidence >= int'(PrefetchConfident) && stream.count < limit &&
        pointer >= 0 && pointer < int'(PageLines);
  endfunction

  function automatic void model_step(thread_mask_t enable_now, int limit, bit ready, bit show_valid,
                                     pf_train_t show, mq_count_t [MaxThreads-1:0] free_now,
                                     int spare_now, bit back_valid);
    stream_t next_streams[MaxThreads][PrefetchStreams];
    candidate_t next_candidates[MaxThreads];
    bit restarted[MaxThreads][PrefetchStreams];
    bit matched[MaxThreads][PrefetchStreams];
    bit raised[MaxThreads][PrefetchStreams];
    bit lowered[MaxThreads][PrefetchStreams];
    take_t now;
    bit was_offerable[MaxThreads];
    int event_thread;
    int offered;
    bit take;
    int chosen;
    int eligible_count;
    int passes;
    int thread_passes;

    next_streams = streams;
    next_candidates = candidates;
    for (int t = 0; t < int'(MaxThreads); t++)
    for (int e = 0; e < int'(PrefetchStreams); e++) begin
      restarted[t][e] = 1'b0;
      matched[t][e]   = 1'b0;
      raised[t][e]    = 1'b0;
      lowered[t][e]   = 1'b0;
    end
    offered = offered_thread();
    take = offered >= 0 && ready;
    for (int t = 0; t < int'(NumThreads); t++) begin
      if (candidates[t].full && held_thread[t]) seen[SeenHeldThread]++;
      if (candidates[t].full && held_mshr) seen[SeenHeldMshr]++;
    end

    // Registered event, applied to the entries as they stand
    event_thread = -1;
    if (event_valid && !enable_now[event_q.thread]) seen[SeenEventIgnored]++;
    if (event_valid && enable_now[event_q.thread]) begin
      int   t;
      int   hit;
      ppn_t page;
      int   offset;
      t = int'(event_q.thread);
      event_thread = t;
      page = event_q.line[LineAddrWidth-1:PageLineWidth];
      offset = int'(event_q.line[PageLineWidth-1:0]);
      hit = -1;
      for (int e = 0; e < int'(PrefetchStreams); e++)
      if (streams[t][e].valid && streams[t][e].page == page) hit = e;

      if (hit >= 0) begin
        stream_t stream;
        int delta;
        stream = streams[t][hit];
        delta  = offset - stream.last;
        if (delta == 0) begin
          seen[SeenZeroDelta]++;
        end else if (delta == stream.stride) begin
          seen[SeenMatch]++;
          if (stream.count == 0) seen[SeenMatchAtZero]++;
          matched[t][hit] = 1'b1;
          if (stream.confidence < int'(MaxConfidence)) stream.confidence++;
          stream.last  = offset;
          stream.store = event_q.store;
        end else begin
          seen[SeenNewStride]++;
          restarted[t][hit] = 1'b1;
          stream.stride = delta;
          stream.confidence = 0;
          stream.count = 0;
          stream.last = offset;
          stream.store = event_q.store;
        end
        next_streams[t][hit] = stream;
        older[t] = (hit == 0);
      end else begin
        int e;
        if (!streams[t][0].valid) e = 0;
        else if (!streams[t][1].valid) e = 1;
        else begin
          e = int'(older[t]);
          seen[SeenReplaceOlder]++;
        end
        restarted[t][e] = 1'b1;
        next_streams[t][e].valid = 1'b1;
        next_streams[t][e].page = page;
        next_streams[t][e].last = offset;
        next_streams[t][e].stride = 0;
        next_streams[t][e].confidence = 0;
        next_streams[t][e].count = 0;
        next_streams[t][e].store = event_q.store;
        older[t] = (e == 0);
      end
    end

    // Give-back of the take two cycles ago, in that pass's S2
    if (back_valid) begin
      take_t back;
      back = takes[1];
      if (!back.valid) begin
        fail("testbench: a give-back without a take two cycles before");
      end else if (back.stale) begin
        seen[SeenGivebackOfStaleTake]++;
      end else if (!enable_now[back.thread]) begin
        seen[SeenGivebackDisabled]++;
      end else if (restarted[back.thread][back.entry]) begin
        seen[SeenGivebackRenewed]++;
      end else if (streams[back.thread][back.entry].count == 0) begin
        seen[SeenGivebackAtZero]++;
      end else begin
        seen[SeenGivebackApplied]++;
        if (matched[back.thread][back.entry]) seen[SeenGivebackWithMatch]++;
        lowered[back.thread][back.entry] = 1'b1;
      end
    end

    // Candidate fill from the entries as they stood
    chosen = -1;
    eligible_count = 0;
    for (int k = 0; k < int'(Pairs); k++) begin
      int pair;
      int t;
      int e;
      pair = (fill_pointer + k) % Pairs;
      t = pair / PrefetchStreams;
      e = pair % PrefetchStreams;
      if (streams[t][e].valid && streams[t][e].confidence >= int'(PrefetchConfident) &&
          !candidates[t].full && enable_now[t] && event_thread != t) begin
        int pointer;
        pointer = pointer_of(streams[t][e]);
        if (streams[t][e].count >= limit) seen[SeenDistanceReached]++;
        else if (pointer < 0 || pointer >= int'(PageLines)) seen[SeenPageEdge]++;
      end
      if (stream_ready(t, e, limit) && enable_now[t] && !candidates[t].full) begin
        if (event_thread == t) begin
          seen[SeenEventBlocksFill]++;
        end else if (takes[1].valid && takes[1].thread == t) begin
          seen[SeenPassBlocksFill]++;
        end else begin
          eligible_count++;
          if (chosen < 0) chosen = pair;
        end
      end
    end
    if (eligible_count > 1) seen[SeenSeveralEligible]++;

    // Take
    now = '0;
    if (take) begin
      int e;
      e = candidates[offered].entry;
      seen[SeenTake]++;
      if (offered < offer_pointer) seen[SeenOfferWraps]++;
      if (!enable_now[offered]) seen[SeenTakeAtEnableFall]++;
      now.valid = 1'b1;
      now.thread = offered;
      now.entry = e;
      now.request.thread = thread_id_t'(offered);
      now.request.line = candidates[offered].line;
      now.request.write = candidates[offered].write;
      now.stale = !enable_now[offered] || restarted[offered][e] || lowered[offered][e];
      if (restarted[offered][e]) begin
        if (event_q.line[LineAddrWidth-1:PageLineWidth] == streams[offered][e].page)
          seen[SeenTakeNewStride]++;
        else seen[SeenTakeNewPage]++;
      end else if (lowered[offered][e]) begin
        seen[SeenGivebackWithTake]++;
      end else begin
        raised[offered][e] = 1'b1;
        if (matched[offered][e]) begin
          seen[SeenTakeMatch]++;
          if (streams[offered][e].count == 0) seen[SeenTakeMatchAtZero]++;
        end else if (event_thread == offered && streams[offered][e].valid &&
                     event_q.line[LineAddrWidth-1:PageLineWidth] == streams[offered][e].page) begin
          seen[SeenTakeZeroDelta]++;
        end
      end
      next_candidates[offered].full = 1'b0;
      offer_pointer = (offered + 1) % NumThreads;
    end

    // Counts of the entries that were not renewed
    for (int t = 0; t < int'(NumThreads); t++)
    for (int e = 0; e < int'(PrefetchStreams); e++) begin
      if (!restarted[t][e] && streams[t][e].valid) begin
        int count;
        count = streams[t][e].count + int'(raised[t][e]) - int'(lowered[t][e]);
        if (matched[t][e]) count = (count > 0) ? count - 1 : 0;
        next_streams[t][e].count = count;
      end
    end

    // A register not taken is emptied by a renewal, a give-back or a spend
    for (int t = 0; t < int'(NumThreads); t++) begin
      int e;
      e = candidates[t].entry;
      if (candidates[t].full && !(take && offered == t)) begin
        if (restarted[t][e]) begin
          next_candidates[t].full = 1'b0;
          if (event_q.line[LineAddrWidth-1:PageLineWidth] == streams[t][e].page) seen[SeenKillStride]++;
          else seen[SeenKillPage]++;
        end else if (lowered[t][e]) begin
          next_candidates[t].full = 1'b0;
          seen[SeenGivebackTakesBack]++;
        end else if (matched[t][e] && streams[t][e].count == 0) begin
          next_candidates[t].full = 1'b0;
          seen[SeenSpent]++;
        end
      end
    end

    if (chosen >= 0) begin
      int t;
      int e;
      t = chosen / PrefetchStreams;
      e = chosen % PrefetchStreams;
      seen[SeenFill]++;
      next_candidates[t].full = 1'b1;
      next_candidates[t].entry = e;
      next_candidates[t].line = {streams[t][e].page, page_line_t'(pointer_of(streams[t][e]))};
      next_candidates[t].write = streams[t][e].store;
      fill_pointer = (chosen + 1) % Pairs;
    end

    // A clear enable empties the thread
    for (int t = 0; t < int'(NumThreads); t++) begin
      if (!enable_now[t]) begin
        if (streams[t][0].valid || streams[t][1].valid || candidates[t].full)
          seen[SeenEnableClear]++;
        for (int e = 0; e < int'(PrefetchStreams); e++) next_streams[t][e].valid = 1'b0;
        next_candidates[t].full = 1'b0;
      end
    end

    // Takes already recorded turn stale on a clear enable or a renewal
    for (int k = 0; k < int'(PassStages); k++) begin
      if (takes[k].valid && (!enable_now[takes[k].thread] || restarted[takes[k].thread][takes[k].entry]))
        takes[k].stale = 1'b1;
    end

    // Hold flags of the next cycle, against the passes in S0 to S2 then
    passes = int'(now.valid);
    for (int k = 0; k < int'(PassStages) - 1; k++) passes += int'(takes[k].valid);
    for (int t = 0; t < int'(NumThreads); t++) begin
      was_offerable[t] = offerable(t) && !(take && offered == t);
      thread_passes = int'(now.valid && now.thread == t);
      for (int k = 0; k < int'(PassStages) - 1; k++)
      thread_passes += int'(takes[k].valid && takes[k].thread == t);
      held_thread[t] = int'(free_now[t]) < int'(MqMinFreeEntries) + thread_passes;
    end
    held_mshr = spare_now < int'(MshrNeed) + passes;

    for (int k = int'(PassStages) - 1; k > 0; k--) takes[k] = takes[k-1];
    takes[0] = now;
    streams = next_streams;
    candidates = next_candidates;
    for (int t = 0; t < int'(NumThreads); t++)
    if (was_offerable[t] && candidates[t].full && !offerable(t)) seen[SeenHeldOfferFalls]++;
    event_valid = show_valid;
    event_q = show;
  endfunction

  // ---------------------------------------------------------------------------
  // MISS QUEUE AND MSHR MODEL
  // ---------------------------------------------------------------------------
  // The S2 slot holds either the pass of a take or a miss of core traffic.
  // The rooms shown to the unit are registered from the entries as they
  // stood and the miss that arrived, so a release shows a cycle late.
  typedef enum int {
    MissDemand,
    MissOwnership,
    MissCorePrefetch,
    MissHardware
  } miss_kind_e;

  typedef struct {
    int thread;
    miss_kind_e kind;
    int waited;
  } queued_miss_t;

  typedef struct {
    int thread;
    bit demand;
    int remaining;
  } busy_mshr_t;

  queued_miss_t queued_misses[$];
  busy_mshr_t busy_mshrs[$];
  int queue_entries[MaxThreads];
  bit demand_entry[MaxThreads];
  int core_misses[PassStages];  // thread of the core miss in S2 of the last cycles, latest first
  mq_count_t [MaxThreads-1:0] free_next;
  mshr_count_t spare_next;

  // Traffic beside the passes
  int miss_percent;
  int latency_low;
  int latency_high;
  int other_drop_percent;

  function automatic void rooms_reset();
    queued_misses.delete();
    busy_mshrs.delete();
    for (int t = 0; t < int'(MaxThreads); t++) begin
      queue_entries[t] = 0;
      demand_entry[t] = 1'b0;
      free_next[t] = mq_count_t'(MaxMqDepth);
    end
    for (int k = 0; k < int'(PassStages); k++) core_misses[k] = -1;
    spare_next = mshr_count_t'(NumMshrs);
  endfunction

  // Free MSHRs less the queued misses, not limited at zero
  function automatic int spare_now();
    return int'(NumMshrs) - busy_mshrs.size() - queued_misses.size();
  endfunction

  function automatic bit prefetch_class(miss_kind_e kind);
    return kind inside {MissCorePrefetch, MissHardware};
  endfunction

  // One grant a cycle: demand, then ownership and aged prefetches, then
  // prefetches while the spare, which counts them, leaves the room
  function automatic int grant_choice();
    foreach (queued_misses[i])
    if (queued_misses[i].kind == MissDemand) return i;
    foreach (queued_misses[i])
    if (queued_misses[i].kind == MissOwnership ||
        queued_misses[i].waited >= int'(PrefetchAgeCycles))
      return i;
    if (spare_now() >= int'(MshrNeed) - 1) begin
      foreach (queued_misses[i])
      if (prefetch_class(queued_misses[i].kind)) return i;
    end
    return -1;
  endfunction

  function automatic bit room_for(miss_kind_e kind, int t);
    int others;
    others = queue_entries[t] - int'(demand_entry[t]);
    case (kind)
      MissDemand: return !demand_entry[t];
      MissOwnership: return int'(mq_free[t]) >= int'(MqMinFreeEntries);
      MissCorePrefetch: return others < int'(MaxMqDepth) - 1 && int'(mshr_spare) >= int'(MshrNeed);
      default: return 1'b0;
    endcase
  endfunction

  // S2 of this cycle against the rooms shown in it. Returns whether the pass
  // in S2 is dropped for room, which gives its line back.
  function automatic bit rooms_step();
    int arrival;
    int core_thread;
    bit back;
    miss_kind_e kind;
    int grant;
    int spare;
    arrival = -1;
    core_thread = -1;
    back = 1'b0;
    kind = MissDemand;

    // The pass of the take two cycles ago, or a core miss
    if (takes[1].valid) begin
      int t;
      bit thread_short;
      bit mshr_short;
      t = takes[1].thread;
      thread_short = int'(mq_free[t]) < int'(MqMinFreeEntries);
      mshr_short = int'(mshr_spare) < int'(MshrNeed);
      if ($urandom_range(99) < other_drop_percent) begin
        seen[SeenDropOther]++;
      end else if (thread_short || mshr_short) begin
        bit thread_missed;
        bit any_missed;
        back = 1'b1;
        thread_missed = 1'b0;
        any_missed = 1'b0;
        if (thread_short) seen[SeenDropThreadRoom]++;
        if (mshr_short) seen[SeenDropMshrRoom]++;
        for (int k = 0; k < int'(PassStages); k++) begin
          thread_missed |= core_misses[k] == t;
          any_missed |= core_misses[k] >= 0;
        end
        if ((thread_short && !thread_missed) || (mshr_short && !any_missed))
          fail($sformatf(
               "thread %0d pass dropped for room with no core miss since its offer", t));
      end else begin
        arrival = t;
        kind = MissHardware;
        seen[SeenMissSent]++;
      end
    end else if ($urandom_range(99) < miss_percent) begin
      int t;
      int choice;
      t = $urandom_range(NumThreads - 1);
      choice = $urandom_range(99);
      kind = (choice < 45) ? MissDemand : (choice < 85) ? MissOwnership : MissCorePrefetch;
      if (room_for(kind, t)) begin
        arrival = t;
        core_thread = t;
      end
    end

    // Rooms of the next cycle, from the entries as they stand and the arrival
    for (int t = 0; t < int'(MaxThreads); t++)
    free_next[t] = mq_count_t'(int'(MaxMqDepth) - queue_entries[t] - int'(arrival == t));
    spare = spare_now() - int'(arrival >= 0);
    spare_next = mshr_count_t'((spare < 0) ? 0 : spare);

    // Grant, from the state at the start of the cycle
    grant = (busy_mshrs.size() < int'(NumMshrs)) ? grant_choice() : -1;
    foreach (queued_misses[i]) queued_misses[i].waited++;
    if (grant >= 0) begin
      busy_mshr_t mshr;
      mshr.thread = queued_misses[grant].thread;
      mshr.demand = queued_misses[grant].kind == MissDemand;
      mshr.remaining = $urandom_range(latency_high, latency_low);
      queued_misses.delete(grant);
      busy_mshrs.push_back(mshr);
    end

    // Fills that complete release their MSHR and entry
    for (int i = busy_mshrs.size() - 1; i >= 0; i--) begin
      busy_mshrs[i].remaining--;
      if (busy_mshrs[i].remaining <= 0) begin
        queue_entries[busy_mshrs[i].thread]--;
        if (busy_mshrs[i].demand) demand_entry[busy_mshrs[i].thread] = 1'b0;
        busy_mshrs.delete(i);
      end
    end

    if (arrival >= 0) begin
      queued_miss_t miss;
      miss.thread = arrival;
      miss.kind = kind;
      miss.waited = 0;
      queued_misses.push_back(miss);
      queue_entries[arrival]++;
      if (kind == MissDemand) demand_entry[arrival] = 1'b1;
      if (queue_entries[arrival] > int'(MaxMqDepth))
        fail($sformatf("thread %0d has %0d misses queued", arrival, queue_entries[arrival]));
    end
    for (int k = int'(PassStages) - 1; k > 0; k--) core_misses[k] = core_misses[k-1];
    core_misses[0] = core_thread;
    return back;
  endfunction

  // ---------------------------------------------------------------------------
  // COMPARISON AND CLOCKING
  // ---------------------------------------------------------------------------
  pf_req_t taken[$];
  bit check_quiet = 1'b0;  // directed: no offer expected in this stretch

  function automatic void compare_outputs();
    int offered;
    offered = offered_thread();
    expect_eq("cand_valid_o", 64'(cand_valid), 64'(offered >= 0));
    if (offered >= 0 && cand_valid === 1'b1) begin
      expect_eq("cand_o.thread", 64'(cand.thread), 64'(offered));
      expect_eq("cand_o.line", 64'(cand.line), 64'(candidates[offered].line));
      expect_eq("cand_o.write", 64'(cand.write), 64'(candidates[offered].write));
    end
    for (int t = 0; t < int'(NumThreads); t++)
    expect_eq($sformatf("idle_o[%0d]", t), 64'(idle[t]), 64'(!candidates[t].full));
    if (check_quiet) expect_eq("no offer in a quiet stretch", 64'(cand_valid), 0);
  endfunction

  // The model checks and steps in the middle of every cycle, once the inputs
  // have settled
  always @(negedge clk) begin
    if (!rst_n) model_reset();
    compare_outputs();
    if (rst_n) begin
      if (cand_valid === 1'b1 && cand_ready) taken.push_back(cand);
      if (giveback_valid && takes[1].valid && giveback !== takes[1].request)
        fail("testbench: a give-back that does not repeat its take");
      model_step(enable, int'(distance), cand_ready, train_valid, train, mq_free, int'(mshr_spare),
                 giveback_valid);
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    giveback_valid = 1'b0;
    seen[SeenReset]++;
    ticks(cycles);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED HELPERS
  // ---------------------------------------------------------------------------
  function automatic ppn_t random_page();
    return ppn_t'({$urandom, $urandom});
  endfunction

  function automatic pf_req_t request(int thread, ppn_t page, int offset, bit write);
    pf_req_t result;
    result.thread = thread_id_t'(thread);
    result.line   = {page, page_line_t'(offset)};
    result.write  = write;
    return result;
  endfunction

  task automatic show_event(int thread, ppn_t page, int offset, bit store = 1'b0);
    train_valid  = 1'b1;
    train.thread = thread_id_t'(thread);
    train.line   = {page, page_line_t'(offset)};
    train.store  = store;
    tick();
    train_valid = 1'b0;
    train = '0;
  endtask

  // A stream of four events, confident at the last one
  task automatic show_stream(int thread, ppn_t page, int first, int stride, bit store = 1'b0);
    for (int i = 0; i < 4; i++) show_event(thread, page, first + i * stride, store);
  endtask

  task automatic quiet(int cycles);
    check_quiet = 1'b1;
    ticks(cycles);
    check_quiet = 1'b0;
  endtask

  // Offsets first, first + stride, ... as requests of one stream
  function automatic void add_lines(ref pf_req_t list[$], input int thread, input ppn_t page,
                                    input int first, input int stride, input int lines,
                                    input bit write = 1'b0);
    for (int i = 0; i < lines; i++)
    list.push_back(request(thread, page, first + i * stride, write));
  endfunction

  // Takes for a number of cycles and checks the lines taken, in order
  task automatic expect_takes(string what, int cycles, pf_req_t want[$]);
    taken.delete();
    cand_ready = 1'b1;
    ticks(cycles);
    cand_ready = 1'b0;
    expect_eq({what, ": candidates taken"}, 64'(taken.size()), 64'(want.size()));
    for (int i = 0; i < want.size() && i < taken.size(); i++)
      expect_eq($sformatf("%s: take %0d", what, i), 64'(taken[i]), 64'(want[i]));
  endtask

  // Takes for a number of cycles and checks that exactly the lines first,
  // first + stride, ... of one stream were taken, in order
  task automatic expect_stream(string what, int cycles, int thread, ppn_t page, int first,
                               int stride, int lines, bit write = 1'b0);
    pf_req_t want[$];
    add_lines(want, thread, page, first, stride, lines, write);
    expect_takes(what, cycles, want);
  endtask

  function automatic void expect_offer(string what, pf_req_t want);
    expect_eq({what, ": offer valid"}, 64'(cand_valid), 1);
    expect_eq({what, ": offer"}, 64'(cand), 64'(want));
  endfunction

  // Empties every thread with a cycle of clear enables
  task automatic clear_all();
    enable = '0;
    tick();
    enable = '1;
  endtask

  task automatic open_rooms();
    for (int t = 0; t < int'(MaxThreads); t++) mq_free[t] = mq_count_t'(MaxMqDepth);
    mshr_spare = mshr_count_t'(NumMshrs);
  endtask

  task automatic idle_inputs();
    enable = '1;
    distance = distance_t'(PrefetchResetDistance);
    train_valid = 1'b0;
    train = '0;
    cand_ready = 1'b0;
    giveback_valid = 1'b0;
    giveback = '0;
    open_rooms();
  endtask

  localparam int NoCycle = -9;  // no event, or no low enable, around the take

  // Takes the offer of this cycle, which must be want, and gives it back in
  // its S2 cycle. An event may be shown in cycle show_cycle of the take
  // (-1 for the cycle before, 0 for the take's own cycle, 1 for the next),
  // so that it is applied one cycle later, and the thread's enable may be
  // low in cycle low_cycle (0 to 2).
  task automatic take_then_give_back(string what, pf_req_t want, int show_cycle = NoCycle,
                                     pf_train_t show = '0, int low_cycle = NoCycle);
    int thread;
    thread = int'(want.thread);
    if (show_cycle == -1) begin
      train_valid = 1'b1;
      train = show;
      tick();
      train_valid = 1'b0;
      train = '0;
    end
    expect_offer({what, ": offer to take"}, want);
    for (int k = 0; k < int'(PassStages); k++) begin
      cand_ready = (k == 0);
      train_valid = (k == show_cycle);
      train = (k == show_cycle) ? show : '0;
      giveback_valid = (k == PassStages - 1);
      giveback = (k == PassStages - 1) ? want : '0;
      if (low_cycle != NoCycle) enable[thread] = (k != low_cycle);
      tick();
    end
    cand_ready = 1'b0;
    train_valid = 1'b0;
    train = '0;
    giveback_valid = 1'b0;
    giveback = '0;
    if (low_cycle != NoCycle) enable[thread] = 1'b1;
  endtask

  // Takes in every cycle for a stretch and returns the cycles of the takes
  task automatic take_cycles(int cycles, ref int unsigned when[$]);
    when.delete();
    cand_ready = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (cand_valid === 1'b1) when.push_back(cycle);
      tick();
    end
    cand_ready = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED TESTS
  // ---------------------------------------------------------------------------
  task automatic test_stride_found();
    ppn_t page;
    ppn_t other;
    page  = random_page();
    other = random_page();

    // Two equal deltas are not enough
    show_event(2, page, 10);
    show_event(2, page, 13);
    show_event(2, page, 16);
    quiet(20);

    // The third equal delta fills the register two cycles after it is applied
    show_event(2, page, 19);
    quiet(2);
    expect_offer("first candidate", request(2, page, 22, 1'b0));
    expect_stream("distance 4 ahead", 16, 2, page, 22, 3, 4);
    quiet(10);

    // Each further access of the stride asks for one more line
    show_event(2, page, 22);
    expect_stream("one more", 6, 2, page, 34, 3, 1);
    quiet(6);

    // A broken third delta
    show_event(3, other, 10);
    show_event(3, other, 13);
    show_event(3, other, 16);
    show_event(3, other, 20);
    quiet(20);

    // A store stream asks for ownership
    other = random_page();
    show_stream(5, other, 0, 8, 1'b1);
    expect_stream("store stream", 16, 5, other, 32, 8, 4, 1'b1);
    quiet(6);
  endtask

  task automatic test_stride_change();
    ppn_t page;
    page = random_page();

    show_stream(1, page, 5, 2);
    quiet(2);
    expect_offer("stride 2", request(1, page, 13, 1'b0));

    // A new stride empties the waiting candidate when it is applied
    show_event(1, page, 14);
    expect_offer("still offered while the event is applied", request(1, page, 13, 1'b0));
    tick();
    expect_eq("candidate emptied by a new stride", 64'(cand_valid), 0);
    expect_eq("idle after a new stride", 64'(idle[1]), 1);

    // Two more deltas of 3 make it confident again, now as a store stream
    show_event(1, page, 17);
    quiet(6);
    show_event(1, page, 20, 1'b1);
    expect_stream("stride 3", 16, 1, page, 23, 3, 4, 1'b1);
    quiet(6);

    // And a negative one, back to loads
    show_event(1, page, 19);
    show_event(1, page, 18);
    quiet(6);
    show_event(1, page, 17);
    expect_stream("stride -1", 16, 1, page, 16, -1, 4);
    quiet(6);
  endtask

  task automatic test_zero_delta();
    ppn_t page;
    page = random_page();
    distance = distance_t'(2);

    // Repeated lines neither train nor break the stream
    show_event(0, page, 30);
    show_event(0, page, 30);
    show_event(0, page, 32);
    show_event(0, page, 32);
    show_event(0, page, 34);
    show_event(0, page, 34);
    quiet(10);
    show_event(0, page, 36);
    quiet(2);
    expect_stream("after repeats", 10, 0, page, 38, 2, 2);

    // A repeat leaves the count ahead as it was
    show_event(0, page, 36);
    quiet(8);
    show_event(0, page, 38);
    quiet(2);
    expect_offer("after a match", request(0, page, 42, 1'b0));

    // ... and a waiting candidate in place
    show_event(0, page, 38);
    ticks(4);
    expect_offer("after a repeat", request(0, page, 42, 1'b0));
    expect_stream("after a repeat", 6, 0, page, 42, 2, 1);
    quiet(6);

    // A repeat of another kind leaves the stream's kind
    distance = distance_t'(1);
    page = random_page();
    show_stream(0, page, 0, 1);
    expect_stream("load stream", 6, 0, page, 4, 1, 1);
    show_event(0, page, 3, 1'b1);
    quiet(4);
    distance = distance_t'(2);
    expect_stream("kind after a store repeat", 6, 0, page, 5, 1, 1);
    quiet(4);
  endtask

  task automatic test_page_end();
    ppn_t page;
    distance = distance_t'(PrefetchMaxDistance);

    // Positive stride up to the top of the page
    page = random_page();
    show_stream(3, page, 40, 5);
    expect_stream("+5 at the page end", 16, 3, page, 60, 5, 1);
    show_event(3, page, 60);
    quiet(10);

    // The stream trains from the start in the next page
    show_event(3, page + 1, 1);
    show_event(3, page + 1, 6);
    show_event(3, page + 1, 11);
    quiet(6);
    show_event(3, page + 1, 16);
    expect_stream("+5 in the next page", 24, 3, page + 1, 21, 5, 8);
    quiet(6);

    // Negative stride down to line 0
    page = random_page();
    show_stream(4, page, 12, -3);
    expect_stream("-3 at the page start", 16, 4, page, 0, -3, 1);
    quiet(6);

    page = random_page();
    show_stream(5, page, 56, 1);
    expect_stream("+1 to line 63", 24, 5, page, 60, 1, 4);
    quiet(6);

    page = random_page();
    show_stream(6, page, 7, -1);
    expect_stream("-1 to line 0", 24, 6, page, 3, -1, 4);
    quiet(6);

    page = random_page();
    show_stream(1, page, 0, 15);
    expect_stream("+15", 16, 1, page, 60, 15, 1);
    quiet(6);

    // Confident, with the first line already outside
    page = random_page();
    show_stream(7, page, 0, 21);
    quiet(10);
    page = random_page();
    show_stream(0, page, 63, -21);
    quiet(10);
  endtask

  task automatic test_negative_stride();
    ppn_t page;
    page = random_page();

    show_stream(0, page, 60, -2, 1'b1);
    quiet(2);
    expect_offer("first of -2", request(0, page, 52, 1'b1));
    expect_stream("-2 ahead", 16, 0, page, 52, -2, 4, 1'b1);
    quiet(4);

    // Steady state: one line for each demand access
    for (int i = 0; i < 3; i++) begin
      show_event(0, page, 52 - 2 * i, 1'b1);
      expect_stream("-2 steady", 6, 0, page, 44 - 2 * i, -2, 1, 1'b1);
    end

    // A steeper negative stride, stopped by the page start
    show_event(0, page, 41);
    show_event(0, page, 34);
    quiet(6);
    show_event(0, page, 27);
    expect_stream("-7", 16, 0, page, 20, -7, 3);
    quiet(6);
  endtask

  task automatic test_two_streams_lru();
    ppn_t page_a;
    ppn_t page_b;
    ppn_t page_c;
    ppn_t page_d;
    ppn_t page_e;
    ppn_t page_f;
    pf_req_t want[$];
    int found;
    page_a   = random_page();
    page_b   = random_page();
    page_c   = random_page();
    distance = distance_t'(2);

    // Two streams of one thread, interleaved
    for (int i = 0; i < 4; i++) begin
      show_event(4, page_a, i);
      show_event(4, page_b, 60 - 2 * i, 1'b1);
    end
    taken.delete();
    cand_ready = 1'b1;
    ticks(16);
    cand_ready = 1'b0;
    add_lines(want, 4, page_a, 4, 1, 2);
    add_lines(want, 4, page_b, 52, -2, 2, 1'b1);
    expect_eq("two streams: takes", 64'(taken.size()), 4);
    foreach (want[i]) begin
      found = 0;
      foreach (taken[j]) if (taken[j] == want[i]) found++;
      expect_eq($sformatf("two streams: line %0d taken once", i), 64'(found), 1);
    end

    // A is used, so a third page replaces B
    show_event(4, page_a, 4);
    expect_stream("A after its match", 6, 4, page_a, 6, 1, 1);
    show_event(4, page_c, 10);
    quiet(4);

    // B is gone and replaces A, the older; A then replaces C
    show_event(4, page_b, 52, 1'b1);
    quiet(10);
    show_event(4, page_a, 5);
    quiet(10);

    // A repeat makes its stream the more recent one
    page_d = random_page();
    page_e = random_page();
    page_f = random_page();
    for (int i = 0; i < 4; i++) begin
      show_event(5, page_d, i);
      show_event(5, page_e, 10 + 2 * i);
    end
    taken.delete();
    cand_ready = 1'b1;
    ticks(16);
    cand_ready = 1'b0;
    expect_eq("D and E: takes", 64'(taken.size()), 4);
    show_event(5, page_d, 3);
    show_event(5, page_f, 30);
    show_event(5, page_d, 4);
    expect_stream("D kept", 6, 5, page_d, 6, 1, 1);
    show_event(5, page_e, 18);
    quiet(10);
  endtask

  task automatic test_distance();
    ppn_t page;

    // Distance 1: one line ahead
    distance = distance_t'(1);
    page = random_page();
    show_stream(5, page, 0, 2);
    quiet(2);
    expect_stream("distance 1", 8, 5, page, 8, 2, 1);
    quiet(4);
    for (int i = 0; i < 2; i++) begin
      show_event(5, page, 8 + 2 * i);
      expect_stream("distance 1, next", 6, 5, page, 10 + 2 * i, 2, 1);
    end
    clear_all();

    // Distance 8
    distance = distance_t'(8);
    page = random_page();
    show_stream(6, page, 0, 1);
    expect_stream("distance 8", 30, 6, page, 4, 1, 8);
    quiet(4);
    clear_all();

    // Raised and lowered in mid-stream
    distance = distance_t'(4);
    page = random_page();
    show_stream(7, page, 20, 1, 1'b1);
    expect_stream("distance 4", 16, 7, page, 24, 1, 4, 1'b1);
    distance = distance_t'(8);
    expect_stream("raised to 8", 16, 7, page, 28, 1, 4, 1'b1);
    distance = distance_t'(2);
    for (int i = 0; i < 6; i++) begin
      show_event(7, page, 24 + i, 1'b1);
      quiet(2);
    end
    show_event(7, page, 30, 1'b1);
    expect_stream("lowered to 2", 8, 7, page, 32, 1, 1, 1'b1);
    quiet(4);
  endtask

  task automatic test_enable_clear();
    ppn_t page_0;
    ppn_t page_6;
    page_0 = random_page();
    page_6 = random_page();

    show_stream(0, page_0, 0, 1);
    show_stream(6, page_6, 0, 3);
    ticks(3);
    expect_eq("thread 0 waiting", 64'(idle[0]), 0);
    expect_eq("thread 6 waiting", 64'(idle[6]), 0);

    // One cycle of a clear enable empties thread 6 only
    enable[6] = 1'b0;
    tick();
    enable[6] = 1'b1;
    expect_eq("thread 6 emptied", 64'(idle[6]), 1);
    expect_offer("thread 0 kept", request(0, page_0, 4, 1'b0));

    // Its stream trains again from the start
    show_event(6, page_6, 12);
    show_event(6, page_6, 15);
    show_event(6, page_6, 18);
    ticks(6);
    expect_eq("thread 6 retraining", 64'(idle[6]), 1);
    show_event(6, page_6, 21);
    ticks(2);
    expect_eq("thread 6 confident", 64'(idle[6]), 0);

    // A take in the cycle the enable falls still goes out
    expect_stream("thread 0 first", 1, 0, page_0, 4, 1, 1);
    expect_offer("thread 6 next", request(6, page_6, 24, 1'b0));
    enable[6] = 1'b0;
    expect_stream("taken as the enable falls", 1, 6, page_6, 24, 3, 1);
    enable[6] = 1'b1;
    expect_eq("thread 6 empty after the take", 64'(idle[6]), 1);
    show_event(6, page_6, 27);
    ticks(6);
    expect_eq("thread 6 emptied by the fall", 64'(idle[6]), 1);

    // An event shown while the enable is low is applied once it is high
    enable[6] = 1'b0;
    ticks(3);
    show_event(6, page_6, 40);
    enable[6] = 1'b1;
    show_event(6, page_6, 43);
    show_event(6, page_6, 46);
    show_event(6, page_6, 49);
    ticks(2);
    expect_eq("event before the enable rose", 64'(idle[6]), 0);

    // Thread 0 is unaffected and still ahead by the distance
    enable[6] = 1'b0;
    tick();
    enable[6] = 1'b1;
    expect_stream("thread 0 after thread 6 cleared", 12, 0, page_0, 5, 1, 3);

    // Every thread cleared
    clear_all();
    ticks(2);
    expect_eq("all idle", 64'(idle[NumThreads-1:0]), 64'({NumThreads{1'b1}}));
    show_event(0, page_0, 5);
    quiet(10);
  endtask

  task automatic test_reset_mid_stream();
    ppn_t page_a;
    ppn_t page_b;
    ppn_t page_c;
    pf_req_t want[$];
    page_a = random_page();
    page_b = random_page();
    page_c = random_page();

    // Threads 1 and 3 wait, thread 0 has been taken once and waits again,
    // so both pointers stand past thread 0, entry 0
    show_stream(1, random_page(), 0, 1);
    show_stream(3, random_page(), 0, 2);
    ticks(3);
    show_stream(0, random_page(), 0, 1);
    ticks(3);
    cand_ready = 1'b1;
    tick();
    cand_ready = 1'b0;
    ticks(3);
    show_event(5, page_c, 0);
    show_event(5, page_c, 2);

    // Reset falls in mid-cycle and empties everything at once
    rst_n = 1'b0;
    train_valid = 1'b1;
    train.thread = thread_id_t'(5);
    train.line = {page_c, page_line_t'(4)};
    #1;
    expect_eq("no offer in reset", 64'(cand_valid), 0);
    expect_eq("idle in reset", 64'(idle[NumThreads-1:0]), 64'({NumThreads{1'b1}}));
    seen[SeenReset]++;
    tick();
    train.line = {page_c, page_line_t'(6)};
    ticks(2);

    // An event in the first cycle after reset is taken, and entry 0 of
    // thread 0 is filled first when two entries become eligible together
    rst_n = 1'b1;
    for (int i = 0; i < 4; i++) begin
      show_event(0, page_a, i);
      show_event(0, page_b, 40 + 2 * i);
    end
    ticks(2);
    expect_offer("first fill after reset", request(0, page_a, 4, 1'b0));

    // The offer pointer is at thread 0 too
    show_stream(3, page_c, 0, 5);
    ticks(3);
    expect_eq("thread 3 waiting", 64'(idle[3]), 0);
    expect_offer("first offer after reset", request(0, page_a, 4, 1'b0));

    // Thread 5's events in reset were dropped
    show_event(5, page_c, 8);
    show_event(5, page_c, 10);
    show_event(5, page_c, 12);
    ticks(4);
    expect_eq("thread 5 untrained", 64'(idle[5]), 1);
    show_event(5, page_c, 14);
    ticks(2);
    expect_eq("thread 5 trained", 64'(idle[5]), 0);
    want.delete();
    add_lines(want, 0, page_a, 4, 1, 1);
    add_lines(want, 3, page_c, 20, 5, 1);
    add_lines(want, 5, page_c, 16, 2, 1);
    expect_takes("after reset", 3, want);
  endtask

  task automatic test_take_with_event();
    ppn_t page;
    ppn_t page_g;
    ppn_t page_h;
    pf_req_t want[$];

    // Match and take together: the count stays
    page = random_page();
    distance = distance_t'(2);
    show_stream(2, page, 0, 1);
    expect_stream("two ahead", 10, 2, page, 4, 1, 2);
    distance = distance_t'(4);
    ticks(2);
    expect_offer("third", request(2, page, 6, 1'b0));
    show_event(2, page, 4);
    expect_stream("taken with a match", 1, 2, page, 6, 1, 1);
    expect_stream("after match and take", 10, 2, page, 7, 1, 2);
    quiet(4);
    clear_all();

    // Match at count zero and take together
    page = random_page();
    show_stream(2, page, 0, 2);
    ticks(2);
    expect_offer("count zero", request(2, page, 8, 1'b0));
    show_event(2, page, 8);
    expect_stream("taken with a match at zero", 1, 2, page, 8, 2, 1);
    expect_stream("after match at zero", 16, 2, page, 10, 2, 4);
    quiet(4);
    clear_all();

    // New stride and take together: the event wins
    page = random_page();
    show_stream(2, page, 0, 1);
    ticks(2);
    show_event(2, page, 10);
    expect_stream("taken with a new stride", 1, 2, page, 4, 1, 1);
    quiet(4);
    show_event(2, page, 17);
    show_event(2, page, 24);
    expect_stream("after new stride and take", 16, 2, page, 31, 7, 4);
    quiet(4);
    clear_all();

    // New stride without a take empties the register
    page = random_page();
    show_stream(2, page, 0, 1);
    ticks(2);
    show_event(2, page, 9);
    expect_offer("before the new stride applies", request(2, page, 4, 1'b0));
    tick();
    expect_eq("emptied by the new stride", 64'(cand_valid), 0);
    want.delete();
    expect_takes("nothing left", 3, want);
    show_event(2, page, 15);
    show_event(2, page, 21);
    expect_stream("after the new stride", 16, 2, page, 27, 6, 4);
    quiet(4);
    clear_all();

    // Repeat and take together: the take counts
    page = random_page();
    show_stream(2, page, 0, 1);
    ticks(2);
    show_event(2, page, 3);
    expect_stream("taken with a repeat", 1, 2, page, 4, 1, 1);
    expect_stream("after repeat and take", 12, 2, page, 5, 1, 3);
    quiet(4);
    clear_all();

    // New page over the candidate's entry, taken together
    page   = random_page();
    page_g = random_page();
    page_h = random_page();
    show_stream(2, page, 0, 1);
    show_event(2, page_g, 50);
    ticks(2);
    expect_offer("before the new page", request(2, page, 4, 1'b0));
    show_event(2, page_h, 20);
    expect_stream("taken with a new page", 1, 2, page, 4, 1, 1);
    quiet(4);
    show_event(2, page, 4);
    show_event(2, page, 5);
    show_event(2, page, 6);
    quiet(6);
    show_event(2, page, 7);
    quiet(2);
    expect_offer("first page trained again", request(2, page, 8, 1'b0));
    clear_all();

    // New page over the candidate's entry, not taken
    page = random_page();
    show_stream(2, page, 0, 1);
    show_event(2, page_g, 50);
    ticks(2);
    show_event(2, page_h, 20);
    tick();
    expect_eq("emptied by a new page", 64'(cand_valid), 0);
    clear_all();

    // New stride of the other entry and take together
    page = random_page();
    show_stream(2, page, 0, 1);
    show_event(2, page_g, 10);
    ticks(2);
    show_event(2, page_g, 15);
    expect_stream("taken with the other entry's event", 1, 2, page, 4, 1, 1);
    expect_stream("after the other entry's event", 12, 2, page, 5, 1, 3);
    quiet(4);
  endtask

  task automatic test_round_robin();
    pf_req_t want[$];
    ppn_t pages[MaxThreads];
    for (int t = 0; t < int'(NumThreads); t++) pages[t] = random_page();

    // Every thread confident and waiting, then taken in thread order
    for (int i = 0; i < 4; i++)
      for (int t = 0; t < int'(NumThreads); t++) show_event(t, pages[t], 2 * i + t, t[0]);
    ticks(4);
    expect_eq("every thread waiting", 64'(idle[NumThreads-1:0]), 0);
    for (int t = 0; t < int'(NumThreads); t++) add_lines(want, t, pages[t], 8 + t, 2, 1, t[0]);
    expect_takes("one per thread in order", NumThreads, want);
  endtask

  task automatic test_hold_thread_room();
    ppn_t page;
    ppn_t other;
    ppn_t page_six;
    int unsigned when[$];
    page  = random_page();
    other = random_page();
    page_six = random_page();
    distance = distance_t'(PrefetchMaxDistance);

    // With no free entry, or one, the candidate waits in its register
    mq_free[3] = mq_count_t'(1);
    show_stream(3, page, 0, 1);
    quiet(6);
    expect_eq("held for thread room: register full", 64'(idle[3]), 0);
    mq_free[3] = mq_count_t'(0);
    quiet(4);

    // Another thread is not held by it
    show_stream(5, other, 10, 2);
    expect_stream("thread 5 beside a held thread 3", 8, 5, other, 18, 2, 3);
    clear_all();

    // Two free entries: every pass of the thread holds the next offer until
    // it leaves S2, so takes come four cycles apart
    mq_free[3] = mq_count_t'(MqMinFreeEntries);
    show_stream(3, page, 0, 1);
    ticks(2);
    take_cycles(21, when);
    expect_eq("two free: takes", 64'(when.size()), 6);
    for (int i = 1; i < when.size(); i++)
      expect_eq($sformatf("two free: take %0d four cycles after the one before", i),
                64'(when[i] - when[i-1]), 4);
    clear_all();

    // Three free: two passes in flight hold the third, so takes come two
    // cycles apart
    mq_free[3] = mq_count_t'(MqMinFreeEntries + 1);
    show_stream(3, page, 0, 1);
    ticks(2);
    take_cycles(11, when);
    expect_eq("three free: takes", 64'(when.size()), 6);
    for (int i = 1; i < when.size(); i++)
      expect_eq($sformatf("three free: take %0d two cycles after the one before", i),
                64'(when[i] - when[i-1]), 2);
    clear_all();

    // The room shown in one cycle holds the offer of the next
    mq_free[3] = mq_count_t'(MaxMqDepth);
    show_stream(3, page, 0, 1);
    ticks(2);
    expect_offer("room open", request(3, page, 4, 1'b0));
    mq_free[3] = mq_count_t'(MqMinFreeEntries - 1);
    tick();
    expect_eq("held a cycle after the room fell", 64'(cand_valid), 0);
    expect_eq("still waiting", 64'(idle[3]), 0);
    mq_free[3] = mq_count_t'(MqMinFreeEntries);
    tick();
    expect_offer("offered again", request(3, page, 4, 1'b0));
    expect_stream("thread 3 taken", 1, 3, page, 4, 1, 1);

    // A held thread is passed over, although the offer pointer is at it
    mq_free[4] = mq_count_t'(0);
    show_stream(4, other, 0, 1);
    show_stream(6, page_six, 0, 3);
    ticks(2);
    expect_eq("thread 4 waiting", 64'(idle[4]), 0);
    expect_stream("thread 6 ahead of a held thread 4", 1, 6, page_six, 12, 3, 1);
    open_rooms();
    clear_all();
  endtask

  task automatic test_hold_mshr_room();
    ppn_t pages[MaxThreads];
    int unsigned when[$];
    for (int t = 0; t < int'(NumThreads); t++) pages[t] = random_page();
    distance = distance_t'(PrefetchMaxDistance);

    // Below the MSHRs a prefetch needs, every thread waits
    mshr_spare = mshr_count_t'(MshrNeed - 1);
    for (int i = 0; i < 4; i++)
      for (int t = 0; t < int'(NumThreads); t++) show_event(t, pages[t], 3 * i, 1'b0);
    quiet(8);
    expect_eq("every thread waiting", 64'(idle[NumThreads-1:0]), 0);

    // With exactly the need, one pass holds every thread until it leaves S2
    mshr_spare = mshr_count_t'(MshrNeed);
    tick();
    take_cycles(20, when);
    expect_eq("need only: takes", 64'(when.size()), 5);
    for (int i = 1; i < when.size(); i++)
      expect_eq($sformatf("need only: take %0d four cycles after the one before", i),
                64'(when[i] - when[i-1]), 4);

    // Two more than the need: passes of any threads count, so three fit in
    // four cycles and the fourth waits
    mshr_spare = mshr_count_t'(MshrNeed + 2);
    ticks(4);
    take_cycles(16, when);
    expect_eq("need plus two: takes", 64'(when.size()), 12);
    for (int i = 3; i < when.size(); i++)
      expect_eq($sformatf("need plus two: take %0d four cycles after take %0d", i, i - 3),
                64'(when[i] - when[i-3]), 4);

    // The room falls while thread room is plentiful
    mshr_spare = mshr_count_t'(0);
    tick();
    tick();
    quiet(4);
    open_rooms();
    ticks(2);
    expect_eq("offered once the room is back", 64'(cand_valid), 1);
    clear_all();
  endtask

  task automatic test_giveback();
    ppn_t page;
    ppn_t page_g;
    pf_train_t between;
    page   = random_page();
    page_g = random_page();
    distance = distance_t'(4);

    // Applied: the count falls and the same line is offered again
    show_stream(1, page, 0, 2);
    ticks(2);
    take_then_give_back("first line", request(1, page, 8, 1'b0));
    ticks(2);
    expect_offer("given back", request(1, page, 8, 1'b0));
    expect_stream("whole distance after a give-back", 16, 1, page, 8, 2, 4);
    quiet(4);

    // A line given back while the next candidate waits takes that
    // candidate back, and the line given back comes next
    show_event(1, page, 8);
    show_event(1, page, 10);
    ticks(2);
    expect_offer("two more", request(1, page, 16, 1'b0));
    cand_ready = 1'b1;
    tick();
    cand_ready = 1'b0;
    ticks(1);
    expect_offer("next one waits", request(1, page, 18, 1'b0));
    giveback_valid = 1'b1;
    giveback = request(1, page, 16, 1'b0);
    tick();
    giveback_valid = 1'b0;
    expect_eq("waiting candidate taken back", 64'(idle[1]), 1);
    ticks(1);
    expect_stream("given back, then the next", 8, 1, page, 16, 2, 2);
    quiet(4);
    clear_all();

    // A take of the waiting candidate in the give-back's cycle still makes
    // its pass but leaves the count, and its own give-back is ignored. The
    // line given back comes next, then the line of that pass again.
    show_stream(1, page, 0, 2);
    ticks(2);
    cand_ready = 1'b1;
    tick();
    cand_ready = 1'b0;
    ticks(1);
    expect_offer("second waits", request(1, page, 10, 1'b0));
    giveback_valid = 1'b1;
    giveback = request(1, page, 8, 1'b0);
    taken.delete();
    cand_ready = 1'b1;
    tick();
    cand_ready = 1'b0;
    giveback_valid = 1'b0;
    expect_eq("taken with the give-back", 64'(taken.size()), 1);
    tick();
    giveback_valid = 1'b1;
    giveback = request(1, page, 10, 1'b0);
    tick();
    giveback_valid = 1'b0;
    expect_stream("count kept by the take, give-back of the stale take ignored", 16, 1, page, 8, 2, 4);
    quiet(4);
    clear_all();

    // Refused at count zero: a demand access with the take has reached the
    // line before the give-back
    show_stream(1, page, 0, 2);
    ticks(2);
    between.thread = thread_id_t'(1);
    between.line = {page, page_line_t'(8)};
    between.store = 1'b0;
    take_then_give_back("reached by a demand", request(1, page, 8, 1'b0), 0, between);
    ticks(2);
    expect_offer("past the demand's line", request(1, page, 10, 1'b0));
    expect_stream("count zero kept", 16, 1, page, 10, 2, 4);
    quiet(4);
    clear_all();

    // Applied with a stride match in the same cycle
    show_stream(1, page, 0, 2);
    ticks(2);
    take_then_give_back("match with the give-back", request(1, page, 8, 1'b0), 1, between);
    ticks(2);
    expect_stream("match and give-back", 16, 1, page, 10, 2, 4);
    quiet(4);
    clear_all();
  endtask

  task automatic test_giveback_refused();
    ppn_t page;
    ppn_t page_g;
    ppn_t page_h;
    pf_train_t between;
    page   = random_page();
    page_g = random_page();
    page_h = random_page();
    distance = distance_t'(4);

    // The entry took a new stride between the take and the give-back
    show_stream(2, page, 0, 1);
    ticks(2);
    between.thread = thread_id_t'(2);
    between.line = {page, page_line_t'(20)};
    between.store = 1'b0;
    take_then_give_back("new stride between", request(2, page, 4, 1'b0), 1, between);
    quiet(4);
    show_event(2, page, 22);
    show_event(2, page, 24);
    show_event(2, page, 26);
    expect_stream("new stride kept", 16, 2, page, 28, 2, 4);
    quiet(4);
    clear_all();

    // The entry was taken for a new page between the take and the give-back
    show_stream(2, page, 0, 1);
    show_event(2, page_g, 30);
    ticks(2);
    between.line = {page_h, page_line_t'(40)};
    take_then_give_back("new page between", request(2, page, 4, 1'b0), 1, between);
    quiet(4);
    show_event(2, page_g, 31);
    show_event(2, page_g, 32);
    quiet(4);
    show_event(2, page_g, 33);
    expect_stream("other entry untouched", 16, 2, page_g, 34, 1, 4);
    quiet(4);
    clear_all();

    // The thread's enable was low between the take and the give-back. The
    // give-back comes with the first event of a new stream.
    show_stream(2, page, 0, 1);
    ticks(2);
    expect_offer("before the enable falls", request(2, page, 4, 1'b0));
    cand_ready = 1'b1;
    tick();
    cand_ready = 1'b0;
    enable[2] = 1'b0;
    tick();
    enable[2] = 1'b1;
    giveback_valid = 1'b1;
    giveback = request(2, page, 4, 1'b0);
    show_event(2, page, 10);
    giveback_valid = 1'b0;
    giveback = '0;
    show_event(2, page, 11);
    show_event(2, page, 12);
    show_event(2, page, 13);
    ticks(2);
    expect_stream("retrained after the enable", 3, 2, page, 14, 1, 2);
    tick();
    giveback_valid = 1'b1;
    giveback = request(2, page, 15, 1'b0);
    tick();
    giveback_valid = 1'b0;
    giveback = '0;
    ticks(2);
    expect_offer("a give-back of a take after the enable applies", request(2, page, 15, 1'b0));
    clear_all();

    // A give-back of a take made in the cycle the enable falls is ignored
    show_stream(2, page, 0, 1);
    ticks(2);
    enable[2] = 1'b0;
    cand_ready = 1'b1;
    tick();
    cand_ready = 1'b0;
    enable[2] = 1'b1;
    tick();
    giveback_valid = 1'b1;
    giveback = request(2, page, 4, 1'b0);
    tick();
    giveback_valid = 1'b0;
    giveback = '0;
    quiet(6);
    expect_eq("nothing left of the thread", 64'(idle[2]), 1);
    clear_all();
  endtask

  task automatic test_giveback_stale();
    ppn_t page;
    ppn_t other;
    pf_train_t show;
    distance = distance_t'(4);

    // Each stale take below meets a count of one in the give-back cycle had
    // it stayed fresh, so the give-back would have asked for line 4 again

    // Enable low in the take's cycle, the next or the give-back's: the
    // thread is empty afterwards and trains again from the start
    for (int low = 0; low < int'(PassStages); low++) begin
      page = random_page();
      show_stream(2, page, 0, 1);
      ticks(2);
      take_then_give_back($sformatf("enable low in cycle %0d of the take", low),
                          request(2, page, 4, 1'b0), NoCycle, '0, low);
      expect_eq("thread empty after the stale give-back", 64'(idle[2]), 1);
      quiet(6);
      show_event(2, page, 4);
      show_event(2, page, 5);
      show_event(2, page, 6);
      quiet(6);
      show_event(2, page, 7);
      expect_stream("trained again after the stale give-back", 16, 2, page, 8, 1, 4);
      quiet(4);
      clear_all();
    end

    // New stride applied in the take's cycle, the next or the give-back's:
    // the entry keeps the new stride of 2 from line 5
    for (int when = -1; when < int'(PassStages) - 1; when++) begin
      page = random_page();
      show_stream(2, page, 0, 1);
      ticks(2);
      show.thread = thread_id_t'(2);
      show.line = {page, page_line_t'(5)};
      show.store = 1'b0;
      take_then_give_back($sformatf("new stride shown in cycle %0d of the take", when),
                          request(2, page, 4, 1'b0), when, show);
      quiet(4);
      show_event(2, page, 7);
      quiet(6);
      show_event(2, page, 9);
      expect_stream("new stride kept over the stale give-back", 16, 2, page, 11, 2, 4);
      quiet(4);
      clear_all();
    end

    // New page over the entry, shown in the take's cycle: the page and its
    // stream are gone, and the other page trains from its first line
    page  = random_page();
    other = random_page();
    show_stream(2, page, 0, 1);
    show_event(2, other, 30);
    ticks(2);
    show.thread = thread_id_t'(2);
    show.line = {random_page(), page_line_t'(40)};
    show.store = 1'b0;
    take_then_give_back("new page", request(2, page, 4, 1'b0), 0, show);
    quiet(4);
    show_event(2, page, 5);
    show_event(2, page, 6);
    show_event(2, page, 7);
    quiet(6);
    show_event(2, page, 8);
    expect_stream("old page trained from the start", 16, 2, page, 9, 1, 4);
    quiet(4);
    clear_all();

    // Not stale: a repeat of the last line, or a new stride of the other
    // entry, between take and give-back. The count falls to zero and line 4
    // is asked for again.
    for (int variant = 0; variant < 2; variant++) begin
      page  = random_page();
      other = random_page();
      show_stream(2, page, 0, 1);
      show_event(2, other, 30);
      show_event(2, other, 31);
      ticks(2);
      show.thread = thread_id_t'(2);
      show.line = (variant == 0) ? {page, page_line_t'(3)} : {other, page_line_t'(40)};
      show.store = 1'b0;
      take_then_give_back(variant == 0 ? "repeat between" : "other entry renewed between",
                          request(2, page, 4, 1'b0), 0, show);
      ticks(1);
      expect_stream("line given back asked again", 16, 2, page, 4, 1, 4);
      quiet(4);
      clear_all();
    end
  endtask

  task automatic test_spent_candidate();
    ppn_t page;
    page = random_page();
    distance = distance_t'(2);

    // Count at zero, candidate for line 8 waiting: a demand on 8 spends it
    show_stream(4, page, 0, 2);
    ticks(2);
    expect_offer("waiting at count zero", request(4, page, 8, 1'b0));
    show_event(4, page, 8);
    expect_offer("still offered while the event is applied", request(4, page, 8, 1'b0));
    tick();
    expect_eq("spent", 64'(idle[4]), 1);
    tick();
    expect_offer("one stride past the demand", request(4, page, 10, 1'b0));
    expect_stream("after the spend", 8, 4, page, 10, 2, 2);
    quiet(4);

    // Count above zero: the demand leaves the candidate
    show_event(4, page, 10);
    ticks(2);
    expect_offer("count one", request(4, page, 14, 1'b0));
    show_event(4, page, 12);
    tick();
    expect_offer("kept at count one", request(4, page, 14, 1'b0));
    expect_stream("kept candidate", 4, 4, page, 14, 2, 2);
    quiet(4);

    // A store stream spends the same way
    clear_all();
    page = random_page();
    show_stream(4, page, 40, -3, 1'b1);
    ticks(2);
    expect_offer("store stream waiting", request(4, page, 28, 1'b1));
    show_event(4, page, 28, 1'b1);
    tick();
    tick();
    expect_offer("store stream after the spend", request(4, page, 25, 1'b1));
    clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------------
  localparam int unsigned Generators = 3;
  localparam int unsigned SharedPages = 4;

  ppn_t generator_page[MaxThreads][Generators];
  int generator_line[MaxThreads][Generators];
  int generator_stride[MaxThreads][Generators];
  bit generator_store[MaxThreads][Generators];
  ppn_t shared_page[SharedPages];

  function automatic int random_stride();
    int stride;
    if ($urandom_range(9) == 0) stride = $urandom_range(2 * (PageLines - 1)) - (PageLines - 1);
    else stride = $urandom_range(24) - 12;
    if (stride == 0) stride = 1;
    return stride;
  endfunction

  function automatic void new_generator(int t, int g);
    generator_page[t][g] = ($urandom_range(3) == 0) ? shared_page[$urandom_range(SharedPages-1)] :
        random_page();
    generator_line[t][g] = $urandom_range(PageLines - 1);
    generator_stride[t][g] = random_stride();
    generator_store[t][g] = 1'($urandom_range(1));
  endfunction

  // One event of thread t: mostly along a stream, sometimes off it
  function automatic pf_train_t random_event(int t, bit calm);
    pf_train_t result;
    int g;
    int choice;
    int line;
    ppn_t page;
    choice = $urandom_range(99);
    g = (choice < 60) ? 0 : (choice < 90 || calm) ? 1 : 2;
    choice = $urandom_range(99);
    page = generator_page[t][g];
    line = generator_line[t][g];
    if (choice < 70) begin
      line += generator_stride[t][g];
      if (line < 0 || line >= int'(PageLines)) begin
        if ($urandom_range(1) == 0) begin
          page = (line < 0) ? page - 1 : page + 1;
          line = (line + int'(PageLines)) % PageLines;
        end else begin
          new_generator(t, g);
          page = generator_page[t][g];
          line = generator_line[t][g];
        end
      end
    end else if (choice < 80 || (calm && choice >= 88)) begin
      // repeat
    end else if (choice < 88) begin
      line = $urandom_range(PageLines - 1);
    end else if (choice < 95) begin
      generator_stride[t][g] = random_stride();
    end else begin
      // a stray access that leaves the stream as it was
      page = ($urandom_range(1) == 0) ? shared_page[$urandom_range(SharedPages-1)] : random_page();
      result.thread = thread_id_t'(t);
      result.line = {page, page_line_t'($urandom_range(PageLines - 1))};
      result.store = 1'($urandom_range(1));
      return result;
    end
    generator_page[t][g] = page;
    generator_line[t][g] = line;
    result.thread = thread_id_t'(t);
    result.line = {page, page_line_t'(line)};
    result.store = ($urandom_range(9) == 0) ? 1'($urandom_range(1)) : generator_store[t][g];
    return result;
  endfunction

  // An event in the page of a take's entry with a delta other than its
  // stride, applied in the S2 cycle of the take's pass
  localparam int RenewingSteps[4] = '{1, -1, 2, -2};

  function automatic pf_train_t renewing_event(take_t take);
    pf_train_t result;
    stream_t stream;
    int line;
    stream = streams[take.thread][take.entry];
    line = stream.last;
    foreach (RenewingSteps[i]) begin
      int delta;
      delta = stream.stride + RenewingSteps[i];
      if (line == stream.last && delta != 0 && stream.last + delta >= 0 &&
          stream.last + delta < int'(PageLines))
        line = stream.last + delta;
    end
    result.thread = thread_id_t'(take.thread);
    result.line = {stream.page, page_line_t'(line)};
    result.store = stream.store;
    return result;
  endfunction

  // Rooms shown to the unit: open, near the limits of both, or moving
  // freely, so that holds start and end with passes in flight
  typedef enum int {
    RoomOpen,
    RoomThreadTight,
    RoomMshrTight,
    RoomBoth
  } room_mode_e;

  function automatic void random_rooms(room_mode_e mode);
    for (int t = 0; t < int'(MaxThreads); t++) begin
      if (mode inside {RoomThreadTight, RoomBoth}) begin
        if ($urandom_range(3) == 0)
          mq_free[t] = mq_count_t'($urandom_range(MqMinFreeEntries + 2, MqMinFreeEntries - 1));
        if (mq_free[t] > MaxMqDepth) mq_free[t] = mq_count_t'(MaxMqDepth);
      end else begin
        mq_free[t] = mq_count_t'(MaxMqDepth);
      end
    end
    if (mode inside {RoomMshrTight, RoomBoth}) begin
      if ($urandom_range(3) == 0) mshr_spare = mshr_count_t'($urandom_range(MshrNeed + 3, 0));
      if (mshr_spare > NumMshrs) mshr_spare = mshr_count_t'(NumMshrs);
    end else begin
      mshr_spare = mshr_count_t'(NumMshrs);
    end
  endfunction

  bit rooms_from_model = 1'b1;

  task automatic random_traffic(int cycles);
    int event_percent;
    int ready_percent;
    int giveback_percent;
    int focus;
    bit calm;
    room_mode_e room_mode;
    rooms_reset();
    for (int i = 0; i < int'(SharedPages); i++) shared_page[i] = random_page();
    for (int t = 0; t < int'(MaxThreads); t++)
      for (int g = 0; g < int'(Generators); g++) new_generator(t, g);

    for (int i = 0; i < cycles; i++) begin
      // New rates every 400 cycles
      if (i % 400 == 0) begin
        case ($urandom_range(
            3
        ))
          0: event_percent = 20;
          1: event_percent = 50;
          2: event_percent = 90;
          default: event_percent = 100;
        endcase
        case ($urandom_range(
            4
        ))
          0: ready_percent = 0;
          1: ready_percent = 10;
          2: ready_percent = 50;
          3: ready_percent = 90;
          default: ready_percent = 100;
        endcase
        focus = ($urandom_range(2) == 0) ? int'($urandom_range(NumThreads - 1)) : -1;
        calm  = ($urandom_range(1) == 0);
        room_mode = room_mode_e'($urandom_range(3));
        case ($urandom_range(
            3
        ))
          0: giveback_percent = 0;
          1: giveback_percent = 10;
          2: giveback_percent = 50;
          default: giveback_percent = 90;
        endcase
        case ($urandom_range(
            4
        ))
          0: miss_percent = 0;
          1: miss_percent = 10;
          2: miss_percent = 30;
          3: miss_percent = 60;
          default: miss_percent = 90;
        endcase
        case ($urandom_range(
            2
        ))
          0: begin
            latency_low  = 8;
            latency_high = 24;
          end
          1: begin
            latency_low  = 30;
            latency_high = 40;
          end
          default: begin
            latency_low  = 40;
            latency_high = 120;
          end
        endcase
        case ($urandom_range(
            2
        ))
          0: other_drop_percent = 0;
          1: other_drop_percent = 10;
          default: other_drop_percent = 40;
        endcase
      end

      // The pass of the take two cycles ago is in S2, and a pass dropped for
      // room gives its line back
      if (rooms_from_model) begin
        mq_free = free_next;
        mshr_spare = spare_next;
        giveback_valid = rooms_step();
      end else begin
        random_rooms(room_mode);
        giveback_valid = takes[1].valid && $urandom_range(99) < giveback_percent;
      end
      giveback = giveback_valid ? takes[1].request : '0;

      train_valid = $urandom_range(99) < event_percent;
      if (focus >= 0 && $urandom_range(99) < 70) train = random_event(focus, calm);
      else train = random_event($urandom_range(NumThreads - 1), calm);
      if (rooms_from_model && takes[0].valid && $urandom_range(7) == 0) begin
        train_valid = 1'b1;
        train = renewing_event(takes[0]);
      end
      cand_ready = $urandom_range(99) < ready_percent;

      // A thread whose pass is given back now is sometimes disabled in the
      // same cycle, which makes its take stale
      if (rooms_from_model && giveback_valid && $urandom_range(3) == 0)
        enable[takes[1].thread] = 1'b0;

      // Enable bits fall now and then for a few tens of cycles
      if ($urandom_range(299) == 0) begin
        int t;
        t = $urandom_range(NumThreads - 1);
        // Half the time the thread offered, to meet a take as the enable falls
        if ($urandom_range(1) == 0 && offered_thread() >= 0) t = offered_thread();
        // With rooms from the model, often the thread of a pass in flight,
        // to meet a give-back of a take whose thread was disabled since
        else if (rooms_from_model && $urandom_range(1) == 0 && takes[0].valid) t = takes[0].thread;
        enable[t] = 1'b0;
      end
      if ($urandom_range(39) == 0) enable = '1;
      if ($urandom_range(3999) == 0) enable = thread_mask_t'($urandom);
      if ($urandom_range(399) == 0) distance = distance_t'($urandom_range(PrefetchMaxDistance, 1));

      if (i == cycles / 2 || $urandom_range(9999) == 0) begin
        apply_reset($urandom_range(3, 1));
        rooms_reset();
      end else begin
        tick();
      end
    end
    train_valid = 1'b0;
    cand_ready  = 1'b0;
    giveback_valid = 1'b0;
    open_rooms();
  endtask

  // Cases that rooms from the model can reach in this build. The queues of
  // few threads cannot fill enough MSHRs to leave less than the prefetch
  // room, and a pass given back never meets a take of its thread (above).
  function automatic bit room_case_reachable(seen_e kind);
    bit mshr_short;
    mshr_short = NumThreads * MaxMqDepth + MshrNeed > NumMshrs;
    if (kind == SeenGivebackWithTake) return 1'b0;
    if (kind inside {SeenHeldMshr, SeenDropMshrRoom}) return mshr_short;
    return 1'b1;
  endfunction

  function automatic void require_seen(seen_e kind, int unsigned least);
    checks++;
    if (seen[kind] < least)
      fail($sformatf(
           "random traffic reached %s %0d times, expected at least %0d",
           kind.name(),
           seen[kind],
           least
           ));
  endfunction

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  // Each test runs in an initial block of its own, because Verilator builds
  // one C++ coroutine per block and a single block of every test took minutes
  // to compile. Each block seeds its own process from +seed.
  bit started = 1'b0;
  bit finished = 1'b0;
  int cycles;

  // Waits for the start, seeds the block's own process and tells whether
  // the block's test was chosen
  task automatic start_block(string name, output bit chosen);
    wait (started);
    void'($urandom(seed));
    chosen = test_name == name;
  endtask

  initial begin
    bit chosen;
    start_block("stride_found", chosen);
    if (chosen) begin
      test_stride_found();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("stride_change", chosen);
    if (chosen) begin
      test_stride_change();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("zero_delta", chosen);
    if (chosen) begin
      test_zero_delta();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("page_end", chosen);
    if (chosen) begin
      test_page_end();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("negative_stride", chosen);
    if (chosen) begin
      test_negative_stride();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("two_streams_lru", chosen);
    if (chosen) begin
      test_two_streams_lru();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("distance", chosen);
    if (chosen) begin
      test_distance();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("enable_clear", chosen);
    if (chosen) begin
      test_enable_clear();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("reset_mid_stream", chosen);
    if (chosen) begin
      test_reset_mid_stream();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("take_with_event", chosen);
    if (chosen) begin
      test_take_with_event();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("round_robin", chosen);
    if (chosen) begin
      test_round_robin();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("hold_thread_room", chosen);
    if (chosen) begin
      test_hold_thread_room();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("hold_mshr_room", chosen);
    if (chosen) begin
      test_hold_mshr_room();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("giveback", chosen);
    if (chosen) begin
      test_giveback();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("giveback_refused", chosen);
    if (chosen) begin
      test_giveback_refused();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("giveback_stale", chosen);
    if (chosen) begin
      test_giveback_stale();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("spent_candidate", chosen);
    if (chosen) begin
      test_spent_candidate();
      finished = 1'b1;
    end
  end

  initial begin
    bit chosen;
    start_block("random", chosen);
    if (chosen) begin
      random_traffic(cycles);
      finished = 1'b1;
    end
  end

  initial begin
    string known[$];
    string hits [$];
    string rooms;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("rooms=%s", rooms)) begin
      if (rooms == "random") rooms_from_model = 1'b0;
      else if (rooms != "model") $fatal(1, "unknown room source %s", rooms);
    end
    for (int k = 0; k < int'(SeenKinds); k++) seen[k] = 0;

    idle_inputs();
    model_reset();
    rst_n = 1'b0;
    ticks(2);
    rst_n = 1'b1;
    tick();

    known = '{
        "stride_found",
        "stride_change",
        "zero_delta",
        "page_end",
        "negative_stride",
        "two_streams_lru",
        "distance",
        "enable_clear",
        "reset_mid_stream",
        "take_with_event",
        "round_robin",
        "hold_thread_room",
        "hold_mshr_room",
        "giveback",
        "giveback_refused",
        "giveback_stale",
        "spent_candidate",
        "random"
    };
    hits = known.find(name) with (name == test_name);
    if (hits.size() == 0) $fatal(1, "unknown test %s", test_name);
    started = 1'b1;
    wait (finished);
    if (test_name == "random" && cycles >= 20000) begin
      // Rooms from the model never give back a pass of a thread whose
      // candidate is taken in the same cycle, because the room that dropped
      // the pass also holds the thread's offer. Only random rooms reach it.
      for (int k = 0; k < int'(SeenKinds); k++) begin
        if (rooms_from_model ? room_case_reachable(seen_e'(k)) : k < int'(SeenMissSent))
          require_seen(seen_e'(k), 1);
      end
      require_seen(SeenTake, 1000);
      require_seen(SeenTakeMatch, 10);
      require_seen(SeenKillStride, 10);
      require_seen(SeenReplaceOlder, 100);
      require_seen(SeenGivebackApplied, 100);
      require_seen(SeenGivebackTakesBack, 10);
      require_seen(SeenSpent, 10);
      require_seen(SeenHeldThread, 100);
      if (!rooms_from_model || room_case_reachable(SeenHeldMshr)) require_seen(SeenHeldMshr, 100);
      if (rooms_from_model) begin
        require_seen(SeenDropThreadRoom, 1);
        require_seen(SeenGivebackRenewed, 10);
        require_seen(SeenGivebackDisabled, 10);
      end else begin
        require_seen(SeenGivebackRenewed, 10);
      end
    end
    ticks(4);

    for (int k = 0; k < int'(SeenKinds); k++) begin
      seen_e kind;
      kind = seen_e'(k);
      $display("  %s %0d", kind.name(), seen[k]);
    end
    if (errors != 0) $fatal(1, "FAIL: %s, %0d errors in %0d checks", test_name, errors, checks);
    $display("PASS: %s, %0d checks over %0d cycles", test_name, checks, cycle);
    $finish;
  end

endmodule
