  // ---------------------------------------------------------------------------
  // LATENCY BOUND TESTS
  // ---------------------------------------------------------------------------
  // Snoop limits of the requirements, counted from the snoop's transfer to
  // the transfer of its SnpResp, or of its first data beat when data follows.
  localparam int unsigned BoundSnoopClean = 8;
  localparam int unsigned BoundSnoopDirty = 12;
  localparam int unsigned BoundSnoopHeld = 24;
  localparam int unsigned BoundHeldWindow = HoldCycles + 4;  // a snoop this soon after a CompAck or LR may meet a hold

  // A snoop met a word lock of its set when a write to another line of the
  // set was under way beside it: an AMO taken from 6 cycles before its
  // transfer to 8 cycles after, or a store that completed in the 16 cycles
  // up to its transfer, whose drain follows.
  localparam int unsigned BoundAmoBefore = 6;
  localparam int unsigned BoundAmoAfter = 8;
  localparam int unsigned BoundStoreBefore = 16;

  // An eviction read takes the main slot within five counted cycles
  // (Marikina-L1D architecture, Pipeline). From the CBO's acceptance the
  // write-back also takes the CBO's pass to its write-back buffer, the read
  // to its request on the link, and any cycle that restarts the count. The
  // cases have no snoop near the read, and BoundEvictLink allows for the
  // rest as a margin of the testbench, not a rule of the block.
  localparam int unsigned BoundEvictRead = 5;
  localparam int unsigned BoundEvictLink = 16;

  // Cycle watchdogs of the tests
  localparam int unsigned BoundCaseLimit = 400;  // a CBO case: every request done and the write-back sent
  localparam int unsigned BoundUnstickLimit = 2000;  // the FENCEs that close a case complete
  localparam int unsigned BoundProgressLimit = 3000;  // a thread with an open request completes one
  localparam int unsigned BoundRoundLimit = 3000;  // a snoop round finishes

  class bound_snoop_rec;
    longint unsigned arrive;
    line_addr_t line;
    l2_snp_op_e op;
    bit held;
    bit answered;
    longint unsigned answer;
    bit with_data;
    bit merging;  // an E line under a store of this cache, which counts as dirty
    bit data_seen;
    longint unsigned data_start;
    bit settled;
    int unsigned took;
    bit met_amo;
    bit met_store;
  endclass

  // Port events the bound tests read: parks and wakes, write-backs, this
  // cache's state of the lines, writes by set, and the snoops it measures.
  class bound_watch extends mkl1_observer;
    longint unsigned park_cycle[MaxThreads];
    mkl1_core_op park_op[MaxThreads];
    longint unsigned parks;
    longint unsigned wakes;
    longint unsigned writes[line_addr_t][$];  // WriteBack and WriteClean requests
    l2_req_op_e write_ops[line_addr_t][$];
    mesi_e state[line_addr_t];
    mesi_e granted[line_addr_t];  // state of the line's last CompData or Comp
    longint unsigned grant_cycle[line_addr_t];
    longint unsigned store_done[line_addr_t];  // last store of the line completed
    longint unsigned last_ack[line_addr_t];
    longint unsigned last_lr[line_addr_t];
    longint unsigned link_events;

    // completed AMOs by acceptance and completed stores by completion
    line_addr_t amo_lines[$];
    longint unsigned amo_cycles[$];
    line_addr_t store_lines[$];
    longint unsigned store_cycles[$];

    bit measuring;
    bit watched[line_addr_t];
    bound_snoop_rec open_snoops[line_addr_t];
    bound_snoop_rec snoops[$];
    string context_text;
    int unsigned sets = MaxSets;

    function new();
      foreach (park_cycle[t]) park_cycle[t] = NoCycle;
    endfunction

    virtual function void start(mkl1_tb_config settings);
      sets = settings.sets;
    endfunction

    function int unsigned set_of(line_addr_t line);
      return int'(line % line_addr_t'(sets));
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (outcome == OutPark) begin
        parks++;
        park_cycle[op.thread] = cycle;
        park_op[op.thread] = op;
      end
      if (outcome != OutComplete) return;
      // A misaligned LR starts no hold.
      if (op.op == OpLr && (op.addr[2:0] & 3'((1 << op.size) - 1)) == '0) last_lr[line_of(op.addr)] = cycle;
      if (op.op == OpAmo || (op.op == OpSc && op.result == '0)) begin
        amo_lines.push_back(line_of(op.addr));
        amo_cycles.push_back(op.accept_cycle);
      end
      if (op.op == OpStore) begin
        store_done[line_of(op.addr)] = cycle;
        store_lines.push_back(line_of(op.addr));
        store_cycles.push_back(cycle);
      end
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      wakes++;
      park_cycle[thread] = NoCycle;
    endfunction

    function string parked_image(longint unsigned cycle);
      string text = "";
      for (int t = 0; t < MaxThreads; t++)
      if (park_cycle[t] != NoCycle)
        text = {text, $sformatf(" %s parked at %0d with no wake by %0d;", park_op[t].image(), park_cycle[t], cycle)};
      return text;
    endfunction

    function bit any_parked();
      for (int t = 0; t < MaxThreads; t++) if (park_cycle[t] != NoCycle) return 1'b1;
      return 1'b0;
    endfunction

    // first WriteBack or WriteClean of a line at or after a cycle
    function longint unsigned write_after(line_addr_t line, longint unsigned from, output l2_req_op_e op);
      longint unsigned cycles[$];
      op = ReqWriteBack;
      if (!writes.exists(line)) return NoCycle;
      cycles = writes[line];
      foreach (cycles[i]) begin
        if (cycles[i] >= from) begin
          op = write_ops[line][i];
          return cycles[i];
        end
      end
      return NoCycle;
    endfunction

    function mesi_e state_of(line_addr_t line);
      return state.exists(line) ? state[line] : MesiI;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      bound_snoop_rec rec;
      link_events++;
      case (msg.link)
        LinkReq: begin
          if (msg.req.op inside {ReqWriteBack, ReqWriteClean}) begin
            writes[msg.line].push_back(msg.cycle);
            write_ops[msg.line].push_back(msg.req.op);
          end
          if (msg.req.op == ReqWriteBack) state[msg.line] = MesiI;
        end
        LinkL2Dat: begin
          if (msg.l2_dat.beat != 1'b1) return;
          state[msg.line] = msg.l2_dat.grant;
          granted[msg.line] = msg.l2_dat.grant;
          grant_cycle[msg.line] = msg.cycle;
        end
        LinkL2Rsp: begin
          if (msg.l2_rsp.op != RspComp) return;
          state[msg.line] = MesiM;
          granted[msg.line] = MesiM;
          grant_cycle[msg.line] = msg.cycle;
        end
        LinkSnp: begin
          if (!measuring || !watched.exists(msg.line)) return;
          rec = new();
          rec.arrive = msg.cycle;
          rec.line = msg.line;
          rec.op = msg.snp.op;
          rec.held = (last_ack.exists(msg.line) && msg.cycle - last_ack[msg.line] <= BoundHeldWindow) ||
              (last_lr.exists(msg.line) && msg.cycle - last_lr[msg.line] <= BoundHeldWindow);
          open_snoops[msg.line] = rec;
          snoops.push_back(rec);
        end
        LinkL1Rsp: begin
          if (msg.l1_rsp.op == L1RspCompAck) begin
            last_ack[msg.line] = msg.cycle;
            return;
          end
          state[msg.line] = msg.l1_rsp.final_state;
          if (!open_snoops.exists(msg.line) || open_snoops[msg.line].answered) return;
          rec = open_snoops[msg.line];
          rec.answered = 1'b1;
          rec.answer = msg.cycle;
          rec.with_data = msg.l1_rsp.data_follows;
          rec.merging = !rec.with_data && granted.exists(msg.line) && granted[msg.line] == MesiE &&
              store_done.exists(msg.line) && store_done[msg.line] >= grant_cycle[msg.line] &&
              store_done[msg.line] <= rec.arrive;
          settle(rec);
        end
        LinkL1Dat: begin
          if (msg.l1_dat.op != L1DatSnoop || msg.l1_dat.beat != 1'b0 || !open_snoops.exists(msg.line)) return;
          rec = open_snoops[msg.line];
          if (rec.data_seen) return;
          rec.data_seen = 1'b1;
          rec.data_start = msg.cycle;
          settle(rec);
        end
        default: ;
      endcase
    endfunction

    function int unsigned limit_of(bound_snoop_rec rec);
      if (rec.held) return BoundSnoopHeld;
      return rec.with_data || rec.merging ? BoundSnoopDirty : BoundSnoopClean;
    endfunction

    function string class_of(bound_snoop_rec rec);
      if (rec.held) return "held";
      if (rec.merging) return "dirty (E under a merging store)";
      return rec.with_data ? "dirty" : "clean or absent";
    endfunction

    function void settle(bound_snoop_rec rec);
      if (!rec.answered || (rec.with_data && !rec.data_seen)) return;
      open_snoops.delete(rec.line);
      rec.settled = 1'b1;
      rec.took = int'((rec.with_data ? rec.data_start : rec.answer) - rec.arrive);
      if (rec.took > limit_of(rec))
        mkl1_tb_pkg::mkl1_tb_log::error("bound", $sformatf(
            "%s of %s line %011h transferred at cycle %0d: %s at cycle %0d, %0d cycles (limit %0d)%s",
            rec.op.name(), class_of(rec), rec.line, rec.arrive, rec.with_data ? "first data beat" : "SnpResp",
            rec.with_data ? rec.data_start : rec.answer, rec.took, limit_of(rec), context_text));
    endfunction

    // Marks the snoops that met a write to another line of their set.
    function void classify();
      foreach (snoops[i]) begin
        bound_snoop_rec rec = snoops[i];
        foreach (amo_lines[k])
        if (amo_lines[k] != rec.line && set_of(amo_lines[k]) == set_of(rec.line) &&
            amo_cycles[k] + BoundAmoBefore >= rec.arrive && amo_cycles[k] <= rec.arrive + BoundAmoAfter)
          rec.met_amo = 1'b1;
        foreach (store_lines[k])
        if (store_lines[k] != rec.line && set_of(store_lines[k]) == set_of(rec.line) &&
            store_cycles[k] + BoundStoreBefore >= rec.arrive && store_cycles[k] <= rec.arrive)
          rec.met_store = 1'b1;
      end
    endfunction

    // Prints the snoop figures, and fails when no snoop met a lock or one
    // was never answered.
    function void snoop_report(string name);
      int unsigned count[3];
      int unsigned worst[3];
      int unsigned met_count[3];
      int unsigned met_worst[3];
      int unsigned met = 0;
      int unsigned unanswered = 0;
      classify();
      foreach (snoops[i]) begin
        bound_snoop_rec rec = snoops[i];
        int unsigned kind = rec.held ? 2 : (rec.with_data || rec.merging ? 1 : 0);
        if (!rec.settled) begin
          unanswered++;
          continue;
        end
        count[kind]++;
        if (rec.took > worst[kind]) worst[kind] = rec.took;
        if (rec.met_amo || rec.met_store) begin
          met++;
          met_count[kind]++;
          if (rec.took > met_worst[kind]) met_worst[kind] = rec.took;
        end
      end
      $display("%s: clean or absent %0d snoops, worst %0d cycles (limit %0d); dirty %0d, worst %0d (limit %0d); held %0d, worst %0d (limit %0d)",
               name, count[0], worst[0], BoundSnoopClean, count[1], worst[1], BoundSnoopDirty, count[2], worst[2],
               BoundSnoopHeld);
      $display("%s: %0d of %0d snoops met a word lock of another line of their set (clean %0d, worst %0d; dirty %0d, worst %0d; held %0d, worst %0d)",
               name, met, snoops.size(), met_count[0], met_worst[0], met_count[1], met_worst[1], met_count[2],
               met_worst[2]);
      if (met == 0)
        mkl1_tb_pkg::mkl1_tb_log::error("bound", "no snoop met a word lock of another line of its set");
      if (unanswered != 0)
        mkl1_tb_pkg::mkl1_tb_log::error("bound", $sformatf("%0d snoops were never answered", unanswered));
    endfunction
  endclass

  // Requests and peer operations released at chosen cycles. step() runs
  // once a cycle.
  virtual class bound_program extends mkl1_program;
    mkl1_tb_config settings;
    mkl1_tb_pkg::mkl1_rng rng;
    bound_watch watch;
    int unsigned threads;
    int unsigned sets;
    longint unsigned now;
    longint unsigned counter;
    bit finished;

    mkl1_core_op queued[MaxThreads][$];
    longint unsigned release_at[MaxThreads][$];
    int unsigned open_ops;  // given and not completed
    mkl1_peer_op peer_queued[$];
    longint unsigned peer_release[$];

    pure virtual function void configure();
    pure virtual function void step();

    virtual function void setup(mkl1_tb_config settings);
      this.settings = settings;
      threads = settings.threads;
      sets = settings.sets;
      rng = new(longint'(settings.seed) * 31 + 7);
      watch = new();
      mkl1_test_registry::add_observer(watch);
      configure();
    endfunction

    function void fail(string message);
      mkl1_tb_pkg::mkl1_tb_log::error("bound", message);
    endfunction

    // Consecutive values differ in every byte lane.
    function word_t fresh_data();
      word_t value;
      counter++;
      for (int b = 0; b < WordBytes; b++) value[b*8+:8] = 8'(counter + 37 * b);
      value[63:56] ^= 8'(counter >> 8);
      value[55:48] ^= 8'(counter >> 16);
      return value;
    endfunction

    function mkl1_core_op give(int unsigned t, op_e kind, paddr_t addr, longint unsigned at,
                               size_e size = SizeDouble, amo_e amo = AmoAdd);
      mkl1_core_op op;
      word_t data = kind inside {OpStore, OpSc, OpAmo} ? fresh_data() : '0;
      op = new(t, kind, addr, size, data, 1'b0, amo);
      queued[t].push_back(op);
      release_at[t].push_back(at);
      open_ops++;
      return op;
    endfunction

    function mkl1_peer_op give_peer(peer_kind_e kind, paddr_t addr, longint unsigned at);
      mkl1_peer_op op = new(kind, addr, kind == PeerWrite ? fresh_data() : '0);
      peer_queued.push_back(op);
      peer_release.push_back(at);
      return op;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (queued[thread].size() == 0 || cycle < release_at[thread][0]) return null;
      void'(release_at[thread].pop_front());
      return queued[thread].pop_front();
    endfunction

    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      if (peer_queued.size() == 0 || cycle < peer_release[0]) return null;
      void'(peer_release.pop_front());
      return peer_queued.pop_front();
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (open_ops > 0) open_ops--;
      on_complete(op);
    endfunction

    virtual function void on_complete(mkl1_core_op op);
    endfunction

    virtual function void cycle_tick(longint unsigned cycle);
      now = cycle;
      if (!finished) step();
    endfunction

    virtual function bit done();
      return finished;
    endfunction

    function bit all_done();
      if (open_ops != 0 || peer_queued.size() != 0) return 1'b0;
      for (int t = 0; t < MaxThreads; t++) if (queued[t].size() != 0) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // EVICTION READ AGAINST A CBO RETRY AND A REPLAYING AMO OR SC
  // ---------------------------------------------------------------------------
  // Line X is made dirty by thread 0. Thread 7 sends the first CBO of X and
  // thread 4 the other kind 1 to 8 cycles later, and thread 1 an AMO or SC
  // to X 0 to 10 cycles after that (its LR comes before the CBOs). Every
  // case must send X's write-back within the eviction read's bound, finish
  // every request and wake every park within BoundCaseLimit cycles. A case
  // that does not is reported, and FENCEs of threads 4 and 7 then close it
  // so that the sweep goes on.
  typedef enum int {
    LockoutPrep,
    LockoutLr,
    LockoutSettle,
    LockoutWait,
    LockoutClose,
    LockoutGap
  } lockout_stage_e;

  class evict_lockout_test extends bound_program;
    bit use_sc;
    int unsigned orders[$] = {0, 1};  // 0: CBO.INVAL first, 1: CBO.CLEAN first
    int unsigned spacing_first = 1;
    int unsigned spacing_last = 8;
    int unsigned delay_first = 0;
    int unsigned delay_last = 10;

    int unsigned case_order[$];
    int unsigned case_spacing[$];
    int unsigned case_delay[$];
    int unsigned index;
    lockout_stage_e stage;
    longint unsigned stage_until;
    longint unsigned fire_cycle;
    paddr_t x;
    mkl1_core_op first_cbo;
    mkl1_core_op second_cbo;
    mkl1_core_op atomic;
    mkl1_core_op inval;
    mkl1_core_op prep_ops[$];

    int unsigned hung;
    int unsigned late_writes;
    int unsigned worst_write;
    int unsigned worst_atomic;
    longint unsigned atomic_accepts;

    virtual function void configure();
      settings.max_cycles = 400_000;
      foreach (orders[o])
      for (int s = spacing_first; s <= spacing_last; s++)
      for (int d = delay_first; d <= delay_last; d++) begin
        case_order.push_back(orders[o]);
        case_spacing.push_back(s);
        case_delay.push_back(d);
      end
      if (threads < 8) fail("this test needs eight threads");
      stage = LockoutPrep;
    endfunction

    function string atomic_name();
      string name = "AMO";
      if (use_sc) name = "SC";
      return name;
    endfunction

    function string case_image();
      return $sformatf("case %0d (%s first, second CBO %0d cycles later, %s %0d cycles after it, X %012h)",
                       index, case_order[index] == 0 ? "CBO.INVAL" : "CBO.CLEAN", case_spacing[index],
                       atomic_name(), case_delay[index], x);
    endfunction

    function bit ops_done(mkl1_core_op ops[$]);
      foreach (ops[i]) if (!ops[i].completed) return 1'b0;
      return 1'b1;
    endfunction

    virtual function void step();
      case (stage)
        LockoutPrep: begin
          if (index >= case_order.size()) begin
            report();
            finished = 1'b1;
            return;
          end
          x = word_address(12000 + index, (index * 5) % sets);
          prep_ops.delete();
          prep_ops.push_back(give(0, OpStore, x, now));
          prep_ops.push_back(give(0, OpFence, '0, now));
          stage = LockoutLr;
        end
        LockoutLr: begin
          if (!ops_done(prep_ops)) return;
          if (use_sc) prep_ops.push_back(give(1, OpLr, x, now));
          stage = LockoutSettle;
          stage_until = now + 40;
        end
        LockoutSettle: begin
          if (!ops_done(prep_ops) || now < stage_until) return;
          fire_cycle = now + 2;
          first_cbo = give(7, case_order[index] == 0 ? OpCboInval : OpCboClean, x, fire_cycle);
          second_cbo = give(4, case_order[index] == 0 ? OpCboClean : OpCboInval, x,
                            fire_cycle + case_spacing[index]);
          atomic = give(1, use_sc ? OpSc : OpAmo, x, fire_cycle + case_spacing[index] + case_delay[index]);
          inval = case_order[index] == 0 ? first_cbo : second_cbo;
          atomic_accepts = 0;
          stage = LockoutWait;
        end
        LockoutWait: begin
          l2_req_op_e op;
          longint unsigned write;
          write = NoCycle;
          if (first_cbo.accepts != 0) write = watch.write_after(line_of(x), first_cbo.accept_cycle, op);
          if (first_cbo.completed && second_cbo.completed && atomic.completed && write != NoCycle) begin
            int unsigned took = int'(write - first_cbo.accept_cycle);
            int unsigned atomic_took = int'(atomic.complete_cycle - atomic.issue_cycle);
            $display("evict_lockout: %s: %s of X %0d cycles after the first CBO, %s taken %0d times, complete %0d cycles after first presented",
                     case_image(), op.name(), took, atomic.op.name(), atomic.accepts, atomic_took);
            if (took > worst_write) worst_write = took;
            if (atomic_took > worst_atomic) worst_atomic = atomic_took;
            if (took > BoundEvictRead + BoundEvictLink) begin
              late_writes++;
              fail($sformatf("%s: %s of X sent at cycle %0d, %0d cycles after the first CBO was taken at %0d (limit %0d)",
                             case_image(), op.name(), write, took, first_cbo.accept_cycle,
                             BoundEvictRead + BoundEvictLink));
            end
            close();
            return;
          end
          if (now < fire_cycle + BoundCaseLimit) return;
          hung++;
          fail($sformatf("%s: by cycle %0d (fired at %0d) %s; first CBO taken at %0d, second at %0d, %s taken %0d times, last at %0d;%s",
                         case_image(), now, fire_cycle, write == NoCycle ? "no write-back of X was sent" :
                         "a request is still open", first_cbo.accept_cycle, second_cbo.accept_cycle,
                         atomic.op.name(), atomic.accepts, atomic.accept_cycle, watch.parked_image(now)));
          close();
        end
        LockoutClose: begin
          if (open_ops == 0) begin
            if (watch.any_parked()) fail($sformatf("%s:%s", case_image(), watch.parked_image(now)));
            stage = LockoutGap;
            stage_until = now + 8;
            return;
          end
          if (now > stage_until)
            $fatal(1, "[cycle %0d] watchdog: %s did not finish %0d cycles after its closing FENCEs (test %s seed %0d);%s",
                   now, case_image(), BoundUnstickLimit, settings.test_name, settings.seed, watch.parked_image(now));
        end
        LockoutGap: begin
          if (now < stage_until) return;
          index++;
          stage = LockoutPrep;
        end
        default: ;
      endcase
    endfunction

    function void close();
      void'(give(4, OpFence, '0, now));
      void'(give(7, OpFence, '0, now));
      stage = LockoutClose;
      stage_until = now + BoundUnstickLimit;
    endfunction

    function void report();
      $display("evict_lockout: %0d cases with %s, %0d did not finish within %0d cycles, %0d sent the write-back of X late; write-back at worst %0d cycles after the first CBO was taken (limit %0d), %s complete at worst %0d cycles after first presented",
               case_order.size(), atomic_name(), hung, BoundCaseLimit, late_writes, worst_write,
               BoundEvictRead + BoundEvictLink, atomic_name(), worst_atomic);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // EIGHT THREADS ON ONE SET OF TWELVE LINES
  // ---------------------------------------------------------------------------
  // Stores, AMO swaps and loads of every thread to 12 lines of one set, so
  // dirty victims queue for write-back buffers while AMOs to them replay.
  // Run with +present_woken. Each thread with an open request must complete
  // one within BoundProgressLimit cycles.
  class evict_one_set_test extends bound_program;
    int unsigned lines = 12;
    int unsigned length = 400;
    int unsigned store_pct = 60;
    int unsigned amo_pct = 30;
    int unsigned set = 13;
    int unsigned given[MaxThreads];
    int unsigned done_count[MaxThreads];
    longint unsigned last_done[MaxThreads];
    int unsigned worst_gap[MaxThreads];
    longint unsigned last_check;

    virtual function void configure();
      void'($value$plusargs("bound_length=%d", length));
      void'($value$plusargs("bound_lines=%d", lines));
      void'($value$plusargs("bound_store_pct=%d", store_pct));
      void'($value$plusargs("bound_amo_pct=%d", amo_pct));
      settings.max_cycles = 200_000;
    endfunction

    function paddr_t line_addr(int unsigned l);
      return word_address(13000 + l, set % sets);
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      paddr_t addr;
      int unsigned pick;
      if (given[thread] >= length) return null;
      addr = line_addr(rng.below(lines)) + paddr_t'(8 * rng.below(WordsPerLine));
      pick = rng.below(100);
      if (given[thread] == 0) last_done[thread] = cycle;
      given[thread]++;
      if (pick < store_pct) begin
        size_e size = size_e'(rng.below(4));
        addr[2:0] = 3'(rng.below(8)) & ~3'((1 << size) - 1);
        op = new(thread, OpStore, addr, size, fresh_data());
      end else if (pick < store_pct + amo_pct) begin
        op = new(thread, OpAmo, addr, SizeDouble, fresh_data(), 1'b0, AmoSwap);
      end else begin
        op = new(thread, OpLoad, addr, SizeDouble, '0, 1'b0);
      end
      return op;
    endfunction

    virtual function void on_complete(mkl1_core_op op);
      int unsigned t = op.thread;
      int unsigned gap = int'(now - last_done[t]);
      if (gap > worst_gap[t]) worst_gap[t] = gap;
      done_count[t]++;
      last_done[t] = now;
    endfunction

    virtual function void step();
      bit all = 1'b1;
      for (int t = 0; t < threads; t++) begin
        if (done_count[t] < length) all = 1'b0;
        if (given[t] > done_count[t] && now > last_done[t] + BoundProgressLimit)
          $fatal(1, "[cycle %0d] watchdog: thread %0d completed nothing since cycle %0d, %0d of its %0d requests done, %0d write-backs sent, %0d parks and %0d wakes seen (test %s seed %0d);%s",
                 now, t, last_done[t], done_count[t], length, write_backs(), watch.parks, watch.wakes,
                 settings.test_name, settings.seed, watch.parked_image(now));
      end
      if (!all) return;
      report();
      finished = 1'b1;
    endfunction

    function int unsigned write_backs();
      int unsigned count = 0;
      foreach (watch.writes[line]) count += watch.writes[line].size();
      return count;
    endfunction

    function void report();
      string text = "";
      int unsigned worst = 0;
      for (int t = 0; t < threads; t++) begin
        text = {text, $sformatf(" %0d", worst_gap[t])};
        if (worst_gap[t] > worst) worst = worst_gap[t];
      end
      $display("evict_one_set: %0d threads completed %0d requests each on %0d lines of one set by cycle %0d, %0d write-backs, %0d parks, %0d wakes; longest wait between completions by thread:%s (watchdog %0d)",
               threads, length, lines, now, write_backs(), watch.parks, watch.wakes, text, BoundProgressLimit);
      if (watch.parks != watch.wakes) fail($sformatf("%0d parks but %0d wakes", watch.parks, watch.wakes));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SNOOPS BESIDE WORD LOCKS OF OTHER LINES OF THEIR SET
  // ---------------------------------------------------------------------------
  // Dirty kind: thread 0 keeps line X dirty, and threads 2, 4 and 6 send
  // AMOs to their own M lines of X's set 2 (or 1) cycles apart while the
  // peer's read or write of X snoops it, its arrival swept from before the
  // first AMO to after the last. Clean kind: thread 0 loads line Y (E or S),
  // and threads 1 to 6 store single bytes into four M lines of Y's set in a
  // burst while the peer snoops Y, its arrival swept over the burst. The
  // snoop comes 40 cycles after the fill or upgrade, so the line is not held.
  typedef enum int {
    SnoopWarm,
    SnoopPrep,
    SnoopSettle,
    SnoopWait,
    SnoopDone
  } snoop_stage_e;

  class snoop_lock_test extends bound_program;
    bit dirty;
    int unsigned rounds;
    int unsigned set;
    paddr_t target;
    paddr_t others[$];
    int unsigned others_first;  // thread of others[0]
    int unsigned round;
    snoop_stage_e stage;
    longint unsigned stage_until;
    longint unsigned round_start;
    mkl1_core_op wait_ops[$];
    mkl1_peer_op snoop_op;
    bit peer_dirty;

    virtual function void configure();
      settings.max_cycles = 200_000;
      if (threads < 8) fail("this test needs eight threads");
      set = dirty ? 29 : 37;
      rounds = dirty ? 136 : 64;
      target = word_address(dirty ? 14000 : 15000, set % sets);
      for (int i = 0; i < (dirty ? 3 : 4); i++) others.push_back(word_address((dirty ? 14001 : 15001) + i, set % sets));
      watch.watched[line_of(target)] = 1'b1;
      watch.context_text = dirty ? " beside AMOs to other lines of its set" : " beside byte stores to other lines of its set";
      stage = SnoopWarm;
    endfunction

    function bit ops_done();
      foreach (wait_ops[i]) if (!wait_ops[i].completed) return 1'b0;
      return 1'b1;
    endfunction

    virtual function void step();
      case (stage)
        SnoopWarm: begin
          wait_ops.delete();
          if (dirty) begin
            for (int i = 0; i < 3; i++) wait_ops.push_back(give(2 + 2 * i, OpAmo, others[i], now));
          end else begin
            for (int t = 1; t <= 6; t++)
            foreach (others[i]) wait_ops.push_back(give(t, OpStore, others[i] + paddr_t'(8 * t), now));
            for (int t = 1; t <= 6; t++) wait_ops.push_back(give(t, OpFence, '0, now));
          end
          stage = SnoopPrep;
          watch.measuring = 1'b1;
        end
        SnoopPrep: begin
          if (!ops_done() || peer_queued.size() != 0) return;
          if (round >= rounds) begin
            watch.measuring = 1'b0;
            watch.snoop_report(settings.test_name);
            finished = 1'b1;
            return;
          end
          wait_ops.delete();
          if (dirty) begin
            wait_ops.push_back(give(0, OpStore, target, now));
            wait_ops.push_back(give(0, OpFence, '0, now));
          end else begin
            if (peer_dirty) begin
              void'(give_peer(PeerEvict, target, now));
              peer_dirty = 1'b0;
            end
            if (watch.state_of(line_of(target)) == MesiI) wait_ops.push_back(give(0, OpLoad, target, now + 20));
          end
          stage = SnoopSettle;
        end
        SnoopSettle: begin
          if (!ops_done() || peer_queued.size() != 0) return;
          if (stage_until < now) stage_until = now + 40;
          if (now < stage_until) return;
          fire();
          stage = SnoopWait;
        end
        SnoopWait: begin
          if (!ops_done() || peer_queued.size() != 0 || snoop_op.cycle == 0) begin
            if (now > round_start + BoundRoundLimit)
              $fatal(1, "[cycle %0d] watchdog: snoop round %0d started at %0d did not finish (test %s seed %0d);%s",
                     now, round, round_start, settings.test_name, settings.seed, watch.parked_image(now));
            return;
          end
          if (snoop_op.kind == PeerWrite) peer_dirty = 1'b1;
          round++;
          stage = SnoopPrep;
        end
        default: ;
      endcase
    endfunction

    // The round's writes of the other lines and the peer operation that snoops the target.
    function void fire();
      longint unsigned start = now + 24;
      int signed offset;
      peer_kind_e kind;
      round_start = now;
      stage_until = 0;
      wait_ops.delete();
      if (dirty) begin
        int unsigned spacing = round < rounds / 2 ? 2 : 1;
        for (int i = 0; i < 3; i++) wait_ops.push_back(give(2 + 2 * i, OpAmo, others[i], start + i * spacing));
        offset = int'(round % 34) - 20;
        kind = (round / 34) % 2 == 0 ? PeerWrite : PeerRead;
      end else begin
        for (int t = 1; t <= 6; t++)
        for (int i = 0; i < 8; i++) begin
          paddr_t addr = others[(t + i) % others.size()] + paddr_t'(8 * rng.below(WordsPerLine) + rng.below(8));
          wait_ops.push_back(give(t, OpStore, addr, start, SizeByte));
        end
        // The FENCEs make the stores known to be visible, so the reference
        // checker can retire them.
        for (int t = 1; t <= 6; t++) wait_ops.push_back(give(t, OpFence, '0, start));
        offset = int'((round * 13) % 60) - 8;
        kind = watch.state_of(line_of(target)) inside {MesiE, MesiM} ? PeerRead : PeerWrite;
      end
      snoop_op = give_peer(kind, target + paddr_t'(8 * rng.below(WordsPerLine)), longint'(start) + offset);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  function automatic mkl1_program make_latency_bound_test(string name);
    case (name)
      "evict_lockout_amo", "evict_lockout_sc": begin
        evict_lockout_test t = new();
        t.use_sc = name == "evict_lockout_sc";
        return t;
      end
      "evict_one_set": begin evict_one_set_test t = new(); return t; end
      "snoop_lock_clean", "snoop_lock_dirty": begin
        snoop_lock_test t = new();
        t.dirty = name == "snoop_lock_dirty";
        return t;
      end
      default: return null;
    endcase
  endfunction

  function automatic void add_latency_bound_test_names(ref string names[$]);
    names = {names, "evict_lockout_amo", "evict_lockout_sc", "evict_one_set", "snoop_lock_clean", "snoop_lock_dirty"};
  endfunction
