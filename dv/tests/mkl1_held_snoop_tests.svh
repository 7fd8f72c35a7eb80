  // ---------------------------------------------------------------------------
  // SNOOPS TO HELD LINES
  // ---------------------------------------------------------------------------
  // Each directed round sets up fresh lines, waits until no hold is left, and
  // then starts the hold and its snoop at the ports. In the fill cases the
  // home sends a peer's write of X just behind this cache's request of X, so
  // its SnpUnique follows the CompAck, and the woken request is presented a
  // swept number of cycles after its wake. In the LR case four threads take
  // LRs of four dirty lines in consecutive cycles, the home snoops each line
  // as its hold starts, and each SC and a CBO.CLEAN of another dirty line
  // come at swept offsets. The random case runs eight threads on six lines
  // of one set with the peer. Every snoop is held to its bound.
  typedef enum int {
    HeldFillAmo,  // a parked AMO of X woken by its upgrade
    HeldFillSc,  // a parked SC of X woken by its upgrade
    HeldFillLoadStore,  // a load parked on X's miss and a store of X from another thread
    HeldLrFour,  // four LR holds in consecutive cycles, each snooped, each SC late
    HeldRandom  // random traffic on six lines of one set with the peer
  } held_case_e;

  typedef enum int {
    HeldPrep,
    HeldPrepPeer,
    HeldPrepWait,
    HeldSettle,
    HeldWait
  } held_stage_e;

  localparam int unsigned HeldSettleCycles = 40;  // longer than every hold
  localparam int unsigned HeldQuietCycles = 60;  // a round lasts at least this long after its start
  localparam int unsigned HeldPeerCycles = 80;  // a peer read of a fresh line has taken effect
  localparam int unsigned HeldRandomOps = 2500;  // requests of each thread in the random case
  localparam int unsigned HeldRandomLines = 6;
  localparam int unsigned HeldRandomRecallPct = 3;
  localparam int unsigned HeldScWindow = 6;  // an SC woken by its upgrade is taken within this many cycles of its wake
  localparam int unsigned HeldScAtLimit = 24;  // woken SCs the loop test must see taken at the limit
  localparam int unsigned HeldLateTake = 4;  // a woken request taken this late after the snoop counts as late in the hold

  // As the bound tests' watch, but a snoop transferred up to two cycles
  // before an LR of its line completes counts as held, because the LR's hold
  // may start in the snoop's own cycle.
  localparam int unsigned HeldLrAfter = 2;

  class held_bound_watch extends bound_watch;
    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      line_addr_t line = line_of(op.addr);
      super.outcome(op, outcome, cycle);
      if (outcome != OutComplete || op.op != OpLr || (op.addr[2:0] & 3'((1 << op.size) - 1)) != '0) return;
      if (open_snoops.exists(line) && !open_snoops[line].answered && open_snoops[line].arrive + HeldLrAfter >= cycle)
        open_snoops[line].held = 1'b1;
    endfunction
  endclass

  // First wake of each thread in the round, and the first acceptance of a
  // request of the thread after it.
  class held_wake_watch extends mkl1_observer;
    longint unsigned wake_at[MaxThreads];
    longint unsigned taken_at[MaxThreads];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (wake_at[t]) wake_at[t] = NoCycle;
      foreach (taken_at[t]) taken_at[t] = NoCycle;
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      if (wake_at[thread] == NoCycle) wake_at[thread] = cycle;
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      if (wake_at[op.thread] != NoCycle && taken_at[op.thread] == NoCycle) taken_at[op.thread] = cycle;
    endfunction
  endclass

  class held_snoop_test extends snoop_round_program;
    held_case_e kind;
    held_stage_e stage;
    held_wake_watch wakes;
    longint unsigned stage_until;
    int unsigned round;

    // sweep, one entry per round
    int delay[$];  // cycles from the wake to the woken request, or from the LRs to the SCs
    int extra[$];  // variant of the round
    int unsigned passes = 4;

    // lines
    int unsigned x_set = 37;
    int unsigned line_tag = 18000;
    paddr_t x;
    paddr_t lr_lines[4];
    paddr_t clean_line;
    paddr_t probe_lines[3];  // clean lines of X's set that the home snoops near X's data pass
    paddr_t busy_lines[MaxThreads];
    paddr_t round_busy[MaxThreads];  // busy_lines, or lines of X's set in the last two passes
    paddr_t random_lines[HeldRandomLines];

    // the round's woken request
    mkl1_core_op woken;
    int unsigned woken_thread;
    bit peer_armed;
    bit clean_given;
    mkl1_core_op lr_op[4];
    mkl1_core_op lr_sc[4];
    bit lr_snooped[4];

    // figures
    int unsigned reached;
    int unsigned rounds_run;
    int unsigned random_left[MaxThreads];
    int unsigned count[3];  // clean or absent, dirty, held
    int unsigned worst[3];
    int unsigned over[3];
    int unsigned unanswered;
    int unsigned sc_under[5];  // LR rounds by the number of SCs that succeeded under their holds
    int unsigned sc_in_window;  // woken SCs and AMOs taken within the window of the LR/SC progress promise
    int unsigned done_under;  // fill rounds whose woken request completed before X's answer

    virtual function void setup(mkl1_tb_config settings);
      held_bound_watch held_watch = new();
      this.settings = settings;
      threads = settings.threads;
      sets = settings.sets;
      rng = new(longint'(settings.seed) * 31 + 7);
      watch = held_watch;
      mkl1_test_registry::add_observer(watch);
      configure();
    endfunction

    virtual function void configure();
      settings.max_cycles = 2_000_000;
      settings.present_woken = 1'b1;
      if (threads < 8) fail("this test needs eight threads");
      wakes = new();
      mkl1_test_registry::add_observer(wakes);
      watch.measuring = 1'b1;
      for (int t = 0; t < MaxThreads; t++) begin
        busy_lines[t] = word_address(17900 + t, (x_set + 5 + 3 * t) % sets);
        watch.watched[line_of(busy_lines[t])] = 1'b1;
      end
      build_sweep();
      if (kind == HeldRandom) begin
        settings.peer_pct = 3;
        for (int i = 0; i < HeldRandomLines; i++) begin
          random_lines[i] = word_address(17950 + i, x_set % sets);
          settings.peer_addrs.push_back(random_lines[i]);
          watch.watched[line_of(random_lines[i])] = 1'b1;
        end
        for (int t = 0; t < MaxThreads; t++) random_left[t] = HeldRandomOps;
      end
      stage = HeldPrep;
    endfunction

    // The fill cases sweep the woken request from 3 to 20 cycles after the
    // wake, past the 16 cycles of the fill hold, and in the last pass from
    // 11 to 16 against the CBO.CLEAN from 6 to 20 cycles after X's snoop.
    // The LR case sweeps the SCs from 6 to 14 cycles after the LRs and the
    // CBO.CLEAN from 8 to 24.
    function void build_sweep();
      case (kind)
        HeldFillAmo, HeldFillSc, HeldFillLoadStore: begin
          for (int p = 0; p < passes - 1; p++) for (int d = 3; d <= 20; d++) begin
            delay.push_back(d);
            extra.push_back(p);
          end
          for (int d = 11; d <= 16; d++) for (int c = 6; c <= 20; c++) begin
            delay.push_back(d);
            extra.push_back(3 + 4 * c);
          end
        end
        HeldLrFour:
          for (int p = 0; p < 2; p++) for (int d = 6; d <= 14; d++) for (int w = 8; w <= 24; w += 2) begin
            delay.push_back(d);
            extra.push_back(p * 32 + w);
          end
        default: ;
      endcase
    endfunction

    function int unsigned pass();
      return kind == HeldLrFour ? extra[round] / 32 : extra[round] % 4;
    endfunction

    function paddr_t fresh_line(int unsigned set);
      line_tag++;
      return word_address(line_tag, set % sets);
    endfunction

    // Each LR's line is snooped so that the snoop is transferred in the
    // cycle after the LR is taken, the cycle before its hold starts, or a
    // cycle later in the second half of the rounds.
    function void snoop_lr_holds();
      if (kind != HeldLrFour) return;
      foreach (lr_op[i])
      if (!lr_snooped[i] && lr_op[i].accepts > 0 && lr_op[i].accept_cycle <= now) begin
        recall(lr_lines[i], 1'b0, lr_op[i].accept_cycle + 1 + longint'(round >= delay.size() / 2));
        lr_snooped[i] = 1'b1;
      end
    endfunction

    // THE PEER
    // A peer write of X just behind this cache's first request of X in the
    // round, and in the random case behind every third request that finds
    // the peer idle.
    virtual function mkl1_peer_op peer_at_request(l2_req_t req, longint unsigned cycle, output bit behind);
      mkl1_peer_op op;
      behind = 1'b1;
      if (req.op inside {ReqWriteBack, ReqWriteClean}) return null;
      if (kind == HeldRandom) begin
        if (rng.below(3) != 0) return null;
        op = new(rng.below(2) == 0 ? PeerWrite : PeerRead,
                 mkl1_tb_pkg::line_base(req.line) + paddr_t'(8 * rng.below(WordsPerLine)), fresh_data(), '1);
        return op;
      end
      if (!peer_armed || req.line != line_of(x)) return null;
      peer_armed = 1'b0;
      op = new(PeerWrite, x + 16, fresh_data(), '1);
      return op;
    endfunction

    // STEPS
    virtual function void step();
      if (kind == HeldRandom) begin
        random_step();
        return;
      end
      case (stage)
        HeldPrep: begin
          if (!ops_done()) return;
          if (round >= delay.size()) begin
            report();
            finished = 1'b1;
            return;
          end
          wait_ops.delete();
          prepare();
        end
        HeldPrepPeer: begin
          if (now < stage_until) return;
          wait_for(give(0, OpLoad, x, now));
          if (kind == HeldFillSc) wait_for(give(woken_thread, OpLr, x, now));
          stage = HeldPrepWait;
        end
        HeldPrepWait: begin
          if (!ops_done()) return;
          stage_until = now + HeldSettleCycles;
          stage = HeldSettle;
        end
        HeldSettle: begin
          if (now < stage_until) return;
          fire();
          stage = HeldWait;
        end
        HeldWait: begin
          hold_back_sc();
          give_clean();
          snoop_lr_holds();
          if (!ops_done() || recall_lines.size() != 0 || now < fire_at + HeldQuietCycles ||
              watch.open_snoops.size() != 0 || peer_armed) begin
            if (now > fire_at + BoundRoundLimit) begin
              fail($sformatf("%s did not finish within %0d cycles%s", round_image(), BoundRoundLimit,
                             watch.parked_image(now)));
              finished = 1'b1;
            end
            return;
          end
          settings.wake_delay = 0;
          settings.issue_pct = 100;
          evaluate();
          round++;
          rounds_run++;
          stage = HeldPrep;
        end
        default: ;
      endcase
    endfunction

    // Lines of the round. X must be shared here for the AMO and SC cases,
    // so the peer reads it first and this cache's read then gets it in S.
    function void prepare();
      x = fresh_line(x_set + (pass() % 2) * 9);
      watch.watched[line_of(x)] = 1'b1;
      woken = null;
      woken_thread = 4 + round % 2;
      foreach (busy_lines[t]) begin
        round_busy[t] = busy_lines[t];
        if (kind != HeldLrFour && pass() >= 2 && t < 4)
          round_busy[t] = word_address(17930 + t, int'(line_of(x) % line_addr_t'(sets)));
        watch.watched[line_of(round_busy[t])] = 1'b1;
        if (t != woken_thread) wait_for(give(t, OpLoad, round_busy[t], now));
      end
      if (kind != HeldLrFour && pass() == 3) begin
        clean_line = fresh_line(x_set + 29);
        watch.watched[line_of(clean_line)] = 1'b1;
        wait_for(give(0, OpStore, clean_line, now));
        wait_for(give(0, OpFence, '0, now));
        foreach (probe_lines[i]) begin
          probe_lines[i] = fresh_line(int'(line_of(x) % line_addr_t'(sets)));
          watch.watched[line_of(probe_lines[i])] = 1'b1;
          wait_for(give(1 + i, OpLoad, probe_lines[i], now));
        end
      end
      case (kind)
        HeldFillAmo, HeldFillSc: begin
          void'(give_peer(PeerRead, x + 8, now));
          stage_until = now + HeldPeerCycles;
          stage = HeldPrepPeer;
        end
        HeldFillLoadStore: begin
          // the store-only variant needs X shared here
          if (pass() % 2 == 1) begin
            void'(give_peer(PeerRead, x + 8, now));
            stage_until = now + HeldPeerCycles;
            stage = HeldPrepPeer;
          end else begin
            stage = HeldPrepWait;
          end
        end
        default: begin
          // four dirty lines, of one set in the second pass, and a dirty line to clean
          for (int i = 0; i < 4; i++) begin
            lr_lines[i] = fresh_line(pass() == 0 ? x_set + 11 * i : x_set);
            watch.watched[line_of(lr_lines[i])] = 1'b1;
            wait_for(give(0, OpStore, lr_lines[i] + paddr_t'(8 * rng.below(WordsPerLine)), now));
          end
          x = lr_lines[3];
          clean_line = fresh_line(x_set + 29);
          wait_for(give(1, OpStore, clean_line, now));
          wait_for(give(0, OpFence, '0, now));
          wait_for(give(1, OpFence, '0, now));
          stage = HeldPrepWait;
        end
      endcase
    endfunction

    // Busy threads offer a request every fourth cycle each, from T - 10 (or
    // T + 4, behind the four LRs) to T + 40 (or T + 80, past the fill's
    // CompAck), so that the core offers a request in every cycle. They are
    // loads in the first pass, and loads and AMOs after it. In the fill
    // cases threads 0 to 3 go to other lines of X's set in the last two
    // passes, so that write halves of the set meet X's data pass.
    function void give_busy(int unsigned skip[$]);
      int first = kind == HeldLrFour ? 4 : -10;
      int last = kind == HeldLrFour ? 40 : 80;
      for (int t = 0; t < MaxThreads; t++) begin
        bit skipped_thread = 1'b0;
        foreach (skip[i]) if (skip[i] == t) skipped_thread = 1'b1;
        if (skipped_thread) continue;
        for (int k = first + t % 4; k <= last; k += 4) begin
          op_e busy_op = pass() >= 1 && (k / 4) % 2 == 0 ? OpAmo : OpLoad;
          void'(give(t, busy_op, round_busy[t] + paddr_t'(8 * rng.below(WordsPerLine)), at(k)));
        end
      end
    endfunction

    // In the last pass of the fill cases thread 7 cleans a dirty line of
    // another set a swept number of cycles after X's snoop, and the home
    // snoops three clean lines of X's set from 10 to 16 cycles after it, so
    // that write-back data and the lookups of three younger snoops meet X's
    // data pass.
    function void give_clean();
      bound_snoop_rec target;
      if (kind == HeldLrFour || pass() != 3 || clean_given) return;
      target = snoop_of(x);
      if (target == null) return;
      wait_for(give(7, OpCboClean, clean_line, target.arrive + longint'(extra[round] / 4)));
      begin
        longint unsigned when = target.arrive + 10 + longint'(extra[round] / 4 % 7);
        foreach (probe_lines[i]) begin
          recall(probe_lines[i], 1'b0, when);
          when += rng.below(2);
        end
      end
      clean_given = 1'b1;
    endfunction

    function void fire();
      fire_at = now + 12;
      clean_given = 1'b0;
      wait_ops.delete();
      tally();
      wakes.clear();
      case (kind)
        HeldFillAmo: begin
          settings.wake_delay = delay[round];
          peer_armed = 1'b1;
          woken = give(woken_thread, OpAmo, x + 8, at(0), SizeDouble, AmoAdd);
          wait_for(woken);
          give_busy({woken_thread, 7});
        end
        HeldFillSc: begin
          peer_armed = 1'b1;
          woken = give(woken_thread, OpSc, x, at(0));
          wait_for(woken);
          give_busy({woken_thread, 7});
        end
        HeldFillLoadStore: begin
          settings.wake_delay = delay[round];
          peer_armed = 1'b1;
          if (pass() % 2 == 0) begin
            woken = give(woken_thread, OpLoad, x + 24, at(0));
            wait_for(woken);
            wait_for(give(6, OpStore, x + 32, at(1 + int'(rng.below(3)))));
            give_busy({woken_thread, 6, 7});
          end else begin
            // a store's ownership request of shared X, with an AMO of another thread parked on it
            wait_for(give(6, OpStore, x + 32, at(0)));
            woken = give(woken_thread, OpAmo, x + 24, at(1 + int'(rng.below(3))), SizeDouble, AmoAdd);
            wait_for(woken);
            give_busy({woken_thread, 6, 7});
          end
        end
        default: begin
          int d = delay[round];
          int w = extra[round] % 32;
          for (int i = 0; i < 4; i++) begin
            lr_op[i] = give(4 + i, OpLr, lr_lines[i], at(i));
            wait_for(lr_op[i]);
            lr_sc[i] = give(4 + i, OpSc, lr_lines[i], at(i + d));
            wait_for(lr_sc[i]);
            lr_snooped[i] = 1'b0;
          end
          wait_for(give(1, OpCboClean, clean_line, at(w)));
          give_busy({1, 4, 5, 6, 7});
        end
      endcase
    endfunction

    // The woken SC is presented delay cycles after its wake. The core keeps
    // a woken SC ahead of every other request, so it is held back by
    // throttling the whole core until then. The late SC gives up the LR/SC
    // progress promise on purpose, not the snoop bound.
    function void hold_back_sc();
      longint unsigned woke;
      if (kind != HeldFillSc || woken == null) return;
      woke = wakes.wake_at[woken_thread];
      if (woken.completed || woke == NoCycle || woken.accept_cycle > woke) begin
        settings.issue_pct = 100;
        return;
      end
      settings.issue_pct = now + 1 < woke + longint'(delay[round]) ? 0 : 100;
    endfunction

    function string round_image();
      return $sformatf("round %0d (delay %0d, variant %0d)", round, delay[round], extra[round]);
    endfunction

    function bound_snoop_rec snoop_of(paddr_t addr);
      foreach (watch.snoops[i]) if (watch.snoops[i].line == line_of(addr)) return watch.snoops[i];
      return null;
    endfunction

    // A fill round reaches the case when X's snoop follows its CompAck as a
    // held snoop and the woken request is first taken HeldLateTake or more
    // cycles after the snoop's transfer, before X is answered. Those that also
    // complete before the answer are counted. The LR round
    // reaches it when the four lines are snooped while held, at least two
    // of them open at once, and an SC succeeds between its line's snoop and
    // its answer.
    function void evaluate();
      bound_snoop_rec target;
      bit hit = 1'b0;
      string text;
      if (kind == HeldLrFour) begin
        longint unsigned first = NoCycle;
        longint unsigned last = 0;
        longint unsigned answer_last = 0;
        int unsigned under = 0;
        hit = 1'b1;
        foreach (lr_lines[i]) begin
          bound_snoop_rec rec = snoop_of(lr_lines[i]);
          longint unsigned answered;
          if (rec == null || !rec.settled || !rec.held) begin
            hit = 1'b0;
            continue;
          end
          answered = rec.with_data ? rec.data_start : rec.answer;
          if (rec.arrive < first) first = rec.arrive;
          if (rec.arrive > last) last = rec.arrive;
          if (answered > answer_last) answer_last = answered;
          if (lr_sc[i].completed && lr_sc[i].complete_cycle >= rec.arrive && lr_sc[i].complete_cycle <= answered &&
              lr_sc[i].result == '0)
            under++;
        end
        if (!hit) return;
        sc_under[under]++;
        if (under == 0 || open_most(lr_lines) < 2) return;
        reached++;
        $display("%s: %s reaches the case: snoops transferred from cycle %0d to %0d, %0d SCs done under the holds, last first beat or SnpResp at cycle %0d, %0d cycles after the first transfer",
                 settings.test_name, round_image(), first, last, under, answer_last, answer_last - first);
        return;
      end
      target = snoop_of(x);
      if (target == null || !target.settled || woken == null || !woken.completed) return;
      check_sc_window(target);
      begin
        longint unsigned answered = target.with_data ? target.data_start : target.answer;
        longint unsigned taken = wakes.taken_at[woken_thread];
        if (!target.held || taken == NoCycle || taken < target.arrive + HeldLateTake || taken > answered) return;
        reached++;
        if (woken.complete_cycle <= answered) done_under++;
        $display("%s: %s reaches the case: %s of X transferred at cycle %0d, wake at %0d, woken %s first taken at %0d and done at %0d, %s at %0d, %0d cycles (limit %0d)",
                 settings.test_name, round_image(), target.op.name(), target.arrive, wakes.wake_at[woken_thread],
                 woken.op.name(), taken, woken.complete_cycle, target.with_data ? "first data beat" : "SnpResp",
                 answered, target.took, watch.limit_of(target));
      end
    endfunction

    // An SC or AMO woken by its own upgrade and taken within HeldScWindow
    // cycles of its wake, and from the second cycle after X's transfer, must
    // reach its outcome at that take and complete inside the fill hold,
    // before X's snoop is answered. Rounds whose other snoops may meet that
    // take (the last pass) are not checked.
    function void check_sc_window(bound_snoop_rec target);
      longint unsigned woke = wakes.wake_at[woken_thread];
      longint unsigned taken = wakes.taken_at[woken_thread];
      longint unsigned answered = target.with_data ? target.data_start : target.answer;
      if (!(kind inside {HeldFillAmo, HeldFillSc}) || pass() == 3 || woke == NoCycle || taken == NoCycle ||
          taken > woke + HeldScWindow || taken < target.arrive + 2)
        return;
      sc_in_window++;
      if (woken.complete_cycle == taken + mkl1_tb_pkg::OutcomeDelay && woken.complete_cycle <= answered) return;
      fail($sformatf("%s: %s of X woken by its upgrade at cycle %0d and taken at %0d, %0d cycles after the wake, completed at %0d, and X's %s was at %0d",
                     round_image(), woken.op.name(), woke, taken, taken - woke, woken.complete_cycle,
                     target.with_data ? "first data beat" : "SnpResp", answered));
    endfunction

    // the most snoops of the lines open in one cycle
    function int unsigned open_most(paddr_t lines[4]);
      int unsigned most = 0;
      foreach (lines[i]) begin
        bound_snoop_rec rec = snoop_of(lines[i]);
        int unsigned open = 0;
        if (rec == null) continue;
        foreach (lines[k]) begin
          bound_snoop_rec other = snoop_of(lines[k]);
          if (other != null && other.arrive <= rec.arrive && (other.with_data ? other.data_start : other.answer) > rec.arrive)
            open++;
        end
        if (open > most) most = open;
      end
      return most;
    endfunction

    // RANDOM CASE
    // Each thread runs loads, stores, AMOs and LR/SC pairs on the six lines.
    // The delay of woken requests is drawn again every 64 cycles from 0 to
    // 20, the peer writes or reads behind a third of the requests, and the
    // home snoops one of the lines on its own in 3% of the cycles.
    function void random_step();
      if (now % 64 == 0) settings.wake_delay = rng.below(21);
      if (rng.below(100) < HeldRandomRecallPct) recall(random_lines[rng.below(HeldRandomLines)], 1'b0, now);
      for (int t = 0; t < MaxThreads; t++) begin
        paddr_t addr;
        int unsigned pick;
        if (random_left[t] == 0 || queued[t].size() > 2) continue;
        addr = random_lines[rng.below(HeldRandomLines)] + paddr_t'(8 * rng.below(WordsPerLine));
        pick = rng.below(20);
        random_left[t]--;
        if (pick < 8) void'(give(t, OpLoad, addr, now));
        else if (pick < 13) void'(give(t, OpStore, addr, now));
        else if (pick < 16) void'(give(t, OpAmo, addr, now, SizeDouble, AmoAdd));
        else begin
          void'(give(t, OpLr, addr, now));
          void'(give(t, OpSc, addr, now + 2 + rng.below(14)));
        end
      end
      for (int t = 0; t < MaxThreads; t++) if (random_left[t] != 0 || queued[t].size() != 0) return;
      if (!all_done() || watch.open_snoops.size() != 0) return;
      report();
      finished = 1'b1;
    endfunction

    // FIGURES
    // Counts the snoops seen since the last call and clears them. Each was
    // already held to its bound as it settled.
    function void tally();
      int unsigned limit[3] = '{BoundSnoopClean, BoundSnoopDirty, BoundSnoopHeld};
      foreach (watch.snoops[i]) begin
        bound_snoop_rec rec = watch.snoops[i];
        int unsigned k = rec.held ? 2 : (rec.with_data || rec.merging ? 1 : 0);
        if (!rec.settled) begin
          unanswered++;
          continue;
        end
        count[k]++;
        if (rec.took > worst[k]) worst[k] = rec.took;
        if (rec.took > limit[k]) over[k]++;
      end
      watch.snoops.delete();
    endfunction

    function void report();
      tally();
      $display("%s: %0d snoops checked: clean or absent %0d, worst %0d, %0d over %0d; dirty %0d, worst %0d, %0d over %0d; held %0d, worst %0d, %0d over %0d; %0d unanswered",
               settings.test_name, count[0] + count[1] + count[2], count[0], worst[0], over[0], BoundSnoopClean,
               count[1], worst[1], over[1], BoundSnoopDirty, count[2], worst[2], over[2], BoundSnoopHeld,
               unanswered);
      if (unanswered != 0) fail($sformatf("%0d snoops were never answered", unanswered));
      if (count[2] == 0) fail("no snoop met a held line");
      if (kind == HeldRandom) return;
      $display("%s: case reached in %0d of %0d rounds", settings.test_name, reached, rounds_run);
      if (kind inside {HeldFillAmo, HeldFillSc})
        $display("%s: %0d woken requests taken within %0d cycles of their wake checked to complete at that take under the hold",
                 settings.test_name, sc_in_window, HeldScWindow);
      if (kind != HeldLrFour)
        $display("%s: in %0d of those rounds the woken request completed before X was answered", settings.test_name,
                 done_under);
      if (kind == HeldLrFour)
        $display("%s: rounds with four held snoops by SCs done under their holds: none %0d, one %0d, two %0d, three %0d, four %0d",
                 settings.test_name, sc_under[0], sc_under[1], sc_under[2], sc_under[3], sc_under[4]);
      if (reached == 0) fail($sformatf("the case was not reached in %0d rounds", rounds_run));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // LR/SC PROGRESS AT THE LIMIT OF THE SC WINDOW
  // ---------------------------------------------------------------------------
  // The LR/SC loops against the peer, with every SC woken by its own upgrade
  // presented HeldScWindow cycles after its wake, the latest the LR/SC
  // progress promise allows. The core keeps a woken SC ahead of every other
  // request, so it is throttled until the first such SC is due. An SC due
  // beside another, or not taken for want of ready, is taken late and
  // counted apart, and at least HeldScAtLimit must be taken exactly at the
  // limit. No line may see more than three SCs fail in a row across both
  // caches.
  class held_sc_park_watch extends mkl1_observer;
    mkl1_core_op parked_sc[MaxThreads];
    bit upgraded[MaxThreads];
    longint unsigned woke[MaxThreads];
    int unsigned woken;
    int unsigned taken_at_limit;
    int unsigned taken_early;
    int unsigned taken_late;  // no other woken SC was taken in its due cycle
    int unsigned taken_late_beside;  // another woken SC was taken in its due cycle
    bit taken_cycles[longint unsigned];

    function new();
      foreach (woke[t]) woke[t] = NoCycle;
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (op.op != OpSc || outcome != OutPark) return;
      parked_sc[op.thread] = op;
      upgraded[op.thread] = 1'b0;
      woke[op.thread] = NoCycle;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      bit granted = (msg.link == LinkL2Rsp && msg.l2_rsp.op == RspComp) || (msg.link == LinkL2Dat && msg.l2_dat.beat);
      if (!granted) return;
      foreach (parked_sc[t])
      if (parked_sc[t] != null && woke[t] == NoCycle && line_of(parked_sc[t].addr) == msg.line) upgraded[t] = 1'b1;
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      if (parked_sc[thread] == null) return;
      if (!upgraded[thread]) begin
        parked_sc[thread] = null;
        return;
      end
      woke[thread] = cycle;
      woken++;
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      int unsigned t = op.thread;
      longint unsigned due;
      if (op != parked_sc[t] || woke[t] == NoCycle) return;
      due = woke[t] + HeldScWindow;
      taken_cycles[cycle] = 1'b1;
      if (cycle == due) taken_at_limit++;
      else if (cycle < due) taken_early++;
      else if (taken_cycles.exists(due)) taken_late_beside++;
      else taken_late++;
      parked_sc[t] = null;
      woke[t] = NoCycle;
    endfunction

    function longint unsigned first_due();
      longint unsigned due = NoCycle;
      foreach (woke[t]) if (woke[t] != NoCycle && woke[t] + HeldScWindow < due) due = woke[t] + HeldScWindow;
      return due;
    endfunction
  endclass

  class held_lrsc_limit_test extends lrsc_peer_loops_test;
    held_sc_park_watch sc_park;

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      sc_park = new();
      mkl1_test_registry::add_observer(sc_park);
    endfunction

    virtual function void cycle_tick(longint unsigned cycle);
      longint unsigned due = sc_park.first_due();
      settings.issue_pct = due != NoCycle && cycle + 1 < due ? 0 : 100;
    endfunction

    bit limit_reported;
    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!limit_reported) begin
        limit_reported = 1'b1;
        $display("%s: %0d SCs woken by their upgrade, %0d taken exactly %0d cycles after the wake, %0d earlier beside another, %0d later behind another taken in their cycle, %0d later with none taken in their cycle",
                 settings.test_name, sc_park.woken, sc_park.taken_at_limit, HeldScWindow, sc_park.taken_early,
                 sc_park.taken_late_beside, sc_park.taken_late);
        if (sc_park.taken_at_limit < HeldScAtLimit)
          test_error($sformatf("only %0d SCs woken by their upgrade were taken %0d cycles after the wake, at least %0d required",
                               sc_park.taken_at_limit, HeldScWindow, HeldScAtLimit));
      end
      return 1'b1;
    endfunction
  endclass

  function automatic mkl1_program make_held_snoop_test(string name);
    held_snoop_test t;
    case (name)
      "held_fill_amo": begin t = new(); t.kind = HeldFillAmo; end
      "held_fill_sc": begin t = new(); t.kind = HeldFillSc; end
      "held_fill_load_store": begin t = new(); t.kind = HeldFillLoadStore; end
      "held_lr_four": begin t = new(); t.kind = HeldLrFour; end
      "held_random": begin t = new(); t.kind = HeldRandom; end
      "held_lrsc_limit": begin held_lrsc_limit_test l = new(); return l; end
      default: return null;
    endcase
    return t;
  endfunction

  function automatic void add_held_snoop_test_names(ref string names[$]);
    names = {names, "held_fill_amo", "held_fill_sc", "held_fill_load_store", "held_lr_four", "held_random", "held_lrsc_limit"};
  endfunction
