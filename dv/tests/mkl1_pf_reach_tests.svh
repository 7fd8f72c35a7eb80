  // ---------------------------------------------------------------------------
  // MAINPREFETCH DROPS AT THE TOP LEVEL
  // ---------------------------------------------------------------------------
  // A load stream of thread 0 with stride +1 is trained over fresh lines, and
  // a line of another thread is arranged in the set of the line that the
  // stream asks for K accesses in. The stream cannot ask for line K + d (d the
  // distance) before its access K has trained it, so what the arranged line
  // looks like from then on decides the MainPrefetch pass of that line. Each
  // round moves the arrangement by a few cycles against the stream, and the
  // ports tell which rounds sent the prefetch.
  localparam paddr_t ReachStreams = PfRegion + 48'h0a00_0000;
  localparam paddr_t ReachOthers = PfRegion + 48'h0b00_0000;
  localparam int unsigned ReachAsking = 5;  // the access K that lets the stream ask for the target
  localparam int unsigned ReachTail = 3;  // accesses from the target on
  localparam int unsigned ReachWait = 5000;

  class pf_reach_round;
    int unsigned index;
    int unsigned trigger;  // stream access whose first acceptance, or completion, starts the delay
    bit from_completion;
    int unsigned delay;
    paddr_t first;  // the stream's first line
    line_addr_t target;  // the line that access K lets the stream ask for
    mkl1_core_op stream_ops[$];
    longint unsigned start_cycle;
    longint unsigned acted_cycle;  // the arrangement, planted or issued
    bit early;  // acted before access K was first taken
    longint unsigned asking_cycle;  // access K first taken without a replay
    longint unsigned writeback_cycle;  // the target's WriteBack
    longint unsigned demand_cycle;  // the target's own access first taken
    longint unsigned read_cycle;  // first read of the target at the ports, 0 when none before its access
    logic [31:0] counters_before[4];
    logic [31:0] counters_after[4];
  endclass

  // The acceptance of each access whose outcome was not a replay, which is
  // the earliest pass that can train its thread's stream. An outcome comes
  // three cycles after its acceptance.
  class pf_reach_watch extends mkl1_observer;
    longint unsigned kept[int unsigned];
    mkl1_link_msg from_home[$];  // snoops and responses toward this cache

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (outcome != OutReplay && !kept.exists(op.id)) kept[op.id] = cycle - 3;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      if (msg.link inside {LinkSnp, LinkL2Rsp}) from_home.push_back(msg);
    endfunction

    function mkl1_link_msg first_snoop(line_addr_t line, longint unsigned from);
      foreach (from_home[i])
      if (from_home[i].link == LinkSnp && from_home[i].line == line && from_home[i].cycle >= from) return from_home[i];
      return null;
    endfunction

    function mkl1_link_msg first_wback(line_addr_t line, longint unsigned from);
      foreach (from_home[i])
      if (from_home[i].link == LinkL2Rsp && from_home[i].l2_rsp.op == RspWbAck && from_home[i].line == line &&
          from_home[i].cycle >= from)
        return from_home[i];
      return null;
    endfunction

    function longint unsigned first_kept(mkl1_core_op op);
      return kept.exists(op.id) ? kept[op.id] : 0;
    endfunction
  endclass

  virtual class pf_reach_test extends err_test;
    mkl1_core_op queued[MaxThreads][$];
    longint unsigned due[MaxThreads][$];
    mkl1_peer_op peer_queue[$];
    pf_reach_round rounds[$];
    int unsigned distance;
    int unsigned target_index;
    int unsigned stream_length;
    bit excusing;
    pf_reach_watch watch;

    virtual function void build();
      watch = new();
      mkl1_test_registry::add_observer(watch);
    endfunction

    virtual function void configure(mkl1_tb_config settings);
      settings.issue_pct = 100;
      settings.peer_pct = 0;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
    endfunction

    // OPERATIONS
    // Requests are queued per thread and offered from their due cycle on.
    function mkl1_core_op queue_op(int unsigned t, op_e kind, paddr_t addr, longint unsigned at = 0);
      mkl1_core_op op;
      if (t >= threads) return null;
      op = new(t, kind, addr, SizeDouble, kind == OpStore ? unique_data() : '0);
      queued[t].push_back(op);
      due[t].push_back(at);
      return op;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (queued[thread].size() == 0 || cycle + 1 < due[thread][0]) return null;
      void'(due[thread].pop_front());
      return queued[thread].pop_front();
    endfunction

    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      if (peer_queue.size() == 0) return null;
      return peer_queue.pop_front();
    endfunction

    function bit all_done(mkl1_core_op ops[$]);
      foreach (ops[i]) if (ops[i] != null && !ops[i].completed) return 1'b0;
      return 1'b1;
    endfunction

    // Waits by clock edge rather than through the register bus, whose
    // driver would queue the waits of parallel tasks one behind the other.
    task ticks(int unsigned count);
      repeat (count) mkl1_tb_backdoor_pkg::settle();
    endtask

    task wait_done(mkl1_core_op ops[$], string what);
      longint unsigned start = now();
      while (!all_done(ops) && now() - start < ReachWait) ticks(1);
      if (!all_done(ops)) test_error($sformatf("%s: requests still open after %0d cycles", what, ReachWait));
    endtask

    task wait_completed(mkl1_core_op op, string what);
      longint unsigned start = now();
      while (!op.completed && now() - start < ReachWait) ticks(1);
      if (!op.completed) test_error($sformatf("%s: %s not completed after %0d cycles", what, op.image(), ReachWait));
    endtask

    // Waits for the round's trigger access and its delay.
    task wait_trigger(pf_reach_round r);
      mkl1_core_op op = r.stream_ops[r.trigger];
      string what = $sformatf("round %0d", r.index);
      if (r.from_completion) wait_completed(op, what);
      else wait_taken(op, what);
      ticks(r.delay);
    endtask

    task wait_taken(mkl1_core_op op, string what);
      longint unsigned start = now();
      while (op.accepts == 0 && now() - start < ReachWait) ticks(1);
      if (op.accepts == 0) test_error($sformatf("%s: %s not taken after %0d cycles", what, op.image(), ReachWait));
    endtask

    // Thread t writes a line and drains it, or reads it, so that the line
    // is held in M or in a clean state.
    task hold_line(int unsigned t, paddr_t addr, bit dirty, string what);
      mkl1_core_op ops[$];
      ops.push_back(queue_op(t, dirty ? OpStore : OpLoad, addr));
      ops.push_back(queue_op(t, OpFence, '0));
      wait_done(ops, what);
    endtask

    // STREAM
    function paddr_t stream_address(pf_reach_round r, int unsigned index);
      return r.first + paddr_t'(index * LineBytes + (index % WordsPerLine) * WordBytes);
    endfunction

    function void queue_stream(pf_reach_round r, int unsigned from, int unsigned to);
      for (int unsigned i = from; i < to; i++) r.stream_ops.push_back(queue_op(0, OpLoad, stream_address(r, i)));
    endfunction

    function void place_round(pf_reach_round r, int unsigned index);
      int unsigned offset = 8 + (index % 4) * 8;
      r.index = index;
      r.first = ReachStreams + paddr_t'(index) * 2 * 4096 + paddr_t'(offset) * LineBytes;
      r.target = line_of(r.first) + line_addr_t'(target_index);
    endfunction

    // The first read of the target sent before its own access was taken
    function void find_read(pf_reach_round r);
      longint unsigned last = r.demand_cycle == 0 ? now() : r.demand_cycle;
      r.read_cycle = 0;
      foreach (ports.requests[i]) begin
        mkl1_link_msg msg = ports.requests[i];
        if (msg.cycle < r.start_cycle || msg.cycle > last || msg.line != r.target) continue;
        if (msg.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique}) begin
          r.read_cycle = msg.cycle;
          return;
        end
      end
    endfunction

    function longint unsigned request_cycle(l2_req_op_e op, line_addr_t line, longint unsigned from);
      foreach (ports.requests[i])
      if (ports.requests[i].cycle >= from && ports.requests[i].line == line && ports.requests[i].req.op == op)
        return ports.requests[i].cycle;
      return 0;
    endfunction

    // Waits until no read of this cache is open, so that no pass is left
    // between the reads of the pass counters.
    task wait_quiet(string what);
      longint unsigned start = now();
      while (ports.open_read.num() != 0 && now() - start < ReachWait) ticks(8);
      if (ports.open_read.num() != 0) test_error($sformatf("%s: reads still open after %0d cycles", what, ReachWait));
      ticks(2 * settings.l2_latency + 40);
    endtask

    // COUNTERS
    // 56 errors, 57 MainPrefetch passes, 58 of them sent, 59 dropped
    task read_reach_counters(output logic [31:0] values[4]);
      for (int n = 0; n < 4; n++) reg_read(CounterAddr + 12'(4 * (CountError + n)), values[n]);
    endtask

    function void check_pass_counts(pf_reach_round r);
      longint unsigned passes = r.counters_after[1] - r.counters_before[1];
      longint unsigned sent = r.counters_after[2] - r.counters_before[2];
      longint unsigned dropped = r.counters_after[3] - r.counters_before[3];
      if (passes != sent + dropped)
        test_error($sformatf("round %0d: COUNTER[57] moved by %0d passes, but COUNTER[58] by %0d sent and COUNTER[59] by %0d dropped",
                             r.index, passes, sent, dropped));
      if (r.read_cycle == 0 && dropped == 0)
        test_error($sformatf("round %0d: no prefetch of line %011h went out, yet COUNTER[59] counts no dropped pass",
                             r.index, r.target));
    endfunction

    // The monitor counts a line of a confident stream that was neither
    // asked for nor excused by activity in its set as skipped. A planted
    // tag error is not seen at the ports, so its set is marked busy in
    // the monitor while the bad tag stands.
    task excuse_set(int unsigned set);
      excusing = 1'b1;
      fork
        begin
          while (excusing) begin
            mon().set_activity[set_idx_t'(set)] = now();
            ticks(1);
          end
        end
      join_none
    endtask

    function mkl1_pf_monitor mon();
      return mkl1_pf_pkg::monitor;
    endfunction

    function void need(string what, longint unsigned seen, longint unsigned least);
      $display("test: %s: %0d (at least %0d)", what, seen, least);
      if (seen < least) test_error($sformatf("%s: %0d, expected at least %0d, so the case was not reached", what, seen, least));
    endfunction

    // Thread 0's stream must be on at the distance the run was given.
    task expect_prefetch_on();
      logic [31:0] value;
      reg_read(PrefetchCtrlAddr, value);
      if (!value[0]) test_error($sformatf("PREFETCH_CTRL reads %08h, thread 0's prefetcher is off (+pf_enable)", value));
      distance = int'(value[10:8]) + 1;
      target_index = ReachAsking + distance;
      stream_length = target_index + ReachTail;
    endtask

    function bit build_fits();
      if (!settings.prefetch || !settings.counters || !settings.secded) begin
        test_error("this test needs the full build");
        return 1'b0;
      end
      if (!settings.pf_program || !settings.pf_enable[0]) begin
        test_error("this test needs thread 0's prefetcher on (+pf_enable)");
        return 1'b0;
      end
      return backdoor_ready();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TAG PARITY ERROR UNDER A STREAM
  // ---------------------------------------------------------------------------
  // Thread 1 holds line X, clean or dirty, in the set of the stream's target,
  // and X's tag is flipped while the stream runs. A pass that reads the bad
  // tag drops its prefetch and reports nothing, so the error is reported
  // only by the target's own access, once, and every round ends with one
  // report whether or not the prefetch went out. A plant made before access
  // K was taken comes before any pass of the target, so that round must
  // send no prefetch of it.
  class pf_reach_tag_parity_test extends pf_reach_test;
    // Three rounds plant before access K is first taken, even though it may
    // replay, and the rest from its completion on. The pass of the target
    // was seen about 50 cycles after that completion.
    localparam int unsigned Rounds = 16;
    localparam int unsigned EarlyRounds = 3;
    localparam int unsigned DelayStep = 6;
    int unsigned early_dropped;
    int unsigned late_dropped;
    int unsigned sent_rounds;

    function paddr_t other_line(pf_reach_round r);
      return ReachOthers + paddr_t'(r.index) * 4096 + paddr_t'(set_of(mkl1_tb_pkg::line_base(r.target))) * LineBytes;
    endfunction

    // Flips the tag of X once the trigger access has been taken and the
    // delay has passed.
    task plant(pf_reach_round r, paddr_t other, int unsigned bit_index, bit dirty, output int way, output entry_t good);
      wait_trigger(r);
      flip_tag(other, bit_index, way, good);
      r.early = r.stream_ops[ReachAsking].accepts == 0;
      r.acted_cycle = now();
      if (way >= 0) excuse_set(set_of(other));
      if (dirty && way >= 0) ref_checker.l1_line_dropped(line_of(other), MesiM, now());
    endtask

    task play(pf_reach_round r);
      string what = $sformatf("round %0d", r.index);
      paddr_t other = other_line(r);
      bit dirty = r.index % 2 == 1;
      int unsigned bit_index = (r.index / 2) % 2 == 0 ? tag_bits : 2 + r.index % 7;
      int unsigned kind = dirty ? 4 : 3;
      logic [31:0] kinds[8], way_counts[8];
      mkl1_core_op tail[$];
      mkl1_core_op again;
      mkl1_peer_op peer;
      mkl1_link_msg answer;
      longint unsigned from;
      int way;
      entry_t good;

      hold_line(1, other | 8, dirty, what);
      read_counts();
      kinds = kind_count;
      way_counts = way_count;
      read_reach_counters(r.counters_before);
      r.start_cycle = now();

      // the stream up to the access before the target, with the plant beside it
      queue_stream(r, 0, target_index);
      fork
        wait_done(r.stream_ops, what);
        plant(r, other, bit_index, dirty, way, good);
      join
      if (way < 0) return;
      r.asking_cycle = watch.first_kept(r.stream_ops[ReachAsking]);

      // Every pass of the target is over by now. Only a core access may
      // report the error.
      bus.wait_cycles(4 * settings.l2_latency + 40);
      expect_counted(kind, way, kinds, way_counts, {what, ", before the target's access"}, 0);

      // the target and the accesses behind it
      queue_stream(r, target_index, stream_length);
      tail = r.stream_ops[target_index:$];
      wait_taken(tail[0], what);
      r.demand_cycle = tail[0].accept_cycle;
      wait_done(tail, what);
      excusing = 1'b0;
      find_read(r);
      bus.wait_cycles(8);
      expect_counted(kind, way, kinds, way_counts, what);
      expect_status_bit(dirty ? 1 : 2, what);
      expect_log(kind, set_of(other), way, 0, tag_line(good ^ (entry_t'(1) << bit_index), set_of(other)), 1'b0, what);

      // X is gone: a clean X is read again, and a snoop of a dirty X gets
      // no data.
      from = now();
      if (dirty) begin
        peer = new(PeerRead, other | 16);
        peer_queue.push_back(peer);
        while (peer.cycle == 0 && now() - from < ReachWait) ticks(1);
        answer = links.answer_of(other, from);
        if (answer == null) test_error($sformatf("%s: no snoop answer for the lost line %011h", what, line_of(other)));
        else if (answer.l1_rsp.data_follows || answer.l1_rsp.final_state != MesiI)
          test_error($sformatf("%s: the snoop of the lost line got final state %s with data %0d, expected I without data",
                               what, answer.l1_rsp.final_state.name(), answer.l1_rsp.data_follows));
      end
      again = queue_op(1, OpLoad, other | 24);
      wait_done('{again}, what);
      if (ports.reads_of(line_of(other), from) == 0)
        test_error($sformatf("%s: line %011h was not read again after its tag error", what, line_of(other)));

      wait_quiet(what);
      read_reach_counters(r.counters_after);
      if (r.counters_after[0] - r.counters_before[0] != 1)
        test_error($sformatf("%s: COUNTER[56] moved by %0d errors, expected 1", what,
                             r.counters_after[0] - r.counters_before[0]));
      check_pass_counts(r);
      clear_status(what);

      // an empty cache for the next round
      maintain(32'h8 | 32'(MaintFlush));
    endtask

    function void evaluate(pf_reach_round r);
      bit dropped = r.read_cycle == 0;
      $display("test: round %0d, tag of the line beside %011h flipped at %0d, %0d cycles after access %0d was %s; access %0d taken without a replay at %0d; %s; the target's own access taken at %0d; counters 57 to 59 moved by %0d, %0d, %0d",
               r.index, r.target, r.acted_cycle, r.delay, r.trigger, either(r.from_completion, "completed", "first taken"),
               ReachAsking, r.asking_cycle,
               dropped ? "no prefetch of the target went out" : $sformatf("its prefetch went out at %0d", r.read_cycle),
               r.demand_cycle, r.counters_after[1] - r.counters_before[1], r.counters_after[2] - r.counters_before[2],
               r.counters_after[3] - r.counters_before[3]);
      if (r.early && !dropped)
        test_error($sformatf("round %0d: the tag in the set of line %011h was bad from %0d, before access %0d was taken at %0d, yet the line's prefetch went out at %0d",
                             r.index, r.target, r.acted_cycle, ReachAsking, r.asking_cycle, r.read_cycle));
      if (dropped && r.early) early_dropped++;
      if (dropped && !r.early) late_dropped++;
      if (!dropped) sent_rounds++;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      if (!build_fits()) return;
      expect_prefetch_on();
      reg_write(ErrIrqEnableAddr, 32'h1f);
      reg_write(CounterCtrlAddr, 32'h3);
      for (int unsigned i = 0; i < Rounds; i++) begin
        pf_reach_round r = new();
        place_round(r, i);
        r.trigger = i < EarlyRounds ? ReachAsking - EarlyRounds + i : ReachAsking;
        r.from_completion = i >= EarlyRounds;
        r.delay = i < EarlyRounds ? 0 : (i - EarlyRounds) * DelayStep;
        rounds.push_back(r);
        play(r);
        evaluate(r);
      end
      reg_write(ErrIrqEnableAddr, 32'h0);
      need("rounds planted before access K was first taken, each without a prefetch of the target", early_dropped, 1);
      need("rounds planted after access K completed whose prefetch of the target still did not go out", late_dropped, 1);
      need("rounds whose prefetch of the target went out, its pass ahead of the plant", sent_rounds, 1);
      mon().report("test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // EVICTING LINE UNDER A STREAM
  // ---------------------------------------------------------------------------
  // Thread 1 holds the stream's target in M and invalidates it by address
  // (OpCboInval), whose own pass marks the line evicting until an eviction
  // read moves it to a write-back buffer. A clean by address leaves the line
  // without the mark, so it is not used for the target. Four other threads
  // first clean a dirty line each by address, and a WriteClean buffer stays
  // busy until its WbAck, so the target stays marked for about one L2 round
  // trip. The run uses distance 1, so the stream asks for the target within
  // a few cycles of access K and waits for no room.
  //
  // A pass of the target finds it present in M (before the CBO), evicting,
  // or gone to its buffer, where the prefetch's miss waits for the WbAck. No
  // read of the target may leave before its WriteBack, and the target's own
  // access must return thread 1's data. A round whose CBO pass came before
  // the first pass that access K could have trained, whose WriteBack came
  // after it, and that sent no prefetch of the target before its own access,
  // had the target's pass while the line was marked evicting.
  class pf_reach_evicting_test extends pf_reach_test;
    // Access K was seen to train about 330 cycles after access K - 1 was
    // first taken, two round trips of the L2, and the target stays marked
    // for about 160 cycles, so the CBO is swept from 160 to 336 cycles
    // after that acceptance.
    localparam int unsigned Rounds = 12;
    localparam int unsigned Blockers = 4;
    localparam int unsigned FirstDelay = 160;
    localparam int unsigned DelayStep = 16;
    // The CBO hands its line to the maintenance engine in its S2, and the
    // engine's lookup pass marks it. That pass takes the next core slot
    // after waiting four cycles, so 16 cycles from the CBO's acceptance is
    // a testbench margin, not a figure of the specification.
    localparam longint unsigned MarkCycles = 16;
    localparam longint unsigned MinLead = 7;  // an event's earliest pass in S2, from the monitor
    int unsigned marked_rounds;
    int unsigned after_rounds;
    int unsigned other_rounds;

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      settings.l2_latency = 150;
    endfunction

    function paddr_t blocker_line(pf_reach_round r, int unsigned b);
      return ReachOthers + 48'h0010_0000 + paddr_t'(r.index) * 4096 + paddr_t'(56 + b) * LineBytes;
    endfunction

    task play(pf_reach_round r);
      string what = $sformatf("round %0d", r.index);
      paddr_t target_addr = mkl1_tb_pkg::line_base(r.target) | 16;
      mkl1_core_op holds[$];
      mkl1_core_op cbos[$];
      mkl1_core_op cbo;
      mkl1_core_op tail[$];
      longint unsigned start;

      // the target and the blockers in M
      holds.push_back(queue_op(1, OpStore, target_addr));
      holds.push_back(queue_op(1, OpFence, '0));
      for (int unsigned b = 0; b < Blockers; b++) begin
        holds.push_back(queue_op(2 + b, OpStore, blocker_line(r, b) | 8));
        holds.push_back(queue_op(2 + b, OpFence, '0));
      end
      wait_done(holds, what);
      read_reach_counters(r.counters_before);
      r.start_cycle = now();

      // the stream up to the access before the target, and the CBOs beside it
      queue_stream(r, 0, target_index);
      fork
        wait_done(r.stream_ops, what);
        begin
          wait_trigger(r);
          for (int unsigned b = 0; b < Blockers; b++) cbos.push_back(queue_op(2 + b, OpCboClean, blocker_line(r, b)));
          wait_done(cbos, what);
          cbo = queue_op(1, OpCboInval, target_addr);
          wait_done('{cbo}, what);
          r.acted_cycle = cbo.accept_cycle;
        end
      join
      r.asking_cycle = watch.first_kept(r.stream_ops[ReachAsking]);

      // the target's write-back and its WbAck
      start = now();
      while (request_cycle(ReqWriteBack, r.target, r.start_cycle) == 0 && now() - start < ReachWait) ticks(1);
      r.writeback_cycle = request_cycle(ReqWriteBack, r.target, r.start_cycle);
      if (r.writeback_cycle == 0) test_error($sformatf("%s: line %011h was not written back after its CBO", what, r.target));
      ticks(settings.l2_latency + 40);

      // the target and the accesses behind it
      queue_stream(r, target_index, stream_length);
      tail = r.stream_ops[target_index:$];
      wait_taken(tail[0], what);
      r.demand_cycle = tail[0].accept_cycle;
      wait_done(tail, what);
      find_read(r);
      if (r.read_cycle != 0 && r.writeback_cycle != 0 && r.read_cycle < r.writeback_cycle)
        test_error($sformatf("%s: line %011h was read at %0d while this cache held it in M, before its WriteBack at %0d",
                             what, r.target, r.read_cycle, r.writeback_cycle));

      wait_quiet(what);
      read_reach_counters(r.counters_after);
      check_pass_counts(r);
      maintain(32'h8 | 32'(MaintFlush));
    endtask

    function void evaluate(pf_reach_round r);
      longint unsigned earliest = r.asking_cycle + MinLead;
      bit marked = r.read_cycle == 0 && r.asking_cycle != 0 && r.acted_cycle + MarkCycles <= earliest &&
          r.writeback_cycle > earliest;
      $display("test: round %0d, CBO of %011h taken at %0d, %0d cycles after access %0d was first taken; access %0d taken without a replay at %0d; WriteBack at %0d; %s; the target's own access taken at %0d; counters 57 to 59 moved by %0d, %0d, %0d%s",
               r.index, r.target, r.acted_cycle, r.delay, r.trigger, ReachAsking, r.asking_cycle, r.writeback_cycle,
               r.read_cycle == 0 ? "no prefetch of the target went out" : $sformatf("its prefetch went out at %0d", r.read_cycle),
               r.demand_cycle, r.counters_after[1] - r.counters_before[1], r.counters_after[2] - r.counters_before[2],
               r.counters_after[3] - r.counters_before[3], marked ? "; the pass met the line marked evicting" : "");
      if (marked) marked_rounds++;
      else if (r.read_cycle != 0) after_rounds++;
      else other_rounds++;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      if (!build_fits()) return;
      if (threads < 2 + Blockers) begin
        test_error($sformatf("this test needs %0d threads", 2 + Blockers));
        return;
      end
      expect_prefetch_on();
      reg_write(CounterCtrlAddr, 32'h3);
      for (int unsigned i = 0; i < Rounds; i++) begin
        pf_reach_round r = new();
        place_round(r, i);
        r.trigger = ReachAsking - 1;
        r.delay = FirstDelay + i * DelayStep;
        rounds.push_back(r);
        play(r);
        evaluate(r);
      end
      $display("test: %0d rounds whose pass met the target marked evicting, %0d whose prefetch went out after the write-back, %0d others",
               marked_rounds, after_rounds, other_rounds);
      need("rounds whose pass met the target marked evicting", marked_rounds, 1);
      need("rounds whose prefetch of the target went out after its write-back", after_rounds, 1);
      mon().report("test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // SNOOP OF A LINE LOST UNDER ITS WRITECLEAN
  // ---------------------------------------------------------------------------
  // Thread 0 holds line Y in M, the peer writes Y, and thread 0 then cleans
  // Y by address. The home takes the peer's request first and holds its
  // snoop, so Y's WriteClean leaves and waits for its WbAck behind it. Y's
  // tag is flipped between the WriteClean and the snoop. In even rounds the
  // snoop lookup itself finds the bad tag, and in odd rounds a load of
  // thread 2 in Y's set finds it first. Either way Y leaves the array with
  // its data lost, and the snoop meets only the WriteClean copy, which
  // cannot give data. The snoop must be answered I without data, the error
  // reported once as a tag error on a dirty line, the WriteClean
  // acknowledged, and a later load of Y must read the line again.
  class snoop_lost_writeclean_test extends pf_reach_test;
    localparam int unsigned Rounds = 8;
    localparam int unsigned SnoopHold = 60;
    localparam int unsigned DelayStep = 6;
    int unsigned reached;

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      settings.l2_latency = 30;
      settings.snoop_delay = SnoopHold;
    endfunction

    task play(int unsigned index);
      string what = $sformatf("round %0d", index);
      paddr_t line_y = ReachOthers + 48'h0020_0000 + paddr_t'(index) * 4096 + paddr_t'(20 + index) * LineBytes;
      paddr_t line_z = line_y + 48'h0008_0000;
      bit by_core = index % 2 == 1;
      int unsigned delay = (index / 2) * DelayStep;
      logic [31:0] kinds[8], way_counts[8];
      mkl1_core_op ops[$];
      mkl1_core_op clean;
      mkl1_core_op again;
      mkl1_peer_op peer;
      mkl1_link_msg snoop;
      mkl1_link_msg wback;
      mkl1_link_msg answer;
      longint unsigned start;
      longint unsigned writeclean;
      longint unsigned flipped;
      int way;
      entry_t good;

      // Y dirty, and Z of the same set present
      hold_line(0, line_y | 8, 1'b1, what);
      hold_line(2, line_z, 1'b0, what);
      read_counts();
      kinds = kind_count;
      way_counts = way_count;
      start = now();

      // the peer's write first, then the clean
      peer = new(PeerWrite, line_y | 24, unique_data());
      peer_queue.push_back(peer);
      ticks(4);
      clean = queue_op(0, OpCboClean, line_y);
      wait_done('{clean}, what);
      while (request_cycle(ReqWriteClean, line_of(line_y), start) == 0 && now() - start < ReachWait) ticks(1);
      writeclean = request_cycle(ReqWriteClean, line_of(line_y), start);
      if (writeclean == 0) begin
        test_error($sformatf("%s: no WriteClean of line %011h after its clean", what, line_of(line_y)));
        return;
      end

      // the bad tag, found by the snoop or by a load of Z
      ticks(delay);
      flip_tag(line_y, tag_bits, way, good);
      if (way < 0) return;
      flipped = now();
      ref_checker.l1_line_dropped(line_of(line_y), MesiM, now());
      if (by_core) begin
        again = queue_op(2, OpLoad, line_z | 16);
        wait_done('{again}, what);
      end

      // the snoop, the peer's write and the WbAck
      while (peer.cycle == 0 && now() - start < ReachWait) ticks(1);
      if (peer.cycle == 0) test_error($sformatf("%s: the peer's write of line %011h did not finish", what, line_of(line_y)));
      snoop = watch.first_snoop(line_of(line_y), start);
      answer = links.answer_of(line_y, start);
      wait_quiet(what);
      wback = watch.first_wback(line_of(line_y), writeclean);
      if (snoop == null || answer == null) begin
        test_error($sformatf("%s: no snoop of line %011h, or no answer", what, line_of(line_y)));
      end else begin
        $display("test: round %0d, %s: WriteClean at %0d, tag flipped at %0d, %s at %0d, answered at %0d %s %s data, WbAck at %0d",
                 index, either(by_core, "found by a load", "found by the snoop"), writeclean, flipped,
                 snoop.snp.op.name(), snoop.cycle, answer.cycle, answer.l1_rsp.final_state.name(),
                 answer.l1_rsp.data_follows ? "with" : "without", wback == null ? 0 : wback.cycle);
        if (snoop.cycle <= flipped || (by_core && snoop.cycle <= again.accept_cycle + 3))
          test_error($sformatf("%s: the snoop came at %0d, before the bad tag was in place or found", what, snoop.cycle));
        else if (wback != null && wback.cycle < snoop.cycle)
          test_error($sformatf("%s: the WriteClean was acknowledged at %0d, before the snoop at %0d", what, wback.cycle,
                               snoop.cycle));
        else if (answer.l1_rsp.data_follows || answer.l1_rsp.final_state != MesiI)
          test_error($sformatf("%s: the snoop of the lost line got %s with data %0d, expected I without data", what,
                               answer.l1_rsp.final_state.name(), answer.l1_rsp.data_follows));
        else reached++;
      end
      if (wback == null) test_error($sformatf("%s: the WriteClean of line %011h was not acknowledged", what, line_of(line_y)));

      // one report of a dirty line's tag error
      expect_counted(4, way, kinds, way_counts, what);
      expect_status_bit(1, what);
      expect_log(4, set_of(line_y), way, 0, tag_line(good ^ (entry_t'(1) << tag_bits), set_of(line_y)), 1'b0, what);
      clear_status(what);

      // Y is read again
      start = now();
      again = queue_op(0, OpLoad, line_y | 8);
      wait_done('{again}, what);
      if (ports.reads_of(line_of(line_y), start) == 0)
        test_error($sformatf("%s: line %011h was not read again after its tag error", what, line_of(line_y)));
      maintain(32'h8 | 32'(MaintFlush));
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      if (!settings.secded || !backdoor_ready()) begin
        test_error("this test needs the full build");
        return;
      end
      reg_write(ErrIrqEnableAddr, 32'h1f);
      for (int unsigned i = 0; i < Rounds; i++) play(i);
      reg_write(ErrIrqEnableAddr, 32'h0);
      need("rounds whose snoop met the lost line's WriteClean and was answered I without data", reached, Rounds);
    endtask
  endclass

  function automatic mkl1_program make_pf_reach_test(string name);
    case (name)
      "pf_reach_tag_parity": begin pf_reach_tag_parity_test t = new(); return t; end
      "pf_reach_evicting": begin pf_reach_evicting_test t = new(); return t; end
      "snoop_lost_writeclean": begin snoop_lost_writeclean_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_pf_reach_test_names(ref string names[$]);
    names = {names, "pf_reach_tag_parity", "pf_reach_evicting", "snoop_lost_writeclean"};
  endfunction
