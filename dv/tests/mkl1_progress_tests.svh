  // ---------------------------------------------------------------------------
  // PROGRESS AND HOLD TESTS
  // ---------------------------------------------------------------------------
  // Port events that the progress tests read, and the counts that show
  // their cases happened. A count below its least value fails the run at
  // its end.
  class progress_watch extends mkl1_observer;
    longint unsigned counts[string];
    int unsigned needed[string];
    string figures[$];

    longint unsigned fills[line_addr_t][$];  // second beat of each CompData
    longint unsigned comps[line_addr_t][$];
    longint unsigned unique_snoops[line_addr_t][$];
    longint unsigned ownership[line_addr_t][$];  // CleanUnique or ReadUnique of this cache
    longint unsigned reads[line_addr_t][$];  // ReadShared or ReadUnique of this cache
    longint unsigned wakes[MaxThreads][$];
    longint unsigned accepts[int unsigned][$];  // by request id
    outcome_e outcomes[int unsigned][$];

    function void require(string name, int unsigned at_least);
      needed[name] = at_least;
      if (!counts.exists(name)) counts[name] = 0;
    endfunction

    function void bump(string name, int unsigned by = 1);
      if (counts.exists(name)) counts[name] += by;
      else counts[name] = by;
    endfunction

    function void figure(string text);
      figures.push_back(text);
    endfunction

    function void error(string message);
      mkl1_tb_pkg::mkl1_tb_log::error("progress", message);
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      accepts[op.id].push_back(cycle);
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      outcomes[op.id].push_back(outcome);
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      wakes[thread].push_back(cycle);
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      case (msg.link)
        LinkReq: begin
          if (msg.req.op inside {ReqCleanUnique, ReqReadUnique}) ownership[msg.line].push_back(msg.cycle);
          if (msg.req.op inside {ReqReadShared, ReqReadUnique}) reads[msg.line].push_back(msg.cycle);
        end
        LinkL2Dat: if (msg.l2_dat.beat) fills[msg.line].push_back(msg.cycle);
        LinkL2Rsp: if (msg.l2_rsp.op == RspComp) comps[msg.line].push_back(msg.cycle);
        LinkSnp: if (msg.snp.op == SnpUnique) unique_snoops[msg.line].push_back(msg.cycle);
        default: ;
      endcase
    endfunction

    // first event of a list in [from, to], NoCycle when none
    function longint unsigned first_in(longint unsigned events[$], longint unsigned from,
                                       longint unsigned to = NoCycle);
      foreach (events[i]) if (events[i] >= from && events[i] <= to) return events[i];
      return NoCycle;
    endfunction

    function longint unsigned fill_after(line_addr_t line, longint unsigned from);
      if (!fills.exists(line)) return NoCycle;
      return first_in(fills[line], from);
    endfunction

    function longint unsigned comp_after(line_addr_t line, longint unsigned from);
      if (!comps.exists(line)) return NoCycle;
      return first_in(comps[line], from);
    endfunction

    function longint unsigned read_after(line_addr_t line, longint unsigned from);
      if (!reads.exists(line)) return NoCycle;
      return first_in(reads[line], from);
    endfunction

    function longint unsigned wake_after(int unsigned thread, longint unsigned from);
      return first_in(wakes[thread], from);
    endfunction

    function bit ownership_between(line_addr_t line, longint unsigned from, longint unsigned to);
      if (!ownership.exists(line)) return 1'b0;
      return first_in(ownership[line], from, to) != NoCycle;
    endfunction

    function bit unique_snoop_between(line_addr_t line, longint unsigned from, longint unsigned to);
      if (!unique_snoops.exists(line)) return 1'b0;
      return first_in(unique_snoops[line], from, to) != NoCycle;
    endfunction

    // the acceptance that parked a request, NoCycle when it never parked
    function longint unsigned park_accept(mkl1_core_op op);
      if (!outcomes.exists(op.id)) return NoCycle;
      foreach (outcomes[op.id][i]) if (outcomes[op.id][i] == OutPark) return accepts[op.id][i];
      return NoCycle;
    endfunction

    function int unsigned replays_before_park(mkl1_core_op op);
      int unsigned replays = 0;
      if (!outcomes.exists(op.id)) return 0;
      foreach (outcomes[op.id][i]) begin
        if (outcomes[op.id][i] == OutPark) break;
        if (outcomes[op.id][i] == OutReplay) replays++;
      end
      return replays;
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      foreach (figures[i]) $display("progress: %s", figures[i]);
      foreach (counts[name]) begin
        if (!needed.exists(name)) begin
          $display("progress: %s happened %0d times", name, counts[name]);
          continue;
        end
        $display("progress: %s happened %0d times, at least %0d required", name, counts[name], needed[name]);
        if (counts[name] < needed[name])
          error($sformatf("%s happened %0d times, below the %0d this test must show", name, counts[name],
                          needed[name]));
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // FULL FILL HOLD TABLE
  // ---------------------------------------------------------------------------
  // Threads 0 and 1 miss on fresh lines. Threads 2 to 7 hold their own lines
  // shared (the peer reads them first): threads 2 to 5 take an AMO and park
  // on its CleanUnique, and threads 6 and 7 take an LR and park their SC on
  // its CleanUnique. The home keeps every answer of a round until all eight
  // requests have arrived, then sends the two CompData and the Comps of the
  // AMOs, and the Comps of the SCs once those have gone. Woken loads and AMOs
  // wait 20 cycles before they re-issue, so the first six fills, one every
  // three cycles, give six fill holds of a full 16 cycles, which is the whole
  // table. The woken SCs follow, must find their entries and must succeed.
  class hold_round_ops;
    mkl1_core_op ops[MaxThreads];
  endclass

  class hold_table_full_test extends mkl1_test_base;
    int unsigned rounds = 24;
    int unsigned hold_window = HoldCycles;  // a hold counts as live this long from its wake
    progress_watch watch;
    hold_round_ops parked_ops[$];  // by round: the load, AMO or SC of each thread
    int unsigned round_of_phase[$];
    longint unsigned round_start[$];
    bit counted[$];
    int unsigned most_live;
    longint unsigned closest_wakes = NoCycle;
    longint unsigned last_fill_wake;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 6;
      settings.wake_delay = 20;
      watch = new();
      mkl1_test_registry::add_observer(watch);
      watch.require("fill_hold_table_full", rounds / 2);
      watch.require("upgrade_sc_succeeded", rounds * 2);
    endfunction

    function bit loader(int unsigned t);
      return t < 2;
    endfunction

    function bit sc_thread(int unsigned t);
      return t >= 6;
    endfunction

    function paddr_t own(int unsigned t);
      return word_address(9100 + t, 8 + t);
    endfunction

    function paddr_t fresh(int unsigned round, int unsigned t);
      return word_address(9200 + round * 2 + t, 20 + (round * 2 + t) % 40, 2);
    endfunction

    virtual function void build();
      mkl1_phase warm = phase(0);
      void'($value$plusargs("hold_rounds=%d", rounds));
      if (threads < 8) test_error("this test needs eight threads");
      for (int t = 2; t < threads; t++) void'(store(warm, t, own(t)));
      fence_all(warm);
      round_of_phase.push_back(rounds);
      for (int round = 0; round < rounds; round++) begin
        mkl1_phase shared = phase(4);
        mkl1_phase p = phase(0);
        hold_round_ops ops = new();
        round_of_phase.push_back(rounds);
        round_of_phase.push_back(round);
        for (int t = 0; t < threads; t++) begin
          if (loader(t)) begin
            ops.ops[t] = load(p, t, fresh(round, t));
            continue;
          end
          peer_op(shared, PeerRead, own(t) | 8);
          if (sc_thread(t)) begin
            void'(add(p, t, OpLr, own(t)));
            ops.ops[t] = add(p, t, OpSc, own(t));
          end else begin
            ops.ops[t] = add(p, t, OpAmo, own(t), SizeDouble, 1'b0, round % 2 ? AmoAdd : AmoXor);
          end
        end
        parked_ops.push_back(ops);
        round_start.push_back(0);
        counted.push_back(1'b0);
      end
    endfunction

    function int current_round();
      if (current >= phases.size() || !started || round_of_phase[current] >= rounds) return -1;
      return int'(round_of_phase[current]);
    endfunction

    function bit comp_sent(paddr_t addr, int round);
      return watch.comp_after(line_of(addr), round_start[round]) != NoCycle;
    endfunction

    // Answers wait until the round's eight requests are at the home, or 200
    // cycles into the round when one never comes. The SCs' Comps wait for
    // those of the AMOs.
    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      int round;
      int unsigned seen = 0;
      advance(cycle);
      round = current_round();
      if (round < 0) return 1'b1;
      if (round_start[round] == 0) round_start[round] = start_cycle;
      for (int t = 0; t < threads; t++) begin
        line_addr_t mine = line_of(loader(t) ? fresh(round, t) : own(t));
        if (loader(t) && watch.read_after(mine, round_start[round]) != NoCycle) seen++;
        if (!loader(t) && watch.ownership.exists(mine) && watch.first_in(watch.ownership[mine], round_start[round]) != NoCycle)
          seen++;
      end
      if (cycle > round_start[round] + 200) return 1'b1;
      if (seen < threads) return 1'b0;
      for (int t = 0; t < threads; t++) begin
        if (!sc_thread(t) || line != line_of(own(t))) continue;
        for (int amo = 2; amo < 6; amo++) if (!comp_sent(own(amo), round)) return 1'b0;
      end
      return 1'b1;
    endfunction

    virtual function void check(mkl1_core_op op);
      int round = current_round();
      if (round < 0) return;
      if (op.op == OpSc && parked_ops[round].ops[op.thread] == op) begin
        if (op.result != 0)
          test_error($sformatf("%s failed although nothing else wrote its line after its LR", op.image()));
        else watch.bump("upgrade_sc_succeeded");
      end
      count_live(round, now());
    endfunction

    // A fill hold is live as the ports show it from the wake of its parked
    // request for hold_window cycles, until that request completes.
    function void count_live(int round, longint unsigned cycle);
      int unsigned live = 0;
      for (int t = 0; t < threads; t++) begin
        mkl1_core_op op = parked_ops[round].ops[t];
        longint unsigned parked = watch.park_accept(op);
        longint unsigned woke;
        if (parked == NoCycle) continue;
        woke = watch.wake_after(t, parked);
        if (woke == cycle && woke != last_fill_wake) begin
          if (last_fill_wake != 0 && woke - last_fill_wake < closest_wakes) closest_wakes = woke - last_fill_wake;
          last_fill_wake = woke;
        end
        if (woke == NoCycle || woke > cycle || cycle >= woke + hold_window) continue;
        if (op.completed && op.complete_cycle <= cycle) continue;
        live++;
      end
      if (live > most_live) most_live = live;
      if (live > FillHoldEntries) test_error($sformatf("%0d fill holds live, more than the %0d the table holds", live, FillHoldEntries));
      if (live >= FillHoldEntries && !counted[round]) begin
        counted[round] = 1'b1;
        watch.bump("fill_hold_table_full");
      end
    endfunction

    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      int round = current_round();
      if (round >= 0) count_live(round, cycle);
      return super.next_peer_op(cycle);
    endfunction

    bit reported;
    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!reported) begin
        reported = 1'b1;
        watch.figure($sformatf("at most %0d fill holds live at once as the ports show them, wakes of two fills at least %0d cycles apart",
                               most_live, closest_wakes));
        foreach (parked_ops[round])
        for (int t = 0; t < threads; t++)
        if (watch.park_accept(parked_ops[round].ops[t]) == NoCycle)
          test_error($sformatf("round %0d: %s did not park", round, parked_ops[round].ops[t].image()));
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // MISS UNDER A STREAM OF SIDE WRITES
  // ---------------------------------------------------------------------------
  // Ways 1 to 7 are disabled, so every miss of a set evicts the line in way
  // 0. Thread 0 first brings line X into the set. Threads 1 to 3 then run a
  // stream of side writes to X (AMOs, or sub-word stores that drain as
  // read-modify-writes), and thread 0 misses on line Y of the same set at an
  // offset swept over the rounds, so the write halves land on its victim
  // way around its S1 cycle. X is left clean (E) in two rounds of three, so a
  // side write that makes it dirty meets the choice of a clean victim. The
  // miss must go out, and its load complete within 64 cycles of its fill.
  class miss_side_write_stream_test extends model_case_test;
    int unsigned stream = 8;  // side writes per thread and round
    int unsigned bound = 64;
    progress_watch watch;
    longint unsigned worst_sent;
    longint unsigned worst_progress;
    int unsigned most_replays;

    virtual function void tune();
      sweep = 36;
      latency = 20;
      collision_text = "the miss was taken while a side write of the stream was in flight on its victim way";
    endfunction

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      watch = new();
      mkl1_test_registry::add_observer(watch);
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      int unsigned set = 4 + r.index % 48;
      bit stores = r.index % 3 == 2;
      r.x = fresh(set);
      r.y = fresh(set, 1);
      void'(at_op(setup_phase, 0, 0, OpLoad, r.x));
      if (r.index % 3 == 1) begin
        void'(at_op(setup_phase, 4, 1, OpStore, r.x | 8));
        void'(at_op(setup_phase, 4, 1, OpFence, '0));
      end
      for (int t = 1; t < 4 && t < threads; t++)
      for (int unsigned i = 0; i < stream; i++) begin
        paddr_t word = r.x | paddr_t'(8 * (t + 3 * (i % 2)) % 64);
        mkl1_core_op op;
        if (stores) begin
          op = add(round_phase, t, OpStore, word, SizeDouble);
          op.mask = byte_mask_t'(8'h0f << (4 * (i % 2)));
        end else begin
          op = add(round_phase, t, OpAmo, word, SizeDouble, 1'b0, i % 2 ? AmoAdd : AmoXor);
        end
        round_phase.at[t].push_back(0);
        r.ops[$sformatf("side%0d_%0d", t, i)] = op;
      end
      r.ops["miss"] = at_op(round_phase, 2 + r.offset % 12, 0, OpLoad, r.y);
      r.ops["after"] = at_op(round_phase, 2 + r.offset % 12, 0, OpLoad, r.x);
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      for (int way = 1; way < ways; way++) expect_way_change(way, 1'b1);
    endtask

    // A side write is in flight from the acceptance of its request to four
    // cycles after it for an AMO, and to twelve cycles after it for a store,
    // whose drain starts later.
    virtual function bit evaluate(model_round r);
      mkl1_core_op miss = r.ops["miss"];
      longint unsigned parked = watch.park_accept(miss);
      longint unsigned sent;
      longint unsigned fill;
      int unsigned replays = watch.replays_before_park(miss);
      bit met = 1'b0;
      if (parked == NoCycle) begin
        fail(r, $sformatf("%s to a line that is not in the cache never parked", miss.image()));
        return 1'b0;
      end
      sent = watch.read_after(line_of(r.y), miss.issue_cycle);
      if (sent == NoCycle || sent > miss.issue_cycle + bound) begin
        fail(r, $sformatf("the read of %s was not sent within %0d cycles of its first presentation at %0d",
                          miss.image(), bound, miss.issue_cycle));
        return 1'b0;
      end
      if (sent - miss.issue_cycle > worst_sent) worst_sent = sent - miss.issue_cycle;
      if (replays > most_replays) most_replays = replays;
      fill = watch.fill_after(line_of(r.y), sent);
      if (fill == NoCycle || !miss.completed) begin
        fail(r, $sformatf("%s has no fill or did not complete", miss.image()));
        return 1'b0;
      end
      if (miss.complete_cycle - fill > bound)
        fail(r, $sformatf("%s completed %0d cycles after its fill, bound %0d", miss.image(), miss.complete_cycle - fill,
                          bound));
      if (miss.complete_cycle - fill > worst_progress) worst_progress = miss.complete_cycle - fill;
      foreach (watch.accepts[miss.id][i]) begin
        longint unsigned taken = watch.accepts[miss.id][i];
        if (taken > parked) break;
        foreach (r.ops[name]) begin
          mkl1_core_op side = r.ops[name];
          longint unsigned reach = side.op == OpAmo ? 4 : 12;
          if (name.substr(0, 3) != "side" || !watch.accepts.exists(side.id)) continue;
          foreach (watch.accepts[side.id][j])
          if (watch.accepts[side.id][j] < taken && taken <= watch.accepts[side.id][j] + reach) met = 1'b1;
        end
      end
      details = $sformatf(", read sent at most %0d cycles after the load's first presentation, at most %0d replays before the park, woken load at most %0d cycles after its fill (bound %0d)",
                          worst_sent, most_replays, worst_progress, bound);
      return met;
    endfunction

    bit judged;
    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!judged) begin
        judged = 1'b1;
        if (collisions < sweep / 2)
          test_error($sformatf("the stream met the miss in %0d of %0d rounds, at least %0d required", collisions,
                               sweep, sweep / 2));
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // LR/SC LOOPS AGAINST THE PEER
  // ---------------------------------------------------------------------------
  // Every thread runs a constrained LR/SC increment loop on a line of its
  // own, and the peer runs its loop over the same eight lines in turn: a
  // read as its LR and a write as its SC, which it skips (the SC fails) when
  // this cache sent an ownership request for the line after the peer's
  // read. No line may see more than three SCs fail in a row across both
  // caches. A thread's own run of failures, with the peer's SCs succeeding
  // between them, is not bounded and is only printed.
  class lrsc_peer_loops_test extends mkl1_test_base;
    int unsigned goal = 64;
    int unsigned attempt_limit = 200;
    int unsigned peer_gap = 6;
    int unsigned max_failures = 3;
    progress_watch watch;
    int unsigned successes[MaxThreads];
    int unsigned attempts[MaxThreads];
    int unsigned run[MaxThreads];
    int unsigned worst_run;
    int unsigned line_run[MaxThreads];
    int unsigned worst_line_run;
    mkl1_core_op open_lr[MaxThreads];
    mkl1_core_op open_sc[MaxThreads];
    mkl1_peer_op peer_lr;
    int unsigned peer_line;
    longint unsigned peer_next;
    int unsigned peer_failures;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 8;
      watch = new();
      mkl1_test_registry::add_observer(watch);
      watch.require("sc_lost_to_peer", 24);
      watch.require("peer_sc_done", 24);
    endfunction

    function paddr_t own(int unsigned t);
      return word_address(9600 + t, 24 + t);
    endfunction

    virtual function void build();
      void'(phase(0));
    endfunction

    function bit thread_done(int unsigned t);
      return successes[t] >= goal || attempts[t] >= attempt_limit;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      mkl1_phase p;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      if (p.next[thread] < p.ops[thread].size()) return p.ops[thread][p.next[thread]++];
      if (open_lr[thread] != null || thread_done(thread)) return null;
      op = new(thread, OpLr, own(thread));
      attempts[thread]++;
      p.total++;
      open_lr[thread] = op;
      return op;
    endfunction

    virtual function void check(mkl1_core_op op);
      int unsigned t = op.thread;
      if (op.op == OpLr && open_lr[t] == op) begin
        mkl1_core_op sc = new(t, OpSc, own(t), SizeDouble, op.result + 1);
        phases[current].total++;
        phases[current].ops[t].push_back(sc);
        open_sc[t] = sc;
        return;
      end
      if (op.op != OpSc || open_sc[t] != op) return;
      if (op.result == 0) begin
        successes[t]++;
        run[t] = 0;
        line_run[t] = 0;
      end else begin
        run[t]++;
        line_run[t]++;
        if (watch.unique_snoop_between(line_of(op.addr), open_lr[t].complete_cycle, op.complete_cycle))
          watch.bump("sc_lost_to_peer");
      end
      if (run[t] > worst_run) worst_run = run[t];
      if (line_run[t] > worst_line_run) worst_line_run = line_run[t];
      if (line_run[t] == max_failures + 1)
        test_error($sformatf("line %011h saw %0d SCs fail in a row across both caches, at most %0d allowed", line_of(op.addr),
                             line_run[t], max_failures));
      open_lr[t] = null;
      open_sc[t] = null;
    endfunction

    // The peer visits the lines in turn: its read, then peer_gap cycles
    // later its write unless this cache asked for the line meanwhile.
    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      mkl1_peer_op op;
      int unsigned t;
      advance(cycle);
      if (current >= phases.size() || !started || cycle < peer_next) return null;
      t = peer_line % threads;
      if (peer_lr == null) begin
        if (thread_done(t)) begin
          peer_line++;
          return null;
        end
        peer_lr = new(PeerRead, own(t) | 8);
        peer_next = cycle + peer_gap;
        return peer_lr;
      end
      if (peer_lr.cycle == 0) return null;
      if (watch.ownership_between(line_of(own(t)), peer_lr.cycle, cycle)) begin
        peer_failures++;
        line_run[t]++;
        if (line_run[t] > worst_line_run) worst_line_run = line_run[t];
        if (line_run[t] == max_failures + 1)
          test_error($sformatf("line %011h saw %0d SCs fail in a row across both caches, at most %0d allowed",
                               line_of(own(t)), line_run[t], max_failures));
      end else begin
        line_run[t] = 0;
        op = new(PeerWrite, own(t) | 8, unique_data(), '1);
        watch.bump("peer_sc_done");
      end
      peer_lr = null;
      peer_line++;
      peer_next = cycle + 2;
      return op;
    endfunction

    virtual function bit phase_finished(mkl1_phase p);
      for (int t = 0; t < threads; t++) if (!thread_done(t) || open_lr[t] != null || open_sc[t] != null) return 1'b0;
      return super.phase_finished(p);
    endfunction

    bit reported;
    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!reported) begin
        int unsigned fewest = goal;
        reported = 1'b1;
        for (int t = 0; t < threads; t++) if (successes[t] < fewest) fewest = successes[t];
        watch.figure($sformatf("longest run of failed SCs %0d on a line across both caches (at most %0d) and %0d in one thread, %0d peer SCs failed, fewest increments of a thread %0d of %0d",
                               worst_line_run, max_failures, worst_run, peer_failures, fewest, goal));
      end
      return 1'b1;
    endfunction
  endclass

  function automatic mkl1_program make_progress_test(string name);
    case (name)
      "hold_table_full": begin hold_table_full_test t = new(); return t; end
      "miss_side_write_stream": begin miss_side_write_stream_test t = new(); return t; end
      "lrsc_peer_loops": begin lrsc_peer_loops_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_progress_test_names(ref string names[$]);
    names = {names, "hold_table_full", "miss_side_write_stream", "lrsc_peer_loops"};
  endfunction
