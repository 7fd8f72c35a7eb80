// Corner-case counts seen at the ports, and the ordering and hold table tests that use them.

  // ---------------------------------------------------------------------------
  // CORNER-CASE COUNTS
  // ---------------------------------------------------------------------------
  // Counts how often each corner case of a test happened, from the core and
  // link transfers alone. A test names the counts it needs and their least
  // values, and the run fails at its end when one falls short.
  class corner_watch extends mkl1_observer;
    longint unsigned counts[string];
    int unsigned needed[string];

    // line state seen on the links
    longint unsigned read_cycle[line_addr_t];
    l2_req_op_e read_op[line_addr_t];
    longint unsigned fill_cycle[line_addr_t];
    longint unsigned unique_snoop_cycle[line_addr_t];
    longint unsigned counted_snoop[line_addr_t];
    l2_snp_op_e snoop_op[line_addr_t];
    longint unsigned snoop_arrival[line_addr_t];
    bit snoop_open[line_addr_t];

    // parked requests and stores, per line
    longint unsigned park_cycle[int unsigned];
    line_addr_t park_line[int unsigned];
    longint unsigned park_accept[int unsigned];
    int unsigned park_thread[int unsigned];
    longint unsigned store_cycle[line_addr_t][$];
    int unsigned store_thread[line_addr_t][$];
    bit upgrade_owed[line_addr_t];

    // LR followed by SC, per thread
    bit lr_open[MaxThreads];
    line_addr_t lr_line[MaxThreads];
    longint unsigned lr_done[MaxThreads];
    bit lr_switch[MaxThreads];
    bit lr_shared[MaxThreads];
    bit lr_unique[MaxThreads];
    longint unsigned sc_accept[MaxThreads];

    // evictions watched by the test: victim line and the line that evicts it
    line_addr_t victims[$];
    line_addr_t evictors[$];
    longint unsigned evict_accept[$];
    longint unsigned evict_read[$];
    longint unsigned evict_snoop[$];
    longint unsigned evict_wb[$];
    longint unsigned evict_ack[$];

    // held lines: snoop answer bound and parked-load progress
    bit watch_holds;
    int unsigned held_bound = 24;
    int unsigned progress_bound = 64;
    longint unsigned worst_held_snoop;
    longint unsigned held_snoops;
    longint unsigned full_cycles;
    longint unsigned full_snoops;
    longint unsigned worst_progress;
    longint unsigned last_sample;
    int unsigned fill_waiters[line_addr_t];  // parked requests that a fill woke and that have not completed
    longint unsigned hold_start[line_addr_t];  // the first wake after the line's fill
    longint unsigned fill_full_cycles;
    int unsigned most_fill_holds;
    bit progress_on = 1'b1;  // cleared while a test holds the core back
    int unsigned fill_limit = 5;  // fill holds live when a new pass must leave four entries free

    function void require(string name, int unsigned at_least);
      needed[name] = at_least;
      if (!counts.exists(name)) counts[name] = 0;
    endfunction

    function void bump(string name);
      if (counts.exists(name)) counts[name]++;
      else counts[name] = 1;
    endfunction

    function void watch_eviction(line_addr_t victim, line_addr_t evictor);
      victims.push_back(victim);
      evictors.push_back(evictor);
      evict_accept.push_back(0);
      evict_read.push_back(0);
      evict_snoop.push_back(0);
      evict_wb.push_back(0);
      evict_ack.push_back(0);
    endfunction

    function void error(string message);
      mkl1_tb_pkg::mkl1_tb_log::error("corner", message);
    endfunction

    // LR holds that the ports show as live: the LR completed less than 16
    // cycles ago and its thread has taken no SC since.
    function int unsigned live_lr_holds(longint unsigned cycle);
      int unsigned live = 0;
      for (int t = 0; t < MaxThreads; t++)
      if (lr_open[t] && cycle < lr_done[t] + 16 && sc_accept[t] <= lr_done[t]) live++;
      return live;
    endfunction

    // Fill holds that the ports show as live: the wake of the fill's pass
    // came less than 16 cycles ago and a request that it woke has not
    // completed yet.
    function int unsigned live_fill_holds(longint unsigned cycle);
      int unsigned live = 0;
      foreach (fill_waiters[line])
      if (fill_waiters[line] > 0 && hold_start.exists(line) && hold_start[line] >= fill_cycle[line] &&
          cycle < hold_start[line] + 16)
        live++;
      return live;
    endfunction

    function bit line_held(line_addr_t line, longint unsigned cycle);
      for (int t = 0; t < MaxThreads; t++)
      if (lr_open[t] && lr_line[t] == line && cycle < lr_done[t] + 16 && sc_accept[t] <= lr_done[t]) return 1'b1;
      return fill_cycle.exists(line) && cycle <= fill_cycle[line] + 16;
    endfunction

    // CORE SIDE
    // A fill's pass wakes its waiters, which the ports show as the hold's start.
    virtual function void wake(int unsigned thread, longint unsigned cycle);
      foreach (park_thread[id]) begin
        line_addr_t line;
        if (park_thread[id] != thread) continue;
        line = park_line[id];
        if (!fill_cycle.exists(line) || fill_cycle[line] < park_cycle[id]) continue;
        if (hold_start.exists(line) && hold_start[line] >= fill_cycle[line]) continue;
        hold_start[line] = cycle;
        if (watch_holds) begin
          if (live_fill_holds(cycle) > most_fill_holds) most_fill_holds = live_fill_holds(cycle);
          sample_holds(cycle);
        end
      end
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      line_addr_t line = op.addr[PaddrWidth-1:LineOffsetWidth];
      for (int t = 0; t < MaxThreads; t++) if (t != op.thread && lr_open[t]) lr_switch[t] = 1'b1;
      if (op.op == OpSc) sc_accept[op.thread] = cycle;
      if (op.op == OpStore) begin
        store_cycle[line].push_back(cycle);
        store_thread[line].push_back(op.thread);
        if (store_cycle[line].size() > 16) begin
          void'(store_cycle[line].pop_front());
          void'(store_thread[line].pop_front());
        end
      end
      foreach (evictors[i]) if (evictors[i] == line && evict_accept[i] == 0) evict_accept[i] = cycle;
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      line_addr_t line = op.addr[PaddrWidth-1:LineOffsetWidth];
      if (watch_holds && cycle != last_sample) begin
        last_sample = cycle;
        sample_holds(cycle);
      end
      if (outcome == OutPark && op.op inside {OpLoad, OpLr, OpAmo, OpSc}) begin
        if (!park_cycle.exists(op.id)) begin
          park_cycle[op.id] = cycle;
          park_accept[op.id] = op.accept_cycle;
        end
        park_line[op.id] = line;
        park_thread[op.id] = op.thread;
        return;
      end
      if (outcome != OutComplete) return;

      // a parked request completing after its fill
      if (park_cycle.exists(op.id)) begin
        if (fill_cycle.exists(line) && fill_cycle[line] > park_cycle[op.id]) begin
          longint unsigned fill = fill_cycle[line];
          if (fill_waiters.exists(line) && fill_waiters[line] > 0) fill_waiters[line]--;
          if (unique_snoop_cycle.exists(line) && unique_snoop_cycle[line] > fill &&
              unique_snoop_cycle[line] < cycle &&
              (!counted_snoop.exists(line) || counted_snoop[line] != unique_snoop_cycle[line])) begin
            counted_snoop[line] = unique_snoop_cycle[line];
            bump("snoop_between_fill_and_completion");
          end
          if (watch_holds && progress_on) begin
            if (cycle - fill > worst_progress) worst_progress = cycle - fill;
            if (cycle - fill > progress_bound)
              error($sformatf("%s completed %0d cycles after the fill of its line, bound %0d", op.image(),
                              cycle - fill, progress_bound));
          end
        end
        park_cycle.delete(op.id);
        park_line.delete(op.id);
        park_accept.delete(op.id);
        park_thread.delete(op.id);
      end

      if (op.op == OpLr && !op.error) begin
        lr_open[op.thread] = 1'b1;
        lr_line[op.thread] = line;
        lr_done[op.thread] = cycle;
        lr_switch[op.thread] = 1'b0;
        lr_shared[op.thread] = 1'b0;
        lr_unique[op.thread] = 1'b0;
      end else if (op.op == OpSc && lr_open[op.thread]) begin
        if (lr_line[op.thread] == line && lr_switch[op.thread]) begin
          if (lr_unique[op.thread] && op.result == 1) bump("lrsc_snoop_unique_sc_fails");
          if (lr_shared[op.thread] && !lr_unique[op.thread] && op.result == 0) bump("lrsc_snoop_shared_sc_succeeds");
        end
        lr_open[op.thread] = 1'b0;
      end
    endfunction

    // LINK SIDE
    virtual function void link_message(mkl1_link_msg msg);
      line_addr_t line = msg.line;
      case (msg.link)
        LinkReq: begin
          if (msg.req.op inside {ReqReadShared, ReqReadUnique}) begin
            read_cycle[line] = msg.cycle;
            read_op[line] = msg.req.op;
            upgrade_owed[line] = 1'b0;
            foreach (evictors[i]) if (evictors[i] == line && evict_read[i] == 0 && evict_accept[i] != 0) evict_read[i] = msg.cycle;
          end
          if (msg.req.op == ReqCleanUnique && upgrade_owed.exists(line) && upgrade_owed[line]) begin
            upgrade_owed[line] = 1'b0;
            bump("merge_store_upgrades_load");
          end
          if (msg.req.op == ReqWriteBack)
            foreach (victims[i]) if (victims[i] == line && evict_accept[i] != 0 && evict_wb[i] == 0) evict_wb[i] = msg.cycle;
        end
        LinkL2Dat: if (msg.l2_dat.beat) fill_done(line, msg.cycle);
        LinkL2Rsp: begin
          if (msg.l2_rsp.op == RspComp) upgrade_done(line, msg.cycle);
          if (msg.l2_rsp.op == RspWbAck)
            foreach (victims[i]) if (victims[i] == line && evict_wb[i] != 0 && evict_ack[i] == 0) evict_ack[i] = msg.cycle;
        end
        LinkSnp: begin
          snoop_op[line] = msg.snp.op;
          snoop_arrival[line] = msg.cycle;
          snoop_open[line] = 1'b1;
          if (msg.snp.op == SnpUnique) unique_snoop_cycle[line] = msg.cycle;
          foreach (victims[i]) if (victims[i] == line && evict_accept[i] != 0 && evict_snoop[i] == 0) evict_snoop[i] = msg.cycle;
          if (watch_holds && line_held(line, msg.cycle)) begin
            held_snoops++;
            if (live_lr_holds(msg.cycle) >= MaxThreads) begin
              full_snoops++;
              bump("snoop_while_hold_table_full");
            end
            if (live_fill_holds(msg.cycle) >= fill_limit) bump("snoop_while_fill_holds_at_limit");
          end
        end
        LinkL1Rsp: begin
          if (msg.l1_rsp.op == L1RspSnpResp && snoop_open.exists(line) && snoop_open[line]) begin
            for (int t = 0; t < MaxThreads; t++) begin
              if (!lr_open[t] || lr_line[t] != line) continue;
              if (snoop_op[line] == SnpUnique) lr_unique[t] = 1'b1;
              else lr_shared[t] = 1'b1;
            end
            if (!msg.l1_rsp.data_follows) snoop_answered(line, msg.cycle);
          end
        end
        LinkL1Dat: begin
          if (msg.l1_dat.op == L1DatSnoop && msg.l1_dat.beat == 1'b0 && snoop_open.exists(line) && snoop_open[line])
            snoop_answered(line, msg.cycle);
        end
        default: ;
      endcase
    endfunction

    // Both beats of a CompData are in. A load parked on the line and a store
    // of another thread taken while its read was out share the MSHR, and
    // the store's ownership shows as ReadUnique or a CleanUnique after the fill.
    function void fill_done(line_addr_t line, longint unsigned cycle);
      longint unsigned first_load = 0;
      int unsigned load_thread = MaxThreads;
      bit merged = 1'b0;
      fill_cycle[line] = cycle;
      fill_waiters[line] = 0;
      foreach (park_line[id]) if (park_line[id] == line && park_cycle[id] <= cycle) fill_waiters[line]++;
      if (watch_holds) begin
        if (live_fill_holds(cycle) > most_fill_holds) most_fill_holds = live_fill_holds(cycle);
        if (cycle != last_sample) begin
          last_sample = cycle;
          sample_holds(cycle);
        end
      end
      if (!read_cycle.exists(line)) return;
      foreach (park_line[id]) begin
        if (park_line[id] != line || park_cycle[id] > cycle) continue;
        if (first_load == 0 || park_accept[id] < first_load) begin
          first_load = park_accept[id];
          load_thread = park_thread[id];
        end
      end
      if (first_load == 0) return;
      if (store_cycle.exists(line))
      foreach (store_cycle[line][i])
      if (store_thread[line][i] != load_thread && store_cycle[line][i] > first_load && store_cycle[line][i] <= cycle)
        merged = 1'b1;
      if (!merged) return;
      bump("merge_load_and_store_of_two_threads");
      if (read_op[line] == ReqReadUnique) bump("merge_store_upgrades_load");
      else upgrade_owed[line] = 1'b1;
    endfunction

    // A Comp grants an upgrade, which holds the line like a fill.
    function void upgrade_done(line_addr_t line, longint unsigned cycle);
      fill_cycle[line] = cycle;
      fill_waiters[line] = 0;
      foreach (park_line[id]) if (park_line[id] == line && park_cycle[id] <= cycle) fill_waiters[line]++;
      if (!watch_holds) return;
      if (live_fill_holds(cycle) > most_fill_holds) most_fill_holds = live_fill_holds(cycle);
      if (cycle != last_sample) begin
        last_sample = cycle;
        sample_holds(cycle);
      end
    endfunction

    function void snoop_answered(line_addr_t line, longint unsigned cycle);
      longint unsigned took = cycle - snoop_arrival[line];
      snoop_open[line] = 1'b0;
      if (!watch_holds || !line_held(line, snoop_arrival[line])) return;
      if (took > worst_held_snoop) worst_held_snoop = took;
      if (took > held_bound)
        error($sformatf("snoop to held line %011h arrived at %0d and was answered at %0d, bound %0d cycles", line,
                        snoop_arrival[line], cycle, held_bound));
    endfunction

    // Every thread has a live LR hold, so the hold table is full. Sampled
    // in the cycles that present an outcome.
    function void sample_holds(longint unsigned cycle);
      if (live_lr_holds(cycle) >= MaxThreads) full_cycles++;
      if (live_fill_holds(cycle) >= fill_limit) fill_full_cycles++;
    endfunction

    // Each watched eviction is placed in the window that its snoop hit.
    function void classify_evictions();
      foreach (victims[i]) begin
        longint unsigned s = evict_snoop[i];
        if (evict_accept[i] == 0 || s == 0) continue;
        if (evict_wb[i] == 0) begin
          if (evict_read[i] == 0 || s <= evict_read[i]) bump("evict_snoop_before_eviction_read");
        end else if (s < evict_wb[i]) begin
          bump("evict_snoop_in_buffer_before_writeback");
        end else if (evict_ack[i] == 0 || s < evict_ack[i]) begin
          bump("evict_snoop_after_writeback_before_wback");
        end
      end
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      if (!asserted) return;
      park_cycle.delete();
      park_line.delete();
      park_accept.delete();
      park_thread.delete();
      snoop_open.delete();
      foreach (lr_open[t]) lr_open[t] = 1'b0;
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      classify_evictions();
      if (watch_holds)
        $display("corner: %0d snoops to held lines, worst answer %0d cycles (bound %0d); %0d cycles and %0d snoops with every thread holding an LR line; %0d cycles with at least %0d fill holds, at most %0d at once; worst parked-load completion %0d cycles after its fill (bound %0d)",
                 held_snoops, worst_held_snoop, held_bound, full_cycles, full_snoops, fill_full_cycles, fill_limit, most_fill_holds, worst_progress,
                 progress_bound);
      foreach (counts[name]) begin
        if (needed.exists(name)) begin
          $display("corner: %s happened %0d times, at least %0d required", name, counts[name], needed[name]);
          if (counts[name] < needed[name])
            error($sformatf("%s happened %0d times, below the %0d this test must show", name, counts[name],
                            needed[name]));
        end else begin
          $display("corner: %s happened %0d times", name, counts[name]);
        end
      end
    endfunction
  endclass

  corner_watch corners;

  // ---------------------------------------------------------------------------
  // ORDER TESTS
  // ---------------------------------------------------------------------------
  // Loads and stores of every thread and the peer on a few hot words, with
  // every data byte either 5A or A5. Almost every byte then matches many
  // writes, and only the order rules of the checker tie a read to its write.
  class order_narrow_test extends random_test;
    virtual function void configure(mkl1_tb_config settings);
      mix = 2;
      lines = 6;
      spread = 2;
      length = 200;
      peer_pct = 100;
    endfunction

    function word_t narrow();
      word_t value;
      for (int b = 0; b < WordBytes; b++) value[b*8+:8] = $urandom_range(1, 0) ? 8'ha5 : 8'h5a;
      return value;
    endfunction

    virtual function void build();
      super.build();
      foreach (phases[i]) begin
        for (int t = 0; t < MaxThreads; t++) foreach (phases[i].ops[t][j]) if (phases[i].ops[t][j].op == OpStore) phases[i].ops[t][j].data = narrow();
        foreach (phases[i].peer[j]) if (phases[i].peer[j].kind == PeerWrite) phases[i].peer[j].data = narrow();
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // CORNER-CASE TESTS
  // ---------------------------------------------------------------------------
  // The peer writes a line while loads of several threads wait for its
  // fill. The sweep of delays puts its SnpUnique after the fill data and
  // before the woken loads have completed on some rounds.
  class snoop_fill_race_count_test extends snoop_fill_race_test;
    virtual function void configure(mkl1_tb_config settings);
      corners.require("snoop_between_fill_and_completion", 4);
    endfunction
  endclass

  // The peer reads every line first, so the home grants the load's fill in
  // S and the store's ownership shows on the links. The store's thread first
  // runs two FENCEs, which complete at once on an empty store buffer, so the
  // load has taken its MSHR when the store joins.
  class merge_count_test extends merge_test;
    virtual function void configure(mkl1_tb_config settings);
      corners.require("merge_load_and_store_of_two_threads", 6);
      corners.require("merge_store_upgrades_load", 6);
    endfunction

    virtual function void build();
      mkl1_phase shared = phase(0);
      for (int round = 0; round < 12; round++) peer_op(shared, PeerRead, word_address(100 + round, round * 3 % sets) | 56);
      for (int round = 0; round < 12; round++) begin
        mkl1_phase p = phase(3);
        paddr_t line = word_address(100 + round, round * 3 % sets);
        int unsigned first = round % threads;
        int unsigned second = (round + 1) % threads;
        void'(load(p, first, line));
        void'(add(p, second, OpFence, '0));
        void'(add(p, second, OpFence, '0));
        void'(store(p, second, line | 8));
        if (round % 3 == 2) for (int t = 0; t < threads; t++) if (t != first && t != second) void'(load(p, t, line | 16));
        void'(add(p, second, OpFence, '0));
        void'(load(p, first, line | 8));
      end
    endfunction
  endclass

  class merge_busy_count_test extends merge_busy_test;
    virtual function void configure(mkl1_tb_config settings);
      corners.require("merge_load_and_store_of_two_threads", 16);
      corners.require("merge_store_upgrades_load", 16);
    endfunction

    virtual function void build();
      mkl1_phase shared = phase(0);
      for (int line = 0; line < 32; line++) peer_op(shared, PeerRead, word_address(7600 + line, line % sets) | 56);
      for (int round = 0; round < 8; round++) begin
        mkl1_phase p = phase(3);
        for (int k = 0; k < 4 && k < threads; k++) begin
          paddr_t line = word_address(7600 + round * 4 + k, (round * 4 + k) % sets);
          int unsigned first = (k + round) % threads;
          int unsigned second = (k + round + 4) % threads;
          void'(load(p, first, line | paddr_t'(8 * k)));
          void'(add(p, second, OpFence, '0));
          void'(add(p, second, OpFence, '0));
          void'(store(p, second, line | paddr_t'(8 * (k + 1))));
          void'(load(p, second, line | paddr_t'(8 * (k + 2))));
        end
        for (int t = 0; t < threads; t++) void'(add(p, t, OpFence, '0));
      end
    endfunction
  endclass

  class lrsc_count_test extends lrsc_test;
    virtual function void configure(mkl1_tb_config settings);
      corners.require("lrsc_snoop_unique_sc_fails", 4);
      corners.require("lrsc_snoop_shared_sc_succeeds", 4);
    endfunction
  endclass

  // The peer writes the word now and then, and reads it in the cycle after
  // an LR completes once an SC has succeeded since its last read, so that
  // SnpShared finds the line in M between an LR and its SC.
  class lrsc_loop_count_test extends lrsc_loop_test;
    longint unsigned last_lr;
    longint unsigned last_success;
    longint unsigned last_peer;

    virtual function void configure(mkl1_tb_config settings);
      corners.require("lrsc_snoop_unique_sc_fails", 2);
      corners.require("lrsc_snoop_shared_sc_succeeds", 2);
    endfunction

    virtual function void check(mkl1_core_op op);
      super.check(op);
      if (op.op == OpLr) last_lr = now();
      if (op.op == OpSc && op.result == 0) last_success = now();
    endfunction

    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      mkl1_peer_op op = super.next_peer_op(cycle);
      if (op != null || current >= phases.size()) return op;
      if (last_success > last_peer && last_lr > last_success && cycle <= last_lr + 1) begin
        last_peer = cycle;
        op = new(PeerRead, addr | 8);
      end
      return op;
    endfunction
  endclass

  // A dirty line of thread 0, which may allocate only in way 0, is evicted
  // by thread 0's next miss to its set while the peer reads or writes it.
  // The sweep of the peer's delay puts the snoop before the eviction read,
  // while the line waits in a write-back buffer, and between WriteBack and
  // WbAck.
  class evict_snoop_race_count_test extends apb_test;
    int unsigned rounds = 48;

    virtual function void configure(mkl1_tb_config settings);
      corners.require("evict_snoop_before_eviction_read", 2);
      corners.require("evict_snoop_in_buffer_before_writeback", 2);
      corners.require("evict_snoop_after_writeback_before_wback", 2);
    endfunction

    virtual function void build();
      for (int round = 0; round < rounds; round++) begin
        int unsigned set = 30 + round % 8;
        paddr_t victim = word_address(500 + round, set);
        paddr_t evictor = word_address(600 + round, set);
        mkl1_phase p = phase(4);
        mkl1_phase q = phase(0);
        void'(store(p, 0, victim));
        void'(store(p, 0, victim | 56));
        void'(add(p, 0, OpFence, '0));
        void'(load(q, 0, evictor));
        for (int t = 1; t < threads; t++) void'(load(q, t, word_address(700, 40 + t)));
        peer_op(q, round % 2 ? PeerWrite : PeerRead, victim | 56, round % 24);
        void'(load(q, 0, victim));
        corners.watch_eviction(line_of(victim), line_of(evictor));
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [7:0] masks[MaxThreads];
      if (!settings.partition) test_error("this test needs a build with partitioning");
      foreach (masks[t]) masks[t] = t == 0 ? 8'h01 : 8'hfe;
      set_masks(masks);
      run_phases(phases.size());
      all_masks(8'hff);
    endtask
  endclass

  // Threads 0 to 3 may allocate only in the target way. Each round has them
  // miss on new lines, and the way's disable is written while at least one
  // of their reads is out, so its fill must go to the way being disabled.
  // The fill completes and the sweep then removes the line.
  class way_disable_fill_test extends reconfig_test;
    int unsigned order[$] = {0, 5, 7, 2};

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      settings.l2_latency = 80;
      corners.require("disable_with_fill_headed_for_way", order.size());
    endfunction

    function paddr_t target(int unsigned round, int unsigned t);
      return word_address(6400 + round * 8 + t, 16 + round * 4 + t);
    endfunction

    virtual function void build();
      foreach (order[round]) begin
        mkl1_phase p = phase(0);
        for (int t = 0; t < 4 && t < threads; t++) begin
          void'(load(p, t, target(round, t)));
          void'(store(p, t, target(round, t) | 8));
          void'(load(p, t, target(round, t) | 16));
        end
        background(p, 40, 16, 0, 8, 0);
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [7:0] masks[MaxThreads];
      logic [31:0] status;
      foreach (order[round]) begin
        int unsigned way = order[round];
        int unsigned headed = 0;
        longint unsigned done_at;
        foreach (masks[t]) masks[t] = t < 4 ? 8'(1 << way) : ~8'(1 << way);
        set_masks(masks);
        open_phases = round + 1;
        while (headed == 0 && current <= round) begin
          apb.wait_cycles(1);
          for (int t = 0; t < 4 && t < threads; t++) if (ports.open_read.exists(line_of(target(round, t)))) headed++;
        end
        reg_write(WayCmdAddr, 32'h100 | 32'(way));
        headed = 0;
        for (int t = 0; t < 4 && t < threads; t++) if (ports.open_read.exists(line_of(target(round, t)))) headed++;
        if (headed > 0) corners.bump("disable_with_fill_headed_for_way");
        do reg_read(WayStatusAddr, status); while (status[0]);
        done_at = now();
        $display("test: way %0d disable written with %0d reads for it out, done at %0d", way, headed, done_at);
        if (status[1] || !status[8+way]) test_error($sformatf("way %0d disable ended with status %08h", way, status));
        run_phases(round + 1);
        expect_way_change(way, 1'b0);
      end
      all_masks(8'hff);
    endtask
  endclass

  // LR rounds: every thread takes an LR on its own dirty line in
  // consecutive cycles, so eight LR holds on eight lines are live at once,
  // and then misses on a new line. Upgrade rounds: the peer first reads
  // every thread's line, so each is shared here, and then every thread runs
  // an LR and an SC on it. Each SC parks while its CleanUnique is out, and
  // once all eight have parked the core offers a request in only one cycle
  // in twenty, so no woken SC ends its upgrade's hold early and the fill
  // holds reach the limit at which new passes wait. The peer reads or
  // writes a held line once a round is full. Snoops to held lines must start their answer
  // within 24 cycles, and parked loads of the LR rounds, where the core
  // re-issues at once, must complete within 64 cycles of their fill.
  class hold_table_count_test extends mkl1_test_base;
    int unsigned rounds = 16;
    int unsigned slow_pct = 5;
    int unsigned peer_round;
    bit slowed;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 6;
      corners.watch_holds = 1'b1;
      corners.require("snoop_while_hold_table_full", 4);
      corners.require("snoop_while_fill_holds_at_limit", 2);
    endfunction

    function paddr_t own(int unsigned t);
      return word_address(7700 + t, 56 + t % 8);
    endfunction

    // phases: warm, then per round a peer phase and a thread phase
    function bit fill_round(int unsigned index);
      return index >= 4 && index % 4 == 0;
    endfunction

    virtual function void build();
      mkl1_phase warm = phase(0);
      void'($value$plusargs("hold_rounds=%d", rounds));
      for (int t = 0; t < threads; t++) void'(store(warm, t, own(t)));
      fence_all(warm);
      for (int round = 0; round < rounds; round++) begin
        mkl1_phase shared = phase(4);
        mkl1_phase p = phase(0);
        for (int t = 0; t < threads; t++) begin
          if (round % 2 == 1) begin
            peer_op(shared, PeerRead, own(t) | 8);
            void'(add(p, t, OpLr, own(t)));
            void'(add(p, t, OpSc, own(t)));
            continue;
          end
          void'(add(p, t, OpLr, own(t)));
          void'(load(p, t, word_address(7800 + round * threads + t, (round * threads + t) % 48, 1)));
          void'(add(p, t, OpSc, own(t)));
        end
      end
    endfunction

    // Polled every cycle while the peer is idle: sets the core's pace and
    // sends one peer access a round once the round's holds are all live.
    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      mkl1_peer_op op = super.next_peer_op(cycle);
      bit full;
      if (op != null) return op;
      if (current >= phases.size()) begin
        settings.issue_pct = 100;
        return null;
      end
      corners.progress_on = !fill_round(current);
      if (fill_round(current) && started) begin
        int unsigned waiting = 0;
        foreach (corners.park_line[id]) waiting++;
        if (!slowed && waiting >= threads) begin
          slowed = 1'b1;
          settings.issue_pct = slow_pct;
        end
      end else if (slowed) begin
        slowed = 1'b0;
        settings.issue_pct = 100;
      end
      if (current == 0 || current % 2 == 1 || peer_round == current) return null;
      full = fill_round(current) ? corners.live_fill_holds(cycle) >= corners.fill_limit : corners.live_lr_holds(cycle) >= threads;
      if (!full) return null;
      peer_round = current;
      if (fill_round(current)) begin
        line_addr_t held[$];
        foreach (corners.fill_waiters[line])
        if (corners.fill_waiters[line] > 0 && corners.hold_start.exists(line) &&
            corners.hold_start[line] >= corners.fill_cycle[line] && cycle < corners.hold_start[line] + 16)
          held.push_back(line);
        op = new(PeerRead, {held[current % held.size()], 6'h10});
        mkl1_tb_pkg::mkl1_tb_log::note("test", $sformatf("peer read of line %011h with %0d fill holds live", held[current % held.size()], held.size()));
      end else begin
        op = new(current % 4 == 1 ? PeerWrite : PeerRead, own(current % threads) | 8, unique_data());
      end
      return op;
    endfunction

    virtual function bit phase_finished(mkl1_phase p);
      if (slowed && p.done_count >= p.total) begin
        slowed = 1'b0;
        settings.issue_pct = 100;
      end
      return super.phase_finished(p);
    endfunction
  endclass

  // Bursts of stores from one thread to one word with changing byte masks
  // and two-valued data, so a drain can start while younger stores to the
  // same word arrive. Other threads and the peer read and write the word
  // between and after the bursts, and the thread reads it back.
  class order_same_word_test extends order_narrow_test;
    virtual function void configure(mkl1_tb_config settings);
    endfunction

    virtual function void build();
      byte_mask_t masks[6] = '{8'h0f, 8'hf0, 8'hff, 8'h3c, 8'hc3, 8'h81};
      for (int round = 0; round < 24; round++) begin
        paddr_t word = word_address(5200 + round % 2, 44, 0);
        int unsigned writer = round % threads;
        mkl1_phase p = phase(2);
        mkl1_phase q = phase(0);
        peer_op(p, round % 2 ? PeerRead : PeerWrite, word, 0, byte_mask_t'(8'h55 << round % 2));
        for (int i = 0; i < 6; i++) begin
          mkl1_core_op op = store_mask(p, writer, word, masks[(i + round) % 6]);
          if (op != null) op.data = narrow();
        end
        void'(load(p, writer, word));
        void'(add(p, writer, OpFence, '0));
        void'(load(p, writer, word));
        for (int t = 0; t < threads; t++) if (t != writer) void'(load(q, t, word));
        peer_op(q, PeerRead, word, 4);
      end
      foreach (phases[i]) foreach (phases[i].peer[j]) if (phases[i].peer[j].kind == PeerWrite) phases[i].peer[j].data = narrow();
    endfunction
  endclass
