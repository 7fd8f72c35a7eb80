  // ---------------------------------------------------------------------------
  // TAG PARITY UNDER A QUEUED UPGRADE
  // ---------------------------------------------------------------------------
  // Thread A stores to line L, held in S in a full set, while every MSHR
  // waits for a line the home holds back, so the upgrade waits in A's miss
  // queue. A tag parity error is planted in L's way, thread B loads L and
  // threads C and D then miss on two new lines of L's set. The held lines are
  // let go one at a time. Every load afterwards, and the home's copy after a
  // flush of the whole cache, must show A's store, which the reference
  // checker and the round's own loads check. The gap before C's and D's
  // misses, L's way, the parity bit, the release spacing and the number of
  // A's own stores queued ahead of the upgrade change from round to round.
  // A round reaches the window when L's CleanUnique or read goes out after
  // B's load and after C's and D's misses were taken.

  // first fill beat of each line, as the home sent it
  class upgrade_fill_log extends mkl1_observer;
    longint unsigned first_fill[line_addr_t];

    virtual function void link_message(mkl1_link_msg msg);
      if (msg.link == LinkL2Dat && msg.l2_dat.beat == 1'b0 && !first_fill.exists(msg.line))
        first_fill[msg.line] = msg.cycle;
    endfunction

    function longint unsigned fill_after(line_addr_t line, longint unsigned from);
      if (!first_fill.exists(line) || first_fill[line] < from) return 0;
      return first_fill[line];
    endfunction
  endclass

  class tag_parity_queued_upgrade_test extends err_test;
    localparam int unsigned Rounds = 24;
    localparam int unsigned BusyStores = 4;  // per busy thread
    localparam int unsigned SideStores = 2;  // per thread of C and D
    localparam int unsigned HoldLimit = 3000;

    upgrade_fill_log fills;
    paddr_t hot[MaxThreads];
    bit held[line_addr_t];
    line_addr_t held_order[$];
    int unsigned released;
    longint unsigned hold_start;
    int unsigned reached;
    int unsigned queued_rounds;
    int unsigned filled_first_rounds;
    int unsigned read_unique_rounds;
    paddr_t stored_lines[$];
    word_t stored_data[$];

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      fills = new();
      mkl1_test_registry::add_observer(fills);
    endfunction

    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      if (!held.exists(line)) return 1'b1;
      if (cycle > hold_start + HoldLimit) return 1'b1;
      return !held[line];
    endfunction

    // Lets the held lines go one at a time, spacing cycles apart.
    task release_held(int unsigned spacing);
      while (released < held_order.size()) begin
        held[held_order[released++]] = 1'b0;
        if (spacing != 0) wait_cycles(spacing);
      end
    endtask

    function paddr_t hold_line(int unsigned set);
      paddr_t addr = fresh_line(set);
      held[line_of(addr)] = 1'b1;
      held_order.push_back(line_of(addr));
      return addr;
    endfunction

    task one_round(int unsigned r);
      int unsigned set = 8 + r;
      int unsigned store_thread = r % threads;
      int unsigned load_thread = (r + 1) % threads;
      int unsigned miss_threads[2] = '{(r + 2) % threads, (r + 3) % threads};
      int unsigned position = (r * 3) % ways;
      int unsigned gap = 2 + 3 * (r % 6);
      int unsigned spacing = (r + r / 6) % 3 == 0 ? 0 : (r + r / 6) % 3 == 1 ? 12 : 48;
      int unsigned flip_bit = (r * 7) % (tag_bits + 1);
      int unsigned lead = (r / 6) % 4;
      paddr_t line;
      paddr_t others[$];
      paddr_t new_lines[2];
      mkl1_phase p;
      mkl1_core_op up;
      mkl1_core_op lookup;
      mkl1_core_op misses[2];
      mkl1_core_op checks[$];
      mkl1_link_msg sent_line;
      longint unsigned line_request = 0;
      longint unsigned stores_done;
      int way;
      entry_t good;
      int unsigned busy_sent;
      int unsigned filled_first = 0;

      // set full, L in S at the round's position
      line = fresh_line(set) | paddr_t'(8 * (r % 8));
      for (int i = 0; i < int'(ways) - 1; i++) others.push_back(fresh_line(set));
      for (int i = 0; i < int'(ways); i++) begin
        if (i == int'(position)) begin
          p = phase(2);
          peer_op(p, PeerRead, line & ~paddr_t'(63));
          run();
          bring_in(load_thread, line & ~paddr_t'(63));
        end else bring_in(load_thread, others[i < int'(position) ? i : i - 1]);
      end

      // every MSHR on a held line
      held.delete();
      held_order.delete();
      released = 0;
      hold_start = now();
      p = phase(0);
      for (int t = 0; t < int'(threads); t++) begin
        int unsigned count = BusyStores;
        if (t == int'(store_thread) || t == int'(load_thread)) continue;
        if (t == int'(miss_threads[0]) || t == int'(miss_threads[1])) count = SideStores;
        for (int i = 0; i < int'(count); i++) void'(store(p, t, hold_line(40 + (t * 4 + i) % 24)));
      end
      run();
      stores_done = now();
      do begin
        busy_sent = 0;
        foreach (held_order[i]) busy_sent += ports.reads_of(held_order[i], hold_start);
        if (busy_sent < settings.mshrs) wait_cycles(1);
      end while (busy_sent < settings.mshrs && now() < stores_done + 200);
      if (busy_sent < settings.mshrs)
        test_error($sformatf("round %0d: only %0d held lines were asked for, fewer than the %0d MSHRs", r, busy_sent,
                             settings.mshrs));

      // A's upgrade queued behind them and behind lead stores of its own
      p = phase(0);
      for (int i = 0; i < int'(lead); i++) void'(store(p, store_thread, fresh_line(32 + i)));
      up = store(p, store_thread, line);
      run();
      wait_cycles(12 + r % 4);
      if (ports.sent(ReqCleanUnique, line_of(line), hold_start) == 0 && ports.reads_of(line_of(line), hold_start) == 0)
        queued_rounds++;

      // bad tag, B's load, then C's and D's misses
      flip_tag(line, flip_bit, way, good);
      if (way < 0) return;
      p = phase(0);
      lookup = load(p, load_thread, line);
      for (int i = 0; i < 2; i++) begin
        new_lines[i] = fresh_line(set) | paddr_t'(8 * i);
        for (int k = 0; k < int'(gap + 2 * i); k++) void'(load(p, miss_threads[i], hot[miss_threads[i]]));
        misses[i] = load(p, miss_threads[i], new_lines[i]);
      end
      open_phases = phases.size();
      begin
        longint unsigned from = now();
        while (!(misses[0].issue_cycle != 0 && misses[1].issue_cycle != 0) && now() < from + 400) wait_cycles(1);
      end
      wait_cycles(8);
      release_held(spacing);
      run();

      // A's store seen by a FENCE and later loads
      p = phase(2);
      fence_all(p);
      run();
      p = phase(2);
      checks.push_back(load(p, miss_threads[0], line));
      checks.push_back(load(p, miss_threads[1], new_lines[0]));
      checks.push_back(load(p, store_thread, new_lines[1]));
      foreach (others[i]) void'(load(p, (r + 4 + i) % threads, others[i]));
      run();
      expect_result(checks[0], up.data, 1'b0, $sformatf("round %0d, load of L after the upgrade", r));
      expect_result(checks[1], initial_word(new_lines[0]), 1'b0, $sformatf("round %0d, load of C's line", r));
      expect_result(checks[2], initial_word(new_lines[1]), 1'b0, $sformatf("round %0d, load of D's line", r));
      stored_lines.push_back(line);
      stored_data.push_back(up.data);

      // window at the ports
      foreach (ports.requests[i]) begin
        mkl1_link_msg m = ports.requests[i];
        if (m.line != line_of(line) || m.cycle < hold_start) continue;
        if (!(m.req.op inside {ReqCleanUnique, ReqReadUnique, ReqReadShared})) continue;
        sent_line = m;
        break;
      end
      if (sent_line != null) line_request = sent_line.cycle;
      for (int i = 0; i < 2; i++) begin
        longint unsigned filled = fills.fill_after(line_of(new_lines[i]), hold_start);
        if (filled != 0 && (line_request == 0 || filled < line_request)) filled_first++;
      end
      if (sent_line != null && sent_line.req.op == ReqReadUnique) read_unique_rounds++;
      if (line_request > lookup.issue_cycle && misses[0].issue_cycle < line_request &&
          misses[1].issue_cycle < line_request) begin
        reached++;
        if (filled_first != 0) filled_first_rounds++;
      end
      $display("test: round %0d set %0d way %0d bit %0d gap %0d spacing %0d lead %0d: L's %s at %0d, B's load at %0d, C's and D's misses at %0d and %0d, %0d of their lines filled before L's request",
               r, set, way, flip_bit, gap, spacing, lead, sent_line == null ? "request missing" : sent_line.req.op.name(),
               line_request, lookup.issue_cycle, misses[0].issue_cycle, misses[1].issue_cycle, filled_first);
      if (sent_line == null) test_error($sformatf("round %0d: line %011h was never asked for after the store", r, line_of(line)));
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      mkl1_phase p;
      mkl1_core_op checks[$];
      if (!backdoor_ready()) return;
      for (int t = 0; t < int'(threads); t++) hot[t] = fresh_line(2 + t % 4) | paddr_t'(8 * t);
      p = phase(2);
      for (int t = 0; t < int'(threads); t++) void'(load(p, t, hot[t]));
      run();
      for (int r = 0; r < Rounds; r++) one_round(r);

      // whole cache written back, then every round's line read from the home
      maintain(32'h8 | 32'(MaintFlush));
      p = phase(2);
      foreach (stored_lines[i]) checks.push_back(load(p, i % threads, stored_lines[i]));
      run();
      foreach (checks[i]) expect_result(checks[i], stored_data[i], 1'b0, $sformatf("round %0d, load of L after the flush", i));
      $display("test: %0d of %0d rounds reached the window (L's request after B's lookup and after C's and D's misses), %0d of them with a line of L's set filled before L's request; %0d had the upgrade queued at the tag error, %0d sent L as a ReadUnique",
               reached, Rounds, filled_first_rounds, queued_rounds, read_unique_rounds);
      if (reached == 0) test_error("no round reached the window");
    endtask

    virtual function void build();
    endfunction
  endclass

  function automatic mkl1_program make_upgrade_test(string name);
    case (name)
      "tag_parity_queued_upgrade": begin tag_parity_queued_upgrade_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_upgrade_test_names(ref string names[$]);
    names = {names, "tag_parity_queued_upgrade"};
  endfunction
