  // ---------------------------------------------------------------------------
  // PREFETCHED LINES UPGRADED BY A STORE OR AN AMO
  // ---------------------------------------------------------------------------
  // Thread 0 trains a load stream of stride 1 on lines a to a+3 of a page,
  // and the peer holds a+4 to a+6, so the prefetches of those lines are
  // granted S. Thread 1 then upgrades each of them:
  //
  //   a+4  a store, with a load of thread 0 hitting the line while the home
  //        holds the Comp of the store's CleanUnique
  //   a+5  an AMO, with the same load hit while the Comp is held
  //   a+6  a store, whose Comp is let through before thread 0 loads the line
  //
  // The upgrade's pass does not use the fill, and its Comp installs the line
  // without the prefetched mark. A hit before the Comp still uses the fill
  // and trains the stream, which then asks for the line four strides past the
  // hit. So counter 60 rises by one and the stream sends one ReadShared for
  // each of a+4 and a+5, and for a+6 neither happens. Counter 61 stays put.
  // The first round loads once the CleanUnique is out, the second one cycle
  // after the upgrading access was taken.
  typedef enum int {
    UpgradeStore,
    UpgradeAmo,
    UpgradeStoreNoHit
  } pf_upgrade_e;

  class pf_upgrade_step;
    pf_upgrade_e kind;
    line_addr_t line;
    line_addr_t next_line;  // the stream's next line if the hit trains
    mkl1_core_op upgrade_op;
    mkl1_core_op fence_op;
    mkl1_core_op load_op;
    bit load_before_comp;
  endclass

  class pf_upgrade_hit_test extends pf_test;
    localparam int unsigned Rounds = 2;
    localparam int unsigned Distance = 4;
    localparam int unsigned TrainLines = 4;
    localparam int unsigned HoldLimit = 400;
    localparam int unsigned RequestWait = 120;
    localparam int unsigned WaitLimit = 3000;

    paddr_t first_line[Rounds];
    bit round_on;
    mkl1_core_op queued[MaxThreads][$];
    bit holding[line_addr_t];  // CleanUnique whose Comp the home holds
    int unsigned steps_checked;
    int unsigned hits_before_comp;
    longint unsigned expected_useful;
    longint unsigned expected_sent;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.issue_pct = 100;
      settings.peer_pct = 0;
    endfunction

    // the peer reads the lines to be upgraded, so their prefetches get S
    virtual function void build();
      mkl1_phase p = phase(0);
      for (int r = 0; r < Rounds; r++) begin
        first_line[r] = PfRegion + 48'h0500_0000 + paddr_t'(r) * 2 * 4096 + 8 * LineBytes;
        for (int k = 0; k < 3; k++) peer_op(p, PeerRead, first_line[r] + paddr_t'((TrainLines + k) * LineBytes), 0);
      end
    endfunction

    function mkl1_core_op queue_op(int unsigned t, op_e kind, paddr_t addr, amo_e amo = AmoSwap);
      mkl1_core_op op;
      if (t >= threads) return null;
      op = new(t, kind, addr, SizeDouble, kind inside {OpStore, OpAmo} ? unique_data() : '0, 1'b0, amo);
      queued[t].push_back(op);
      return op;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (!round_on) return super.next_op(thread, cycle);
      if (queued[thread].size() == 0) return null;
      return queued[thread].pop_front();
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (!round_on) super.completed(op);
    endfunction

    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      return !(op == ReqCleanUnique && holding.exists(line));
    endfunction

    virtual function bit done();
      return apb_done && !round_on;
    endfunction

    // WAITS
    task wait_done(mkl1_core_op ops[$], string what);
      longint unsigned start = now();
      bit all;
      do begin
        all = 1'b1;
        foreach (ops[i]) if (ops[i] != null && !ops[i].completed) all = 1'b0;
        if (!all) bus.wait_cycles(2);
      end while (!all && now() - start < WaitLimit);
      if (!all) test_error($sformatf("%s did not complete within %0d cycles", what, WaitLimit));
    endtask

    function bit prefetch_installed(line_addr_t line);
      mkl1_pf_monitor m = mon();
      return m.latest.exists(line) && m.latest[line].hw && m.latest[line].acked;
    endfunction

    function bit upgrade_sent(line_addr_t line);
      mkl1_pf_monitor m = mon();
      return m.latest.exists(line) && m.latest[line].op == ReqCleanUnique && !m.latest[line].hw;
    endfunction

    // the access was taken before any Comp of the line's upgrade
    function bit before_comp(line_addr_t line, mkl1_core_op op);
      mkl1_pf_monitor m = mon();
      if (!m.latest.exists(line) || m.latest[line].hw) return 1'b1;
      return !m.latest[line].granted || op.accept_cycle <= m.latest[line].grant_cycle;
    endfunction

    // STEPS
    task play_step(pf_upgrade_step s, bit load_early);
      mkl1_pf_monitor m = mon();
      logic [31:0] counts_before[5];
      logic [31:0] counts_after[5];
      longint unsigned start;
      longint unsigned useful_before = m.useful;
      longint unsigned late_before = m.late;
      bit hit = s.kind != UpgradeStoreNoHit;
      paddr_t base = mkl1_tb_pkg::line_base(s.line);

      read_pf_counters(counts_before);
      if (hit) holding[s.line] = 1'b1;
      if (s.kind == UpgradeAmo) s.upgrade_op = queue_op(1, OpAmo, base | 16, AmoAdd);
      else s.upgrade_op = queue_op(1, OpStore, base | 16);
      s.fence_op = queue_op(1, OpFence, '0);

      // the load hit, one cycle after the upgrading access or once its request is out
      start = now();
      if (hit) begin
        if (load_early) begin
          while (s.upgrade_op.accepts == 0 && now() - start < WaitLimit) bus.wait_cycles(1);
        end else begin
          while (!upgrade_sent(s.line) && now() - start < WaitLimit) bus.wait_cycles(1);
        end
        s.load_op = queue_op(0, OpLoad, base | 40);
        wait_done('{s.load_op}, $sformatf("thread 0's load of line %011h", s.line));
        s.load_before_comp = s.load_op.completed && before_comp(s.line, s.load_op);
        start = now();
        while (!upgrade_sent(s.line) && now() - start < HoldLimit) bus.wait_cycles(1);
        bus.wait_cycles(RequestWait);
        holding.delete(s.line);
      end
      wait_done('{s.upgrade_op, s.fence_op}, $sformatf("thread 1's upgrade of line %011h and its FENCE", s.line));
      if (!hit) begin
        bus.wait_cycles(8);
        s.load_op = queue_op(0, OpLoad, base | 40);
        wait_done('{s.load_op}, $sformatf("thread 0's load of line %011h", s.line));
        bus.wait_cycles(RequestWait);
      end
      bus.wait_cycles(20);
      read_pf_counters(counts_after);
      evaluate(s, counts_before, counts_after, m.useful - useful_before, m.late - late_before);
    endtask

    function void evaluate(pf_upgrade_step s, logic [31:0] counts_before[5], logic [31:0] counts_after[5], longint unsigned seen_useful,
                           longint unsigned seen_late);
      mkl1_pf_monitor m = mon();
      bit hit = s.kind != UpgradeStoreNoHit;
      longint unsigned sent = counts_after[1] - counts_before[1];
      longint unsigned useful = counts_after[3] - counts_before[3];
      longint unsigned late = counts_after[4] - counts_before[4];
      longint unsigned from = s.load_op == null ? 0 : s.load_op.accept_cycle;
      int unsigned next_reads = ports.sent(ReqReadShared, s.next_line, from);
      int unsigned upgrades = ports.sent(ReqCleanUnique, s.line, s.upgrade_op.issue_cycle);
      bit next_hw = m.latest.exists(s.next_line) && m.latest[s.next_line].hw;
      longint unsigned upgrade_cycle = 0;
      string label = $sformatf("%s of line %011h", s.kind.name(), s.line);
      foreach (ports.requests[i])
      if (ports.requests[i].line == s.line && ports.requests[i].req.op == ReqCleanUnique) upgrade_cycle = ports.requests[i].cycle;

      $display("test: %s: %0d CleanUnique, the last at %0d, thread 1's access taken at %0d, load taken at %0d%s; ReadShared of line %011h after it %0d; counters 58, 60, 61 moved by %0d, %0d, %0d; at the ports %0d useful, %0d late",
               label, upgrades, upgrade_cycle, s.upgrade_op.accept_cycle, from,
               either(s.load_before_comp, " and complete before the Comp", ""), s.next_line, next_reads, sent, useful, late, seen_useful,
               seen_late);
      steps_checked++;
      if (upgrades != 1) test_error($sformatf("%s: %0d CleanUnique sent for the line, expected 1", label, upgrades));
      if (late != 0) test_error($sformatf("%s: COUNTER[61] rose by %0d, but no request joined a prefetch", label, late));
      if (seen_late != 0 || seen_useful != useful)
        test_error($sformatf("%s: the port monitor counted %0d useful and %0d late, the counters %0d and %0d", label,
                             seen_useful, seen_late, useful, late));
      if (hit) begin
        if (!s.load_before_comp)
          test_error($sformatf("%s: thread 0's load did not complete while the Comp was held, so the case was not reached", label));
        else hits_before_comp++;
        if (useful != 1)
          test_error($sformatf("%s: COUNTER[60] rose by %0d, but the load hit before the upgrade's Comp must use the fill once", label,
                               useful));
        if (next_reads != 1 || !next_hw)
          test_error($sformatf("%s: %0d ReadShared of line %011h after the load (%0s), but the hit trains the stream, which asks for that line next",
                               label, next_reads, s.next_line, next_hw ? "a hardware prefetch" : "not a hardware prefetch"));
        if (sent != 1) test_error($sformatf("%s: COUNTER[58] rose by %0d, expected the one prefetch of line %011h", label, sent, s.next_line));
        expected_useful++;
        expected_sent++;
      end else begin
        if (useful != 0)
          test_error($sformatf("%s: COUNTER[60] rose by %0d, but the Comp of the upgrade installs the line without the prefetched mark",
                               label, useful));
        if (next_reads != 0 || sent != 0)
          test_error($sformatf("%s: %0d ReadShared of line %011h and COUNTER[58] +%0d after the load, but a hit after the Comp does not train",
                               label, next_reads, s.next_line, sent));
      end
    endfunction

    // ROUNDS
    task play_round(int unsigned r);
      mkl1_pf_monitor m = mon();
      mkl1_core_op training[$];
      line_addr_t a = line_of(first_line[r]);
      longint unsigned start;
      pf_upgrade_step s;

      round_on = 1'b1;
      for (int i = 0; i < int'(TrainLines); i++) training.push_back(queue_op(0, OpLoad, first_line[r] + paddr_t'(i * LineBytes)));
      wait_done(training, $sformatf("round %0d's training loads", r));
      start = now();
      while (now() - start < WaitLimit) begin
        bit all = 1'b1;
        for (int k = 0; k < int'(Distance); k++) if (!prefetch_installed(a + line_addr_t'(TrainLines + k))) all = 1'b0;
        if (all) break;
        bus.wait_cycles(2);
      end
      bus.wait_cycles(8);
      for (int k = 0; k < int'(Distance); k++) begin
        line_addr_t line = a + line_addr_t'(TrainLines + k);
        if (!prefetch_installed(line))
          test_error($sformatf("round %0d: line %011h, %0d strides past the fourth access, has no hardware prefetch filled", r, line,
                               k + 1));
        else if (k < 3 && m.state[line] != MesiS)
          test_error($sformatf("round %0d: the prefetch of line %011h was granted %s, not S, so the case was not reached", r, line,
                               m.state[line].name()));
      end

      // the stream's last line moves with each hit, so the next line is
      // four strides past the hit
      for (int k = 0; k < 3; k++) begin
        s = new();
        s.kind = pf_upgrade_e'(k);
        s.line = a + line_addr_t'(TrainLines + k);
        s.next_line = s.line + line_addr_t'(Distance);
        play_step(s, r == 1);
      end
      round_on = 1'b0;
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5];
      if (!settings.counters || !settings.prefetch) begin
        test_error("this test needs a build with the counters and the prefetcher");
        return;
      end
      counters_start();
      prefetch_on(8'h01, Distance);
      run_phases(1);
      for (int r = 0; r < int'(Rounds); r++) play_round(r);
      settle(40);
      read_pf_counters(values);
      check_pf_counters(values);
      if (values[3] != expected_useful)
        test_error($sformatf("COUNTER[60] reads %0d, expected %0d, one for each load hit before an upgrade's Comp", values[3],
                             expected_useful));
      if (values[4] != 0) test_error($sformatf("COUNTER[61] reads %0d, expected 0", values[4]));
      if (mon().uncertain != 0 || mon().unclear_requests != 0)
        test_error($sformatf("%0d first uses and %0d requests the ports leave unclear, so the counts are not checked exactly",
                             mon().uncertain, mon().unclear_requests));
      if (mon().exact_lost[0] != 0) test_error("thread 0's stream table was not kept exact");
      need("steps checked", steps_checked, Rounds * 3);
      need("load hits before an upgrade's Comp", hits_before_comp, Rounds * 2);
      mon().report("test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // A STORE WITHOUT QUEUE ROOM BESIDE A PREFETCH IN FLIGHT
  // ---------------------------------------------------------------------------
  // Thread 1 stores to three lines of its own, and the home holds their
  // grants, so three ownership requests fill its miss queue but for one
  // entry. Thread 0 trains a load stream, and the home holds the CompData of
  // its prefetch of line X. Thread 1 then stores to X. Its pass and every
  // ownership lookup before X's fill find fewer than two entries free, so
  // the store joins nothing: counter 61 stays put and no hit of X follows.
  // The ports do not show a thread's room, so the monitor must take a store
  // taken between a prefetch's request and its grant as an unclear first
  // use. Before that rule it counted the store late, and the counter check
  // failed on a design that keeps the room rule.
  class pf_store_join_room_test extends pf_test;
    localparam int unsigned Rounds = 3;
    localparam int unsigned Distance = 4;
    localparam int unsigned TrainLines = 4;
    localparam int unsigned HeldStores = 3;
    localparam int unsigned LookupWait = 24;  // cycles after the store before X's CompData
    localparam int unsigned WaitLimit = 3000;

    bit round_on;
    mkl1_core_op queued[MaxThreads][$];
    bit holding[line_addr_t];  // reads and upgrades whose grant the home holds
    int unsigned reached;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.issue_pct = 100;
      settings.peer_pct = 0;
    endfunction

    virtual function void build();
    endfunction

    function mkl1_core_op queue_op(int unsigned t, op_e kind, paddr_t addr);
      mkl1_core_op op;
      if (t >= threads) return null;
      op = new(t, kind, addr, SizeDouble, kind == OpStore ? unique_data() : '0);
      queued[t].push_back(op);
      return op;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (!round_on || queued[thread].size() == 0) return null;
      return queued[thread].pop_front();
    endfunction

    virtual function void completed(mkl1_core_op op);
    endfunction

    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      return !holding.exists(line);
    endfunction

    virtual function bit done();
      return apb_done && !round_on;
    endfunction

    // WAITS
    task wait_done(mkl1_core_op ops[$], string what);
      longint unsigned start = now();
      bit all;
      do begin
        all = 1'b1;
        foreach (ops[i]) if (ops[i] != null && !ops[i].completed) all = 1'b0;
        if (!all) bus.wait_cycles(2);
      end while (!all && now() - start < WaitLimit);
      if (!all) test_error($sformatf("%s did not complete within %0d cycles", what, WaitLimit));
    endtask

    function bit waiting_grant(line_addr_t line, bit hw);
      mkl1_pf_monitor m = mon();
      return m.latest.exists(line) && m.latest[line].hw == hw && !m.latest[line].granted;
    endfunction

    // ROUNDS
    task play_round(int unsigned r);
      mkl1_pf_monitor m = mon();
      paddr_t first = PfRegion + 48'h0600_0000 + paddr_t'(r) * 2 * 4096 + 8 * LineBytes;
      paddr_t own = PfRegion + 48'h0680_0000 + paddr_t'(r) * 2 * 4096;
      line_addr_t x = line_of(first) + line_addr_t'(TrainLines);
      line_addr_t held[$];
      mkl1_core_op ops[$];
      mkl1_core_op store_op;
      mkl1_core_op fence_op;
      logic [31:0] counts_before[5];
      logic [31:0] counts_after[5];
      longint unsigned start;
      longint unsigned request_cycle;
      longint unsigned late_before = m.late;
      longint unsigned uncertain_before = m.uncertain;
      int unsigned held_open;
      bit in_window;
      string label = $sformatf("round %0d, line %011h", r, x);

      round_on = 1'b1;
      read_pf_counters(counts_before);

      // three ownership requests of thread 1, held at the home
      holding[x] = 1'b1;
      for (int k = 0; k < int'(HeldStores); k++) begin
        held.push_back(line_of(own) + line_addr_t'(k));
        holding[held[k]] = 1'b1;
        ops.push_back(queue_op(1, OpStore, own + paddr_t'(k * LineBytes)));
      end
      wait_done(ops, $sformatf("%s: thread 1's stores to its own lines", label));
      start = now();
      do begin
        held_open = 0;
        foreach (held[k]) if (waiting_grant(held[k], 1'b0)) held_open++;
        if (held_open < HeldStores) bus.wait_cycles(1);
      end while (held_open < HeldStores && now() - start < WaitLimit);

      // thread 0's stream, whose first prefetch is X
      ops.delete();
      for (int i = 0; i < int'(TrainLines); i++) ops.push_back(queue_op(0, OpLoad, first + paddr_t'(i * LineBytes)));
      wait_done(ops, $sformatf("%s: thread 0's training loads", label));
      start = now();
      while (!waiting_grant(x, 1'b1) && now() - start < WaitLimit) bus.wait_cycles(1);
      request_cycle = waiting_grant(x, 1'b1) ? m.latest[x].cycle : 0;

      // the store to X, then room for none of its lookups until X's fill
      store_op = queue_op(1, OpStore, mkl1_tb_pkg::line_base(x) | 16);
      wait_done('{store_op}, $sformatf("%s: thread 1's store", label));
      held_open = 0;
      foreach (held[k]) if (waiting_grant(held[k], 1'b0)) held_open++;
      in_window = request_cycle != 0 && store_op.completed && store_op.accept_cycle > request_cycle &&
          waiting_grant(x, 1'b1) && held_open == HeldStores;
      bus.wait_cycles(LookupWait);
      holding.delete(x);
      start = now();
      while (!(m.latest.exists(x) && m.latest[x].acked) && now() - start < WaitLimit) bus.wait_cycles(1);
      bus.wait_cycles(8);
      foreach (held[k]) holding.delete(held[k]);
      fence_op = queue_op(1, OpFence, '0);
      wait_done('{fence_op}, $sformatf("%s: thread 1's FENCE", label));
      bus.wait_cycles(40);
      read_pf_counters(counts_after);

      $display("test: %s: prefetch sent at %0d, thread 1's store taken at %0d with %0d of its ownership requests held, counters 58, 60, 61 moved by %0d, %0d, %0d; at the ports %0d late and %0d unclear first uses",
               label, request_cycle, store_op.accept_cycle, held_open, counts_after[1] - counts_before[1], counts_after[3] - counts_before[3],
               counts_after[4] - counts_before[4], m.late - late_before, m.uncertain - uncertain_before);
      if (!in_window) begin
        test_error($sformatf("%s: thread 1's store was not taken between a hardware prefetch's request and its grant with %0d ownership requests of its thread held, so the case was not reached",
                             label, HeldStores));
      end else begin
        reached++;
        if (counts_after[4] != counts_before[4])
          test_error($sformatf("%s: COUNTER[61] rose by %0d, but thread 1 had one miss queue entry free from before its store until after X's fill, so the store could not join the prefetch",
                               label, counts_after[4] - counts_before[4]));
        if (counts_after[3] != counts_before[3])
          test_error($sformatf("%s: COUNTER[60] rose by %0d with no load of the prefetched lines", label, counts_after[3] - counts_before[3]));
        if (m.late != late_before || m.uncertain != uncertain_before + 1)
          test_error($sformatf("%s: the port monitor took the store as %0d late and %0d unclear first uses, expected one unclear, since the ports do not show the room",
                               label, m.late - late_before, m.uncertain - uncertain_before));
      end
      round_on = 1'b0;
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5];
      if (!settings.counters || !settings.prefetch) begin
        test_error("this test needs a build with the counters and the prefetcher");
        return;
      end
      counters_start();
      prefetch_on(8'h01, Distance);
      for (int r = 0; r < int'(Rounds); r++) play_round(r);
      settle(40);
      read_pf_counters(values);
      check_pf_counters(values);
      if (mon().exact_lost[0] != 0) test_error("thread 0's stream table was not kept exact");
      need("stores without room taken while a prefetch of their line waited for its data", reached, Rounds);
      mon().report("test");
    endtask
  endclass

  function automatic mkl1_program make_pf_monitor_test(string name);
    case (name)
      "pf_upgrade_hit": begin pf_upgrade_hit_test t = new(); return t; end
      "pf_store_join_room": begin pf_store_join_room_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_pf_monitor_test_names(ref string names[$]);
    names = {names, "pf_upgrade_hit", "pf_store_join_room"};
  endfunction
