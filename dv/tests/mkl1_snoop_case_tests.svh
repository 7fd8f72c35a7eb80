  // ---------------------------------------------------------------------------
  // SNOOP BOUND CASES
  // ---------------------------------------------------------------------------
  // Each round sets up its lines, waits 40 cycles so that no fill or LR hold
  // is left, and then has the home snoop line X on its own account at cycle
  // T, so that X's transfer c0 is T + 1. Requests of the case's threads go
  // out at chosen offsets from T, and busy threads keep the core offering
  // hits to lines of other sets from T - 10 on. The offsets are swept over a
  // grid, in four passes that shift the busy loads by a cycle or add a
  // cycle of jitter to them. Where the case has an SC, it is an SC.W in
  // the second and fourth pass. The write-backs of the dirty cases come from
  // CBO.CLEANs and from store misses whose victims are dirty. Every snoop
  // of a round is checked against its bound, and the round counts as
  // reaching the case when the port events of its traced shape are seen.
  typedef enum int {
    CaseDirtySc,  // an SC to another line of X's set beside a dirty snoop, write-back data near
    CaseDirtyAmo,  // an AMO to X itself beside a dirty snoop, another snoop behind it
    CaseDirtyWriteBack,  // a SnpShared of dirty X with write-back data of another line announced near its answer
    CaseHeldSc,  // a snoop of X as an LR of X completes, and the LR's SC of X late in the hold
    CaseHeldSet,  // snoops of three lines of one set as LRs of them complete
    CaseHeldAmo,  // as CaseHeldSet, with an AMO of another thread to X near the end of the holds
    CaseBurst,  // four snoops sent as fast as the snoop credits allow, the last a SnpShared of clean X
    CaseQueue  // four snoops a few cycles apart, X's sent while the others the credits allow are open
  } snoop_case_e;

  typedef enum int {
    CaseWarm,
    CasePrep,
    CasePrepWait,
    CaseSettle,
    CaseWait
  } snoop_case_stage_e;

  localparam int unsigned CaseSettleCycles = 40;  // longer than every hold
  localparam int unsigned CaseHeldBefore = HoldCycles + 4;  // an LR or CompAck this soon before a snoop may hold its line
  localparam int unsigned CaseHeldAfter = 2;  // an LR outcome this soon after the transfer may still have held it first
  localparam int unsigned CaseQuietCycles = 48;  // a round lasts at least this long after T
  localparam int unsigned CaseSnoopsAhead = (L2SnpCredits < 4 ? L2SnpCredits : 4) - 1;  // other snoops the credits let be open beside X's

  // Port events of one round, each with its cycle.
  class snoop_case_watch extends mkl1_observer;
    bit measuring;
    bound_snoop_rec snoops[$];
    bound_snoop_rec open_snoops[line_addr_t];
    mesi_e state[line_addr_t];

    mkl1_core_op accepted_ops[$];
    longint unsigned accepted_at[$];
    mkl1_core_op done_ops[$];
    longint unsigned done_at[$];
    bit done_success[$];  // an SC's result
    line_addr_t write_lines[$];  // WriteBack and WriteClean requests
    longint unsigned write_at[$];
    line_addr_t write_data_lines[$];  // first beats of write-back data
    longint unsigned write_data_at[$];
    line_addr_t ack_lines[$];
    longint unsigned ack_at[$];

    function void clear();
      snoops.delete();
      accepted_ops.delete();
      accepted_at.delete();
      done_ops.delete();
      done_at.delete();
      done_success.delete();
      write_lines.delete();
      write_at.delete();
      write_data_lines.delete();
      write_data_at.delete();
      ack_lines.delete();
      ack_at.delete();
    endfunction

    function mesi_e state_of(line_addr_t line);
      return state.exists(line) ? state[line] : MesiI;
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      accepted_ops.push_back(op);
      accepted_at.push_back(cycle);
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (outcome != OutComplete) return;
      done_ops.push_back(op);
      done_at.push_back(cycle);
      done_success.push_back(op.op == OpSc && !op.error && op.result == '0);
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      bound_snoop_rec rec;
      case (msg.link)
        LinkReq: begin
          if (msg.req.op inside {ReqWriteBack, ReqWriteClean}) begin
            write_lines.push_back(msg.line);
            write_at.push_back(msg.cycle);
          end
          if (msg.req.op == ReqWriteBack) state[msg.line] = MesiI;
        end
        LinkL2Dat: if (msg.l2_dat.beat == 1'b1) state[msg.line] = msg.l2_dat.grant;
        LinkL2Rsp: if (msg.l2_rsp.op == RspComp) state[msg.line] = MesiM;
        LinkSnp: begin
          if (!measuring) return;
          rec = new();
          rec.arrive = msg.cycle;
          rec.line = msg.line;
          rec.op = msg.snp.op;
          open_snoops[msg.line] = rec;
          snoops.push_back(rec);
        end
        LinkL1Rsp: begin
          if (msg.l1_rsp.op == L1RspCompAck) begin
            ack_lines.push_back(msg.line);
            ack_at.push_back(msg.cycle);
            return;
          end
          state[msg.line] = msg.l1_rsp.final_state;
          if (!open_snoops.exists(msg.line) || open_snoops[msg.line].answered) return;
          rec = open_snoops[msg.line];
          rec.answered = 1'b1;
          rec.answer = msg.cycle;
          rec.with_data = msg.l1_rsp.data_follows;
          settle(rec);
        end
        LinkL1Dat: begin
          if (msg.l1_dat.beat != 1'b0) return;
          if (msg.l1_dat.op == L1DatWrite) begin
            write_data_lines.push_back(msg.line);
            write_data_at.push_back(msg.cycle);
            return;
          end
          if (!open_snoops.exists(msg.line)) return;
          rec = open_snoops[msg.line];
          if (rec.data_seen) return;
          rec.data_seen = 1'b1;
          rec.data_start = msg.cycle;
          settle(rec);
        end
        default: ;
      endcase
    endfunction

    function void settle(bound_snoop_rec rec);
      if (!rec.answered || (rec.with_data && !rec.data_seen)) return;
      open_snoops.delete(rec.line);
      rec.settled = 1'b1;
      rec.took = int'((rec.with_data ? rec.data_start : rec.answer) - rec.arrive);
    endfunction

    function bit all_settled();
      foreach (snoops[i]) if (!snoops[i].settled) return 1'b0;
      return 1'b1;
    endfunction

    function bound_snoop_rec snoop_of(line_addr_t line);
      foreach (snoops[i]) if (snoops[i].line == line) return snoops[i];
      return null;
    endfunction

    // first acceptance of a request of a thread, kind and line in [low, high]
    function bit accepted_in(int unsigned thread, op_e kind, line_addr_t line, longint unsigned low,
                             longint unsigned high);
      foreach (accepted_ops[i])
      if (accepted_ops[i].thread == thread && accepted_ops[i].op == kind && line_of(accepted_ops[i].addr) == line &&
          accepted_at[i] >= low && accepted_at[i] <= high)
        return 1'b1;
      return 1'b0;
    endfunction

    // a completion of a request of a kind and line in [low, high], of any
    // thread when thread is MaxThreads, and successful for an SC when asked
    function bit completed_in(int unsigned thread, op_e kind, line_addr_t line, longint unsigned low,
                              longint unsigned high, bit success = 1'b0);
      foreach (done_ops[i])
      if ((thread == MaxThreads || done_ops[i].thread == thread) && done_ops[i].op == kind &&
          line_of(done_ops[i].addr) == line && done_at[i] >= low && done_at[i] <= high &&
          (!success || done_success[i]))
        return 1'b1;
      return 1'b0;
    endfunction

    function bit write_data_between(line_addr_t other_than, longint unsigned low, longint unsigned high);
      foreach (write_data_lines[i])
      if (write_data_lines[i] != other_than && write_data_at[i] >= low && write_data_at[i] < high) return 1'b1;
      return 1'b0;
    endfunction

    function bit write_between(line_addr_t other_than, longint unsigned low, longint unsigned high);
      foreach (write_lines[i])
      if (write_lines[i] != other_than && write_at[i] >= low && write_at[i] <= high) return 1'b1;
      return 1'b0;
    endfunction

    // An LR outcome up to CaseHeldAfter cycles after the transfer is taken as
    // holding the line, so that the held bound is never applied too tightly.
    function bit held(bound_snoop_rec rec);
      longint unsigned low = rec.arrive > CaseHeldBefore ? rec.arrive - CaseHeldBefore : 0;
      if (completed_in(MaxThreads, OpLr, rec.line, low, rec.arrive + CaseHeldAfter)) return 1'b1;
      foreach (ack_lines[i]) if (ack_lines[i] == rec.line && ack_at[i] >= low && ack_at[i] <= rec.arrive) return 1'b1;
      return 1'b0;
    endfunction

    function int unsigned limit_of(bound_snoop_rec rec);
      if (held(rec)) return BoundSnoopHeld;
      return rec.with_data ? BoundSnoopDirty : BoundSnoopClean;
    endfunction

    function string class_of(bound_snoop_rec rec);
      if (held(rec)) return "held";
      return rec.with_data ? "dirty" : "clean or absent";
    endfunction
  endclass

  // Rounds of requests released around a chosen cycle T, with snoops the
  // home sends on its own at chosen cycles. A round waits for the requests
  // it names.
  virtual class snoop_round_program extends bound_program;
    longint unsigned fire_at;  // T
    mkl1_core_op wait_ops[$];
    line_addr_t recall_lines[$];
    bit recall_shared[$];
    longint unsigned recall_at[$];
    int unsigned recalls_given;

    virtual function bit next_recall(longint unsigned cycle, output line_addr_t line, output bit shared);
      line = '0;
      shared = 1'b0;
      if (recall_lines.size() == 0 || cycle < recall_at[0]) return 1'b0;
      line = recall_lines.pop_front();
      shared = recall_shared.pop_front();
      void'(recall_at.pop_front());
      return 1'b1;
    endfunction

    function void recall(paddr_t addr, bit shared, longint unsigned at);
      int i = recall_at.size();
      while (i > 0 && recall_at[i-1] > at) i--;
      recall_lines.insert(i, line_of(addr));
      recall_shared.insert(i, shared);
      recall_at.insert(i, at);
      recalls_given++;
    endfunction

    function bit ops_done();
      foreach (wait_ops[i]) if (!wait_ops[i].completed) return 1'b0;
      return 1'b1;
    endfunction

    function void wait_for(mkl1_core_op op);
      wait_ops.push_back(op);
    endfunction

    function longint unsigned at(int offset);
      return longint'(fire_at) + offset;
    endfunction
  endclass

  class snoop_case_test extends snoop_round_program;
    snoop_case_e kind;
    snoop_case_watch events;
    snoop_case_stage_e stage;
    longint unsigned stage_until;
    longint unsigned round_start;
    int unsigned round;
    int unsigned passes = 4;
    bit trace;
    // the sweep: one entry per round
    int first_offset[$];
    int second_offset[$];
    int round_pass[$];
    bit from_miss[$];  // the write-back comes from a store miss into a full set, not from a CBO

    // lines
    int unsigned x_set = 21;
    paddr_t x;
    paddr_t set_lines[$];  // other lines of X's set
    paddr_t far_lines[$];  // lines of other sets
    int unsigned busy[$];
    paddr_t busy_lines[MaxThreads];

    // figures
    int unsigned reached;
    int unsigned reached_part[2];
    int unsigned over;
    int unsigned target_over;
    int unsigned target_worst;
    int unsigned target_count;
    int unsigned unanswered;
    string first_over;

    virtual function void configure();
      settings.max_cycles = 400_000;
      if (threads < 8) fail("this test needs eight threads");
      trace = $test$plusargs("snoop_case_trace");
      events = new();
      mkl1_test_registry::add_observer(events);
      x = word_address(17100, x_set % sets);  // the highest line address, so that the home sends X's snoop last of a cycle's
      for (int i = 1; i <= 3; i++) set_lines.push_back(word_address(17000 + i, x_set % sets));
      for (int i = 0; i < 4; i++) far_lines.push_back(word_address(17010 + i, (x_set + 12 + 7 * i) % sets));
      for (int t = 0; t < MaxThreads; t++) busy_lines[t] = word_address(17020 + t, (x_set + 3 + 5 * t) % sets);
      busy = {1, 3};
      build_sweep();
      stage = CaseWarm;
    endfunction

    function void sweep(int first_low, int first_high, int second_low, int second_high, bit miss = 1'b0,
                        int unsigned sweep_passes = 0);
      if (sweep_passes == 0) sweep_passes = passes;
      for (int p = 0; p < sweep_passes; p++)
      for (int a = first_low; a <= first_high; a++)
      for (int b = second_low; b <= second_high; b++) begin
        first_offset.push_back(a);
        second_offset.push_back(b);
        round_pass.push_back(p);
        from_miss.push_back(miss);
      end
    endfunction

    // Offsets are release cycles relative to T. A request released at T + k
    // is taken at c0 + k at the earliest.
    function void build_sweep();
      case (kind)
        CaseDirtySc: begin
          sweep(1, 7, -14, -2);  // SC of Y, CBO.CLEAN of a line of another set or of X's set
          sweep(1, 7, -12, 5, 1'b1);  // SC of Y, store miss whose victim is dirty, a third busy thread in two passes
        end
        CaseDirtyAmo: sweep(1, 7, 1, 8);  // AMO of X, recall of a far line
        CaseDirtyWriteBack: begin
          sweep(-14, 2, -14, 2, 1'b0, 2);  // CBO.CLEANs of two far lines
          sweep(-12, 2, 0, 0, 1'b1);  // store miss whose victim is dirty, a third busy thread in two passes
        end
        CaseHeldSc: sweep(-6, -1, 10, 21);  // LR of X, its SC that many cycles later
        CaseHeldSet: sweep(-6, -1, 0, 11);  // LRs of the three lines; spacing of the recalls and the late snoop
        CaseHeldAmo: sweep(-6, -1, 11, 20);  // LRs, the AMO of X that many cycles later
        CaseBurst: sweep(-8, 1, 0, 1);  // start of the busy loads, kinds of the first three snoops
        default: sweep(0, 8, 0, 5);  // gaps between the recalls (base 3 digits), dirty lines ahead
      endcase
    endfunction

    function void make_dirty(int unsigned t, paddr_t addr);
      wait_for(give(t, OpStore, addr + paddr_t'(8 * rng.below(WordsPerLine)), now));
    endfunction

    function void make_present(int unsigned t, paddr_t addr);
      if (events.state_of(line_of(addr)) == MesiI) wait_for(give(t, OpLoad, addr, now));
    endfunction

    function void fence(int unsigned t);
      wait_for(give(t, OpFence, '0, now));
    endfunction

    virtual function void step();
      case (stage)
        CaseWarm: begin
          foreach (busy[i]) wait_for(give(busy[i], OpLoad, busy_lines[busy[i]], now));
          wait_for(give(5, OpLoad, busy_lines[5], now));
          stage = CasePrep;
        end
        CasePrep: begin
          if (!ops_done()) return;
          if (round >= first_offset.size()) begin
            report();
            finished = 1'b1;
            return;
          end
          wait_ops.delete();
          prepare();
          stage = CasePrepWait;
        end
        CasePrepWait: begin
          if (!ops_done()) return;
          stage_until = now + CaseSettleCycles;
          stage = CaseSettle;
        end
        CaseSettle: begin
          if (now < stage_until) return;
          fire();
          stage = CaseWait;
        end
        CaseWait: begin
          if (!ops_done() || recall_lines.size() != 0 || now < fire_at + CaseQuietCycles ||
              events.snoops.size() < recalls_given || !events.all_settled()) begin
            if (now > round_start + BoundRoundLimit)
              $fatal(1, "[cycle %0d] watchdog: round %0d of %s started at %0d did not finish, %0d of %0d snoops sent (test %s seed %0d);%s",
                     now, round, kind.name(), round_start, events.snoops.size(), recalls_given,
                     settings.test_name, settings.seed, watch.parked_image(now));
            return;
          end
          events.measuring = 1'b0;
          evaluate();
          round++;
          stage = CasePrep;
        end
        default: ;
      endcase
    endfunction

    // Nine lines of one set take turns as the round's store miss. The
    // others are made dirty first, so that the miss has a dirty victim, and
    // the turn's line is invalidated unless a miss already took it out.
    function paddr_t miss_target();
      return word_address(17200 + round % 9, (x_set + 30) % sets);
    endfunction

    function void fill_miss_set();
      wait_for(give(4, OpCboInval, miss_target(), now));
      for (int i = 0; i < 9; i++) if (i != round % 9) make_dirty(4, word_address(17200 + i, (x_set + 30) % sets));
    endfunction

    // Line states for the round.
    function void prepare();
      if (from_miss[round]) fill_miss_set();
      case (kind)
        CaseDirtySc: begin
          make_dirty(0, x);
          make_dirty(2, set_lines[0]);
          make_dirty(4, far_lines[0]);
          make_dirty(4, set_lines[1]);
          fence(0);
          fence(2);
          fence(4);
          wait_for(give(2, OpLr, set_lines[0] + paddr_t'(4 * (pass() % 2)), now, pass() % 2 == 1 ? SizeWord : SizeDouble));
        end
        CaseDirtyAmo: begin
          make_dirty(0, x);
          fence(0);
          make_present(4, far_lines[1]);
        end
        CaseDirtyWriteBack: begin
          make_dirty(0, x);
          make_dirty(4, far_lines[0]);
          make_dirty(2, far_lines[2]);
          fence(0);
          fence(2);
          fence(4);
        end
        CaseHeldSc: begin
          make_dirty(0, x);
          fence(0);
        end
        CaseHeldSet, CaseHeldAmo: begin
          make_present(4, far_lines[1]);
          make_dirty(0, x);
          make_dirty(0, set_lines[0]);
          make_dirty(0, set_lines[1]);
          fence(0);
        end
        CaseBurst: begin
          make_present(0, x);
          foreach (far_lines[i]) if (i < 3) make_present(0, far_lines[i]);
        end
        default: begin
          bit dirty_first = second_offset[round] % 2 == 1;
          make_present(0, x);
          for (int i = 0; i < 3; i++) begin
            if (dirty_first && i < 2) make_dirty(0, far_lines[i]);
            else make_present(0, far_lines[i]);
          end
          fence(0);
        end
      endcase
    endfunction

    // The round's snoops and requests around T.
    function void fire();
      int a = first_offset[round];
      int b = second_offset[round];
      int busy_start = -10;
      longint unsigned t_at;
      round_start = now;
      fire_at = now + 24;
      t_at = fire_at;
      events.clear();
      events.measuring = 1'b1;
      recalls_given = 0;
      wait_ops.delete();

      if (kind == CaseBurst) busy_start = a;
      give_busy(busy_start);

      case (kind)
        CaseDirtySc: begin
          recall(x, 1'b0, t_at);
          wait_for(give(2, OpSc, set_lines[0] + paddr_t'(4 * (pass() % 2)), at(a), pass() % 2 == 1 ? SizeWord : SizeDouble));
          if (from_miss[round]) wait_for(give(4, OpStore, miss_target(), at(b)));
          else wait_for(give(4, OpCboClean, pass() >= 2 ? set_lines[1] : far_lines[0], at(b)));
        end
        CaseDirtyAmo: begin
          recall(x, round % 2 == 1, t_at);
          wait_for(give(2, OpAmo, x + 8, at(a), SizeDouble, AmoAdd));
          recall(far_lines[1], 1'b0, at(b));
        end
        CaseDirtyWriteBack: begin
          recall(x, 1'b1, t_at);
          if (from_miss[round]) begin
            wait_for(give(4, OpStore, miss_target(), at(a)));
          end else begin
            wait_for(give(4, OpCboClean, far_lines[0], at(a)));
            wait_for(give(2, OpCboClean, far_lines[2], at(b)));
          end
        end
        CaseHeldSc: begin
          recall(x, round % 2 == 1, t_at);
          wait_for(give(7, OpLr, x + paddr_t'(4 * (pass() % 2)), at(a), pass() % 2 == 1 ? SizeWord : SizeDouble));
          wait_for(give(7, OpSc, x + paddr_t'(4 * (pass() % 2)), at(a + b), pass() % 2 == 1 ? SizeWord : SizeDouble));
        end
        CaseHeldSet, CaseHeldAmo: begin
          int spacing = kind == CaseHeldSet ? b % 3 - 1 : 0;  // -1: with X's, which goes last
          recall(x, 1'b1, t_at);
          recall(set_lines[0], 1'b0, at(spacing < 0 ? 0 : 1 + spacing));
          recall(set_lines[1], 1'b0, at(spacing < 0 ? 0 : 1 + 2 * spacing));
          wait_for(give(7, OpLr, x, at(a)));
          wait_for(give(6, OpLr, set_lines[0], at(a + int'(rng.below(2)))));
          wait_for(give(5, OpLr, set_lines[1], at(a + int'(rng.below(2)))));
          if (kind == CaseHeldAmo) wait_for(give(2, OpAmo, x + 16, at(a + b), SizeDouble, AmoAdd));
          if (kind == CaseHeldSet) recall(far_lines[1], 1'b1, at(10 + 2 * (b / 3) + pass() % 2));
        end
        CaseBurst: begin
          for (int i = 0; i < 3; i++) recall(far_lines[i], b == 0 || i == 1, at(-3));
          recall(x, 1'b1, at(-3));
        end
        default: begin
          int gap[3];
          int when = -6;
          gap[0] = a % 3;
          gap[1] = (a / 3) % 3;
          gap[2] = (b / 2) % 3;
          for (int i = 0; i < 3; i++) begin
            recall(far_lines[i], i == 2, at(when));
            when += gap[i];
          end
          recall(x, 1'b1, at(when));
        end
      endcase
    endfunction

    // A load of each busy thread every cycle from T + start to T + 20, or
    // T + 30 where the line is held, so that the core offers a request in
    // every cycle. Two threads are enough, because each may have three
    // requests in flight. Where a line is held every other request is an
    // AMO in the last two passes, so that write halves fill the side unit's
    // queue. Thread 5 joins in the last two passes of a store miss, which
    // shifts the core's round robin against the case's own requests.
    function int pass();
      return round_pass[round];
    endfunction

    function void give_busy(int start);
      int pass = this.pass();
      int last = kind inside {CaseHeldSc, CaseHeldSet, CaseHeldAmo} ? 30 : 20;
      int unsigned threads_now[$] = busy;
      if (from_miss[round] && pass >= 2) threads_now.push_back(5);
      foreach (threads_now[i]) begin
        int unsigned t = threads_now[i];
        for (int k = start + i - pass % 2; k <= last; k++) begin
          int jitter = pass < 2 ? 0 : int'(rng.below(2));
          op_e busy_op = kind inside {CaseHeldSc, CaseHeldSet, CaseHeldAmo} && pass >= 2 && k % 2 == 0 ? OpAmo : OpLoad;
          void'(give(t, busy_op, busy_lines[t] + paddr_t'(8 * rng.below(WordsPerLine)), at(k + jitter)));
        end
      end
    endfunction

    function string case_image(int unsigned index);
      return $sformatf("round %0d (offsets %0d and %0d)", index, first_offset[index], second_offset[index]);
    endfunction

    // Checks every snoop of the round and tells whether it reached the case.
    function void evaluate();
      bound_snoop_rec target = events.snoop_of(line_of(x));
      bit part[2];
      foreach (events.snoops[i]) begin
        bound_snoop_rec rec = events.snoops[i];
        int unsigned limit;
        if (!rec.settled) begin
          unanswered++;
          fail($sformatf("%s: %s of line %011h transferred at cycle %0d was never answered", case_image(round),
                         rec.op.name(), rec.line, rec.arrive));
          continue;
        end
        limit = events.limit_of(rec);
        if (rec.took > limit) begin
          string text = $sformatf("%s of %s line %011h transferred at cycle %0d: %s at cycle %0d, %0d cycles (limit %0d)",
                                  rec.op.name(), events.class_of(rec), rec.line, rec.arrive,
                                  rec.with_data ? "first data beat" : "SnpResp",
                                  rec.with_data ? rec.data_start : rec.answer, rec.took, limit);
          over++;
          if (first_over == "") first_over = $sformatf("seed %0d %s: %s", settings.seed, case_image(round), text);
          fail($sformatf("%s: %s", case_image(round), text));
        end
      end
      if (target == null || !target.settled) return;
      if (trace) trace_round(target);
      target_count++;
      if (target.took > target_worst) target_worst = target.took;
      if (target.took > events.limit_of(target)) target_over++;
      shape(target, part);
      if (part[0]) reached_part[0]++;
      if (part[1]) reached_part[1]++;
      if (part[0] && part[1]) begin
        reached++;
        $display("%s: %s reaches the case: X transferred at cycle %0d, %s at cycle %0d, %0d cycles (limit %0d)",
                 settings.test_name, case_image(round), target.arrive,
                 target.with_data ? "first data beat" : "SnpResp",
                 target.with_data ? target.data_start : target.answer, target.took, events.limit_of(target));
      end
    endfunction

    // With +snoop_case_trace each round prints its events relative to c0.
    function void trace_round(bound_snoop_rec target);
      longint c0 = longint'(target.arrive);
      string text = $sformatf("%s: X %s answer %0d data %0d;", case_image(round), target.op.name(),
                              longint'(target.answer) - c0, target.with_data ? longint'(target.data_start) - c0 : -1);
      foreach (events.snoops[i])
      if (events.snoops[i] != target)
        text = {text, $sformatf(" snoop %011h at %0d answer %0d took %0d;", events.snoops[i].line,
                                longint'(events.snoops[i].arrive) - c0, longint'(events.snoops[i].answer) - c0,
                                events.snoops[i].took)};
      foreach (events.accepted_ops[i])
      if (events.accepted_ops[i].op != OpLoad && longint'(events.accepted_at[i]) >= c0 - 8)
        text = {text, $sformatf(" t%0d %s %011h taken %0d;", events.accepted_ops[i].thread,
                                events.accepted_ops[i].op.name(), line_of(events.accepted_ops[i].addr),
                                longint'(events.accepted_at[i]) - c0)};
      foreach (events.done_ops[i])
      if (events.done_ops[i].op inside {OpLr, OpSc, OpAmo})
        text = {text, $sformatf(" t%0d %s done %0d;", events.done_ops[i].thread, events.done_ops[i].op.name(),
                                longint'(events.done_at[i]) - c0)};
      foreach (events.write_lines[i])
        text = {text, $sformatf(" write %011h at %0d;", events.write_lines[i], longint'(events.write_at[i]) - c0)};
      foreach (events.write_data_lines[i])
        text = {text, $sformatf(" write data %011h at %0d;", events.write_data_lines[i],
                                longint'(events.write_data_at[i]) - c0)};
      $display("%s", text);
    endfunction

    // The two parts of the traced shape that the ports show.
    function void shape(bound_snoop_rec target, output bit part[2]);
      longint unsigned c0 = target.arrive;
      longint unsigned first = target.with_data ? target.data_start : target.answer;
      line_addr_t xl = line_of(x);
      part[0] = 1'b0;
      part[1] = 1'b0;
      case (kind)
        CaseDirtySc: begin
          part[0] = target.with_data && events.accepted_in(2, OpSc, line_of(set_lines[0]), c0 + 1, c0 + 6);
          part[1] = events.write_data_between(xl, c0, first);
        end
        CaseDirtyAmo: begin
          part[0] = target.with_data && events.accepted_in(2, OpAmo, xl, c0 + 1, c0 + 6);
          begin
            bound_snoop_rec other = events.snoop_of(line_of(far_lines[1]));
            part[1] = other != null && other.arrive > c0 && other.arrive <= c0 + 9;
          end
        end
        CaseDirtyWriteBack: begin
          part[0] = target.with_data && target.op == SnpShared;
          part[1] = events.write_data_between(xl, c0, first) && events.write_between(xl, c0, target.answer);
        end
        CaseHeldSc: begin
          part[0] = target.with_data && events.completed_in(7, OpLr, xl, c0 > 4 ? c0 - 4 : 0, c0 + 1);
          part[1] = events.completed_in(7, OpSc, xl, c0 + 8, c0 + 18, 1'b1);
        end
        CaseHeldSet, CaseHeldAmo: begin
          part[0] = target.with_data && events.completed_in(7, OpLr, xl, c0 > 4 ? c0 - 4 : 0, c0 + 1);
          foreach (events.snoops[i]) begin
            bound_snoop_rec rec = events.snoops[i];
            if (rec.line != xl && rec.arrive <= c0 + 3 && events.held(rec)) part[1] = 1'b1;
          end
          if (kind == CaseHeldAmo)
            part[1] = part[1] && events.accepted_in(2, OpAmo, xl, c0 + 13, c0 + 19);
        end
        CaseBurst: begin
          int unsigned ahead = 0;
          part[0] = !target.with_data && target.op == SnpShared;
          foreach (events.snoops[i]) if (events.snoops[i].line != xl && events.snoops[i].arrive + 3 >= c0 &&
                                         events.snoops[i].arrive < c0)
            ahead++;
          part[1] = ahead >= CaseSnoopsAhead;
        end
        default: begin
          int unsigned open = 0;
          part[0] = !target.with_data;
          foreach (events.snoops[i]) begin
            bound_snoop_rec rec = events.snoops[i];
            if (rec.line != xl && rec.arrive <= c0 && rec.answer > c0) open++;
          end
          part[1] = open >= CaseSnoopsAhead;
        end
      endcase
    endfunction

    function string part_names();
      case (kind)
        CaseDirtySc: return "SC of another line of the set taken 1 to 6 cycles after the transfer, write-back data ahead of X's";
        CaseDirtyAmo: return "AMO of X taken 1 to 6 cycles after the transfer, another snoop transferred 1 to 9 cycles after";
        CaseDirtyWriteBack: return "SnpShared answered with data, write-back announced by the SnpResp and its data ahead of X's";
        CaseHeldSc: return "LR of X done 4 cycles before to 1 after the transfer, its SC done 8 to 18 after";
        CaseHeldSet: return "LR of X done 4 cycles before to 1 after the transfer, another held line of the set snooped";
        CaseHeldAmo: return "LR of X done near the transfer, another held line snooped and an AMO of X taken 13 to 19 after";
        CaseBurst: return $sformatf("SnpShared of clean X answered without data, %0d snoops in the three cycles before",
                                    CaseSnoopsAhead);
        default: return $sformatf("X answered without data, %0d other snoops open at its transfer", CaseSnoopsAhead);
      endcase
    endfunction

    function void report();
      $display("%s: %0d rounds, X's snoop settled in %0d, worst %0d cycles, %0d over the bound; %0d snoops over their bound in all, %0d unanswered",
               settings.test_name, first_offset.size(), target_count, target_worst, target_over, over, unanswered);
      $display("%s: case reached in %0d rounds (%s: %0d and %0d rounds)", settings.test_name, reached, part_names(),
               reached_part[0], reached_part[1]);
      if (first_over != "") $display("%s: first over the bound: %s", settings.test_name, first_over);
      if (reached == 0) fail($sformatf("the case was not reached in %0d rounds", first_offset.size()));
    endfunction
  endclass

  function automatic mkl1_program make_snoop_case_test(string name);
    snoop_case_test t;
    case (name)
      "snoop_dirty_sc": begin t = new(); t.kind = CaseDirtySc; end
      "snoop_dirty_amo": begin t = new(); t.kind = CaseDirtyAmo; end
      "snoop_dirty_writeback": begin t = new(); t.kind = CaseDirtyWriteBack; end
      "snoop_held_sc": begin t = new(); t.kind = CaseHeldSc; end
      "snoop_held_set": begin t = new(); t.kind = CaseHeldSet; end
      "snoop_held_amo": begin t = new(); t.kind = CaseHeldAmo; end
      "snoop_burst": begin t = new(); t.kind = CaseBurst; end
      "snoop_queue": begin t = new(); t.kind = CaseQueue; end
      default: return null;
    endcase
    return t;
  endfunction

  function automatic void add_snoop_case_test_names(ref string names[$]);
    names = {names, "snoop_dirty_sc", "snoop_dirty_amo", "snoop_dirty_writeback", "snoop_held_sc", "snoop_held_set",
             "snoop_held_amo", "snoop_burst", "snoop_queue"};
  endfunction
