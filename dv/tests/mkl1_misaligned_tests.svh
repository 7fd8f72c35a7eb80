  // ---------------------------------------------------------------------------
  // MISALIGNED LR AND SC
  // ---------------------------------------------------------------------------
  // A misaligned LR completes with the error flag and has no other effect,
  // so it starts no LR hold. Each round takes fresh lines and a set of its
  // own, and thread 1 sends a misaligned LR (LR.D at offset 0x21 or LR.W at
  // 0x1f) while something else acts on a line of that set:
  // - misaligned_lr_snoop_own: the peer's read or write snoops the LR's own
  //   clean line X;
  // - misaligned_lr_snoop_other: the LR names line Y, absent here, and the
  //   peer snoops clean line Z, the only line of the set;
  // - misaligned_lr_clean_own and misaligned_lr_clean_other: the same two
  //   shapes with X or Z dirty and a CBO.CLEAN or CBO.INVAL of it from
  //   thread 7 instead of the snoop.
  // The snoop must be answered within the clean bound, and the CBO's
  // write-back must leave within the eviction read's bound and the link
  // margin that the eviction lockout test allows. The LR's timing
  // is swept around the snoop or CBO, and a round counts as reaching the
  // shape when the snoop was transferred, or the CBO taken, from the LR's
  // outcome to ShapeWindow cycles after it, while a hold would still run.
  localparam int unsigned ShapeWindow = 12;
  localparam int unsigned ShapeMinimum = 4;  // rounds that must reach the shape

  typedef enum int {
    MisPrep,
    MisSettle,
    MisWait,
    MisGap
  } misaligned_stage_e;

  class misaligned_lr_test extends bound_program;
    bit own_line;  // the LR names the line acted on
    bit use_cbo;  // a CBO of the line instead of a snoop
    bit plain_load;  // +misaligned_load: a misaligned load in place of the LR, which no rule lets hold a line
    int signed lr_first = -14;  // LR release against the snoop or CBO
    int signed lr_last = 1;
    int unsigned round;
    int unsigned rounds;
    misaligned_stage_e stage;
    longint unsigned stage_until;
    longint unsigned round_start;

    paddr_t target;  // X or Z
    paddr_t lr_line;  // X or Y
    mkl1_core_op wait_ops[$];
    mkl1_core_op lr;
    mkl1_core_op cbo;
    mkl1_peer_op snoop_op;
    int unsigned snoop_index;
    bit expect_snoop;  // the home snoops a peer read only of an E or M line

    int unsigned reached;
    int unsigned late_writes;
    int unsigned worst_write;
    int unsigned worst_snoop;

    virtual function void configure();
      settings.max_cycles = 300_000;
      if (threads < 8) fail("this test needs eight threads");
      plain_load = $test$plusargs("misaligned_load");
      rounds = (lr_last - lr_first + 1) * 4;
      if (rounds > sets) rounds = sets;
      stage = MisPrep;
      watch.measuring = 1'b1;
      watch.context_text = own_line ? " after a misaligned LR of the line" :
          " after a misaligned LR of another line of its set";
    endfunction

    // Round r sweeps the LR's offset fastest, then its size, then the kind
    // of snoop or CBO.
    function int signed lr_offset();
      return lr_first + int'(round % (lr_last - lr_first + 1));
    endfunction

    function bit word_lr();
      return (round / (lr_last - lr_first + 1)) % 2 == 1;
    endfunction

    function bit second_kind();
      return (round / (2 * (lr_last - lr_first + 1))) % 2 == 1;
    endfunction

    function string round_image();
      string what;
      if (use_cbo) what = second_kind() ? "CBO.INVAL" : "CBO.CLEAN";
      else what = second_kind() ? "peer read" : "peer write";
      return $sformatf("round %0d (%s at %012h, %s of %012h, LR %0d cycles from it)", round,
                       word_lr() ? "LR.W" : "LR.D", lr.addr, what, target, lr_offset());
    endfunction

    function bit ops_done();
      foreach (wait_ops[i]) if (!wait_ops[i].completed) return 1'b0;
      return 1'b1;
    endfunction

    virtual function void step();
      case (stage)
        MisPrep: begin
          int unsigned set = round % sets;
          if (round >= rounds) begin
            report();
            finished = 1'b1;
            return;
          end
          target = word_address(16000 + round, set);
          lr_line = own_line ? target : word_address(17000 + round, set);
          wait_ops.delete();
          if (use_cbo) begin
            wait_ops.push_back(give(0, OpStore, target, now));
            wait_ops.push_back(give(0, OpFence, '0, now));
          end else begin
            wait_ops.push_back(give(0, OpLoad, target, now));
          end
          stage = MisSettle;
          stage_until = 0;
        end
        MisSettle: begin
          if (!ops_done()) return;
          if (stage_until == 0) stage_until = now + 40;
          if (now < stage_until) return;
          fire();
          stage = MisWait;
        end
        MisWait: begin
          if (!ops_done() || peer_queued.size() != 0 || (!use_cbo && snoop_op.cycle == 0) ||
              (expect_snoop && watch.snoops.size() > snoop_index && !watch.snoops[snoop_index].settled) ||
              (expect_snoop && watch.snoops.size() <= snoop_index)) begin
            if (now > round_start + BoundRoundLimit)
              $fatal(1, "[cycle %0d] watchdog: %s started at %0d did not finish, requests %s, peer operation %s, snoop %s (test %s seed %0d);%s",
                     now, round_image(), round_start, ops_done() ? "done" : "open",
                     use_cbo || snoop_op.cycle != 0 ? "done" : "open",
                     !expect_snoop ? "none" : (watch.snoops.size() <= snoop_index ? "not seen" : "not answered"),
                     settings.test_name, settings.seed, watch.parked_image(now));
            return;
          end
          measure();
          stage = MisGap;
          stage_until = now + 8;
        end
        MisGap: begin
          if (now < stage_until) return;
          round++;
          stage = MisPrep;
        end
        default: ;
      endcase
    endfunction

    function void fire();
      longint unsigned start = now + 16;
      paddr_t lr_addr = lr_line | (word_lr() ? paddr_t'('h1f) : paddr_t'('h21));
      round_start = now;
      wait_ops.delete();
      lr = give(1, plain_load ? OpLoad : OpLr, lr_addr, longint'(start) + lr_offset(), word_lr() ? SizeWord : SizeDouble);
      wait_ops.push_back(lr);
      if (use_cbo) begin
        cbo = give(7, second_kind() ? OpCboInval : OpCboClean, target, start);
        wait_ops.push_back(cbo);
        wait_ops.push_back(give(7, OpFence, '0, start));
        wait_ops.push_back(give(0, OpLoad, target, start + 40));
      end else begin
        expect_snoop = !second_kind() || watch.state_of(line_of(target)) inside {MesiE, MesiM};
        watch.watched.delete();
        watch.watched[line_of(target)] = 1'b1;
        snoop_index = watch.snoops.size();
        snoop_op = give_peer(second_kind() ? PeerRead : PeerWrite, target, start);
      end
    endfunction

    function void measure();
      int signed gap;
      if (!lr.error) fail($sformatf("%s: the misaligned LR completed without the error flag", round_image()));
      if (use_cbo) begin
        l2_req_op_e op;
        longint unsigned write = watch.write_after(line_of(target), cbo.accept_cycle, op);
        int unsigned took;
        gap = int'(longint'(cbo.accept_cycle) - longint'(lr.complete_cycle));
        if (write == NoCycle) begin
          fail($sformatf("%s: no write-back of the dirty line followed the CBO taken at %0d", round_image(),
                         cbo.accept_cycle));
          return;
        end
        took = int'(write - cbo.accept_cycle);
        if (took > worst_write) worst_write = took;
        if (took > BoundEvictRead + BoundEvictLink) begin
          late_writes++;
          fail($sformatf("%s: %s sent at cycle %0d, %0d cycles after the CBO was taken at %0d (limit %0d); the LR completed at %0d",
                         round_image(), op.name(), write, took, cbo.accept_cycle, BoundEvictRead + BoundEvictLink,
                         lr.complete_cycle));
        end
      end else if (!expect_snoop) begin
        $display("%s: %s, no snoop, because the line was granted shared", settings.test_name, round_image());
        return;
      end else begin
        bound_snoop_rec rec = watch.snoops[snoop_index];
        gap = int'(longint'(rec.arrive) - longint'(lr.complete_cycle));
        if (rec.took > worst_snoop) worst_snoop = rec.took;
        if (rec.held || rec.with_data)
          fail($sformatf("%s: the snoop counted as %s, not as one of a clean line", round_image(), rec.held ? "held" : "dirty"));
      end
      if (gap >= 0 && gap <= ShapeWindow) reached++;
      if (use_cbo)
        $display("%s: %s, CBO taken %0d cycles after the LR's outcome at %0d", settings.test_name, round_image(),
                 gap, lr.complete_cycle);
      else
        $display("%s: %s, snoop transferred %0d cycles after the LR's outcome at %0d, answered in %0d cycles",
                 settings.test_name, round_image(), gap, lr.complete_cycle, watch.snoops[snoop_index].took);
    endfunction

    function void report();
      if (use_cbo)
        $display("%s: %0d rounds, %0d with the CBO taken 0 to %0d cycles after the misaligned LR's outcome (at least %0d); write-back at worst %0d cycles after the CBO (limit %0d), %0d late",
                 settings.test_name, rounds, reached, ShapeWindow, ShapeMinimum, worst_write,
                 BoundEvictRead + BoundEvictLink, late_writes);
      else
        $display("%s: %0d rounds, %0d with the snoop transferred 0 to %0d cycles after the misaligned LR's outcome (at least %0d); clean snoops answered in at worst %0d cycles (limit %0d)",
                 settings.test_name, rounds, reached, ShapeWindow, ShapeMinimum, worst_snoop, BoundSnoopClean);
      if (reached < ShapeMinimum)
        fail($sformatf("only %0d rounds reached the shape, fewer than %0d", reached, ShapeMinimum));
    endfunction
  endclass

  // A misaligned SC.W of thread 3 completes with the error flag at once,
  // while stores of the same thread to other lines drain from its store
  // buffer. Thread 3 first takes a reservation with an LR, on the stored
  // line W in the first pass, where its own store leaves it, and on R, the
  // SC's line, in the second. In the first 2 * OwnedRounds rounds of a pass
  // W and ExtraStores more lines are M here, thread 3 stores a full word
  // (then a byte, whose merge reads the word first) to each, and the SC is
  // released 0 to OwnedRounds - 1 cycles after the store to W. In the rest
  // the peer reads W first, so W is shared and the store drains after its
  // upgrade, and the SC is released UpgradeFirst to UpgradeLast cycles after
  // the store. The misaligned SC (offset 0x2d of R) ends the reservation,
  // so an aligned SC.W of the reserved line, 20 cycles later, must fail.
  // Thread 5 reads W after a FENCE of thread 3, and the checker checks
  // every value.
  localparam int unsigned OwnedRounds = 16;
  localparam int unsigned ExtraStores = 5;
  localparam int unsigned UpgradeFirst = 16;
  localparam int unsigned UpgradeLast = 50;

  class misaligned_sc_drain_test extends bound_program;
    int unsigned round;
    int unsigned rounds;
    int unsigned pass_rounds;
    int unsigned follow = 20;  // cycles from the misaligned SC to the aligned one
    misaligned_stage_e stage;
    longint unsigned round_start;
    mkl1_core_op wait_ops[$];
    mkl1_core_op store_op;
    mkl1_core_op last_store;
    mkl1_core_op bad_sc;
    mkl1_core_op good_sc;
    paddr_t other;
    paddr_t written;
    paddr_t extra[$];  // more owned lines of thread 3, whose drains follow W's
    int unsigned near_store;
    int unsigned near_grant;

    virtual function void configure();
      settings.max_cycles = 300_000;
      if (threads < 6) fail("this test needs six threads");
      pass_rounds = 2 * OwnedRounds + UpgradeLast - UpgradeFirst + 1;
      rounds = 2 * pass_rounds;
      stage = MisPrep;
    endfunction

    function int unsigned position();
      return round % pass_rounds;
    endfunction

    // the second pass reserves R, the SC's line, instead of W
    function bit reserve_other();
      return round >= pass_rounds;
    endfunction

    function bit owned();
      return position() < 2 * OwnedRounds;
    endfunction

    function bit byte_store();
      return position() >= OwnedRounds && position() < 2 * OwnedRounds;
    endfunction

    function int unsigned sc_delay();
      return owned() ? position() % OwnedRounds : UpgradeFirst + position() - 2 * OwnedRounds;
    endfunction

    function string round_image();
      return $sformatf("round %0d (%s reserved, %s store to %s line W %012h, misaligned SC.W at %012h released %0d cycles later)",
                       round, reserve_other() ? "R" : "W", byte_store() ? "byte" : "double", owned() ? "owned" : "shared",
                       written, other | 'h2d, sc_delay());
    endfunction

    function bit ops_done();
      foreach (wait_ops[i]) if (!wait_ops[i].completed) return 1'b0;
      return 1'b1;
    endfunction

    virtual function void step();
      case (stage)
        MisPrep: begin
          if (round >= rounds) begin
            $display("%s: %0d rounds; with W owned, %0d SCs taken 1 to 6 cycles after the last store; with W shared, %0d SCs taken 0 to 8 cycles after W's upgrade",
                     settings.test_name, rounds, near_store, near_grant);
            if (near_store == 0 || near_grant == 0) fail("the SC was never taken close to the store or to W's upgrade");
            finished = 1'b1;
            return;
          end
          other = word_address(18000 + round, (round * 3) % sets);
          written = word_address(19000 + round, (round * 3 + 1) % sets);
          wait_ops.delete();
          extra.delete();
          if (owned()) for (int i = 0; i < ExtraStores; i++) extra.push_back(word_address(20000 + round * 8 + i, (round * 3 + 2 + i) % sets));
          foreach (extra[i]) wait_ops.push_back(give(3, OpStore, extra[i], now));
          if (owned()) begin
            wait_ops.push_back(give(3, OpStore, written, now));
            wait_ops.push_back(give(3, OpFence, '0, now));
            wait_ops.push_back(give(3, OpLr, reserve_other() ? other : written, now + 4, SizeWord));
          end else begin
            void'(give_peer(PeerRead, written, now));
            if (reserve_other()) wait_ops.push_back(give(3, OpLoad, written, now + 40));
            wait_ops.push_back(give(3, OpLr, reserve_other() ? other : written, now + 40, SizeWord));
          end
          stage = MisSettle;
        end
        MisSettle: begin
          longint unsigned start;
          if (!ops_done() || peer_queued.size() != 0) return;
          round_start = now;
          start = now + 2;
          wait_ops.delete();
          store_op = byte_store() ? give(3, OpStore, written | 'hb, start, SizeByte) : give(3, OpStore, written | 8, start);
          last_store = store_op;
          foreach (extra[i]) begin
            last_store = byte_store() ? give(3, OpStore, extra[i] | 'hb, start, SizeByte) : give(3, OpStore, extra[i] | 8, start);
            wait_ops.push_back(last_store);
          end
          bad_sc = give(3, OpSc, other | 'h2d, start + sc_delay(), SizeWord);
          good_sc = give(3, OpSc, (reserve_other() ? other : written) | 4, start + sc_delay() + follow, SizeWord);
          wait_ops.push_back(store_op);
          wait_ops.push_back(bad_sc);
          wait_ops.push_back(good_sc);
          wait_ops.push_back(give(3, OpFence, '0, start + sc_delay() + follow));
          stage = MisWait;
        end
        MisWait: begin
          if (!ops_done()) begin
            if (now > round_start + BoundRoundLimit)
              $fatal(1, "[cycle %0d] watchdog: %s started at %0d did not finish (test %s seed %0d);%s", now,
                     round_image(), round_start, settings.test_name, settings.seed, watch.parked_image(now));
            return;
          end
          measure();
          wait_ops.delete();
          wait_ops.push_back(give(5, OpLoad, written | 8, now));
          stage = MisGap;
        end
        MisGap: begin
          if (!ops_done()) return;
          round++;
          stage = MisPrep;
        end
        default: ;
      endcase
    endfunction

    function void measure();
      longint unsigned fill = watch.grant_cycle.exists(line_of(written)) ? watch.grant_cycle[line_of(written)] : NoCycle;
      int signed gap;
      if (!bad_sc.error) fail($sformatf("%s: the misaligned SC completed without the error flag", round_image()));
      if (good_sc.error || good_sc.result != 64'd1)
        fail($sformatf("%s: the SC after the misaligned SC returned %0d%s, expected 1 (failed), because the misaligned SC ended the reservation",
                       round_image(), good_sc.result, good_sc.error ? " with the error flag" : ""));
      if (owned()) begin
        gap = int'(longint'(bad_sc.accept_cycle) - longint'(last_store.accept_cycle));
        if (gap >= 1 && gap <= 6) near_store++;
        $display("%s: %s, SC taken at %0d (%0d times), %0d cycles after the store", settings.test_name,
                 round_image(), bad_sc.accept_cycle, bad_sc.accepts, gap);
        return;
      end
      if (fill == NoCycle || fill < store_op.accept_cycle) begin
        fail($sformatf("%s: no upgrade of the stored line was seen after the store", round_image()));
        return;
      end
      gap = int'(longint'(bad_sc.accept_cycle) - longint'(fill));
      if (gap >= 0 && gap <= 8) near_grant++;
      $display("%s: %s, SC taken at %0d (%0d times), %0d cycles after W's upgrade at %0d", settings.test_name,
               round_image(), bad_sc.accept_cycle, bad_sc.accepts, gap, fill);
    endfunction
  endclass

  // Random traffic around misaligned SCs: thread 3 stores to its own six
  // lines and sends LR.W, SC.W and misaligned SC.W (offsets 1 to 3 of a
  // word) among them, the other threads load and store their own lines, and
  // the peer reads thread 3's lines, so that its stores wait for upgrades
  // and drain at many points around the SCs. The checker checks every
  // value and every SC against the reservation rules.
  class misaligned_sc_random_test extends bound_program;
    int unsigned length = 1500;
    longint unsigned last_progress;

    virtual function void configure();
      paddr_t own[$];
      paddr_t pool[MaxThreads][$];
      settings.max_cycles = 400_000;
      if (threads < 4) fail("this test needs four threads");
      void'($value$plusargs("bound_length=%d", length));
      for (int i = 0; i < 6; i++) own.push_back(word_address(21000 + i, (5 * i) % sets));
      for (int t = 0; t < threads; t++)
      for (int i = 0; i < 3; i++) pool[t].push_back(word_address(22000 + t * 4 + i, (5 * i + t) % sets));
      for (int n = 0; n < length; n++) begin
        paddr_t line = own[rng.below(own.size())];
        int unsigned pick = rng.below(100);
        if (pick < 45) void'(give(3, OpStore, line | paddr_t'(8 * rng.below(WordsPerLine)), 0));
        else if (pick < 55) void'(give(3, OpStore, line | paddr_t'(rng.below(64)), 0, SizeByte));
        else if (pick < 70) void'(give(3, OpSc, line | paddr_t'(4 * rng.below(16) + 1 + rng.below(3)), 0, SizeWord));
        else if (pick < 80) void'(give(3, OpLr, line | paddr_t'(4 * rng.below(16)), 0, SizeWord));
        else if (pick < 90) void'(give(3, OpSc, line | paddr_t'(4 * rng.below(16)), 0, SizeWord));
        else void'(give(3, OpLoad, line | paddr_t'(8 * rng.below(WordsPerLine)), 0));
      end
      for (int t = 0; t < threads; t++) begin
        if (t == 3) continue;
        for (int n = 0; n < length / 2; n++) begin
          paddr_t addr = pool[t][rng.below(pool[t].size())] | paddr_t'(8 * rng.below(WordsPerLine));
          if (rng.below(2) == 0) void'(give(t, OpStore, addr, 0));
          else void'(give(t, OpLoad, addr, 0));
        end
      end
      for (int n = 0; n < length / 8; n++) void'(give_peer(PeerRead, own[rng.below(own.size())], longint'(40 + 30 * n)));
    endfunction

    virtual function void on_complete(mkl1_core_op op);
      last_progress = now;
    endfunction

    virtual function void step();
      if (now > last_progress + BoundProgressLimit)
        $fatal(1, "[cycle %0d] watchdog: nothing completed since cycle %0d (test %s seed %0d);%s", now, last_progress,
               settings.test_name, settings.seed, watch.parked_image(now));
      if (!all_done()) return;
      $display("%s: %0d requests of thread 3 done, about %0d of them misaligned SCs", settings.test_name, length,
               length * 15 / 100);
      finished = 1'b1;
    endfunction
  endclass

  function automatic mkl1_program make_misaligned_test(string name);
    case (name)
      "misaligned_lr_snoop_own", "misaligned_lr_snoop_other", "misaligned_lr_clean_own", "misaligned_lr_clean_other": begin
        misaligned_lr_test t = new();
        t.own_line = name inside {"misaligned_lr_snoop_own", "misaligned_lr_clean_own"};
        t.use_cbo = name inside {"misaligned_lr_clean_own", "misaligned_lr_clean_other"};
        return t;
      end
      "misaligned_sc_drain": begin misaligned_sc_drain_test t = new(); return t; end
      "misaligned_sc_random": begin misaligned_sc_random_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_misaligned_test_names(ref string names[$]);
    names = {names, "misaligned_lr_snoop_own", "misaligned_lr_snoop_other", "misaligned_lr_clean_own",
             "misaligned_lr_clean_other", "misaligned_sc_drain", "misaligned_sc_random"};
  endfunction
