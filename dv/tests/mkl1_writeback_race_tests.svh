  // ---------------------------------------------------------------------------
  // WRITE-BACK RACES: LINK EVENTS
  // ---------------------------------------------------------------------------

  typedef enum int {
    RaceRead,  // ReadShared, ReadUnique or CleanUnique
    RaceWriteBack,
    RaceWriteClean,
    RaceSnoop,
    RaceSnoopAnswer,
    RaceFill  // beat 0 of a CompData
  } race_kind_e;

  class race_event;
    race_kind_e kind;
    line_addr_t line;
    longint unsigned cycle;
  endclass

  class race_log extends mkl1_observer;
    race_event events[$];

    function void note(race_kind_e kind, line_addr_t line, longint unsigned cycle);
      race_event event_record = new();
      event_record.kind = kind;
      event_record.line = line;
      event_record.cycle = cycle;
      events.push_back(event_record);
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      if (asserted) events.delete();
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      case (msg.link)
        LinkReq: begin
          if (msg.req.op == ReqWriteBack) note(RaceWriteBack, msg.line, msg.cycle);
          else if (msg.req.op == ReqWriteClean) note(RaceWriteClean, msg.line, msg.cycle);
          else note(RaceRead, msg.line, msg.cycle);
        end
        LinkSnp: note(RaceSnoop, msg.line, msg.cycle);
        LinkL1Rsp: if (msg.l1_rsp.op == L1RspSnpResp) note(RaceSnoopAnswer, msg.line, msg.cycle);
        LinkL2Dat: if (msg.l2_dat.beat == 1'b0) note(RaceFill, msg.line, msg.cycle);
        default: ;
      endcase
    endfunction

    // first event of a kind for a line in [from, to], NoCycle if none
    function longint unsigned first(race_kind_e kind, line_addr_t line, longint unsigned from,
                                    longint unsigned to = NoCycle);
      foreach (events[i])
      if (events[i].kind == kind && events[i].line == line && events[i].cycle >= from && events[i].cycle <= to)
        return events[i].cycle;
      return NoCycle;
    endfunction

    function int unsigned count_line(race_kind_e kind, line_addr_t line, longint unsigned from,
                                     longint unsigned to = NoCycle);
      int unsigned total = 0;
      foreach (events[i])
      if (events[i].kind == kind && events[i].line == line && events[i].cycle >= from && events[i].cycle <= to) total++;
      return total;
    endfunction

    function int unsigned count(race_kind_e kind, longint unsigned from, longint unsigned to = NoCycle);
      int unsigned total = 0;
      foreach (events[i]) if (events[i].kind == kind && events[i].cycle >= from && events[i].cycle <= to) total++;
      return total;
    endfunction

    function void window(longint unsigned from, longint unsigned to, ref race_event found[$]);
      found.delete();
      foreach (events[i]) if (events[i].cycle >= from && events[i].cycle <= to) found.push_back(events[i]);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // WRITE-BACK RACES: BASE
  // ---------------------------------------------------------------------------
  // Phases are made up front and filled by the APB program as it runs, one
  // after another. WbAcks wait while ack_hold_until lies ahead, which keeps
  // every write-back buffer busy and widens the window of a race, and are
  // then sent at most one in ack_spacing cycles. Grants of the lines in
  // held_grants wait likewise, to keep MSHRs busy.
  virtual class wb_race_test extends reconfig_test;
    race_log races;
    longint unsigned ack_hold_until;
    int unsigned ack_spacing;
    longint unsigned last_ack;
    longint unsigned grant_hold_until;
    bit held_grants[line_addr_t];
    int unsigned filled;
    word_t expected[paddr_t];
    mkl1_core_op checked_load[$];
    word_t checked_load_value[$];
    mkl1_peer_op checked_peer[$];
    word_t checked_peer_value[$];
    int unsigned values_checked;

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      races = new();
      mkl1_test_registry::add_observer(races);
    endfunction

    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      return cycle >= grant_hold_until || !held_grants.exists(line);
    endfunction

    virtual function bit wback_now(line_addr_t line, longint unsigned cycle);
      if (cycle < ack_hold_until || (ack_spacing > 0 && cycle < last_ack + ack_spacing)) return 1'b0;
      last_ack = cycle;
      return 1'b1;
    endfunction

    function void make_phases(int unsigned count);
      for (int unsigned k = 0; k < count; k++) void'(phase(0));
    endfunction

    function mkl1_phase next_phase();
      if (filled >= phases.size()) begin
        test_error("the test ran out of phases");
        return phases[phases.size()-1];
      end
      return phases[filled++];
    endfunction

    function void open_filled();
      open_phases = filled;
    endfunction

    task finish_filled();
      run_phases(filled);
    endtask

    function int unsigned set_of(line_addr_t line);
      return int'(line % sets);
    endfunction

    // VALUES
    function word_t expected_word(paddr_t addr);
      return expected.exists(addr) ? expected[addr] : initial_word(addr);
    endfunction

    function mkl1_core_op store_word(mkl1_phase p, int unsigned t, paddr_t addr);
      mkl1_core_op op = add(p, t, OpStore, addr, SizeDouble);
      if (op != null) expected[addr] = op.data;
      return op;
    endfunction

    function mkl1_core_op check_load(mkl1_phase p, int unsigned t, paddr_t addr);
      mkl1_core_op op = add(p, t, OpLoad, addr, SizeDouble);
      if (op == null) return null;
      checked_load.push_back(op);
      checked_load_value.push_back(expected_word(addr));
      return op;
    endfunction

    function void check_peer(mkl1_phase p, paddr_t addr);
      peer_op(p, PeerRead, addr, 0);
      checked_peer.push_back(p.peer[p.peer.size()-1]);
      checked_peer_value.push_back(expected_word(addr));
    endfunction

    // Every checked load and peer read against the value the test wrote last.
    function void verify(string what);
      foreach (checked_load[i]) begin
        mkl1_core_op op = checked_load[i];
        values_checked++;
        if (!op.completed) test_error($sformatf("%s: %s never completed", what, op.image()));
        else if (op.error || op.result != checked_load_value[i])
          test_error($sformatf("%s: %s returned %016h (error %0d), expected %016h", what, op.image(), op.result,
                               op.error, checked_load_value[i]));
      end
      foreach (checked_peer[i]) begin
        mkl1_peer_op op = checked_peer[i];
        values_checked++;
        if (op.cycle == 0) test_error($sformatf("%s: peer read of %012h never took effect", what, op.addr));
        else if (op.result != checked_peer_value[i])
          test_error($sformatf("%s: peer read of %012h at %0d returned %016h, expected %016h, so the home's copy is stale",
                               what, op.addr, op.cycle, op.result, checked_peer_value[i]));
      end
      checked_load.delete();
      checked_load_value.delete();
      checked_peer.delete();
      checked_peer_value.delete();
    endfunction

    // WAYS
    // Disables every way outside keep, so that each line of a set goes to
    // a known way and a miss must take the line already there.
    task limit_ways(logic [7:0] keep);
      for (int unsigned w = 0; w < ways; w++) if (!keep[w]) expect_way_change(w, 1'b1);
    endtask

    // MAINTENANCE
    function logic [31:0] maint_command(logic [1:0] action, bit by_address, bit whole, int unsigned set,
                                        int unsigned way);
      if (whole) return {28'h0, 2'b10, action};
      if (by_address) return {28'h0, 2'b01, action};
      return {13'h0, 3'(way), 2'h0, 6'(set), 6'h0, action};
    endfunction

    task wait_maint_idle(longint unsigned from);
      logic [31:0] status;
      do reg_read(MaintStatusAddr, status); while (status[0] && now() - from < 20000);
      if (status[0]) test_error($sformatf("maintenance still busy %0d cycles after its command", now() - from));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // WRITE-BACK RACES: THE MATRIX
  // ---------------------------------------------------------------------------
  // One line P is dirty in the only enabled way of its set. Clean, flush or
  // invalidate by set and way, by address or of the whole cache, or a
  // CBO.CLEAN or CBO.INVAL, meets one racing event on P: a load miss to Q of
  // the same set that evicts P, a SnpShared or a SnpUnique of P, or store
  // misses that refill the way with Q and make it dirty. A snoop is followed
  // by a store to P and then a store miss to Q. The racing event is started
  // 0 to 150 cycles after the operation. In two of three runs, eight
  // CBO.CLEANs of other lines are taken first while WbAcks wait, so four
  // WriteCleans hold every write-back buffer and four more wait for one,
  // and sixteen ownership misses whose grants wait hold every MSHR. The
  // WbAcks and grants then go out a little after the racing event, the
  // WbAcks together or one every 40 cycles, which is longer than a refill
  // takes. Each run then loads every word of Q and P and has the peer read
  // P and Q through the home, against the values last written.
  typedef enum int {
    RaceSetWay,
    RaceAddress,
    RaceWhole,
    RaceCboClean,
    RaceCboInval
  } race_source_e;

  typedef enum int {
    RacerEvict,
    RacerSnpShared,
    RacerSnpUnique,
    RacerRefill
  } racer_e;

  class wb_race_matrix_test extends wb_race_test;
    localparam int unsigned Racers = 4;
    localparam int unsigned PhasesPerRun = 8;
    localparam int unsigned Modes = 3;  // buffers free, held and let go together, held and let go one by one
    localparam int unsigned MshrFillers[6] = '{1, 3, 4, 5, 6, 7};  // threads, three misses each but one
    localparam int unsigned TargetSets = 48;
    race_source_e source;
    int unsigned keep_way = 5;
    int unsigned offsets[$];
    logic [1:0] actions[$];
    int unsigned runs[3][Racers];
    int unsigned hits[3][Racers];

    function bit is_cbo();
      return source inside {RaceCboClean, RaceCboInval};
    endfunction

    // Sets from TargetSets up hold only the lines that keep MSHRs busy.
    function paddr_t mshr_filler(int unsigned round, int unsigned index);
      return word_address(9500 + 16 * round + index, TargetSets + index);
    endfunction

    function bit names_line();
      return source inside {RaceAddress, RaceCboClean, RaceCboInval};
    endfunction

    virtual function void build();
      if (is_cbo()) begin
        offsets = '{0, 3, 6, 10, 16, 24, 32};
        actions = '{MaintClean};
      end else if (source == RaceWhole) begin
        offsets = '{0, 60, 150};
        actions = '{MaintClean, MaintFlush, MaintInval};
      end else begin
        offsets = '{0, 4, 12};
        actions = '{MaintClean, MaintFlush, MaintInval};
      end
      make_phases(actions.size() * Racers * offsets.size() * Modes * PhasesPerRun + 2);
    endfunction

    function string action_name(int unsigned a);
      if (source == RaceCboClean) return "CBO.CLEAN";
      if (source == RaceCboInval) return "CBO.INVAL";
      return $sformatf("%s %s", actions[a] == MaintClean ? "clean" : (actions[a] == MaintFlush ? "flush" : "invalidate"),
                       source == RaceSetWay ? "by set and way" : (source == RaceAddress ? "by address" : "of the whole cache"));
    endfunction

    function string racer_name(racer_e racer);
      case (racer)
        RacerEvict: return "an eviction by a miss";
        RacerSnpShared: return "a SnpShared";
        RacerSnpUnique: return "a SnpUnique";
        default: return "a refill of its way";
      endcase
    endfunction

    function mkl1_core_op add_racer(mkl1_phase p, racer_e racer, paddr_t target, paddr_t other);
      mkl1_core_op op = null;
      case (racer)
        RacerEvict: op = check_load(p, 1, other | 8);
        RacerSnpShared: check_peer(p, target | 16);
        RacerSnpUnique: begin
          peer_op(p, PeerWrite, target | 24, 0);
          expected[target|24] = p.peer[p.peer.size()-1].data;
        end
        default: begin
          op = store_word(p, 1, other);
          void'(store_word(p, 1, other | 8));
          void'(add(p, 1, OpFence, '0));
        end
      endcase
      return op;
    endfunction

    task run_once(int unsigned round, int unsigned a, racer_e racer, int unsigned offset, int unsigned mode);
      bit hold = mode != 0;
      bit snoops = racer inside {RacerSnpShared, RacerSnpUnique};
      int unsigned set = (3 + 7 * round) % TargetSets;
      paddr_t target = word_address(7000 + 2 * round, set);
      paddr_t other = word_address(7001 + 2 * round, set);
      logic [1:0] action = actions[a];
      mkl1_phase p;
      mkl1_phase racing;
      mkl1_core_op operation = null;
      mkl1_core_op racer_op;
      mkl1_core_op fence = null;
      longint unsigned launch;
      longint unsigned start;
      longint unsigned finish;
      longint unsigned racer_start;
      longint unsigned first_write;
      longint unsigned since;
      bit in_window;
      string what = $sformatf("run %0d, %s against %s at +%0d%s", round, action_name(a), racer_name(racer), offset,
                              mode == 0 ? "" : (mode == 1 ? " with the buffers held" : " with the buffers let go one by one"));

      // P dirty in every word, and with held buffers eight more lines
      p = next_phase();
      for (int w = 0; w < WordsPerLine; w++) void'(store_word(p, 0, target | paddr_t'(8 * w)));
      void'(add(p, 0, OpFence, '0));
      if (hold || source == RaceWhole) begin
        int unsigned count = source == RaceWhole ? 16 : 8;
        for (int unsigned k = 0; k < count; k++) begin
          int unsigned t = 4 + k % 4;
          void'(store_word(p, t, word_address(9000 + 16 * round + k, (set + 16 + 3 * k) % TargetSets) | paddr_t'(8 * (k % 8))));
        end
        for (int unsigned t = 4; t < 8; t++) void'(add(p, t, OpFence, '0));
      end
      finish_filled();
      bus.wait_cycles(10);

      // Four WriteCleans whose WbAcks wait take every write-back buffer, and
      // four more cleans wait for one. Then sixteen ownership misses whose
      // grants wait take every MSHR, so a later upgrade of P waits in its
      // miss queue.
      if (hold) begin
        ack_hold_until = NoCycle;
        ack_spacing = mode == 2 ? 40 : 0;
        since = now();
        p = next_phase();
        for (int unsigned k = 0; k < 8; k++)
          void'(add(p, 4 + k % 4, OpCboClean, word_address(9000 + 16 * round + k, (set + 16 + 3 * k) % TargetSets)));
        finish_filled();
        while (races.count(RaceWriteClean, since) < 4 && now() - since < 300) bus.wait_cycles(2);
        if (races.count(RaceWriteClean, since) < 4) test_error($sformatf("%s: the four filler WriteCleans were not sent", what));

        grant_hold_until = NoCycle;
        held_grants.delete();
        since = now();
        p = next_phase();
        foreach (MshrFillers[i])
        for (int unsigned k = 0; k < (MshrFillers[i] == 1 ? 1 : 3); k++) begin
          paddr_t line = mshr_filler(round, held_grants.num());
          void'(store_word(p, MshrFillers[i], line));
          held_grants[line_of(line)] = 1'b1;
        end
        finish_filled();
        while (races.count(RaceRead, since) < held_grants.num() && now() - since < 300) bus.wait_cycles(2);
      end

      // the operation and its racing event
      launch = now();
      if (is_cbo()) begin
        op_e kind = source == RaceCboClean ? OpCboClean : OpCboInval;
        if (offset == 0) begin
          racing = next_phase();
          operation = add(racing, 0, kind, target);
          if (!snoops) fence = add(racing, 0, OpFence, '0);
          racer_op = add_racer(racing, racer, target, other);
          open_filled();
        end else begin
          p = next_phase();
          operation = add(p, 0, kind, target);
          finish_filled();
          bus.wait_cycles(offset);
          racing = next_phase();
          if (!snoops) fence = add(racing, 0, OpFence, '0);
          racer_op = add_racer(racing, racer, target, other);
          open_filled();
        end
      end else begin
        if (source == RaceAddress) begin
          reg_write(MaintAddrLoAddr, {target[31:6], 6'h0});
          reg_write(MaintAddrHiAddr, {16'h0, target[47:32]});
          launch = now();
        end
        reg_write(MaintCmdAddr, maint_command(action, source == RaceAddress, source == RaceWhole, set, keep_way));
        start = now();
        if (offset > 0) bus.wait_cycles(offset);
        racing = next_phase();
        racer_op = add_racer(racing, racer, target, other);
        open_filled();
      end

      // after a snoop, an upgrade or ownership miss of P and then a store
      // miss of Q into the same way
      if (snoops) begin
        mkl1_peer_op snoop_op = racing.peer[racing.peer.size()-1];
        since = now();
        while (snoop_op.cycle == 0 && now() - since < 400) bus.wait_cycles(1);
        p = next_phase();
        void'(store_word(p, 2, target | 8));
        p = next_phase();
        void'(store_word(p, 1, other));
        void'(add(p, 1, OpFence, '0));
        void'(add(p, 2, OpFence, '0));
        if (is_cbo()) fence = add(p, 0, OpFence, '0);
        open_filled();
      end
      if (hold) begin
        bus.wait_cycles(12 + 8 * (round % 3));
        ack_hold_until = 0;
        grant_hold_until = 0;
      end
      if (!is_cbo()) begin
        wait_maint_idle(start);
        finish = now();
      end
      finish_filled();
      ack_spacing = 0;
      if (is_cbo()) begin
        start = operation.accept_cycle;
        finish = fence.complete_cycle;
      end

      // inside the window: the racing event started after the operation was
      // taken, while P was still dirty here with no write of it sent, and
      // before the operation had finished
      if (racer_op != null) racer_start = racer_op.issue_cycle;
      else racer_start = races.first(RaceSnoop, line_of(target), launch);
      first_write = races.first(RaceWriteBack, line_of(target), start);
      if (races.first(RaceWriteClean, line_of(target), start) < first_write)
        first_write = races.first(RaceWriteClean, line_of(target), start);
      runs[a][racer]++;
      in_window = racer_start != NoCycle && racer_start >= start && racer_start < first_write && racer_start <= finish;
      if (in_window) hits[a][racer]++;
      $display("test: %s, line %011h, taken %0d, racing event %0d, first write-back %0d, finished %0d, %s the window",
               what, line_of(target), start, racer_start == NoCycle ? -1 : longint'(racer_start),
               first_write == NoCycle ? -1 : longint'(first_write), finish, in_window ? "inside" : "outside");

      // An operation that names P writes back nothing of Q and leaves Q in
      // the way. One by set and way or of the whole cache may look the way
      // up after the refill, and then Q is its line.
      if (names_line() && !snoops) begin
        int unsigned written = races.count_line(RaceWriteClean, line_of(other), launch) +
            races.count_line(RaceWriteBack, line_of(other), launch);
        if (written > 0)
          test_error($sformatf("%s: %0d WriteClean or WriteBack of line %011h, which came into the way after the operation found %011h there",
                               what, written, line_of(other), line_of(target)));
      end

      // every word of Q and then of P, and the home's copy through the peer
      since = now();
      p = next_phase();
      for (int w = 0; w < WordsPerLine; w++) void'(check_load(p, 3, other | paddr_t'(8 * w)));
      for (int w = 0; w < WordsPerLine; w++) void'(check_load(p, 3, target | paddr_t'(8 * w)));
      void'(add(p, 3, OpFence, '0));

      // the MSHR fillers leave their sets empty for the next run
      if (hold) begin
        int unsigned index = 0;
        foreach (MshrFillers[i]) begin
          for (int unsigned k = 0; k < (MshrFillers[i] == 1 ? 1 : 3); k++)
            void'(add(p, MshrFillers[i], OpCboInval, mshr_filler(round, index++)));
          void'(add(p, MshrFillers[i], OpFence, '0));
        end
      end
      finish_filled();
      if (names_line() && racer inside {RacerEvict, RacerRefill} && races.first(RaceRead, line_of(other), since) < races.first(RaceRead, line_of(target), since))
        test_error($sformatf("%s: line %011h was gone from its way after the operation, which had found %011h there",
                             what, line_of(other), line_of(target)));
      p = next_phase();
      check_peer(p, target);
      check_peer(p, target | 56);
      check_peer(p, other | 8);
      finish_filled();
      verify(what);
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      int unsigned round = 0;
      bit missed = 1'b0;
      limit_ways(8'(1 << keep_way));
      foreach (actions[a])
      for (int r = 0; r < Racers; r++)
      foreach (offsets[k])
      for (int unsigned mode = 0; mode < Modes; mode++) begin
        run_once(round, a, racer_e'(r), offsets[k], mode);
        round++;
      end
      foreach (actions[a])
      for (int r = 0; r < Racers; r++) begin
        $display("test: %s against %s: inside the race window in %0d of %0d runs", action_name(a),
                 racer_name(racer_e'(r)), hits[a][r], runs[a][r]);
        if (hits[a][r] == 0) missed = 1'b1;
      end
      $display("test: %0d values checked against the last write", values_checked);
      if (missed) test_error("a pair of operation and racing event never met inside the race window");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // WRITE-BACK RACES: WHOLE-CACHE OPERATIONS UNDER TRAFFIC
  // ---------------------------------------------------------------------------
  // Every set holds dirty lines, and eight threads keep loading, storing,
  // swapping and cleaning lines of four sets with twelve lines each, so
  // misses keep evicting dirty lines and refilling their ways while a
  // whole-cache clean, flush or invalidate waits for write-back buffers.
  class wb_race_case_a_test extends wb_race_test;
    localparam int unsigned Operations = 12;
    paddr_t pool[$];
    paddr_t warm[$];
    bit traffic_done;
    int unsigned hits;
    int unsigned added;

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      advance(cycle);
      if (current == 1 && started && !traffic_done && phases[1].next[thread] >= phases[1].ops[thread].size()) begin
        void'(random_access(phases[1], thread, pool, 1));
        added++;
      end
      return super.next_op(thread, cycle);
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      mkl1_phase q = phase(0);
      int unsigned hot[4] = '{9, 21, 40, 57};
      for (int unsigned s = 0; s < sets; s++)
      for (int unsigned k = 0; k < 3; k++) begin
        paddr_t line = word_address(7400 + 3 * s + k, s);
        warm.push_back(line);
        void'(store(p, s % threads, line | paddr_t'(8 * ((s + k) % 8))));
      end
      fence_all(p);
      foreach (hot[h])
      for (int unsigned l = 0; l < 12; l++)
      for (int unsigned w = 0; w < WordsPerLine; w += 3) pool.push_back(word_address(7700 + 12 * h + l, hot[h] % sets, w));
      for (int unsigned t = 0; t < threads; t++) for (int i = 0; i < 40; i++) void'(random_access(q, t, pool, 1));
    endfunction

    // WriteBacks in the window of lines that the operation had not cleaned
    // first, each followed by a miss into the same set before the end
    function int unsigned window_hits(longint unsigned from, longint unsigned to);
      race_event found[$];
      int unsigned count = 0;
      races.window(from, to, found);
      foreach (found[i]) begin
        if (found[i].kind != RaceWriteBack) continue;
        if (races.first(RaceWriteClean, found[i].line, from, found[i].cycle) != NoCycle) continue;
        for (int j = i + 1; j < found.size(); j++) begin
          if (found[j].kind == RaceRead && found[j].line != found[i].line && set_of(found[j].line) == set_of(found[i].line)) begin
            count++;
            break;
          end
        end
      end
      return count;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      int unsigned dirty = 0;
      run_phases(1);
      open_phases = 2;
      bus.wait_cycles(100);
      for (int unsigned i = 0; i < Operations; i++) begin
        logic [1:0] action = i % 3 == 0 ? MaintClean : (i % 3 == 1 ? MaintFlush : MaintInval);
        longint unsigned start;
        int unsigned found;
        for (int unsigned t = 0; t < threads; t++)
        for (int unsigned k = 0; k < 8; k++) begin
          void'(store(phases[1], t, warm[(dirty * 7) % warm.size()] | paddr_t'(8 * (dirty % 8))));
          dirty++;
        end
        bus.wait_cycles(150);
        start = now();
        maintain(maint_command(action, 1'b0, 1'b1, 0, 0));
        found = window_hits(start, now());
        hits += found;
        $display("test: whole-cache %s from %0d to %0d, %0d evictions of lines it had not cleaned met a refill of their set",
                 action == MaintClean ? "clean" : (action == MaintFlush ? "flush" : "invalidate"), start, now(), found);
        bus.wait_cycles(40);
      end
      traffic_done = 1'b1;
      run_phases(2);
      $display("test: %0d evictions met a refill inside a whole-cache operation, %0d requests added to keep the threads busy",
               hits, added);
      if (hits == 0) test_error("no eviction and refill fell inside a whole-cache operation");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // WRITE-BACK RACES: CBO.CLEAN AGAINST A SNOOP AND AN UPGRADE
  // ---------------------------------------------------------------------------
  // Two ways are enabled, and lines A and B of one set fill them. Thread 7
  // cleans A while threads 0 to 6 store to, swap and load both lines. The
  // home sends SnpShared of A 0 to 23 cycles into the run and SnpUnique of
  // B once that is over, so an upgrade of A and a second ownership miss of
  // B follow the snoops into the set.
  class wb_race_case_b_test extends wb_race_test;
    localparam int unsigned Rounds = 24;
    int unsigned hits;
    int unsigned upgrades;

    virtual function void build();
      make_phases(Rounds * 4 + 2);
    endfunction

    task run_once(int unsigned round);
      int unsigned set = (5 + 9 * round) % sets;
      paddr_t line_a = word_address(7800 + 2 * round, set);
      paddr_t line_b = word_address(7801 + 2 * round, set);
      mkl1_phase p;
      mkl1_core_op clean;
      mkl1_core_op fence;
      longint unsigned snoop;
      longint unsigned written;

      p = next_phase();
      for (int w = 0; w < WordsPerLine; w++) begin
        void'(store(p, 0, line_a | paddr_t'(8 * w)));
        void'(store(p, 1, line_b | paddr_t'(8 * w)));
      end
      void'(add(p, 0, OpFence, '0));
      void'(add(p, 1, OpFence, '0));
      finish_filled();
      bus.wait_cycles(10);

      p = next_phase();
      clean = add(p, 7, OpCboClean, line_a);
      fence = add(p, 7, OpFence, '0);
      for (int unsigned t = 0; t < 7; t++)
      for (int i = 0; i < 6; i++) begin
        paddr_t line = $urandom_range(1, 0) ? line_a : line_b;
        paddr_t addr = line | paddr_t'(8 * $urandom_range(7, 0));
        case ($urandom_range(2, 0))
          0: void'(store(p, t, addr));
          1: void'(add(p, t, OpAmo, addr, $urandom_range(1, 0) ? SizeWord : SizeDouble, 1'b0, amo_e'($urandom_range(8, 0))));
          default: void'(load(p, t, addr));
        endcase
      end
      peer_op(p, PeerRead, line_a | 8, (round * 3) % 24);
      peer_op(p, PeerWrite, line_b | 16, (round * 3) % 24 + 1);
      finish_filled();

      snoop = races.first(RaceSnoop, line_of(line_a), clean.accept_cycle);
      written = races.first(RaceWriteClean, line_of(line_a), clean.accept_cycle);
      if (snoop != NoCycle && snoop <= fence.complete_cycle && snoop < written) hits++;
      if (snoop != NoCycle && races.first(RaceRead, line_of(line_a), snoop) != NoCycle) upgrades++;

      p = next_phase();
      for (int w = 0; w < WordsPerLine; w++) begin
        void'(load(p, 7, line_a | paddr_t'(8 * w)));
        void'(load(p, 7, line_b | paddr_t'(8 * w)));
      end
      void'(add(p, 7, OpFence, '0));
      finish_filled();
      p = next_phase();
      peer_op(p, PeerRead, line_a, 0);
      peer_op(p, PeerRead, line_b | 56, 0);
      finish_filled();
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      limit_ways(8'h03);
      for (int unsigned r = 0; r < Rounds; r++) run_once(r);
      $display("test: SnpShared of A between the clean and its FENCE, before any WriteClean of A, in %0d of %0d rounds; an upgrade or miss of A after the snoop in %0d",
               hits, Rounds, upgrades);
      if (hits == 0) test_error("the SnpShared never met the clean inside its window");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  function automatic mkl1_program make_writeback_race_test(string name);
    case (name)
      "wb_race_case_a": begin wb_race_case_a_test t = new(); return t; end
      "wb_race_case_b": begin wb_race_case_b_test t = new(); return t; end
      "wb_race_set_way", "wb_race_address", "wb_race_whole", "wb_race_cbo_clean", "wb_race_cbo_inval": begin
        wb_race_matrix_test t = new();
        case (name)
          "wb_race_set_way": t.source = RaceSetWay;
          "wb_race_address": t.source = RaceAddress;
          "wb_race_whole": t.source = RaceWhole;
          "wb_race_cbo_clean": t.source = RaceCboClean;
          default: t.source = RaceCboInval;
        endcase
        return t;
      end
      default: return null;
    endcase
  endfunction

  function automatic void add_writeback_race_test_names(ref string names[$]);
    names = {names, "wb_race_case_a", "wb_race_case_b", "wb_race_set_way", "wb_race_address", "wb_race_whole",
             "wb_race_cbo_clean", "wb_race_cbo_inval"};
  endfunction
