// Directed and random top-level test programs of the cache.
package mkl1_tests_pkg;

  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;

  // ---------------------------------------------------------------------------
  // ADDRESSES AND DATA
  // ---------------------------------------------------------------------------
  // Tags from 0x100 up keep test lines clear of address zero.
  function automatic paddr_t word_address(int unsigned tag, int unsigned set, int unsigned word = 0);
    return paddr_t'({36'(tag + 'h100), 6'(set), 3'(word), 3'b000});
  endfunction

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  // A phase starts gap cycles after the previous one has finished, and
  // finishes when all its requests have completed and its peer operations
  // have taken effect. Peer operations start peer_at cycles into the phase.
  class mkl1_phase;
    mkl1_core_op ops[MaxThreads][$];
    int unsigned next[MaxThreads];
    mkl1_peer_op peer[$];
    int unsigned peer_at[$];
    int unsigned peer_next;
    int unsigned gap;
    int unsigned total;
    int unsigned done_count;
  endclass

  virtual class mkl1_test_base extends mkl1_program;
    mkl1_phase phases[$];
    int unsigned current;
    bit started;
    longint unsigned start_cycle;
    longint unsigned ready_cycle;
    longint unsigned counter;
    int unsigned threads = MaxThreads;
    int unsigned sets = MaxSets;
    int unsigned ways = MaxWays;
    mkl1_tb_config settings;
    bit built;

    // Subclasses fill the phases here, once the build's sizes are known.
    pure virtual function void build();

    virtual function void setup(mkl1_tb_config settings);
      this.settings = settings;
      threads = settings.threads;
      sets = settings.sets;
      ways = settings.ways;
      void'($urandom(settings.seed));
      configure(settings);
      build();
      built = 1'b1;
    endfunction

    virtual function void configure(mkl1_tb_config settings);
    endfunction

    // DATA
    // Consecutive values differ in every byte lane, so the checker can tell
    // which store a read returned.
    function word_t unique_data();
      word_t value;
      counter++;
      for (int b = 0; b < WordBytes; b++) value[b*8+:8] = 8'(counter + 37 * b);
      value[63:56] ^= 8'(counter >> 8);
      value[55:48] ^= 8'(counter >> 16);
      return value;
    endfunction

    // BUILDING
    function mkl1_phase phase(int unsigned gap = 0);
      mkl1_phase p = new();
      p.gap = gap;
      phases.push_back(p);
      return p;
    endfunction

    function mkl1_core_op add(mkl1_phase p, int unsigned t, op_e kind, paddr_t addr,
                              size_e size = SizeDouble, bit sign_extend = 1'b0, amo_e amo = AmoSwap);
      mkl1_core_op op;
      word_t data = '0;
      if (t >= threads) return null;
      if (kind inside {OpStore, OpSc, OpAmo}) data = unique_data();
      if (kind == OpAmo && amo != AmoSwap) data = word_t'($urandom_range(255, 1)) * 64'h0101_0101_0101_0101;
      op = new(t, kind, addr, size, data, sign_extend, amo);
      if (kind == OpAmo && size == SizeWord) op.sign_extend = 1'b1;
      p.ops[t].push_back(op);
      p.total++;
      return op;
    endfunction

    function mkl1_core_op load(mkl1_phase p, int unsigned t, paddr_t addr, size_e size = SizeDouble);
      return add(p, t, OpLoad, addr, size, $urandom_range(1, 0));
    endfunction

    function mkl1_core_op store(mkl1_phase p, int unsigned t, paddr_t addr, size_e size = SizeDouble);
      return add(p, t, OpStore, addr, size);
    endfunction

    function mkl1_core_op store_mask(mkl1_phase p, int unsigned t, paddr_t addr, byte_mask_t mask);
      mkl1_core_op op = add(p, t, OpStore, {addr[PaddrWidth-1:3], 3'b000}, SizeDouble);
      if (op != null) op.mask = mask;
      return op;
    endfunction

    function void peer_op(mkl1_phase p, peer_kind_e kind, paddr_t addr, int unsigned at = 0,
                          byte_mask_t mask = '1);
      mkl1_peer_op op = new(kind, addr, kind == PeerWrite ? unique_data() : '0, mask);
      p.peer.push_back(op);
      p.peer_at.push_back(at);
    endfunction

    function void fence_all(mkl1_phase p);
      for (int t = 0; t < threads; t++) void'(add(p, t, OpFence, '0));
    endfunction

    // A random access of any kind to one of the given words
    function mkl1_core_op random_access(mkl1_phase p, int unsigned t, paddr_t pool[$], int unsigned mix);
      paddr_t addr = pool[$urandom_range(pool.size() - 1, 0)];
      int unsigned pick = $urandom_range(99, 0);
      size_e size = size_e'($urandom_range(3, 0));
      size_e atomic_size = $urandom_range(1, 0) ? SizeWord : SizeDouble;
      paddr_t atomic_addr = {addr[PaddrWidth-1:3], 3'b000} | (atomic_size == SizeWord && $urandom_range(1, 0) ? 4 : 0);
      addr[2:0] = 3'($urandom_range(7, 0)) & ~3'((1 << size) - 1);
      if (mix == 0 || pick < 40) return load(p, t, addr, size);
      if (pick < 75) begin
        if ($urandom_range(3, 0) == 0) return store_mask(p, t, addr, byte_mask_t'($urandom_range(255, 0)));
        return store(p, t, addr, size);
      end
      if (pick < 80) return add(p, t, OpFence, '0);
      if (pick < 86) return add(p, t, OpAmo, atomic_addr, atomic_size, 1'b0, amo_e'($urandom_range(8, 0)));
      if (pick < 90) return add(p, t, OpLr, atomic_addr, atomic_size, $urandom_range(1, 0));
      if (pick < 94) return add(p, t, OpSc, atomic_addr, atomic_size);
      if (pick < 96) return add(p, t, $urandom_range(1, 0) ? OpPrefetchR : OpPrefetchW, addr);
      if (pick < 98) return add(p, t, OpCboClean, addr);
      return add(p, t, OpCboInval, addr);
    endfunction

    // RUNNING
    function void advance(longint unsigned cycle);
      while (current < phases.size()) begin
        mkl1_phase p = phases[current];
        if (!started) begin
          if (cycle < ready_cycle + p.gap) return;
          started = 1'b1;
          start_cycle = cycle;
        end
        if (!phase_finished(p)) return;
        current++;
        started = 1'b0;
        ready_cycle = cycle;
      end
    endfunction

    virtual function bit phase_finished(mkl1_phase p);
      if (p.done_count < p.total) return 1'b0;
      if (p.peer_next < p.peer.size()) return 1'b0;
      foreach (p.peer[i]) if (p.peer[i].kind != PeerEvict && p.peer[i].cycle == 0) return 1'b0;
      return 1'b1;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_phase p;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      if (p.next[thread] >= p.ops[thread].size()) return null;
      return p.ops[thread][p.next[thread]++];
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (current < phases.size()) phases[current].done_count++;
      check(op);
    endfunction

    // Test-specific check of each completed request
    virtual function void check(mkl1_core_op op);
    endfunction

    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      mkl1_phase p;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      if (p.peer_next >= p.peer.size()) return null;
      if (cycle < start_cycle + p.peer_at[p.peer_next]) return null;
      return p.peer[p.peer_next++];
    endfunction

    virtual function bit done();
      return current >= phases.size();
    endfunction

    function void test_error(string message);
      $error("test: %s", message);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------------
  // Knobs: lines in the pool, sets they spread over, requests per thread,
  // operation mix (0 loads only) and peer traffic.
  class random_test extends mkl1_test_base;
    int unsigned lines = 24;
    int unsigned spread = 4;
    int unsigned length = 150;
    int unsigned mix = 1;
    int unsigned peer_pct = 0;
    int unsigned chunks = 1;

    virtual function void build();
      paddr_t pool[$];
      int unsigned value;
      if ($value$plusargs("test_lines=%d", value)) lines = value;
      if ($value$plusargs("test_length=%d", value)) length = value;
      if ($value$plusargs("test_spread=%d", value)) spread = value;
      for (int l = 0; l < lines; l++)
      for (int w = 0; w < WordsPerLine; w += 3) pool.push_back(word_address(l, (l % spread) * 5 % sets, w));
      for (int c = 0; c < chunks; c++) begin
        mkl1_phase p = phase(c == 0 ? 0 : 20);
        for (int t = 0; t < threads; t++)
        for (int i = 0; i < length / chunks; i++) void'(random_access(p, t, pool, mix));
        for (int i = 0; i < peer_pct * length / chunks / 100; i++) begin
          paddr_t addr = pool[$urandom_range(pool.size() - 1, 0)];
          int unsigned pick = $urandom_range(9, 0);
          peer_op(p, pick < 4 ? PeerRead : (pick < 9 ? PeerWrite : PeerEvict), addr,
                  $urandom_range(length * 4, 0), pick < 7 ? '1 : byte_mask_t'($urandom_range(255, 1)));
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DIRECTED TESTS
  // ---------------------------------------------------------------------------
  // Loads and stores from every thread that miss first and then hit.
  class hit_miss_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      mkl1_phase q = phase(10);
      for (int t = 0; t < threads; t++) begin
        for (int l = 0; l < 4; l++) begin
          void'(load(p, t, word_address(t * 4 + l, t * 4 + l)));
          void'(store(p, t, word_address(t * 4 + l, t * 4 + l, 1)));
          void'(load(p, t, word_address(t * 4 + l, t * 4 + l, 1)));
        end
        for (int i = 0; i < 24; i++) begin
          int unsigned owner = $urandom_range(threads - 1, 0);
          paddr_t addr = word_address(owner * 4 + i % 4, owner * 4 + i % 4, $urandom_range(7, 0));
          if (i % 3 == 0) void'(store(q, t, addr));
          else void'(load(q, t, addr));
        end
      end
      fence_all(q);
    endfunction
  endclass

  // Sub-word stores followed at once by loads of the same thread that
  // overlap them, on lines that miss, so the data comes from the store buffer.
  class forward_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 4; round++) begin
        mkl1_phase p = phase(5);
        for (int t = 0; t < threads; t++) begin
          paddr_t base = word_address(40 + round * threads + t, (round * 8 + t) % sets);
          size_e size = size_e'(round);
          void'(store(p, t, base | paddr_t'(round == 0 ? 3 : 0), size));
          void'(load(p, t, base, SizeDouble));
          void'(load(p, t, base | paddr_t'(round == 0 ? 3 : 0), size));
          void'(store_mask(p, t, base, 8'h5a));
          void'(load(p, t, base | 4, SizeWord));
          void'(load(p, t, base, SizeDouble));
          void'(add(p, t, OpFence, '0));
          void'(load(p, t, base, SizeDouble));
        end
      end
    endfunction
  endclass

  // Message passing: data, FENCE, flag by one thread; the other threads
  // poll the flag and then read the data.
  class fence_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 6; round++) begin
        mkl1_phase p = phase(5);
        int unsigned writer = round % threads;
        paddr_t data_addr = word_address(60 + round, round);
        paddr_t flag_addr = word_address(70 + round, round + 8);
        for (int i = 0; i < 4; i++) void'(store(p, writer, data_addr | paddr_t'(i * 8)));
        void'(add(p, writer, OpFence, '0));
        void'(store(p, writer, flag_addr));
        void'(add(p, writer, OpFence, '0));
        for (int t = 0; t < threads; t++) begin
          if (t == writer) continue;
          for (int i = 0; i < 6; i++) begin
            void'(load(p, t, flag_addr));
            void'(add(p, t, OpFence, '0));
            void'(load(p, t, data_addr | paddr_t'((i % 4) * 8)));
          end
        end
      end
    endfunction
  endclass

  // Misaligned loads, LR, SC and AMOs complete with the error flag and no effect.
  class misaligned_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      for (int t = 0; t < threads; t++) begin
        paddr_t base = word_address(80 + t, t);
        void'(store(p, t, base));
        for (int offset = 1; offset < 8; offset++) begin
          void'(load(p, t, base | paddr_t'(offset), SizeDouble));
          if (offset % 4 != 0) void'(load(p, t, base | paddr_t'(offset), SizeWord));
          if (offset % 2 != 0) void'(load(p, t, base | paddr_t'(offset), SizeHalf));
        end
        void'(add(p, t, OpLr, base | 4, SizeDouble));
        void'(add(p, t, OpSc, base | 2, SizeWord));
        void'(add(p, t, OpAmo, base | 1, SizeWord, 1'b0, AmoAdd));
        void'(add(p, t, OpAmo, base | 4, SizeDouble, 1'b0, AmoSwap));
        void'(load(p, t, base));
      end
      fence_all(p);
    endfunction
  endclass

  // A load and a store of two threads to one missing line, one cycle apart,
  // share one MSHR; the store upgrades it. Also three- and eight-way merges.
  class merge_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 12; round++) begin
        mkl1_phase p = phase(3);
        paddr_t line = word_address(100 + round, round * 3 % sets);
        int unsigned first = round % threads;
        int unsigned second = (round + 1) % threads;
        void'(load(p, first, line));
        void'(store(p, second, line | 8));
        if (round % 3 == 2) for (int t = 0; t < threads; t++) if (t != first && t != second) void'(load(p, t, line | 16));
        void'(add(p, second, OpFence, '0));
        void'(load(p, first, line | 8));
      end
    endfunction
  endclass

  // More dirty lines than ways in one set, so dirty victims are written back,
  // then read again.
  class dirty_evict_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      mkl1_phase q = phase(10);
      for (int l = 0; l < ways * 2 + 4; l++) begin
        int unsigned t = l % threads;
        void'(store(p, t, word_address(200 + l, 9)));
        void'(store(p, t, word_address(200 + l, 9, 7)));
      end
      fence_all(p);
      for (int l = 0; l < ways * 2 + 4; l++) begin
        void'(load(q, (l + 3) % threads, word_address(200 + l, 9)));
        void'(load(q, (l + 5) % threads, word_address(200 + l, 9, 7)));
      end
    endfunction
  endclass

  // Peer reads and writes against lines held here in I, S, E and M.
  class snoop_states_test extends mkl1_test_base;
    virtual function void build();
      for (int kind = 0; kind < 2; kind++) begin
        for (int state = 0; state < 4; state++) begin
          paddr_t addr = word_address(300 + kind * 4 + state, 20 + kind * 4 + state);
          mkl1_phase p = phase(4);
          mkl1_phase q;
          mkl1_phase r;
          case (state)
            1: begin
              peer_op(p, PeerRead, addr);
              void'(load(p, 0, addr));
            end
            2: void'(load(p, 0, addr));
            3: begin
              void'(store(p, 0, addr));
              void'(add(p, 0, OpFence, '0));
            end
            default: ;
          endcase
          q = phase(8);
          peer_op(q, kind == 0 ? PeerRead : PeerWrite, addr);
          r = phase(8);
          void'(load(r, 1, addr));
          void'(store(r, 2, addr | 8));
          void'(add(r, 2, OpFence, '0));
          void'(load(r, 3, addr | 8));
        end
      end
    endfunction
  endclass

  // The peer writes a line while loads of several threads wait for its
  // fill; the sweep of delays puts the snoop between fill data and fill
  // completion on some rounds.
  class snoop_fill_race_test extends mkl1_test_base;
    int unsigned first_delay = 20;
    virtual function void build();
      int unsigned latency = settings.l2_latency;
      for (int round = 0; round < 40; round++) begin
        paddr_t addr = word_address(400 + round, round % sets);
        mkl1_phase p = phase(6);
        void'(load(p, round % threads, addr));
        void'(load(p, (round + 1) % threads, addr | 8));
        void'(store(p, (round + 2) % threads, addr | 16));
        peer_op(p, round % 3 == 0 ? PeerRead : PeerWrite, addr | 8, latency - 10 + round);
        void'(add(p, (round + 2) % threads, OpFence, '0));
      end
    endfunction
  endclass

  // A dirty line is pushed out by misses to its set while the peer reads
  // or writes it.
  class evict_snoop_race_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 24; round++) begin
        int unsigned set = 30 + round % 4;
        paddr_t victim = word_address(500 + round, set);
        mkl1_phase p = phase(4);
        mkl1_phase q = phase(0);
        void'(store(p, 0, victim));
        void'(store(p, 0, victim | 56));
        void'(add(p, 0, OpFence, '0));
        for (int l = 0; l < ways + 1; l++) void'(load(q, 1 + l % (threads - 1), word_address(600 + round * 16 + l, set)));
        peer_op(q, round % 2 ? PeerWrite : PeerRead, victim | 56, round * 2);
        void'(load(q, 0, victim));
      end
    endfunction
  endclass

  // LR/SC: single pairs that must succeed, a pair across a thread switch
  // with a SnpShared (keeps the reservation) or SnpUnique (clears it) in
  // between, and SC of another thread clearing a reservation.
  class lrsc_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 16; round++) begin
        paddr_t addr = word_address(700 + round, 40 + round % 8);
        int unsigned t = round % threads;
        mkl1_phase p = phase(4);
        mkl1_phase q;
        mkl1_phase r;
        void'(load(p, t, addr));
        void'(add(p, t, OpLr, addr));
        for (int u = 0; u < threads; u++) if (u != t) void'(load(p, u, word_address(760 + u, 48 + u)));
        q = phase(2);
        case (round % 4)
          1: peer_op(q, PeerRead, addr | 8);
          2: peer_op(q, PeerWrite, addr | 8);
          3: begin
            void'(add(q, (t + 1) % threads, OpLr, addr));
            void'(add(q, (t + 1) % threads, OpSc, addr));
          end
          default: ;
        endcase
        r = phase(0);
        void'(add(r, t, OpSc, addr));
        void'(load(r, (t + 3) % threads, addr));
      end
    endfunction
  endclass

  // Every AMO function at both sizes from every thread on shared words,
  // with peer writes mixed in.
  class amo_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      for (int t = 0; t < threads; t++)
      for (int i = 0; i < 36; i++) begin
        paddr_t addr = word_address(800 + i % 3, 50, i % 2);
        size_e size = i % 4 < 2 ? SizeWord : SizeDouble;
        if (size == SizeWord && (i / 4) % 2) addr |= 4;
        void'(add(p, t, OpAmo, addr, size, 1'b0, amo_e'((i + t) % 9)));
        if (i % 6 == 5) void'(load(p, t, addr & ~paddr_t'(7)));
      end
      for (int i = 0; i < 12; i++) peer_op(p, i % 3 ? PeerWrite : PeerRead, word_address(800 + i % 3, 50, i % 2), i * 40);
    endfunction
  endclass

  // Constrained LR/SC increment loops from every thread on one word while
  // the peer reads and writes the line; each thread must finish its count.
  class lrsc_loop_test extends mkl1_test_base;
    int unsigned successes[MaxThreads];
    int unsigned goal = 8;
    int unsigned attempts[MaxThreads];
    paddr_t addr;
    bit loop_peer = 1'b1;
    mkl1_core_op pending_sc[MaxThreads];

    virtual function void build();
      mkl1_phase p = phase();
      addr = word_address(900, 60);
      if (loop_peer) for (int i = 0; i < 10; i++) peer_op(p, i % 2 ? PeerRead : PeerWrite, addr | 8, 100 + i * 150);
    endfunction

    // The loop is generated as results arrive: LR, then SC of LR + 1.
    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      mkl1_phase p;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      if (p.next[thread] < p.ops[thread].size()) return p.ops[thread][p.next[thread]++];
      if (successes[thread] >= goal || pending_sc[thread] != null) return null;
      if (attempts[thread] > 400) return null;
      op = new(thread, OpLr, addr);
      attempts[thread]++;
      phases[current].total++;
      pending_sc[thread] = op;
      return op;
    endfunction

    virtual function void check(mkl1_core_op op);
      mkl1_core_op sc;
      if (op.op == OpLr) begin
        sc = new(op.thread, OpSc, addr, SizeDouble, op.result + 1);
        phases[current].total++;
        phases[current].ops[op.thread].push_back(sc);
      end else if (op.op == OpSc) begin
        if (op.result == 0) successes[op.thread]++;
        pending_sc[op.thread] = null;
      end
    endfunction

    virtual function bit phase_finished(mkl1_phase p);
      for (int t = 0; t < threads; t++) if (successes[t] < goal && attempts[t] <= 400) return 1'b0;
      return super.phase_finished(p);
    endfunction

    bit reported;
    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!reported)
      for (int t = 0; t < threads; t++)
      if (successes[t] < goal) test_error($sformatf("thread %0d finished %0d of %0d increments in 400 tries", t, successes[t], goal));
      reported = 1'b1;
      return 1'b1;
    endfunction
  endclass

  // Prefetches for reading and writing, then accesses to the same lines,
  // including lines the peer holds.
  class prefetch_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      mkl1_phase q = phase(60);
      for (int t = 0; t < threads; t++) begin
        void'(add(p, t, t % 2 ? OpPrefetchW : OpPrefetchR, word_address(1000 + t, t)));
        void'(add(p, t, OpPrefetchR, word_address(1010 + t, t + 8)));
        if (t < 4) peer_op(p, PeerWrite, word_address(1010 + t, t + 8), 10 * t);
      end
      for (int t = 0; t < threads; t++) begin
        void'(store(q, t, word_address(1000 + t, t, 2)));
        void'(load(q, (t + 1) % threads, word_address(1010 + t, t + 8)));
      end
      fence_all(q);
    endfunction
  endclass

  // CBO clean and invalidate on dirty, clean and absent lines, with stores
  // of other threads right behind them.
  class cbo_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 12; round++) begin
        paddr_t addr = word_address(1100 + round, 10 + round % 6);
        mkl1_phase p = phase(4);
        mkl1_phase q = phase(0);
        if (round % 3 != 2) void'(store(p, 0, addr));
        if (round % 3 == 1) void'(add(p, 0, OpFence, '0));
        void'(add(q, 1, round % 2 ? OpCboInval : OpCboClean, addr));
        void'(store(q, 2, addr | 8));
        void'(load(q, 3, addr));
        void'(add(q, 1, OpFence, '0));
        void'(add(q, 2, OpFence, '0));
        if (round % 4 == 3) peer_op(q, PeerRead, addr, 6);
        void'(load(q, 1, addr | 8));
      end
    endfunction
  endclass

  // Requests from the first cycle after reset, then resets in mid-traffic
  // (set by +reset_at), with the peer running.
  class reset_test extends random_test;
    virtual function void configure(mkl1_tb_config settings);
      lines = 16;
      length = 300;
      peer_pct = 20;
      chunks = 3;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // DESIGN REVIEW CASES
  // ---------------------------------------------------------------------------
  // DR-1: full-word drains of owned entries while the line is read out by
  // an eviction or a snoop.
  class dr01_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 20; round++) begin
        paddr_t line = word_address(1200 + round, 12);
        mkl1_phase p = phase(2);
        void'(store(p, 0, line));
        void'(add(p, 0, OpFence, '0));
        for (int i = 0; i < 4; i++) void'(store(p, 1, line | paddr_t'(i * 8)));
        for (int l = 0; l < ways; l++) void'(load(p, 2 + l % 5, word_address(1300 + round * 8 + l, 12)));
        peer_op(p, PeerRead, line | 8, 5 + round);
        void'(add(p, 1, OpFence, '0));
      end
    endfunction
  endclass

  // DR-2: a load and another thread's drain on one word, the case of a
  // stale scrub. A single-bit error cannot be injected from the ports, so
  // this runs the traffic only.
  class dr02_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      for (int i = 0; i < 40; i++) begin
        paddr_t addr = word_address(1400 + i % 4, 14 + i % 4, i % 8);
        void'(load(p, i % threads, addr));
        void'(store(p, (i + 1) % threads, addr, SizeHalf));
      end
      fence_all(p);
    endfunction
  endclass

  // DR-3 and review case 4: LR loops of every thread on one line with peer
  // writes to it.
  class dr03_test extends lrsc_loop_test;
    virtual function void configure(mkl1_tb_config settings);
      goal = 4;
    endfunction
  endclass

  // DR-6: two threads miss on one line in consecutive cycles.
  class dr06_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 24; round++) begin
        mkl1_phase p = phase(2);
        paddr_t line = word_address(1500 + round, round % sets);
        for (int k = 0; k < 2 + round % 3; k++) begin
          int unsigned t = (round + k) % threads;
          if (k == 1 && round % 2) void'(store(p, t, line | paddr_t'(k * 8)));
          else void'(load(p, t, line | paddr_t'(k * 8)));
        end
      end
    endfunction
  endclass

  // DR-7: two threads hold reservations on one line; the SC of one must
  // make the SC of the other fail.
  class dr07_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 20; round++) begin
        paddr_t addr = word_address(1600 + round, 16 + round % 4);
        int unsigned a = round % threads;
        int unsigned b = (round + 1 + round % 3) % threads;
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(round % 5);
        void'(add(p, a, OpLr, addr));
        void'(add(p, b, OpLr, addr));
        void'(add(q, b, OpSc, addr));
        void'(add(q, a, OpSc, addr));
      end
    endfunction
  endclass

  // DR-8: an upgrade from S loses its copy to a peer write before Comp.
  class dr08_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 30; round++) begin
        paddr_t addr = word_address(1700 + round, 20 + round % 4);
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(0);
        peer_op(p, PeerRead, addr | 8);
        void'(load(p, 0, addr));
        void'(store(q, 1, addr));
        peer_op(q, PeerWrite, addr | 8, round % 15);
        for (int l = 0; l < 3; l++) void'(load(q, 2 + l, word_address(1800 + round * 4 + l, 20 + round % 4)));
        void'(add(q, 1, OpFence, '0));
        void'(load(q, 0, addr | 8));
      end
    endfunction
  endclass

  // DR-9 and review case 2: a store behind a WriteClean, with a peer read
  // of the line in between and the request link slowed.
  class dr09_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 20; round++) begin
        paddr_t addr = word_address(1900 + round, 24 + round % 4);
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(0);
        void'(store(p, 0, addr));
        void'(add(p, 0, OpFence, '0));
        void'(add(q, 0, OpCboClean, addr));
        void'(store(q, 1, addr));
        void'(add(q, 1, OpFence, '0));
        peer_op(q, PeerRead, addr, 2 + round % 10);
        void'(load(q, 2, addr));
      end
    endfunction
  endclass

  // DR-10: sub-word stores and loads of every thread in one word group, with
  // peer reads of dirty lines.
  class dr10_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      for (int t = 0; t < threads; t++)
      for (int i = 0; i < 40; i++) begin
        paddr_t addr = word_address(2000 + i % 6, 28 + i % 2, (i % 4) * 2) | paddr_t'(t % 4 * 2);
        if (i % 2) void'(store(p, t, addr, SizeHalf));
        else void'(load(p, t, addr & ~paddr_t'(7)));
      end
      for (int i = 0; i < 12; i++) peer_op(p, PeerRead, word_address(2000 + i % 6, 28 + i % 2), 20 + i * 25);
      fence_all(p);
    endfunction
  endclass

  // DR-12: four snoops in a row, the first three to dirty lines; the
  // drain at the end of the test sends them together.
  class dr12_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      for (int l = 0; l < 4; l++) begin
        if (l < 3) void'(store(p, l, word_address(2100 + l, 32 + l)));
        else void'(load(p, l, word_address(2100 + l, 32 + l)));
      end
      fence_all(p);
    endfunction
  endclass

  // DR-13: an all-hit stream in one word group with sub-word stores; prints
  // the access rate, a known limit.
  class dr13_test extends mkl1_test_base;
    longint unsigned first_complete;
    longint unsigned last_complete;
    longint unsigned measured;
    virtual function void build();
      mkl1_phase warm = phase();
      mkl1_phase p = phase(10);
      for (int t = 0; t < threads; t++) void'(store(warm, t, word_address(2200 + t, 36 + t)));
      fence_all(warm);
      for (int t = 0; t < threads; t++)
      for (int i = 0; i < 100; i++) begin
        paddr_t addr = word_address(2200 + t, 36 + t, (i % 4) * 2);
        if (i % 4 == 3) void'(store(p, t, addr | paddr_t'(i % 8), SizeByte));
        else void'(load(p, t, addr));
      end
    endfunction
    virtual function void check(mkl1_core_op op);
      if (current != 1) return;
      if (measured == 0) first_complete = op.complete_cycle;
      last_complete = op.complete_cycle;
      measured++;
      if (measured == threads * 100)
        $display("test: one-word-group hit stream, %0d accesses in %0d cycles", measured,
                 last_complete - first_complete + 1);
    endfunction
  endclass

  // Review case 1: stores to a line marked evicting while every write-back
  // buffer is busy.
  class rv2_case1_test extends mkl1_test_base;
    virtual function void build();
      mkl1_phase p = phase();
      mkl1_phase q = phase(0);
      for (int l = 0; l < ways; l++) begin
        void'(store(p, l % threads, word_address(2300 + l, 44)));
        void'(store(p, l % threads, word_address(2400 + l, 45)));
      end
      fence_all(p);
      for (int l = 0; l < ways; l++) begin
        void'(load(q, 0, word_address(2500 + l, 44)));
        void'(load(q, 1, word_address(2600 + l, 45)));
        void'(store(q, 2 + l % 6, word_address(2300 + l, 44, 1)));
        void'(store(q, 2 + (l + 1) % 6, word_address(2400 + l, 45, 1)));
      end
      fence_all(q);
    endfunction
  endclass

  // Review case 3: a store upgrades an S line while the line is
  // invalidated by CBO.
  class rv2_case3_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 16; round++) begin
        paddr_t addr = word_address(2700 + round, 46 + round % 2);
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(0);
        peer_op(p, PeerRead, addr | 8);
        void'(load(p, 0, addr));
        void'(store(q, 1, addr));
        void'(add(q, 2, OpCboInval, addr));
        void'(add(q, 1, OpFence, '0));
        void'(add(q, 2, OpFence, '0));
        void'(load(q, 3, addr));
      end
    endfunction
  endclass

  // Review case 5: eight threads park on one line; the peer asks for it
  // right after the fill while other snoops keep the pipeline busy.
  class rv2_case5_test extends mkl1_test_base;
    virtual function void build();
      int unsigned latency = settings.l2_latency;
      for (int round = 0; round < 10; round++) begin
        paddr_t addr = word_address(2800 + round, 50 + round % 4);
        mkl1_phase p = phase(4);
        for (int t = 0; t < threads; t++) void'(load(p, t, addr | paddr_t'(t * 8)));
        peer_op(p, PeerWrite, addr | 8, latency + 4 + round);
      end
    endfunction
  endclass


  // ---------------------------------------------------------------------------
  // RECONFIGURATION THROUGH APB
  // ---------------------------------------------------------------------------
  localparam logic [11:0] WayCmdAddr = 12'h024;
  localparam logic [11:0] WayStatusAddr = 12'h028;
  localparam logic [11:0] PartMaskAddr = 12'h080;

  // Dirty lines in every way of many sets and all threads streaming over
  // them while ways are disabled and enabled again. Sweeps also clear
  // reservations without a trace at the ports, so SC results are not held
  // to success here.
  class way_change_test extends mkl1_test_base;
    int unsigned order[$] = {3};
    int unsigned limit = 20000;
    bit apb_done;
    int unsigned partition_thread = MaxThreads;

    virtual function void configure(mkl1_tb_config settings);
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    virtual function void build();
      mkl1_phase warm = phase();
      mkl1_phase p = phase(0);
      for (int l = 0; l < ways * 4; l++) void'(store(warm, l % threads, word_address(3000 + l, l % 4)));
      fence_all(warm);
      for (int t = 0; t < threads; t++)
      for (int i = 0; i < 200; i++) begin
        paddr_t addr = word_address(3000 + (i * 7 + t) % (ways * 6), (i * 7 + t) % (ways * 6) % 4, i % 8);
        if (i % 3 == 0) void'(store(p, t, addr));
        else void'(load(p, t, addr));
      end
    endfunction

    task change_way(mkl1_apb_access apb, int unsigned way, bit disable_way);
      logic [31:0] status;
      bit error;
      int unsigned waited = 0;
      apb.write(WayCmdAddr, {23'h0, disable_way, 5'h0, 3'(way)}, error);
      if (error) test_error($sformatf("WAY_CMD write for way %0d answered with PSLVERR", way));
      do begin
        apb.wait_cycles(4);
        waited += 5;
        apb.read(WayStatusAddr, status, error);
      end while (status[0] && waited < limit);
      if (status[0]) test_error($sformatf("way %0d %s still busy after %0d cycles", way,
                                          disable_way ? "disable" : "enable", waited));
      else $display("test: way %0d %s finished in about %0d cycles", way,
                    disable_way ? "disable" : "enable", waited);
      if (status[1]) test_error($sformatf("way %0d %s was refused", way, disable_way ? "disable" : "enable"));
      if (disable_way && status[8+way] !== 1'b1) test_error($sformatf("way %0d is not listed as disabled", way));
    endtask

    virtual task run_apb(mkl1_apb_access apb);
      bit error;
      apb.wait_cycles(200);
      if (partition_thread < threads)
        apb.write(PartMaskAddr + 12'(4 * partition_thread), 32'(1 << order[0]), error);
      foreach (order[i]) change_way(apb, order[i], 1'b1);
      apb.wait_cycles(100);
      foreach (order[i]) change_way(apb, order[i], 1'b0);
      if (partition_thread < threads) apb.write(PartMaskAddr + 12'(4 * partition_thread), 32'hff, error);
      apb_done = 1'b1;
    endtask

    virtual function bit done();
      return apb_done && super.done();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  class mkl1_test_maker extends mkl1_program_maker;
    virtual function mkl1_program create(string name);
      random_test r;
      case (name)
        "hit_miss": begin hit_miss_test t = new(); return t; end
        "forward": begin forward_test t = new(); return t; end
        "fence": begin fence_test t = new(); return t; end
        "misaligned": begin misaligned_test t = new(); return t; end
        "merge": begin merge_test t = new(); return t; end
        "dirty_evict": begin dirty_evict_test t = new(); return t; end
        "snoop_states": begin snoop_states_test t = new(); return t; end
        "snoop_fill_race": begin snoop_fill_race_test t = new(); return t; end
        "evict_snoop_race": begin evict_snoop_race_test t = new(); return t; end
        "lrsc": begin lrsc_test t = new(); return t; end
        "lrsc_loop": begin lrsc_loop_test t = new(); return t; end
        "amo": begin amo_test t = new(); return t; end
        "prefetch": begin prefetch_test t = new(); return t; end
        "cbo": begin cbo_test t = new(); return t; end
        "reset": begin reset_test t = new(); return t; end
        "dr01_drain_readout": begin dr01_test t = new(); return t; end
        "dr02_scrub_drain": begin dr02_test t = new(); return t; end
        "dr03_chained_holds": begin dr03_test t = new(); return t; end
        "dr06_one_line_two_ways": begin dr06_test t = new(); return t; end
        "dr07_sc_clears_reservation": begin dr07_test t = new(); return t; end
        "dr08_upgrade_loses_copy": begin dr08_test t = new(); return t; end
        "dr09_store_after_writeclean": begin dr09_test t = new(); return t; end
        "dr10_rmw_lock": begin dr10_test t = new(); return t; end
        "dr12_snoop_burst": begin dr12_test t = new(); return t; end
        "dr13_word_group_stores": begin dr13_test t = new(); return t; end
        "rv2_case1_evicting_store": begin rv2_case1_test t = new(); return t; end
        "rv2_case3_upgrade_invalidate": begin rv2_case3_test t = new(); return t; end
        "rv2_case5_merged_park": begin rv2_case5_test t = new(); return t; end
        "dr04_sweep_progress": begin way_change_test t = new(); return t; end
        "dr11_empty_partition": begin
          way_change_test t = new();
          t.partition_thread = 0;
          return t;
        end
        "way_disable_fill": begin
          way_change_test t = new();
          t.order = {0, 5, 7, 2};
          return t;
        end
        default: ;
      endcase
      r = new();
      case (name)
        "random_mix": ;
        "random_loads": r.mix = 0;
        "random_hot": begin
          r.lines = 4;
          r.spread = 2;
        end
        "random_peer": r.peer_pct = 40;
        "random_set_conflict": begin
          r.lines = 40;
          r.spread = 1;
        end
        "random_long": begin
          r.length = 600;
          r.chunks = 4;
          r.peer_pct = 10;
        end
        default: return null;
      endcase
      return r;
    endfunction
  endclass

  function automatic void test_names(ref string names[$]);
    names = {
      "hit_miss", "forward", "fence", "misaligned", "merge", "dirty_evict", "snoop_states",
      "snoop_fill_race", "evict_snoop_race", "lrsc", "lrsc_loop", "amo", "prefetch", "cbo", "reset",
      "dr01_drain_readout", "dr02_scrub_drain", "dr03_chained_holds", "dr06_one_line_two_ways",
      "dr07_sc_clears_reservation", "dr08_upgrade_loses_copy", "dr09_store_after_writeclean",
      "dr10_rmw_lock", "dr12_snoop_burst", "dr13_word_group_stores", "rv2_case1_evicting_store",
      "rv2_case3_upgrade_invalidate", "rv2_case5_merged_park", "dr04_sweep_progress",
      "dr11_empty_partition", "way_disable_fill", "random_mix", "random_loads",
      "random_hot", "random_peer", "random_set_conflict", "random_long"
    };
  endfunction

  function automatic void register_tests();
    mkl1_test_maker maker = new();
    string names[$];
    test_names(names);
    foreach (names[i]) mkl1_test_registry::add_test(names[i], maker);
    mkl1_test_registry::add_observer(mkl1_ref_pkg::make_checker());
  endfunction

endpackage
