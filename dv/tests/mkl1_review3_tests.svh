  // ---------------------------------------------------------------------------
  // THIRD REVIEW CASES
  // ---------------------------------------------------------------------------
  // Port events of the lines a third-review test watches, and the counts
  // that show its case happened. A count below its least value fails the
  // run at its end.
  class review3_watch extends mkl1_observer;
    bit watched[line_addr_t];
    longint unsigned fill_cycle[line_addr_t];  // second beat of the latest CompData
    longint unsigned read_open[line_addr_t];  // ReadShared or ReadUnique without its CompData yet
    int unsigned reads[line_addr_t];
    longint unsigned park_accept[int unsigned];  // by request id, the acceptance that parked
    longint unsigned reissues[line_addr_t][$];  // acceptances of a parked request after its park
    longint unsigned amo_done[line_addr_t][$];  // acceptances of AMOs that completed
    longint unsigned counts[string];
    int unsigned needed[string];

    function void require(string name, int unsigned at_least);
      needed[name] = at_least;
      counts[name] = 0;
    endfunction

    function void bump(string name);
      if (counts.exists(name)) counts[name]++;
      else counts[name] = 1;
    endfunction

    function void watch(paddr_t addr);
      watched[line_of(addr)] = 1'b1;
    endfunction

    function void error(string message);
      mkl1_tb_pkg::mkl1_tb_log::error("review3", message);
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      line_addr_t line = line_of(op.addr);
      if (!watched.exists(line)) return;
      if (park_accept.exists(op.id)) reissues[line].push_back(cycle);
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      line_addr_t line = line_of(op.addr);
      if (!watched.exists(line)) return;
      if (outcome == OutPark && !park_accept.exists(op.id)) park_accept[op.id] = op.accept_cycle;
      if (outcome == OutComplete && op.op == OpAmo && !op.error) amo_done[line].push_back(op.accept_cycle);
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      if (!watched.exists(msg.line)) return;
      case (msg.link)
        LinkReq: begin
          if (!(msg.req.op inside {ReqReadShared, ReqReadUnique})) return;
          if (read_open.exists(msg.line))
            error($sformatf("%s for line %011h while the read sent at cycle %0d has no CompData yet", msg.req.op.name(),
                            msg.line, read_open[msg.line]));
          read_open[msg.line] = msg.cycle;
          if (reads.exists(msg.line)) reads[msg.line]++;
          else reads[msg.line] = 1;
        end
        LinkL2Dat: begin
          if (!msg.l2_dat.beat) return;
          fill_cycle[msg.line] = msg.cycle;
          read_open.delete(msg.line);
        end
        default: ;
      endcase
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      foreach (counts[name]) begin
        if (!needed.exists(name)) begin
          $display("review3: %s happened %0d times", name, counts[name]);
          continue;
        end
        $display("review3: %s happened %0d times, at least %0d required", name, counts[name], needed[name]);
        if (counts[name] < needed[name])
          error($sformatf("%s happened %0d times, below the %0d this test must show", name, counts[name],
                          needed[name]));
      end
    endfunction
  endclass

  // R3-1: thread 0's load parks on the fill of its line. Once the fill is in,
  // thread 1 runs AMOs on the odd words of the line, at most one every four
  // cycles, which is the pace of the load's re-issues while it replays. The
  // first AMO is taken 1 to 3 cycles before the load's first re-issue is
  // due, two cycles in four rounds of six, which is the review's case: the
  // AMO's write half then lands in the load's S1 cycle. The re-issue is
  // expected as many cycles after the fill as in the latest round that
  // showed one. After a re-issue, each AMO is taken the same 1 to 3 cycles
  // before the load's next re-issue would be.
  // Every woken load must complete within 64 cycles of its fill.
  class review3_woken_load_test extends mkl1_test_base;
    int unsigned rounds = 48;
    int unsigned amo_limit = 32;  // a round's AMOs outlast the progress bound
    int unsigned progress_bound = 64;
    int unsigned leads[6] = '{2, 1, 2, 3, 2, 2};
    longint unsigned reissue_delay = 6;  // fill to first re-issue, as last seen
    review3_watch watch;
    paddr_t load_addr[$];
    mkl1_core_op loads[$];
    int unsigned amo_count[$];
    longint unsigned last_amo;
    longint unsigned worst_progress;

    virtual function void configure(mkl1_tb_config settings);
      watch = new();
      mkl1_test_registry::add_observer(watch);
      watch.require("load_parked_and_woken", rounds);
      watch.require("load_reissue_one_to_three_behind_amo", rounds * 3 / 4);
      watch.require("load_reissue_two_behind_amo", rounds / 2);
    endfunction

    virtual function void build();
      for (int round = 0; round < rounds; round++) begin
        mkl1_phase p = phase(8);
        paddr_t addr = word_address(8000 + round, (round * 5) % sets, 0);
        load_addr.push_back(addr);
        loads.push_back(load(p, 0, addr));
        amo_count.push_back(0);
        watch.watch(addr);
      end
    endfunction

    // Thread 1 is asked every cycle in which it has nothing left to issue, and
    // an AMO returned now is presented in the next cycle.
    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      longint unsigned present = cycle + 1;
      longint unsigned target;
      line_addr_t line;
      mkl1_core_op op;
      if (thread != 1) return super.next_op(thread, cycle);
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      if (loads[current].completed || amo_count[current] >= amo_limit) return null;
      line = line_of(load_addr[current]);
      if (!watch.fill_cycle.exists(line) || watch.fill_cycle[line] < start_cycle) return null;
      if (watch.reissues.exists(line) && watch.reissues[line].size() > 0)
        target = watch.reissues[line][$] + 4 - leads[current % 6];
      else if (watch.fill_cycle[line] + reissue_delay > leads[current % 6])
        target = watch.fill_cycle[line] + reissue_delay - leads[current % 6];
      else target = watch.fill_cycle[line];
      if (present < target || (present - target) % 4 != 0) return null;

      // AMOs rotate over words 1, 3, 5 and 7, all in the other word group
      // from the load's word, so that one three cycles behind another does
      // not replay on the word lock of the one ahead.
      if (amo_count[current] > 0 && present < last_amo + 3) return null;
      last_amo = present;
      op = add(phases[current], 1, OpAmo, load_addr[current] | paddr_t'(8 + amo_count[current] % 4 * 16), SizeDouble,
               1'b0, amo_count[current] % 2 ? AmoAdd : AmoSwap);
      amo_count[current]++;
      return op;
    endfunction

    virtual function void check(mkl1_core_op op);
      int round = -1;
      line_addr_t line;
      longint unsigned took;
      int unsigned near = 0;
      int unsigned aligned = 0;
      foreach (loads[i]) if (loads[i] == op) round = i;
      if (round < 0) return;
      line = line_of(op.addr);
      if (!watch.park_accept.exists(op.id)) begin
        test_error($sformatf("%s to an absent line completed without parking", op.image()));
        return;
      end
      if (!watch.fill_cycle.exists(line)) begin
        test_error($sformatf("%s completed with no CompData seen for its line", op.image()));
        return;
      end
      watch.bump("load_parked_and_woken");
      if (watch.reissues.exists(line) && watch.reissues[line].size() > 0)
        reissue_delay = watch.reissues[line][0] - watch.fill_cycle[line];
      took = op.complete_cycle - watch.fill_cycle[line];
      if (took > worst_progress) worst_progress = took;
      if (took > progress_bound)
        test_error($sformatf("%s completed %0d cycles after the fill of its line, bound %0d", op.image(), took,
                             progress_bound));

      // re-issues that met an AMO of thread 1 in flight on the line
      if (watch.reissues.exists(line) && watch.amo_done.exists(line))
      foreach (watch.reissues[line][i]) begin
        bit one_to_three = 1'b0;
        bit two = 1'b0;
        bit modified = 1'b0;
        foreach (watch.amo_done[line][j]) begin
          longint unsigned amo = watch.amo_done[line][j];
          if (watch.reissues[line][i] > amo && watch.reissues[line][i] <= amo + 3) one_to_three = 1'b1;
          if (watch.reissues[line][i] == amo + 2) begin
            two = 1'b1;
            foreach (watch.amo_done[line][k]) if (watch.amo_done[line][k] < amo) modified = 1'b1;
          end
        end
        if (modified) watch.bump("load_reissue_two_behind_amo_on_modified_line");
        if (one_to_three) begin
          near++;
          watch.bump("load_reissue_one_to_three_behind_amo");
        end
        if (two) begin
          aligned++;
          watch.bump("load_reissue_two_behind_amo");
        end
      end
      $display("test: round %0d, load completed %0d cycles after its fill, %0d re-issues, %0d one to three cycles and %0d two cycles behind a completed AMO, %0d AMOs",
               round, took, watch.reissues.exists(line) ? watch.reissues[line].size() : 0, near, aligned,
               amo_count[round]);
      if (round == rounds - 1)
        $display("test: worst completion of a woken load %0d cycles after its fill (bound %0d)", worst_progress,
                 progress_bound);
    endfunction
  endclass

  // R3-2: threads 0 and 1 allocate in disjoint ways (PART_MASK 0x0F and
  // 0xF0) and miss on one absent line, the second miss presented 0 to 4
  // cycles after the first, either thread first, in several sets. The line
  // must be read from the L2 once, with never two reads outstanding. Then
  // the first thread stores to the line and fences, and the second must load
  // the stored value, which a second copy of the line in another way would
  // not hold.
  class review3_masks_test extends apb_test;
    review3_watch watch;
    int unsigned delay[$];  // by phase: the late thread's first request waits this long
    int unsigned late[$];  // by phase, MaxThreads for none
    mkl1_core_op firsts[$];
    mkl1_core_op seconds[$];
    mkl1_core_op stores[$];
    mkl1_core_op readers[$];
    bit paired[$];

    virtual function void configure(mkl1_tb_config settings);
      watch = new();
      mkl1_test_registry::add_observer(watch);
      watch.require("both_missed", 20);
      watch.require("second_miss_one_behind", 4);
      watch.require("second_miss_two_behind", 4);
    endfunction

    function void timing(int unsigned wait_cycles, int unsigned thread);
      delay.push_back(wait_cycles);
      late.push_back(thread);
    endfunction

    virtual function void build();
      int unsigned round = 0;
      for (int wait_cycles = 0; wait_cycles <= 4; wait_cycles++)
      for (int order = 0; order < 2; order++)
      for (int kind = 0; kind < 3; kind++) begin
        int unsigned first = order;
        int unsigned second = 1 - order;
        paddr_t line = word_address(8200 + round, round * 7 % sets);
        mkl1_phase p = phase(4);
        mkl1_phase q = phase(2);
        mkl1_phase r = phase(2);
        timing(wait_cycles, second);
        timing(0, MaxThreads);
        timing(0, MaxThreads);
        firsts.push_back(load(p, first, line));
        if (kind == 2) seconds.push_back(store(p, second, line | 8));
        else seconds.push_back(load(p, second, line | 8));
        stores.push_back(store(q, first, line | 16));
        void'(add(q, first, OpFence, '0));
        readers.push_back(load(r, second, line | 16));
        paired.push_back(1'b0);
        watch.watch(line);
        round++;
      end
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      advance(cycle);
      if (current < phases.size() && started && thread == late[current] && phases[current].next[thread] == 0 &&
          cycle < start_cycle + delay[current])
        return null;
      return super.next_op(thread, cycle);
    endfunction

    // The acceptance that sent the miss: a load's parked one, a store's only one.
    function longint unsigned miss_accept(mkl1_core_op op);
      if (watch.park_accept.exists(op.id)) return watch.park_accept[op.id];
      return op.accept_cycle;
    endfunction

    virtual function void check(mkl1_core_op op);
      foreach (firsts[i]) begin
        longint unsigned a;
        longint unsigned b;
        longint unsigned apart;
        if (paired[i] || !firsts[i].completed || !seconds[i].completed) continue;
        paired[i] = 1'b1;
        if (!watch.park_accept.exists(firsts[i].id)) begin
          test_error($sformatf("%s to an absent line completed without parking", firsts[i].image()));
          continue;
        end
        if (seconds[i].op == OpLoad && !watch.park_accept.exists(seconds[i].id)) begin
          test_error($sformatf("%s to an absent line completed without parking", seconds[i].image()));
          continue;
        end
        watch.bump("both_missed");
        a = miss_accept(firsts[i]);
        b = miss_accept(seconds[i]);
        apart = a > b ? a - b : b - a;
        if (apart == 1) watch.bump("second_miss_one_behind");
        if (apart == 2) watch.bump("second_miss_two_behind");
      end
      foreach (readers[i]) begin
        line_addr_t line;
        if (readers[i] != op) continue;
        line = line_of(op.addr);
        if (op.result !== stores[i].data)
          test_error($sformatf("%s returned %016h after the FENCE of the store of %016h by thread %0d",
                               op.image(), op.result, stores[i].data, stores[i].thread));
        if (!watch.reads.exists(line) || watch.reads[line] != 1)
          test_error($sformatf("line %011h was read from the L2 %0d times for one miss of two threads", line,
                               watch.reads.exists(line) ? watch.reads[line] : 0));
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [7:0] masks[MaxThreads];
      if (!settings.partition) test_error("this test needs a build with partitioning");
      foreach (masks[t]) masks[t] = 8'hff;
      masks[0] = 8'h0f;
      masks[1] = 8'hf0;
      set_masks(masks);
      expect_reg(PartMaskAddr, 32'h0f, "PART_MASK[0]");
      expect_reg(PartMaskAddr + 12'h4, 32'hf0, "PART_MASK[1]");
      run_phases(phases.size());
      all_masks(8'hff);
    endtask
  endclass

  function automatic mkl1_program make_review3_test(string name);
    case (name)
      "r3_01_woken_load_amo_stream": begin review3_woken_load_test t = new(); return t; end
      "r3_02_masks_one_line_two_ways": begin review3_masks_test t = new(); return t; end
      default: return make_progress_test(name);
    endcase
  endfunction

  function automatic void add_review3_test_names(ref string names[$]);
    names = {names, "r3_01_woken_load_amo_stream", "r3_02_masks_one_line_two_ways"};
    add_progress_test_names(names);
  endfunction
