  // ---------------------------------------------------------------------------
  // WAY SWEEP UNDER DIRTY TRAFFIC
  // ---------------------------------------------------------------------------
  // Every line of every way is dirty when the disable starts. The target way
  // is filled first while the other ways are disabled, so the test knows the
  // line that each set holds in it. Every kind measures the disable as
  // way_disable_cost does and holds it to the same limits.
  typedef enum {
    SweepInUse,    // the threads hit lines of the way in the sets swept first
    SweepVictims,  // threads miss with dirty victims while the way is swept
    SweepMisses,   // four threads hit lines dealt at random, four load new lines one at a time
    SweepShared    // every thread hits lines dealt at random, some of them in the way
  } way_sweep_kind_e;

  class way_sweep_test extends apb_test;
    localparam int unsigned FillTag = 9600;
    localparam int unsigned MissTag = 12000;
    localparam int unsigned RunOn = 150;       // cycles the stream runs on after the disable
    localparam int unsigned RefetchWindow = 200;
    localparam int unsigned InUseSets = 8;     // lines of the way in use, one a thread
    localparam int unsigned OtherHotLines = 3; // lines of other ways a hit thread also uses
    localparam int unsigned HitThreads = 4;    // threads of the victims case that only hit
    localparam int unsigned DealtLines = 8;    // lines a thread hits when they are dealt at random
    localparam int unsigned DealtStorePct = 30;
    localparam int unsigned DealtWindow = 1500;  // reference window when lines are dealt
    localparam int unsigned SharedRunOn = 600;
    int miss_start = 12;                       // first miss, in cycles from the command
    int unsigned way_lines_min = 4;            // lines of the way a thread uses when shared
    int unsigned way_lines_max = 4;

    way_sweep_kind_e kind;
    int unsigned target_way;
    bit streaming;
    bit stop;
    longint unsigned miss_from;
    int unsigned miss_count[MaxThreads];
    bit miss_open[MaxThreads];
    paddr_t hot[MaxThreads][$];
    int unsigned miss_sets[$];
    int unsigned way_sets[$];  // sets whose line in the target way is in use, when dealt
    longint unsigned last_handed[line_addr_t];

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.issue_pct = 100;
      target_way = (settings.seed + 5) % settings.ways;
      void'($value$plusargs("miss_start=%d", miss_start));
    endfunction

    // Slot 0 of a set is the line in the target way.
    function paddr_t filled(int unsigned slot, int unsigned set, int unsigned word = 0);
      return word_address(FillTag + slot, set, word);
    endfunction

    function bit missing_thread(int unsigned thread);
      return kind inside {SweepVictims, SweepMisses} && thread >= HitThreads;
    endfunction

    function bit dealt();
      return kind inside {SweepMisses, SweepShared};
    endfunction

    // Each hit thread gets its lines at random sets. A shared line of the
    // way takes the slot 0 of a set that no other thread uses there, and the
    // others take distinct slots of the other ways. With misses the hit
    // lines may fall in any way, and the misses go to the sets they leave.
    function void deal_lines();
      bit taken[int unsigned];
      bit set_used[int unsigned];
      int unsigned order[$];
      for (int s = 0; s < sets; s++) order.push_back(s);
      order.shuffle();
      for (int t = 0; t < threads; t++) begin
        int unsigned in_way;
        if (missing_thread(t)) continue;
        in_way = kind == SweepShared ? $urandom_range(way_lines_max, way_lines_min) : 0;
        for (int i = 0; i < DealtLines; i++) begin
          int unsigned slot, set;
          if (i < in_way) begin
            slot = 0;
            set = order.pop_front();
          end else begin
            do begin
              slot = $urandom_range(ways - 1, kind == SweepShared ? 1 : 0);
              set = $urandom_range(sets - 1, 0);
            end while (taken.exists(slot * sets + set));
          end
          taken[slot*sets+set] = 1'b1;
          set_used[set] = 1'b1;
          if (slot == 0) way_sets.push_back(set);
          hot[t].push_back(filled(slot, set));
        end
      end
      for (int s = 0; s < sets; s++) if (!set_used.exists(s)) miss_sets.push_back(s);
    endfunction

    virtual function void build();
      mkl1_phase target = phase(0);
      mkl1_phase others = phase(4);
      for (int s = 0; s < sets; s++) void'(store(target, s % threads, filled(0, s, s % 8)));
      fence_all(target);
      for (int s = 0; s < sets; s++)
      for (int k = 1; k < ways; k++) void'(store(others, (s + k) % threads, filled(k, s, (s + k) % 8)));
      fence_all(others);

      // hot lines
      if (dealt()) begin
        deal_lines();
        if (kind == SweepMisses) touch_way_lines();
        return;
      end
      for (int s = sets / 2; s < sets; s++) miss_sets.push_back(s);
      for (int t = 0; t < threads; t++) begin
        if (missing_thread(t)) continue;
        if (kind == SweepInUse) hot[t].push_back(filled(0, t));
        for (int i = 0; i < OtherHotLines; i++)
          hot[t].push_back(filled(1 + (t + i) % (ways - 1), InUseSets + (t * OtherHotLines + i) % (sets / 2 - InUseSets)));
      end
    endfunction

    // The target way was filled first, so it holds the oldest line of every
    // set. A load of it in each set of the misses keeps a miss ahead of the
    // command from evicting it, so the way is still fully dirty there.
    function void touch_way_lines();
      mkl1_phase touch = phase(4);
      foreach (miss_sets[i]) void'(load(touch, i % threads, filled(0, miss_sets[i])));
      fence_all(touch);
    endfunction

    // A miss to a line never used before, in a set where no hit thread has
    // a line. Its victim is a dirty line.
    function paddr_t missed(int unsigned thread, int unsigned index, int unsigned word = 0);
      return word_address(MissTag + thread * 1024 + index, miss_sets[(index * 7 + thread * 5) % miss_sets.size()], word);
    endfunction

    // With dealt lines each missing thread loads, and asks for its next line
    // only once the last has completed.
    function mkl1_core_op miss_op(int unsigned thread);
      paddr_t addr;
      mkl1_core_op op;
      if (kind == SweepMisses && miss_open[thread]) return null;
      addr = missed(thread, miss_count[thread]++, $urandom_range(7, 0));
      if (kind == SweepMisses) begin
        miss_open[thread] = 1'b1;
        op = new(thread, OpLoad, addr, SizeDouble);
      end else if ($urandom_range(1, 0) == 0) begin
        op = new(thread, OpStore, addr, SizeDouble, word_t'({$urandom, $urandom}));
      end else begin
        op = new(thread, OpLoad, addr, SizeDouble);
      end
      return op;
    endfunction

    function bit stream_store();
      if (dealt()) return $urandom_range(99, 0) < DealtStorePct;
      return $urandom_range(3, 0) == 0;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      paddr_t addr;
      mkl1_core_op op;
      if (!streaming) return super.next_op(thread, cycle);
      if (stop) return null;
      if (missing_thread(thread)) return miss_from != 0 && cycle >= miss_from ? miss_op(thread) : null;
      addr = hot[thread][$urandom_range(hot[thread].size() - 1, 0)] | paddr_t'($urandom_range(7, 0) * 8);
      last_handed[line_of(addr)] = cycle;
      if (stream_store()) op = new(thread, OpStore, addr, SizeDouble, word_t'({$urandom, $urandom}));
      else op = new(thread, OpLoad, addr, SizeDouble);
      return op;
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (!streaming) super.completed(op);
      else if (missing_thread(op.thread)) miss_open[op.thread] = 1'b0;
    endfunction

    virtual function bit done();
      return apb_done;
    endfunction

    function longint unsigned last_write_back(line_addr_t line, longint unsigned from);
      longint unsigned last = 0;
      foreach (ports.requests[i])
      if (ports.requests[i].req.op == ReqWriteBack && ports.requests[i].line == line && ports.requests[i].cycle >= from)
        last = ports.requests[i].cycle;
      return last;
    endfunction

    task ways_except_target(bit enable_way);
      for (int k = 0; k < ways; k++) if (k != target_way) expect_way_change(k, !enable_way);
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      longint unsigned base_start, base_end, base_count;
      longint unsigned disable_start, disable_end, disable_count;
      longint unsigned in_use_first = 64'hffff_ffff_ffff_ffff, other_last = 0;
      int unsigned fill_evictions, evicted_before = 0, missing_write_backs = 0, refetched = 0, victims = 0;
      int unsigned written_back, window = dealt() ? DealtWindow : WayDisableLimit;
      int unsigned in_use = dealt() ? way_sets.size() : InUseSets;
      real base_rate, disable_rate;
      string workload;
      bit met;

      // every way dirty, the target way's lines known
      ways_except_target(1'b0);
      run_phases(1);
      ways_except_target(1'b1);
      run_phases(phases.size());
      for (int s = 0; s < sets; s++)
      for (int k = 0; k < ways; k++) fill_evictions += ports.sent(ReqWriteBack, line_of(filled(k, s)), 0, now());
      if (fill_evictions != 0)
        test_error($sformatf("%0d write-backs while the ways were being filled, so not every line is dirty", fill_evictions));

      streaming = 1'b1;
      apb.wait_cycles(300);

      if (kind == SweepMisses && miss_sets.size() == 0) test_error("the hit lines left no set for the misses");
      base_start = now();
      base_count = ports.total_completes;
      apb.wait_cycles(window);
      base_end = now();
      base_count = ports.total_completes - base_count;
      if (ports.sent_any(ReqReadShared, base_start, base_end) + ports.sent_any(ReqReadUnique, base_start, base_end) != 0)
        test_error("the stream missed before the disable, so its reference rate is not of an all-hit stream");

      // A negative start has the misses begin ahead of the command.
      if (miss_start < 0) begin
        miss_from = now();
        apb.wait_cycles(-miss_start);
      end
      reg_write(WayCmdAddr, 32'h100 | 32'(target_way));
      disable_start = now();
      if (miss_start >= 0) miss_from = disable_start + miss_start;
      disable_count = ports.total_completes;
      do reg_read(WayStatusAddr, status); while (status[0] && now() - disable_start < 20 * WayDisableLimit);
      disable_end = now();
      disable_count = ports.total_completes - disable_count;
      written_back = ports.sent_any(ReqWriteBack, disable_start, disable_end);

      // The lines in use are swept last, so the stream runs on to fetch
      // them again.
      apb.wait_cycles(kind == SweepShared ? SharedRunOn : RunOn);
      stop = 1'b1;
      apb.wait_cycles(RefetchWindow);

      // Every line of the way was dirty, so each must have been written back,
      // unless a miss ahead of the command evicted it. A write-back may leave
      // a few cycles after the disable has ended.
      for (int s = 0; s < sets; s++) begin
        longint unsigned sent_at = last_write_back(line_of(filled(0, s)), disable_start);
        if (ports.sent(ReqWriteBack, line_of(filled(0, s)), 0, disable_start) != 0) evicted_before++;
        else if (sent_at == 0) missing_write_backs++;
        else if (s < InUseSets) in_use_first = sent_at < in_use_first ? sent_at : in_use_first;
        else other_last = sent_at > other_last ? sent_at : other_last;
      end
      if (dealt()) foreach (way_sets[i]) refetched += ports.reads_of(line_of(filled(0, way_sets[i])), disable_start) != 0;
      else for (int s = 0; s < InUseSets; s++) refetched += ports.reads_of(line_of(filled(0, s)), disable_start) != 0;
      for (int s = 0; s < sets; s++)
      for (int k = 1; k < ways; k++) victims += ports.sent(ReqWriteBack, line_of(filled(k, s)), disable_start, disable_end);

      base_rate = real'(base_count) / real'(base_end - base_start);
      disable_rate = real'(disable_count) / real'(disable_end - disable_start);
      met = disable_end - disable_start <= WayDisableLimit && disable_rate >= WayDisableRateShare * base_rate &&
          !status[0] && !status[1];
      case (kind)
        SweepInUse: workload = $sformatf("%0d lines of the way in use fetched again", refetched);
        SweepVictims: workload = $sformatf("misses from cycle %0d of the disable", miss_start);
        SweepMisses:
          workload = $sformatf("loads to new lines one at a time a thread from cycle %0d of the disable, %0d lines of the way in use, %0d fetched again",
                               miss_start, in_use, refetched);
        default:
          workload = $sformatf("%0d lines of the way in use (%0d to %0d a thread), %0d fetched again", in_use,
                               way_lines_min, way_lines_max, refetched);
      endcase
      $display("way-disable: way %0d from cycle %0d, every line dirty, disable finished within %0d cycles (limit %0d); access rate %0.3f during it against %0.3f over %0d cycles before, %0.1f%% (limit at least %0.0f%%) %s; %0d write-backs during it, %0d of them dirty victims; %s",
               target_way, disable_start, disable_end - disable_start, WayDisableLimit, disable_rate, base_rate, window,
               100.0 * disable_rate / base_rate, 100.0 * WayDisableRateShare, met ? "met" : "MISSED", written_back,
               victims, workload);
      if (missing_write_backs != 0)
        test_error($sformatf("%0d of the %0d dirty lines left in the way were not written back", missing_write_backs,
                             sets - evicted_before));
      if (status[0] || status[1] || !status[8+target_way]) test_error($sformatf("way disable ended with WAY_STATUS %08h", status));

      // case reached
      if (kind == SweepInUse) begin
        if (refetched != InUseSets)
          test_error($sformatf("%0d of the %0d lines of the way in use were fetched again", refetched, InUseSets));
        if (in_use_first <= other_last)
          test_error($sformatf("a line in use was written back at cycle %0d, ahead of the last other line of the way at %0d",
                               in_use_first, other_last));
      end else if (kind == SweepShared) begin
        // A line handed to a thread after its write-back must come back.
        foreach (way_sets[i]) begin
          line_addr_t line = line_of(filled(0, way_sets[i]));
          if (last_handed.exists(line) && last_handed[line] > last_write_back(line, disable_start) &&
              ports.reads_of(line, disable_start) == 0)
            test_error($sformatf("line %011h of the way was used after its write-back and not fetched again", line));
        end
        if (refetched * 2 < in_use)
          test_error($sformatf("only %0d of the %0d lines of the way in use were fetched again", refetched, in_use));
      end else begin
        int unsigned victims_after = 0;
        if (kind == SweepMisses && evicted_before != 0)
          test_error($sformatf("%0d lines of the way were evicted ahead of the command, so it was not fully dirty there",
                               evicted_before));
        for (int t = HitThreads; t < threads; t++) begin
          int unsigned reads = 0;
          for (int i = 0; i < miss_count[t]; i++) reads += ports.reads_of(line_of(missed(t, i)), disable_start);
          if (reads == 0) test_error($sformatf("thread %0d sent no miss after the command", t));
        end
        for (int s = 0; s < sets; s++)
        for (int k = 1; k < ways; k++) victims_after += ports.sent(ReqWriteBack, line_of(filled(k, s)), disable_start);
        if (victims_after < threads - HitThreads)
          test_error($sformatf("only %0d dirty victims were written back after the command", victims_after));
      end
      if (!met) test_error("the way-disable target was missed");
    endtask
  endclass

  function automatic mkl1_program make_way_sweep_test(string name);
    way_sweep_test t;
    case (name)
      "way_sweep_in_use": begin t = new(); t.kind = SweepInUse; end
      "way_sweep_victims": begin t = new(); t.kind = SweepVictims; end
      "way_sweep_misses": begin t = new(); t.kind = SweepMisses; end
      "way_sweep_shared": begin t = new(); t.kind = SweepShared; end
      "way_sweep_shared_mixed": begin
        t = new();
        t.kind = SweepShared;
        t.way_lines_min = 2;
      end
      default: return null;
    endcase
    return t;
  endfunction

  function automatic void add_way_sweep_test_names(ref string names[$]);
    names = {names, "way_sweep_in_use", "way_sweep_victims", "way_sweep_misses", "way_sweep_shared", "way_sweep_shared_mixed"};
  endfunction
