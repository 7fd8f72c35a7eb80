// Stride prefetcher in the testbench: reference of the stream table, request monitor and stride streams.
package mkl1_pf_pkg;

  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;
  import mkl1_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // RULES
  // ---------------------------------------------------------------------------
  localparam logic [31:0] PrefetchCtrlMask = 32'h0000_07ff;
  localparam logic [31:0] PrefetchCtrlReset = 32'h0000_0300;
  localparam int unsigned PageLines = 1 << PageLineWidth;
  // A hardware prefetch enters the queue only with MqMinFreeEntries free
  localparam int unsigned ThreadPrefetchLimit = DefMqDepth - MqMinFreeEntries + 1;
  localparam int unsigned ConfidenceMax = 3;
  localparam int unsigned EventsToConfident = 4;

  // An event taken at cycle a is applied at the end of a+3, fills a candidate
  // at a+4 and passes S2 at a+7 at the earliest, so its first request cannot
  // reach the link before a+8. One cycle is left as margin.
  localparam longint unsigned MinLead = 7;

  // A pass in S0 to S2, or taken as the enable falls, may still be queued
  // this long after a thread is turned off or held.
  localparam longint unsigned DrainPassCycles = 8;

  // Testbench margins, not rules of the block. A queued prefetch aged into
  // the ownership class still waits behind demand misses for an MSHR, which
  // we bound by rounds of the home's latency. A stream line whose request
  // trails a further line of its stream by more than SkipSlack counts as
  // skipped, which leaves room for an eviction read owed on its way.
  localparam int unsigned ServeRounds = 3;
  localparam longint unsigned ServeSlack = 16;
  localparam longint unsigned SkipSlack = 32;
  localparam longint unsigned HazardCycles = 4;
  // A park of a request taken this near a write that holds its thread may
  // be the hold's or a miss's
  localparam longint unsigned HoldMargin = 2;
  // Requests kept for the MSHR room, by age after their grant and by number
  localparam longint unsigned WindowCycles = 512;
  localparam int unsigned WindowRequests = 256;

  localparam int unsigned KindLoad = 1;
  localparam int unsigned KindStore = 2;

  typedef enum int {
    EventNone,
    EventCertain,
    EventUncertain
  } pf_event_e;

  // What became of a hardware prefetch at its line's first demand access
  typedef enum int {
    FateOpen,  // no demand access yet
    FateLate,  // a demand access joined its miss
    FateUseful,  // the first demand access hit the prefetched line
    FateMissed,  // the line left before any demand access used it
    FateUncertain  // the ports cannot tell a join from a hit
  } pf_fate_e;

  function automatic ppn_t page_of(line_addr_t line);
    return line[LineAddrWidth-1:PageLineWidth];
  endfunction

  function automatic int unsigned page_line(line_addr_t line);
    return int'(line[PageLineWidth-1:0]);
  endfunction

  function automatic line_addr_t page_join(ppn_t page, int unsigned offset);
    return {page, PageLineWidth'(offset)};
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE STREAM TABLE
  // ---------------------------------------------------------------------------
  class pf_stream;
    bit valid;
    ppn_t page;
    int last;
    int stride;
    int confidence;
    bit store;
  endclass

  // One L2 request of this cache for a line, from the request to its grant
  class pf_request;
    line_addr_t line;
    l2_req_op_e op;
    longint unsigned cycle;
    bit hw;
    bit unclear;  // a demand access may or may not have caused it
    bit deciding;  // waits for the outcomes of the accesses in flight at the request
    bit demand_seen;
    bit unsure_at_request;
    int unsigned in_flight[$];  // ids of those accesses
    thread_mask_t threads;  // threads whose streams explain it
    int owner = -1;  // the one thread that explains it, else -1
    bit drained;  // explained only by streams of a thread whose prefetcher was turned off
    bit granted;
    longint unsigned grant_cycle;
    bit acked;
    longint unsigned ack_cycle;
    bit removed;
    longint unsigned removed_cycle;
    longint unsigned since;  // earliest cycle a stream may have asked for it
    pf_fate_e fate = FateOpen;
    pf_request prior;  // a prefetch whose mark the line keeps until this upgrade's Comp
    int entry_thread = -1;  // the thread whose miss queue entry holds it, where the ports show it
    bit entry_prefetch;  // that entry came in as a prefetch or an ownership request
    longint unsigned queued_from;  // earliest cycle a hardware prefetch can have entered its queue
    bit young;  // a hardware prefetch certainly granted its MSHR before it aged
    bit hold_park;  // a load parked near a hold of its thread before the fill, so the mark is unknown
    int hold_thread = -1;  // the thread of that park

    function void remove(longint unsigned cycle);
      if (removed) return;
      removed = 1'b1;
      removed_cycle = cycle;
    endfunction
  endclass

  // A demand miss on a stream line that looks skipped, kept until the
  // line's request shows whether a WriteBack of its set came first
  class skip_case;
    int unsigned thread;
    longint unsigned accepted;
    longint unsigned writeback = 0;  // cycle of a WriteBack of the set since the access, else 0
    string message;
  endclass

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  // Classifies every ReadShared, ReadUnique and CleanUnique of this cache as
  // caused by a demand access or as a hardware prefetch, and checks each
  // hardware prefetch against the stream tables that the thread's accesses
  // build under the rules of the interface. A thread's table is exact while
  // every one of its accesses shows at the ports whether it trains. After
  // one that does not, only the rules that need no exact table are checked
  // for the thread until its streams are next emptied.
  class mkl1_pf_monitor extends mkl1_observer;
    mkl1_tb_config settings;
    int unsigned errors;
    int unsigned shown;
    bit in_reset = 1'b1;

    // registers as the APB transfers set them
    logic [31:0] ctrl = PrefetchCtrlReset;
    thread_mask_t held;
    bit quiet[MaxThreads];  // THREAD_QUIESCED read one while held

    // stream tables
    pf_stream streams[MaxThreads][PrefetchStreams];
    int unsigned older[MaxThreads];
    bit exact[MaxThreads];
    longint unsigned legal_since[MaxThreads][line_addr_t];
    int unsigned legal_kind[MaxThreads][line_addr_t];
    int unsigned loose_events[MaxThreads][ppn_t];
    longint unsigned loose_ready[MaxThreads][ppn_t];
    int unsigned loose_kind[MaxThreads][ppn_t];
    int unsigned drain_left[MaxThreads];
    string recent[MaxThreads][$];  // the thread's last events and control changes, for messages
    longint unsigned drain_since[MaxThreads][line_addr_t];
    int unsigned drain_kind[MaxThreads][line_addr_t];
    longint unsigned drain_page_since[MaxThreads][ppn_t];  // pages of an inexact table at the turn-off
    int unsigned drain_page_kind[MaxThreads][ppn_t];
    longint unsigned hold_cycle[MaxThreads];  // last write that held the thread
    longint unsigned off_cycle[MaxThreads];  // last turn-off or hold
    longint unsigned hw_sent[MaxThreads][line_addr_t];  // exactly checked prefetches, by line
    longint unsigned set_activity[set_idx_t];  // last link message of a line in the set
    pf_request entries[MaxThreads][$];  // recent requests that hold a miss queue entry of the thread
    pf_request window[$];  // recent reads and upgrades, each holding an MSHR
    longint unsigned last_access[line_addr_t];  // last core access taken

    // demand interest per line
    int unsigned in_flight[line_addr_t][$];  // accesses taken whose outcome is not yet out
    line_addr_t parked_line[int unsigned];  // accesses parked on a miss, by id
    int unsigned parked_thread[int unsigned];
    bit parked_sure[int unsigned];  // parked on a miss for certain
    int unsigned misses_sure[line_addr_t];
    int unsigned misses_unsure[line_addr_t];
    line_addr_t store_lines[MaxThreads][$];  // stores that may still be buffered
    int unsigned buffered[line_addr_t];
    bit ownership_wait[line_addr_t];  // a buffered store has asked for ownership and not had it
    longint unsigned sw_prefetch[line_addr_t];
    pf_request deciding[$];

    // lines of this cache
    pf_request latest[line_addr_t];
    mesi_e state[line_addr_t];
    bit parked[MaxThreads];
    bit config_parked[MaxThreads];

    // counts, from the start or the last clear_counts()
    longint unsigned requests;
    longint unsigned hw_requests;
    longint unsigned unclear_requests;
    longint unsigned store_wait_unclear;  // of those, beside a store that may have waited for room
    longint unsigned hw_per_thread[MaxThreads];
    longint unsigned hw_fills;
    longint unsigned useful;
    longint unsigned late;
    longint unsigned uncertain;
    longint unsigned missed;
    longint unsigned exact_checked;
    longint unsigned loose_checked;
    longint unsigned drain_checked;  // against the lines its streams held when it was turned off
    longint unsigned sent_while_parked[MaxThreads];
    longint unsigned after_off[MaxThreads];
    longint unsigned events[MaxThreads];
    longint unsigned uncertain_events[MaxThreads];
    longint unsigned exact_lost[MaxThreads];
    int unsigned outstanding_peak;
    int unsigned thread_peak[MaxThreads];
    longint unsigned quiesce_reads;
    longint unsigned killed_by_reset;
    longint unsigned room_checked;  // MSHR room checked at a request
    longint unsigned room_unchecked;  // a prefetch waiting may have aged
    longint unsigned thread_checked;  // thread room checked against the entries seen at the ports
    longint unsigned thread_unchecked;  // no single thread explains the prefetch
    longint unsigned entries_demand;  // demand misses and ownership requests placed in a thread's queue
    longint unsigned entries_ownership;
    longint unsigned queued_later_thread;  // prefetches that the thread room shows to have entered later than their stream allows
    longint unsigned queued_later_mshr;  // the same by the MSHR room
    longint unsigned served_checked;  // drained prefetches timed against the age rule
    longint unsigned skip_checked;  // demand misses on a stream line behind a sent prefetch
    longint unsigned skip_excused;  // of those, a hazard or a copy may explain
    longint unsigned skip_behind_writeback;  // of those, requested late behind a WriteBack of the set
    skip_case skips[line_addr_t];  // apparent skips waiting for the line's request

    function void fail(string message);
      errors++;
      if (++shown <= 30) $error("[cycle %0d] pf-monitor: %s", mkl1_tb_log::cycle, message);
      else if (shown == 31) $display("[cycle %0d] pf-monitor: further errors not shown", mkl1_tb_log::cycle);
    endfunction

    virtual function int unsigned error_count();
      return errors;
    endfunction

    function new();
      for (int t = 0; t < MaxThreads; t++) for (int s = 0; s < PrefetchStreams; s++) streams[t][s] = new();
    endfunction

    virtual function void start(mkl1_tb_config settings);
      this.settings = settings;
      for (int t = 0; t < MaxThreads; t++) exact[t] = 1'b1;
    endfunction

    function void clear_counts();
      requests = 0;
      hw_requests = 0;
      unclear_requests = 0;
      store_wait_unclear = 0;
      hw_fills = 0;
      useful = 0;
      late = 0;
      uncertain = 0;
      missed = 0;
      exact_checked = 0;
      loose_checked = 0;
      drain_checked = 0;
      outstanding_peak = 0;
      room_checked = 0;
      room_unchecked = 0;
      thread_checked = 0;
      thread_unchecked = 0;
      entries_demand = 0;
      entries_ownership = 0;
      queued_later_thread = 0;
      queued_later_mshr = 0;
      served_checked = 0;
      skip_checked = 0;
      skip_excused = 0;
      skip_behind_writeback = 0;
      for (int t = 0; t < MaxThreads; t++) begin
        hw_per_thread[t] = 0;
        sent_while_parked[t] = 0;
        events[t] = 0;
        uncertain_events[t] = 0;
        thread_peak[t] = 0;
      end
    endfunction

    function void note(int unsigned t, string text);
      recent[t].push_back($sformatf("%0d: %s", mkl1_tb_log::cycle, text));
      if (recent[t].size() > 10) void'(recent[t].pop_front());
    endfunction

    function string describe(int unsigned t, ppn_t page);
      string text = $sformatf(" thread %0d: %0s, table %0s", t, enabled(t) ? "on" : "off",
                              exact[t] ? "exact" : "not exact");
      for (int s = 0; s < PrefetchStreams; s++)
      if (streams[t][s].valid)
        text = {text, $sformatf(", stream %0d page %09h last %0d stride %0d confidence %0d", s, streams[t][s].page,
                                streams[t][s].last, streams[t][s].stride, streams[t][s].confidence)};
      if (loose_events[t].exists(page)) text = {text, $sformatf(", %0d events in the page", loose_events[t][page])};
      text = {text, "; recent:"};
      foreach (recent[t][i]) text = {text, " [", recent[t][i], "]"};
      return text;
    endfunction

    // CONTROL
    function int unsigned distance();
      return int'(ctrl[10:8]) + 1;
    endfunction

    function bit enabled(int unsigned t);
      return settings != null && settings.prefetch && ctrl[t] && !held[t] && !in_reset;
    endfunction

    // The thread's streams and candidate are emptied. What it may already
    // have queued can still be sent, at most ThreadPrefetchLimit requests.
    function void empty_thread(int unsigned t, bit keep_drain);
      hw_sent[t].delete();
      if (keep_drain) begin
        off_cycle[t] = mkl1_tb_log::cycle;
        foreach (legal_since[t][line]) begin
          if (!drain_since[t].exists(line) || drain_since[t][line] > legal_since[t][line])
            drain_since[t][line] = legal_since[t][line];
          drain_kind[t][line] = (drain_kind[t].exists(line) ? drain_kind[t][line] : 0) | legal_kind[t][line];
        end
        // an inexact table shows only the pages its thread may have asked in
        if (!exact[t])
          foreach (loose_ready[t][page]) begin
            if (!drain_page_since[t].exists(page) || drain_page_since[t][page] > loose_ready[t][page])
              drain_page_since[t][page] = loose_ready[t][page];
            drain_page_kind[t][page] = (drain_page_kind[t].exists(page) ? drain_page_kind[t][page] : 0) | loose_kind[t][page];
          end
        drain_left[t] = ThreadPrefetchLimit;
      end else begin
        drain_since[t].delete();
        drain_kind[t].delete();
        drain_page_since[t].delete();
        drain_page_kind[t].delete();
        drain_left[t] = 0;
      end
      for (int s = 0; s < PrefetchStreams; s++) streams[t][s].valid = 1'b0;
      older[t] = 0;
      legal_since[t].delete();
      legal_kind[t].delete();
      loose_events[t].delete();
      loose_ready[t].delete();
      loose_kind[t].delete();
      exact[t] = 1'b1;
    endfunction

    function void set_control(logic [31:0] new_ctrl, thread_mask_t new_held);
      int unsigned old_distance = distance();
      bit was[MaxThreads];
      thread_mask_t was_held = held;
      for (int t = 0; t < MaxThreads; t++) was[t] = enabled(t);
      ctrl = new_ctrl & PrefetchCtrlMask;
      held = new_held;
      for (int t = 0; t < MaxThreads; t++) begin
        if (!held[t]) quiet[t] = 1'b0;
        if (held[t] && !was_held[t]) hold_cycle[t] = mkl1_tb_log::cycle;
        if (was[t] && !enabled(t)) begin
          empty_thread(t, 1'b1);
          note(t, "turned off");
        end
        if (!was[t] && enabled(t)) note(t, "turned on");
      end
      if (distance() > old_distance)
        for (int t = 0; t < MaxThreads; t++)
        for (int s = 0; s < PrefetchStreams; s++) add_legal(t, streams[t][s], mkl1_tb_log::cycle);
    endfunction

    virtual function void apb_access(mkl1_apb_rec rec);
      logic [31:0] value;
      if (rec.error) return;
      if (rec.addr == RegPrefetchCtrl) begin
        if (!rec.write) begin
          value = (settings != null && settings.prefetch) ? ctrl : 32'h0;
          if (rec.data !== value)
            fail($sformatf("PREFETCH_CTRL reads %08h, expected %08h", rec.data, value));
          return;
        end
        value = ctrl;
        for (int b = 0; b < 4; b++) if (rec.strobe[b]) value[b*8+:8] = rec.data[b*8+:8];
        set_control(value, held);
      end else if (rec.addr == RegThreadPark && rec.write) begin
        thread_mask_t value_held = held;
        if (rec.strobe[0]) value_held = rec.data[7:0];
        set_control(ctrl, value_held);
      end else if (rec.addr == RegThreadQuiesced && !rec.write) begin
        for (int t = 0; t < MaxThreads; t++) if (rec.data[t] && held[t]) quiesced(t, rec.cycle);
      end
    endfunction

    // A quiesced thread has nothing left in its miss queue, so every
    // hardware prefetch of its own has had its grant.
    function void quiesced(int unsigned t, longint unsigned cycle);
      quiesce_reads++;
      foreach (latest[line]) begin
        pf_request r = latest[line];
        if (r.hw && r.owner == int'(t) && !r.granted && !r.removed)
          fail($sformatf("THREAD_QUIESCED reads one for thread %0d while its hardware prefetch of line %011h, sent at %0d, has had no grant",
                         t, line, r.cycle));
      end
      quiet[t] = 1'b1;
      drain_left[t] = 0;
      drain_since[t].delete();
      drain_kind[t].delete();
      drain_page_since[t].delete();
      drain_page_kind[t].delete();
    endfunction

    // TRAINING
    function void add_legal(int unsigned t, pf_stream s, longint unsigned since);
      if (!s.valid || s.confidence < PrefetchConfident || s.stride == 0) return;
      for (int k = 1; k <= int'(distance()); k++) begin
        int offset = s.last + k * s.stride;
        line_addr_t line;
        if (offset < 0 || offset >= int'(PageLines)) break;
        line = page_join(s.page, offset);
        if (!legal_since[t].exists(line)) begin
          legal_since[t][line] = since;
          legal_kind[t][line] = 0;
        end
        legal_kind[t][line] |= s.store ? KindStore : KindLoad;
      end
    endfunction

    // An event of thread t, taken at cycle `accepted`, as the table applies it
    function void train(int unsigned t, line_addr_t line, bit store, pf_event_e kind, longint unsigned accepted);
      ppn_t page = page_of(line);
      int offset = page_line(line);
      int hit = -1;
      if (kind == EventNone || !enabled(t)) return;
      note(t, $sformatf("%0s event of line %011h taken at %0d", kind == EventCertain ? "an" : "an unclear", line, accepted));

      // loose view: every access that may train counts in its page
      if (!loose_events[t].exists(page)) begin
        loose_events[t][page] = 0;
        loose_kind[t][page] = 0;
      end
      loose_events[t][page]++;
      loose_kind[t][page] |= store ? KindStore : KindLoad;
      if (loose_events[t][page] == EventsToConfident) loose_ready[t][page] = accepted;

      if (kind == EventUncertain) begin
        uncertain_events[t]++;
        if (exact[t]) exact_lost[t]++;
        exact[t] = 1'b0;
        return;
      end
      events[t]++;
      if (!exact[t]) return;

      for (int s = 0; s < PrefetchStreams; s++) if (streams[t][s].valid && streams[t][s].page == page) hit = s;
      if (hit >= 0) begin
        pf_stream e = streams[t][hit];
        int delta = offset - e.last;
        if (delta != 0) begin
          if (delta == e.stride) begin
            if (e.confidence < ConfidenceMax) e.confidence++;
          end else begin
            e.stride = delta;
            e.confidence = 0;
          end
          e.last = offset;
        end
        e.store = store;
        older[t] = 1 - hit;
        add_legal(t, e, accepted);
        return;
      end
      hit = !streams[t][0].valid ? 0 : (!streams[t][1].valid ? 1 : int'(older[t]));
      streams[t][hit].valid = 1'b1;
      streams[t][hit].page = page;
      streams[t][hit].last = offset;
      streams[t][hit].stride = 0;
      streams[t][hit].confidence = 0;
      streams[t][hit].store = store;
      older[t] = 1 - hit;
    endfunction

    // SKIPPED LINES
    // A demand miss on the next line of a confident stream whose prefetch
    // of a line two or more strides further went out well before it. A
    // drop for room gives the line back and a spent candidate moves the
    // stream past its line, so the line must have had a request, or been
    // held, since its stream could first ask for it. The line one stride
    // further is left out, because a take in the cycle of a give-back still
    // makes its pass ahead of the line given back. A drop for a hazard, a
    // copy we cannot see leave, or a set with no way to take it also
    // explain a gap, so any link message of the set or core access of the
    // line since then excuses it.
    function void check_skip(int unsigned t, line_addr_t line, longint unsigned accepted);
      ppn_t page = page_of(line);
      int offset = page_line(line);
      longint unsigned since;
      longint unsigned further = 0;
      line_addr_t further_line;
      bit found = 1'b0;
      int hit = -1;
      pf_request r;
      if (!enabled(t) || !exact[t] || !legal_since[t].exists(line)) return;
      since = legal_since[t][line];
      for (int s = 0; s < PrefetchStreams; s++) if (streams[t][s].valid && streams[t][s].page == page) hit = s;
      if (hit < 0) return;
      if (streams[t][hit].confidence < PrefetchConfident || streams[t][hit].stride == 0 ||
          offset - streams[t][hit].last != streams[t][hit].stride)
        return;
      for (int k = 2; k <= int'(PrefetchMaxDistance); k++) begin
        int ahead = offset + k * streams[t][hit].stride;
        line_addr_t candidate;
        if (ahead < 0 || ahead >= int'(PageLines)) break;
        candidate = page_join(page, ahead);
        if (hw_sent[t].exists(candidate) && hw_sent[t][candidate] >= since &&
            hw_sent[t][candidate] + SkipSlack <= accepted) begin
          found = 1'b1;
          further = hw_sent[t][candidate];
          further_line = candidate;
          break;
        end
      end
      if (!found) return;
      skip_checked++;
      r = latest.exists(line) ? latest[line] : null;
      if ((r != null && (!r.removed || r.removed_cycle >= since || r.cycle >= since)) ||
          (last_access.exists(line) && last_access[line] >= since && last_access[line] < accepted) ||
          (set_activity.exists(set_of(line, settings.sets)) &&
           set_activity[set_of(line, settings.sets)] + HazardCycles >= since)) begin
        skip_excused++;
        return;
      end
      // A prefetch whose set has a dirty victim waits for a free write-back
      // buffer before its request, and the access may join it meanwhile, so
      // the decision waits for the line's request.
      if (!skips.exists(line)) begin
        skip_case c = new();
        c.thread = t;
        c.accepted = accepted;
        c.message = $sformatf("thread %0d's demand access of line %011h at %0d misses a line its stream could ask for from %0d and skipped: the prefetch of line %011h further along went out at %0d;%s",
                              t, line, accepted, since, further_line, further, describe(t, page));
        skips[line] = c;
      end
    endfunction

    // A WriteBack of the set between the access and the line's request may
    // be the victim that the prefetch waited for. The request is then
    // possibly the prefetch's, joined late, which the counter bounds allow
    // through the passes that sent a miss.
    function void skip_writeback(line_addr_t victim, longint unsigned cycle);
      foreach (skips[line])
        if (set_of(line, settings.sets) == set_of(victim, settings.sets) && skips[line].writeback == 0 &&
            cycle >= skips[line].accepted)
          skips[line].writeback = cycle;
    endfunction

    function void skip_request(line_addr_t line);
      if (!skips.exists(line)) return;
      if (skips[line].writeback != 0) begin
        skip_excused++;
        skip_behind_writeback++;
        note(skips[line].thread, $sformatf("request of line %011h behind the WriteBack of its set at %0d", line,
                                           skips[line].writeback));
      end else begin
        fail(skips[line].message);
      end
      skips.delete(line);
    endfunction

    // A test that plants a tag or data error in a set calls this while the
    // error stands, since a pass dropped for it gives no line back
    function void planted_error(set_idx_t set, longint unsigned cycle);
      set_activity[set] = cycle;
    endfunction

    // DEMAND INTEREST
    // A request is a demand's when an access parked on a miss of its line
    // or a store's ownership request waits for it. It may be a demand's when
    // a store of the line may still be buffered, an LR or AMO parked while
    // its thread's stores drained, or a core prefetch asked for the line.
    // An access taken but not yet answered decides by its outcome.
    function bit sure_interest(line_addr_t line);
      return (misses_sure.exists(line) && misses_sure[line] > 0) ||
          (ownership_wait.exists(line) && ownership_wait[line] && buffered.exists(line) && buffered[line] > 0);
    endfunction

    function bit unsure_interest(line_addr_t line);
      return (misses_unsure.exists(line) && misses_unsure[line] > 0) || (buffered.exists(line) && buffered[line] > 0) ||
          sw_prefetch.exists(line);
    endfunction

    function void buffers_empty(int unsigned t);
      foreach (store_lines[t][i]) begin
        line_addr_t line = store_lines[t][i];
        if (buffered.exists(line) && buffered[line] > 0) buffered[line]--;
      end
      store_lines[t].delete();
    endfunction

    function void unpark(int unsigned id);
      line_addr_t line;
      if (!parked_line.exists(id)) return;
      line = parked_line[id];
      if (parked_sure[id]) begin
        if (misses_sure[line] > 0) misses_sure[line]--;
      end else if (misses_unsure[line] > 0) begin
        misses_unsure[line]--;
      end
      parked_line.delete(id);
      parked_sure.delete(id);
      parked_thread.delete(id);
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      line_addr_t line = line_of(op.addr);
      if (op.op inside {OpPrefetchR, OpPrefetchW}) begin
        sw_prefetch[line] = cycle;
        return;
      end
      if (!(op.op inside {OpLoad, OpLr, OpSc, OpAmo, OpStore})) return;
      in_flight[line].push_back(op.id);
      last_access[line] = cycle;
    endfunction

    // The class of a request, once the accesses in flight at it have their
    // outcome. A request that no stream of any thread could have sent is a
    // demand's, even where the ports leave the access behind it unclear.
    function void decide(pf_request r);
      r.deciding = 1'b0;
      if (r.demand_seen) return;
      if (r.unsure_at_request && !stream_may_ask(r)) return;
      if (r.unsure_at_request) begin
        r.unclear = 1'b1;
        unclear_requests++;
        return;
      end
      r.hw = 1'b1;
      hardware_request(r);
    endfunction

    function void settle_in_flight(mkl1_core_op op, outcome_e outcome, bit hold_unclear);
      line_addr_t line = line_of(op.addr);
      pf_request keep[$];
      // a store that enters its buffer or an access that parks on a miss
      // joins the request; a hit, a replay or a park of another kind does not
      bit joins = (op.op == OpStore && outcome == OutComplete) ||
          (op.op != OpStore && outcome == OutPark && !config_parked[op.thread]);
      if (in_flight.exists(line))
        foreach (in_flight[line][i])
          if (in_flight[line][i] == op.id) begin
            in_flight[line].delete(i);
            break;
          end
      foreach (deciding[i]) begin
        pf_request r = deciding[i];
        int found = -1;
        foreach (r.in_flight[j]) if (r.in_flight[j] == op.id) found = j;
        if (found >= 0) begin
          r.in_flight.delete(found);
          if (joins && hold_unclear) r.unsure_at_request = 1'b1;
          else if (joins) r.demand_seen = 1'b1;
        end
        if (r.in_flight.size() == 0) decide(r);
        else keep.push_back(r);
      end
      deciding = keep;
    endfunction

    // TRAINING EVENTS AND FIRST USE
    // What a store's own pass, in S2 two cycles after it was taken, found
    // of its line. The grant of a miss is installed some cycles after its
    // CompData, at the latest by its CompAck.
    typedef enum int {
      FoundMiss,  // no line it may write: absent, shared, or its miss still in flight
      FoundOwned,  // the line in M, or in E and certainly not evicted
      FoundUnclear
    } store_found_e;

    function store_found_e store_found(mkl1_core_op op, pf_request r);
      line_addr_t line = line_of(op.addr);
      mesi_e held_state = state.exists(line) ? state[line] : MesiI;
      longint unsigned taken = op.accept_cycle;
      bit owned = held_state inside {MesiE, MesiM};
      if (r != null && (r.cycle > taken + 2 || !r.granted || r.grant_cycle >= taken)) return FoundMiss;
      if (r != null && !r.removed && (!r.acked || taken <= r.ack_cycle)) return owned ? FoundUnclear : FoundMiss;
      if (!owned) return FoundMiss;
      // a clean E line may have left silently
      return held_state == MesiM ? FoundOwned : FoundUnclear;
    endfunction

    // Whether an access with this outcome trains, as far as the ports show
    function pf_event_e event_of(mkl1_core_op op, outcome_e outcome, pf_request r, bit fresh);
      case (op.op)
        OpLoad: begin
          if (outcome == OutPark) return EventCertain;
          return fresh ? EventCertain : EventNone;
        end
        OpLr, OpAmo: begin
          if (outcome == OutPark) return store_lines[op.thread].size() == 0 ? EventCertain : EventUncertain;
          return fresh ? EventCertain : EventNone;
        end
        OpStore: begin
          if (outcome == OutPark) return EventNone;
          if (fresh) return EventCertain;
          case (store_found(op, r))
            FoundMiss: return EventCertain;
            FoundOwned: return EventNone;
            default: return EventUncertain;
          endcase
        end
        default: return EventNone;
      endcase
    endfunction

    // The prefetch's fill was installed in S before the access was taken
    function bit shared_installed(pf_request r, mkl1_core_op op);
      return r.granted && r.acked && op.accept_cycle > r.ack_cycle && !r.removed && state.exists(r.line) &&
          state[r.line] == MesiS;
    endfunction

    // A load that hits a line whose upgrade is in flight finds the mark of
    // the prefetch that filled it until the Comp is installed. Once an access
    // comes after that, the fill was not used.
    function pf_event_e prior_use(pf_request r, mkl1_core_op op, outcome_e outcome);
      pf_request p;
      if (r == null || r.prior == null || r.prior.fate != FateOpen) return EventNone;
      p = r.prior;
      if ((r.acked && op.accept_cycle > r.ack_cycle) || (p.removed && op.accept_cycle > p.removed_cycle)) begin
        p.fate = FateMissed;
        missed++;
        return EventNone;
      end
      if (!(op.op inside {OpLoad, OpLr}) || outcome != OutComplete) return EventNone;
      if (!r.granted || op.accept_cycle <= r.grant_cycle) begin
        p.fate = FateUseful;
        useful++;
        return EventCertain;
      end
      p.fate = FateUncertain;
      uncertain++;
      return EventUncertain;
    endfunction

    // The first demand access to a line that a hardware prefetch asked for
    function void first_use(pf_request r, mkl1_core_op op, outcome_e outcome, bit hold_unclear);
      bit load_like = op.op inside {OpLoad, OpLr, OpAmo};
      bit before_grant = !r.granted || op.accept_cycle <= r.grant_cycle;
      bit before_ack = !r.acked || op.accept_cycle <= r.ack_cycle;
      pf_fate_e fate;
      if (op.op == OpStore && outcome == OutPark) return;
      // A store, AMO or SC that finds the line in S upgrades it and leaves
      // the fill unused, so a load hit before the Comp may still use it.
      if ((op.op inside {OpStore, OpAmo} || (op.op == OpSc && outcome == OutPark)) && shared_installed(r, op)) return;
      // a load hits the shared copy that a CleanUnique keeps until its Comp
      if (r.op == ReqCleanUnique && load_like && outcome == OutComplete && before_grant) return;
      if (load_like && outcome == OutComplete) begin
        fate = before_grant ? FateUncertain : FateUseful;
      end else if (r.removed) begin
        fate = FateMissed;
      end else if (op.op == OpSc) begin
        fate = FateUncertain;
      end else if (load_like && outcome == OutPark) begin
        if (op.op != OpLoad && store_lines[op.thread].size() != 0) fate = FateUncertain;
        // A park this near a hold may be the hold's, which leaves the mark
        // after the fill, so the next access to the line decides instead.
        else if (hold_unclear && !before_ack) return;
        // Before the fill it may also have joined the miss, so both counters
        // may take the prefetch and the next hit may or may not train.
        else if (hold_unclear) begin
          r.hold_park = 1'b1;
          r.hold_thread = op.thread;
          fate = FateUncertain;
        end else fate = before_ack ? FateLate : FateMissed;
      end else if (load_like) begin
        fate = before_grant ? FateUncertain : FateUseful;
      end else if (before_ack) begin
        // The store waits for ownership from its own pass, and a pass joins
        // the miss only with queue room of its thread, which the ports do
        // not show. Counter 61 may therefore count the prefetch or not.
        fate = FateUncertain;
      end else begin
        fate = (state.exists(r.line) && state[r.line] == MesiM) ? FateUseful : FateUncertain;
      end
      r.fate = fate;
      case (fate)
        FateLate: late++;
        FateUseful: useful++;
        FateMissed: missed++;
        default: uncertain++;
      endcase
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      line_addr_t line = line_of(op.addr);
      pf_request r;
      bit fresh;
      bit config_park;
      bit hold_unclear = 1'b0;
      pf_event_e kind;

      // A thread held through THREAD_PARK parks at its next request, and a
      // request taken before the hold is handled as usual. Near the write
      // the ports do not tell which of the two a park was.
      if (outcome == OutPark) begin
        parked[op.thread] = 1'b1;
        config_parked[op.thread] = held[op.thread] && op.accept_cycle > hold_cycle[op.thread] + HoldMargin;
        hold_unclear = held[op.thread] && !config_parked[op.thread] && op.accept_cycle + HoldMargin >= hold_cycle[op.thread];
      end
      if (!(op.op inside {OpLoad, OpLr, OpSc, OpAmo, OpStore})) begin
        if (outcome == OutComplete && op.op inside {OpFence, OpCboClean, OpCboInval}) buffers_empty(op.thread);
        return;
      end
      settle_in_flight(op, outcome, hold_unclear);
      if (outcome == OutReplay) return;

      // a parked load, LR, AMO or SC waits for a miss of its line
      if (outcome == OutPark && op.op != OpStore && !config_parked[op.thread] && !parked_line.exists(op.id)) begin
        bit sure = (op.op == OpLoad || store_lines[op.thread].size() == 0) && !hold_unclear;
        parked_line[op.id] = line;
        parked_sure[op.id] = sure;
        parked_thread[op.id] = op.thread;
        if (sure) misses_sure[line] = (misses_sure.exists(line) ? misses_sure[line] : 0) + 1;
        else misses_unsure[line] = (misses_unsure.exists(line) ? misses_unsure[line] : 0) + 1;
      end
      r = latest.exists(line) ? latest[line] : null;
      // a park of a held thread has no effect on the line
      config_park = config_parked[op.thread] && outcome == OutPark;

      // A prefetched line that no access has used trains the thread that
      // hits it. A load that completes hit the copy that the prefetch
      // brought in, even when a snoop that removes it arrived meanwhile.
      fresh = r != null && r.hw && r.fate == FateOpen && r.granted && outcome == OutComplete &&
          op.accept_cycle > r.grant_cycle && (!r.removed || op.op inside {OpLoad, OpLr, OpAmo}) &&
          !(op.op == OpStore && shared_installed(r, op));
      if (config_park) kind = EventNone;
      else kind = event_of(op, outcome, r, fresh);
      if (hold_unclear && kind == EventCertain) kind = EventUncertain;
      if (!config_park) begin
        pf_event_e prior_kind = prior_use(r, op, outcome);
        if (prior_kind != EventNone) kind = prior_kind;
        if (prior_kind == EventCertain) fresh = 1'b1;
      end
      if (r != null && r.unclear && r.fate == FateOpen && op.accept_cycle >= r.cycle && !config_park &&
          !(op.op == OpStore && outcome == OutPark)) begin
        // the line may carry a prefetched mark that the ports do not show
        r.fate = FateUncertain;
        if (kind == EventNone) kind = EventUncertain;
      end
      if (r != null && r.hw && r.fate == FateOpen && op.accept_cycle >= r.cycle && !config_park) begin
        first_use(r, op, outcome, hold_unclear);
        // a load that may have hit the prefetched line or joined its miss
        if (r.fate == FateUncertain && op.op inside {OpLoad, OpLr, OpAmo} && kind == EventNone) kind = EventUncertain;
      end else if (r != null && r.hw && r.hold_park && !config_park && outcome == OutComplete &&
                   op.op inside {OpLoad, OpLr, OpAmo, OpStore} && r.granted && op.accept_cycle > r.grant_cycle) begin
        // the first use after a park that may have left the mark
        r.hold_park = 1'b0;
        if (kind == EventNone) kind = EventUncertain;
      end
      if (kind == EventCertain && !fresh) check_skip(op.thread, line, op.accept_cycle);
      train(op.thread, line, op.op inside {OpStore, OpAmo}, kind, op.accept_cycle);

      if (outcome == OutComplete) begin
        unpark(op.id);
        if (op.op == OpStore) begin
          // an ownership grant that came after the store's pass already answered it
          bit answered = r != null && r.granted && r.grant_cycle >= op.accept_cycle && state.exists(line) &&
              state[line] inside {MesiE, MesiM};
          store_lines[op.thread].push_back(line);
          buffered[line] = (buffered.exists(line) ? buffered[line] : 0) + 1;
          if (!answered && !fresh && store_found(op, r) == FoundMiss) ownership_wait[line] = 1'b1;
        end
        // a misaligned one completes without waiting for the store buffer
        if (op.op inside {OpLr, OpSc, OpAmo} && (op.addr[2:0] & 3'((1 << op.size) - 1)) == '0) buffers_empty(op.thread);
      end
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      // A load parked on a miss wakes when its line is filled, held or not.
      // A thread parked near a hold that first wakes well after the fill's
      // CompAck was therefore parked by the hold, and the fill kept its mark.
      foreach (latest[line]) begin
        pf_request r = latest[line];
        if (!r.hw || !r.hold_park || r.hold_thread != int'(thread)) continue;
        r.hold_thread = -1;
        if (r.fate != FateUncertain || !r.acked || cycle <= r.ack_cycle + HoldMargin) continue;
        r.hold_park = 1'b0;
        r.fate = FateOpen;
        uncertain--;
      end
      parked[thread] = 1'b0;
      config_parked[thread] = 1'b0;
    endfunction

    // MISS QUEUE ENTRIES
    // A request holds a miss queue entry of its thread from before it is
    // sent until at least its grant, since an entry lives until its MSHR
    // completes. A demand miss or ownership request is placed in a thread
    // only when that thread alone waits for the line and no stream of
    // another thread could have queued a prefetch of it that the access
    // then joined.
    function void add_entry(int unsigned t, pf_request r, bit prefetch);
      r.entry_thread = t;
      r.entry_prefetch = prefetch;
      entries[t].push_back(r);
      if (entries[t].size() > 12) void'(entries[t].pop_front());
    endfunction

    function void demand_entry(pf_request r);
      thread_mask_t parked_threads = '0;
      thread_mask_t store_threads = '0;
      thread_mask_t waiting;
      int t = -1;
      if (sw_prefetch.exists(r.line) || (misses_unsure.exists(r.line) && misses_unsure[r.line] > 0)) return;
      foreach (parked_line[id]) if (parked_line[id] == r.line && parked_sure[id]) parked_threads[parked_thread[id]] = 1'b1;
      for (int u = 0; u < MaxThreads; u++) foreach (store_lines[u][i]) if (store_lines[u][i] == r.line) store_threads[u] = 1'b1;
      waiting = parked_threads | store_threads;
      if ($countones(waiting) != 1 || (parked_threads == '0 && r.op == ReqReadShared)) return;
      for (int u = 0; u < MaxThreads; u++) if (waiting[u]) t = u;
      for (int u = 0; u < MaxThreads; u++)
      if (u != t && (legal_since[u].exists(r.line) || drain_since[u].exists(r.line) || loose_events[u].exists(page_of(r.line)) ||
                     drain_page_since[u].exists(page_of(r.line))))
        return;
      add_entry(t, r, parked_threads == '0);
      if (parked_threads == '0) entries_ownership++;
      else entries_demand++;
    endfunction

    // the last cycle of the request's entry that the ports prove, up to limit
    function longint unsigned live_until(pf_request x, longint unsigned limit);
      if (x.granted && x.grant_cycle < limit) return x.grant_cycle;
      return limit;
    endfunction

    // The earliest cycle in which a hardware prefetch can have entered its
    // miss queue, given that it could not before `from`. Three prefetches or
    // ownership requests of a thread leave no room for a fourth, so it
    // entered after every cycle before its request in which three of those
    // were waiting. The rooms are registers, so it also did not enter in the
    // cycle after one in which three entries of its thread, or every MSHR
    // but those a prefetch needs free, were busy. Each read or upgrade holds
    // its MSHR and its entry at least from its request to its grant.
    function longint unsigned queue_bound(pf_request p, longint unsigned from, output bit by_thread, output bit by_mshr);
      longint unsigned bound = from;
      int t = p.owner;
      int n = t >= 0 ? entries[t].size() : 0;
      int unsigned mshr_need = settings.mshrs - prefetch_min_free(settings.mshrs) + 1;
      longint unsigned thread_first[$];
      longint unsigned thread_last[$];
      longint unsigned mshr_first[$];
      longint unsigned mshr_last[$];
      by_thread = 1'b0;
      by_mshr = 1'b0;

      // no fourth prefetch or ownership request beside three of them
      for (int i = 0; i < n; i++)
      for (int j = i + 1; j < n; j++)
      for (int k = j + 1; k < n; k++) begin
        pf_request x[3] = '{entries[t][i], entries[t][j], entries[t][k]};
        longint unsigned first_live = 0;
        longint unsigned last_live = p.cycle;
        bit skip = 1'b0;
        foreach (x[m]) begin
          if (x[m] == p || !x[m].entry_prefetch) skip = 1'b1;
          if (x[m].cycle > first_live) first_live = x[m].cycle;
          if (live_until(x[m], p.cycle) < last_live) last_live = live_until(x[m], p.cycle);
        end
        if (skip || first_live > last_live || first_live >= p.cycle || last_live + 1 <= bound) continue;
        bound = last_live + 1;
        by_thread = 1'b1;
      end

      // no room in the registered rooms of the cycle before
      for (int i = 0; i < n; i++) begin
        pf_request x = entries[t][i];
        if (x == p || x.cycle >= p.cycle || live_until(x, p.cycle) + 1 < bound) continue;
        thread_first.push_back(x.cycle);
        thread_last.push_back(live_until(x, p.cycle));
      end
      foreach (window[i]) begin
        pf_request x = window[i];
        if (x == p || x.cycle >= p.cycle || live_until(x, p.cycle) + 1 < bound) continue;
        mshr_first.push_back(x.cycle);
        mshr_last.push_back(live_until(x, p.cycle));
      end
      while (bound > 0 && bound <= p.cycle) begin
        int unsigned thread_busy = 0;
        int unsigned mshr_busy = 0;
        foreach (thread_first[i]) if (thread_first[i] <= bound - 1 && thread_last[i] >= bound - 1) thread_busy++;
        foreach (mshr_first[i]) if (mshr_first[i] <= bound - 1 && mshr_last[i] >= bound - 1) mshr_busy++;
        if (thread_busy <= DefMqDepth - MqMinFreeEntries && mshr_busy < mshr_need) break;
        if (thread_busy > DefMqDepth - MqMinFreeEntries) by_thread = 1'b1;
        if (mshr_busy >= mshr_need) by_mshr = 1'b1;
        bound++;
      end
      return bound;
    endfunction

    // A hardware prefetch must have found room in some cycle before its request
    function void check_queue_room(pf_request p, bit by_thread, bit by_mshr);
      string which = "";
      if (p.queued_from <= p.cycle) return;
      if (p.owner >= 0)
        foreach (entries[p.owner][i]) begin
          pf_request x = entries[p.owner][i];
          if (x == p || x.cycle >= p.cycle || live_until(x, p.cycle) + 2 < p.since) continue;
          which = {which, $sformatf(" %s of line %011h sent at %0d%0s (%0s);", x.op.name(), x.line, x.cycle,
                                    x.granted ? $sformatf(", granted at %0d", x.grant_cycle) : "",
                                    x.hw ? "prefetch" : (x.entry_prefetch ? "ownership" : "demand"))};
        end
      fail($sformatf("hardware prefetch of line %011h (thread %0d), sent at %0d, found no cycle from %0d in which %0s; entries of the thread:%s",
                     p.line, p.owner, p.cycle, p.since + MinLead - 1,
                     by_thread ? "its thread had two miss queue entries free" : "the MSHRs had room for it", which));
    endfunction

    // REQUESTS
    function int unsigned outstanding(int owner);
      int unsigned count = 0;
      foreach (latest[line]) begin
        pf_request r = latest[line];
        if (r.hw && !r.granted && !r.removed && r.fate == FateOpen && (owner < 0 || r.owner == owner)) count++;
      end
      return count;
    endfunction

    // Every read and ownership request sent and not yet granted
    function int unsigned waiting_requests();
      int unsigned count = 0;
      foreach (latest[line]) if (!latest[line].granted && !latest[line].removed) count++;
      return count;
    endfunction

    function bit kind_fits(l2_req_op_e op, int unsigned kinds);
      if (op == ReqReadShared) return (kinds & KindLoad) != 0;
      return (kinds & KindStore) != 0;
    endfunction

    // The stream rules by which thread t may have sent the request
    function void thread_fit(int unsigned t, pf_request r, output bit by_exact, output bit by_loose, output bit by_drain_line,
                             output bit by_drain_page);
      ppn_t page = page_of(r.line);
      by_exact = enabled(t) && exact[t] && legal_since[t].exists(r.line) && r.cycle >= legal_since[t][r.line] + MinLead &&
          kind_fits(r.op, legal_kind[t][r.line]);
      by_loose = enabled(t) && !exact[t] && loose_events[t].exists(page) && loose_events[t][page] >= EventsToConfident &&
          r.cycle >= loose_ready[t][page] + MinLead && kind_fits(r.op, loose_kind[t][page]);
      by_drain_line = drain_left[t] > 0 && drain_since[t].exists(r.line) && r.cycle >= drain_since[t][r.line] + MinLead &&
          kind_fits(r.op, drain_kind[t][r.line]);
      by_drain_page = drain_left[t] > 0 && drain_page_since[t].exists(page) &&
          r.cycle >= drain_page_since[t][page] + MinLead && kind_fits(r.op, drain_page_kind[t][page]);
    endfunction

    function bit stream_may_ask(pf_request r);
      if (settings == null || !settings.prefetch) return 1'b0;
      for (int t = 0; t < int'(settings.threads); t++) begin
        bit by_exact;
        bit by_loose;
        bit by_drain_line;
        bit by_drain_page;
        if (quiet[t]) continue;
        thread_fit(t, r, by_exact, by_loose, by_drain_line, by_drain_page);
        if (by_exact || by_loose || by_drain_line || by_drain_page) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void hardware_request(pf_request r);
      thread_mask_t exact_fit = '0;
      thread_mask_t loose_fit = '0;
      thread_mask_t drain_fit = '0;
      thread_mask_t quiet_fit = '0;
      string why = "";
      ppn_t page = page_of(r.line);
      hw_requests++;

      if (settings == null || !settings.prefetch) begin
        fail($sformatf("%s of line %011h with no demand access waiting for it, in a build without the prefetcher",
                       r.op.name(), r.line));
        return;
      end

      r.since = r.cycle;
      for (int t = 0; t < int'(settings.threads); t++) begin
        bit by_exact;
        bit by_loose;
        bit by_drain_line;
        bit by_drain_page;
        if (quiet[t]) begin
          if (legal_since[t].exists(r.line) || drain_since[t].exists(r.line) || loose_events[t].exists(page) ||
              drain_page_since[t].exists(page))
            quiet_fit[t] = 1'b1;
          continue;
        end
        thread_fit(t, r, by_exact, by_loose, by_drain_line, by_drain_page);
        if (by_exact) begin
          exact_fit[t] = 1'b1;
          if (legal_since[t][r.line] < r.since) r.since = legal_since[t][r.line];
        end else if (enabled(t) && exact[t] && legal_since[t].exists(r.line)) begin
          if (r.cycle < legal_since[t][r.line] + MinLead)
            why = {why, $sformatf(" thread %0d's stream asked for it from an access at %0d, too late for a request at %0d;",
                                  t, legal_since[t][r.line], r.cycle)};
          else why = {why, $sformatf(" thread %0d's stream is of the other kind;", t)};
        end
        if (by_loose) begin
          loose_fit[t] = 1'b1;
          if (loose_ready[t][page] < r.since) r.since = loose_ready[t][page];
        end
        if (by_drain_line) begin
          drain_fit[t] = 1'b1;
          if (exact_fit == '0 && loose_fit == '0 && drain_since[t][r.line] < r.since) r.since = drain_since[t][r.line];
        end
        if (by_drain_page) begin
          drain_fit[t] = 1'b1;
          if (exact_fit == '0 && loose_fit == '0 && drain_page_since[t][page] < r.since) r.since = drain_page_since[t][page];
        end
      end

      if (quiet_fit != '0)
        why = {why, $sformatf(" threads %02h would explain it but read as quiesced while held;", quiet_fit)};
      r.threads = exact_fit | loose_fit;
      if (r.threads == '0) begin
        r.threads = drain_fit;
        r.drained = 1'b1;
      end
      if (r.threads == '0) begin
        for (int t = 0; t < int'(settings.threads); t++) why = {why, describe(t, page), ";"};
        fail($sformatf("%s of line %011h at %0d is a hardware prefetch that no stream of a prefetching thread explains (distance %0d, enabled %02h, held %02h);%s",
                       r.op.name(), r.line, r.cycle, distance(), ctrl[7:0], held, why));
        return;
      end
      if (exact_fit != '0) exact_checked++;
      else if (loose_fit != '0) loose_checked++;
      else drain_checked++;
      r.queued_from = r.since + MinLead - 1;
      if ($countones(r.threads) == 1) for (int t = 0; t < MaxThreads; t++) if (r.threads[t]) r.owner = t;
      begin
        bit by_thread;
        bit by_mshr;
        longint unsigned bound;
        bound = queue_bound(r, r.queued_from, by_thread, by_mshr);
        if (bound > r.queued_from) begin
          r.queued_from = bound;
          if (by_thread) queued_later_thread++;
          if (by_mshr) queued_later_mshr++;
        end
        check_queue_room(r, by_thread, by_mshr);
      end
      if (r.owner >= 0) begin
        thread_checked++;
        add_entry(r.owner, r, 1'b1);
        hw_per_thread[r.owner]++;
        if (parked[r.owner] && !config_parked[r.owner]) sent_while_parked[r.owner]++;
        if (exact_fit[r.owner]) hw_sent[r.owner][r.line] = r.cycle;
        if (r.drained) begin
          after_off[r.owner]++;
          drain_left[r.owner]--;
          check_served(r);
        end
      end else begin
        thread_unchecked++;
      end
      r.young = r.cycle < r.queued_from + PrefetchAgeCycles;
      count_waiting(r);
    endfunction

    // A prefetch that has waited PrefetchAgeCycles is allocated as an
    // ownership request, so the last prefetches of a thread turned off or
    // held must not wait longer than that and an ownership request's turn.
    function void check_served(pf_request r);
      longint unsigned bound = off_cycle[r.owner] + DrainPassCycles + PrefetchAgeCycles +
          ServeRounds * settings.l2_latency + ServeSlack;
      served_checked++;
      if (r.cycle > bound)
        fail($sformatf("thread %0d's hardware prefetch of line %011h reached the link at %0d, %0d cycles after the thread was turned off or held at %0d, later than the %0d of the age rule and an ownership request's turn",
                       r.owner, r.line, r.cycle, r.cycle - off_cycle[r.owner], off_cycle[r.owner],
                       bound - off_cycle[r.owner]));
    endfunction

    // Hardware prefetches sent and not yet granted: each holds an MSHR and
    // a miss queue entry of its thread. The last one allocated found
    // prefetch_min_free MSHRs free besides the others, unless it had aged,
    // so the rule is checked only when that one cannot have. A prefetch
    // sent before another entered its queue was allocated before it, so it
    // is not the last when that other one was young.
    function void count_waiting(pf_request r);
      int unsigned count = outstanding(-1);
      int unsigned room = settings.mshrs - prefetch_min_free(settings.mshrs) + 1;
      pf_request waiting[$];
      bit young = 1'b0;
      foreach (latest[line]) begin
        pf_request q = latest[line];
        if (q.hw && !q.granted && !q.removed && q.fate == FateOpen) waiting.push_back(q);
      end
      foreach (waiting[i]) begin
        bit last_young = waiting[i].young;
        foreach (waiting[j]) if (j != i && waiting[j].cycle >= waiting[i].queued_from && !waiting[j].young) last_young = 1'b0;
        if (last_young) young = 1'b1;
      end
      if (count > outstanding_peak) outstanding_peak = count;
      if (!young) begin
        room_unchecked++;
      end else begin
        room_checked++;
        if (count > room)
          fail($sformatf("%0d hardware prefetches are waiting for their grant, line %011h the latest, more than %0d MSHRs less the %0d a prefetch leaves free, plus itself",
                         count, r.line, settings.mshrs, prefetch_min_free(settings.mshrs)));
      end
      if (r.owner < 0) return;
      count = outstanding(r.owner);
      if (count > thread_peak[r.owner]) thread_peak[r.owner] = count;
      if (count > ThreadPrefetchLimit)
        fail($sformatf("thread %0d has %0d hardware prefetches waiting for their grant, line %011h the latest, more than the %0d a thread may have in flight",
                       r.owner, count, r.line, ThreadPrefetchLimit));
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      line_addr_t line = msg.line;
      pf_request r;
      if (settings != null) set_activity[set_of(line, settings.sets)] = msg.cycle;
      case (msg.link)
        LinkReq: begin
          if (msg.req.op == ReqWriteBack) begin
            skip_writeback(line, msg.cycle);
            state[line] = MesiI;
            if (latest.exists(line)) latest[line].remove(msg.cycle);
          end
          if (msg.req.op == ReqWriteClean) state[line] = MesiE;
          if (!(msg.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})) return;
          skip_request(line);
          requests++;
          r = new();
          r.line = line;
          r.op = msg.req.op;
          r.cycle = msg.cycle;
          if (latest.exists(line)) begin
            pf_request old = latest[line];
            if (old.prior != null && old.prior.fate == FateOpen) begin
              old.prior.fate = FateMissed;
              missed++;
            end
            if (old.hw && old.fate == FateOpen) begin
              // an upgrade of the line the prefetch filled keeps its mark until the Comp
              if (r.op == ReqCleanUnique && old.granted && !old.removed) begin
                r.prior = old;
              end else begin
                old.remove(msg.cycle);
                if (old.granted) begin
                  old.fate = FateMissed;
                  missed++;
                end
              end
            end
          end
          latest[line] = r;
          window.push_back(r);
          while (window.size() > 0 && ((window[0].granted && window[0].grant_cycle + WindowCycles < msg.cycle) ||
                                       window.size() > WindowRequests))
            void'(window.pop_front());
          if (sure_interest(line)) begin
            demand_entry(r);
            // A store that had no queue room joins a prefetch sent meanwhile
            // only if a later lookup finds room before the fill, so with no
            // parked miss the request may be a prefetch that is never late.
            if (!(misses_sure.exists(line) && misses_sure[line] > 0) && stream_may_ask(r)) begin
              r.unclear = 1'b1;
              unclear_requests++;
              store_wait_unclear++;
            end
            return;
          end
          r.unsure_at_request = unsure_interest(line);
          if (in_flight.exists(line)) r.in_flight = in_flight[line];
          if (r.in_flight.size() == 0) begin
            decide(r);
          end else begin
            r.deciding = 1'b1;
            deciding.push_back(r);
          end
        end
        LinkL2Dat, LinkL2Rsp: begin
          bit grant = msg.link == LinkL2Dat ? msg.l2_dat.beat == 1'b1 : msg.l2_rsp.op == RspComp;
          if (!grant) return;
          state[line] = msg.link == LinkL2Dat ? msg.l2_dat.grant : MesiM;
          if (state[line] inside {MesiE, MesiM}) ownership_wait.delete(line);
          if (sw_prefetch.exists(line) && latest.exists(line) && latest[line].cycle >= sw_prefetch[line])
            sw_prefetch.delete(line);
          if (!latest.exists(line)) return;
          r = latest[line];
          if (r.granted) return;
          r.granted = 1'b1;
          r.grant_cycle = msg.cycle;
          if (r.hw) hw_fills++;
        end
        LinkL1Rsp: begin
          if (msg.l1_rsp.op == L1RspCompAck) begin
            if (latest.exists(line) && !latest[line].acked) begin
              latest[line].acked = 1'b1;
              latest[line].ack_cycle = msg.cycle;
            end
          end
        end
        LinkSnp: begin
          if (msg.snp.op == SnpUnique) begin
            state[line] = MesiI;
            if (latest.exists(line) && latest[line].granted) latest[line].remove(msg.cycle);
            if (latest.exists(line) && latest[line].prior != null) latest[line].prior.remove(msg.cycle);
          end else if (state.exists(line) && state[line] != MesiI) begin
            state[line] = MesiS;
          end
        end
        default: ;
      endcase
    endfunction

    // RESET
    virtual function void reset(longint unsigned cycle, bit asserted);
      in_reset = asserted;
      if (!asserted) return;
      killed_by_reset += outstanding(-1);
      ctrl = PrefetchCtrlReset;
      held = '0;
      for (int t = 0; t < MaxThreads; t++) begin
        empty_thread(t, 1'b0);
        note(t, "reset");
        quiet[t] = 1'b0;
        parked[t] = 1'b0;
        config_parked[t] = 1'b0;
        hold_cycle[t] = 0;
        store_lines[t].delete();
      end
      in_flight.delete();
      parked_line.delete();
      parked_sure.delete();
      misses_sure.delete();
      misses_unsure.delete();
      buffered.delete();
      ownership_wait.delete();
      sw_prefetch.delete();
      deciding.delete();
      latest.delete();
      state.delete();
      set_activity.delete();
      last_access.delete();
      parked_thread.delete();
      for (int t = 0; t < MaxThreads; t++) entries[t].delete();
      window.delete();
      skips.delete();
    endfunction

    // END
    function void report(string label);
      string per_thread = "";
      for (int t = 0; t < int'(settings.threads); t++) per_thread = {per_thread, $sformatf(" %0d", hw_per_thread[t])};
      $display("%s: %0d requests, %0d hardware prefetches (by thread:%s), %0d of unclear cause (%0d beside a store that may have waited for room); %0d checked against an exact stream table, %0d by page only and %0d after their thread was turned off; %0d filled, %0d useful, %0d late, %0d missed, %0d whose first use the ports leave unclear; peak %0d waiting, MSHR room checked at %0d and left at %0d that may follow an aged prefetch, thread room checked at %0d and left at %0d not tied to one thread, %0d and %0d dated later than their stream by the thread and MSHR rooms, %0d demand misses and %0d ownership requests placed in a thread, %0d drained prefetches timed, %0d demand misses behind a sent prefetch of their stream (%0d excused, %0d requested behind a WriteBack of their set); %0d errors",
               label, requests, hw_requests, per_thread, unclear_requests, store_wait_unclear, exact_checked, loose_checked, drain_checked, hw_fills,
               useful, late, missed, uncertain, outstanding_peak, room_checked, room_unchecked, thread_checked, thread_unchecked,
               queued_later_thread, queued_later_mshr, entries_demand, entries_ownership, served_checked,
               skip_checked, skip_excused, skip_behind_writeback, errors);
    endfunction

    virtual function void end_of_test(mkl1_tb_state state_view, longint unsigned cycle);
      if (outstanding(-1) != 0) fail($sformatf("%0d hardware prefetches never had their grant", outstanding(-1)));
      if (deciding.size() != 0) fail($sformatf("%0d requests still wait for the outcome of an access", deciding.size()));
      foreach (skips[line]) fail({skips[line].message, " (the line had no request by the end of the test)"});
      if (hw_requests != 0 || (settings != null && settings.pf_program)) report("pf-monitor");
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // STRIDE STREAMS
  // ---------------------------------------------------------------------------
  // One stream of a thread: loads or full-word stores, one word in each
  // line, from base on by stride lines. Lines are taken in order, so the
  // line of access i is base + i * stride, and its word turns with i so that
  // both word groups are used.
  class mkl1_stride_stream;
    int unsigned thread;
    paddr_t base;
    int stride;
    bit store;
    int unsigned length;
    int unsigned next;
    longint unsigned data_seed;

    function new(int unsigned thread, paddr_t base, int stride, bit store, int unsigned length);
      this.thread = thread;
      this.base = {base[PaddrWidth-1:LineOffsetWidth], {LineOffsetWidth{1'b0}}};
      this.stride = stride;
      this.store = store;
      this.length = length;
      data_seed = 64'h5bd1_e995 * (thread + 1);
    endfunction

    function paddr_t line_address(int unsigned index);
      return base + paddr_t'(longint'(index) * longint'(stride) * LineBytes);
    endfunction

    function paddr_t address(int unsigned index);
      return line_address(index) + paddr_t'((index % WordsPerLine) * WordBytes);
    endfunction

    function bit finished();
      return next >= length;
    endfunction

    function mkl1_core_op take();
      mkl1_core_op op;
      if (finished()) return null;
      if (store) op = new(thread, OpStore, address(next), SizeDouble, word_t'(data_seed * (next + 1) ^ 64'h0f0f_3c3c_a5a5_9696));
      else op = new(thread, OpLoad, address(next), SizeDouble);
      next++;
      return op;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  mkl1_pf_monitor monitor;

  function automatic void register_monitor();
    monitor = new();
    mkl1_test_registry::add_observer(monitor);
  endfunction

endpackage
