  // ---------------------------------------------------------------------------
  // WRITE-HALF ROOM AND QUEUED PREFETCHES
  // ---------------------------------------------------------------------------
  localparam longint unsigned ParkedLoadBound = 64;  // cycles from a fill to the completion of its parked load
  localparam int unsigned WayDisableBound = 600;

  // The progress watch with the SnpShared of each line
  class room_watch extends progress_watch;
    longint unsigned shared_snoops[line_addr_t][$];

    virtual function void link_message(mkl1_link_msg msg);
      super.link_message(msg);
      if (msg.link == LinkSnp && msg.snp.op == SnpShared) shared_snoops[msg.line].push_back(msg.cycle);
    endfunction

    // the first Comp or CompData of a line from a cycle on, NoCycle when none
    function longint unsigned grant_after(line_addr_t line, longint unsigned from);
      longint unsigned comp = comp_after(line, from);
      longint unsigned fill = fill_after(line, from);
      return comp < fill ? comp : fill;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // LR/SC LOOP BESIDE AMO STREAMS
  // ---------------------------------------------------------------------------
  // Threads 1 to 7 run back-to-back AMOs on the even words of lines they own,
  // so their write halves keep the side unit's queue near full, while thread
  // 0 runs LR/SC increment loops on a line of its own that the peer keeps
  // reading. A peer read takes the line back to S, so the next SC of thread 0
  // upgrades it and parks, and the woken SC meets the AMO stream. Every LR or
  // SC of thread 0 that parked must complete within 64 cycles of the Comp or
  // CompData of its line that followed its first park, and every SC must
  // succeed, since no other thread and no peer write touches the line. The
  // case counts are the woken SCs taken while the AMOs of the 16 cycles
  // before them filled at least half of the slots, the SnpShared of thread
  // 0's line and the AMOs taken in the cycle after another.
  class room_lrsc_amo_test extends mkl1_test_base;
    int unsigned loops = 48;
    int unsigned attempt_limit = 200;
    longint unsigned cycle_limit = 60000;
    room_watch watch;
    rmw_stream_watch stream;
    paddr_t line0;
    paddr_t amo_lines[MaxThreads];
    int unsigned amo_count[MaxThreads];
    int unsigned successes;
    int unsigned attempts;
    int unsigned parked_ops;
    longint unsigned worst;
    mkl1_core_op open_lr;
    mkl1_core_op open_sc;
    int unsigned late_reported[int unsigned];
    bit finished;
    bit reported;
    mkl1_peer_op peer_read;
    longint unsigned peer_next;

    virtual function void configure(mkl1_tb_config settings);
      watch = new();
      stream = new();
      mkl1_test_registry::add_observer(watch);
      mkl1_test_registry::add_observer(stream);
      watch.require("sc_woken_beside_amo_stream", 16);
      watch.require("snp_shared_of_loop_line", 16);
      watch.require("amo_back_to_back", 400);
    endfunction

    virtual function void build();
      mkl1_phase warm = phase(0);
      line0 = word_address(9700, 50);
      for (int t = 1; t < threads; t++) begin
        amo_lines[t] = word_address(9700 + t, 50 + t);
        void'(store(warm, t, amo_lines[t]));
      end
      fence_all(warm);
      void'(phase(4));
    endfunction

    function bit loops_done();
      return successes >= loops || attempts >= attempt_limit;
    endfunction

    // The bound of one LR or SC of thread 0, while open and at its completion
    function void check_bound(mkl1_core_op op, longint unsigned cycle);
      longint unsigned park = watch.park_accept(op);
      longint unsigned grant;
      if (park == NoCycle) return;
      grant = watch.grant_after(line_of(line0), park);
      if (grant == NoCycle) begin
        if (op.completed) test_error($sformatf("%s completed after a park with no Comp or CompData of its line", op.image()));
        return;
      end
      if (op.completed && op.complete_cycle - grant > worst) worst = op.complete_cycle - grant;
      if (cycle - grant <= ParkedLoadBound || late_reported.exists(op.id)) return;
      if (op.completed && op.complete_cycle - grant <= ParkedLoadBound) return;
      late_reported[op.id] = 1;
      test_error($sformatf("%s parked and did not complete within %0d cycles of its line's grant at %0d", op.image(),
                           ParkedLoadBound, grant));
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      mkl1_phase p;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      if (p.next[thread] < p.ops[thread].size()) return p.ops[thread][p.next[thread]++];
      if (current == 0) return null;
      if (open_sc != null && !open_sc.completed) check_bound(open_sc, cycle);
      if (!finished && cycle > start_cycle + cycle_limit) begin
        test_error($sformatf("thread 0 finished %0d of %0d loops in %0d cycles", successes, loops, cycle_limit));
        finished = 1'b1;
      end
      if (thread == 0) begin
        if (open_lr != null || loops_done() || finished) return null;
        op = new(0, OpLr, line0);
        attempts++;
        open_lr = op;
      end else begin
        int unsigned n = amo_count[thread]++;
        amo_e kind = amo_e'(n % 9);
        word_t data = kind == AmoSwap ? unique_data() : word_t'(n % 200 + 1) * 64'h0101_0101_0101_0101;
        if (finished) return null;
        op = new(thread, OpAmo, amo_lines[thread] | paddr_t'(16 * (n % 4)), SizeDouble, data, 1'b0, kind);
      end
      p.total++;
      return op;
    endfunction

    virtual function void check(mkl1_core_op op);
      mkl1_core_op sc;
      if (current == 0 || op.thread != 0) return;
      check_bound(op, op.complete_cycle);
      if (watch.park_accept(op) != NoCycle) parked_ops++;
      if (op.op == OpLr && op == open_lr) begin
        sc = new(0, OpSc, line0, SizeDouble, op.result + 1);
        phases[current].total++;
        phases[current].ops[0].push_back(sc);
        open_sc = sc;
        return;
      end
      if (op.op != OpSc || op != open_sc) return;
      if (op.result == 0) successes++;
      else test_error($sformatf("%s failed, although only the peer's reads touched its line", op.image()));
      if (watch.park_accept(op) != NoCycle && amos_before(op.accept_cycle) >= 8) watch.bump("sc_woken_beside_amo_stream");
      open_lr = null;
      open_sc = null;
    endfunction

    // AMOs of threads 1 to 7 taken in the 16 cycles before a cycle
    function int unsigned amos_before(longint unsigned cycle);
      int unsigned count = 0;
      for (longint unsigned c = cycle > 16 ? cycle - 16 : 0; c < cycle; c++)
        if (stream.taken.exists(c) && stream.taken[c] != 0) count++;
      return count;
    endfunction

    // The peer reads thread 0's line again 4 to 40 cycles after its last read
    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      advance(cycle);
      if (current != 1 || !started || finished || loops_done()) return null;
      if (peer_read != null && peer_read.cycle == 0) return null;
      if (peer_read != null && peer_next == 0) peer_next = peer_read.cycle + longint'($urandom_range(40, 4));
      if (peer_read != null && cycle < peer_next) return null;
      peer_read = new(PeerRead, line0 | paddr_t'(8));
      peer_next = 0;
      return peer_read;
    endfunction

    virtual function bit phase_finished(mkl1_phase p);
      if (current == 1) begin
        if (!loops_done() && !finished) return 1'b0;
        if (open_lr != null || open_sc != null) return 1'b0;
        finished = 1'b1;
        if (peer_read != null && peer_read.cycle == 0) return 1'b0;
      end
      return super.phase_finished(p);
    endfunction

    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!reported) begin
        reported = 1'b1;
        if (watch.shared_snoops.exists(line_of(line0)))
          watch.bump("snp_shared_of_loop_line", watch.shared_snoops[line_of(line0)].size());
        watch.bump("amo_back_to_back", stream.back_to_back());
        watch.figure($sformatf("thread 0: %0d of %0d SCs succeeded, %0d LRs and SCs parked, the latest completed %0d cycles after its line's grant (bound %0d)",
                               successes, attempts, parked_ops, worst, ParkedLoadBound));
        if (successes < loops) test_error($sformatf("thread 0 finished %0d of %0d loops", successes, loops));
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PREFETCH QUEUED BEHIND OWNERSHIP REQUESTS
  // ---------------------------------------------------------------------------
  // Thread 0 may allocate only in way 5 and the other threads only in the
  // other ways. The first rounds set the MSHRs up with the home holding
  // every grant: threads 1 to 7 store to a number of new lines, 11 to 15
  // over the rounds, and once that many reads are out thread 0 takes three
  // core prefetches of new lines in a row, of which those that find enough
  // MSHRs free are kept. In the last rounds thread 0 invalidates a dirty line
  // of its own with a CBO, the home answers its WriteBack late, and thread 0
  // prefetches the line while it waits in the write-back buffer, so the
  // prefetch is kept and waits for the WbAck while threads 1 to 7 fill the
  // MSHRs under held grants. In every round the home then lets the grants
  // go and threads 1 to 7 run store loops on new lines, whose ownership
  // requests come ahead of a prefetch in MSHR allocation. With the loops
  // running, the test disables way 5 and holds thread 0 through
  // THREAD_PARK. The disable must finish within 600 cycles, and
  // THREAD_QUIESCED must show thread 0 within QuiescedBound cycles of the
  // hold. The interface gives no figure for that, so the test allows
  // several times the 64 cycles a prefetch may wait, an ownership request's
  // turn among the threads and an L2 round trip. The loops then stop, and a
  // prefetch still waiting gets its MSHR. A round reaches the case when the
  // request of one of its prefetches went out, so it was kept, after at
  // least 8 ownership requests of stores taken after that prefetch. Rounds
  // alternate PREFETCH.R and PREFETCH.W. Since the grants are held until
  // the prefetches are done, the MSHRs busy at each prefetch's pass are the
  // reads out and the prefetches kept before it, and a prefetch kept with
  // fewer free after them than the drop rule asks (Marikina-L1D
  // architecture, Misses, MSHRs and fills) fails the run.
  localparam int unsigned AgedWay = 5;
  localparam int unsigned QuiescedBound = 1000;
  localparam int unsigned AgedBehind = 8;
  localparam int unsigned BufferRound = 10;  // later rounds prefetch a line in a write-back buffer
  localparam int unsigned WbAckHold = 120;  // L2 latency of that WriteBack

  typedef enum int {
    LoopsOff,
    LoopsSetup,  // a given number of stores, then nothing
    LoopsPrefetch,  // thread 0's prefetches only
    LoopsOn
  } loops_e;

  class room_aged_prefetch_test extends apb_test;
    int unsigned rounds = BufferRound + 4;
    int unsigned per_round = 3;
    loops_e loops = LoopsOff;
    int unsigned setup_left;
    bit holding;
    mkl1_core_op prefetch_ops[$];
    int unsigned prefetch_next;
    int unsigned fresh_next;
    mkl1_core_op store_ops[line_addr_t];
    int unsigned reached;
    longint unsigned round_start;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
    endfunction

    virtual function void build();
    endfunction

    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      return !holding;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      paddr_t addr;
      if (loops == LoopsOff) return super.next_op(thread, cycle);
      if (thread == 0) begin
        if (loops != LoopsPrefetch || prefetch_next >= prefetch_ops.size()) return null;
        return prefetch_ops[prefetch_next++];
      end
      if (loops == LoopsPrefetch || (loops == LoopsSetup && setup_left == 0)) return null;
      if (loops == LoopsSetup) setup_left--;
      addr = word_address(20000 + fresh_next, (fresh_next * 5) % sets, fresh_next % 8);
      fresh_next++;
      op = new(thread, OpStore, addr, SizeDouble, unique_data());
      store_ops[line_of(addr)] = op;
      return op;
    endfunction

    // the first read or upgrade of a line from a cycle on, 0 when none
    function longint unsigned request_of(line_addr_t line, longint unsigned from);
      foreach (ports.requests[i]) begin
        mkl1_link_msg m = ports.requests[i];
        if (m.cycle >= from && m.line == line && m.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})
          return m.cycle;
      end
      return 0;
    endfunction

    // ownership requests of stores taken after from, sent in (from, to)
    function int unsigned behind(longint unsigned from, longint unsigned to);
      int unsigned count = 0;
      foreach (ports.requests[i]) begin
        mkl1_link_msg m = ports.requests[i];
        if (m.cycle <= from || m.cycle >= to || !(m.req.op inside {ReqReadUnique, ReqCleanUnique})) continue;
        if (store_ops.exists(m.line) && store_ops[m.line].accept_cycle > from) count++;
      end
      return count;
    endfunction

    // reads and upgrades of this cache sent from a cycle on
    function int unsigned reads_since(longint unsigned from);
      return ports.sent_any(ReqReadShared, from) + ports.sent_any(ReqReadUnique, from) +
          ports.sent_any(ReqCleanUnique, from);
    endfunction

    // Each store thread reads back four lines it wrote in the round, so the
    // checker sees reads as well
    task read_back();
      mkl1_phase p = phase(0);
      int unsigned left[MaxThreads];
      foreach (left[t]) left[t] = 4;
      foreach (store_ops[line]) begin
        mkl1_core_op op = store_ops[line];
        if (op.accept_cycle < round_start || left[op.thread] == 0) continue;
        left[op.thread]--;
        void'(load(p, op.thread, op.addr));
      end
      run_phases(phases.size());
    endtask

    function string after(longint unsigned took);
      if (took == NoCycle) return "not within the poll";
      return $sformatf("after %0d cycles", took);
    endfunction

    function int unsigned kept_or_dropped();
      int unsigned count = 0;
      foreach (prefetch_ops[k]) if (prefetch_ops[k].op inside {OpPrefetchR, OpPrefetchW}) count++;
      return count;
    endfunction

    task poll_bit(logic [11:0] addr, int unsigned index, bit value, int unsigned limit, output longint unsigned took);
      logic [31:0] data;
      longint unsigned start = now();
      do reg_read(addr, data); while (data[index] !== value && now() - start < limit);
      took = now() - start;
      if (data[index] !== value) took = NoCycle;
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      logic [7:0] masks[MaxThreads];
      if (!settings.partition) begin
        test_error("this test needs a build with partitioning");
        return;
      end
      for (int t = 0; t < threads; t++) masks[t] = t == 0 ? 8'(1 << AgedWay) : ~8'(1 << AgedWay);
      set_masks(masks);
      for (int r = 0; r < rounds; r++) begin
        longint unsigned disable_took, quiesce_took, loops_end, waited, disable_start, park_start;
        int unsigned busy = settings.mshrs - 5 + r % 5;
        int unsigned kept = 0;
        int unsigned most_behind = 0;
        int unsigned out;
        string fates = "";

        prefetch_ops.delete();
        prefetch_next = 0;
        if (r >= BufferRound) begin
          // the prefetch's line waits in a write-back buffer
          paddr_t line = word_address(19500 + r, (7 * r + 3) % sets);
          longint unsigned wback = 0;
          mkl1_phase p = phase(0);
          mkl1_core_op op;
          void'(store(p, 0, line));
          void'(add(p, 0, OpFence, '0));
          run_phases(phases.size());
          op = new(0, OpCboInval, line);
          prefetch_ops.push_back(op);
          round_start = now();
          out = 0;
          holding = 1'b1;
          settings.l2_latency = WbAckHold;
          loops = LoopsPrefetch;
          while (wback == 0 && now() - round_start < 400) begin
            apb.wait_cycles(1);
            wback = ports.requests.size() != 0 && ports.requests[$].req.op == ReqWriteBack &&
                ports.requests[$].line == line_of(line) ? ports.requests[$].cycle : 0;
          end
          settings.l2_latency = 30;
          if (wback == 0) test_error($sformatf("round %0d: no WriteBack of line %011h", r, line_of(line)));
          // the line has left the array once its WriteBack is out
          op = new(0, r % 2 ? OpPrefetchW : OpPrefetchR, line);
          prefetch_ops.push_back(op);
          while (!prefetch_ops[$].completed && now() - round_start < 400) apb.wait_cycles(1);
          if (!prefetch_ops[$].completed) test_error($sformatf("round %0d: the prefetch did not complete", r));
          loops = LoopsOn;
          while (now() < wback + WbAckHold + 8) apb.wait_cycles(1);
          holding = 1'b0;
        end else begin
          // MSHRs set up under held grants, then the prefetches
          for (int k = 0; k < per_round; k++) begin
            mkl1_core_op op = new(0, r % 2 ? OpPrefetchW : OpPrefetchR,
                                  word_address(19000 + per_round * r + k, (7 * r + 3 + 8 * k) % sets));
            prefetch_ops.push_back(op);
          end
          round_start = now();
          holding = 1'b1;
          setup_left = busy;
          loops = LoopsSetup;
          while (reads_since(round_start) < busy && now() - round_start < 1000) apb.wait_cycles(1);
          apb.wait_cycles(4);
          out = reads_since(round_start);
          loops = LoopsPrefetch;
          while (!prefetch_ops[$].completed && now() - round_start < 2000) apb.wait_cycles(1);
          if (!prefetch_ops[$].completed) test_error($sformatf("round %0d: the prefetches did not complete", r));
          holding = 1'b0;
          loops = LoopsOn;
        end
        apb.wait_cycles(8);

        // way disable and thread hold under the loops
        reg_write(WayCmdAddr, 32'h100 | AgedWay);
        disable_start = now();
        reg_write(ThreadParkAddr, 32'h1);
        park_start = now();
        disable_took = NoCycle;
        quiesce_took = NoCycle;
        while ((disable_took == NoCycle || quiesce_took == NoCycle) && now() - disable_start < 2 * QuiescedBound) begin
          logic [31:0] data;
          reg_read(WayStatusAddr, data);
          if (!data[0] && disable_took == NoCycle) disable_took = now() - disable_start;
          reg_read(ThreadQuiescedAddr, data);
          if (data[0] && quiesce_took == NoCycle) quiesce_took = now() - park_start;
        end
        loops = LoopsOff;
        loops_end = now();

        // let everything finish, then undo the round
        poll_bit(WayStatusAddr, 0, 1'b0, 20000, waited);
        while (ports.open_read.num() != 0 && now() - loops_end < 20000) apb.wait_cycles(8);
        apb.wait_cycles(100);
        reg_write(ThreadParkAddr, 32'h0);
        expect_way_change(AgedWay, 1'b0);
        read_back();

        foreach (prefetch_ops[k]) begin
          mkl1_core_op op = prefetch_ops[k];
          longint unsigned request;
          int unsigned queued_behind;
          int free_after = int'(settings.mshrs) - int'(out) - int'(kept);
          if (!(op.op inside {OpPrefetchR, OpPrefetchW})) continue;
          request = request_of(line_of(op.addr), op.accept_cycle);
          queued_behind = request != 0 ? behind(op.accept_cycle, request) : 0;
          if (request == 0) begin
            fates = {fates, " dropped"};
            continue;
          end
          // every MSHR then busy is held by a read out or by a kept prefetch before it
          if (free_after < int'(prefetch_min_free(settings.mshrs)))
            test_error($sformatf("round %0d: the %s of line %011h was kept with %0d MSHRs free after the queued misses, fewer than %0d",
                                 r, op.op.name(), line_of(op.addr), free_after, prefetch_min_free(settings.mshrs)));
          kept++;
          fates = {fates, $sformatf(" sent after %0d cycles behind %0d%s", request - op.accept_cycle, queued_behind,
                                    either(request > loops_end, " after the loops stopped", ""))};
          if (queued_behind > most_behind) most_behind = queued_behind;
        end
        $display("room: round %0d, %0d reads out and unanswered, then %0d %ss%s:%s; disable done %s, quiesced %s",
                 r, out, kept_or_dropped(), prefetch_ops[$].op.name(),
                 either(r >= BufferRound, " of a line in a write-back buffer", ""), fates, after(disable_took),
                 after(quiesce_took));
        if (disable_took == NoCycle || disable_took > WayDisableBound)
          test_error($sformatf("round %0d: the disable of way %0d took longer than %0d cycles", r, AgedWay, WayDisableBound));
        if (quiesce_took == NoCycle || quiesce_took > QuiescedBound)
          test_error($sformatf("round %0d: THREAD_QUIESCED did not show thread 0 within %0d cycles of its hold", r,
                               QuiescedBound));
        if (most_behind >= AgedBehind) reached++;
      end
      all_masks(8'hff);
      $display("room: a prefetch was kept behind at least %0d ownership requests of later stores in %0d of %0d rounds (at least 2)",
               AgedBehind, reached, rounds);
      if (reached < 2) test_error($sformatf("a prefetch was kept behind ownership requests in %0d rounds, below 2", reached));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // PREFETCH AGED BEHIND DEMAND MISSES
  // ---------------------------------------------------------------------------
  // AM-3 without a write-back on the prefetch's own line. A kept prefetch is
  // granted in the cycle after its pass unless a demand miss or ownership
  // request is then ready ahead of it, and one miss arrives a cycle, so the
  // test makes one ready by a WbAck. Thread 1 writes back a dirty line of
  // its own with a CBO and loads it, so its miss waits in its queue for the
  // WbAck, which the home holds. With the home holding every grant, threads
  // 2 to 7 store to new lines until all but Free MSHRs are busy. Thread 0
  // then takes a core prefetch of a new line, thread 2 a load of a new line
  // in the next cycle, and threads 3 to 7 store loops on new lines from the
  // cycle after, while the home lets the WbAck go at an offset swept around
  // the prefetch. The grants stay held for BusyHoldCycles, then the home lets
  // them go and the loops run BusyLoopCycles more. Each round reads counter 54
  // around the prefetch: one it reports dropped must send nothing, and one
  // kept must have its request out before the loops stop, since after 64
  // cycles it is allocated as an ownership request would be. A round
  // reaches the case when its prefetch was kept and its request went out at
  // least 65 cycles after it was taken and before the loops stopped.
  localparam int unsigned BusyHoldCycles = 160;
  localparam int unsigned BusyLoopCycles = 200;
  localparam int unsigned BusyAgeCycles = 65;

  class room_aged_busy_test extends room_aged_prefetch_test;
    int unsigned free_counts[2] = '{4, 5};
    int offsets[$];
    bit setup_on;
    bit busy_loops;
    mkl1_core_op own_ops[$];  // thread 1's CBO and load
    bit own_go;
    mkl1_core_op prefetch_op;
    bit prefetch_given;
    longint unsigned fire_at;
    mkl1_core_op demand_op;
    bit demand_given;
    line_addr_t held_line;
    longint unsigned release_at;
    bit release_set;
    int unsigned busy_reached;
    int unsigned busy_kept;
    int unsigned busy_dropped;

    virtual function void build();
      for (int d = -1; d <= 4; d++) offsets.push_back(d);
    endfunction

    virtual function bit wback_now(line_addr_t line, longint unsigned cycle);
      return line != held_line || (release_set && cycle >= release_at);
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      paddr_t addr;
      if (!setup_on && !busy_loops && !own_go && fire_at == 0) return super.next_op(thread, cycle);
      case (thread)
        0: begin
          if (fire_at == 0 || cycle < fire_at || prefetch_op == null || prefetch_given) return null;
          prefetch_given = 1'b1;
          return prefetch_op;
        end
        1: begin
          if (!own_go || own_ops.size() == 0) return null;
          return own_ops.pop_front();
        end
        default: begin
          if (thread == 2 && demand_op != null && prefetch_op != null && prefetch_op.accept_cycle != 0 &&
              !demand_given && cycle > prefetch_op.accept_cycle) begin
            demand_given = 1'b1;
            return demand_op;
          end
          if (setup_on) begin
            if (setup_left == 0) return null;
            setup_left--;
          end else if (!busy_loops || thread == 2) begin
            return null;
          end
        end
      endcase
      addr = word_address(23000 + fresh_next, (fresh_next * 5 + 1) % sets, fresh_next % 8);
      fresh_next++;
      op = new(thread, OpStore, addr, SizeDouble, unique_data());
      store_ops[line_of(addr)] = op;
      return op;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      int unsigned round = 0;
      if (!settings.counters) begin
        test_error("this test needs a build with counters");
        return;
      end
      reg_write(CounterCtrlAddr, 32'h3);
      foreach (free_counts[f])
      foreach (offsets[k]) begin
        logic [31:0] dropped_before, dropped_after;
        paddr_t own_line = word_address(22000 + round, (3 * round + 2) % sets);
        paddr_t target = word_address(22500 + round, (5 * round + 7) % sets);
        longint unsigned start, wback, request, hold_end, loops_end;
        int unsigned busy = settings.mshrs - free_counts[f];
        int unsigned later_sent;
        bit kept;
        mkl1_core_op own_op;
        mkl1_phase p = phase(0);

        // thread 1's line dirty, then written back and loaded behind its WbAck
        void'(store(p, 1, own_line));
        void'(add(p, 1, OpFence, '0));
        run_phases(phases.size());
        held_line = line_of(own_line);
        release_set = 1'b0;
        holding = 1'b1;
        start = now();
        own_ops.delete();
        own_op = new(1, OpCboInval, own_line);
        own_ops.push_back(own_op);
        own_go = 1'b1;
        wback = 0;
        while (wback == 0 && now() - start < 400) begin
          apb.wait_cycles(1);
          if (ports.sent(ReqWriteBack, held_line, start) != 0) wback = now();
        end
        if (wback == 0) test_error($sformatf("round %0d: no WriteBack of line %011h", round, held_line));
        own_op = new(1, OpLoad, own_line | 8, SizeDouble);
        own_ops.push_back(own_op);

        // all but the chosen number of MSHRs busy under held grants
        setup_left = busy;
        setup_on = 1'b1;
        while (reads_since(start) < busy && now() - start < 1000) apb.wait_cycles(1);
        apb.wait_cycles(12);
        setup_on = 1'b0;

        // the prefetch, the demand behind it, the WbAck around it
        reg_read(CounterAddr + 12'(4 * CountPrefetchDrop), dropped_before);
        prefetch_op = new(0, round % 2 ? OpPrefetchR : OpPrefetchW, target);
        demand_op = new(2, OpLoad, word_address(22800 + round, (7 * round + 11) % sets, 3), SizeDouble);
        prefetch_given = 1'b0;
        demand_given = 1'b0;
        fire_at = now() + 2;
        release_at = fire_at + longint'(offsets[k]);
        release_set = 1'b1;
        while (prefetch_op.accept_cycle == 0 && now() - fire_at < 200) apb.wait_cycles(1);
        apb.wait_cycles(1);
        busy_loops = 1'b1;
        apb.wait_cycles(BusyHoldCycles);
        hold_end = now();
        holding = 1'b0;
        apb.wait_cycles(BusyLoopCycles);
        busy_loops = 1'b0;
        loops_end = now();
        while (!demand_op.completed && now() - loops_end < 2000) apb.wait_cycles(4);
        while (ports.open_read.num() != 0 && now() - loops_end < 20000) apb.wait_cycles(8);
        apb.wait_cycles(100);
        reg_read(CounterAddr + 12'(4 * CountPrefetchDrop), dropped_after);
        own_go = 1'b0;
        fire_at = 0;

        request = request_of(line_of(target), prefetch_op.accept_cycle);
        kept = dropped_after == dropped_before;
        later_sent = request != 0 ? behind(prefetch_op.accept_cycle, request) : 0;
        if (kept) busy_kept++;
        else busy_dropped++;
        $display("room: busy round %0d, %0d MSHRs free, WbAck let go %0d cycles from the prefetch's turn: %s taken at %0d, %s; held grants let go at %0d, loops stopped at %0d%s",
                 round, free_counts[f], offsets[k], prefetch_op.op.name(), prefetch_op.accept_cycle,
                 either(kept, request != 0 ? $sformatf("kept, request after %0d cycles behind %0d later stores' ownership requests",
                                                      request - prefetch_op.accept_cycle, later_sent) : "kept, no request",
                        "dropped"), hold_end, loops_end,
                 either(request != 0 && request > loops_end, ", request after the loops stopped", ""));
        if (dropped_after > dropped_before + 1)
          test_error($sformatf("round %0d: COUNTER[54] rose by %0d for one core prefetch", round, dropped_after - dropped_before));
        if (!kept && request != 0)
          test_error($sformatf("round %0d: COUNTER[54] reports the %s of line %011h dropped, but its line was requested at %0d",
                               round, prefetch_op.op.name(), line_of(target), request));
        if (kept && (request == 0 || request > loops_end))
          test_error($sformatf("round %0d: COUNTER[54] reports the %s of line %011h kept, but its request %s",
                               round, prefetch_op.op.name(), line_of(target),
                               request == 0 ? "never went out" : "went out only after the other threads' loops stopped"));
        if (kept && request != 0 && request <= loops_end && request - prefetch_op.accept_cycle >= BusyAgeCycles) busy_reached++;
        prefetch_op = null;
        demand_op = null;
        round++;
      end
      $display("room: %0d prefetches kept and %0d dropped; %0d kept prefetches sent at least %0d cycles after they were taken, while the loops ran (at least 1)",
               busy_kept, busy_dropped, busy_reached, BusyAgeCycles);
      if (busy_reached < 1)
        test_error($sformatf("no kept prefetch waited %0d cycles for its MSHR behind demand misses and ownership requests, so the aging was not reached",
                             BusyAgeCycles));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // CORE PREFETCH WITH EVERY MSHR BUSY
  // ---------------------------------------------------------------------------
  // The home holds back every grant while threads 1 to 7 each store to two
  // new lines and load a third, 21 misses for the 16 MSHRs. Once 16 reads
  // are out and unanswered, every MSHR is busy, and thread 0 takes a core
  // prefetch of a new line. Its pass finds fewer free MSHRs than a prefetch
  // needs (Marikina-L1D architecture, Misses, MSHRs and fills), so it must be
  // dropped: COUNTER[54] rises by one and no request for its line goes out,
  // before or after the home lets the grants go. Rounds alternate
  // PREFETCH.W and PREFETCH.R, and each counts at the ports that every MSHR
  // was busy from the prefetch's acceptance to its pass.
  class room_prefetch_busy_test extends apb_test;
    int unsigned rounds = 6;
    bit holding;
    mkl1_core_op prefetch_op;
    bit prefetch_go;
    int unsigned fresh_next;
    int unsigned all_busy;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 20;
    endfunction

    virtual function void build();
    endfunction

    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      return !holding;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (thread != 0) return super.next_op(thread, cycle);
      if (!prefetch_go) return null;
      prefetch_go = 1'b0;
      return prefetch_op;
    endfunction

    function paddr_t fresh();
      fresh_next++;
      return word_address(21000 + fresh_next, (fresh_next * 3) % sets, fresh_next % 8);
    endfunction

    // reads and upgrades of this cache sent in [from, to]
    function int unsigned reads_between(longint unsigned from, longint unsigned to);
      return ports.sent_any(ReqReadShared, from, to) + ports.sent_any(ReqReadUnique, from, to) +
          ports.sent_any(ReqCleanUnique, from, to);
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      if (!settings.counters) begin
        test_error("this test needs a build with counters");
        return;
      end
      reg_write(CounterCtrlAddr, 32'h3);
      for (int r = 0; r < rounds; r++) begin
        logic [31:0] dropped_before, dropped_after, accesses_before, accesses_after, quiesced;
        longint unsigned start, pass_cycle, requested;
        int unsigned out_at_pass;
        paddr_t line = fresh();
        mkl1_phase p = phase(0);
        reg_read(CounterAddr + 12'(4 * CountPrefetchDrop), dropped_before);
        reg_read(CounterAddr + 12'(4 * CountAccess), accesses_before);
        for (int t = 1; t < threads; t++) begin
          void'(store(p, t, fresh()));
          void'(store(p, t, fresh()));
          void'(load(p, t, fresh()));
        end
        holding = 1'b1;
        start = now();
        open_phases = phases.size();
        while (reads_between(start, now()) < settings.mshrs && now() - start < 400) apb.wait_cycles(1);

        prefetch_op = new(0, r % 2 ? OpPrefetchR : OpPrefetchW, line);
        prefetch_go = 1'b1;
        while (!prefetch_op.completed && now() - start < 800) apb.wait_cycles(1);
        if (!prefetch_op.completed) begin
          test_error($sformatf("round %0d: the prefetch did not complete", r));
          holding = 1'b0;
          return;
        end
        pass_cycle = prefetch_op.accept_cycle + 2;
        out_at_pass = reads_between(start, pass_cycle);
        apb.wait_cycles(80);
        reg_read(CounterAddr + 12'(4 * CountPrefetchDrop), dropped_after);
        reg_read(CounterAddr + 12'(4 * CountAccess), accesses_after);
        holding = 1'b0;
        run_phases(phases.size());
        while (ports.open_read.num() != 0 && now() - start < 20000) apb.wait_cycles(8);
        apb.wait_cycles(100);

        // a prefetch still queued keeps thread 0 from reading quiesced
        reg_write(ThreadParkAddr, 32'h1);
        start = now();
        do reg_read(ThreadQuiescedAddr, quiesced); while (!quiesced[0] && now() - start < 1000);
        reg_write(ThreadParkAddr, 32'h0);
        if (!quiesced[0]) test_error($sformatf("round %0d: thread 0 was not quiesced 1000 cycles after its hold", r));

        requested = ports.reads_of(line_of(line), prefetch_op.accept_cycle) +
            ports.sent(ReqCleanUnique, line_of(line), prefetch_op.accept_cycle);
        $display("room: round %0d, %s with %0d reads out and unanswered at its pass: COUNTER[54] %0d before and %0d after, %0d requests for its line, thread 0 quiesced %0d",
                 r, prefetch_op.op.name(), out_at_pass, dropped_before, dropped_after, requested, quiesced[0]);
        if (out_at_pass >= settings.mshrs) all_busy++;
        // the prefetch is thread 0's only access, so the counters are on
        if (accesses_after != accesses_before + 1)
          test_error($sformatf("round %0d: COUNTER[0] rose by %0d for thread 0's one prefetch", r,
                               accesses_after - accesses_before));
        if (requested != 0)
          test_error($sformatf("round %0d: the %s of line %011h, taken with every MSHR busy, sent %0d requests", r,
                               prefetch_op.op.name(), line_of(line), requested));
        if (dropped_after != dropped_before + 1)
          test_error($sformatf("round %0d: COUNTER[54] rose by %0d for a %s taken with every MSHR busy, expected 1", r,
                               dropped_after - dropped_before, prefetch_op.op.name()));
      end
      $display("room: every MSHR busy at the prefetch's pass in %0d of %0d rounds (all required)", all_busy, rounds);
      if (all_busy < rounds)
        test_error($sformatf("every MSHR was busy at the prefetch's pass in %0d of %0d rounds", all_busy, rounds));
    endtask
  endclass

  function automatic mkl1_program make_room_test(string name);
    case (name)
      "room_lrsc_amo": begin room_lrsc_amo_test t = new(); return t; end
      "room_aged_prefetch": begin room_aged_prefetch_test t = new(); return t; end
      "room_prefetch_busy": begin room_prefetch_busy_test t = new(); return t; end
      "room_aged_busy": begin room_aged_busy_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_room_test_names(ref string names[$]);
    names = {names, "room_lrsc_amo", "room_aged_prefetch", "room_prefetch_busy", "room_aged_busy"};
  endfunction
