  // ---------------------------------------------------------------------------
  // STRESS WITH THE PREFETCHER ON
  // ---------------------------------------------------------------------------
  // Every thread walks a stride stream with random accesses of every kind
  // between its steps, and resets, planted errors or reconfiguration meet
  // the prefetches. The reference checker and the prefetch monitor check
  // every run.

  localparam int unsigned PfArmWaiting = 0;  // three or more hardware prefetches wait for their grant
  localparam int unsigned PfArmBeats = 1;  // between the CompData beats of a hardware prefetch
  localparam int unsigned PfArmJoined = 2;  // a load parks on a line whose hardware prefetch waits
  localparam int unsigned PfArmAck = 3;  // in the cycle of a hardware prefetch's CompAck
  localparam int unsigned PfArmKinds = 4;
  localparam int unsigned PfArmNone = PfArmKinds;

  // Resets of this block at chosen points of a prefetch, and what the ports
  // showed around them
  class pf_stress_watch extends mkl1_observer;
    mkl1_tb_config settings;
    int unsigned arm = PfArmNone;
    int unsigned length;
    int unsigned fired_kind[PfArmKinds];
    longint unsigned waiting_at_fire[$];

    // first request taken after each release but the first, which the
    // program's start delays
    longint unsigned releases;
    longint unsigned release_cycle;
    bit first_open;
    longint unsigned first_delay[$];

    // fills of hardware prefetches, newest last
    line_addr_t fills[$];

    // snoops to lines of hardware prefetches: filled, or waiting for the grant
    longint unsigned snoop_filled[l2_snp_op_e];
    longint unsigned snoop_waiting[l2_snp_op_e];

    function mkl1_pf_monitor mon();
      return mkl1_pf_pkg::monitor;
    endfunction

    virtual function void start(mkl1_tb_config settings);
      this.settings = settings;
      snoop_filled[SnpShared] = 0;
      snoop_filled[SnpUnique] = 0;
      snoop_waiting[SnpShared] = 0;
      snoop_waiting[SnpUnique] = 0;
    endfunction

    function bit hw_waiting(line_addr_t line);
      mkl1_pf_monitor m = mon();
      return m.latest.exists(line) && m.latest[line].hw && !m.latest[line].granted && !m.latest[line].removed;
    endfunction

    function bit hw_filled(line_addr_t line);
      mkl1_pf_monitor m = mon();
      return m.latest.exists(line) && m.latest[line].hw && m.latest[line].granted && !m.latest[line].removed;
    endfunction

    function void arm_reset(int unsigned kind, int unsigned reset_length);
      arm = kind;
      length = reset_length;
    endfunction

    // The reset falls after the edge that ends the cycle given.
    function void fire(longint unsigned cycle);
      if (arm == PfArmNone) return;
      settings.reset_length = length;
      settings.reset_cycles.push_back(cycle);
      fired_kind[arm]++;
      waiting_at_fire.push_back(mon().outstanding(-1));
      arm = PfArmNone;
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      if (asserted) begin
        first_open = 1'b0;
        fills.delete();
      end else begin
        releases++;
        release_cycle = cycle;
        first_open = releases > 1;
      end
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      if (!first_open) return;
      first_delay.push_back(cycle - release_cycle);
      first_open = 1'b0;
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (arm == PfArmJoined && outcome == OutPark && op.op == OpLoad && hw_waiting(line_of(op.addr))) fire(cycle);
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      case (msg.link)
        LinkL2Dat: begin
          if (msg.l2_dat.beat == 1'b0 && arm == PfArmBeats && hw_waiting(msg.line)) fire(msg.cycle);
          if (msg.l2_dat.beat == 1'b1 && mon().latest.exists(msg.line) && mon().latest[msg.line].hw) begin
            fills.push_back(msg.line);
            if (fills.size() > 64) void'(fills.pop_front());
          end
        end
        LinkL1Rsp: if (msg.l1_rsp.op == L1RspCompAck && arm == PfArmAck && hw_filled(msg.line)) fire(msg.cycle);
        LinkSnp: begin
          if (hw_filled(msg.line)) snoop_filled[msg.snp.op]++;
          else if (hw_waiting(msg.line)) snoop_waiting[msg.snp.op]++;
        end
        default: ;
      endcase
    endfunction
  endclass

  // Streams with random accesses between their steps. Threads of
  // store_threads walk store streams, each store followed by three hits on
  // a line of the thread's own so that its miss queue keeps room for the
  // prefetches.
  virtual class pf_stress_test extends err_test;
    mkl1_stride_stream streams[$];
    int unsigned region_next;
    thread_mask_t store_threads = 8'b1010_0010;
    int unsigned length = 200;
    int unsigned random_every = 5;  // +stress_random_every, 0 for streams alone
    paddr_t hot[$];
    pf_stress_watch watch;

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      watch = new();
      mkl1_test_registry::add_observer(watch);
    endfunction

    // The testbench writes PREFETCH_CTRL after every reset, with every
    // thread on unless a plusarg says otherwise.
    virtual function void configure(mkl1_tb_config settings);
      settings.pf_program = 1'b1;
      settings.pf_enable = '1;
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    function mkl1_pf_monitor mon();
      return mkl1_pf_pkg::monitor;
    endfunction

    function paddr_t own_line(int unsigned t);
      return PfRegion + 48'h0800_0000 + paddr_t'(t) * (4096 + LineBytes);
    endfunction

    // TRAFFIC
    function void add_traffic(mkl1_phase p);
      mkl1_tb_pkg::plusarg_uint("stress_random_every", random_every);
      for (int l = 0; l < 16; l++)
      for (int w = 0; w < WordsPerLine; w += 3) hot.push_back(word_address(9600 + l, (l * 7) % sets, w));
      for (int t = 0; t < threads; t++) begin
        mkl1_stride_stream s;
        bit is_store = store_threads[t];
        int stride = Strides[t % 8];
        paddr_t base = PfRegion + paddr_t'(region_next++) * PfThreadSpan;
        int unsigned step = 0;
        mkl1_core_op op;
        if (stride < 0) base += paddr_t'(longint'(length) * longint'(-stride) * LineBytes);
        s = new(t, base, stride, is_store, length);
        streams.push_back(s);
        forever begin
          op = s.take();
          if (op == null) break;
          p.ops[t].push_back(op);
          p.total++;
          if (is_store) for (int k = 0; k < 3; k++) void'(load(p, t, own_line(t) + paddr_t'(8 * ((step + k) % 8))));
          step++;
          if (random_every != 0 && step % random_every == 0) void'(random_access(p, t, hot, 1));
        end
      end
    endfunction

    // the stream whose region holds a line, or -1
    function int stream_of(line_addr_t line);
      paddr_t addr = mkl1_tb_pkg::line_base(line);
      longint unsigned index;
      if (addr < PfRegion) return -1;
      index = longint'((addr - PfRegion) / PfThreadSpan);
      if (index >= streams.size()) return -1;
      return int'(index);
    endfunction

    function bit load_stream_line(line_addr_t line);
      int k = stream_of(line);
      return k >= 0 && !streams[k].store;
    endfunction

    // CHECKS
    function void need(string what, longint unsigned seen, longint unsigned least);
      $display("test: %s: %0d (at least %0d)", what, seen, least);
      if (seen < least) test_error($sformatf("%s: %0d, expected at least %0d, so the case was not reached", what, seen, least));
    endfunction

    task settle(int unsigned extra = 200);
      longint unsigned start = now();
      while (ports.open_read.num() != 0 && now() - start < 20000) bus.wait_cycles(8);
      bus.wait_cycles(extra);
    endtask

    function bit traffic_done();
      return current >= phases.size();
    endfunction

    function void report_snoops();
      $display("test: snoops to hardware-prefetched lines: filled %0d SnpShared, %0d SnpUnique; waiting for the grant %0d SnpShared, %0d SnpUnique",
               watch.snoop_filled[SnpShared], watch.snoop_filled[SnpUnique], watch.snoop_waiting[SnpShared],
               watch.snoop_waiting[SnpUnique]);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // Resets of this block alone, the L2 side running on (or with +l2_reset
  // going down with it), each at one of four points of a hardware prefetch:
  // three or more waiting for their grant, between the two CompData beats,
  // a load parked on the prefetch's line, and the cycle of its CompAck. The
  // reset lengths run from 1 to 8 cycles, and each round waits until the
  // streams have trained again and sent prefetches. The threads offer
  // requests from the first cycle after each reset ends, so the block takes
  // its first one as soon as it is ready. Requests taken then are checked as
  // any other, and the monitor drops its stream tables at the reset, so a
  // prefetch of a stream trained before it fails the run.
  class pf_stress_reset_test extends pf_stress_test;
    int unsigned rounds = 12;
    int unsigned first_bound = 16;  // cycles to the first request taken, as in err_reset

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      length = 130;
      settings.peer_pct = 2;
    endfunction

    virtual function void build();
      add_traffic(phase(0));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      int unsigned lengths[5] = '{1, 2, 3, 5, 8};
      int unsigned retrained = 0;
      longint unsigned worst_first = 0;
      int unsigned done_rounds = 0;
      open_phases = 1;
      for (int r = 0; r < int'(rounds) && !traffic_done(); r++) begin
        int unsigned kind = r % PfArmKinds;
        longint unsigned resets;
        longint unsigned armed_at;
        longint unsigned mark = mon().hw_requests;
        longint unsigned since = now();

        // the streams train again from the start after a reset
        apb.wait_cycles(100 + 17 * r);
        while (mon().hw_requests < mark + 4 && now() - since < 3000 && !traffic_done()) apb.wait_cycles(1);
        if (traffic_done()) break;
        if (mon().hw_requests < mark + 4)
          test_error($sformatf("%0d hardware prefetches in the 3000 cycles after reset %0d", mon().hw_requests - mark, r));
        retrained++;

        resets = ports.resets;
        watch.arm_reset(kind, lengths[r % 5]);
        armed_at = now();
        while (ports.resets == resets && now() - armed_at < 3000 && !traffic_done()) begin
          if (kind == PfArmWaiting && mon().outstanding(-1) >= 3) watch.fire(now() + 1);
          apb.wait_cycles(1);
        end
        if (ports.resets == resets) begin
          watch.arm_reset(PfArmNone, 0);
          $display("test: round %0d found no point of kind %0d within 3000 cycles", r, kind);
          continue;
        end
        while (ports.in_reset) apb.wait_cycles(1);
        done_rounds++;
        $display("test: round %0d reset at point %0d for %0d cycles, %0d hardware prefetches waiting, released at %0d",
                 r, kind, lengths[r % 5], watch.waiting_at_fire[$], ports.release_cycle);
      end
      run_phases(1);
      settle();

      foreach (watch.first_delay[i]) begin
        if (watch.first_delay[i] > worst_first) worst_first = watch.first_delay[i];
        if (watch.first_delay[i] > first_bound)
          test_error($sformatf("the first request after reset %0d was taken %0d cycles after the release", i + 1,
                               watch.first_delay[i]));
      end
      $display("test: %0d resets, the first request after each taken at most %0d cycles after the release",
               watch.first_delay.size(), worst_first);
      if (watch.first_delay.size() + 1 != ports.resets)
        test_error($sformatf("%0d resets after the first, but a request was taken after %0d of them", ports.resets - 1,
                             watch.first_delay.size()));
      need("rounds whose streams prefetched again before the next reset", retrained, rounds - 1);
      need("resets with three or more hardware prefetches waiting", watch.fired_kind[PfArmWaiting], 2);
      need("resets between the CompData beats of a hardware prefetch", watch.fired_kind[PfArmBeats], 2);
      need("resets with a load parked on a hardware prefetch's line", watch.fired_kind[PfArmJoined], 2);
      need("resets in the cycle of a hardware prefetch's CompAck", watch.fired_kind[PfArmAck], 2);
      need("hardware prefetches waiting for their grant when a reset came", mon().killed_by_reset, 6);
      report_snoops();
      mon().report("test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ERRORS
  // ---------------------------------------------------------------------------
  // Single-bit data errors and tag parity errors planted while the streams
  // run, mostly in lines that a hardware prefetch has just filled. Tag
  // errors go only into lines of load streams, which no thread writes, so
  // each is clean and is invalidated without loss. A flipped tag is kept
  // unlike the other ways' tags of its set, or with +tag_alias made equal
  // to one of them, which the bad way must then never hit for. Every read
  // must return corrected data without the error flag, nothing may be
  // counted as uncorrectable or as a dirty tag error, and the invalidated
  // lines are read again. The peer reads and writes lines this cache asked
  // for.
  class pf_stress_err_test extends pf_stress_test;
    int unsigned planted_data;
    int unsigned planted_tag;
    int unsigned planted_on_fill;
    int unsigned aliased;
    bit aliasing;  // +tag_alias: flip the tag bit that makes it equal another way's tag
    bit used[line_addr_t];
    // planted tag errors by set * 64 + way: the bad entry, and the last cycle it was seen in the array
    entry_t bad_entry[int unsigned];
    longint unsigned bad_seen[int unsigned];

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      length = 160;
      settings.peer_pct = 2;
      aliasing = $test$plusargs("tag_alias");
    endfunction

    // The entry of a word of a way, from the layout the first located word showed
    function void site_of(int unsigned set, int unsigned way, int unsigned word, err_site site);
      int unsigned row = word >> 1;
      site.group = word & 1;
      site.index = layout_row_major ? row * sets + set : set * 4 + row;
      site.bank = (row + way) % ways;
      site.way = way;
      site.set = set;
    endfunction

    // A line to plant in: the newest hardware prefetch fill not yet used,
    // else a random line of a stream behind its present access.
    function line_addr_t pick_line(output bit from_fill);
      from_fill = 1'b0;
      for (int i = watch.fills.size() - 1; i >= 0; i--) begin
        if (used.exists(watch.fills[i])) continue;
        from_fill = 1'b1;
        used[watch.fills[i]] = 1'b1;
        return watch.fills[i];
      end
      begin
        mkl1_stride_stream s = streams[$urandom_range(streams.size() - 1, 0)];
        int unsigned back = $urandom_range(8, 1);
        int unsigned index = s.next > back ? s.next - back : 0;
        return line_of(s.line_address(index));
      end
    endfunction

    task plant_data(line_addr_t line, ref err_site planted[$], output bit done);
      err_site site = new();
      paddr_t addr = mkl1_tb_pkg::line_base(line);
      int way;
      done = 1'b0;
      mkl1_tb_backdoor_pkg::settle();
      way = tag_way(addr);
      if (way < 0) return;
      site_of(set_of(addr), way, $urandom_range(7, 0), site);
      foreach (planted[i])
      if (planted[i].group == site.group && planted[i].bank == site.bank && planted[i].index == site.index &&
          stored(planted[i]) === planted[i].bad)
        return;
      site.addr = addr;
      flip_word(site, entry_t'(1) << $urandom_range(71, 0));
      planted.push_back(site);
      done = 1'b1;
    endtask

    // The bit to flip in the tag of line in way. Without aliasing it is one
    // that leaves the tag unlike every other way's, the parity bit if need
    // be. With aliasing it is the one bit in which the tag differs from
    // another way's, where there is such a way.
    function int unsigned tag_bit(paddr_t line, int way, output bit matched);
      int unsigned set = set_of(line);
      logic [47:0] mask = (48'(1) << tag_bits) - 1;
      logic [47:0] own = 48'(mkl1_tb_backdoor_pkg::tag_peek(way, set)) & mask;
      int unsigned pick = $urandom_range(tag_bits, 0);
      matched = 1'b0;
      for (int w = 0; w < int'(ways); w++) begin
        logic [47:0] other = 48'(mkl1_tb_backdoor_pkg::tag_peek(w, set)) & mask;
        if (w == way) continue;
        if (aliasing && $countones(other ^ own) == 1) begin
          matched = 1'b1;
          for (int b = 0; b < int'(tag_bits); b++) if (other[b] != own[b]) return b;
        end
        if (!aliasing && pick < tag_bits && (own ^ (48'(1) << pick)) == other) pick = tag_bits;
      end
      return pick;
    endfunction

    // A prefetch pass that meets a bad tag is dropped without giving its
    // line back, which the monitor's skip check would take for a skipped
    // line. The ports do not show when a lookup reads the bad tag, which
    // may be long after the plant in a set that nothing else touches, so
    // the set is reported to the monitor as active while the planted entry
    // is still in the array and for 300 cycles after.
    task excuse_bad_sets();
      int unsigned stale[$];
      foreach (bad_entry[key]) begin
        int unsigned set = key / 64;
        if (mkl1_tb_backdoor_pkg::tag_peek(key % 64, set) == bad_entry[key]) bad_seen[key] = now();
        if (now() - bad_seen[key] > 300) stale.push_back(key);
        else mon().set_activity[set_idx_t'(set)] = now();
      end
      foreach (stale[i]) begin
        bad_entry.delete(stale[i]);
        bad_seen.delete(stale[i]);
      end
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      err_site planted[$];
      paddr_t probe = fresh_line(63) | 8;
      if (!settings.secded) begin
        test_error("this test needs a build with SECDED");
        return;
      end
      bring_in(0, probe & ~paddr_t'(63));
      if (locate_word(probe, initial_word(probe)) == null || !layout_known) return;
      add_traffic(phase(0));
      open_phases = phases.size();
      while (!traffic_done()) begin
        bit from_fill;
        bit done;
        line_addr_t line;
        for (int k = $urandom_range(14, 6); k > 0; k--) begin
          wait_cycles(1);
          excuse_bad_sets();
        end
        line = pick_line(from_fill);
        if ($urandom_range(99, 0) < 35 && load_stream_line(line)) begin
          paddr_t addr = mkl1_tb_pkg::line_base(line);
          int way;
          entry_t good;
          bit matched;
          int unsigned flip;
          mkl1_tb_backdoor_pkg::settle();
          way = tag_way(addr);
          if (way < 0) continue;
          flip = tag_bit(addr, way, matched);
          flip_tag(addr, flip, way, good);
          if (way < 0) continue;
          bad_entry[set_of(addr) * 64 + way] = mkl1_tb_backdoor_pkg::tag_peek(way, set_of(addr));
          bad_seen[set_of(addr) * 64 + way] = now();
          mon().set_activity[set_idx_t'(set_of(addr))] = now();
          planted_tag++;
          if (matched) aliased++;
          if (from_fill) planted_on_fill++;
        end else begin
          plant_data(line, planted, done);
          if (!done) continue;
          planted_data++;
          if (from_fill) planted_on_fill++;
        end
      end
      settle();
      wait_cycles(8);
      read_counts();
      $display("test: %0d data and %0d tag errors planted (%0d equal to another way's tag), %0d of them in lines a hardware prefetch had just filled; counted %0d corrected, %0d uncorrectable, %0d clean and %0d dirty tag errors",
               planted_data, planted_tag, aliased, planted_on_fill, kind_count[1], kind_count[2], kind_count[3],
               kind_count[4]);
      if (kind_count[2] != 0) test_error($sformatf("ERR_COUNT[2] reads %0d with only single-bit errors planted", kind_count[2]));
      if (kind_count[4] != 0) test_error($sformatf("ERR_COUNT[4] reads %0d with tag errors planted in clean lines only", kind_count[4]));
      need("data errors planted", planted_data, 40);
      need("tag errors planted", planted_tag, 15);
      need("errors planted in lines a hardware prefetch had just filled", planted_on_fill, 30);
      need("corrected data errors counted", kind_count[1], 5);
      need("tag errors counted", kind_count[3], 5);
      if (aliasing) need("tag errors that made the tag equal another way's", aliased, 3);
      reg_write(ErrStatusAddr, 32'h1f);
      report_snoops();
      mon().report("test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // RECONFIGURATION
  // ---------------------------------------------------------------------------
  // While the streams run: way disables and enables, partition masks of
  // three or more ways, holds through THREAD_PARK until THREAD_QUIESCED
  // shows them, and PREFETCH_CTRL with other threads and distances, in
  // random order. The home orders a peer read or write ahead of, or just
  // behind, one hardware prefetch in four, and the random peer reads and
  // writes lines this cache asked for. With +stress_dealt_actions every
  // kind of action comes once in each group of actions, and a hold waits
  // for a held thread's hardware prefetch, so the counts below do not rest
  // on the timing of the block. Without it every draw comes from one
  // generator, shared with the peer requests, as the seeded lines of the
  // test list expect.
  class pf_stress_reconfig_test extends pf_stress_test;
    int unsigned actions = 28;
    bit dealt;  // +stress_dealt_actions
    int unsigned hold_wait = 300;  // cycles a dealt hold waits for a held thread's prefetch
    mkl1_tb_pkg::mkl1_rng rng;
    mkl1_tb_pkg::mkl1_rng beside_rng;
    int unsigned deck[$];
    int unsigned beside;
    bit [1:0] beside_turn;
    int unsigned way_open;  // way disables that started with hardware prefetches waiting
    int unsigned hold_open;  // holds of a thread with a hardware prefetch waiting
    int unsigned quiesced_holds;
    int unsigned ctrl_writes;
    int unsigned mask_writes;

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      length = 200;
      settings.peer_pct = 2;
      settings.l2_latency = 40;
    endfunction

    virtual function void build();
      rng = new(settings.seed + 77);
      dealt = $test$plusargs("stress_dealt_actions");
      if (dealt) beside_rng = new(settings.seed + 78);
      else beside_rng = rng;
      add_traffic(phase(0));
    endfunction

    virtual function mkl1_peer_op peer_at_request(l2_req_t req, longint unsigned cycle, output bit behind);
      mkl1_pf_monitor m = mon();
      mkl1_peer_op op;
      behind = 1'b0;
      if (traffic_done() || !started) return null;
      if (!m.latest.exists(req.line) || !m.latest[req.line].hw || beside_rng.below(4) != 0) return null;
      behind = beside_turn[1];
      op = new(beside_turn[0] ? PeerWrite : PeerRead,
               mkl1_tb_pkg::line_base(req.line) + paddr_t'(8 * beside_rng.below(WordsPerLine)),
               unique_data(), '1);
      beside_turn++;
      beside++;
      return op;
    endfunction

    function logic [7:0] random_mask();
      logic [7:0] mask;
      do mask = 8'(rng.below(256)) & 8'((1 << ways) - 1); while ($countones(mask) < 3);
      return mask;
    endfunction

    task way_round();
      int unsigned way = rng.below(ways);
      if (mon().outstanding(-1) > 0) way_open++;
      expect_way_change(way, 1'b1);
      bus.wait_cycles(100 + rng.below(200));
      expect_way_change(way, 1'b0);
    endtask

    function bit held_prefetch_waiting(thread_mask_t hold);
      for (int t = 0; t < threads; t++) if (hold[t] && mon().outstanding(t) > 0) return 1'b1;
      return 1'b0;
    endfunction

    task hold_round();
      logic [31:0] status;
      thread_mask_t hold = thread_mask_t'(rng.below(255) + 1) & thread_mask_t'((1 << threads) - 1);
      longint unsigned written;
      longint unsigned since = now();
      if (hold == '0) hold = 8'h1;
      if (dealt)
        while (!held_prefetch_waiting(hold) && now() - since < hold_wait && !traffic_done()) bus.wait_cycles(1);
      if (held_prefetch_waiting(hold)) hold_open++;
      reg_write(ThreadParkAddr, 32'(hold));
      written = now();
      do reg_read(ThreadQuiescedAddr, status); while (status[7:0] != hold && now() - written < 5000);
      if (status[7:0] != hold)
        test_error($sformatf("THREAD_QUIESCED reads %02h %0d cycles after holding %02h", status[7:0], now() - written, hold));
      else begin
        quiesced_holds++;
        for (int t = 0; t < threads; t++) if (hold[t]) ref_checker.all_visible(t, now(), "THREAD_QUIESCED");
      end
      bus.wait_cycles(50 + rng.below(150));
      reg_write(ThreadParkAddr, 32'h0);
    endtask

    task ctrl_round();
      logic [7:0] mask = 8'(rng.below(256));
      int unsigned distance = rng.below(PrefetchMaxDistance) + 1;
      reg_write(PrefetchCtrlAddr, {21'h0, 3'(distance - 1), mask});
      ctrl_writes++;
      bus.wait_cycles(150 + rng.below(200));
      reg_write(PrefetchCtrlAddr, {21'h0, 3'(settings.pf_distance - 1), settings.pf_enable});
    endtask

    task mask_round();
      logic [7:0] masks[MaxThreads];
      foreach (masks[t]) masks[t] = random_mask();
      set_masks(masks);
      mask_writes++;
      bus.wait_cycles(200 + rng.below(200));
    endtask

    function int unsigned next_kind();
      int unsigned kinds = settings.partition ? 4 : 3;
      if (!dealt) return rng.below(kinds);
      if (deck.size() == 0)
        for (int k = 0; k < int'(kinds); k++) deck.insert(rng.below(deck.size() + 1), k);
      return deck.pop_front();
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      open_phases = 1;
      for (int a = 0; a < int'(actions) && !traffic_done(); a++) begin
        bus.wait_cycles(40 + rng.below(80));
        case (next_kind())
          0: way_round();
          1: hold_round();
          2: ctrl_round();
          default: mask_round();
        endcase
      end
      if (settings.partition) all_masks(8'hff);
      run_phases(1);
      settle();
      $display("test: %0d way rounds began with a hardware prefetch waiting, %0d holds caught a held thread's prefetch waiting, %0d holds quiesced, %0d PREFETCH_CTRL and %0d mask changes, %0d peer requests beside a prefetch",
               way_open, hold_open, quiesced_holds, ctrl_writes, mask_writes, beside);
      need("way disables begun with a hardware prefetch waiting", way_open, 2);
      need("holds of a thread with a hardware prefetch waiting", hold_open, 2);
      need("PREFETCH_CTRL changes", ctrl_writes, 2);
      if (settings.partition) need("partition mask changes", mask_writes, 2);
      need("peer requests beside a hardware prefetch", beside, 10);
      need("snoops to lines a hardware prefetch had filled",
           watch.snoop_filled[SnpShared] + watch.snoop_filled[SnpUnique], 10);
      need("snoops to lines whose hardware prefetch waited for its grant",
           watch.snoop_waiting[SnpShared] + watch.snoop_waiting[SnpUnique], 2);
      need("hardware prefetches", mon().hw_requests, 100);
      report_snoops();
      mon().report("test");
    endtask
  endclass

  function automatic mkl1_program make_pf_stress_test(string name);
    case (name)
      "pf_stress_reset": begin pf_stress_reset_test t = new(); return t; end
      "pf_stress_errors": begin pf_stress_err_test t = new(); return t; end
      "pf_stress_reconfig": begin pf_stress_reconfig_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_pf_stress_test_names(ref string names[$]);
    names.push_back("pf_stress_reset");
    names.push_back("pf_stress_errors");
    names.push_back("pf_stress_reconfig");
  endfunction
