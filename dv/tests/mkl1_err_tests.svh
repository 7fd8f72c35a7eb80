  // ---------------------------------------------------------------------------
  // ERROR PATH
  // ---------------------------------------------------------------------------
  // Bit errors are planted in stored data words and tags through the
  // testbench backdoor. A single-bit error must not change any value that
  // the reference checker expects. A double-bit error and a tag error on a
  // dirty line do, so the checker is told of them when they are planted.
  typedef mkl1_tb_backdoor_pkg::entry_t entry_t;

  // L1-to-L2 data beats and snoop responses, as the home saw them
  class err_link_log extends mkl1_observer;
    mkl1_link_msg beats[$];
    mkl1_link_msg snoop_answers[$];
    longint unsigned accept_cycles[$];

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      if (accept_cycles.size() == 0 || accept_cycles[$] != cycle) accept_cycles.push_back(cycle);
    endfunction

    function longint unsigned first_accept_after(longint unsigned from);
      foreach (accept_cycles[i]) if (accept_cycles[i] >= from) return accept_cycles[i];
      return 0;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      if (msg.link == LinkL1Dat) beats.push_back(msg);
      if (msg.link == LinkL1Rsp && msg.l1_rsp.op == L1RspSnpResp) snoop_answers.push_back(msg);
    endfunction

    // the beat of one message kind that carries word, sent from cycle from on
    function mkl1_link_msg beat_of(l1_dat_op_e op, paddr_t addr, longint unsigned from);
      foreach (beats[i])
      if (beats[i].cycle >= from && beats[i].l1_dat.op == op && beats[i].line == line_of(addr) &&
          beats[i].l1_dat.beat == addr[5])
        return beats[i];
      return null;
    endfunction

    function mkl1_link_msg answer_of(paddr_t addr, longint unsigned from);
      foreach (snoop_answers[i]) if (snoop_answers[i].cycle >= from && snoop_answers[i].line == line_of(addr)) return snoop_answers[i];
      return null;
    endfunction

    function int unsigned answers_between(longint unsigned from, longint unsigned to);
      int unsigned count = 0;
      foreach (snoop_answers[i]) if (snoop_answers[i].cycle >= from && snoop_answers[i].cycle <= to) count++;
      return count;
    endfunction
  endclass

  // A planted data error: where the word sits and its entry before and after
  class err_site;
    paddr_t addr;
    int unsigned group;
    int unsigned bank;
    int unsigned index;  // entry in the bank
    int unsigned way;
    int unsigned set;
    entry_t good;
    entry_t bad;
  endclass

  virtual class err_test extends apb_test;
    err_link_log links;
    logic [31:0] kind_count[8];
    logic [31:0] way_count[8];
    int unsigned next_tag = 9000;
    int unsigned set_bits;
    int unsigned tag_bits;
    bit layout_known;
    bit layout_row_major;  // bank address is row * sets + set, else set * 4 + row

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      links = new();
      mkl1_test_registry::add_observer(links);
      set_bits = $clog2(sets);
      tag_bits = PaddrWidth - LineOffsetWidth - set_bits;
    endfunction

    virtual function void build();
    endfunction

    // +err_watch=GROUP,BANK,ENTRY prints every change of one data entry, for
    // reading a failing seed.
    virtual task run_apb(mkl1_apb_access apb);
      string text;
      longint unsigned place[$];
      if ($value$plusargs("err_watch=%s", text)) begin
        mkl1_tb_pkg::parse_list(text, place);
        // the watcher must not move the program's random numbers
        if (place.size() == 3) begin
          process self = process::self();
          string state = self.get_randstate();
          fork watch_entry(int'(place[0]), int'(place[1]), int'(place[2])); join_none
          self.set_randstate(state);
        end
      end
      super.run_apb(apb);
    endtask

    task watch_entry(int unsigned group, int unsigned bank, int unsigned index);
      entry_t last = '0;
      forever begin
        entry_t entry;
        mkl1_tb_backdoor_pkg::settle();
        entry = mkl1_tb_backdoor_pkg::data_peek(group, bank, index);
        if (entry !== last) $display("[cycle %0d] watch: group %0d bank %0d entry %0d holds %018h", now(), group, bank, index, entry);
        last = entry;
      end
    endtask

    // ADDRESSES AND VALUES
    function paddr_t fresh_line(int unsigned set);
      return word_address(next_tag++, set % sets);
    endfunction

    function int unsigned set_of(paddr_t addr);
      return int'((addr >> LineOffsetWidth) % sets);
    endfunction

    function logic [47:0] tag_of(paddr_t addr);
      return 48'(addr >> (LineOffsetWidth + set_bits));
    endfunction

    // PHASES
    // Phases are added while the program runs and started one at a time.
    task run();
      run_phases(phases.size());
    endtask

    task wait_cycles(int unsigned cycles);
      bus.wait_cycles(cycles);
    endtask

    // Loads of every word of a line into the array by thread t
    task bring_in(int unsigned t, paddr_t line, bit dirty = 1'b0);
      mkl1_phase p = phase(2);
      if (dirty) void'(store(p, t, line));
      else void'(load(p, t, line));
      void'(add(p, t, OpFence, '0));
      run();
    endtask

    // BACKDOOR
    function bit backdoor_ready();
      if (mkl1_tb_backdoor_pkg::ready()) return 1'b1;
      test_error("the array backdoor is not connected");
      return 1'b0;
    endfunction

    // Finds the stored word of addr by its value. Word i of a word group
    // for way v lives in bank (i + v) mod ways, so the bank names the way,
    // which the tag of that way must then confirm.
    function err_site locate_word(paddr_t addr, word_t value);
      err_site site = new();
      int unsigned found = 0;
      int unsigned group = int'(addr[3]);
      int unsigned row = int'(addr[5:4]);
      if (!backdoor_ready()) return null;
      for (int unsigned bank = 0; bank < ways; bank++) begin
        int unsigned depth = mkl1_tb_backdoor_pkg::data_banks[group*16+bank].depth;
        for (int unsigned a = 0; a < depth; a++) begin
          entry_t entry = mkl1_tb_backdoor_pkg::data_peek(group, bank, a);
          if (entry[63:0] !== value) continue;
          found++;
          site.bank = bank;
          site.index = a;
          site.good = entry;
        end
      end
      if (found != 1) begin
        test_error($sformatf("word %012h with value %016h found %0d times in the data array", addr, value, found));
        return null;
      end
      site.addr = {addr[PaddrWidth-1:3], 3'b000};
      site.group = group;
      site.set = set_of(addr);
      site.way = (site.bank + ways - row) % ways;
      if ((48'(mkl1_tb_backdoor_pkg::tag_peek(site.way, site.set)) & ((48'(1) << tag_bits) - 1)) != tag_of(addr)) begin
        test_error($sformatf("word %012h found in bank %0d of group %0d, but way %0d of set %0d holds another tag",
                             addr, site.bank, group, site.way, site.set));
        return null;
      end
      if (!layout_known) begin
        layout_row_major = site.index == row * sets + site.set;
        layout_known = layout_row_major || site.index == site.set * 4 + row;
        if (!layout_known) test_error($sformatf("bank entry %0d for set %0d and row %0d fits no known layout",
                                                site.index, site.set, row));
      end
      return site;
    endfunction

    // Flips the bits of mask in the stored word, after the falling edge.
    task flip_word(err_site site, entry_t mask);
      mkl1_tb_backdoor_pkg::settle();
      site.good = mkl1_tb_backdoor_pkg::data_peek(site.group, site.bank, site.index);
      site.bad = site.good ^ mask;
      mkl1_tb_backdoor_pkg::data_poke(site.group, site.bank, site.index, site.bad);
    endtask

    function entry_t stored(err_site site);
      return mkl1_tb_backdoor_pkg::data_peek(site.group, site.bank, site.index);
    endfunction

    // The way whose tag names the line; -1 when none or several do
    function int tag_way(paddr_t addr);
      int way = -1;
      int unsigned found = 0;
      for (int unsigned w = 0; w < ways; w++) begin
        entry_t entry = mkl1_tb_backdoor_pkg::tag_peek(w, set_of(addr));
        if ((48'(entry) & ((48'(1) << tag_bits) - 1)) == tag_of(addr)) begin
          way = int'(w);
          found++;
        end
      end
      return found == 1 ? way : -1;
    endfunction

    // Flips one bit of the line's tag entry; bit tag_bits is the parity bit.
    task flip_tag(paddr_t addr, int unsigned bit_index, output int way, output entry_t good);
      mkl1_tb_backdoor_pkg::settle();
      way = tag_way(addr);
      good = '0;
      if (way < 0) begin
        test_error($sformatf("no single way of set %0d holds the tag of line %011h", set_of(addr), line_of(addr)));
        return;
      end
      good = mkl1_tb_backdoor_pkg::tag_peek(way, set_of(addr));
      mkl1_tb_backdoor_pkg::tag_poke(way, set_of(addr), good ^ (entry_t'(1) << bit_index));
    endtask

    // The reference checker takes a double-bit error as poison of the word.
    function void poison_in_checker(paddr_t addr);
      mkl1_ref_pkg::word_history hist = ref_checker.cell_of(addr);
      hist.poisoned = 1'b1;
    endfunction

    // the line address that a tag entry names in a set
    function logic [47:0] tag_line(entry_t entry, int unsigned set);
      return ((48'(entry) & ((48'(1) << tag_bits) - 1)) << (LineOffsetWidth + set_bits)) |
          (48'(set) << LineOffsetWidth);
    endfunction

    function bit irq();
      return mkl1_tb_backdoor_pkg::irq_level;
    endfunction

    // REGISTERS
    task read_counts();
      for (int k = 0; k < 8; k++) reg_read(ErrCountAddr + 12'(4 * k), kind_count[k]);
      for (int w = 0; w < 8; w++) reg_read(ErrWayCountAddr + 12'(4 * w), way_count[w]);
    endtask

    // Counts moved by exactly one error of kind in way since before.
    task expect_counted(int unsigned kind, int unsigned way, logic [31:0] kinds_before[8],
                        logic [31:0] ways_before[8], string what, int unsigned errors = 1);
      read_counts();
      for (int k = 0; k < 8; k++) begin
        logic [31:0] expected = kinds_before[k] + (k == kind ? errors : 0);
        if (kind_count[k] !== expected)
          test_error($sformatf("%s: ERR_COUNT[%0d] reads %0d, expected %0d", what, k, kind_count[k], expected));
      end
      for (int w = 0; w < 8; w++) begin
        logic [31:0] expected = ways_before[w] + (w == way && kind != 5 ? errors : 0);
        if (way_count[w] !== expected)
          test_error($sformatf("%s: ERR_WAY_COUNT[%0d] reads %0d, expected %0d", what, w, way_count[w], expected));
      end
    endtask

    // The log after the first error since it was cleared
    task expect_log(int unsigned kind, int unsigned set, int unsigned way, int unsigned word, logic [47:0] line_addr,
                    bit data_error, string what);
      logic [31:0] info;
      logic [31:0] low;
      logic [31:0] high;
      logic [47:0] logged;
      reg_read(ErrLogInfoAddr, info);
      reg_read(ErrLogAddrLoAddr, low);
      reg_read(ErrLogAddrHiAddr, high);
      logged = {high[15:0], low[31:6], 6'h0};
      if (!info[0]) begin
        test_error($sformatf("%s: ERR_LOG_INFO reads %08h, no valid entry", what, info));
        return;
      end
      if (info[3:1] != 3'(kind) || info[9:4] != 6'(set) || info[12:10] != 3'(way) ||
          (data_error && info[15:13] != 3'(word)))
        test_error($sformatf("%s: ERR_LOG_INFO reads kind %0d set %0d way %0d word %0d, expected kind %0d set %0d way %0d word %0d",
                             what, info[3:1], info[9:4], info[12:10], info[15:13], kind, set, way, word));
      if (data_error && info[23:16] == 8'h0) test_error($sformatf("%s: ERR_LOG_INFO syndrome is zero", what));
      if (!data_error && info[23:13] != '0)
        test_error($sformatf("%s: ERR_LOG_INFO word and syndrome of a tag error read %0d and %02h, expected zero",
                             what, info[15:13], info[23:16]));
      if (logged != {line_addr[47:6], 6'h0})
        test_error($sformatf("%s: ERR_LOG_ADDR reads %012h, expected %012h", what, logged, {line_addr[47:6], 6'h0}));
    endtask

    // Clears every status bit, which also frees the log.
    task clear_status(string what);
      logic [31:0] info;
      reg_write(ErrStatusAddr, 32'h1f);
      expect_reg(ErrStatusAddr, 32'h0, {what, ": ERR_STATUS after writing ones"});
      reg_read(ErrLogInfoAddr, info);
      if (info[0]) test_error($sformatf("%s: ERR_LOG_INFO still valid after ERR_STATUS was cleared", what));
      wait_cycles(2);
      mkl1_tb_backdoor_pkg::settle();
      if (irq()) test_error($sformatf("%s: irq_o high with ERR_STATUS clear", what));
    endtask

    task expect_status_bit(int unsigned status_bit, string what);
      logic [31:0] status;
      reg_read(ErrStatusAddr, status);
      if (!status[status_bit]) test_error($sformatf("%s: ERR_STATUS reads %08h, bit %0d not set", what, status, status_bit));
      mkl1_tb_backdoor_pkg::settle();
      if (!irq()) test_error($sformatf("%s: irq_o low with ERR_STATUS bit %0d set and enabled", what, status_bit));
    endtask

    // Waits up to limit cycles after cycle from for the scrub to restore the entry.
    task expect_scrub(err_site site, longint unsigned from, string what, int unsigned limit = 64);
      entry_t now_entry;
      do begin
        mkl1_tb_backdoor_pkg::settle();
        now_entry = stored(site);
        if (now_entry === site.good) break;
        wait_cycles(1);
      end while (now() <= from + limit + 2);
      if (now_entry !== site.good)
        test_error($sformatf("%s: word %012h not scrubbed %0d cycles after its read, entry %018h, expected %018h",
                             what, site.addr, now() - from, now_entry, site.good));
    endtask

    task expect_result(mkl1_core_op op, word_t expected, bit error, string what);
      if (!op.completed) begin
        test_error($sformatf("%s: %s did not complete", what, op.image()));
        return;
      end
      if (op.error !== error)
        test_error($sformatf("%s: %s completed with error flag %0d, expected %0d", what, op.image(), op.error, error));
      if (!error && op.result !== expected)
        test_error($sformatf("%s: %s returned %016h, expected %016h", what, op.image(), op.result, expected));
    endtask

    // The word in a data beat of the L1-to-L2 link, with its poison bit. With
    // alone set, no other word of the beat may carry poison.
    task expect_beat(l1_dat_op_e kind, paddr_t addr, longint unsigned from, word_t expected, bit poisoned, string what,
                     bit alone = 1'b1);
      mkl1_link_msg msg = links.beat_of(kind, addr, from);
      int unsigned index = int'(addr[4:3]);
      if (msg == null) begin
        test_error($sformatf("%s: no %s beat for line %011h", what, kind.name(), line_of(addr)));
        return;
      end
      if (alone ? msg.l1_dat.poison != beat_poison_t'(poisoned ? 1 << index : 0) : msg.l1_dat.poison[index] != poisoned)
        test_error($sformatf("%s: %s beat %0d of line %011h carries poison %b, expected only word %0d %s", what,
                             kind.name(), msg.l1_dat.beat, line_of(addr), msg.l1_dat.poison, addr[5:3],
                             poisoned ? "poisoned" : "clear"));
      if (!poisoned && msg.l1_dat.data[index*64+:64] !== expected)
        test_error($sformatf("%s: %s beat carries %016h for word %012h, expected %016h", what, kind.name(),
                             msg.l1_dat.data[index*64+:64], addr, expected));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // SINGLE-BIT DATA ERRORS
  // ---------------------------------------------------------------------------
  // One error at a time on a load, an LR, an AMO, an SC, a snoop data read
  // of SnpShared and of SnpUnique, and an eviction read. Each gives the
  // corrected value at the port or on the link, is logged and counted once,
  // and, where the line stays, is scrubbed.
  class err_correct_test extends err_test;
    int unsigned bits[$] = '{0, 37, 63, 64, 71, 12, 50};
    int unsigned pick;
    bit core_reads = 1'b1;  // load, LR, AMO and SC
    bit link_reads = 1'b1;  // snoop data and eviction reads

    function int unsigned next_bit();
      return bits[pick++ % bits.size()];
    endfunction

    // a line and one of its words, neither word 0
    function paddr_t word_of(paddr_t line, int unsigned word);
      return line | paddr_t'(8 * word);
    endfunction

    task start_case(output logic [31:0] kinds[8], output logic [31:0] way_counts[8]);
      read_counts();
      kinds = kind_count;
      way_counts = way_count;
    endtask

    task finish_case(err_site site, logic [31:0] kinds[8], logic [31:0] way_counts[8], string what);
      wait_cycles(8);
      expect_counted(1, site.way, kinds, way_counts, what);
      expect_status_bit(0, what);
      expect_log(1, site.set, site.way, int'(site.addr[5:3]), site.addr, 1'b1, what);
      clear_status(what);
    endtask

    // a load or LR of a word in a clean line
    task read_case(op_e kind, int unsigned set, int unsigned word, string what);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = word_of(fresh_line(set), word);
      err_site site;
      mkl1_phase p;
      mkl1_core_op op;
      bring_in(0, addr & ~paddr_t'(63));
      site = locate_word(addr, initial_word(addr));
      if (site == null) return;
      start_case(kinds, way_counts);
      flip_word(site, entry_t'(1) << next_bit());
      p = phase(2);
      op = add(p, 1, kind, addr, SizeDouble);
      run();
      expect_result(op, initial_word(addr), 1'b0, what);
      expect_scrub(site, op.complete_cycle, what);
      finish_case(site, kinds, way_counts, what);
    endtask

    task amo_case(int unsigned set, int unsigned word);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = word_of(fresh_line(set), word);
      err_site site;
      mkl1_phase p;
      mkl1_core_op op;
      bring_in(2, addr & ~paddr_t'(63));
      site = locate_word(addr, initial_word(addr));
      if (site == null) return;
      start_case(kinds, way_counts);
      flip_word(site, entry_t'(1) << next_bit());
      p = phase(2);
      op = add(p, 2, OpAmo, addr, SizeDouble, 1'b0, AmoAdd);
      run();
      expect_result(op, initial_word(addr), 1'b0, "AMO read");
      finish_case(site, kinds, way_counts, "AMO read");
    endtask

    // LR, then an error in the upper half, then an SC of the lower half
    task sc_case(int unsigned set, int unsigned word);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = word_of(fresh_line(set), word);
      err_site site;
      mkl1_phase p;
      mkl1_core_op lr;
      mkl1_core_op sc;
      mkl1_core_op check;
      word_t expected;
      bring_in(3, addr & ~paddr_t'(63));
      site = locate_word(addr, initial_word(addr));
      if (site == null) return;
      start_case(kinds, way_counts);
      p = phase(2);
      lr = add(p, 3, OpLr, addr, SizeWord);
      run();
      flip_word(site, entry_t'(1) << (40 + pick++ % 20));
      p = phase(0);
      sc = add(p, 3, OpSc, addr, SizeWord);
      run();
      p = phase(2);
      check = add(p, 4, OpLoad, addr, SizeDouble);
      run();
      expected = {initial_word(addr)[63:32], sc.data[31:0]};
      expect_result(sc, 64'h0, 1'b0, "SC read");
      expect_result(check, expected, 1'b0, "load after the SC");
      finish_case(site, kinds, way_counts, "SC read");
    endtask

    // a dirty line read out by a snoop: SnpShared keeps it, SnpUnique takes it
    task snoop_case(bit unique_snoop, int unsigned set, int unsigned word);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = word_of(fresh_line(set), word);
      string what = unique_snoop ? "SnpUnique data read" : "SnpShared data read";
      err_site site;
      mkl1_phase p;
      mkl1_core_op op;
      longint unsigned from;
      p = phase(2);
      op = store(p, 5, addr);
      void'(add(p, 5, OpFence, '0));
      run();
      site = locate_word(addr, op.data);
      if (site == null) return;
      start_case(kinds, way_counts);
      flip_word(site, entry_t'(1) << next_bit());
      from = now();
      p = phase(2);
      peer_op(p, unique_snoop ? PeerWrite : PeerRead, addr ^ 8, 0, unique_snoop ? 8'h0f : 8'hff);
      run();
      expect_beat(L1DatSnoop, addr, from, op.data, 1'b0, what);
      if (!unique_snoop) expect_scrub(site, from, what, 200);
      finish_case(site, kinds, way_counts, what);
    endtask

    // a dirty line evicted by misses of other threads to its set
    task evict_case(int unsigned set, int unsigned word);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = word_of(fresh_line(set), word);
      err_site site;
      mkl1_phase p;
      mkl1_core_op op;
      longint unsigned from;
      p = phase(2);
      op = store(p, 6, addr);
      void'(add(p, 6, OpFence, '0));
      run();
      site = locate_word(addr, op.data);
      if (site == null) return;
      start_case(kinds, way_counts);
      flip_word(site, entry_t'(1) << next_bit());
      from = now();
      p = phase(2);
      for (int i = 0; i < 3 * ways; i++) void'(load(p, i % threads, fresh_line(set)));
      run();
      expect_beat(L1DatWrite, addr, from, op.data, 1'b0, "eviction read");
      finish_case(site, kinds, way_counts, "eviction read");
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      if (!settings.secded) begin
        test_error("this test needs a build with SECDED");
        return;
      end
      reg_write(ErrIrqEnableAddr, 32'h1f);
      if (core_reads) begin
        read_case(OpLoad, 3, 5, "load read");
        read_case(OpLoad, 4, 1, "load read, second word");
        read_case(OpLoad, 9, 6, "load read, check bit");
        read_case(OpLr, 5, 3, "LR read");
        amo_case(6, 2);
        sc_case(7, 4);
      end
      if (link_reads) begin
        snoop_case(1'b0, 8, 7);
        snoop_case(1'b1, 10, 1);
        evict_case(11, 3);
      end
      reg_write(ErrIrqEnableAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // STALE SCRUB (DR-2)
  // ---------------------------------------------------------------------------
  // A load corrects a word, and a store of another thread to the same word
  // drains while the scrub is owed. The store must be kept. The store
  // trails the load by a few cycles that change from round to round, and the
  // stored entry is watched every cycle to see which write came first.
  class err_scrub_race_test extends err_test;
    int unsigned rounds = 28;

    virtual task apb_program(mkl1_apb_access apb);
      int unsigned race_seen = 0;
      int unsigned scrub_first = 0;
      paddr_t filler = fresh_line(50);
      if (!settings.secded) begin
        test_error("this test needs a build with SECDED");
        return;
      end
      bring_in(2, filler);
      for (int unsigned r = 0; r < rounds; r++) begin
        paddr_t addr = fresh_line(20 + r % 8) | paddr_t'(8 * (1 + r % 7));
        mkl1_phase p;
        mkl1_core_op first;
        mkl1_core_op read;
        mkl1_core_op later;
        mkl1_core_op check;
        err_site site;
        word_t expected;
        entry_t entry;
        longint unsigned changed_at = 0;
        bit drain_first;
        bit partial = r % 2 == 0;
        int offset = int'(r / 2) - 8;  // cycles from the load's issue to the store's
        p = phase(2);
        first = store(p, 0, addr);
        void'(add(p, 0, OpFence, '0));
        run();
        site = locate_word(addr, first.data);
        if (site == null) continue;
        flip_word(site, entry_t'(1) << ((r * 11) % 72));
        p = phase(0);
        for (int i = 0; i < (offset < 0 ? -offset : 0); i++) void'(load(p, 1, filler | paddr_t'(8 * (i % 8))));
        read = load(p, 1, addr);
        for (int i = 0; i < (offset > 0 ? offset : 0); i++) void'(load(p, 2, filler | paddr_t'(8 * (i % 8))));
        later = partial ? store(p, 2, addr | 2, SizeHalf) : store(p, 2, addr);
        void'(add(p, 2, OpFence, '0));
        open_phases = phases.size();

        // watch the entry until it has settled
        entry = site.bad;
        while (current < phases.size() || now() < later.complete_cycle + 80) begin
          entry_t seen;
          mkl1_tb_backdoor_pkg::settle();
          seen = stored(site);
          if (seen !== entry && changed_at == 0) begin
            changed_at = now();
            drain_first = seen !== site.good;
          end
          entry = seen;
          wait_cycles(1);
        end
        expected = first.data;
        if (partial) expected[31:16] = later.data[31:16];
        else expected = later.data;
        // the load may come before or after the store, and the checker holds it to one of them
        if (!read.completed || read.error || (read.result !== first.data && read.result !== expected))
          test_error($sformatf("round %0d: %s returned %016h with error flag %0d, expected %016h or %016h", r,
                               read.image(), read.result, read.error, first.data, expected));
        if (entry[63:0] !== expected)
          test_error($sformatf("round %0d: word %012h holds %016h after the race, expected %016h", r, addr, entry[63:0],
                               expected));
        if (changed_at != 0 && read.completed && changed_at >= read.complete_cycle - 1) begin
          if (drain_first) race_seen++;
          else scrub_first++;
        end

        // a read of the settled word finds no error
        read_counts();
        begin
          logic [31:0] corrected = kind_count[1];
          p = phase(2);
          check = load(p, 3, addr);
          run();
          wait_cycles(8);
          read_counts();
          expect_result(check, expected, 1'b0, $sformatf("round %0d check load", r));
          if (kind_count[1] != corrected)
            test_error($sformatf("round %0d: the settled word %012h still has an error", r, addr));
        end
      end
      $display("test: %0d of %0d rounds drained the store between the corrected read and the scrub, %0d scrubbed first",
               race_seen, rounds, scrub_first);
      if (race_seen == 0) test_error("no round put the drain between the corrected read and the scrub write");
      if (scrub_first == 0) test_error("no round scrubbed the word before the drain");
      reg_write(ErrStatusAddr, 32'h1f);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // DOUBLE-BIT DATA ERRORS
  // ---------------------------------------------------------------------------
  // A load, an LR, an AMO and an SC complete with the error flag and write
  // nothing; snoop and eviction data carry poison for the word alone. Each
  // read is logged as uncorrectable and raises the interrupt.
  class err_uncorrectable_test extends err_test;
    bit core_reads = 1'b1;
    bit link_reads = 1'b1;

    task start_case(output logic [31:0] kinds[8], output logic [31:0] way_counts[8]);
      read_counts();
      kinds = kind_count;
      way_counts = way_count;
    endtask

    task finish_case(err_site site, logic [31:0] kinds[8], logic [31:0] way_counts[8], string what,
                     int unsigned errors = 1);
      wait_cycles(8);
      expect_counted(2, site.way, kinds, way_counts, what, errors);
      expect_status_bit(1, what);
      expect_log(2, site.set, site.way, int'(site.addr[5:3]), site.addr, 1'b1, what);
      clear_status(what);
    endtask

    task plant(err_site site, int unsigned first_bit, int unsigned second_bit);
      flip_word(site, (entry_t'(1) << first_bit) | (entry_t'(1) << second_bit));
      poison_in_checker(site.addr);
    endtask

    // load, LR or AMO on a clean line, then a load that finds the error again
    task read_case(op_e kind, int unsigned set, int unsigned word, int unsigned first_bit, int unsigned second_bit,
                   string what);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = fresh_line(set) | paddr_t'(8 * word);
      err_site site;
      mkl1_phase p;
      mkl1_core_op op;
      mkl1_core_op again;
      bring_in(0, addr & ~paddr_t'(63));
      site = locate_word(addr, initial_word(addr));
      if (site == null) return;
      start_case(kinds, way_counts);
      plant(site, first_bit, second_bit);
      p = phase(2);
      op = add(p, 1, kind, addr, SizeDouble, 1'b0, AmoAdd);
      run();
      p = phase(2);
      again = load(p, 2, addr);
      run();
      expect_result(op, '0, 1'b1, what);
      expect_result(again, '0, 1'b1, {what, ", second read"});
      finish_case(site, kinds, way_counts, what, 2);
    endtask

    task sc_case(int unsigned set, int unsigned word);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = fresh_line(set) | paddr_t'(8 * word);
      err_site site;
      mkl1_phase p;
      mkl1_core_op sc;
      mkl1_core_op again;
      bring_in(3, addr & ~paddr_t'(63));
      site = locate_word(addr, initial_word(addr));
      if (site == null) return;
      start_case(kinds, way_counts);
      p = phase(2);
      void'(add(p, 3, OpLr, addr, SizeWord));
      run();
      plant(site, 7, 45);
      p = phase(0);
      sc = add(p, 3, OpSc, addr, SizeWord);
      run();
      p = phase(2);
      again = load(p, 4, addr);
      run();
      expect_result(sc, '0, 1'b1, "SC read");
      expect_result(again, '0, 1'b1, "load after the SC");
      finish_case(site, kinds, way_counts, "SC read", 2);
    endtask

    task link_case(bit evict, int unsigned set, int unsigned word);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = fresh_line(set) | paddr_t'(8 * word);
      string what = evict ? "eviction read" : "snoop data read";
      err_site site;
      mkl1_phase p;
      mkl1_core_op op;
      longint unsigned from;
      p = phase(2);
      op = store(p, 5, addr);
      void'(add(p, 5, OpFence, '0));
      run();
      site = locate_word(addr, op.data);
      if (site == null) return;
      start_case(kinds, way_counts);
      plant(site, 2, 69);
      from = now();
      p = phase(2);
      if (evict) for (int i = 0; i < 3 * ways; i++) void'(load(p, i % threads, fresh_line(set)));
      else peer_op(p, PeerRead, addr ^ 8);
      run();
      expect_beat(evict ? L1DatWrite : L1DatSnoop, addr, from, '0, 1'b1, what);
      expect_beat(evict ? L1DatWrite : L1DatSnoop, addr ^ 8, from, initial_word(addr ^ 8), 1'b0,
                  {what, ", the next word"}, 1'b0);
      finish_case(site, kinds, way_counts, what);
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      if (!settings.secded) begin
        test_error("this test needs a build with SECDED");
        return;
      end
      reg_write(ErrIrqEnableAddr, 32'h02);
      if (core_reads) begin
        read_case(OpLoad, 3, 5, 1, 2, "load read");
        read_case(OpLoad, 4, 2, 30, 70, "load read, a check bit");
        read_case(OpLr, 5, 6, 63, 64, "LR read");
        read_case(OpAmo, 6, 1, 10, 11, "AMO read");
        sc_case(7, 3);
      end
      if (link_reads) begin
        link_case(1'b0, 8, 5);
        link_case(1'b1, 9, 2);
      end
      reg_write(ErrIrqEnableAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // TAG PARITY
  // ---------------------------------------------------------------------------
  // A clean line (a tag bit, then the parity bit), a dirty line, and a clean
  // and a dirty line found by a snoop. The lookup of another line of the set
  // finds the error. A clean line is fetched again, a dirty line is lost and
  // a snoop to it gets SnpResp I without data. In the minimal build the lines
  // act the same and nothing is reported.
  class err_tag_parity_test extends err_test;
    task start_case(output logic [31:0] kinds[8], output logic [31:0] way_counts[8]);
      if (settings.secded) read_counts();
      kinds = kind_count;
      way_counts = way_count;
    endtask

    task finish_case(int unsigned kind, int unsigned status_bit, paddr_t addr, int way, entry_t bad_tag,
                     logic [31:0] kinds[8], logic [31:0] way_counts[8], string what);
      logic [47:0] logged_line;
      wait_cycles(8);
      if (!settings.secded) begin
        expect_reg(ErrStatusAddr, 32'h0, {what, ": ERR_STATUS in the minimal build"});
        expect_reg(ErrLogInfoAddr, 32'h0, {what, ": ERR_LOG_INFO in the minimal build"});
        expect_reg(ErrCountAddr + 12'(4 * kind), 32'h0, {what, ": ERR_COUNT in the minimal build"});
        expect_reg(ErrWayCountAddr + 12'(4 * way), 32'h0, {what, ": ERR_WAY_COUNT in the minimal build"});
        mkl1_tb_backdoor_pkg::settle();
        if (irq()) test_error($sformatf("%s: irq_o high in the minimal build", what));
        return;
      end
      expect_counted(kind, way, kinds, way_counts, what);
      expect_status_bit(status_bit, what);
      logged_line = tag_line(bad_tag, set_of(addr));
      expect_log(kind, set_of(addr), way, 0, logged_line, 1'b0, what);
      clear_status(what);
    endtask

    // a clean or dirty line, found by a hit of another line of its set
    task line_case(bit dirty, int unsigned set, int unsigned bit_index, string what);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = fresh_line(set);
      paddr_t other = fresh_line(set);
      mkl1_phase p;
      mkl1_core_op op;
      mkl1_core_op again;
      int way;
      entry_t good;
      longint unsigned from;
      mkl1_link_msg answer;
      bring_in(0, other);
      bring_in(1, addr, dirty);
      start_case(kinds, way_counts);
      flip_tag(addr, bit_index, way, good);
      if (way < 0) return;
      if (dirty) ref_checker.l1_line_dropped(line_of(addr), MesiM, now());
      from = now();
      p = phase(2);
      void'(load(p, 2, other | 8));
      run();
      p = phase(2);
      if (dirty) peer_op(p, PeerRead, addr);
      again = load(p, 3, addr | 16);
      run();
      if (!again.completed || again.error) test_error($sformatf("%s: the load after the error did not complete cleanly", what));
      if (ports.reads_of(line_of(addr), from) == 0)
        test_error($sformatf("%s: line %011h was not read again after its tag error", what, line_of(addr)));
      if (dirty) begin
        answer = links.answer_of(addr, from);
        if (answer == null) test_error($sformatf("%s: no snoop answer for the lost line", what));
        else if (answer.l1_rsp.data_follows || answer.l1_rsp.final_state != MesiI)
          test_error($sformatf("%s: the snoop of the lost line got final state %s with data %0d, expected I without data",
                               what, answer.l1_rsp.final_state.name(), answer.l1_rsp.data_follows));
      end
      finish_case(dirty ? 4 : 3, dirty ? 1 : 2, addr, way, good ^ (entry_t'(1) << bit_index), kinds, way_counts, what);
    endtask

    // a clean or dirty line whose error a SnpUnique lookup finds
    task snoop_case(bit dirty, int unsigned set, int unsigned bit_index, string what);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = fresh_line(set);
      mkl1_phase p;
      int way;
      entry_t good;
      longint unsigned from;
      mkl1_link_msg answer;
      bring_in(4, addr, dirty);
      start_case(kinds, way_counts);
      flip_tag(addr, bit_index, way, good);
      if (way < 0) return;
      if (dirty) ref_checker.l1_line_dropped(line_of(addr), MesiM, now());
      from = now();
      p = phase(2);
      peer_op(p, PeerWrite, addr | 8);
      run();
      answer = links.answer_of(addr, from);
      if (answer == null) test_error($sformatf("%s: no snoop answer for the line", what));
      else if (answer.l1_rsp.data_follows || answer.l1_rsp.final_state != MesiI)
        test_error($sformatf("%s: answer with final state %s and data %0d, expected I without data", what,
                             answer.l1_rsp.final_state.name(), answer.l1_rsp.data_follows));
      finish_case(dirty ? 4 : 3, dirty ? 1 : 2, addr, way, good ^ (entry_t'(1) << bit_index), kinds, way_counts,
                  what);
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      if (!backdoor_ready()) return;
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h1f);
      else begin
        bit error;
        apb.write_bytes(ErrIrqEnableAddr, 32'h1f, 4'hf, error);
        expect_reg(ErrIrqEnableAddr, 32'h0, "ERR_IRQ_ENABLE after a write in the minimal build");
      end
      line_case(1'b0, 12, 5, "clean line, tag bit");
      line_case(1'b0, 13, tag_bits, "clean line, parity bit");
      line_case(1'b1, 14, 20, "dirty line");
      snoop_case(1'b0, 15, 3, "snoop lookup");
      snoop_case(1'b1, 16, 9, "snoop lookup, dirty line");
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // TAG PARITY UNDER AN UPGRADE
  // ---------------------------------------------------------------------------
  // A store upgrades a shared line with CleanUnique, and the line's tag is
  // hit while the Comp is still away (SM_A). The tag must be rewritten from
  // the MSHR's address, the line keep its way, and the upgrade complete
  // without another read of the line.
  class err_tag_upgrade_test extends err_test;
    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 150;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] kinds[8], way_counts[8];
      paddr_t addr = fresh_line(30);
      paddr_t other = fresh_line(30);
      mkl1_phase p;
      mkl1_core_op upgrade;
      mkl1_core_op check;
      int way;
      entry_t good;
      longint unsigned from;
      if (!backdoor_ready()) return;
      if (settings.secded) begin
        reg_write(ErrIrqEnableAddr, 32'h1f);
        read_counts();
      end
      kinds = kind_count;
      way_counts = way_count;

      // the line in S here, with the peer holding it too
      p = phase(2);
      peer_op(p, PeerRead, addr);
      run();
      bring_in(0, other);
      bring_in(0, addr);

      // the upgrade, and the tag error while it waits for its Comp
      from = now();
      p = phase(2);
      upgrade = store(p, 1, addr | 16);
      open_phases = phases.size();
      while (ports.sent(ReqCleanUnique, line_of(addr), from) == 0 && now() < from + 400) wait_cycles(1);
      if (ports.sent(ReqCleanUnique, line_of(addr), from) == 0) begin
        test_error("the store sent no CleanUnique, so the line was not in S");
        return;
      end
      flip_tag(addr, 9, way, good);
      if (way < 0) return;
      from = now();
      p = phase(0);
      void'(load(p, 2, other | 8));
      run();
      wait_cycles(4);
      mkl1_tb_backdoor_pkg::settle();
      if (mkl1_tb_backdoor_pkg::tag_peek(way, set_of(addr)) !== good)
        test_error($sformatf("the tag of way %0d was not rewritten from the MSHR: entry %010h, expected %010h", way,
                             mkl1_tb_backdoor_pkg::tag_peek(way, set_of(addr)), good));

      // the upgrade completes and the store is seen without another read
      p = phase(2);
      void'(add(p, 1, OpFence, '0));
      run();
      p = phase(2);
      check = load(p, 3, addr | 16);
      run();
      expect_result(check, upgrade.data, 1'b0, "load after the upgrade");
      if (ports.reads_of(line_of(addr), from) != 0)
        test_error($sformatf("line %011h was read again after the tag error under its upgrade", line_of(addr)));
      if (settings.secded) begin
        wait_cycles(8);
        expect_counted(3, way, kinds, way_counts, "tag error under an upgrade");
        expect_status_bit(2, "tag error under an upgrade");
        expect_log(3, set_of(addr), way, 0, tag_line(good ^ (entry_t'(1) << 9), set_of(addr)), 1'b0,
                   "tag error under an upgrade");
        clear_status("tag error under an upgrade");
        reg_write(ErrIrqEnableAddr, 32'h0);
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // WAY RETIREMENT
  // ---------------------------------------------------------------------------
  // Dirty and clean lines are placed in way 6 through the partition masks.
  // Single-bit errors are planted in clean lines of the way and read while
  // every thread runs loads and stores on other lines and the peer reads and
  // writes them. The read that reaches the threshold retires the way: it
  // leaves WAY_ENABLE, its dirty lines are written back, busy falls and the
  // way retired bit and the interrupt are seen. Misses then never touch the
  // way until it is enabled again.
  class err_retire_test extends err_test;
    int unsigned target = 6;
    int unsigned threshold = 4;
    paddr_t dirty_lines[$];
    paddr_t error_words[$];
    bit go;

    virtual function void configure(mkl1_tb_config settings);
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    function void snapshot(ref entry_t tags[$]);
      tags.delete();
      for (int s = 0; s < sets; s++) tags.push_back(mkl1_tb_backdoor_pkg::tag_peek(target, s));
    endfunction

    function int unsigned tags_changed(entry_t earlier[$]);
      int unsigned changed = 0;
      for (int s = 0; s < sets; s++) if (mkl1_tb_backdoor_pkg::tag_peek(target, s) !== earlier[s]) changed++;
      return changed;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      mkl1_phase p;
      err_site sites[$];
      paddr_t pool[$];
      entry_t tags[$];
      logic [31:0] status;
      logic [31:0] info;
      longint unsigned planted_at;
      longint unsigned disabled_at = 0;
      longint unsigned done_at = 0;
      longint unsigned completes_before[MaxThreads];
      if (!settings.secded || !settings.partition) begin
        test_error("this test needs a build with SECDED and partitioning");
        return;
      end
      if (!backdoor_ready()) return;

      // threshold with a strobe on its low byte only, interrupt on retirement
      begin
        bit error;
        apb.write_bytes(ErrRetireAddr, 32'h0000_1200 | threshold, 4'b0001, error);
        expect_reg(ErrRetireAddr, threshold, "ERR_RETIRE_THRESHOLD after a low-byte write");
      end
      reg_write(ErrIrqEnableAddr, 32'h10);

      // dirty lines in sets 16 to 39 and clean ones in 40 to 45, all in the way
      all_masks(8'(1 << target));
      p = phase(2);
      for (int i = 0; i < 24; i++) begin
        paddr_t line = fresh_line(16 + i);
        dirty_lines.push_back(line);
        void'(store(p, i % threads, line | paddr_t'(8 * (i % 8))));
      end
      for (int i = 0; i < threshold + 2; i++) begin
        paddr_t word = fresh_line(40 + i) | paddr_t'(8 * (1 + i % 7));
        error_words.push_back(word);
        void'(load(p, i % threads, word));
      end
      fence_all(p);
      run();
      all_masks(8'hff);
      foreach (error_words[i]) begin
        err_site site = locate_word(error_words[i], initial_word(error_words[i]));
        if (site == null) return;
        if (site.way != target) test_error($sformatf("line of %012h sits in way %0d, not in way %0d", error_words[i], site.way, target));
        sites.push_back(site);
      end

      // traffic on other lines of sets 0 to 7, with the errors read by thread 7
      for (int l = 0; l < 16; l++) pool.push_back(fresh_line(l % 8) | paddr_t'(8 * (l % 8)));
      p = phase(2);
      for (int t = 0; t < threads; t++)
      for (int i = 0; i < 300; i++) begin
        if (t == threads - 1 && i % 12 == 6 && i / 12 < threshold) void'(load(p, t, error_words[i/12]));
        else void'(random_access(p, t, pool, 2));
      end
      for (int i = 0; i < 80; i++) begin
        paddr_t addr = i % 4 == 0 ? dirty_lines[i % dirty_lines.size()] | 8 : pool[i % pool.size()];
        peer_op(p, i % 3 == 0 ? PeerWrite : PeerRead, addr, 40 * i, 8'hff);
      end
      for (int i = 0; i < threshold; i++) flip_word(sites[i], entry_t'(1) << (3 + 17 * i));
      planted_at = now();
      open_phases = phases.size();

      // the retirement under traffic
      while (disabled_at == 0 && now() < planted_at + 20000) begin
        reg_read(WayEnableAddr, status);
        if (!status[target]) begin
          disabled_at = now();
          foreach (completes_before[t]) completes_before[t] = ports.completes[t];
        end
      end
      if (disabled_at == 0) begin
        test_error($sformatf("way %0d never left WAY_ENABLE after %0d errors in it", target, threshold));
        return;
      end
      do reg_read(WayStatusAddr, status); while (status[0] && now() < disabled_at + 20000);
      done_at = now();
      $display("test: way %0d left WAY_ENABLE at %0d and its retirement finished at %0d, %0d snoops answered meanwhile",
               target, disabled_at, done_at, links.answers_between(disabled_at, done_at));
      if (status[0] || status[1] || !status[8+target])
        test_error($sformatf("WAY_STATUS reads %08h after the retirement", status));
      for (int t = 0; t < threads; t++)
      if (ports.completes[t] == completes_before[t] && current < phases.size())
        test_error($sformatf("thread %0d completed nothing while way %0d was retired", t, target));
      if (links.answers_between(disabled_at, done_at) == 0 && current < phases.size())
        test_error("no snoop was answered while the way was retired, so the snoop service was not seen");
      reg_read(ErrStatusAddr, status);
      if (!status[4] || !status[0]) test_error($sformatf("ERR_STATUS reads %08h after the retirement", status));
      mkl1_tb_backdoor_pkg::settle();
      if (!irq()) test_error("irq_o low with the way retired bit enabled");
      read_counts();
      if (way_count[target] != threshold || kind_count[1] != threshold)
        test_error($sformatf("after the retirement ERR_WAY_COUNT[%0d] reads %0d and ERR_COUNT[1] %0d, expected %0d",
                             target, way_count[target], kind_count[1], threshold));
      reg_read(ErrLogInfoAddr, info);
      if (!info[0] || info[3:1] != 3'd1 || info[12:10] != 3'(target))
        test_error($sformatf("ERR_LOG_INFO reads %08h after the retirement, expected the first corrected error in way %0d",
                             info, target));
      run();

      // every dirty line left the way with its data
      foreach (dirty_lines[i]) begin
        line_addr_t line = line_of(dirty_lines[i]);
        if (ports.sent(ReqWriteBack, line, planted_at) == 0 && links.answer_of(dirty_lines[i], planted_at) == null)
          test_error($sformatf("dirty line %011h of the retired way was neither written back nor given to a snoop", line));
      end

      // Misses never allocate in the retired way, even where it is the only
      // invalid way of a full set and the masks name it alone.
      mkl1_tb_backdoor_pkg::settle();
      snapshot(tags);
      all_masks(8'(1 << target));
      p = phase(2);
      for (int t = 0; t < threads; t++) for (int i = 0; i < 12; i++) void'(load(p, t, fresh_line(48 + t)));
      run();
      mkl1_tb_backdoor_pkg::settle();
      if (tags_changed(tags) != 0)
        test_error($sformatf("%0d tags of the retired way %0d changed under misses", tags_changed(tags), target));

      // until the way is enabled again
      expect_way_change(target, 1'b0);
      p = phase(2);
      for (int t = 0; t < threads; t++) for (int i = 0; i < 2; i++) void'(load(p, t, fresh_line(48 + t)));
      run();
      all_masks(8'hff);
      mkl1_tb_backdoor_pkg::settle();
      if (tags_changed(tags) < threads)
        test_error($sformatf("%0d sets allocated in way %0d after it was enabled again with the masks naming it alone, expected %0d",
                             tags_changed(tags), target, threads));
      reg_write(ErrStatusAddr, 32'h1f);
      reg_write(ErrIrqEnableAddr, 32'h0);
      reg_write(ErrRetireAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ERROR REGISTERS
  // ---------------------------------------------------------------------------
  // Partial writes with PSTRB, the log keeping its first error until
  // ERR_STATUS is written, the next error logged after that, and the
  // interrupt masked and cleared. In the minimal build every error register
  // reads zero whatever is written.
  class err_registers_test extends err_test;
    task strobe_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
      bit error;
      longint unsigned start = now();
      bus.write_bytes(addr, data, strobe, error);
      if (error) test_error($sformatf("write of %08h to %03h with strobes %b answered with PSLVERR", data, addr, strobe));
      check_wait_states(addr, start);
    endtask

    task error_at(int unsigned t, int unsigned set, int unsigned word, output err_site site);
      paddr_t addr = fresh_line(set) | paddr_t'(8 * word);
      mkl1_phase p;
      bring_in(t, addr & ~paddr_t'(63));
      site = locate_word(addr, initial_word(addr));
      if (site == null) return;
      flip_word(site, entry_t'(1) << (5 + 9 * word));
      p = phase(2);
      void'(load(p, (t + 1) % threads, addr));
      run();
      wait_cycles(8);
    endtask

    task minimal_program();
      logic [11:0] writable[3] = '{ErrIrqEnableAddr, ErrRetireAddr, ErrStatusAddr};
      foreach (writable[i]) begin
        strobe_write(writable[i], 32'hffff_ffff, 4'hf);
        strobe_write(writable[i], 32'h0000_00ff, 4'h1);
        expect_reg(writable[i], 32'h0, "an error register in the minimal build");
      end
      mkl1_tb_backdoor_pkg::settle();
      if (irq()) test_error("irq_o high in the minimal build");
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      err_site first;
      err_site second;
      err_site third;
      logic [31:0] status;

      // byte strobes on plain read-write registers
      strobe_write(MaintAddrLoAddr, 32'h1234_5640, 4'hf);
      strobe_write(MaintAddrLoAddr, 32'hab00_00c0, 4'b1000);
      expect_reg(MaintAddrLoAddr, 32'hab34_5640, "MAINT_ADDR_LO after a write of byte 3");
      strobe_write(MaintAddrLoAddr, 32'h00cd_0000, 4'b0100);
      expect_reg(MaintAddrLoAddr, 32'habcd_5640, "MAINT_ADDR_LO after a write of byte 2");
      strobe_write(MaintAddrLoAddr, 32'hffff_ffff, 4'b0000);
      expect_reg(MaintAddrLoAddr, 32'habcd_5640, "MAINT_ADDR_LO after a write with no strobe");
      strobe_write(MaintAddrHiAddr, 32'h0000_beef, 4'b0011);
      strobe_write(MaintAddrHiAddr, 32'h0000_12cd, 4'b0001);
      expect_reg(MaintAddrHiAddr, 32'h0000_becd, "MAINT_ADDR_HI after a write of byte 0");
      strobe_write(MaintAddrLoAddr, 32'h0, 4'hf);
      strobe_write(MaintAddrHiAddr, 32'h0, 4'hf);
      if (!settings.secded) begin
        minimal_program();
        return;
      end
      strobe_write(ErrRetireAddr, 32'h0000_a5c3, 4'b0010);
      expect_reg(ErrRetireAddr, 32'h0000_a500, "ERR_RETIRE_THRESHOLD after a write of byte 1");
      strobe_write(ErrRetireAddr, 32'hffff_00c3, 4'b1101);
      expect_reg(ErrRetireAddr, 32'h0000_a5c3, "ERR_RETIRE_THRESHOLD after a write of bytes 0, 2 and 3");
      strobe_write(ErrRetireAddr, 32'h0, 4'b0011);
      expect_reg(ErrRetireAddr, 32'h0, "ERR_RETIRE_THRESHOLD cleared");
      strobe_write(ErrIrqEnableAddr, 32'h1f, 4'b1110);
      expect_reg(ErrIrqEnableAddr, 32'h0, "ERR_IRQ_ENABLE after a write that leaves out byte 0");

      // first error: logged, status and interrupt
      strobe_write(ErrIrqEnableAddr, 32'h01, 4'b0001);
      expect_reg(ErrIrqEnableAddr, 32'h01, "ERR_IRQ_ENABLE after a write of byte 0");
      error_at(0, 33, 3, first);
      if (first == null) return;
      expect_status_bit(0, "first error");
      expect_log(1, first.set, first.way, 3, first.addr, 1'b1, "first error");

      // a second error leaves the log alone
      error_at(2, 34, 5, second);
      if (second == null) return;
      expect_log(1, first.set, first.way, 3, first.addr, 1'b1, "log after a second error");
      read_counts();
      if (kind_count[1] != 2) test_error($sformatf("ERR_COUNT[1] reads %0d after two corrected errors", kind_count[1]));

      // mask and unmask the interrupt
      strobe_write(ErrIrqEnableAddr, 32'h0, 4'b0001);
      wait_cycles(2);
      mkl1_tb_backdoor_pkg::settle();
      if (irq()) test_error("irq_o high with its enable cleared");
      strobe_write(ErrIrqEnableAddr, 32'h1, 4'hf);
      wait_cycles(2);
      mkl1_tb_backdoor_pkg::settle();
      if (!irq()) test_error("irq_o low after its enable was set again");

      // a write of ERR_STATUS without the strobe of byte 0 clears nothing
      strobe_write(ErrStatusAddr, 32'hffff_ffff, 4'b1110);
      reg_read(ErrStatusAddr, status);
      if (!status[0]) test_error($sformatf("ERR_STATUS reads %08h after a write that left out byte 0", status));
      expect_log(1, first.set, first.way, 3, first.addr, 1'b1, "log after a write of ERR_STATUS that left out byte 0");

      // a one in another bit frees the log, and the next error is logged
      strobe_write(ErrStatusAddr, 32'h0000_0002, 4'b0001);
      reg_read(ErrStatusAddr, status);
      if (!status[0]) test_error($sformatf("ERR_STATUS reads %08h after writing one to bit 1 only", status));
      reg_read(ErrLogInfoAddr, status);
      if (status[0]) test_error("ERR_LOG_INFO still valid after a write of ERR_STATUS with a one in byte 0");
      error_at(4, 35, 6, third);
      if (third == null) return;
      expect_log(1, third.set, third.way, 6, third.addr, 1'b1, "log after it was freed");
      clear_status("end");
      strobe_write(ErrIrqEnableAddr, 32'h0, 4'hf);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // POISONED WORDS READ FROM THE ARRAY
  // ---------------------------------------------------------------------------
  // Every word of every fill carries poison. Once the lines are in, loads
  // of every word hit in the array, and a byte store merged into one word of
  // each line must leave it poisoned. Every such load must complete with the
  // error flag. The peer reads half of the lines first, so that those are
  // shared here and their stores drain after an upgrade.
  class err_poison_hit_test extends err_test;
    int unsigned lines = 24;

    virtual function void configure(mkl1_tb_config settings);
      settings.poison_pct = 100;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      mkl1_phase p;
      paddr_t bases[$];
      mkl1_core_op reads[$];
      int unsigned clean = 0;
      for (int l = 0; l < lines; l++) bases.push_back(fresh_line(l * 5));
      p = phase(2);
      for (int l = 0; l < lines; l += 2) peer_op(p, PeerRead, bases[l], 0);
      run();
      p = phase(2);
      foreach (bases[l]) void'(load(p, l % threads, bases[l]));
      run();

      // hits on every word
      p = phase(2);
      foreach (bases[l]) for (int w = 0; w < WordsPerLine; w++) reads.push_back(load(p, (l + w) % threads, bases[l] | paddr_t'(8 * w)));
      run();

      // a byte merged into word 3, then read again
      p = phase(2);
      foreach (bases[l]) begin
        void'(store_mask(p, l % threads, bases[l] | 24, 8'h04));
        void'(add(p, l % threads, OpFence, '0));
      end
      run();
      p = phase(2);
      foreach (bases[l]) reads.push_back(load(p, (l + 3) % threads, bases[l] | 24));
      run();
      foreach (reads[i]) begin
        if (reads[i].completed && reads[i].error) continue;
        clean++;
        if (clean <= 8)
          test_error($sformatf("%s of a poisoned word completed without the error flag, data %016h", reads[i].image(),
                               reads[i].result));
      end
      $display("test: %0d of %0d loads of poisoned words completed without the error flag", clean, reads.size());
      if (settings.secded) reg_write(ErrStatusAddr, 32'h1f);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // EVERY ERROR OF ONE AND TWO BITS
  // ---------------------------------------------------------------------------
  // Every double-bit error of the 72 bits of one stored word is planted in
  // turn and read by a load, which must complete with the error flag. The
  // entry is put back between reads. Then every single-bit error must read
  // as the good value and be scrubbed. The counts must match exactly.
  class err_code_sweep_test extends err_test;
    virtual task apb_program(mkl1_apb_access apb);
      paddr_t addr = fresh_line(44) | 40;
      err_site site;
      entry_t good;
      mkl1_phase p;
      mkl1_core_op op;
      int unsigned width;
      int unsigned missed = 0;
      int unsigned wrong = 0;
      logic [31:0] kinds[8];
      if (!settings.secded) begin
        test_error("this test needs a build with SECDED");
        return;
      end
      bring_in(0, addr & ~paddr_t'(63));
      site = locate_word(addr, initial_word(addr));
      if (site == null) return;
      width = mkl1_tb_backdoor_pkg::data_banks[site.group*16+site.bank].width;
      read_counts();
      kinds = kind_count;
      poison_in_checker(addr);

      // double-bit errors
      for (int unsigned first = 0; first < width; first++)
      for (int unsigned second = first + 1; second < width; second++) begin
        flip_word(site, (entry_t'(1) << first) | (entry_t'(1) << second));
        good = site.good;
        p = phase(0);
        op = load(p, 1 + (first + second) % (threads - 1), addr);
        run();
        if (!op.completed || !op.error) begin
          missed++;
          if (missed <= 8)
            test_error($sformatf("bits %0d and %0d of word %012h flipped, the load completed without the error flag, data %016h",
                                 first, second, addr, op.result));
        end
        mkl1_tb_backdoor_pkg::settle();
        mkl1_tb_backdoor_pkg::data_poke(site.group, site.bank, site.index, good);
      end

      // single-bit errors
      for (int unsigned flipped = 0; flipped < width; flipped++) begin
        flip_word(site, entry_t'(1) << flipped);
        p = phase(0);
        op = load(p, 1 + flipped % (threads - 1), addr);
        run();
        if (!op.completed || op.error || op.result !== initial_word(addr)) begin
          wrong++;
          if (wrong <= 8)
            test_error($sformatf("bit %0d of word %012h flipped, the load completed with error flag %0d and data %016h",
                                 flipped, addr, op.error, op.result));
        end
        expect_scrub(site, op.complete_cycle, $sformatf("bit %0d", flipped));
      end
      wait_cycles(8);
      read_counts();
      $display("test: %0d double-bit errors read without the error flag, %0d single-bit errors read wrong", missed,
               wrong);
      if (kind_count[2] != kinds[2] + width * (width - 1) / 2 || kind_count[1] != kinds[1] + width)
        test_error($sformatf("ERR_COUNT[1] and [2] grew by %0d and %0d, expected %0d and %0d", kind_count[1] - kinds[1],
                             kind_count[2] - kinds[2], width, width * (width - 1) / 2));
      reg_write(ErrStatusAddr, 32'h1f);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // RANDOM SINGLE-BIT ERRORS
  // ---------------------------------------------------------------------------
  // Random traffic of every kind from every thread, with peer traffic, while
  // single-bit errors are planted in random words and ways of the busy sets.
  // No read may show them: the reference checker sees every value, no
  // request may get the error flag, and nothing is counted as uncorrectable.
  // With double_pct, that share of the errors are double-bit ones, and the
  // checker takes the word that the way's tag names as poisoned. The peer
  // reads and writes in both.
  class err_random_test extends err_test;
    int unsigned chunks = 6;
    int unsigned length = 40;
    int unsigned double_pct = 0;

    // The entry of a word of a way, from the layout the first located word showed
    function void site_of(int unsigned set, int unsigned way, int unsigned word, err_site site);
      int unsigned row = word >> 1;
      site.group = word & 1;
      site.index = layout_row_major ? row * sets + set : set * 4 + row;
      site.bank = (row + way) % ways;
      site.way = way;
      site.set = set;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      paddr_t pool[$];
      err_site planted[$];
      int unsigned plants = 0;
      int unsigned doubles = 0;
      paddr_t probe = fresh_line(63) | 8;
      if (!settings.secded) begin
        test_error("this test needs a build with SECDED");
        return;
      end
      bring_in(0, probe & ~paddr_t'(63));
      if (locate_word(probe, initial_word(probe)) == null || !layout_known) return;
      for (int l = 0; l < 20; l++) begin
        paddr_t line = fresh_line(l % 5 * 3);
        for (int w = 0; w < WordsPerLine; w += 2) pool.push_back(line | paddr_t'(8 * (w + l % 2)));
      end
      for (int c = 0; c < chunks; c++) begin
        mkl1_phase p = phase(10);
        for (int t = 0; t < threads; t++) for (int i = 0; i < length; i++) void'(random_access(p, t, pool, 1));
        for (int i = 0; i < length / 4; i++) begin
          paddr_t addr = pool[$urandom_range(pool.size() - 1, 0)];
          bit peer_write = $urandom_range(1, 0);
          peer_op(p, peer_write ? PeerWrite : PeerRead, addr, $urandom_range(length * 6, 0),
                  $urandom_range(1, 0) ? 8'hff : 8'h0f);
        end
        open_phases = phases.size();
        while (current < phases.size()) begin
          err_site site = new();
          bit busy = 1'b0;
          wait_cycles($urandom_range(12, 4));
          mkl1_tb_backdoor_pkg::settle();
          site_of(($urandom_range(4, 0) * 3) % sets, $urandom_range(ways - 1, 0), $urandom_range(7, 0), site);
          foreach (planted[i])
          if (planted[i].group == site.group && planted[i].bank == site.bank && planted[i].index == site.index &&
              stored(planted[i]) === planted[i].bad)
            busy = 1'b1;
          if (busy) continue;

          // A word that is already uncorrectable gets no further bits, which
          // would take it past what the code can detect.
          begin
            int unsigned word = site.group + 2 * ((layout_row_major ? site.index / sets : site.index % 4));
            site.addr = paddr_t'(tag_line(mkl1_tb_backdoor_pkg::tag_peek(site.way, site.set), site.set)) |
                paddr_t'(8 * word);
          end
          if (ref_checker.words.exists(site.addr) && ref_checker.words[site.addr].poisoned) continue;
          if ($urandom_range(99, 0) < double_pct) begin
            int unsigned first_bit = $urandom_range(71, 0);
            poison_in_checker(site.addr);
            flip_word(site, (entry_t'(1) << first_bit) | (entry_t'(1) << ((first_bit + $urandom_range(70, 1)) % 72)));
            doubles++;
          end else begin
            flip_word(site, entry_t'(1) << $urandom_range(71, 0));
          end
          if ($test$plusargs("err_trace"))
            $display("[cycle %0d] test: planted %018h over %018h in group %0d bank %0d entry %0d (set %0d way %0d)", now(),
                     site.bad, site.good, site.group, site.bank, site.index, site.set, site.way);
          planted.push_back(site);
          plants++;
        end
      end
      wait_cycles(8);
      read_counts();
      $display("test: %0d errors planted, %0d of them double-bit; %0d reads corrected one and %0d found one uncorrectable",
               plants, doubles, kind_count[1], kind_count[2]);
      if (doubles == 0 && kind_count[2] != 0)
        test_error($sformatf("ERR_COUNT[2] reads %0d with only single-bit errors planted", kind_count[2]));
      if (doubles != 0 && kind_count[2] == 0) test_error("no double-bit error was read, so none was checked");
      if (kind_count[1] == 0) test_error("no planted error was read, so nothing was checked");
      reg_write(ErrStatusAddr, 32'h1f);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // REFUSED RETIREMENT
  // ---------------------------------------------------------------------------
  // Way 6 reaches its threshold while a disable of way 1 is busy, while a
  // whole-cache clean is busy, while its own disable is busy, and as the last
  // enabled way. Each retirement must be refused: the refused bit is set,
  // the way keeps its state, the way retired bit stays clear, and nothing
  // retires the way later, also when its count goes past the threshold.
  // Every thread keeps completing requests meanwhile. A way whose disable
  // has finished holds no line, so an error can be found in a disabled way
  // only while its own disable is still busy.
  class err_retire_refused_test extends err_test;
    int unsigned target = 6;
    int unsigned other = 1;
    int unsigned reader;
    paddr_t pool[$];
    int unsigned refusals;
    logic [31:0] threshold;

    // Lines brought into one way through the partition masks
    task place(paddr_t lines[$], int unsigned way, bit dirty);
      mkl1_phase p = phase(2);
      all_masks(8'(1 << way));
      foreach (lines[i]) begin
        if (dirty) void'(store(p, i % threads, lines[i]));
        else void'(load(p, i % threads, lines[i]));
      end
      fence_all(p);
      run();
      all_masks(8'hff);
    endtask

    // One single-bit error in a word of each clean line, which must sit in way
    task plant(paddr_t lines[$], int unsigned way, ref paddr_t words[$]);
      words.delete();
      foreach (lines[i]) begin
        paddr_t word = lines[i] | paddr_t'(8 * (1 + i % 7));
        err_site site = locate_word(word, initial_word(word));
        if (site == null) continue;
        if (site.way != way) begin
          test_error($sformatf("line of %012h sits in way %0d, not in way %0d", word, site.way, way));
          continue;
        end
        flip_word(site, entry_t'(1) << ((5 + 11 * i) % 72));
        words.push_back(word);
      end
    endtask

    // The next error in the target way reaches the threshold.
    task arm();
      read_counts();
      threshold = way_count[target] + 1;
      reg_write(ErrRetireAddr, threshold);
      reg_write(WayStatusAddr, 32'h2);
      reg_write(ErrStatusAddr, 32'h1f);
    endtask

    // The reader loads the planted words first, while the other threads run
    // loads and stores. busy_bit of STATUS is read 8 cycles after the last
    // of those loads, so it covers every report they made.
    task read_planted(paddr_t words[$], int busy_bit, output int unsigned found, output bit still_busy);
      mkl1_phase p = phase(0);
      mkl1_core_op reads[$];
      logic [31:0] earlier;
      logic [31:0] status;
      longint unsigned start = now();
      read_counts();
      earlier = way_count[target];
      foreach (words[i]) reads.push_back(load(p, reader, words[i]));
      for (int t = 0; t < threads; t++) if (t != reader) for (int i = 0; i < 60; i++) void'(random_access(p, t, pool, 2));
      open_phases = phases.size();
      foreach (reads[i]) while (!reads[i].completed && now() < start + 5000) wait_cycles(1);
      wait_cycles(8);
      still_busy = 1'b1;
      if (busy_bit >= 0) begin
        reg_read(StatusAddr, status);
        still_busy = status[busy_bit];
      end
      run();
      foreach (reads[i]) expect_result(reads[i], initial_word(words[i]), 1'b0, "load of a planted word");
      read_counts();
      found = way_count[target] - earlier;
    endtask

    task wait_idle(logic [11:0] addr);
      logic [31:0] status;
      longint unsigned start = now();
      do reg_read(addr, status); while (status[0] && now() < start + 20000);
      if (status[0]) test_error($sformatf("register %03h still busy after %0d cycles", addr, now() - start));
    endtask

    task expect_refused(string what, int unsigned found, bit still_busy, logic [7:0] enabled, logic [7:0] disabled);
      logic [31:0] status;
      logic [31:0] info;
      $display("test: %s: %0d errors reported in way %0d, busy %0d after them", what, found, target, still_busy);
      if (found == 0 || !still_busy) begin
        test_error($sformatf("%s: the case was not reached (%0d errors in way %0d, busy %0d after them)", what, found,
                             target, still_busy));
        return;
      end
      refusals++;
      expect_reg(WayEnableAddr, 32'(enabled), {what, ": WAY_ENABLE"});
      reg_read(WayStatusAddr, status);
      if (status[0] || !status[1] || status[15:8] !== disabled)
        test_error($sformatf("%s: WAY_STATUS reads %08h, expected refused set, not busy and ways %02h disabled", what,
                             status, disabled));
      reg_read(ErrStatusAddr, status);
      if (status[4] || !status[0]) test_error($sformatf("%s: ERR_STATUS reads %08h, expected bit 0 and not bit 4", what, status));
      if (way_count[target] != threshold + found - 1)
        test_error($sformatf("%s: ERR_WAY_COUNT[%0d] reads %0d, expected %0d", what, target, way_count[target],
                             threshold + found - 1));
      reg_read(ErrLogInfoAddr, info);
      if (!info[0] || info[3:1] != 3'd1 || info[12:10] != 3'(target))
        test_error($sformatf("%s: ERR_LOG_INFO reads %08h, expected a corrected error in way %0d", what, info, target));
      mkl1_tb_backdoor_pkg::settle();
      if (irq()) test_error($sformatf("%s: irq_o high with only the way retired bit enabled", what));

      // not tried again
      wait_cycles(200);
      expect_reg(WayEnableAddr, 32'(enabled), {what, ": WAY_ENABLE 200 cycles later"});
      reg_read(WayStatusAddr, status);
      if (status[0] || status[15:8] !== disabled)
        test_error($sformatf("%s: WAY_STATUS reads %08h 200 cycles later, a way change started", what, status));
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      paddr_t dirty[$];
      paddr_t clean[$];
      paddr_t words[$];
      int unsigned found;
      bit busy;
      mkl1_phase p;
      if (!settings.secded || !settings.partition) begin
        test_error("this test needs a build with SECDED and partitioning");
        return;
      end
      if (!backdoor_ready()) return;
      reader = threads - 1;
      for (int l = 0; l < 16; l++) pool.push_back(fresh_line(l % 8) | paddr_t'(8 * (l % 8)));
      reg_write(ErrIrqEnableAddr, 32'h10);

      // ANOTHER WAY BEING DISABLED
      for (int s = 8; s < sets; s++) if (!(s inside {10, 30, 50})) dirty.push_back(fresh_line(s));
      place(dirty, other, 1'b1);
      clean = '{fresh_line(10), fresh_line(30), fresh_line(50)};
      place(clean, target, 1'b0);
      plant(clean, target, words);
      arm();
      reg_write(WayCmdAddr, 32'h100 | other);
      read_planted(words, 1, found, busy);
      wait_idle(WayStatusAddr);
      expect_refused("disable of another way busy", found, busy, ~8'(1 << other), 8'(1 << other));
      reg_write(WayStatusAddr, 32'h2);
      expect_way_change(other, 1'b0);

      // MAINTENANCE BUSY
      dirty.delete();
      p = phase(2);
      for (int i = 0; i < 160; i++) void'(store(p, i % threads, fresh_line(8 + i % 56)));
      fence_all(p);
      run();
      clean = '{fresh_line(12), fresh_line(32), fresh_line(52)};
      place(clean, target, 1'b0);
      plant(clean, target, words);
      arm();
      reg_write(MaintCmdAddr, 32'h8 | 32'(MaintClean));
      read_planted(words, 2, found, busy);
      wait_idle(MaintStatusAddr);
      expect_refused("whole-cache clean busy", found, busy, 8'hff, 8'h00);

      // ITS OWN DISABLE BUSY
      // Clean lines of the sweep are dropped quickly, so the planted lines
      // are spread over the sets and every other line of the way is dirty.
      dirty.delete();
      for (int s = 8; s < sets; s++) if (!(s inside {9, 29, 49, 62})) dirty.push_back(fresh_line(s));
      place(dirty, target, 1'b1);
      clean = '{fresh_line(9), fresh_line(29), fresh_line(49), fresh_line(62)};
      place(clean, target, 1'b0);
      plant(clean, target, words);
      arm();
      reg_write(WayCmdAddr, 32'h100 | target);
      read_planted(words, 1, found, busy);
      wait_idle(WayStatusAddr);
      expect_refused("its own disable busy", found, busy, ~8'(1 << target), 8'(1 << target));
      reg_write(WayStatusAddr, 32'h2);
      expect_way_change(target, 1'b0);

      // THE LAST ENABLED WAY
      for (int w = 0; w < ways; w++) if (w != target) expect_way_change(w, 1'b1);
      clean = '{fresh_line(11), fresh_line(31)};
      place(clean, target, 1'b0);
      plant(clean, target, words);
      arm();
      read_planted(words, -1, found, busy);
      expect_refused("last enabled way", found, busy, 8'(1 << target), ~8'(1 << target));

      // traffic on the one way left, then every way back
      begin
        longint unsigned earlier[MaxThreads];
        foreach (earlier[t]) earlier[t] = ports.completes[t];
        p = phase(0);
        for (int t = 0; t < threads; t++) for (int i = 0; i < 40; i++) void'(random_access(p, t, pool, 2));
        run();
        for (int t = 0; t < threads; t++)
        if (ports.completes[t] < earlier[t] + 40)
          test_error($sformatf("thread %0d completed %0d requests on the last way, expected 40", t,
                               ports.completes[t] - earlier[t]));
      end
      reg_write(WayStatusAddr, 32'h2);
      for (int w = 0; w < ways; w++) if (w != target) expect_way_change(w, 1'b0);
      expect_reg(WayEnableAddr, 32'hff, "WAY_ENABLE at the end");
      $display("test: %0d of 4 retirements met their refusal case", refusals);
      reg_write(ErrStatusAddr, 32'h1f);
      reg_write(ErrIrqEnableAddr, 32'h0);
      reg_write(ErrRetireAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // SCRUB WITHOUT ROOM
  // ---------------------------------------------------------------------------
  // Corrected reads of 24 words come in a burst from every thread, more than
  // the scrub can take at once. Every read returns the corrected word and is
  // reported once. A word whose read found no room for its scrub keeps its
  // error, with its value, until its next read, which corrects and reports it
  // again: a load, which then scrubs it, or the read half of a partial store,
  // which merges over the corrected word.
  class err_scrub_full_test extends err_test;
    int unsigned lines = 12;

    virtual task apb_program(mkl1_apb_access apb);
      paddr_t words[$];
      err_site sites[$];
      mkl1_core_op reads[$];
      mkl1_phase p;
      logic [31:0] kinds[8];
      logic [31:0] way_counts[8];
      int unsigned left[$];
      int unsigned first = 0;
      longint unsigned replays_before = 0;
      if (!settings.secded) begin
        test_error("this test needs a build with SECDED");
        return;
      end
      reg_write(ErrIrqEnableAddr, 32'h01);

      // two words of each clean line
      p = phase(2);
      for (int l = 0; l < lines; l++) begin
        paddr_t line = fresh_line(16 + l);
        words.push_back(line | 8);
        words.push_back(line | 48);
        void'(load(p, l % threads, line));
      end
      run();
      foreach (words[i]) begin
        err_site site = locate_word(words[i], initial_word(words[i]));
        if (site == null) return;
        sites.push_back(site);
      end
      read_counts();
      kinds = kind_count;
      way_counts = way_count;
      foreach (sites[i]) flip_word(sites[i], entry_t'(1) << ((7 * i + 3) % 72));

      // the burst
      foreach (ports.replays[t]) replays_before += ports.replays[t];
      p = phase(0);
      foreach (words[i]) reads.push_back(load(p, i % threads, words[i]));
      run();
      foreach (reads[i]) begin
        expect_result(reads[i], initial_word(words[i]), 1'b0, "burst read");
        if (reads[i].complete_cycle < reads[first].complete_cycle) first = i;
      end
      wait_cycles(80);
      mkl1_tb_backdoor_pkg::settle();
      foreach (sites[i]) begin
        entry_t entry = stored(sites[i]);
        if (entry === sites[i].good) continue;
        if (entry !== sites[i].bad)
          test_error($sformatf("word %012h holds %018h after the burst, neither its planted %018h nor its scrubbed %018h",
                               words[i], entry, sites[i].bad, sites[i].good));
        else left.push_back(i);
      end
      begin
        longint unsigned replays = 0;
        foreach (ports.replays[t]) replays += ports.replays[t];
        $display("test: %0d corrected reads in a burst, %0d replays, %0d words left without a scrub", words.size(),
                 replays - replays_before, left.size());
      end
      read_counts();
      if (kind_count[1] != kinds[1] + words.size())
        test_error($sformatf("ERR_COUNT[1] grew by %0d over %0d corrected reads", kind_count[1] - kinds[1], words.size()));
      for (int w = 0; w < 8; w++) begin
        int unsigned expected = way_counts[w];
        foreach (sites[i]) if (sites[i].way == w) expected++;
        if (way_count[w] != expected)
          test_error($sformatf("ERR_WAY_COUNT[%0d] reads %0d after the burst, expected %0d", w, way_count[w], expected));
      end
      expect_status_bit(0, "burst");
      expect_log(1, sites[first].set, sites[first].way, int'(words[first][5:3]), words[first], 1'b1,
                 "log after the burst");
      clear_status("burst");
      if (left.size() == 0) begin
        test_error("every corrected read of the burst got its scrub, so no read found the scrub without room");
        return;
      end

      // no scrub starts later on its own
      wait_cycles(200);
      mkl1_tb_backdoor_pkg::settle();
      foreach (left[k])
      if (stored(sites[left[k]]) !== sites[left[k]].bad)
        test_error($sformatf("word %012h changed without a read after its scrub found no room", words[left[k]]));

      // the next read of each word left
      foreach (left[k]) begin
        int unsigned i = left[k];
        int unsigned t = k % threads;
        logic [31:0] earlier;
        mkl1_core_op op;
        read_counts();
        earlier = kind_count[1];
        p = phase(2);
        if (k % 2 == 0) op = load(p, t, words[i]);
        else begin
          op = store_mask(p, t, words[i], 8'h10);
          void'(add(p, t, OpFence, '0));
        end
        run();
        if (k % 2 == 0) begin
          expect_result(op, initial_word(words[i]), 1'b0, "second read of a word left without a scrub");
          expect_scrub(sites[i], op.complete_cycle, "second read of a word left without a scrub");
        end
        wait_cycles(8);
        read_counts();
        if (kind_count[1] != earlier + 1)
          test_error($sformatf("the %s of word %012h, left with its error, moved ERR_COUNT[1] by %0d, expected 1",
                               k % 2 == 0 ? "load" : "partial store", words[i], kind_count[1] - earlier));
      end

      // every word reads clean now
      begin
        logic [31:0] earlier;
        read_counts();
        earlier = kind_count[1] + kind_count[2];
        p = phase(2);
        foreach (words[i]) void'(load(p, (i + 3) % threads, words[i]));
        run();
        wait_cycles(8);
        read_counts();
        if (kind_count[1] + kind_count[2] != earlier)
          test_error($sformatf("%0d errors found when every word should be good again", kind_count[1] + kind_count[2] - earlier));
      end
      reg_write(ErrStatusAddr, 32'h1f);
      reg_write(ErrIrqEnableAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // TWO BAD WORDS IN ONE LINE
  // ---------------------------------------------------------------------------
  // Errors in two words of one dirty line, read out by SnpShared, SnpUnique
  // and an eviction: every word on the link is right, poison marks exactly
  // the words with a double-bit error, and only the first bad word of the
  // line is reported. After SnpShared only that word is scrubbed, and only
  // when its error is single, so the other keeps its error until a core read
  // finds it. A core read checks the word it reads and no other. In the
  // minimal build the flipped bits are data, seen as such at every port, and
  // nothing is reported or scrubbed.
  class err_two_words_test extends err_test;
    int unsigned cases;

    task dirty_line(int unsigned set, int unsigned t, int unsigned stored_word, output paddr_t line,
                    output word_t values[8]);
      mkl1_phase p = phase(2);
      mkl1_core_op op;
      line = fresh_line(set);
      op = store(p, t, line | paddr_t'(8 * stored_word));
      void'(add(p, t, OpFence, '0));
      run();
      for (int w = 0; w < 8; w++) values[w] = initial_word(line | paddr_t'(8 * w));
      values[stored_word] = op.data;
    endtask

    // errors[w]: 0 none, 1 one bit, 2 two bits
    task plant_line(paddr_t line, word_t values[8], int unsigned errors[8], output err_site sites[8], output bit ok);
      ok = 1'b1;
      for (int w = 0; w < 8; w++) begin
        paddr_t addr = line | paddr_t'(8 * w);
        sites[w] = null;
        if (errors[w] == 0) continue;
        sites[w] = locate_word(addr, values[w]);
        if (sites[w] == null) begin
          ok = 1'b0;
          return;
        end
        if (errors[w] == 1) flip_word(sites[w], entry_t'(1) << ((9 * w + 4) % 64));
        else begin
          flip_word(sites[w], (entry_t'(1) << ((5 * w + 1) % 72)) | (entry_t'(1) << ((5 * w + 40) % 72)));
          poison_in_checker(addr);
        end
      end
    endtask

    task expect_line(l1_dat_op_e kind, paddr_t line, longint unsigned from, word_t values[8], logic [7:0] poisoned,
                     string what);
      for (int b = 0; b < 2; b++) begin
        mkl1_link_msg msg = links.beat_of(kind, line | paddr_t'(32 * b), from);
        if (msg == null) begin
          test_error($sformatf("%s: no %s beat %0d for line %011h", what, kind.name(), b, line_of(line)));
          continue;
        end
        if (msg.l1_dat.poison !== beat_poison_t'(poisoned[4*b+:4]))
          test_error($sformatf("%s: %s beat %0d carries poison %b, expected %b", what, kind.name(), b, msg.l1_dat.poison,
                               poisoned[4*b+:4]));
        for (int i = 0; i < 4; i++)
        if (!poisoned[4*b+i] && msg.l1_dat.data[64*i+:64] !== values[4*b+i])
          test_error($sformatf("%s: %s word %0d carries %016h, expected %016h", what, kind.name(), 4 * b + i,
                               msg.l1_dat.data[64*i+:64], values[4*b+i]));
      end
    endtask

    // how: 0 SnpShared, 1 SnpUnique, 2 eviction
    task link_case(string what, int unsigned how, int unsigned set, int unsigned stored_word, int unsigned errors[8]);
      paddr_t line;
      word_t values[8];
      err_site sites[8];
      logic [31:0] kinds[8];
      logic [31:0] way_counts[8];
      logic [7:0] poisoned = '0;
      int first = -1;
      int unsigned quiet_word = 0;
      int unsigned kind;
      longint unsigned from;
      bit ok;
      mkl1_phase p;
      dirty_line(set, 5, stored_word, line, values);
      for (int w = 7; w >= 0; w--) begin
        if (errors[w] != 0) first = w;
        else quiet_word = w;
        poisoned[w] = errors[w] == 2;
      end
      read_counts();
      kinds = kind_count;
      way_counts = way_count;
      plant_line(line, values, errors, sites, ok);
      if (!ok) return;
      kind = errors[first] == 1 ? 1 : 2;
      from = now();
      p = phase(2);
      case (how)
        0: peer_op(p, PeerRead, line | paddr_t'(8 * quiet_word));
        1: peer_op(p, PeerWrite, line | paddr_t'(8 * quiet_word), 0, 8'h0f);
        default: for (int i = 0; i < 3 * ways; i++) void'(load(p, i % threads, fresh_line(set)));
      endcase
      run();
      expect_line(how == 2 ? L1DatWrite : L1DatSnoop, line, from, values, poisoned, what);
      if (links.beat_of(how == 2 ? L1DatWrite : L1DatSnoop, line, from) != null) cases++;
      wait_cycles(8);
      expect_counted(kind, sites[first].way, kinds, way_counts, what);
      expect_status_bit(kind == 1 ? 0 : 1, what);
      expect_log(kind, sites[first].set, sites[first].way, first, line | paddr_t'(8 * first), 1'b1, what);
      clear_status(what);
      if (how != 0) return;

      // SnpShared keeps the line: the first word scrubbed when single, the others left
      if (kind == 1) expect_scrub(sites[first], from, what, 200);
      else wait_cycles(200);
      mkl1_tb_backdoor_pkg::settle();
      for (int w = 0; w < 8; w++)
      if (errors[w] != 0 && (w != first || kind == 2) && stored(sites[w]) !== sites[w].bad)
        test_error($sformatf("%s: word %0d changed although SnpShared scrubs only the first bad word when single",
                             what, w));
      for (int w = 0; w < 8; w++) begin
        mkl1_core_op op;
        if (errors[w] == 0 || (w == first && kind == 1)) continue;
        read_counts();
        kinds = kind_count;
        way_counts = way_count;
        p = phase(2);
        op = load(p, 2, line | paddr_t'(8 * w));
        run();
        expect_result(op, values[w], errors[w] == 2, $sformatf("%s, later load of word %0d", what, w));
        wait_cycles(8);
        expect_counted(errors[w], sites[w].way, kinds, way_counts, $sformatf("%s, later load of word %0d", what, w));
        expect_log(errors[w], sites[w].set, sites[w].way, w, line | paddr_t'(8 * w), 1'b1,
                   $sformatf("%s, later load of word %0d", what, w));
        clear_status(what);
      end
    endtask

    // A clean line with one bit wrong in word 0 and two in word 7, read by loads
    task core_case(int unsigned set);
      paddr_t line = fresh_line(set);
      word_t values[8];
      int unsigned errors[8] = '{1, 0, 0, 0, 0, 0, 0, 2};
      mkl1_core_op line_reads[$];
      err_site sites[8];
      logic [31:0] kinds[8];
      logic [31:0] way_counts[8];
      mkl1_phase p;
      mkl1_core_op op;
      bit ok;
      bring_in(0, line);
      for (int w = 0; w < 8; w++) values[w] = initial_word(line | paddr_t'(8 * w));
      plant_line(line, values, errors, sites, ok);
      if (!ok) return;

      // word 7 and a good word: only the double is reported
      read_counts();
      kinds = kind_count;
      way_counts = way_count;
      p = phase(2);
      op = load(p, 1, line | 56);
      void'(load(p, 3, line | 24));
      run();
      expect_result(op, '0, 1'b1, "core read of word 7");
      wait_cycles(8);
      expect_counted(2, sites[7].way, kinds, way_counts, "core reads of words 7 and 3");
      expect_log(2, sites[7].set, sites[7].way, 7, line | 56, 1'b1, "core read of word 7");
      clear_status("core read of word 7");
      mkl1_tb_backdoor_pkg::settle();
      if (stored(sites[0]) !== sites[0].bad) test_error("word 0 changed after a core read of word 7");

      // word 0
      read_counts();
      kinds = kind_count;
      way_counts = way_count;
      p = phase(2);
      op = load(p, 4, line);
      run();
      expect_result(op, values[0], 1'b0, "core read of word 0");
      expect_scrub(sites[0], op.complete_cycle, "core read of word 0");
      wait_cycles(8);
      expect_counted(1, sites[0].way, kinds, way_counts, "core read of word 0");
      expect_log(1, sites[0].set, sites[0].way, 0, line, 1'b1, "core read of word 0");
      clear_status("core read of word 0");
      mkl1_tb_backdoor_pkg::settle();
      if (stored(sites[7]) !== sites[7].bad) test_error("word 7 changed after a core read of word 0");

      // every word of the line
      p = phase(2);
      for (int w = 0; w < 8; w++) begin
        op = load(p, w % threads, line | paddr_t'(8 * w));
        line_reads.push_back(op);
      end
      run();
      foreach (line_reads[w]) expect_result(line_reads[w], values[w], w == 7, $sformatf("core read of word %0d", w));
      reg_write(ErrStatusAddr, 32'h1f);
      cases++;
    endtask

    // The minimal build: one data bit flipped in words 2 and 5 of a dirty
    // line is read as data by a load, a SnpShared and, in a second line, an
    // eviction. The checker is told that those words now hold unknown values,
    // and the test itself expects the flipped ones.
    task minimal_case(int unsigned set, bit evict);
      paddr_t line;
      word_t values[8];
      err_site sites[8];
      longint unsigned from;
      mkl1_phase p;
      mkl1_core_op op;
      string what = evict ? "eviction read in the minimal build" : "load and SnpShared in the minimal build";
      dirty_line(set, 5, 0, line, values);
      foreach (sites[w]) sites[w] = null;
      for (int w = 2; w <= 5; w += 3) begin
        sites[w] = locate_word(line | paddr_t'(8 * w), values[w]);
        if (sites[w] == null) return;
        flip_word(sites[w], entry_t'(1) << (9 * w + 4));
        values[w] = sites[w].bad[63:0];
        ref_checker.restart_word(ref_checker.cell_of(line | paddr_t'(8 * w)));
      end
      from = now();
      if (evict) begin
        p = phase(2);
        for (int i = 0; i < 3 * ways; i++) void'(load(p, i % threads, fresh_line(set)));
        run();
        expect_line(L1DatWrite, line, from, values, 8'h00, what);
        if (links.beat_of(L1DatWrite, line, from) != null) cases++;
      end else begin
        p = phase(2);
        op = load(p, 1, line | 16);
        run();
        expect_result(op, values[2], 1'b0, what);
        p = phase(2);
        peer_op(p, PeerRead, line | 8);
        run();
        expect_line(L1DatSnoop, line, from, values, 8'h00, what);
        if (links.beat_of(L1DatSnoop, line, from) != null) cases++;
        wait_cycles(100);
        mkl1_tb_backdoor_pkg::settle();
        foreach (sites[w]) if (sites[w] != null && stored(sites[w]) !== sites[w].bad) test_error({what, ": a flipped word changed"});
      end
      expect_reg(ErrStatusAddr, 32'h0, {what, ": ERR_STATUS"});
      expect_reg(ErrLogInfoAddr, 32'h0, {what, ": ERR_LOG_INFO"});
      for (int k = 0; k < 8; k++) expect_reg(ErrCountAddr + 12'(4 * k), 32'h0, {what, ": ERR_COUNT"});
      for (int w = 0; w < 8; w++) expect_reg(ErrWayCountAddr + 12'(4 * w), 32'h0, {what, ": ERR_WAY_COUNT"});
      expect_reg(WayEnableAddr, 32'hff, {what, ": WAY_ENABLE"});
      mkl1_tb_backdoor_pkg::settle();
      if (irq()) test_error({what, ": irq_o high"});
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      if (!backdoor_ready()) return;
      if (!settings.secded) begin
        bit error;
        apb.write_bytes(ErrRetireAddr, 32'h1, 4'hf, error);
        apb.write_bytes(ErrIrqEnableAddr, 32'h1f, 4'hf, error);
        minimal_case(20, 1'b0);
        minimal_case(21, 1'b1);
        $display("test: %0d of 2 reads of a line with two flipped words seen at the ports", cases);
        if (cases != 2) test_error("not every read of a line with two flipped words was seen");
        return;
      end
      reg_write(ErrIrqEnableAddr, 32'h03);
      link_case("SnpShared, two single-bit errors", 0, 20, 0, '{0, 0, 1, 0, 0, 1, 0, 0});
      link_case("SnpUnique, two single-bit errors", 1, 21, 3, '{0, 1, 0, 0, 0, 0, 1, 0});
      link_case("eviction, two single-bit errors", 2, 22, 6, '{0, 0, 0, 1, 1, 0, 0, 0});
      link_case("SnpShared, single then double", 0, 23, 4, '{0, 1, 0, 0, 0, 0, 2, 0});
      link_case("SnpShared, double then single", 0, 24, 5, '{2, 0, 0, 1, 0, 0, 0, 0});
      link_case("eviction, double then single", 2, 25, 7, '{0, 0, 2, 0, 0, 1, 0, 0});
      link_case("SnpUnique, single then double", 1, 26, 2, '{0, 0, 0, 0, 1, 0, 0, 2});
      core_case(27);
      $display("test: %0d of 8 reads of a line with two bad words seen at the ports", cases);
      if (cases != 8) test_error("not every read of a line with two bad words was seen");
      reg_write(ErrIrqEnableAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // TAG ERRORS WHILE THE TAG PORT IS BUSY
  // ---------------------------------------------------------------------------
  // A line in SM_A gets a tag error while every thread streams hits, so
  // that the rewrite has to wait for a free tag port. Loads of the line in
  // the meantime must hit with the right data. Then a clean and a dirty line
  // in different sets get tag errors found by back-to-back lookups, and so
  // do a line in SM_A and a clean line. With
  // two_upgrades, two lines in SM_A in different sets get them instead:
  // both tags must be rewritten and no upgrade may read its line again.
  // Every error is reported once. In the minimal build the lines act the
  // same and nothing is reported.
  class err_tag_busy_test extends err_test;
    paddr_t hot[$];
    int unsigned between;
    bit two_upgrades;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 300;
    endfunction

    task shared_line(paddr_t line);
      mkl1_phase p = phase(2);
      peer_op(p, PeerRead, line);
      run();
      bring_in(0, line);
    endtask

    task upgrade(int unsigned t, paddr_t addr, output mkl1_core_op op);
      longint unsigned from = now();
      mkl1_phase p = phase(0);
      op = store(p, t, addr);
      run();
      while (ports.sent(ReqCleanUnique, line_of(addr), from) == 0 && now() < from + 600) wait_cycles(1);
      if (ports.sent(ReqCleanUnique, line_of(addr), from) == 0)
        test_error($sformatf("the store to %012h sent no CleanUnique, so its line was not in S", addr));
    endtask

    task start_counts(output logic [31:0] kinds[8], output logic [31:0] way_counts[8]);
      if (settings.secded) read_counts();
      kinds = kind_count;
      way_counts = way_count;
    endtask

    // kinds and ways reported since the counts earlier, one error each
    task expect_reports(int unsigned kind_of[$], int way_of[$], logic [31:0] kinds[8], logic [31:0] way_counts[8],
                        string what);
      logic [31:0] expected_kinds[8] = kinds;
      logic [31:0] expected_ways[8] = way_counts;
      wait_cycles(8);
      if (!settings.secded) begin
        expect_reg(ErrStatusAddr, 32'h0, {what, ": ERR_STATUS in the minimal build"});
        expect_reg(ErrLogInfoAddr, 32'h0, {what, ": ERR_LOG_INFO in the minimal build"});
        for (int k = 0; k < 8; k++) expect_reg(ErrCountAddr + 12'(4 * k), 32'h0, {what, ": ERR_COUNT in the minimal build"});
        for (int w = 0; w < 8; w++)
          expect_reg(ErrWayCountAddr + 12'(4 * w), 32'h0, {what, ": ERR_WAY_COUNT in the minimal build"});
        mkl1_tb_backdoor_pkg::settle();
        if (irq()) test_error({what, ": irq_o high in the minimal build"});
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
    endtask

    // One SM_A line and a stream of hits from every other thread, with
    // loads of the line among them.
    task busy_case();
      paddr_t addr = fresh_line(30) | 16;
      paddr_t other = fresh_line(30);
      logic [31:0] kinds[8];
      logic [31:0] way_counts[8];
      mkl1_phase p;
      mkl1_core_op up;
      mkl1_core_op finder;
      mkl1_core_op check;
      mkl1_core_op line_loads[$];
      int way;
      entry_t good;
      longint unsigned flipped;
      longint unsigned rewritten = 0;
      start_counts(kinds, way_counts);
      shared_line(addr & ~paddr_t'(63));
      bring_in(0, other);
      upgrade(1, addr, up);
      flip_tag(addr, 11, way, good);
      if (way < 0) return;
      flipped = now();
      p = phase(0);
      finder = load(p, 0, other | 8);
      for (int t = 2; t < threads; t++)
      for (int i = 0; i < 36; i++) begin
        if (i % 6 == 3) line_loads.push_back(load(p, t, (addr & ~paddr_t'(63)) | paddr_t'(8 * (i % 8))));
        else void'(load(p, t, hot[(t * 7 + i) % hot.size()]));
      end
      open_phases = phases.size();
      while (current < phases.size()) begin
        mkl1_tb_backdoor_pkg::settle();
        if (rewritten == 0 && mkl1_tb_backdoor_pkg::tag_peek(way, set_of(addr)) === good) rewritten = now();
        wait_cycles(1);
      end
      foreach (line_loads[i])
      if (line_loads[i].accept_cycle > flipped && (rewritten == 0 || line_loads[i].complete_cycle < rewritten))
        between++;
      $display("test: tag flipped at %0d, found by a load done at %0d, rewritten at %0d; %0d loads of the line in between",
               flipped, finder.complete_cycle, rewritten, between);

      // the upgrade completes and the store is seen without another read
      p = phase(2);
      void'(add(p, 1, OpFence, '0));
      run();
      p = phase(2);
      check = load(p, 3, addr);
      run();
      mkl1_tb_backdoor_pkg::settle();
      if (mkl1_tb_backdoor_pkg::tag_peek(way, set_of(addr)) !== good)
        test_error($sformatf("the tag of way %0d was not rewritten: entry %010h, expected %010h", way,
                             mkl1_tb_backdoor_pkg::tag_peek(way, set_of(addr)), good));
      expect_result(check, up.data, 1'b0, "load after the upgrade");
      if (ports.reads_of(line_of(addr), flipped) != 0)
        test_error($sformatf("line %011h was read again after the tag error under its upgrade", line_of(addr)));
      expect_reports('{3}, '{way}, kinds, way_counts, "tag error under an upgrade, tag port busy");
      if (settings.secded) begin
        expect_log(3, set_of(addr), way, 0, tag_line(good ^ (entry_t'(1) << 11), set_of(addr)), 1'b0,
                   "tag error under an upgrade, tag port busy");
        clear_status("tag error under an upgrade, tag port busy");
      end
    endtask

    // Two SM_A lines in sets 40 and 41, found one after the other
    task two_upgrades_case();
      paddr_t addr[2];
      paddr_t other[2];
      mkl1_core_op up[2];
      int way[2];
      entry_t good[2];
      logic [31:0] kinds[8];
      logic [31:0] way_counts[8];
      mkl1_phase p;
      longint unsigned flipped;
      start_counts(kinds, way_counts);
      for (int i = 0; i < 2; i++) begin
        addr[i] = fresh_line(40 + i) | paddr_t'(8 * (2 + i));
        other[i] = fresh_line(40 + i);
        shared_line(addr[i] & ~paddr_t'(63));
        bring_in(0, other[i]);
      end
      for (int i = 0; i < 2; i++) upgrade(1 + i, addr[i], up[i]);
      for (int i = 0; i < 2; i++) begin
        flip_tag(addr[i], 4 + 3 * i, way[i], good[i]);
        if (way[i] < 0) return;
      end
      flipped = now();
      p = phase(0);
      void'(load(p, 0, other[0] | 8));
      void'(load(p, 0, other[1] | 8));
      for (int t = 3; t < threads; t++)
      for (int i = 0; i < 24; i++) begin
        if (i >= 8 && i % 4 == 0) void'(load(p, t, addr[i/4%2]));
        else void'(load(p, t, hot[(t * 5 + i) % hot.size()]));
      end
      run();
      p = phase(2);
      void'(add(p, 1, OpFence, '0));
      void'(add(p, 2, OpFence, '0));
      run();
      p = phase(2);
      for (int i = 0; i < 2; i++) void'(load(p, 3 + i, addr[i]));
      run();
      mkl1_tb_backdoor_pkg::settle();
      for (int i = 0; i < 2; i++) begin
        if (mkl1_tb_backdoor_pkg::tag_peek(way[i], set_of(addr[i])) !== good[i])
          test_error($sformatf("two upgrades: the tag of line %011h in way %0d was not rewritten", line_of(addr[i]), way[i]));
        if (ports.reads_of(line_of(addr[i]), flipped) != 0)
          test_error($sformatf("two upgrades: line %011h was read again after its tag error", line_of(addr[i])));
      end
      expect_reports('{3, 3}, '{way[0], way[1]}, kinds, way_counts, "two tag errors under upgrades");
      if (settings.secded) begin
        expect_log(3, set_of(addr[0]), way[0], 0, tag_line(good[0] ^ (entry_t'(1) << 4), set_of(addr[0])), 1'b0,
                   "two tag errors under upgrades");
        clear_status("two tag errors under upgrades");
      end
    endtask

    // A clean line in set 44 and a dirty one in set 45, found one after the other
    task two_lines_case();
      paddr_t addr[2];
      paddr_t other[2];
      int way[2];
      entry_t good[2];
      logic [31:0] kinds[8];
      logic [31:0] way_counts[8];
      mkl1_phase p;
      longint unsigned flipped;
      start_counts(kinds, way_counts);
      for (int i = 0; i < 2; i++) begin
        addr[i] = fresh_line(44 + i);
        other[i] = fresh_line(44 + i);
        bring_in(0, other[i]);
        bring_in(1, addr[i], i == 1);
      end
      for (int i = 0; i < 2; i++) begin
        flip_tag(addr[i], 6 + i, way[i], good[i]);
        if (way[i] < 0) return;
      end
      ref_checker.l1_line_dropped(line_of(addr[1]), MesiM, now());
      flipped = now();
      p = phase(0);
      void'(load(p, 0, other[0] | 8));
      void'(load(p, 0, other[1] | 8));
      for (int t = 3; t < threads; t++) for (int i = 0; i < 16; i++) void'(load(p, t, hot[(t * 3 + i) % hot.size()]));
      run();
      p = phase(2);
      for (int i = 0; i < 2; i++) void'(load(p, 2 + i, addr[i] | 16));
      run();
      for (int i = 0; i < 2; i++)
      if (ports.reads_of(line_of(addr[i]), flipped) == 0)
        test_error($sformatf("two lines: line %011h was not read again after its tag error", line_of(addr[i])));
      expect_reports('{3, 4}, '{way[0], way[1]}, kinds, way_counts, "tag errors on a clean and a dirty line");
      if (settings.secded) begin
        logic [31:0] status;
        reg_read(ErrStatusAddr, status);
        if (status[2:1] != 2'b11) test_error($sformatf("two lines: ERR_STATUS reads %08h, expected bits 1 and 2", status));
        expect_log(3, set_of(addr[0]), way[0], 0, tag_line(good[0] ^ (entry_t'(1) << 6), set_of(addr[0])), 1'b0,
                   "tag errors on a clean and a dirty line");
        clear_status("tag errors on a clean and a dirty line");
      end
    endtask

    // A line in SM_A in set 46 and a clean line in set 47, found one after the other
    task upgrade_and_clean_case();
      paddr_t addr[2];
      paddr_t other[2];
      mkl1_core_op up;
      int way[2];
      entry_t good[2];
      logic [31:0] kinds[8];
      logic [31:0] way_counts[8];
      mkl1_phase p;
      longint unsigned flipped;
      start_counts(kinds, way_counts);
      for (int i = 0; i < 2; i++) begin
        addr[i] = fresh_line(46 + i) | 24;
        other[i] = fresh_line(46 + i);
        if (i == 0) shared_line(addr[i] & ~paddr_t'(63));
        else bring_in(1, addr[i] & ~paddr_t'(63));
        bring_in(0, other[i]);
      end
      upgrade(1, addr[0], up);
      for (int i = 0; i < 2; i++) begin
        flip_tag(addr[i], 5 + i, way[i], good[i]);
        if (way[i] < 0) return;
      end
      flipped = now();
      p = phase(0);
      void'(load(p, 0, other[0] | 8));
      void'(load(p, 0, other[1] | 8));
      for (int t = 3; t < threads; t++) for (int i = 0; i < 16; i++) void'(load(p, t, hot[(t * 3 + i) % hot.size()]));
      run();
      p = phase(2);
      void'(add(p, 1, OpFence, '0));
      run();
      p = phase(2);
      for (int i = 0; i < 2; i++) void'(load(p, 2 + i, addr[i]));
      run();
      mkl1_tb_backdoor_pkg::settle();
      if (mkl1_tb_backdoor_pkg::tag_peek(way[0], set_of(addr[0])) !== good[0])
        test_error($sformatf("upgrade and clean line: the tag of line %011h in way %0d was not rewritten",
                             line_of(addr[0]), way[0]));
      if (ports.reads_of(line_of(addr[0]), flipped) != 0)
        test_error($sformatf("upgrade and clean line: line %011h was read again after its tag error", line_of(addr[0])));
      if (ports.reads_of(line_of(addr[1]), flipped) == 0)
        test_error($sformatf("upgrade and clean line: line %011h was not read again after its tag error", line_of(addr[1])));
      expect_reports('{3, 3}, '{way[0], way[1]}, kinds, way_counts, "tag errors under an upgrade and on a clean line");
      if (settings.secded) begin
        expect_log(3, set_of(addr[0]), way[0], 0, tag_line(good[0] ^ (entry_t'(1) << 5), set_of(addr[0])), 1'b0,
                   "tag errors under an upgrade and on a clean line");
        clear_status("tag errors under an upgrade and on a clean line");
      end
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      mkl1_phase p;
      if (!backdoor_ready()) return;
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h1f);
      for (int l = 0; l < 16; l++) hot.push_back(fresh_line(l % 8) | paddr_t'(8 * (l % 8)));
      p = phase(2);
      foreach (hot[i]) void'(load(p, i % threads, hot[i]));
      run();
      if (two_upgrades) two_upgrades_case();
      else begin
        busy_case();
        two_lines_case();
        upgrade_and_clean_case();
        if (between == 0) test_error("no load of the line came between the tag error under its upgrade and the rewrite");
      end
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ERRORS ACROSS A RESET
  // ---------------------------------------------------------------------------
  // Errors are found and reported, more are planted and left unread, and
  // the block is reset while threads 1 to 7 run loads and stores. Thread 0
  // waits for the reset and then loads every planted word. An APB read is
  // set up in the first cycle after the reset, and every error register
  // must read its reset value. The loads must return the home's data without
  // the error flag, and nothing may be reported after the reset, because
  // every line left the array with it. The error counter of the counter
  // block counts the reports before the reset and reads zero after it.
  class err_reset_test extends err_test;
    int unsigned resets_before = 32'hffff_ffff;
    longint unsigned first_accept;

    // thread 0 takes no request until the reset
    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (thread == 0 && ports.resets == resets_before) return null;
      return super.next_op(thread, cycle);
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      paddr_t single_word = fresh_line(40) | 16;
      paddr_t double_word = fresh_line(41) | 24;
      paddr_t tag_word = fresh_line(42) | 8;
      paddr_t finder = fresh_line(42);
      paddr_t unread_word = fresh_line(43) | 40;
      paddr_t unread_tag = fresh_line(44) | 32;
      paddr_t planted[$];
      paddr_t pool[$];
      mkl1_core_op after[$];
      mkl1_phase p;
      err_site site;
      int way;
      entry_t good;
      logic [31:0] status;
      logic [31:0] data;
      bit error;
      if (!backdoor_ready()) return;
      planted = '{single_word, double_word, tag_word, unread_word, unread_tag};

      // errors found and reported
      foreach (planted[i]) bring_in(0, planted[i] & ~paddr_t'(63));
      bring_in(0, finder);
      if (settings.secded) begin
        site = locate_word(single_word, initial_word(single_word));
        if (site == null) return;
        flip_word(site, entry_t'(1) << 33);
        site = locate_word(double_word, initial_word(double_word));
        if (site == null) return;
        flip_word(site, (entry_t'(1) << 2) | (entry_t'(1) << 66));
        poison_in_checker(double_word);
        reg_write(ErrIrqEnableAddr, 32'h1f);
        reg_write(ErrRetireAddr, 32'h7);
      end
      if (settings.counters) reg_write(CounterCtrlAddr, 32'h1);
      flip_tag(tag_word, 3, way, good);
      if (way < 0) return;
      p = phase(2);
      void'(load(p, 1, single_word));
      void'(load(p, 2, double_word));
      void'(load(p, 3, finder | 16));
      run();
      wait_cycles(8);
      if (settings.secded) begin
        reg_read(ErrStatusAddr, status);
        if (status[2:0] != 3'b111) test_error($sformatf("ERR_STATUS reads %08h before the reset, expected bits 0 to 2", status));
        read_counts();
        if (kind_count[1] != 1 || kind_count[2] != 1 || kind_count[3] != 1)
          test_error($sformatf("ERR_COUNT[1..3] read %0d %0d %0d before the reset, expected 1 each", kind_count[1],
                               kind_count[2], kind_count[3]));
        mkl1_tb_backdoor_pkg::settle();
        if (!irq()) test_error("irq_o low before the reset with errors reported and enabled");
        if (settings.counters) expect_reg(CounterAddr + 12'(4 * CountError), 32'd3, "error counter before the reset");
      end else begin
        expect_reg(ErrStatusAddr, 32'h0, "ERR_STATUS before the reset in the minimal build");
      end

      // errors left in the array, not told to the checker
      if (settings.secded) begin
        site = locate_word(unread_word, initial_word(unread_word));
        if (site == null) return;
        flip_word(site, (entry_t'(1) << 9) | (entry_t'(1) << 50));
      end
      flip_tag(unread_tag, 8, way, good);
      if (way < 0) return;

      // the reset in mid-traffic
      for (int l = 0; l < 16; l++) pool.push_back(fresh_line(l % 8) | paddr_t'(8 * (l % 8)));
      p = phase(0);
      foreach (planted[i]) after.push_back(load(p, 0, planted[i]));
      for (int t = 1; t < threads; t++) for (int i = 0; i < 150; i++) void'(random_access(p, t, pool, 2));
      resets_before = ports.resets;
      open_phases = phases.size();
      wait_cycles(80);
      settings.reset_cycles.push_back(now() + 2);
      while (ports.resets == resets_before) bus.wait_cycles(1);

      // APB set up in the first cycle after the reset
      if (ports.in_reset) bus.wait_cycles(1);
      if (now() != ports.release_cycle) test_error($sformatf("first APB access after the reset not aligned to the release at %0d", ports.release_cycle));
      bus.read(ErrStatusAddr, data, error);
      if (error || data !== 32'h0) test_error($sformatf("first read of ERR_STATUS after the reset: data %08h error %0d", data, error));
      mkl1_tb_backdoor_pkg::settle();
      if (irq()) test_error("irq_o high after the reset");
      expect_reg(ErrIrqEnableAddr, 32'h0, "ERR_IRQ_ENABLE after the reset");
      expect_reg(ErrLogInfoAddr, 32'h0, "ERR_LOG_INFO after the reset");
      expect_reg(ErrLogAddrLoAddr, 32'h0, "ERR_LOG_ADDR_LO after the reset");
      expect_reg(ErrLogAddrHiAddr, 32'h0, "ERR_LOG_ADDR_HI after the reset");
      expect_reg(ErrRetireAddr, 32'h0, "ERR_RETIRE_THRESHOLD after the reset");
      for (int k = 0; k < 8; k++) expect_reg(ErrCountAddr + 12'(4 * k), 32'h0, $sformatf("ERR_COUNT[%0d] after the reset", k));
      for (int w = 0; w < 8; w++)
        expect_reg(ErrWayCountAddr + 12'(4 * w), 32'h0, $sformatf("ERR_WAY_COUNT[%0d] after the reset", w));
      expect_reg(WayStatusAddr, 32'h0, "WAY_STATUS after the reset");
      expect_reg(CounterCtrlAddr, 32'h0, "COUNTER_CTRL after the reset");
      expect_reg(CounterAddr + 12'(4 * CountError), 32'h0, "error counter after the reset");
      run();

      // the planted words read right, and nothing found
      foreach (after[i]) expect_result(after[i], initial_word(planted[i]), 1'b0, "load of a planted word after the reset");
      // The interface lets ready rise later than the first cycle after the
      // reset, so this bound only catches a block that takes nothing for long.
      first_accept = links.first_accept_after(ports.release_cycle);
      $display("test: first request after the reset taken at release + %0d, thread 0's first load presented at release + %0d",
               first_accept - ports.release_cycle, after[0].issue_cycle - ports.release_cycle);
      if (first_accept == 0 || first_accept > ports.release_cycle + 16)
        test_error($sformatf("no request was taken within 16 cycles of the release at %0d", ports.release_cycle));
      wait_cycles(8);
      expect_reg(ErrStatusAddr, 32'h0, "ERR_STATUS after the traffic that followed the reset");
      for (int k = 0; k < 8; k++) expect_reg(ErrCountAddr + 12'(4 * k), 32'h0, $sformatf("ERR_COUNT[%0d] after the traffic", k));
    endtask
  endclass

  // Bit errors planted in the way prediction's copy of the partial tags. A
  // bad entry costs reads only: every word read of the set reads its way,
  // the loads keep their data, and nothing is reported or counted as an
  // error. A fifth line shares the partial tag of the first, so both ways
  // are read for either. The ways read are counted by the rule of the
  // interface, from the addresses and the planted entries.
  class err_copy_parity_test extends err_test;
    localparam int unsigned Lines = 5;
    localparam int unsigned Rounds = 4;
    localparam int unsigned CountWordReads = 62;
    localparam int unsigned CountWaysRead = 63;

    function logic [PartialTagBits-1:0] partial_of(paddr_t addr);
      return addr[PageOffsetWidth+:PartialTagBits];
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      int unsigned set = 21;
      paddr_t line[Lines];
      int way[Lines];
      bit bad[Lines];
      paddr_t target[$];
      mkl1_core_op op[$];
      mkl1_phase p;
      entry_t good;
      int unsigned width;
      int unsigned expected_ways;
      logic [31:0] reads_before, ways_before, reads_after, ways_after;
      if (!backdoor_ready()) return;
      if (settings.secded) reg_write(ErrIrqEnableAddr, 32'h1f);
      if (settings.counters) reg_write(CounterCtrlAddr, 32'h1);

      // five lines of one set, each in a way of its own, the last with the
      // partial tag of the first
      line[4] = word_address(next_tag + (1 << PartialTagBits), set);
      for (int unsigned i = 0; i < Lines - 1; i++) line[i] = fresh_line(set);
      foreach (line[i]) bring_in(0, line[i]);
      if (partial_of(line[4]) != partial_of(line[0]))
        test_error($sformatf("lines %011h and %011h do not share a partial tag", line_of(line[0]), line_of(line[4])));
      foreach (line[i]) begin
        way[i] = tag_way(line[i]);
        if (way[i] < 0) begin
          test_error($sformatf("no single way of set %0d holds line %011h", set, line_of(line[i])));
          return;
        end
      end

      // a partial tag bit of line 1 and the parity bit of line 2
      mkl1_tb_backdoor_pkg::settle();
      width = mkl1_tb_backdoor_pkg::predict_copy.width;
      good = mkl1_tb_backdoor_pkg::copy_peek(set, way[1]);
      if (good[PartialTagBits-1:0] != partial_of(line[1]) || ^good[PartialTagBits:0] != 1'b0)
        test_error($sformatf("copy entry of way %0d in set %0d holds %03h before the flip, line %011h",
                             way[1], set, good, line_of(line[1])));
      mkl1_tb_backdoor_pkg::copy_poke(set, way[1], good ^ entry_t'(4));
      good = mkl1_tb_backdoor_pkg::copy_peek(set, way[2]);
      mkl1_tb_backdoor_pkg::copy_poke(set, way[2], good ^ (entry_t'(1) << (width - 1)));
      bad = '{1'b0, 1'b1, 1'b1, 1'b0, 1'b0};

      if (settings.counters) begin
        reg_read(CounterAddr + 12'(4 * CountWordReads), reads_before);
        reg_read(CounterAddr + 12'(4 * CountWaysRead), ways_before);
      end

      // loads of every line from several threads, each word once a round
      expected_ways = 0;
      p = phase(0);
      for (int unsigned round = 0; round < Rounds; round++) begin
        foreach (line[i]) begin
          target.push_back(line[i] | paddr_t'(8 * ((round + i) % 8)));
          op.push_back(load(p, (round + i) % threads, target[$]));
          foreach (line[j]) expected_ways += (bad[j] || partial_of(line[j]) == partial_of(target[$])) ? 1 : 0;
        end
      end
      run();
      wait_cycles(8);

      foreach (op[i]) expect_result(op[i], initial_word(target[i]), 1'b0, "load of a set with bad copy entries");
      expect_reg(ErrStatusAddr, 32'h0, "ERR_STATUS after loads of a set with bad copy entries");
      for (int k = 0; k < 8; k++)
        expect_reg(ErrCountAddr + 12'(4 * k), 32'h0, $sformatf("ERR_COUNT[%0d] after bad copy entries", k));
      if (settings.counters) begin
        reg_read(CounterAddr + 12'(4 * CountWordReads), reads_after);
        reg_read(CounterAddr + 12'(4 * CountWaysRead), ways_after);
        if (reads_after - reads_before != 32'(op.size()))
          test_error($sformatf("counter %0d rose by %0d for %0d loads", CountWordReads, reads_after - reads_before, op.size()));
        if (ways_after - ways_before != 32'(expected_ways))
          test_error($sformatf("counter %0d rose by %0d, expected %0d ways read with the bad entries read by every load",
                               CountWaysRead, ways_after - ways_before, expected_ways));
        expect_reg(CounterAddr + 12'(4 * CountError), 32'h0, "error counter after bad copy entries");
        $display("test: %0d loads of set %0d read %0d ways with ways %0d and %0d of the copy bad", op.size(), set,
                 ways_after - ways_before, way[1], way[2]);
      end
    endtask
  endclass

  function automatic mkl1_program make_err_test(string name);
    case (name)
      "err_correct_core": begin
        err_correct_test t = new();
        t.link_reads = 1'b0;
        return t;
      end
      "err_correct_link": begin
        err_correct_test t = new();
        t.core_reads = 1'b0;
        return t;
      end
      "err_scrub_race": begin err_scrub_race_test t = new(); return t; end
      "err_uncorrectable_core": begin
        err_uncorrectable_test t = new();
        t.link_reads = 1'b0;
        return t;
      end
      "err_uncorrectable_link": begin
        err_uncorrectable_test t = new();
        t.core_reads = 1'b0;
        return t;
      end
      "err_tag_parity": begin err_tag_parity_test t = new(); return t; end
      "err_tag_upgrade": begin err_tag_upgrade_test t = new(); return t; end
      "err_retire": begin err_retire_test t = new(); return t; end
      "err_registers": begin err_registers_test t = new(); return t; end
      "err_poison_hit": begin err_poison_hit_test t = new(); return t; end
      "err_code_sweep": begin err_code_sweep_test t = new(); return t; end
      "err_random": begin err_random_test t = new(); return t; end
      "err_random_double": begin
        err_random_test t = new();
        t.double_pct = 20;
        return t;
      end
      "err_retire_refused": begin err_retire_refused_test t = new(); return t; end
      "err_scrub_full": begin err_scrub_full_test t = new(); return t; end
      "err_two_words": begin err_two_words_test t = new(); return t; end
      "err_tag_busy": begin err_tag_busy_test t = new(); return t; end
      "err_tag_two_upgrades": begin
        err_tag_busy_test t = new();
        t.two_upgrades = 1'b1;
        return t;
      end
      "err_reset": begin err_reset_test t = new(); return t; end
      "err_copy_parity": begin err_copy_parity_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_err_test_names(ref string names[$]);
    names = {names, "err_correct_core", "err_correct_link", "err_scrub_race", "err_uncorrectable_core",
             "err_uncorrectable_link", "err_tag_parity", "err_tag_upgrade",
             "err_retire", "err_registers", "err_poison_hit", "err_code_sweep", "err_random", "err_random_double",
             "err_retire_refused", "err_scrub_full", "err_two_words", "err_tag_busy", "err_tag_two_upgrades",
             "err_reset", "err_copy_parity"};
  endfunction
