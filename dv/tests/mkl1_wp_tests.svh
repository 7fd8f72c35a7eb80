  // ---------------------------------------------------------------------------
  // WAY PREDICTION
  // ---------------------------------------------------------------------------
  localparam int unsigned CountWordReads = 62;
  localparam int unsigned CountWaysRead = 63;
  localparam int unsigned CountErrors = 56;

  // A write of WAY_PREDICT applies from the second cycle after its access
  // phase. Requests taken in the cycles before that may have been read
  // either way, and we widen that window to four cycles ahead of the access
  // phase in case the effect is earlier than stated.
  localparam int unsigned SwitchBefore = 4;
  localparam int unsigned SwitchAfter = 1;
  // No word-reading request may be taken this close to a COUNTER_CTRL write
  // or to the counter reads, so that the count at the port is exact.
  localparam int unsigned CountGuard = 8;

  function automatic partial_tag_t partial_of(paddr_t addr);
    return addr[PageOffsetWidth+:PartialTagBits];
  endfunction

  // One word-reading request taken at the core port
  class wp_take;
    longint unsigned cycle;
    mkl1_core_op op;
    bit woken;  // the re-issue of a request that parked
    bit sure_hit;  // completed in a way that needs a valid copy of its line
  endclass

  // COUNTER CHECK
  // Counter 62 must equal the word-reading requests taken at the port, and
  // counter 63 must lie between two bounds made from them. A request taken
  // while the prediction is surely off adds exactly NumWays. Any other adds
  // from 1 to NumWays when it surely hit, and from 0 otherwise. A request
  // surely hit when it completed without the error flag, was not the
  // re-issue of a parked request (whose data may come from its fill), and
  // was an LR, an AMO, a successful SC, or a load whose thread has stored to
  // none of its bytes since its store buffer last drained.
  class wp_count_check extends mkl1_observer;
    int unsigned ways = MaxWays;
    int unsigned sets = MaxSets;
    bit counters = 1'b1;
    wp_take takes[$];
    wp_take open[$];
    bit parked[int unsigned];
    bit stored[logic [47:0]];
    longint unsigned switch_cycle[$];
    bit switch_value[$];
    bit enabled;
    longint unsigned start_cycle;
    longint unsigned stop_cycle;
    int unsigned stops;
    int unsigned resets;
    longint unsigned last_check;
    logic [31:0] last_reads;
    logic [31:0] last_ways;

    virtual function void start(mkl1_tb_config settings);
      ways = settings.ways;
      sets = settings.sets;
      counters = settings.counters;
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      if (!asserted) return;
      resets++;
      takes.delete();
      open.delete();
      parked.delete();
      stored.delete();
      switch_cycle.delete();
      switch_value.delete();
      enabled = 1'b0;
      last_check = 0;
    endfunction

    function logic [47:0] word_key(mkl1_core_op op);
      return {3'(op.thread), op.addr[PaddrWidth-1:3]};
    endfunction

    function void drained(int unsigned thread);
      logic [47:0] keys[$];
      foreach (stored[key]) if (int'(key[47:45]) == thread) keys.push_back(key);
      foreach (keys[i]) stored.delete(keys[i]);
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      wp_take take;
      if (!reads_word(op.op)) return;
      take = new();
      take.cycle = cycle;
      take.op = op;
      take.woken = parked.exists(op.id);
      takes.push_back(take);
      open.push_back(take);
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      wp_take take;
      bit forwarded;
      if (outcome == OutPark) parked[op.id] = 1'b1;
      if (open.size() != 0 && open[0].op == op) begin
        take = open.pop_front();
        forwarded = stored.exists(word_key(op));
        if (outcome == OutComplete && !take.woken && !op.error) begin
          case (op.op)
            OpLoad: take.sure_hit = !forwarded;
            OpLr, OpAmo: take.sure_hit = 1'b1;
            OpSc: take.sure_hit = op.result == 0;
            default: ;
          endcase
        end
      end
      if (outcome != OutComplete) return;
      if (parked.exists(op.id)) parked.delete(op.id);
      if (op.op == OpStore) stored[word_key(op)] = 1'b1;
      else if (op.op inside {OpFence, OpLr, OpSc, OpAmo, OpCboClean, OpCboInval}) drained(op.thread);
    endfunction

    virtual function void apb_access(mkl1_apb_rec rec);
      if (!rec.write || rec.error || !rec.strobe[0]) return;
      if (rec.addr == WayPredictAddr) begin
        switch_cycle.push_back(rec.cycle);
        switch_value.push_back(rec.data[0]);
      end
      if (rec.addr == CounterCtrlAddr) begin
        if (rec.data[0] && (rec.data[1] || !enabled)) begin
          start_cycle = rec.cycle;
          last_check = 0;
        end
        if (!rec.data[0] && enabled) begin
          stop_cycle = rec.cycle;
          stops++;
        end
        enabled = rec.data[0];
      end
    endfunction

    // 0 surely off, 1 surely on, 2 either
    function int unsigned prediction_at(longint unsigned cycle);
      bit value = 1'b1;
      foreach (switch_cycle[i]) begin
        if (cycle + SwitchBefore >= switch_cycle[i] && cycle <= switch_cycle[i] + SwitchAfter) return 2;
        if (cycle > switch_cycle[i] + SwitchAfter) value = switch_value[i];
      end
      return value ? 1 : 0;
    endfunction

    // Bounds of counter 63 for the takes in [from, to)
    function void bounds(longint unsigned from, longint unsigned to, output longint unsigned count,
                         output longint unsigned lower, output longint unsigned upper,
                         output longint unsigned off, output longint unsigned hits);
      count = 0;
      lower = 0;
      off = 0;
      hits = 0;
      foreach (takes[i]) begin
        if (takes[i].cycle < from || takes[i].cycle >= to) continue;
        count++;
        if (takes[i].sure_hit) hits++;
        if (prediction_at(takes[i].cycle) == 0) begin
          off++;
          lower += ways;
        end else if (takes[i].sure_hit) begin
          lower++;
        end
      end
      upper = count * ways;
    endfunction

    function int unsigned takes_between(longint unsigned from, longint unsigned to);
      int unsigned count = 0;
      foreach (takes[i]) if (takes[i].cycle >= from && takes[i].cycle <= to) count++;
      return count;
    endfunction

    function void compare(string what, logic [31:0] reads, logic [31:0] ways_read, longint unsigned from,
                          longint unsigned to);
      longint unsigned count, lower, upper, off, hits;
      bounds(from, to, count, lower, upper, off, hits);
      $display("wp: %s: counter 62 reads %0d and %0d word requests were taken at the port; counter 63 reads %0d, bounds %0d to %0d (%0d taken with the prediction off, %0d sure hits); %0.3f ways read per access",
               what, reads, count, ways_read, lower, upper, off, hits,
               reads == 0 ? 0.0 : real'(ways_read) / real'(reads));
      if (reads != 32'(count))
        mkl1_tb_pkg::mkl1_tb_log::error("wp", $sformatf("%s: counter 62 reads %0d, but %0d load, LR, SC and AMO requests were taken",
                                                      what, reads, count));
      if (longint'(ways_read) < lower || longint'(ways_read) > upper)
        mkl1_tb_pkg::mkl1_tb_log::error("wp", $sformatf("%s: counter 63 reads %0d, outside %0d to %0d", what, ways_read, lower, upper));
    endfunction

    // Reads counters 62 and 63 and checks them over the whole count and
    // over the part since the previous check. Call it with no request in
    // flight; it fails when it cannot tell what the counters should hold.
    task check(mkl1_apb_access apb, string what);
      logic [31:0] reads;
      logic [31:0] ways_read;
      bit error;
      bit read_error;
      longint unsigned first = mkl1_tb_pkg::mkl1_tb_log::cycle;
      longint unsigned last;
      apb.read(CounterAddr + 12'(4 * CountWordReads), reads, error);
      read_error = error;
      apb.read(CounterAddr + 12'(4 * CountWaysRead), ways_read, error);
      read_error |= error;
      last = mkl1_tb_pkg::mkl1_tb_log::cycle;
      if (read_error) begin
        mkl1_tb_pkg::mkl1_tb_log::error("wp", $sformatf("%s: a counter read was answered with PSLVERR", what));
        return;
      end
      if (!counters) begin
        $display("wp: %s: the build has no counters, counters 62 and 63 read %0d and %0d", what, reads, ways_read);
        if (reads !== 32'h0 || ways_read !== 32'h0)
          mkl1_tb_pkg::mkl1_tb_log::error("wp", $sformatf("%s: counters 62 and 63 of a build without counters read %0d and %0d, expected zero",
                                                        what, reads, ways_read));
        return;
      end
      if (!enabled || stops != 0 || resets > 1) begin
        mkl1_tb_pkg::mkl1_tb_log::error("wp", $sformatf("%s: the counters were not kept enabled from one clear, so they cannot be checked",
                                                      what));
        return;
      end
      if (takes_between(start_cycle > CountGuard ? start_cycle - CountGuard : 0, start_cycle + CountGuard) != 0 ||
          takes_between(first - CountGuard, last) != 0) begin
        mkl1_tb_pkg::mkl1_tb_log::error("wp", $sformatf("%s: requests were taken next to the counter clear or read, so the count cannot be checked",
                                                      what));
        return;
      end
      compare({what, ", since the clear"}, reads, ways_read, start_cycle, first);
      if (last_check != 0) compare({what, ", since the previous check"}, reads - last_reads, ways_read - last_ways, last_check, first);
      last_check = first;
      last_reads = reads;
      last_ways = ways_read;
    endtask
  endclass

  wp_count_check wp_counts;

  // Word takes by set and the link events of each line, for the figures of
  // the set tests
  class wp_port_log extends mkl1_observer;
    int unsigned sets = MaxSets;
    longint unsigned take_cycle[$];
    int unsigned take_set[$];
    line_addr_t take_line[$];
    longint unsigned fill_cycle[line_addr_t];
    longint unsigned snoop_cycle[line_addr_t];
    longint unsigned writeback_cycle[line_addr_t];

    virtual function void start(mkl1_tb_config settings);
      sets = settings.sets;
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      if (!reads_word(op.op)) return;
      take_cycle.push_back(cycle);
      take_set.push_back(int'((op.addr >> LineOffsetWidth) % sets));
      take_line.push_back(line_of(op.addr));
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      case (msg.link)
        LinkL2Dat: if (msg.l2_dat.beat == 1'b1) fill_cycle[msg.line] = msg.cycle;
        LinkSnp: snoop_cycle[msg.line] = msg.cycle;
        LinkReq: if (msg.req.op == ReqWriteBack) writeback_cycle[msg.line] = msg.cycle;
        default: ;
      endcase
    endfunction

    function int unsigned reads_near(int unsigned set, longint unsigned at, int unsigned ahead, int unsigned behind);
      int unsigned count = 0;
      if (at == 0) return 0;
      foreach (take_cycle[i])
      if (take_set[i] == set && take_cycle[i] + ahead >= at && take_cycle[i] <= at + behind) count++;
      return count;
    endfunction

    function int unsigned line_reads_near(line_addr_t line, longint unsigned at, int unsigned ahead, int unsigned behind);
      int unsigned count = 0;
      if (at == 0) return 0;
      foreach (take_cycle[i])
      if (take_line[i] == line && take_cycle[i] + ahead >= at && take_cycle[i] <= at + behind) count++;
      return count;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // WAY PREDICTION TEST BASE
  // ---------------------------------------------------------------------------
  virtual class wp_test extends err_test;
    wp_port_log wp_ports;
    paddr_t hot[MaxThreads];

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      next_tag = 12000;
      wp_ports = new();
      mkl1_test_registry::add_observer(wp_ports);
    endfunction

    // Reset value of the control bit, counters cleared and on, and one hot
    // line per thread in sets the tests leave alone
    task start_wp(bit warm = 1'b1);
      mkl1_phase p;
      expect_reg(WayPredictAddr, 32'h1, "WAY_PREDICT after reset");
      if (settings.counters) reg_write(CounterCtrlAddr, 32'h3);
      wait_cycles(CountGuard + 2);
      for (int t = 0; t < int'(threads); t++) hot[t] = word_address(11000 + t, (56 + t) % sets, t % 8);
      if (!warm) return;
      p = phase(2);
      for (int t = 0; t < int'(threads); t++) void'(load(p, t, hot[t]));
      run();
    endtask

    task set_prediction(bit on);
      reg_write(WayPredictAddr, 32'(on));
      expect_reg(WayPredictAddr, 32'(on), "WAY_PREDICT after a write");
    endtask

    task check_counts(string what);
      wait_cycles(CountGuard);
      wp_counts.check(bus, what);
    endtask

    // tag bit of the stored tag that holds partial tag bit i
    function int unsigned stored_partial_bit(int unsigned i);
      return i + LineOffsetWidth - set_bits;
    endfunction

    // COPY BACKDOOR
    function bit copy_ready();
      if (mkl1_tb_backdoor_pkg::predict_copy == null) begin
        test_error("the way prediction's copy is not reachable through the backdoor");
        return 1'b0;
      end
      if (mkl1_tb_backdoor_pkg::predict_copy.width != PartialTagBits + 1) begin
        test_error($sformatf("a copy entry is %0d bits wide, expected %0d", mkl1_tb_backdoor_pkg::predict_copy.width,
                             PartialTagBits + 1));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // The entry of the line's way must hold its partial tag with even parity.
    function bit copy_holds(paddr_t addr, int way, string what);
      entry_t entry = mkl1_tb_backdoor_pkg::copy_peek(set_of(addr), way);
      if (entry[PartialTagBits-1:0] !== partial_of(addr) || ^entry[PartialTagBits:0] !== 1'b0) begin
        test_error($sformatf("%s: copy entry of set %0d way %0d holds %03h, expected partial tag %02h with even parity",
                             what, set_of(addr), way, entry[PartialTagBits:0], partial_of(addr)));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    task copy_flip(paddr_t addr, int way, entry_t mask, output entry_t good);
      mkl1_tb_backdoor_pkg::settle();
      good = mkl1_tb_backdoor_pkg::copy_peek(set_of(addr), way);
      mkl1_tb_backdoor_pkg::copy_poke(set_of(addr), way, good ^ mask);
    endtask

    // ERROR REGISTERS
    task error_snapshot(output logic [31:0] values[20]);
      for (int k = 0; k < 8; k++) reg_read(ErrCountAddr + 12'(4 * k), values[k]);
      for (int w = 0; w < 8; w++) reg_read(ErrWayCountAddr + 12'(4 * w), values[8+w]);
      reg_read(ErrStatusAddr, values[16]);
      reg_read(ErrLogInfoAddr, values[17]);
      reg_read(ErrLogAddrLoAddr, values[18]);
      if (settings.counters) reg_read(CounterAddr + 12'(4 * CountErrors), values[19]);
      else values[19] = '0;
    endtask

    task expect_no_report(logic [31:0] earlier[20], string what);
      logic [31:0] later[20];
      string names[20];
      for (int k = 0; k < 8; k++) names[k] = $sformatf("ERR_COUNT[%0d]", k);
      for (int w = 0; w < 8; w++) names[8+w] = $sformatf("ERR_WAY_COUNT[%0d]", w);
      names[16] = "ERR_STATUS";
      names[17] = "ERR_LOG_INFO";
      names[18] = "ERR_LOG_ADDR_LO";
      names[19] = "COUNTER[56] (errors)";
      wait_cycles(8);
      error_snapshot(later);
      for (int i = 0; i < 20; i++)
      if (later[i] !== earlier[i]) test_error($sformatf("%s: %s moved from %08h to %08h", what, names[i], earlier[i], later[i]));
      mkl1_tb_backdoor_pkg::settle();
      if (irq()) test_error($sformatf("%s: irq_o is high", what));
    endtask

    virtual function void build();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // EVERY WAY
  // ---------------------------------------------------------------------------
  // Every way of several sets holds a line, with different partial tags in
  // each set, and every thread streams loads over all their words, so each
  // way of each set is hit many times and no data bank returns the same
  // word twice in a row. A way left out of the read mask returns a word that
  // another way read last, which the reference checker fails. Nothing else
  // runs, so each load can hold its line in one way only and reads exactly
  // one with the prediction on, and every way with it off.
  class wp_every_way_test extends wp_test;
    localparam int unsigned StreamSets = 4;
    localparam int unsigned Repeats = 3;
    int unsigned hits[MaxSets][MaxWays];

    task stream(paddr_t lines[$], int unsigned rounds, int way_of[$]);
      mkl1_phase p = phase(2);
      int unsigned n = lines.size();
      int unsigned index = 0;
      for (int unsigned rep = 0; rep < rounds; rep++)
      for (int unsigned word = 0; word < WordsPerLine; word++)
      for (int unsigned i = 0; i < n; i++) begin
        int unsigned line = (i * 5 + rep + word) % n;
        void'(load(p, index % threads, lines[line] | paddr_t'(8 * ((word + i) % WordsPerLine))));
        if (way_of[line] >= 0) hits[set_of(lines[line])][way_of[line]]++;
        index++;
      end
      run();
    endtask

    task read_pair(output logic [31:0] reads, output logic [31:0] ways_read);
      wait_cycles(CountGuard);
      reg_read(CounterAddr + 12'(4 * CountWordReads), reads);
      reg_read(CounterAddr + 12'(4 * CountWaysRead), ways_read);
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      paddr_t lines[$];
      int way_of[$];
      int unsigned stream_sets[$];
      int unsigned fewest = 32'hffff_ffff;
      logic [31:0] reads[3];
      logic [31:0] ways_read[3];
      mkl1_phase p;
      int unsigned count = StreamSets < sets ? StreamSets : sets;
      if (!backdoor_ready()) return;
      start_wp(1'b0);
      for (int unsigned s = 0; s < count; s++) stream_sets.push_back((3 + 5 * s) % sets);

      // every way filled, consecutive tags so the partial tags differ
      p = phase(2);
      foreach (stream_sets[s])
      for (int unsigned w = 0; w < ways; w++) begin
        lines.push_back(word_address(3000 + 16 * s + w, stream_sets[s]));
        void'(load(p, (s * ways + w) % threads, lines[$]));
      end
      run();
      mkl1_tb_backdoor_pkg::settle();
      foreach (lines[i]) begin
        way_of.push_back(tag_way(lines[i]));
        if (way_of[i] < 0) test_error($sformatf("line %011h is not in a single way of set %0d after its fill", line_of(lines[i]), set_of(lines[i])));
      end
      foreach (stream_sets[s])
      for (int unsigned w = 0; w < ways; w++) begin
        bit held = 1'b0;
        foreach (lines[i]) if (set_of(lines[i]) == stream_sets[s] && way_of[i] == int'(w)) held = 1'b1;
        if (!held) test_error($sformatf("way %0d of set %0d holds none of the stream's lines", w, stream_sets[s]));
      end
      if (copy_ready()) foreach (lines[i]) if (way_of[i] >= 0) void'(copy_holds(lines[i], way_of[i], "after the fill"));

      // the stream with the prediction on, then off
      read_pair(reads[0], ways_read[0]);
      stream(lines, Repeats, way_of);
      read_pair(reads[1], ways_read[1]);
      set_prediction(1'b0);
      stream(lines, 1, way_of);
      read_pair(reads[2], ways_read[2]);
      set_prediction(1'b1);

      foreach (stream_sets[s])
      for (int unsigned w = 0; w < ways; w++) if (hits[stream_sets[s]][w] < fewest) fewest = hits[stream_sets[s]][w];
      $display("test: %0d lines in every way of %0d sets, each way hit at least %0d times", lines.size(), count, fewest);
      if (fewest < Repeats * WordsPerLine) test_error($sformatf("a way of the stream was hit only %0d times", fewest));
      if (settings.counters) begin
        logic [31:0] on_reads = reads[1] - reads[0];
        logic [31:0] on_ways = ways_read[1] - ways_read[0];
        logic [31:0] off_reads = reads[2] - reads[1];
        logic [31:0] off_ways = ways_read[2] - ways_read[1];
        $display("test: all-hit stream, prediction on: %0d accesses, %0d ways read; off: %0d accesses, %0d ways read",
                 on_reads, on_ways, off_reads, off_ways);
        if (on_ways != on_reads)
          test_error($sformatf("with the prediction on, %0d hits in ways that alone can hold their lines read %0d ways, expected one each",
                               on_reads, on_ways));
        if (off_ways != off_reads * ways)
          test_error($sformatf("with the prediction off, %0d hits read %0d ways, expected %0d each", off_reads, off_ways, ways));
      end
      check_counts("every way");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // CONTROL BIT UNDER TRAFFIC
  // ---------------------------------------------------------------------------
  // Random requests of every kind from all threads over lines of four sets,
  // with pairs of lines that share their partial tag in one set and more
  // lines than ways, and peer reads, writes and evictions. The control bit
  // is held on, then off, then on, then toggled at random times and in
  // bursts of back-to-back writes. The counters are checked after each part.
  class wp_toggle_test extends wp_test;
    localparam int unsigned Lines = 40;
    localparam int unsigned Parts = 4;
    int unsigned length = 120;
    int unsigned peer_pct = 25;
    int unsigned toggles;
    int unsigned burst_writes;
    int unsigned bursts;

    virtual function void build();
      paddr_t pool[$];
      int unsigned value;
      if ($value$plusargs("test_length=%d", value)) length = value;
      for (int unsigned l = 0; l < Lines; l++)
      for (int unsigned w = 0; w < WordsPerLine; w += 3)
        pool.push_back(word_address(5000 + l % 20 + (1 << PartialTagBits) * (l / 20), (l % 4) * 7 % sets, w));
      for (int unsigned part = 0; part < Parts; part++) begin
        mkl1_phase p = phase(part == 0 ? 0 : 10);
        for (int unsigned t = 0; t < threads; t++)
        for (int unsigned i = 0; i < length; i++) void'(random_access(p, t, pool, 1));
        for (int unsigned i = 0; i < peer_pct * length / 100; i++) begin
          paddr_t addr = pool[$urandom_range(pool.size() - 1, 0)];
          int unsigned pick = $urandom_range(9, 0);
          peer_op(p, pick < 4 ? PeerRead : (pick < 9 ? PeerWrite : PeerEvict), addr, $urandom_range(length * 6, 0));
        end
      end
    endfunction

    // Writes at random times until phase count has finished. A burst is
    // queued in the driver at once, so its access phases follow each other
    // every other cycle.
    task toggle_until(int unsigned count);
      mkl1_tb_pkg::mkl1_apb_driver driver;
      bit value = 1'b1;
      if (!$cast(driver, bus)) begin
        test_error("the APB access is not the testbench's driver, so no burst can be queued");
        return;
      end
      open_phases = count;
      while (current < count) begin
        int unsigned pick = $urandom_range(9, 0);
        bus.wait_cycles($urandom_range(40, 1));
        if (current >= count) break;
        if (pick < 6) begin
          bit error;
          value = !value;
          bus.write(WayPredictAddr, 32'(value), error);
          toggles++;
        end else begin
          int unsigned length = $urandom_range(5, 2);
          for (int unsigned i = 0; i < length; i++) driver.post_write(WayPredictAddr, 32'(!value ^ i[0]));
          value = !value ^ length[0] ^ 1'b1;
          toggles += length;
          burst_writes += length;
          bursts++;
        end
      end
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      start_wp(1'b0);
      run_phases(1);
      check_counts("prediction on");
      set_prediction(1'b0);
      run_phases(2);
      check_counts("prediction off");
      set_prediction(1'b1);
      run_phases(3);
      check_counts("prediction on again");
      toggle_until(4);
      run_phases(4);
      $display("test: %0d writes of WAY_PREDICT under traffic, %0d of them in %0d back-to-back bursts", toggles,
               burst_writes, bursts);
      set_prediction(1'b1);
      check_counts("prediction toggled");
      if (bursts == 0) test_error("no burst of back-to-back writes came during the traffic");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // CHANGES TO THE SET OF A READ IN FLIGHT
  // ---------------------------------------------------------------------------
  // In each round one thread changes a way of a set while the other threads
  // stream loads, LRs, SCs and AMOs at that set, their start moved by a few
  // cycles from round to round so that reads are taken in every cycle around
  // the change. The kinds:
  // - fill: a miss fills a free way of the set;
  // - snoop: the peer reads or writes a line of the set, at a swept time;
  // - evict: a miss to a full set evicts a line, dirty in half the rounds;
  // - side: stores that drain, AMOs and LR/SC pairs write words of the set,
  //   and in SECDED builds a corrected load starts a scrub.
  // The reference checker checks every result. The test counts reads of the
  // set taken within a few cycles of the change seen at the links and fails
  // when no round put one there.
  typedef enum int {
    WpFill,
    WpSnoop,
    WpEvict,
    WpSide
  } wp_change_e;

  class wp_set_test extends wp_test;
    localparam int unsigned Rounds = 16;
    localparam int unsigned StreamLength = 10;
    wp_change_e kind;
    int unsigned near;
    int unsigned near_line;
    int unsigned scrubs;

    virtual function void configure(mkl1_tb_config settings);
      // a silent clean eviction clears a reservation without a sign at the ports
      if (kind == WpEvict || settings.ways < 4) mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    // reader t's stream at the set: most reads go to the resident lines, one
    // in four to the changed line, with LR/SC pairs and AMOs mixed in
    function void reader_stream(mkl1_phase p, int unsigned t, int unsigned r, paddr_t resident[$], paddr_t changed,
                                bit clean_first);
      int unsigned lead = (r * 3 + t) % 8;
      for (int unsigned i = 0; i < lead; i++) void'(load(p, t, hot[t]));
      for (int unsigned i = 0; i < StreamLength; i++) begin
        int unsigned pick = (i + t + r) % 4;
        paddr_t addr = pick == 3 ? changed : resident[(i + t) % resident.size()];
        paddr_t word = addr | paddr_t'(8 * ((i * 3 + t) % 8));
        bit writable = !(clean_first && addr == resident[0]);
        if ((i + t) % 5 == 4 && writable) begin
          void'(add(p, t, OpLr, word));
          void'(add(p, t, OpSc, word));
        end else if ((i + r) % 7 == 6 && writable) begin
          void'(add(p, t, OpAmo, word, SizeDouble, 1'b0, amo_e'((i + t) % 9)));
        end else begin
          void'(load(p, t, word));
        end
      end
    endfunction

    task scrub_round(int unsigned r, int unsigned set, paddr_t resident[$], int unsigned changer);
      paddr_t addr = resident[0] | paddr_t'(8 * (r % 8));
      err_site site;
      mkl1_phase p;
      mkl1_core_op first;
      site = locate_word(addr, initial_word(addr));
      if (site == null) return;
      flip_word(site, entry_t'(1) << (r * 5 % 64));
      p = phase(0);
      first = load(p, changer, addr);
      for (int unsigned t = 0; t < threads; t++) if (t != changer) reader_stream(p, t, r, resident, resident[1 % resident.size()], 1'b1);
      run();
      expect_result(first, initial_word(addr), 1'b0, $sformatf("round %0d, load of a word with a single-bit error", r));
      // Reads of the word in the stream may find the error again before the
      // scrub, so the limit runs from the first read past the stream.
      expect_scrub(site, first.complete_cycle, $sformatf("round %0d", r), 200);
      near += wp_ports.reads_near(set, first.complete_cycle, 0, 64);
      scrubs++;
      expect_status_bit(0, $sformatf("round %0d, corrected error", r));
      clear_status($sformatf("round %0d", r));
    endtask

    task one_round(int unsigned r);
      int unsigned set = (7 + 3 * r) % sets;
      int unsigned changer = r % threads;
      int unsigned count = kind == WpEvict ? ways : (ways > 2 ? ways - 2 : 1);
      paddr_t resident[$];
      paddr_t changed;
      mkl1_phase p;
      longint unsigned at;

      for (int unsigned i = 0; i < count; i++) begin
        resident.push_back(fresh_line(set));
        bring_in((changer + 1 + i) % threads, resident[i], kind != WpFill && i % 2 == 1 && i != 0);
      end

      if (kind == WpSide && settings.secded && ways >= 4 && r % 4 == 3) begin
        scrub_round(r, set, resident, changer);
        return;
      end

      p = phase(0);
      case (kind)
        WpFill, WpEvict: begin
          changed = fresh_line(set) | paddr_t'(8 * (r % 8));
          void'(load(p, changer, changed));
        end
        WpSnoop: begin
          changed = resident[r % resident.size()] | paddr_t'(8 * (r % 8));
          peer_op(p, r % 2 ? PeerWrite : PeerRead, changed, 4 + r % 12);
        end
        default: begin
          changed = resident[resident.size() - 1];
          for (int unsigned i = 0; i < 4; i++) void'(store(p, changer, changed | paddr_t'(8 * ((i + r) % 8)), size_e'((i + r) % 4)));
          void'(add(p, changer, OpAmo, changed | paddr_t'(8 * (r % 8)), SizeDouble, 1'b0, amo_e'(r % 9)));
          void'(add(p, changer, OpLr, changed | paddr_t'(8 * ((r + 1) % 8))));
          void'(add(p, changer, OpSc, changed | paddr_t'(8 * ((r + 1) % 8))));
          void'(store(p, changer, changed | paddr_t'(8 * ((r + 2) % 8))));
        end
      endcase
      for (int unsigned t = 0; t < threads; t++) if (t != changer) reader_stream(p, t, r, resident, changed, 1'b0);
      void'(add(p, changer, OpFence, '0));
      at = now();
      run();

      if (kind == WpFill || kind == WpEvict)
        near_line += wp_ports.line_reads_near(line_of(changed), wp_ports.fill_cycle.exists(line_of(changed)) ?
                                              wp_ports.fill_cycle[line_of(changed)] : 0, 2, 8);
      if (kind == WpSnoop)
        near_line += wp_ports.line_reads_near(line_of(changed), wp_ports.snoop_cycle.exists(line_of(changed)) ?
                                              wp_ports.snoop_cycle[line_of(changed)] : 0, 2, 8);
      case (kind)
        WpFill: near += wp_ports.reads_near(set, wp_ports.fill_cycle.exists(line_of(changed)) ? wp_ports.fill_cycle[line_of(changed)] : 0, 2, 8);
        WpEvict: begin
          near += wp_ports.reads_near(set, wp_ports.fill_cycle.exists(line_of(changed)) ? wp_ports.fill_cycle[line_of(changed)] : 0, 2, 8);
          foreach (resident[i])
          if (wp_ports.writeback_cycle.exists(line_of(resident[i])) && wp_ports.writeback_cycle[line_of(resident[i])] > at)
            near += wp_ports.reads_near(set, wp_ports.writeback_cycle[line_of(resident[i])], 8, 2);
        end
        WpSnoop: near += wp_ports.reads_near(set, wp_ports.snoop_cycle.exists(line_of(changed)) ? wp_ports.snoop_cycle[line_of(changed)] : 0, 2, 8);
        default: near += wp_ports.reads_near(set, at, 0, 40);
      endcase
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      if (!backdoor_ready()) return;
      start_wp();
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h1f);
      for (int unsigned r = 0; r < Rounds; r++) one_round(r);
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h0);
      $display("test: %s, %0d rounds, %0d reads of the changed set and %0d of the changed line taken within a few cycles of the change%s",
               kind.name(), Rounds, near, near_line, kind == WpSide ? $sformatf(", %0d scrub rounds", scrubs) : "");
      if (near == 0) test_error("no read of the set was taken near the change");
      if (kind == WpSide && settings.secded && ways >= 4 && scrubs == 0) test_error("no scrub round ran");
      if (kind == WpSide && !(settings.secded && ways >= 4))
        $display("test: scrub rounds skipped, the build has no SECDED or the backdoor does not map its banks");
      check_counts(kind.name());
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // TAG ERRORS UNDER AN UPGRADE
  // ---------------------------------------------------------------------------
  // A line in S takes a store's upgrade, and the home holds back its Comp.
  // A partial-tag bit of its stored tag flips, and loads and LRs of other
  // threads read the line back to back before and after the tag rewrite.
  // They must return the line's data, the tag must be rewritten, the line
  // not read again, the error reported once, and the store seen once the
  // Comp is let go. Also with two such lines under two MSHRs, in one set and
  // in two. With copy_fault set, the copy entry of the way also gets a
  // wrong partial tag with good parity (that bit and the parity bit
  // flipped), so only the rule that reads every SM_A way and the way of a
  // pending rewrite reads the line. The rewrite must then also mend the
  // copy, which the loads after the upgrade check.
  class wp_upgrade_test extends wp_test;
    bit copy_fault;
    bit one_set;  // only the case of two upgrades in one set
    bit held[line_addr_t];
    int unsigned between;

    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      return !(held.exists(line) && held[line]);
    endfunction

    task upgrade_case(int unsigned first_set, int unsigned second_set, int unsigned lines, int unsigned bit_index,
                      int unsigned base, string what);
      paddr_t addr[2];
      int way[2];
      entry_t good[2];
      entry_t copy_good[2];
      int unsigned writer[2];
      int unsigned readers[$];
      mkl1_core_op up[2];
      mkl1_core_op reads[$];
      mkl1_core_op checks[$];
      logic [31:0] kinds[8];
      logic [31:0] way_counts[8];
      int unsigned kind_of[$];
      int way_of[$];
      mkl1_phase p;
      longint unsigned flipped;
      longint unsigned rewritten[2];

      // two upgrades need two writers and a reader
      if (lines > 1 && threads < 3) begin
        $display("test: %s skipped, the build has fewer than three threads", what);
        return;
      end
      for (int unsigned i = 0; i < lines; i++) writer[i] = (base + i) % threads;
      for (int unsigned t = 0; t < threads; t++) if (t != writer[0] && (lines < 2 || t != writer[1])) readers.push_back(t);
      if (readers.size() == 0) begin
        test_error($sformatf("%s: no thread is left to read the line", what));
        return;
      end

      // lines in S here, the peer holding them too, with a neighbour each
      for (int unsigned i = 0; i < lines; i++) begin
        addr[i] = fresh_line(i == 0 ? first_set : second_set);
        p = phase(2);
        peer_op(p, PeerRead, addr[i]);
        run();
        bring_in(readers[0], addr[i]);
        if (ways >= 4) bring_in(readers[0], fresh_line(i == 0 ? first_set : second_set));
      end

      // upgrades sent and held
      for (int unsigned i = 0; i < lines; i++) begin
        longint unsigned from = now();
        held[line_of(addr[i])] = 1'b1;
        p = phase(0);
        up[i] = store(p, writer[i], addr[i] | paddr_t'(8 * (7 - i)));
        run();
        while (ports.sent(ReqCleanUnique, line_of(addr[i]), from) == 0 && now() < from + 600) wait_cycles(1);
        if (ports.sent(ReqCleanUnique, line_of(addr[i]), from) == 0) begin
          test_error($sformatf("%s: the store to %012h sent no CleanUnique, so its line was not in S", what, addr[i]));
          held.delete();
          return;
        end
      end
      if (settings.secded) read_counts();
      kinds = kind_count;
      way_counts = way_count;

      // bad tags, and with copy_fault a wrong copy entry too
      for (int unsigned i = 0; i < lines; i++) begin
        way[i] = tag_way(addr[i]);
        if (way[i] < 0) begin
          test_error($sformatf("%s: no single way holds line %011h", what, line_of(addr[i])));
          held.delete();
          return;
        end
        if (copy_fault && !copy_holds(addr[i], way[i], what)) begin
          held.delete();
          return;
        end
      end
      for (int unsigned i = 0; i < lines; i++) begin
        flip_tag(addr[i], stored_partial_bit((bit_index + 3 * i) % PartialTagBits), way[i], good[i]);
        if (copy_fault)
          copy_flip(addr[i], way[i], (entry_t'(1) << ((bit_index + 3 * i) % PartialTagBits)) |
                    (entry_t'(1) << PartialTagBits), copy_good[i]);
        kind_of.push_back(3);
        way_of.push_back(way[i]);
      end
      flipped = now();

      // loads and LRs of the lines from every other thread, back to back
      p = phase(0);
      foreach (readers[k])
      for (int unsigned j = 0; j < 6; j++) begin
        int unsigned i = (j + k) % lines;
        paddr_t word = addr[i] | paddr_t'(8 * ((j + k + bit_index) % 6));
        if ((j + k + base) % 2 == 0) reads.push_back(add(p, readers[k], OpLr, word));
        else reads.push_back(load(p, readers[k], word));
      end
      open_phases = phases.size();
      rewritten = '{0, 0};
      while (current < phases.size()) begin
        mkl1_tb_backdoor_pkg::settle();
        for (int unsigned i = 0; i < lines; i++)
        if (rewritten[i] == 0 && mkl1_tb_backdoor_pkg::tag_peek(way[i], set_of(addr[i])) === good[i]) rewritten[i] = now();
        wait_cycles(1);
      end
      foreach (reads[k]) begin
        expect_result(reads[k], initial_word(reads[k].addr), 1'b0, $sformatf("%s, read of the line under the upgrade", what));
        for (int unsigned i = 0; i < lines; i++)
        if (line_of(reads[k].addr) == line_of(addr[i]) && reads[k].accept_cycle >= flipped &&
            (rewritten[i] == 0 || reads[k].accept_cycle < rewritten[i]))
          between++;
      end
      $display("test: %s: %0d line(s), tags flipped at %0d, rewritten at %0d and %0d (0: not while held), %0d reads taken in between",
               what, lines, flipped, rewritten[0], rewritten[1], between);

      // Comps let go, the stores seen, nothing read again. The interface
      // does not say when the rewrite happens, so the tag is checked once
      // the upgrade has completed.
      held.delete();
      p = phase(2);
      for (int unsigned i = 0; i < lines; i++) void'(add(p, writer[i], OpFence, '0));
      run();
      mkl1_tb_backdoor_pkg::settle();
      for (int unsigned i = 0; i < lines; i++) begin
        if (mkl1_tb_backdoor_pkg::tag_peek(way[i], set_of(addr[i])) !== good[i])
          test_error($sformatf("%s: the tag of line %011h in way %0d was not rewritten by the end of its upgrade", what,
                               line_of(addr[i]), way[i]));
        if (copy_fault) void'(copy_holds(addr[i], way[i], {what, ", after the rewrite"}));
      end
      p = phase(2);
      for (int unsigned i = 0; i < lines; i++) begin
        checks.push_back(load(p, readers[i % readers.size()], up[i].addr));
        checks.push_back(load(p, readers[(i + 1) % readers.size()], addr[i] | paddr_t'(8 * i)));
      end
      run();
      for (int unsigned i = 0; i < lines; i++) begin
        expect_result(checks[2*i], up[i].data, 1'b0, $sformatf("%s, load of the stored word after the upgrade", what));
        expect_result(checks[2*i+1], initial_word(addr[i] | paddr_t'(8 * i)), 1'b0,
                      $sformatf("%s, load of another word after the upgrade", what));
        if (ports.reads_of(line_of(addr[i]), flipped) != 0)
          test_error($sformatf("%s: line %011h was read again after the tag error under its upgrade", what, line_of(addr[i])));
      end
      expect_reports(kind_of, way_of, kinds, way_counts, what);
      if (settings.secded) clear_status(what);
    endtask

    // reports since the counts taken before, one tag error each
    task expect_reports(int unsigned kind_of[$], int way_of[$], logic [31:0] kinds[8], logic [31:0] way_counts[8],
                        string what);
      logic [31:0] expected_kinds[8] = kinds;
      logic [31:0] expected_ways[8] = way_counts;
      wait_cycles(8);
      if (!settings.secded) begin
        expect_reg(ErrStatusAddr, 32'h0, {what, ": ERR_STATUS in a build without SECDED"});
        expect_reg(ErrLogInfoAddr, 32'h0, {what, ": ERR_LOG_INFO in a build without SECDED"});
        return;
      end
      foreach (kind_of[i]) begin
        expected_kinds[kind_of[i]]++;
        expected_ways[way_of[i]]++;
      end
      read_counts();
      for (int k = 0; k < 8; k++)
      if (kind_count[k] != expected_kinds[k])
        test_error($sformatf("%s: ERR_COUNT[%0d] reads %0d, expected %0d", what, k, kind_count[k], expected_kinds[k]));
      for (int w = 0; w < 8; w++)
      if (way_count[w] != expected_ways[w])
        test_error($sformatf("%s: ERR_WAY_COUNT[%0d] reads %0d, expected %0d", what, w, way_count[w], expected_ways[w]));
      expect_status_bit(2, what);
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      if (!backdoor_ready()) return;
      if (copy_fault && !copy_ready()) return;
      start_wp(1'b0);
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h1f);
      if (one_set) begin
        upgrade_case(33, 33, 2, 2, 4, "two upgrades in one set");
        upgrade_case(36, 36, 2, 7, 6, "two upgrades in one set, top partial bit");
      end else begin
        upgrade_case(30, 30, 1, 0, 1, "one upgrade, partial bit 0");
        upgrade_case(31, 31, 1, 5, 2, "one upgrade, partial bit 5");
        upgrade_case(32, 32, 1, PartialTagBits - 1, 3, "one upgrade, top partial bit");
        upgrade_case(34, 35, 2, 6, 5, "two upgrades in two sets");
      end
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h0);
      if (between == 0) test_error("no read of a line came between its tag error and its rewrite");
      check_counts(copy_fault ? "tag and copy errors under upgrades" : "tag errors under upgrades");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // COPY PARITY
  // ---------------------------------------------------------------------------
  // One bit of a valid line's copy entry flips, the parity bit among them,
  // on clean and dirty lines. Loads and an LR of the line from several
  // threads, loads of its neighbours and a miss of a line whose partial tag
  // matches the flipped entry follow. Every result must be right, and
  // nothing may be reported: the error counts, ERR_STATUS, the log, the error
  // counter and irq_o stay as they were (Marikina-L1D interface, Way
  // prediction).
  class wp_copy_parity_test extends wp_test;
    localparam int unsigned Cases = 9;

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] snapshot[20];
      if (!backdoor_ready() || !copy_ready()) return;
      start_wp(1'b0);
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h1f);
      for (int unsigned c = 0; c < Cases; c++) begin
        int unsigned set = (20 + 3 * c) % sets;
        int unsigned bit_index = c % 4 == 3 ? PartialTagBits : (c * 7) % PartialTagBits;
        bit dirty = c % 3 == 1;
        paddr_t resident[$];
        int unsigned count = ways < 3 ? ways : 3;
        paddr_t target;
        paddr_t alias_line;
        mkl1_core_op stores[$];
        mkl1_core_op reads[$];
        mkl1_phase p;
        entry_t good;
        int way;
        string what = $sformatf("copy bit %0d of a %s line in set %0d", bit_index, dirty ? "dirty" : "clean", set);
        for (int unsigned i = 0; i < count; i++) resident.push_back(fresh_line(set));
        target = resident[c % count];
        foreach (resident[i]) begin
          p = phase(2);
          void'(load(p, (c + i) % threads, resident[i]));
          if (dirty && resident[i] == target)
            for (int unsigned w = 0; w < WordsPerLine; w += 2) stores.push_back(store(p, (c + i) % threads, target | paddr_t'(8 * w)));
          void'(add(p, (c + i) % threads, OpFence, '0));
          run();
        end
        way = tag_way(target);
        if (way < 0) begin
          test_error($sformatf("%s: no single way holds the line", what));
          continue;
        end
        if (!copy_holds(target, way, what)) continue;
        error_snapshot(snapshot);
        copy_flip(target, way, entry_t'(1) << bit_index, good);

        // a line of the set whose partial tag is the flipped one
        alias_line = fresh_line(set);
        alias_line[PaddrWidth-1:PageOffsetWidth+PartialTagBits] += 'h40;
        alias_line[PageOffsetWidth+:PartialTagBits] = partial_of(target) ^
            (bit_index < PartialTagBits ? partial_tag_t'(1) << bit_index : partial_tag_t'(0));
        p = phase(2);
        for (int unsigned t = 0; t < threads; t++) begin
          reads.push_back(load(p, t, target | paddr_t'(8 * ((t + c) % 8))));
          void'(load(p, t, resident[(t + 1) % count] | paddr_t'(8 * (t % 8))));
          if (t % 3 == 2) reads.push_back(add(p, t, OpLr, target | paddr_t'(8 * (t % 8))));
          else reads.push_back(load(p, t, target | paddr_t'(8 * ((t + 3) % 8))));
        end
        void'(load(p, c % threads, alias_line));
        run();
        foreach (reads[k]) begin
          word_t expected = initial_word(reads[k].addr);
          foreach (stores[s]) if (stores[s].addr == reads[k].addr) expected = stores[s].data;
          expect_result(reads[k], expected, 1'b0, what);
        end
        expect_no_report(snapshot, what);
      end
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h0);
      check_counts("copy parity errors");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // RECONFIGURATION WITH THE PREDICTION ON
  // ---------------------------------------------------------------------------
  // Random traffic of every kind from all threads while a way is disabled
  // and enabled again, two threads are held through THREAD_PARK and let go,
  // the partition masks are split and restored, and the control bit is
  // written off and on once.
  class wp_reconfig_test extends wp_test;
    localparam int unsigned Length = 60;
    paddr_t pool[$];
    bit reconfig_done;
    int unsigned added;

    virtual function void configure(mkl1_tb_config settings);
      // sweeps clear reservations without a sign at the ports
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    // Each thread's list grows until the reconfiguration is over.
    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      advance(cycle);
      if (current == 0 && started && !reconfig_done && phases[0].next[thread] >= phases[0].ops[thread].size()) begin
        void'(random_access(phases[0], thread, pool, 1));
        added++;
      end
      return super.next_op(thread, cycle);
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      for (int unsigned l = 0; l < 32; l++)
      for (int unsigned w = 0; w < WordsPerLine; w += 2)
        pool.push_back(word_address(6000 + l % 16 + (1 << PartialTagBits) * (l / 16), (l % 8) * 3 % sets, w));
      for (int unsigned t = 0; t < threads; t++)
      for (int unsigned i = 0; i < Length; i++) void'(random_access(p, t, pool, 1));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      logic [7:0] held;
      logic [7:0] all = 8'((1 << ways) - 1);
      longint unsigned written;
      int unsigned target = ways > 3 ? 3 : ways - 1;
      longint unsigned completes;
      start_wp(1'b0);
      open_phases = phases.size();
      wait_cycles(100);
      completes = ports.total_completes;

      // way disable and enable
      expect_way_change(target, 1'b1);
      wait_cycles(50);
      expect_way_change(target, 1'b0);

      // two threads held and let go
      held = threads >= 6 ? 8'h24 : 8'h02;
      reg_write(ThreadParkAddr, 32'(held));
      written = now();
      do reg_read(ThreadQuiescedAddr, status); while (status[7:0] != held && now() - written < 5000);
      if (status[7:0] != held) test_error($sformatf("THREAD_QUIESCED reads %02h %0d cycles after holding %02h", status[7:0], now() - written, held));
      else $display("test: threads %02h quiesced %0d cycles after THREAD_PARK", held, now() - written);
      wait_cycles(60);
      reg_write(ThreadParkAddr, 32'h0);

      // partition masks split and restored
      if (settings.partition) begin
        for (int unsigned t = 0; t < threads; t++)
          reg_write(PartMaskAddr + 12'(4 * t), 32'(t % 2 ? all & 8'h0f : all & 8'hf0 | (ways < 8 ? 8'h01 : 8'h00)));
        wait_cycles(150);
        all_masks(all);
      end

      // control bit off and on under the traffic
      set_prediction(1'b0);
      wait_cycles(80);
      set_prediction(1'b1);

      reconfig_done = 1'b1;
      $display("test: %0d requests completed during the reconfiguration, %0d of them added to keep the threads busy",
               ports.total_completes - completes, added);
      if (ports.total_completes == completes) test_error("no request completed during the reconfiguration");
      run();
      check_counts("reconfiguration");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  function automatic mkl1_program make_wp_test(string name);
    case (name)
      "wp_every_way": begin wp_every_way_test t = new(); return t; end
      "wp_toggle": begin wp_toggle_test t = new(); return t; end
      "wp_set_fill", "wp_set_snoop", "wp_set_evict", "wp_set_side": begin
        wp_set_test t = new();
        t.kind = name == "wp_set_fill" ? WpFill : name == "wp_set_snoop" ? WpSnoop : name == "wp_set_evict" ? WpEvict : WpSide;
        return t;
      end
      "wp_upgrade_tag": begin wp_upgrade_test t = new(); return t; end
      "wp_upgrade_tag_copy": begin
        wp_upgrade_test t = new();
        t.copy_fault = 1'b1;
        return t;
      end
      "wp_upgrade_tag_one_set", "wp_upgrade_tag_copy_one_set": begin
        wp_upgrade_test t = new();
        t.copy_fault = name == "wp_upgrade_tag_copy_one_set";
        t.one_set = 1'b1;
        return t;
      end
      "wp_copy_parity": begin wp_copy_parity_test t = new(); return t; end
      "wp_reconfig": begin wp_reconfig_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_wp_test_names(ref string names[$]);
    names = {names, "wp_every_way", "wp_toggle", "wp_set_fill", "wp_set_snoop", "wp_set_evict", "wp_set_side",
             "wp_upgrade_tag", "wp_upgrade_tag_copy", "wp_upgrade_tag_one_set", "wp_upgrade_tag_copy_one_set",
             "wp_copy_parity", "wp_reconfig"};
  endfunction
