// Streams and meters for the access-rate, snoop-latency and park-progress targets.
package mkl1_perf_pkg;

  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;
  import mkl1_tb_pkg::*;

  typedef class mkl1_ack_watch;

  // Targets of the requirements
  localparam real HitRateTarget = 0.95;
  localparam real MissRateTarget = 0.75;
  localparam int unsigned SnoopCleanLimit = 8;
  localparam int unsigned SnoopDirtyLimit = 12;
  localparam int unsigned SnoopHeldLimit = 24;
  localparam int unsigned ParkProgressLimit = 64;

  // Fewest snoops of each class that make a figure
  localparam int unsigned SnoopCleanSamples = 100;

  // A snoop this soon after the line's CompAck or LR may meet its hold.
  localparam int unsigned HeldWindow = HoldCycles + 4;

  // A snoop met a word lock of its set when a write to another line of the
  // set was under way beside it: an AMO taken from 6 cycles before its
  // transfer to 8 cycles after, or a sub-word store that completed in the 16
  // cycles up to its transfer, whose drain follows.
  localparam int unsigned LockAmoBefore = 6;
  localparam int unsigned LockAmoAfter = 8;
  localparam int unsigned LockStoreBefore = 16;

  // INSIDE THE BLOCK
  // Busy MSHRs and the main passes in S2, which the ports do not show,
  // summed by the bound probes at the end of this file while a measuring
  // test holds probe_open. They are printed, never checked.
  bit probe_open;
  longint unsigned probe_cycles;
  longint unsigned probe_mshr_busy;  // MSHR cycles
  longint unsigned probe_passes[16];  // S2 cycles by main_op_e

  function automatic void probe_start();
    probe_cycles = 0;
    probe_mshr_busy = 0;
    foreach (probe_passes[k]) probe_passes[k] = 0;
    probe_open = 1'b1;
  endfunction

  function automatic void probe_stop();
    probe_open = 1'b0;
  endfunction

  function automatic real probe_rate(longint unsigned count);
    return probe_cycles == 0 ? 0.0 : real'(count) / real'(probe_cycles);
  endfunction

  // main passes in S2 a cycle, of every kind but those listed
  function automatic real probe_main_rate(main_op_e except[$] = {});
    longint unsigned total = 0;
    for (int k = 1; k < 16; k++) if (!(main_op_e'(k) inside {except})) total += probe_passes[k];
    return probe_rate(total);
  endfunction

  typedef enum int {
    MeterHit,
    MeterMiss,
    MeterSnoop,
    MeterPark,
    MeterNone
  } meter_e;

  // ---------------------------------------------------------------------------
  // METER
  // ---------------------------------------------------------------------------
  class mkl1_snoop_rec;
    longint unsigned arrive;
    line_addr_t line;
    bit held;
    bit answered;
    longint unsigned answer;
    bit with_data;
    bit merging;  // an E line under a store of this cache, which counts as dirty
    bit data_seen;
    longint unsigned data_start;
    int unsigned took;
  endclass

  class mkl1_park_rec;
    mkl1_core_op op;
    longint unsigned accept;
    longint unsigned fill;
    bit filled;
  endclass

  class mkl1_perf_meter extends mkl1_observer;
    meter_e mode;
    string target;
    int unsigned errors;
    bit closed;  // the measured stream has ended
    string mix;

    // access rate window
    longint unsigned window_start;
    longint unsigned window_length;
    longint unsigned window_completes;
    longint unsigned window_requests;
    longint unsigned window_parks;

    // snoops
    mkl1_snoop_rec snoop_open[line_addr_t];
    longint unsigned last_ack[line_addr_t];
    longint unsigned last_lr[line_addr_t];
    int unsigned clean_count, dirty_count, held_count;
    int unsigned clean_worst, dirty_worst, held_worst;
    int unsigned sets = MaxSets;
    mesi_e granted[line_addr_t];  // state of the line's last CompData or Comp
    longint unsigned grant_cycle[line_addr_t];
    longint unsigned store_done[line_addr_t];  // last store of the line completed
    mkl1_snoop_rec snoops_settled[$];
    line_addr_t amo_lines[$];  // completed AMOs by acceptance
    longint unsigned amo_cycles[$];
    line_addr_t store_lines[$];  // completed sub-word stores
    longint unsigned store_cycles[$];

    // parked loads
    mkl1_park_rec parked[int unsigned];
    longint unsigned last_fill[line_addr_t];
    int unsigned park_count;
    int unsigned park_worst;
    int unsigned park_no_fill;

    function new(meter_e mode, string target);
      this.mode = mode;
      this.target = target;
      window_start = 64'hffff_ffff_ffff_ffff;
    endfunction

    function void fail(string message);
      errors++;
      $error("%s: %s", target, message);
    endfunction

    virtual function int unsigned error_count();
      return errors;
    endfunction

    function bit in_window(longint unsigned cycle);
      return cycle >= window_start && cycle < window_start + window_length;
    endfunction

    // A snoop is measured once its answer, and its data if any, have been seen.
    function void settle_snoop(mkl1_snoop_rec rec);
      longint unsigned took;
      string kind;
      int unsigned limit;
      if (!rec.answered || (rec.with_data && !rec.data_seen)) return;
      snoop_open.delete(rec.line);
      took = (rec.with_data ? rec.data_start : rec.answer) - rec.arrive;
      rec.took = int'(took);
      snoops_settled.push_back(rec);
      if (rec.held) begin
        held_count++;
        if (took > held_worst) held_worst = int'(took);
        kind = "held";
        limit = SnoopHeldLimit;
      end else if (rec.with_data || rec.merging) begin
        dirty_count++;
        if (took > dirty_worst) dirty_worst = int'(took);
        kind = "dirty";
        limit = SnoopDirtyLimit;
      end else begin
        clean_count++;
        if (took > clean_worst) clean_worst = int'(took);
        kind = "clean or absent";
        limit = SnoopCleanLimit;
      end
      if (took > limit)
        fail($sformatf("snoop to %s line %011h arrived at %0d and took %0d cycles (limit %0d)", kind,
                       rec.line, rec.arrive, took, limit));
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (in_window(cycle)) begin
        if (outcome == OutComplete) window_completes++;
        if (outcome == OutPark) window_parks++;
      end
      if (outcome == OutComplete && op.op == OpLr) last_lr[line_of(op.addr)] = cycle;
      if (outcome == OutComplete && op.op == OpStore) store_done[line_of(op.addr)] = cycle;
      if (mode == MeterSnoop && outcome == OutComplete && op.op == OpAmo) begin
        amo_lines.push_back(line_of(op.addr));
        amo_cycles.push_back(op.accept_cycle);
      end
      if (mode == MeterSnoop && outcome == OutComplete && op.op == OpStore && op.mask != '1) begin
        store_lines.push_back(line_of(op.addr));
        store_cycles.push_back(cycle);
      end
      if (mode != MeterPark || op.op != OpLoad) return;
      if (outcome == OutPark && !parked.exists(op.id)) begin
        mkl1_park_rec rec = new();
        rec.op = op;
        rec.accept = op.accept_cycle;
        parked[op.id] = rec;
      end
      if (outcome == OutComplete && parked.exists(op.id)) begin
        mkl1_park_rec rec = parked[op.id];
        longint unsigned fill;
        parked.delete(op.id);
        if (rec.filled) fill = rec.fill;
        else if (last_fill.exists(line_of(op.addr))) fill = last_fill[line_of(op.addr)];
        else begin
          park_no_fill++;
          return;
        end
        park_count++;
        if (cycle - fill > park_worst) park_worst = int'(cycle - fill);
        if (cycle - fill > ParkProgressLimit)
          fail($sformatf("%s completed %0d cycles after its fill at %0d", op.image(), cycle - fill,
                         fill));
      end
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      mkl1_snoop_rec rec;
      longint unsigned took;
      case (msg.link)
        LinkReq: if (in_window(msg.cycle) && msg.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})
          window_requests++;
        LinkL2Rsp: begin
          if (msg.l2_rsp.op == RspComp) begin
            granted[msg.line] = MesiM;
            grant_cycle[msg.line] = msg.cycle;
          end
        end
        LinkL2Dat: begin
          if (msg.l2_dat.beat == 1'b1) begin
            granted[msg.line] = msg.l2_dat.grant;
            grant_cycle[msg.line] = msg.cycle;
            last_fill[msg.line] = msg.cycle;
            foreach (parked[id]) begin
              if (!parked[id].filled && line_of(parked[id].op.addr) == msg.line &&
                  msg.cycle >= parked[id].accept) begin
                parked[id].filled = 1'b1;
                parked[id].fill = msg.cycle;
              end
            end
          end
        end
        LinkL1Rsp: begin
          if (msg.l1_rsp.op == L1RspCompAck) begin
            last_ack[msg.line] = msg.cycle;
          end else if (snoop_open.exists(msg.line) && !snoop_open[msg.line].answered) begin
            rec = snoop_open[msg.line];
            rec.answered = 1'b1;
            rec.answer = msg.cycle;
            rec.with_data = msg.l1_rsp.data_follows;
            rec.merging = !rec.with_data && merging_store(msg.line, rec.arrive);
            settle_snoop(rec);
          end
        end
        LinkL1Dat: begin
          if (msg.l1_dat.op == L1DatSnoop && msg.l1_dat.beat == 1'b0 && snoop_open.exists(msg.line) &&
              !snoop_open[msg.line].data_seen) begin
            rec = snoop_open[msg.line];
            rec.data_seen = 1'b1;
            rec.data_start = msg.cycle;
            settle_snoop(rec);
          end
        end
        LinkSnp: begin
          if (mode != MeterSnoop || closed) return;
          rec = new();
          rec.arrive = msg.cycle;
          rec.line = msg.line;
          rec.held = (last_ack.exists(msg.line) && msg.cycle - last_ack[msg.line] <= HeldWindow) ||
              (last_lr.exists(msg.line) && msg.cycle - last_lr[msg.line] <= HeldWindow);
          snoop_open[msg.line] = rec;
        end
        default: ;
      endcase
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      snoop_open.delete();
      parked.delete();
    endfunction

    virtual function void start(mkl1_tb_config settings);
      sets = settings.sets;
    endfunction

    // A store of this cache to a line granted E, completed before the snoop
    // and since the grant, may still be merging when the snoop arrives. Such
    // a snoop counts as dirty (Marikina-L1D interface, The home's
    // obligations), with or without data.
    function bit merging_store(line_addr_t line, longint unsigned arrive);
      if (!granted.exists(line) || granted[line] != MesiE || !store_done.exists(line)) return 1'b0;
      return store_done[line] >= grant_cycle[line] && store_done[line] <= arrive;
    endfunction

    function bit same_set(line_addr_t a, line_addr_t b);
      return a != b && a % line_addr_t'(sets) == b % line_addr_t'(sets);
    endfunction

    // Snoops that met an AMO or a sub-word store of another line of their set
    function void lock_report();
      int unsigned met = 0;
      int unsigned worst[3];
      int unsigned count[3];
      foreach (snoops_settled[i]) begin
        mkl1_snoop_rec rec = snoops_settled[i];
        int unsigned kind = rec.held ? 2 : (rec.with_data || rec.merging ? 1 : 0);
        bit hit = 1'b0;
        foreach (amo_lines[k])
        if (same_set(amo_lines[k], rec.line) && amo_cycles[k] + LockAmoBefore >= rec.arrive &&
            amo_cycles[k] <= rec.arrive + LockAmoAfter)
          hit = 1'b1;
        foreach (store_lines[k])
        if (same_set(store_lines[k], rec.line) && store_cycles[k] + LockStoreBefore >= rec.arrive &&
            store_cycles[k] <= rec.arrive)
          hit = 1'b1;
        if (!hit) continue;
        met++;
        count[kind]++;
        if (rec.took > worst[kind]) worst[kind] = rec.took;
      end
      $display("%s: %0d of %0d snoops met a word lock of another line of their set: clean or absent %0d, worst %0d cycles; dirty %0d, worst %0d; held %0d, worst %0d",
               target, met, snoops_settled.size(), count[0], worst[0], count[1], worst[1], count[2], worst[2]);
      if (met == 0) fail("no snoop met a word lock of another line of its set");
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      real rate;
      string verdict;
      case (mode)
        MeterHit, MeterMiss: begin
          real goal = mode == MeterHit ? HitRateTarget : MissRateTarget;
          if (window_length == 0 || window_start + window_length > cycle) begin
            fail("the measurement window was not reached");
            return;
          end
          rate = real'(window_completes) / real'(window_length);
          verdict = rate >= goal ? "met" : "MISSED";
          $display("%s: %0.3f accesses per cycle over %0d cycles, %0.1f%% of accesses sent a request, %0d parks (target at least %0.2f) %s; stream: %s",
                   target, rate, window_length, 100.0 * real'(window_requests) / real'(window_completes),
                   window_parks, goal, verdict, mix);
          if (rate < goal) fail($sformatf("access rate %0.3f is below %0.2f", rate, goal));
        end
        MeterSnoop: begin
          $display("%s: clean or absent %0d snoops, worst %0d cycles (limit %0d); dirty %0d, worst %0d (limit %0d); held %0d, worst %0d (limit %0d)",
                   target, clean_count, clean_worst, SnoopCleanLimit, dirty_count, dirty_worst,
                   SnoopDirtyLimit, held_count, held_worst, SnoopHeldLimit);
          if (clean_count < SnoopCleanSamples)
            fail($sformatf("only %0d snoops to a clean or absent line measured (at least %0d needed)",
                           clean_count, SnoopCleanSamples));
          if (dirty_count == 0 || held_count == 0) fail("a snoop class was never measured");
          lock_report();
          if (snoop_open.num() != 0) fail($sformatf("%0d snoops never answered", snoop_open.num()));
        end
        MeterPark: begin
          $display("%s: %0d parked loads, worst %0d cycles from fill to completion (limit %0d), %0d without a fill seen",
                   target, park_count, park_worst, ParkProgressLimit, park_no_fill);
          if (park_count < 20) fail($sformatf("only %0d parked loads measured", park_count));
          if (parked.num() != 0) fail($sformatf("%0d parked loads never completed", parked.num()));
        end
        default: ;
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // STREAM PROGRAM
  // ---------------------------------------------------------------------------
  // Per-thread hot lines in distinct sets, a warm-up store to each, a
  // barrier, then the measured stream: loads_pct loads of random size,
  // the rest stores, half of them full words; miss_pct of the accesses go
  // to lines never touched before.
  class mkl1_stream_program extends mkl1_program;
    meter_e mode;
    mkl1_perf_meter meter;
    mkl1_rng rng;
    int unsigned threads;
    int unsigned hot_lines = 8;
    int unsigned load_pct = 70;
    int unsigned miss_pct = 0;
    int unsigned stream_ops = 700;
    longint unsigned window_length = 3000;
    paddr_t hot_base = 48'h0000_0010_0000;
    paddr_t cold_base = 48'h0000_4000_0000;
    int unsigned cold_next;
    int unsigned neighbor_pct = 0;  // accesses to other lines of the sets of some pool lines
    paddr_t neighbor_step = 48'h0000_0010_0000;

    int unsigned warm_left[MaxThreads];
    int unsigned stream_left[MaxThreads];
    int unsigned warm_open;
    bit released;
    longint unsigned release_cycle;

    // snoop and park streams
    line_addr_t pool[$];
    int unsigned read_only_lines;  // the first lines of the pool are only loaded
    line_addr_t ack_seen[$];
    int unsigned peer_gap;
    longint unsigned next_peer;

    function new(meter_e mode, string target);
      this.mode = mode;
      meter = new(mode, target);
    endfunction

    virtual function void setup(mkl1_tb_config settings);
      threads = settings.threads;
      rng = new(settings.seed + 17);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.poison_pct = 0;
      settings.peer_pct = 0;
      settings.issue_pct = 100;
      if (mode == MeterMiss) miss_pct = 10;
      if (mode == MeterSnoop || mode == MeterPark) begin
        stream_ops = mode == MeterSnoop ? 800 : 400;
        for (int i = 0; i < 32; i++) pool.push_back(line_of(hot_base + paddr_t'(i * 64 * 3)));
        read_only_lines = mode == MeterSnoop ? 16 : 0;
        neighbor_pct = mode == MeterSnoop ? 30 : 0;
        peer_gap = mode == MeterSnoop ? 24 : 0;
        load_pct = mode == MeterPark ? 85 : 60;
      end
      for (int t = 0; t < threads; t++) begin
        warm_left[t] = mode == MeterPark ? 0 : hot_lines;
        stream_left[t] = stream_ops;
      end
      warm_open = threads * warm_left[0];
      meter.mix = $sformatf("%0d threads, %0d%% loads of random size, %0d%% stores (half full words, half byte to word), words spread over both word groups, %0d%% of accesses to new lines, L2 latency %0d",
                            threads, load_pct, 100 - load_pct, miss_pct, settings.l2_latency);
      if (neighbor_pct != 0)
        meter.mix = {meter.mix, $sformatf(", and %0d%% of accesses to two other lines of the set of every eighth pool line, which get half the peer's operations (two thirds byte stores, one third AMOs)",
                                          neighbor_pct)};
      mkl1_test_registry::add_observer(meter);
      if (mode == MeterSnoop) mkl1_test_registry::add_observer(new_snoop_watch());
    endfunction

    function mkl1_observer new_snoop_watch();
      mkl1_ack_watch watch = new(this);
      return watch;
    endfunction

    function paddr_t hot_addr(int unsigned thread, int unsigned index, int unsigned word);
      return hot_base + paddr_t'(((thread * hot_lines + index) * 64) + word * 8);
    endfunction

    function mkl1_core_op access(int unsigned thread, paddr_t line_addr, bit load_only = 1'b0);
      mkl1_core_op op;
      size_e size;
      paddr_t addr;
      int unsigned word = rng.below(WordsPerLine);
      bit is_load = rng.below(100) < load_pct || load_only;
      bit full = rng.below(2) == 0;
      size = full ? SizeDouble : size_e'(rng.below(3));
      addr = line_addr + paddr_t'(word * 8);
      case (size)
        SizeByte: addr += paddr_t'(rng.below(8));
        SizeHalf: addr += paddr_t'(rng.below(4) * 2);
        SizeWord: addr += paddr_t'(rng.below(2) * 4);
        default: ;
      endcase
      if (is_load) begin
        op = new(thread, OpLoad, addr, size, '0, rng.below(2) == 0);
      end else begin
        op = new(thread, OpStore, addr, size, '0);
        op.data = word_t'(rng.next()) & {
          {8{op.mask[7]}}, {8{op.mask[6]}}, {8{op.mask[5]}}, {8{op.mask[4]}},
          {8{op.mask[3]}}, {8{op.mask[2]}}, {8{op.mask[1]}}, {8{op.mask[0]}}
        };
      end
      return op;
    endfunction

    // Every eighth pool line has neighbours in its set, two only loaded here
    // and two also stored, and the peer picks these lines for half its
    // operations, so that their snoops meet the word locks of both kinds.
    function int unsigned busy_line();
      return rng.below(pool.size() / 8) * 8;
    endfunction

    // A byte store or an AMO to one of the first two words of another line
    // of the set, which the peer never asks for.
    function mkl1_core_op neighbor_access(int unsigned thread, paddr_t line_addr);
      mkl1_core_op op;
      paddr_t addr = line_addr + neighbor_step * paddr_t'(1 + rng.below(2)) + paddr_t'(8 * rng.below(2));
      if (rng.below(3) == 0) begin
        op = new(thread, OpAmo, addr, SizeDouble, word_t'(rng.next()), 1'b0, AmoAdd);
        return op;
      end
      addr += paddr_t'(rng.below(8));
      op = new(thread, OpStore, addr, SizeByte, '0);
      op.data = word_t'(rng.next()) & {
        {8{op.mask[7]}}, {8{op.mask[6]}}, {8{op.mask[5]}}, {8{op.mask[4]}},
        {8{op.mask[3]}}, {8{op.mask[2]}}, {8{op.mask[1]}}, {8{op.mask[0]}}
      };
      return op;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      if (warm_left[thread] > 0) begin
        warm_left[thread]--;
        op = new(thread, OpStore, hot_addr(thread, warm_left[thread], 0), SizeDouble,
                 word_t'(rng.next()));
        return op;
      end
      if (!released) begin
        if (warm_open != 0) return null;
        released = 1'b1;
        release_cycle = cycle + 200;
        meter.window_start = release_cycle + 100;
        meter.window_length = window_length;
      end
      if (cycle < release_cycle) return null;
      if (stream_left[thread] == 0) return null;
      stream_left[thread]--;
      if (pool.size() > 0) begin
        int unsigned index = rng.below(pool.size());
        if (neighbor_pct != 0 && rng.below(100) < neighbor_pct)
          return neighbor_access(thread, line_base(pool[busy_line()]));
        return access(thread, line_base(pool[index]), index < read_only_lines);
      end
      if (rng.below(100) < miss_pct) return access(thread, cold_base + paddr_t'(64 * cold_next++));
      return access(thread, hot_addr(thread, rng.below(hot_lines), 0));
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (!released && warm_open > 0) warm_open--;
    endfunction

    virtual function bit done();
      for (int t = 0; t < threads; t++) if (stream_left[t] != 0 || warm_left[t] != 0) return 1'b0;
      meter.closed = 1'b1;
      return 1'b1;
    endfunction

    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      mkl1_peer_op op;
      line_addr_t line;
      if (pool.size() == 0 || !released) return null;
      // a line just filled here gets a snoop inside its hold
      if (ack_seen.size() > 0 && rng.below(2) == 0) begin
        line = ack_seen.pop_front();
        op = new(rng.below(2) == 0 ? PeerRead : PeerWrite, line_base(line), word_t'(rng.next()));
        return op;
      end
      if (cycle < next_peer) return null;
      next_peer = cycle + peer_gap / 2 + rng.below(peer_gap + 1);
      begin
        int unsigned index = rng.below(pool.size());
        bit busy = neighbor_pct != 0 && rng.below(2) == 0;
        // A write to a line that is only loaded here snoops a clean copy.
        bit write;
        if (busy) index = busy_line();
        write = mode == MeterPark || index < read_only_lines || rng.below(2) == 0;
        line = pool[index];
        op = new(write ? PeerWrite : PeerRead, line_base(line) + paddr_t'(8 * rng.below(WordsPerLine)),
                 word_t'(rng.next()));
      end
      return op;
    endfunction
  endclass

  // Tells the snoop stream which lines were just filled here.
  class mkl1_ack_watch extends mkl1_observer;
    mkl1_stream_program owner;

    function new(mkl1_stream_program owner);
      this.owner = owner;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      if (msg.link == LinkL1Rsp && msg.l1_rsp.op == L1RspCompAck && owner.ack_seen.size() < 4 &&
          owner.rng.below(4) == 0)
        owner.ack_seen.push_back(msg.line);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SMOKE PROGRAM
  // ---------------------------------------------------------------------------
  // Random traffic over a few crowded sets, for checking the testbench itself.
  class mkl1_smoke_program extends mkl1_program;
    mkl1_rng rng;
    int unsigned left[MaxThreads];
    int unsigned threads;

    virtual function void setup(mkl1_tb_config settings);
      int unsigned ops = 200;
      plusarg_uint("ops", ops);
      threads = settings.threads;
      rng = new(settings.seed + 5);
      for (int t = 0; t < MaxThreads; t++) left[t] = t < threads ? ops : 0;
      settings.peer_pct = 3;
      settings.stall_pct = 10;
      settings.link_gap_pct = 10;
      settings.l2_latency = 12;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      paddr_t addr;
      int unsigned pick = rng.below(100);
      if (left[thread] == 0) return null;
      left[thread]--;
      addr = paddr_t'(48'h0000_0020_0000 + rng.below(12) * 4096 + rng.below(3) * 64 + rng.below(8) * 8);
      if (pick < 55) op = new(thread, OpLoad, addr, SizeDouble);
      else if (pick < 95) op = new(thread, OpStore, addr, SizeDouble, word_t'(rng.next()));
      else op = new(thread, OpFence, '0);
      return op;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // WAY PREDICTION
  // ---------------------------------------------------------------------------
  // perf-hit also measures the data bank reads per word-reading access,
  // from counters 62 and 63 read over APB around each measured stream and
  // checked against the requests taken at the ports. Each thread's hot lines
  // sit in a page dealt at random. After the hot stream has run with the
  // prediction on and then off, the cache is flushed, every way of every set
  // is filled from pages dealt at random (a line a page), and a load stream
  // over those lines runs with the prediction on and off.
  localparam int unsigned WordReadCounter = 62;
  localparam int unsigned WaysReadCounter = 63;
  localparam real WayReadTarget = 1.5;  // prediction on, all-hit stream

  // An accept this close to a write of COUNTER_CTRL may fall either side of it.
  localparam int unsigned CounterEdgeGuard = 4;

  typedef enum int {
    StageWarm,
    StageMeasure,
    StageFill,
    StageIdle
  } way_stage_e;

  class mkl1_way_window;
    string name;
    bit predict;
    bit full;  // the stream over every way of every set
    longint unsigned go_cycle;
    longint unsigned enable_cycle;
    longint unsigned disable_cycle;
    logic [31:0] word_reads;  // counter 62
    logic [31:0] ways_read;  // counter 63
    longint unsigned port_words;
    longint unsigned model_ways;
    longint unsigned misses;
    longint unsigned rate_start;
    longint unsigned rate_completes;
    bit edge_busy;

    function new(string name, bit predict, bit full);
      this.name = name;
      this.predict = predict;
      this.full = full;
    endfunction

    function real figure();
      return word_reads == 0 ? 0.0 : real'(ways_read) / real'(word_reads);
    endfunction

    function real model();
      return port_words == 0 ? 0.0 : real'(model_ways) / real'(port_words);
    endfunction

    function string image();
      string text = $sformatf("%0.3f (counters 63 and 62: %0d over %0d; %0d word reads taken at the ports, %0d misses sent",
                              figure(), ways_read, word_reads, port_words, misses);
      if (predict) text = {text, $sformatf("; the partial tags of the lines placed give %0.3f", model())};
      return {text, ")"};
    endfunction
  endclass

  typedef class mkl1_way_read_program;

  class mkl1_word_watch extends mkl1_observer;
    mkl1_way_read_program owner;

    function new(mkl1_way_read_program owner);
      this.owner = owner;
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      owner.port_accept(op, cycle);
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (outcome == OutComplete) owner.port_complete(cycle);
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      if (msg.link == LinkReq && msg.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})
        owner.port_miss(msg.cycle);
    endfunction

    virtual function void apb_access(mkl1_apb_rec rec);
      owner.port_apb(rec);
    endfunction
  endclass

  class mkl1_way_read_program extends mkl1_stream_program;
    mkl1_tb_config settings;
    mkl1_apb_access bus;
    mkl1_rng page_rng;
    way_stage_e stage = StageWarm;
    bit finished;

    // pages dealt to the streams
    bit page_taken[ppn_t];
    ppn_t hot_page[MaxThreads];
    paddr_t fill_lines[$];
    ppn_t resident[MaxSets][$];  // pages of the lines the test placed in each set

    // stage traffic
    bit go;
    bit full_stream;
    int unsigned quota[MaxThreads];
    int unsigned fill_next[MaxThreads];
    int unsigned full_ops = 400;
    longint unsigned handed;
    longint unsigned finished_ops;
    mkl1_way_window open_window;

    // port records of the open window
    longint unsigned word_cycles[$];
    int unsigned word_model[$];
    longint unsigned miss_cycles[$];
    longint unsigned last_counter_write;
    longint unsigned fill_misses;

    mkl1_way_window hot_on, hot_off, full_on, full_off;

    function new();
      super.new(MeterHit, "perf-hit");
    endfunction

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      this.settings = settings;
      page_rng = new(settings.seed + 29);
      deal_pages();
      mkl1_test_registry::add_observer(new_word_watch());
    endfunction

    function mkl1_observer new_word_watch();
      mkl1_word_watch watch = new(this);
      return watch;
    endfunction

    // A page number dealt at random, as an operating system would, above
    // the pages that the other streams of this package use.
    function ppn_t random_page();
      ppn_t page;
      do page = ppn_t'(page_rng.next());
      while (page_taken.exists(page) || page < ppn_t'(48'h0000_8000_0000 >> PageOffsetWidth));
      page_taken[page] = 1'b1;
      return page;
    endfunction

    function int unsigned set_of(paddr_t addr);
      return int'((addr >> LineOffsetWidth) % paddr_t'(settings.sets));
    endfunction

    function paddr_t page_hot_addr(int unsigned thread, int unsigned index);
      return {hot_page[thread], PageOffsetWidth'(((thread * hot_lines + index) * LineBytes) % (1 << PageOffsetWidth))};
    endfunction

    function void deal_pages();
      for (int t = 0; t < threads; t++) begin
        hot_page[t] = random_page();
        for (int i = 0; i < hot_lines; i++) resident[set_of(page_hot_addr(t, i))].push_back(hot_page[t]);
      end
      for (int w = 0; w < settings.ways; w++)
        for (int s = 0; s < settings.sets; s++) fill_lines.push_back({random_page(), PageOffsetWidth'(s * LineBytes)});
    endfunction

    // Ways of the address's set whose partial tag matches, among the lines
    // the test placed. It is printed beside the counters, never checked.
    function int unsigned model_ways(paddr_t addr);
      int unsigned count = 0;
      ppn_t page = addr[PaddrWidth-1:PageOffsetWidth];
      int unsigned set = set_of(addr);
      foreach (resident[set][k])
        if (resident[set][k][PartialTagBits-1:0] == page[PartialTagBits-1:0]) count++;
      return count;
    endfunction

    // PORT RECORDS
    function void port_accept(mkl1_core_op op, longint unsigned cycle);
      if (!(op.op inside {OpLoad, OpLr, OpSc, OpAmo})) return;
      word_cycles.push_back(cycle);
      word_model.push_back(model_ways(op.addr));
    endfunction

    function void port_complete(longint unsigned cycle);
      if (open_window == null) return;
      if (cycle >= open_window.rate_start && cycle < open_window.rate_start + window_length)
        open_window.rate_completes++;
    endfunction

    function void port_miss(longint unsigned cycle);
      miss_cycles.push_back(cycle);
      if (stage == StageFill) fill_misses++;
    endfunction

    function void port_apb(mkl1_apb_rec rec);
      if (rec.write && rec.addr == RegCounterCtrl && !rec.error) last_counter_write = rec.cycle;
    endfunction

    // TRAFFIC
    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      case (stage)
        StageWarm: begin
          if (warm_left[thread] == 0) return null;
          warm_left[thread]--;
          op = new(thread, OpStore, page_hot_addr(thread, warm_left[thread]), SizeDouble, word_t'(rng.next()));
        end
        StageMeasure: begin
          if (!go || quota[thread] == 0) return null;
          quota[thread]--;
          if (full_stream) begin
            paddr_t line = fill_lines[rng.below(fill_lines.size())];
            op = new(thread, OpLoad, line + paddr_t'(8 * rng.below(WordsPerLine)), SizeDouble);
          end else begin
            op = access(thread, page_hot_addr(thread, rng.below(hot_lines)));
          end
        end
        StageFill: begin
          if (!go || fill_next[thread] >= fill_lines.size()) return null;
          op = new(thread, OpLoad, fill_lines[fill_next[thread]], SizeDouble);
          fill_next[thread] += threads;
        end
        default: return null;
      endcase
      handed++;
      return op;
    endfunction

    virtual function void completed(mkl1_core_op op);
      finished_ops++;
      if (stage == StageWarm && warm_open > 0) warm_open--;
    endfunction

    virtual function bit done();
      meter.closed = finished;
      return finished;
    endfunction

    // REGISTERS
    task reg_read(logic [11:0] addr, output logic [31:0] data);
      bit error;
      bus.read(addr, data, error);
      if (error) meter.fail($sformatf("read of %03h answered with PSLVERR", addr));
    endtask

    task reg_write(logic [11:0] addr, logic [31:0] data);
      bit error;
      bus.write(addr, data, error);
      if (error) meter.fail($sformatf("write of %08h to %03h answered with PSLVERR", data, addr));
    endtask

    task flush_all();
      logic [31:0] status;
      longint unsigned start = mkl1_tb_log::cycle;
      reg_write(RegMaintCmd, 32'h8 | 32'(MaintFlush));
      do reg_read(RegMaintStatus, status); while (status[0] && mkl1_tb_log::cycle - start < 20000);
      if (status[0]) meter.fail("the flush of the whole cache was still busy after 20000 cycles");
    endtask

    task wait_stage();
      bit open;
      do begin
        bus.wait_cycles(4);
        open = handed != finished_ops;
        for (int t = 0; t < threads; t++) begin
          if (stage == StageMeasure && quota[t] != 0) open = 1'b1;
          if (stage == StageFill && fill_next[t] < fill_lines.size()) open = 1'b1;
        end
      end while (open);
      go = 1'b0;
      bus.wait_cycles(32);
    endtask

    // MEASUREMENT
    task measure(mkl1_way_window w, int unsigned ops);
      logic [31:0] value;
      reg_write(RegWayPredict, 32'(w.predict));
      word_cycles.delete();
      word_model.delete();
      miss_cycles.delete();
      reg_write(RegCounterCtrl, 32'h3);
      w.enable_cycle = last_counter_write;
      bus.wait_cycles(8);

      full_stream = w.full;
      for (int t = 0; t < threads; t++) quota[t] = ops;
      w.go_cycle = mkl1_tb_log::cycle;
      w.rate_start = w.go_cycle + 100;
      if (w == hot_on) begin
        meter.window_start = w.rate_start;
        meter.window_length = window_length;
      end
      open_window = w;
      stage = StageMeasure;
      go = 1'b1;
      wait_stage();
      open_window = null;

      reg_write(RegCounterCtrl, 32'h0);
      w.disable_cycle = last_counter_write;
      reg_read(RegCounterBase + 12'(4 * WordReadCounter), value);
      w.word_reads = value;
      reg_read(RegCounterBase + 12'(4 * WaysReadCounter), value);
      w.ways_read = value;

      foreach (word_cycles[i]) begin
        longint unsigned c = word_cycles[i];
        if ((c + CounterEdgeGuard >= w.enable_cycle && c <= w.enable_cycle + CounterEdgeGuard) ||
            (c + CounterEdgeGuard >= w.disable_cycle && c <= w.disable_cycle + CounterEdgeGuard))
          w.edge_busy = 1'b1;
        if (c > w.enable_cycle && c < w.disable_cycle) begin
          w.port_words++;
          w.model_ways += word_model[i];
        end
      end
      foreach (miss_cycles[i]) if (miss_cycles[i] > w.enable_cycle && miss_cycles[i] < w.disable_cycle) w.misses++;
      check(w);
    endtask

    function void check(mkl1_way_window w);
      string label = {w.name, " stream, prediction ", setting_name(w.predict)};
      if (w.edge_busy)
        meter.fail($sformatf("%s: a word read was taken within %0d cycles of a COUNTER_CTRL write, so the counters and the ports cannot be compared",
                             label, CounterEdgeGuard));
      if ($isunknown(w.word_reads) || $isunknown(w.ways_read) || w.word_reads == 0) begin
        meter.fail($sformatf("%s: counter 62 reads %0d and counter 63 reads %0d, so no figure can be taken",
                             label, w.word_reads, w.ways_read));
        return;
      end
      if (longint'(w.word_reads) != w.port_words)
        meter.fail($sformatf("%s: counter 62 counts %0d word-reading requests, the core port took %0d",
                             label, w.word_reads, w.port_words));
      if (!w.predict && longint'(w.ways_read) != longint'(w.word_reads) * settings.ways)
        meter.fail($sformatf("%s: counter 63 counts %0d ways read for %0d word reads, %0d ways each expected",
                             label, w.ways_read, w.word_reads, settings.ways));
      if (w.predict && w.misses == 0 && w.ways_read < w.word_reads)
        meter.fail($sformatf("%s: counter 63 counts %0d ways read for %0d word reads that all hit, so some hit read no way",
                             label, w.ways_read, w.word_reads));
      if (w.predict && !w.full && w.figure() > WayReadTarget)
        meter.fail($sformatf("%s: %0.3f data bank reads per word read, above %0.1f", label, w.figure(), WayReadTarget));
    endfunction

    // a string operand keeps a choice of literals from being padded to the longer one
    function string setting_name(bit on);
      string text = on ? "on" : "off";
      return text;
    endfunction

    function string verdict(bit met);
      string text = met ? "met" : "MISSED";
      return text;
    endfunction

    function string rate_image(mkl1_way_window w);
      return $sformatf("%0.3f accesses per cycle over %0d cycles", real'(w.rate_completes) / real'(window_length),
                       window_length);
    endfunction

    function string prefetch_image();
      string text = "off";
      if (settings.pf_program && settings.pf_enable != '0) text = $sformatf("on for threads %02h", settings.pf_enable);
      return text;
    endfunction

    function void report();
      real off_rate = real'(hot_off.rate_completes) / real'(window_length);
      bit on_met = hot_on.word_reads != 0 && hot_on.figure() <= WayReadTarget;
      bit off_met = hot_off.word_reads != 0 && longint'(hot_off.ways_read) == longint'(hot_off.word_reads) * settings.ways;
      $display("perf-hit: data bank reads per word-reading access on the all-hit stream, each thread's %0d hot lines in a page dealt at random: prediction on %s, target at most %0.1f, %s; prediction off %s, required %0d, %s; prefetcher %s",
               hot_lines, hot_on.image(), WayReadTarget, verdict(on_met), hot_off.image(), settings.ways,
               verdict(off_met), prefetch_image());
      $display("perf-hit: access rate with the prediction off: %s (target at least %0.2f) %s; the access-rate line of the prediction on follows",
               rate_image(hot_off), HitRateTarget, verdict(off_rate >= HitRateTarget));
      $display("perf-hit: data bank reads per word read with every way of every set filled from %0d pages dealt at random (%0d misses sent to fill them), %0d loads a thread over those lines: prediction on %s; prediction off %s; no bound is set for this stream; prefetcher %s",
               fill_lines.size(), fill_misses, full_ops, full_on.image(), full_off.image(), prefetch_image());
      if (off_rate < HitRateTarget)
        meter.fail($sformatf("access rate %0.3f with the prediction off is below %0.2f", off_rate, HitRateTarget));
    endfunction

    virtual task run_apb(mkl1_apb_access apb);
      logic [31:0] value;
      bus = apb;
      bus.wait_cycles(1);
      if (!settings.counters) meter.fail("this build has no counters, so the bank reads cannot be measured");
      reg_read(RegWayPredict, value);
      if (value[0] !== 1'b1) meter.fail($sformatf("WAY_PREDICT reads %08h after reset, bit 0 should be set", value));

      // warm-up stores, then the hot stream
      while (warm_open != 0) bus.wait_cycles(1);
      bus.wait_cycles(200);
      hot_on = new("hot", 1'b1, 1'b0);
      hot_off = new("hot", 1'b0, 1'b0);
      measure(hot_on, stream_ops);
      measure(hot_off, stream_ops);

      // every way of every set
      flush_all();
      foreach (resident[s]) resident[s].delete();
      foreach (fill_lines[i]) resident[set_of(fill_lines[i])].push_back(fill_lines[i][PaddrWidth-1:PageOffsetWidth]);
      for (int t = 0; t < threads; t++) fill_next[t] = t;
      stage = StageFill;
      go = 1'b1;
      wait_stage();
      full_on = new("full", 1'b1, 1'b1);
      full_off = new("full", 1'b0, 1'b1);
      measure(full_on, full_ops);
      measure(full_off, full_ops);

      reg_write(RegWayPredict, 32'h1);
      report();
      stage = StageIdle;
      finished = 1'b1;
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  class mkl1_perf_maker extends mkl1_program_maker;
    virtual function mkl1_program create(string name);
      mkl1_stream_program stream;
      mkl1_way_read_program way_read;
      mkl1_smoke_program smoke;
      case (name)
        "perf_hit": begin
          way_read = new();
          return way_read;
        end
        "perf_miss": stream = new(MeterMiss, "perf-miss");
        "snoop_latency": stream = new(MeterSnoop, "snoop-latency");
        "park_progress": stream = new(MeterPark, "park-progress");
        "tb_smoke": begin
          smoke = new();
          return smoke;
        end
        default: return null;
      endcase
      return stream;
    endfunction
  endclass

  function automatic void register_tests();
    mkl1_perf_maker maker = new();
    mkl1_test_registry::add_test("perf_hit", maker);
    mkl1_test_registry::add_test("perf_miss", maker);
    mkl1_test_registry::add_test("snoop_latency", maker);
    mkl1_test_registry::add_test("park_progress", maker);
    mkl1_test_registry::add_test("tb_smoke", maker);
  endfunction

endpackage

// ---------------------------------------------------------------------------
// PROBES
// ---------------------------------------------------------------------------
// Bound by module name. They read the S2 register of the pipeline and the
// MSHR view for the fill path, and only add up.
module mkl1_perf_pipe_probe
  import mkl1_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input main_op_e s2_kind_i
);

  always @(posedge clk_i) begin
    if (rst_ni && mkl1_perf_pkg::probe_open) begin
      mkl1_perf_pkg::probe_cycles++;
      mkl1_perf_pkg::probe_passes[int'(s2_kind_i)]++;
    end
  end

endmodule

module mkl1_perf_mshr_probe
  import mkl1_pkg::*;
(
    // only the valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk_i,
    input logic                      rst_ni,
    input mshr_info_t [MaxMshrs-1:0] mshr_info_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  always @(posedge clk_i) begin
    if (rst_ni && mkl1_perf_pkg::probe_open) begin
      for (int unsigned index = 0; index < MaxMshrs; index++) begin
        if (mshr_info_i[index].valid) mkl1_perf_pkg::probe_mshr_busy++;
      end
    end
  end

endmodule

bind mkl1_pipe mkl1_perf_pipe_probe u_perf_pipe_probe (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .s2_kind_i(s2_q.kind)
);

bind mkl1_mshr mkl1_perf_mshr_probe u_perf_mshr_probe (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .mshr_info_i(mshr_info_o)
);
