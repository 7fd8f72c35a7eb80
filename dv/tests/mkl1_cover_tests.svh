  // ---------------------------------------------------------------------------
  // SNOOPS AGAINST AN OPEN MISS
  // ---------------------------------------------------------------------------
  // Thread 0 reads X, which the home grants E, and drops it with a CBO
  // invalidate, which the home does not see, so the home still lists this
  // cache as the owner. Thread 1 then reads or writes X, and the peer reads
  // or writes X at the round's offset. When the peer's transaction reaches
  // the home first, its snoop finds X absent under this cache's own open
  // miss (IS_D or IM_D), and must be answered I without data. Round kinds:
  // bit 0 a store of thread 1, else a load; bit 1 a peer write, else a read.
  class snoop_open_miss_test extends model_case_test;
    int unsigned per_kind[4];
    bit counted;

    virtual function void tune();
      sweep = 64;
      latency = 30;
      collision_text = "a snoop of X came while this cache's own miss of X was open";
    endfunction

    function int unsigned kind_of(model_round r);
      return r.index % 4;
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      bit own = kind_of(r) % 2 == 1;
      bit invalidate = kind_of(r) >= 2;
      r.x = fresh(round_set(r));
      r.ops["read"] = at_op(setup_phase, 0, 0, OpLoad, r.x);
      r.ops["drop"] = at_op(setup_phase, 0, 0, OpCboInval, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.ops["miss"] = at_op(round_phase, 0, 1, own ? OpStore : OpLoad, r.x | paddr_t'(8));
      r.peers["peer"] = peer(round_phase, invalidate ? PeerWrite : PeerRead, r.x | paddr_t'(16), r.offset / 4);
      void'(at_op(round_phase, 0, 1, OpFence, '0));
      r.ops["check"] = at_op(check_phase, 0, 2, OpLoad, r.x | paddr_t'(8));
    endfunction

    virtual function bit evaluate(model_round r);
      bit own = kind_of(r) % 2 == 1;
      bit invalidate = kind_of(r) >= 2;
      mkl1_core_op drop = r.ops["drop"];
      mkl1_link_msg request = log.request(own ? ReqReadUnique : ReqReadShared, r.x, drop.complete_cycle);
      mkl1_link_msg granted = log.grant(request);
      mkl1_link_msg snoop_msg = log.snoop(invalidate ? SnpUnique : SnpShared, r.x, drop.complete_cycle);
      mkl1_link_msg resp = log.answer(snoop_msg);
      if (!drop.completed) fail(r, "the CBO invalidate did not complete");
      if (request == null || snoop_msg == null) return 1'b0;

      // The request has left, so its MSHR holds the line, and the home has
      // not answered it
      if (snoop_msg.cycle <= request.cycle || (granted != null && snoop_msg.cycle >= granted.cycle)) return 1'b0;
      if (resp == null) fail(r, "the snoop was not answered");
      else if (resp.l1_rsp.data_follows || resp.l1_rsp.final_state != MesiI)
        fail(r, $sformatf("the snoop was answered %s with data %0d, expected I without data",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows));
      per_kind[kind_of(r)]++;
      return 1'b1;
    endfunction

    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!counted) begin
        string names[4] = '{"load and peer read", "store and peer read", "load and peer write",
                            "store and peer write"};
        counted = 1'b1;
        for (int k = 0; k < 4; k++) begin
          $display("%s: %s: %0d rounds", settings.test_name, names[k], per_kind[k]);
          if (per_kind[k] == 0) test_error($sformatf("the case did not occur with a %s", names[k]));
        end
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SNOOP OF A LINE UNDER ITS WRITECLEAN
  // ---------------------------------------------------------------------------
  // Thread 0 writes X and cleans it, and the peer reads or writes X at the
  // round's offset. A snoop that arrives after the WriteClean left and
  // before its WbAck finds X in M with its clean-pending mark, and must be
  // answered with X's dirty data, leaving S or I.
  class snoop_clean_pending_test extends model_case_test;
    int unsigned per_kind[2];
    bit counted;

    virtual function void tune();
      sweep = 48;
      latency = 30;
      collision_text = "a snoop of X came between its WriteClean and the WbAck";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      bit invalidate = r.index % 2 == 1;
      r.x = fresh(round_set(r));
      r.ops["store"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.ops["clean"] = at_op(round_phase, 0, 0, OpCboClean, r.x);
      void'(at_op(round_phase, 0, 0, OpFence, '0));
      r.peers["peer"] = peer(round_phase, invalidate ? PeerWrite : PeerRead, r.x | paddr_t'(8), 4 + r.offset / 2);
      r.ops["check"] = at_op(check_phase, 0, 2, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      bit invalidate = r.index % 2 == 1;
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg clean = log.request(ReqWriteClean, r.x, store_op.complete_cycle);
      mkl1_link_msg acked = log.ack(clean);
      mkl1_link_msg snoop_msg = log.snoop(invalidate ? SnpUnique : SnpShared, r.x, store_op.complete_cycle);
      mkl1_link_msg resp = log.answer(snoop_msg);
      mesi_e final_state = invalidate ? MesiI : MesiS;
      expect_value(r, "the load after the round", r.ops["check"].result, store_op.data);
      if (clean == null || snoop_msg == null) return 1'b0;
      if (snoop_msg.cycle <= clean.cycle || (acked != null && snoop_msg.cycle >= acked.cycle)) return 1'b0;
      if (resp == null) begin
        fail(r, "the snoop was not answered");
      end else if (!resp.l1_rsp.data_follows || !resp.l1_rsp.dirty || resp.l1_rsp.final_state != final_state) begin
        fail(r, $sformatf("the snoop was answered %s with data %0d and dirty %0d, expected %s with dirty data",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows, resp.l1_rsp.dirty,
                          final_state.name()));
      end else begin
        expect_word_sent(r, "word 0 of the snoop answer", resp, store_op.data);
      end
      per_kind[invalidate]++;
      return 1'b1;
    endfunction

    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!counted) begin
        counted = 1'b1;
        $display("%s: SnpShared in %0d rounds, SnpUnique in %0d rounds", settings.test_name, per_kind[0],
                 per_kind[1]);
        if (per_kind[0] == 0) test_error("no SnpShared came between a WriteClean and its WbAck");
        if (per_kind[1] == 0) test_error("no SnpUnique came between a WriteClean and its WbAck");
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PREFETCH BEHIND A FULL MISS QUEUE
  // ---------------------------------------------------------------------------
  // One thread a round writes three lines that miss, which fill the three
  // entries of its miss queue that are not for demand misses, and then
  // prefetches a fourth line. The prefetch must complete at once, without a
  // park, while the three ownership requests are still open.
  class prefetch_queue_full_test extends model_case_test;
    bit seen[MaxThreads];
    bit counted;

    virtual function void tune();
      sweep = 16;
      latency = 80;
      collision_text = "a prefetch came while its thread had three ownership misses open";
    endfunction

    virtual function void build_round(model_round r);
      model_phase round_phase = stage(4);
      model_phase check_phase = stage(4);
      int unsigned t = r.index % threads;
      for (int unsigned i = 0; i < 3; i++) begin
        string name = $sformatf("store%0d", i);
        r.ops[name] = at_op(round_phase, 0, t, OpStore, fresh(round_set(r) + 16 * i));
      end
      r.x = fresh(round_set(r) + 8);
      r.ops["prefetch"] = at_op(round_phase, 0, t, r.index >= 8 ? OpPrefetchW : OpPrefetchR, r.x);
      void'(at_op(round_phase, 0, t, OpFence, '0));
      r.ops["check"] = at_op(check_phase, 0, t, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op prefetch_op = r.ops["prefetch"];
      if (!prefetch_op.completed) begin
        fail(r, "the prefetch did not complete");
        return 1'b0;
      end
      if (prefetch_op.accepts != 1) fail(r, $sformatf("the prefetch was taken %0d times", prefetch_op.accepts));
      for (int unsigned i = 0; i < 3; i++) begin
        mkl1_core_op store_op = r.ops[$sformatf("store%0d", i)];
        mkl1_link_msg request = log.request(ReqReadUnique, store_op.addr, store_op.accept_cycle);
        mkl1_link_msg granted = log.grant(request);
        if (!store_op.completed) return 1'b0;
        if (granted != null && granted.cycle <= prefetch_op.complete_cycle) return 1'b0;
      end
      seen[prefetch_op.thread] = 1'b1;
      return 1'b1;
    endfunction

    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!counted) begin
        counted = 1'b1;
        for (int t = 0; t < threads; t++)
          if (!seen[t]) test_error($sformatf("thread %0d never prefetched with three ownership misses open", t));
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // LR WITH EVERY LR HOLD IN USE
  // ---------------------------------------------------------------------------
  // Every thread takes an LR of a line of its own in consecutive cycles, and
  // one thread takes a second LR of its line while all eight LR holds are
  // still up. Every thread then stores to its line with an SC, which must
  // succeed, since no other thread or the peer touched the line.
  class lr_holds_full_test extends model_case_test;
    virtual function void tune();
      sweep = 16;
      latency = 30;
      collision_text = "an LR completed while every thread's LR of the last 16 cycles held its line";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase sc_phase = stage(0);
      int unsigned again = r.index % threads;
      for (int t = 0; t < threads; t++) begin
        paddr_t line = fresh(round_set(r) + 4 * t);
        if (t == 0) r.x = line;
        r.ops[$sformatf("load%0d", t)] = at_op(setup_phase, 0, t, OpLoad, line);
        r.ops[$sformatf("lr%0d", t)] = at_op(round_phase, 0, t, OpLr, line);
        if (t == again) r.ops["again"] = at_op(round_phase, 0, t, OpLr, line);
        r.ops[$sformatf("sc%0d", t)] = at_op(sc_phase, 0, t, OpSc, line);
      end
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op second = r.ops["again"];
      bit all_held = second.completed;
      for (int t = 0; t < threads; t++) begin
        mkl1_core_op lr = r.ops[$sformatf("lr%0d", t)];
        mkl1_core_op sc = r.ops[$sformatf("sc%0d", t)];
        if (!sc.completed || sc.result != '0)
          fail(r, $sformatf("the SC of thread %0d failed with no other access to its line", t));
        // Two cycles short of the hold's length, since its start is not
        // seen at the ports
        if (!lr.completed || lr.complete_cycle > second.complete_cycle ||
            second.complete_cycle - lr.complete_cycle >= 64'(HoldCycles) - 64'd2)
          all_held = 1'b0;
      end
      return all_held;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // RESETS TIMED ON A FILL, AN EVICTION AND A SNOOP
  // ---------------------------------------------------------------------------
  // Random traffic with the peer running. The test resets the block in the
  // cycle after the first CompData beat it sees, then after a WriteBack
  // leaves, then after a snoop arrives, each at least 1,500 cycles after the
  // one before, so each reset lands while that transfer is still open.
  class reset_timing_watch extends mkl1_observer;
    mkl1_tb_config settings;
    int unsigned stage;
    longint unsigned next_allowed = 600;
    longint unsigned reset_at[3];

    virtual function void link_message(mkl1_link_msg msg);
      bit timed;
      if (stage > 2 || msg.cycle < next_allowed) return;
      case (stage)
        0: timed = msg.link == LinkL2Dat && msg.l2_dat.beat == 1'b0;
        1: timed = msg.link == LinkReq && msg.req.op == ReqWriteBack;
        default: timed = msg.link == LinkSnp;
      endcase
      if (!timed) return;
      reset_at[stage] = msg.cycle + 1;
      settings.reset_cycles.push_back(msg.cycle + 1);
      next_allowed = msg.cycle + 1500;
      stage++;
    endfunction
  endclass

  class reset_timed_test extends random_test;
    reset_timing_watch watch;
    bit counted;

    virtual function void configure(mkl1_tb_config settings);
      lines = 40;
      spread = 2;
      length = 480;
      peer_pct = 30;
      chunks = 4;
    endfunction

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      watch = new();
      watch.settings = settings;
      mkl1_test_registry::add_observer(watch);
    endfunction

    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!counted) begin
        string names[3] = '{"a fill", "an eviction", "a snoop"};
        counted = 1'b1;
        for (int s = 0; s < 3; s++) begin
          if (s < watch.stage) $display("%s: reset in the middle of %s at cycle %0d", settings.test_name, names[s],
                                        watch.reset_at[s]);
          else test_error($sformatf("no reset was timed on %s", names[s]));
        end
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // WRITE HALVES AT THE PORTS
  // ---------------------------------------------------------------------------
  // AMOs and successful SCs add a write half to the side unit's queue in
  // their own pass. They are kept by the cycle of the acceptance that
  // completed them, so a run can show at the ports how closely they followed
  // one another.
  class rmw_stream_watch extends mkl1_observer;
    int unsigned taken[longint unsigned];  // the thread, by cycle
    longint unsigned amos;
    longint unsigned scs;
    longint unsigned partial_stores;

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (outcome != OutComplete || op.error) return;
      case (op.op)
        OpAmo: amos++;
        OpSc: if (op.result == 0) scs++;
        OpStore: if (op.mask != '0 && op.mask != '1) partial_stores++;
        default: ;
      endcase
      if (op.op == OpAmo || (op.op == OpSc && op.result == 0)) taken[op.accept_cycle] = op.thread;
    endfunction

    // taken in the cycle after another one
    function longint unsigned back_to_back(longint unsigned from = 0);
      longint unsigned count = 0;
      foreach (taken[c]) if (c > from && taken.exists(c - 1)) count++;
      return count;
    endfunction

    // most taken in any window of the given length
    function int unsigned densest(int unsigned window);
      longint unsigned recent[$];
      int unsigned most = 0;
      foreach (taken[c]) begin
        recent.push_back(c);
        while (recent[0] + window <= c) void'(recent.pop_front());
        if (recent.size() > most) most = recent.size();
      end
      return most;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SCRUB BEHIND A FULL WRITE-HALF QUEUE
  // ---------------------------------------------------------------------------
  // Threads 1 and up (+amo_threads, 7 by default) run streams of AMOs on the
  // even words of lines they own, which keeps the side unit's write-half
  // queue near its limit, while thread 0 reads a word with a single-bit
  // error, whose scrub then waits for room. +room_op=sc runs LR/SC pairs in
  // place of the AMOs, +room_op=mixed runs AMOs, LR/SC pairs and partial
  // stores in turn while the peer reads and writes the same lines, and
  // +room_op=partial has thread 1 run partial stores beside the AMO streams
  // of the others, so that partial drains meet a queue kept near full. Every
  // read must return the corrected word without the error flag, the error
  // must be counted as corrected, and the stored word must be corrected once
  // the round is over. The reference checker holds every AMO result and the
  // final memory. The run also fails when fewer AMOs or SCs than its
  // required count were taken in the cycle after another one.
  localparam int unsigned RoomPairsAmo = 40;  // per AMO thread
  localparam int unsigned RoomPairsSc = 12;
  localparam int unsigned RoomPairsMixed = 8;

  class err_scrub_room_test extends err_test;
    int unsigned rounds = 12;
    int unsigned amo_threads = 7;
    string room_op = "amo";
    rmw_stream_watch stream;

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      stream = new();
      mkl1_test_registry::add_observer(stream);
    endfunction

    // the stream of thread t on its line for one round
    function void stream_ops(mkl1_phase p, int unsigned t, paddr_t line);
      for (int i = 0; i < 24; i++) begin
        paddr_t addr = line | paddr_t'(16 * (i % 4));
        int unsigned kind = room_op == "sc" ? 1 : (room_op == "mixed" ? (i + t) % 3 : 0);
        if (room_op == "partial" && t == 1) kind = 2;
        case (kind)
          0: void'(add(p, t, OpAmo, addr));
          1: begin
            void'(add(p, t, OpLr, addr));
            void'(add(p, t, OpSc, addr));
          end
          default: void'(store_mask(p, t, addr, byte_mask_t'(8'h0f << (i % 5))));
        endcase
      end

      // Reads after the partial stores let the checker retire them, which
      // it must do to keep up with 24 stores a round on four words
      if (room_op == "partial" && t == 1) begin
        void'(add(p, t, OpFence, '0));
        for (int w = 0; w < 4; w++) void'(load(p, t, line | paddr_t'(16 * w)));
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      paddr_t own_lines[MaxThreads];
      longint unsigned pairs;
      int unsigned needed;
      void'($value$plusargs("amo_threads=%d", amo_threads));
      void'($value$plusargs("room_op=%s", room_op));
      if (amo_threads >= threads) amo_threads = threads - 1;
      if (room_op != "amo" && room_op != "sc" && room_op != "mixed" && room_op != "partial") begin
        test_error($sformatf("+room_op=%s is none of amo, sc, mixed and partial", room_op));
        return;
      end
      if (!settings.secded) begin
        test_error("this test needs a build with SECDED");
        return;
      end
      if (!backdoor_ready()) return;
      for (int t = 1; t <= amo_threads; t++) begin
        own_lines[t] = fresh_line(40 + t);
        bring_in(t, own_lines[t], 1'b1);
      end
      for (int r = 0; r < rounds; r++) begin
        paddr_t addr = fresh_line(24 + r % 8) | paddr_t'(8 * (1 + r % 7));
        err_site site;
        mkl1_phase p;
        mkl1_core_op reads[$];
        logic [31:0] corrected;
        bring_in(0, addr & ~paddr_t'(63));
        site = locate_word(addr, initial_word(addr));
        if (site == null) return;
        read_counts();
        corrected = kind_count[1];
        flip_word(site, entry_t'(1) << ((r * 13) % 72));
        p = phase(0);
        for (int t = 1; t <= amo_threads; t++) stream_ops(p, t, own_lines[t]);
        if (room_op == "mixed")
          for (int k = 0; k < 6; k++)
            peer_op(p, k % 2 ? PeerWrite : PeerRead, own_lines[1 + (r + k) % amo_threads] | paddr_t'(8 + 16 * (k % 4)),
                    10 + 24 * k);
        for (int i = 0; i < 6; i++) reads.push_back(load(p, 0, addr));
        run();
        wait_cycles(20);
        read_counts();
        foreach (reads[i]) expect_result(reads[i], initial_word(addr), 1'b0, $sformatf("round %0d, read %0d", r, i));
        if (kind_count[1] == corrected) test_error($sformatf("round %0d: the single-bit error was not counted", r));
        if (stored(site) !== site.good)
          test_error($sformatf("round %0d: word %012h holds %018h after the round, expected the corrected %018h", r,
                               addr, stored(site), site.good));
      end
      reg_write(ErrStatusAddr, 32'h1f);

      pairs = stream.back_to_back();
      needed = room_op == "partial" ? (amo_threads - 1) * RoomPairsAmo :
          amo_threads * (room_op == "sc" ? RoomPairsSc : (room_op == "mixed" ? RoomPairsMixed : RoomPairsAmo));
      $display("room: %0d stream threads running %s streams: %0d AMOs, %0d successful SCs and %0d partial stores completed; %0d AMOs or SCs taken in the cycle after another (at least %0d), at most %0d in 16 cycles",
               amo_threads, room_op, stream.amos, stream.scs, stream.partial_stores, pairs, needed, stream.densest(16));
      if (pairs < needed)
        test_error($sformatf("%0d AMOs or SCs were taken in the cycle after another, below the %0d this run must show",
                             pairs, needed));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // SNPSHARED OF A LINE UNDER ITS UPGRADE
  // ---------------------------------------------------------------------------
  // The peer reads X first, so the home grants the reader here X in S, and
  // the peer then drops its clean copy. Another thread stores to X, which
  // sends a CleanUnique, and the home puts a peer read of X ahead of it.
  // The interface does not confine SnpShared to an owner, and the home of
  // the testbench snoops this cache for a peer request that it puts ahead
  // of one of this cache's own, so the SnpShared meets X in S under its
  // upgrade (SM_A). It must be answered without data, the upgrade must
  // still be granted, and a later load must see the store.
  class snoop_shared_upgrade_test extends model_case_test;
    bit round_line[line_addr_t];
    bit offered[line_addr_t];
    int unsigned kept_shared;

    virtual function void tune();
      sweep = 8;
      latency = 30;
      collision_text = "a SnpShared of X came between its CleanUnique and the grant";
    endfunction

    virtual function void build_round(model_round r);
      model_phase peer_phase = stage(4);
      model_phase read_phase = stage(4);
      model_phase drop_phase = stage(4);
      model_phase round_phase = stage(4);
      model_phase check_phase = stage(4);
      int unsigned writer = (r.index + 1) % threads;
      r.x = fresh(round_set(r));
      round_line[line_of(r.x)] = 1'b1;
      r.peers["read"] = peer(peer_phase, PeerRead, r.x, 0);
      r.ops["read"] = at_op(read_phase, 0, r.index % threads, OpLoad, r.x);
      r.peers["drop"] = peer(drop_phase, PeerEvict, r.x, 0);
      r.ops["store"] = at_op(round_phase, 0, writer, OpStore, r.x | paddr_t'(8));
      void'(at_op(round_phase, 0, writer, OpFence, '0));
      r.ops["check"] = at_op(check_phase, 0, (r.index + 2) % threads, OpLoad, r.x | paddr_t'(8));
    endfunction

    // a peer read ahead of each round line's first CleanUnique
    virtual function mkl1_peer_op peer_at_request(l2_req_t req, longint unsigned cycle, output bit behind);
      mkl1_peer_op op;
      behind = 1'b0;
      if (req.op != ReqCleanUnique || !round_line.exists(req.line) || offered.exists(req.line)) return null;
      offered[req.line] = 1'b1;
      op = new(PeerRead, mkl1_tb_pkg::line_base(req.line) + paddr_t'(16), '0, '1);
      return op;
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op read_op = r.ops["read"];
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg read_req = log.request(ReqReadShared, r.x, read_op.issue_cycle);
      mkl1_link_msg read_grant = log.grant(read_req);
      mkl1_link_msg upgrade = log.request(ReqCleanUnique, r.x, store_op.issue_cycle);
      mkl1_link_msg granted = log.grant(upgrade);
      mkl1_link_msg snoop_msg = log.snoop(SnpShared, r.x, store_op.issue_cycle);
      mkl1_link_msg resp = log.answer(snoop_msg);
      expect_value(r, "the load after the store", r.ops["check"].result, store_op.data);
      if (read_grant == null || read_grant.link != LinkL2Dat || read_grant.l2_dat.grant != MesiS) return 1'b0;
      if (upgrade == null || snoop_msg == null) return 1'b0;
      if (snoop_msg.cycle <= upgrade.cycle || (granted != null && snoop_msg.cycle >= granted.cycle)) return 1'b0;
      if (resp == null) begin
        fail(r, "the SnpShared was not answered");
      end else if (resp.l1_rsp.data_follows || resp.l1_rsp.dirty) begin
        fail(r, $sformatf("the SnpShared of a line held in S was answered %s with data %0d and dirty %0d",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows, resp.l1_rsp.dirty));
      end else if (resp.l1_rsp.final_state == MesiS) begin
        kept_shared++;
      end
      if (granted == null) fail(r, "the CleanUnique was never granted");
      details = $sformatf(", %0d of them answered S", kept_shared);
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DEMAND MISS BEHIND A JOINED PREFETCH
  // ---------------------------------------------------------------------------
  // Thread T writes back its dirty line B with a CBO invalidate and then
  // prefetches B, which waits in T's miss queue for the WbAck. Thread U
  // loads B, which joins T's queued prefetch, so that the entry is now
  // served as a demand miss although T is not parked. T then loads C, a
  // line of another set. The round counts when U's load and T's load of C
  // were taken while the prefetch waited, and checks that B is read once,
  // after the WbAck, that U's load returns T's store and that T's load of C
  // completes. T's load of C may replay while B's entry waits, and the test
  // prints how often it did.
  class demand_behind_joined_prefetch_test extends model_case_test;
    localparam int unsigned PrefetchAt = 10;
    localparam int unsigned JoinLead = 3;
    localparam int unsigned DemandLead = 6;
    int unsigned replayed_rounds;
    int unsigned worst_replays;

    virtual function void tune();
      sweep = 32;
      latency = 60;
      collision_text = "thread U's load of B and thread T's load of C were taken while T's prefetch of B waited for the WbAck";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      int unsigned owner = r.index % threads;
      int unsigned joiner = (r.index + 1) % threads;
      int unsigned prefetch_at = PrefetchAt + 2 * (r.index / threads);
      r.x = fresh(round_set(r));
      r.y = fresh(round_set(r) + 24);
      r.ops["dirty"] = at_op(setup_phase, 0, owner, OpStore, r.x);
      void'(at_op(setup_phase, 0, owner, OpFence, '0));
      r.ops["clean"] = at_op(round_phase, 0, owner, OpCboInval, r.x);
      r.ops["prefetch"] = at_op(round_phase, prefetch_at, owner, OpPrefetchR, r.x);
      r.ops["demand"] = at_op(round_phase, prefetch_at + DemandLead, owner, OpLoad, r.y);
      r.ops["join"] = at_op(round_phase, prefetch_at + JoinLead, joiner, OpLoad, r.x);
      r.ops["check"] = at_op(check_phase, 0, (r.index + 2) % threads, OpLoad, r.x);
    endfunction

    function int unsigned parks_of(mkl1_core_op op);
      int unsigned found = 0;
      foreach (log.parked[i]) if (log.parked[i] == op) found++;
      return found;
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op clean = r.ops["clean"];
      mkl1_core_op prefetch_op = r.ops["prefetch"];
      mkl1_core_op join_op = r.ops["join"];
      mkl1_core_op demand = r.ops["demand"];
      mkl1_link_msg wback = log.request(ReqWriteBack, r.x, clean.issue_cycle);
      mkl1_link_msg acked = log.ack(wback);
      int unsigned replays;
      expect_value(r, "thread U's load of B", join_op.result, r.ops["dirty"].data);
      expect_value(r, "the load of B after the round", r.ops["check"].result, r.ops["dirty"].data);
      if (!demand.completed) fail(r, "thread T's load of C did not complete");
      if (wback == null) begin
        fail(r, "the CBO invalidate sent no WriteBack");
        return 1'b0;
      end
      if (acked == null) begin
        fail(r, "the WriteBack got no WbAck");
        return 1'b0;
      end
      if (log.reads(r.x, clean.issue_cycle, acked.cycle) != 0)
        fail(r, "B was read before the WbAck of its WriteBack");
      if (log.reads(r.x, acked.cycle) != 1)
        fail(r, $sformatf("B was read %0d times after the WbAck, expected once", log.reads(r.x, acked.cycle)));
      if (prefetch_op.accept_cycle <= wback.cycle || join_op.issue_cycle >= acked.cycle ||
          demand.issue_cycle >= acked.cycle)
        return 1'b0;
      replays = demand.accepts - 1 - parks_of(demand);
      if (replays > 0) replayed_rounds++;
      if (replays > worst_replays) worst_replays = replays;
      details = $sformatf("; thread T's load of C replayed in %0d of them, at most %0d times", replayed_rounds,
                          worst_replays);
      return 1'b1;
    endfunction
  endclass

  function automatic mkl1_program make_cover_test(string name);
    case (name)
      "snoop_open_miss": begin snoop_open_miss_test t = new(); return t; end
      "snoop_clean_pending": begin snoop_clean_pending_test t = new(); return t; end
      "prefetch_queue_full": begin prefetch_queue_full_test t = new(); return t; end
      "lr_holds_full": begin lr_holds_full_test t = new(); return t; end
      "reset_timed": begin reset_timed_test t = new(); return t; end
      "err_scrub_room": begin err_scrub_room_test t = new(); return t; end
      "snoop_shared_upgrade": begin snoop_shared_upgrade_test t = new(); return t; end
      "demand_behind_joined_prefetch": begin demand_behind_joined_prefetch_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_cover_test_names(ref string names[$]);
    names = {names, "snoop_open_miss", "snoop_clean_pending", "prefetch_queue_full", "lr_holds_full", "reset_timed",
             "err_scrub_room", "snoop_shared_upgrade", "demand_behind_joined_prefetch"};
  endfunction
