// Directed and random top-level test programs of the cache.
package mkl1_tests_pkg;

  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;
  import mkl1_pf_pkg::*;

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
    int unsigned open_phases = 32'hffff_ffff;  // later phases wait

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
      // sign_extend means nothing to an AMO, so it follows a data bit to
      // catch a block that reads it
      if (kind == OpAmo) op.sign_extend = data[0];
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

    // A random access to one of the given words: mix 0 loads only, 1 any
    // kind, 2 loads and stores
    function mkl1_core_op random_access(mkl1_phase p, int unsigned t, paddr_t pool[$], int unsigned mix);
      paddr_t addr = pool[$urandom_range(pool.size() - 1, 0)];
      int unsigned pick = $urandom_range(99, 0);
      size_e size = size_e'($urandom_range(3, 0));
      size_e atomic_size = $urandom_range(1, 0) ? SizeWord : SizeDouble;
      paddr_t atomic_addr = {addr[PaddrWidth-1:3], 3'b000} | (atomic_size == SizeWord && $urandom_range(1, 0) ? 4 : 0);
      addr[2:0] = 3'($urandom_range(7, 0)) & ~3'((1 << size) - 1);
      if (mix == 0 || pick < 40) return load(p, t, addr, size);
      if (pick < 75 || mix == 2) begin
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
      while (current < phases.size() && current < open_phases) begin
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
      mkl1_tb_pkg::mkl1_tb_log::error("test", message);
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

  // LR/SC: single pairs that must succeed, a pair across a thread switch
  // with a SnpShared (keeps the reservation) or SnpUnique (clears it) in
  // between, and SC of another thread clearing a reservation.
  class lrsc_test extends mkl1_test_base;
    // The home grants some clean reads in S at random, and such a line draws
    // no SnpShared, so there are three times the rounds that the counts need.
    int unsigned rounds = 48;

    virtual function void build();
      for (int round = 0; round < rounds; round++) begin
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


  // A reservation is cleared by another thread's AMO or store to the line
  // and, with removal set, by a CBO invalidate of it and by its eviction, so
  // the SC that follows must fail.
  class lr_write_clears_test extends mkl1_test_base;
    mkl1_core_op late_sc[$];
    bit removal;

    virtual function void build();
      for (int round = 0; round < 16; round++) begin
        paddr_t addr = word_address(7500 + round, 52 + round % 4, round % 8);
        int unsigned a = round % threads;
        int unsigned b = (round + 3) % threads;
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(2);
        mkl1_phase r = phase(2);
        void'(add(p, a, OpLr, addr));
        case (round % 2 + (removal ? 2 : 0))
          0: begin
            void'(store(q, b, addr | paddr_t'(round % 4 * 2), SizeHalf));
            void'(add(q, b, OpFence, '0));
          end
          1: void'(add(q, b, OpAmo, addr, SizeDouble, 1'b0, amo_e'(round % 9)));
          2: begin
            void'(add(q, b, OpCboInval, addr));
            void'(add(q, b, OpFence, '0));
          end
          default: for (int l = 0; l <= ways; l++) void'(load(q, b, word_address(7520 + round * 16 + l, 52 + round % 4)));
        endcase
        late_sc.push_back(add(r, a, OpSc, addr));
      end
    endfunction

    virtual function void check(mkl1_core_op op);
      if (op.op == OpSc && op.result != 1 && op inside {late_sc})
        test_error($sformatf("%s succeeded after another thread wrote, invalidated or evicted its line", op.image()));
    endfunction
  endclass

  // Misses of four threads to four lines at once, so several MSHRs are busy,
  // and a store and a load of other threads joining each of them.
  class merge_busy_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 8; round++) begin
        mkl1_phase p = phase(3);
        for (int k = 0; k < 4 && k < threads; k++) begin
          paddr_t line = word_address(7600 + round * 4 + k, (round * 4 + k) % sets);
          int unsigned first = (k + round) % threads;
          int unsigned second = (k + round + 4) % threads;
          void'(load(p, first, line | paddr_t'(8 * k)));
          void'(store(p, second, line | paddr_t'(8 * (k + 1))));
          void'(load(p, second, line | paddr_t'(8 * (k + 2))));
        end
        for (int t = 0; t < threads; t++) void'(add(p, t, OpFence, '0));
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
  // PORT LOG
  // ---------------------------------------------------------------------------
  // What the testbench saw at the ports, kept for the register and
  // reconfiguration tests. Counts run from the start of the test.
  class port_log extends mkl1_observer;
    longint unsigned accepts[MaxThreads];
    longint unsigned completes[MaxThreads];
    longint unsigned parks[MaxThreads];
    longint unsigned load_parks[MaxThreads];
    longint unsigned replays[MaxThreads];
    longint unsigned wakes[MaxThreads];
    longint unsigned last_complete[MaxThreads];
    longint unsigned last_park[MaxThreads];
    longint unsigned last_wake[MaxThreads];
    longint unsigned total_completes;
    longint unsigned fills;
    longint unsigned comps;
    longint unsigned poisoned_beats;
    longint unsigned snoops;
    longint unsigned release_cycle;
    longint unsigned resets;
    bit in_reset = 1'b1;
    longint unsigned open_read[line_addr_t];
    mkl1_link_msg requests[$];  // L1-to-L2 requests

    virtual function void reset(longint unsigned cycle, bit asserted);
      in_reset = asserted;
      if (asserted) begin
        resets++;
        open_read.delete();
      end else begin
        release_cycle = cycle;
      end
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      accepts[op.thread]++;
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      case (outcome)
        OutComplete: begin
          completes[op.thread]++;
          total_completes++;
          last_complete[op.thread] = cycle;
        end
        OutPark: begin
          parks[op.thread]++;
          last_park[op.thread] = cycle;
          if (op.op == OpLoad) load_parks[op.thread]++;
        end
        default: replays[op.thread]++;
      endcase
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      wakes[thread]++;
      last_wake[thread] = cycle;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      case (msg.link)
        LinkReq: begin
          requests.push_back(msg);
          if (msg.req.op inside {ReqReadShared, ReqReadUnique}) open_read[msg.line] = msg.cycle;
        end
        LinkL2Dat: begin
          if (msg.l2_dat.beat == 1'b0) fills++;
          else open_read.delete(msg.line);
          if (msg.l2_dat.poison != '0) poisoned_beats++;
        end
        LinkSnp: snoops++;
        LinkL2Rsp: if (msg.l2_rsp.op == RspComp) comps++;
        default: ;
      endcase
    endfunction

    // L1-to-L2 requests of one kind for one line in [from, to]
    function int unsigned sent(l2_req_op_e op, line_addr_t line, longint unsigned from,
                               longint unsigned to = 64'hffff_ffff_ffff_ffff);
      int unsigned count = 0;
      foreach (requests[i])
      if (requests[i].req.op == op && requests[i].line == line && requests[i].cycle >= from &&
          requests[i].cycle <= to)
        count++;
      return count;
    endfunction

    function int unsigned sent_any(l2_req_op_e op, longint unsigned from,
                                   longint unsigned to = 64'hffff_ffff_ffff_ffff);
      int unsigned count = 0;
      foreach (requests[i]) if (requests[i].req.op == op && requests[i].cycle >= from && requests[i].cycle <= to) count++;
      return count;
    endfunction

    function int unsigned reads_of(line_addr_t line, longint unsigned from);
      return sent(ReqReadShared, line, from) + sent(ReqReadUnique, line, from);
    endfunction
  endclass

  port_log ports;
  mkl1_ref_pkg::mkl1_ref_checker ref_checker;

  function automatic line_addr_t line_of(paddr_t addr);
    return addr[PaddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic longint unsigned now();
    return mkl1_tb_pkg::mkl1_tb_log::cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam logic [11:0] IdAddr = 12'h000;
  localparam logic [11:0] VersionAddr = 12'h004;
  localparam logic [11:0] BuildAddr = 12'h008;
  localparam logic [11:0] GeometryAddr = 12'h00C;
  localparam logic [11:0] StatusAddr = 12'h010;
  localparam logic [11:0] WayEnableAddr = 12'h020;
  localparam logic [11:0] ThreadParkAddr = 12'h030;
  localparam logic [11:0] ThreadQuiescedAddr = 12'h034;
  localparam logic [11:0] MaintCmdAddr = 12'h040;
  localparam logic [11:0] MaintAddrLoAddr = 12'h044;
  localparam logic [11:0] MaintAddrHiAddr = 12'h048;
  localparam logic [11:0] MaintStatusAddr = 12'h04C;
  localparam logic [11:0] PrefetchCtrlAddr = 12'h050;
  localparam logic [11:0] WayPredictAddr = 12'h054;
  localparam logic [11:0] ErrStatusAddr = 12'h100;
  localparam logic [11:0] ErrIrqEnableAddr = 12'h104;
  localparam logic [11:0] ErrLogInfoAddr = 12'h108;
  localparam logic [11:0] ErrLogAddrLoAddr = 12'h10C;
  localparam logic [11:0] ErrLogAddrHiAddr = 12'h110;
  localparam logic [11:0] ErrRetireAddr = 12'h114;
  localparam logic [11:0] ErrCountAddr = 12'h120;
  localparam logic [11:0] ErrWayCountAddr = 12'h140;
  localparam logic [11:0] CounterCtrlAddr = 12'h200;
  localparam logic [11:0] CounterAddr = 12'h400;

  localparam logic [31:0] IdValue = 32'h4D4B_4C31;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned ErrKinds = 5;  // the bits of ERR_STATUS
  localparam int unsigned Counters = NumCounters;

  // Counter numbers
  localparam int unsigned CountAccess = 0;
  localparam int unsigned CountHit = 8;
  localparam int unsigned CountMiss = 16;
  localparam int unsigned CountPark = 24;
  localparam int unsigned CountWake = 32;
  localparam int unsigned CountReplay = 40;
  localparam int unsigned CountSnoop = 48;
  localparam int unsigned CountFill = 50;
  localparam int unsigned CountPrefetchDrop = 54;
  localparam int unsigned CountError = 56;
  localparam int unsigned CountPfPass = 57;
  localparam int unsigned CountPfSent = 58;
  localparam int unsigned CountPfDrop = 59;
  localparam int unsigned CountPfUseful = 60;
  localparam int unsigned CountPfLate = 61;

  // MAINT_CMD operations
  localparam logic [1:0] MaintClean = 2'd0;
  localparam logic [1:0] MaintInval = 2'd1;
  localparam logic [1:0] MaintFlush = 2'd2;

  // Addresses that no register decodes. ERR_COUNT is left out, because the
  // map does not bound its kinds below ERR_WAY_COUNT.
  localparam logic [11:0] Unmapped[19] = '{
    12'h014, 12'h018, 12'h01C, 12'h02C, 12'h038, 12'h03C, 12'h058, 12'h07C, 12'h0A0, 12'h0FC,
    12'h118, 12'h11C, 12'h160, 12'h1FC, 12'h204, 12'h3FC, 12'h500, 12'h800, 12'hFFC
  };

  // ---------------------------------------------------------------------------
  // APB TEST BASE
  // ---------------------------------------------------------------------------
  // Phases from open_phases on wait until the APB program opens them.
  virtual class apb_test extends mkl1_test_base;
    mkl1_apb_access bus;
    bit apb_done;

    virtual function void setup(mkl1_tb_config settings);
      open_phases = 0;
      super.setup(settings);
    endfunction

    pure virtual task apb_program(mkl1_apb_access apb);

    // The program starts in the release cycle of the first reset.
    virtual task run_apb(mkl1_apb_access apb);
      bus = apb;
      bus.wait_cycles(1);
      apb_program(apb);
      open_phases = phases.size();
      apb_done = 1'b1;
    endtask

    virtual function bit done();
      return apb_done && super.done();
    endfunction

    // ACCESSES
    // The driver sets up a transfer in the cycle after it is asked and the
    // access phase follows, so a transfer without wait states returns three
    // cycles after the call.
    task check_wait_states(logic [11:0] addr, longint unsigned start);
      if (now() - start != 3)
        test_error($sformatf("access to %03h took %0d cycles from its request, expected 3 (no wait states)", addr,
                             now() - start));
    endtask

    task reg_read(logic [11:0] addr, output logic [31:0] data);
      bit error;
      longint unsigned start = now();
      bus.read(addr, data, error);
      if (error) test_error($sformatf("read of %03h answered with PSLVERR", addr));
      check_wait_states(addr, start);
    endtask

    task reg_write(logic [11:0] addr, logic [31:0] data);
      bit error;
      longint unsigned start = now();
      bus.write(addr, data, error);
      if (error) test_error($sformatf("write of %08h to %03h answered with PSLVERR", data, addr));
      check_wait_states(addr, start);
    endtask

    task expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
      logic [31:0] data;
      reg_read(addr, data);
      if (data !== expected) test_error($sformatf("%s at %03h reads %08h, expected %08h", what, addr, data, expected));
    endtask

    // Opens phases up to count and waits until they have finished.
    task run_phases(int unsigned count);
      open_phases = count;
      while (current < count) bus.wait_cycles(4);
    endtask

    // WAYS
    // Starts a way change, waits for busy to fall and returns the
    // final status and the cycles from the write to the read that saw it.
    task way_change(int unsigned way, bit disable_way, output logic [31:0] status,
                    output longint unsigned took, input int unsigned limit = 20000);
      longint unsigned start;
      reg_write(WayCmdAddr, {23'h0, disable_way, 5'h0, 3'(way)});
      start = now();
      do reg_read(WayStatusAddr, status); while (status[0] && now() - start < limit);
      took = now() - start;
      if (status[0]) test_error($sformatf("way %0d %s still busy after %0d cycles", way,
                                          disable_way ? "disable" : "enable", took));
    endtask

    task expect_way_change(int unsigned way, bit disable_way);
      logic [31:0] status;
      longint unsigned took;
      way_change(way, disable_way, status, took);
      if (status[1]) test_error($sformatf("way %0d %s refused", way, disable_way ? "disable" : "enable"));
      if (status[8+way] !== disable_way)
        test_error($sformatf("way %0d is%s listed as disabled after its %s", way, disable_way ? " not" : "",
                             disable_way ? "disable" : "enable"));
      $display("test: way %0d %s finished, busy seen low %0d cycles after the command", way,
               disable_way ? "disable" : "enable", took);
    endtask

    task set_masks(logic [7:0] masks[MaxThreads]);
      for (int t = 0; t < threads; t++) reg_write(PartMaskAddr + 12'(4 * t), 32'(masks[t]));
    endtask

    task all_masks(logic [7:0] mask);
      for (int t = 0; t < threads; t++) reg_write(PartMaskAddr + 12'(4 * t), 32'(mask));
    endtask

    // MAINTENANCE
    task maintain(logic [31:0] command, int unsigned limit = 20000);
      logic [31:0] status;
      longint unsigned start;
      reg_write(MaintCmdAddr, command);
      start = now();
      do reg_read(MaintStatusAddr, status); while (status[0] && now() - start < limit);
      if (status[0]) test_error($sformatf("maintenance %08h still busy after %0d cycles", command, now() - start));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // REGISTER TESTS
  // ---------------------------------------------------------------------------
  // Reset values, read-back of every writable field, read-only and unmapped
  // addresses, in the full and the minimal build. The first read is set up
  // in the first cycle after the internal reset ends: rst_ni rises after the
  // edge before the testbench's release cycle, and the synchronizer lets go
  // on the second edge after that, at release + 1.
  class reg_reset_test extends apb_test;
    virtual function void build();
      mkl1_phase p = phase(0);
      // a little traffic after the register checks, with every thread
      for (int t = 0; t < threads; t++) begin
        void'(store(p, t, word_address(5000 + t, t)));
        void'(load(p, t, word_address(5000 + t, t)));
      end
    endfunction

    // Called in the release cycle, or during reset with a one-cycle wait
    // that ends there, so the read's setup phase follows at release + 1.
    task first_access(string when);
      logic [31:0] data;
      bit error;
      if (ports.in_reset) bus.wait_cycles(1);
      if (now() != ports.release_cycle) test_error($sformatf("first access after %s not aligned to the release", when));
      bus.read(IdAddr, data, error);
      if (error || data !== IdValue)
        test_error($sformatf("first ID read after %s: data %08h error %0d", when, data, error));
      if (now() != ports.release_cycle + 3)
        test_error($sformatf("first ID read after %s finished at cycle %0d, reset released at %0d: expected %0d without wait states",
                             when, now(), ports.release_cycle, ports.release_cycle + 3));
    endtask

    task check_readonly();
      logic [31:0] geometry;
      logic [31:0] build_value;
      build_value = {28'h0, settings.prefetch, settings.counters, settings.partition, settings.secded};
      geometry = {8'($clog2(sets)), 8'(settings.mshrs), 8'(ways), 8'(threads)};
      expect_reg(IdAddr, IdValue, "ID");
      expect_reg(VersionAddr, VersionValue, "VERSION");
      expect_reg(BuildAddr, build_value, "BUILD");
      expect_reg(GeometryAddr, geometry, "GEOMETRY");

      // writes to read-only registers are ignored without an error
      reg_write(IdAddr, ~IdValue);
      reg_write(VersionAddr, 32'hffff_ffff);
      reg_write(BuildAddr, 32'hffff_ffff);
      reg_write(GeometryAddr, 32'h0);
      reg_write(WayEnableAddr, 32'h0);
      reg_write(ThreadQuiescedAddr, 32'hff);
      reg_write(ErrLogInfoAddr, 32'hffff_ffff);
      reg_write(CounterAddr, 32'h1234);
      expect_reg(IdAddr, IdValue, "ID after a write");
      expect_reg(VersionAddr, VersionValue, "VERSION after a write");
      expect_reg(BuildAddr, build_value, "BUILD after a write");
      expect_reg(GeometryAddr, geometry, "GEOMETRY after a write");
      expect_reg(WayEnableAddr, 32'hff, "WAY_ENABLE after a write");
      expect_reg(ThreadQuiescedAddr, 32'h0, "THREAD_QUIESCED after a write");
      expect_reg(ErrLogInfoAddr, 32'h0, "ERR_LOG_INFO after a write");
      expect_reg(CounterAddr, 32'h0, "COUNTER[0] after a write");
    endtask

    task check_reset_values();
      bit part = settings.partition;
      bit err = settings.secded;
      expect_reg(StatusAddr, 32'h1, "STATUS (links active, nothing busy)");
      expect_reg(WayEnableAddr, 32'hff, "WAY_ENABLE");
      expect_reg(WayStatusAddr, 32'h0, "WAY_STATUS");
      expect_reg(ThreadParkAddr, 32'h0, "THREAD_PARK");
      expect_reg(ThreadQuiescedAddr, 32'h0, "THREAD_QUIESCED");
      expect_reg(MaintAddrLoAddr, 32'h0, "MAINT_ADDR_LO");
      expect_reg(MaintAddrHiAddr, 32'h0, "MAINT_ADDR_HI");
      expect_reg(MaintStatusAddr, 32'h0, "MAINT_STATUS");
      expect_reg(PrefetchCtrlAddr, settings.prefetch ? 32'h300 : 32'h0, "PREFETCH_CTRL");
      expect_reg(WayPredictAddr, 32'h1, "WAY_PREDICT");
      for (int t = 0; t < MaxThreads; t++)
        expect_reg(PartMaskAddr + 12'(4 * t), part ? 32'hff : 32'h0, $sformatf("PART_MASK[%0d]", t));
      expect_reg(ErrStatusAddr, 32'h0, "ERR_STATUS");
      expect_reg(ErrIrqEnableAddr, 32'h0, "ERR_IRQ_ENABLE");
      expect_reg(ErrLogInfoAddr, 32'h0, "ERR_LOG_INFO");
      expect_reg(ErrLogAddrLoAddr, 32'h0, "ERR_LOG_ADDR_LO");
      expect_reg(ErrLogAddrHiAddr, 32'h0, "ERR_LOG_ADDR_HI");
      expect_reg(ErrRetireAddr, 32'h0, "ERR_RETIRE_THRESHOLD");
      for (int k = 0; k < ErrKinds; k++) expect_reg(ErrCountAddr + 12'(4 * k), 32'h0, $sformatf("ERR_COUNT[%0d]", k));
      for (int w = 0; w < MaxWays; w++) expect_reg(ErrWayCountAddr + 12'(4 * w), 32'h0, $sformatf("ERR_WAY_COUNT[%0d]", w));
      expect_reg(CounterCtrlAddr, 32'h0, "COUNTER_CTRL");
      for (int n = 0; n < Counters; n++) expect_reg(CounterAddr + 12'(4 * n), 32'h0, $sformatf("COUNTER[%0d]", n));
    endtask

    // write, read back under the field mask, restore
    task check_rw(logic [11:0] addr, logic [31:0] field, bit present, logic [31:0] restore, string what);
      logic [31:0] patterns[3] = '{32'hffff_ffff, 32'ha5a5_a5a5, 32'h5a5a_5a5a};
      foreach (patterns[i]) begin
        reg_write(addr, patterns[i]);
        expect_reg(addr, present ? patterns[i] & field : 32'h0, $sformatf("%s after writing %08h", what, patterns[i]));
      end
      reg_write(addr, restore);
      expect_reg(addr, present ? restore & field : 32'h0, $sformatf("%s restored", what));
    endtask

    task check_writable();
      bit part = settings.partition;
      bit err = settings.secded;
      bit count = settings.counters;
      check_rw(ThreadParkAddr, 32'hff, 1'b1, 32'h0, "THREAD_PARK");
      check_rw(MaintAddrLoAddr, 32'hffff_ffc0, 1'b1, 32'h0, "MAINT_ADDR_LO");
      check_rw(MaintAddrHiAddr, 32'h0000_ffff, 1'b1, 32'h0, "MAINT_ADDR_HI");
      check_rw(PrefetchCtrlAddr, 32'h0000_07ff, settings.prefetch, 32'h300, "PREFETCH_CTRL");
      check_rw(WayPredictAddr, 32'h0000_0001, 1'b1, 32'h1, "WAY_PREDICT");
      for (int t = 0; t < MaxThreads; t++)
        check_rw(PartMaskAddr + 12'(4 * t), 32'hff, part, 32'hff, $sformatf("PART_MASK[%0d]", t));
      check_rw(ErrIrqEnableAddr, 32'h1f, err, 32'h0, "ERR_IRQ_ENABLE");

      // the threshold field width is not stated, so only small values are written
      for (int value = 1; value < 16; value += 5) begin
        reg_write(ErrRetireAddr, 32'(value));
        expect_reg(ErrRetireAddr, err ? 32'(value) : 32'h0, "ERR_RETIRE_THRESHOLD");
      end
      reg_write(ErrRetireAddr, 32'h0);
      expect_reg(ErrRetireAddr, 32'h0, "ERR_RETIRE_THRESHOLD restored");

      // enable reads back, clear never does
      reg_write(CounterCtrlAddr, 32'h1);
      expect_reg(CounterCtrlAddr, count ? 32'h1 : 32'h0, "COUNTER_CTRL enabled");
      reg_write(CounterCtrlAddr, 32'h3);
      expect_reg(CounterCtrlAddr, count ? 32'h1 : 32'h0, "COUNTER_CTRL after enable and clear");
      reg_write(CounterCtrlAddr, 32'hffff_fffe);
      expect_reg(CounterCtrlAddr, 32'h0, "COUNTER_CTRL after clear alone");
    endtask

    task check_unmapped();
      logic [31:0] data;
      bit error;
      foreach (Unmapped[i]) begin
        bus.read(Unmapped[i], data, error);
        if (!error) test_error($sformatf("read of unmapped %03h gave no PSLVERR", Unmapped[i]));
        bus.write(Unmapped[i], 32'h0, error);
        if (!error) test_error($sformatf("write to unmapped %03h gave no PSLVERR", Unmapped[i]));
      end

      // the write to 0x0A0 next to PART_MASK[7] changed nothing
      for (int t = 0; t < MaxThreads; t++)
        expect_reg(PartMaskAddr + 12'(4 * t), settings.partition ? 32'hff : 32'h0,
                   $sformatf("PART_MASK[%0d] after writes to unmapped addresses", t));
      bus.read(StatusAddr, data, error);
      if (error) test_error("a mapped read after unmapped ones answered with PSLVERR");
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      first_access("the first reset");
      apb.wait_cycles(60);
      check_reset_values();
      check_readonly();
      check_writable();
      check_unmapped();
      run_phases(phases.size());
    endtask
  endclass

  // A reset of the block in mid-traffic, then a register read in the first
  // cycle after it, and the registers back at their reset values. The
  // traffic is loads only, because the data checks of a reset with stores
  // are the reset tests' own.
  class reg_reset_mid_test extends reg_reset_test;
    virtual function void configure(mkl1_tb_config settings);
      settings.reset_cycles.push_back(700);
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    virtual function void build();
      paddr_t pool[$];
      mkl1_phase p = phase(0);
      for (int l = 0; l < 16; l++) pool.push_back(word_address(5100 + l, l % 8));
      for (int t = 0; t < threads; t++) for (int i = 0; i < 250; i++) void'(random_access(p, t, pool, 0));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      longint unsigned resets;
      first_access("the first reset");
      apb.wait_cycles(60);
      if (settings.partition) reg_write(PartMaskAddr, 32'h0f);
      reg_write(ThreadParkAddr, 32'h0);
      reg_write(MaintAddrLoAddr, 32'h1234_5640);
      reg_write(CounterCtrlAddr, 32'h1);
      open_phases = phases.size();
      resets = ports.resets;
      // the driver holds a request queued in reset until the release cycle
      while (ports.resets == resets) apb.wait_cycles(1);
      first_access("a reset in mid-traffic");
      apb.wait_cycles(60);
      check_reset_values();
      run_phases(phases.size());
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // COUNTER TEST
  // ---------------------------------------------------------------------------
  // Counters against the events seen at the ports: accesses, parks, wakes
  // and replays exactly, hits and misses within what the ports show, and
  // nothing counted while disabled. Counter phase A runs enabled and B
  // disabled.
  class reg_counters_test extends apb_test;
    longint unsigned window_accepts[MaxThreads];
    longint unsigned window_parks[MaxThreads];
    longint unsigned window_load_parks[MaxThreads];
    longint unsigned window_wakes[MaxThreads];
    longint unsigned window_replays[MaxThreads];
    longint unsigned window_fills;
    longint unsigned window_comps;
    longint unsigned warm_hits[MaxThreads];
    bit counting_hits;

    virtual function void build();
      mkl1_phase cold = phase(0);
      mkl1_phase warm = phase(10);
      mkl1_phase later = phase(10);
      for (int t = 0; t < threads; t++) begin
        for (int l = 0; l < 4; l++) void'(load(cold, t, word_address(5200 + t * 4 + l, t * 4 + l)));
        void'(store(cold, t, word_address(5200 + t * 4, t * 4, 3)));
        for (int i = 0; i < 12; i++) void'(load(warm, t, word_address(5200 + t * 4 + i % 4, t * 4 + i % 4, i % 8)));
        for (int l = 0; l < 3; l++) void'(load(later, t, word_address(5300 + t * 4 + l, t * 4 + l)));
      end
    endfunction

    virtual function void check(mkl1_core_op op);
      if (current == 1 && op.op == OpLoad) warm_hits[op.thread]++;
    endfunction

    function void snapshot(int sign);
      for (int t = 0; t < MaxThreads; t++) begin
        window_accepts[t] += sign * ports.accepts[t];
        window_parks[t] += sign * ports.parks[t];
        window_load_parks[t] += sign * ports.load_parks[t];
        window_wakes[t] += sign * ports.wakes[t];
        window_replays[t] += sign * ports.replays[t];
      end
      window_fills += sign * ports.fills;
      window_comps += sign * ports.comps;
    endfunction

    task read_counters(output logic [31:0] values[Counters]);
      for (int n = 0; n < Counters; n++) reg_read(CounterAddr + 12'(4 * n), values[n]);
    endtask

    task compare(string counter, int unsigned n, longint unsigned expected, logic [31:0] values[Counters]);
      if (values[n] !== 32'(expected))
        test_error($sformatf("COUNTER[%0d] (%s) reads %0d, the ports showed %0d", n, counter, values[n], expected));
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[Counters];
      logic [31:0] again[Counters];
      if (!settings.counters) test_error("the counter test needs a build with counters");

      // clear, then count phase A
      reg_write(CounterCtrlAddr, 32'h2);
      expect_reg(CounterCtrlAddr, 32'h0, "COUNTER_CTRL after clear");
      read_counters(values);
      foreach (values[n]) if (values[n] !== 0) test_error($sformatf("COUNTER[%0d] reads %0d after clear", n, values[n]));
      reg_write(CounterCtrlAddr, 32'h1);
      snapshot(-1);
      run_phases(2);
      apb.wait_cycles(100);
      reg_write(CounterCtrlAddr, 32'h0);
      snapshot(1);

      read_counters(values);
      for (int t = 0; t < threads; t++) begin
        compare($sformatf("accesses of thread %0d", t), CountAccess + t, window_accepts[t], values);
        compare($sformatf("parks of thread %0d", t), CountPark + t, window_parks[t], values);
        compare($sformatf("wakes of thread %0d", t), CountWake + t, window_wakes[t], values);
        compare($sformatf("replays of thread %0d", t), CountReplay + t, window_replays[t], values);
        if (values[CountMiss+t] < window_load_parks[t])
          test_error($sformatf("COUNTER[%0d] counts %0d misses of thread %0d, but %0d of its loads parked",
                               CountMiss + t, values[CountMiss+t], t, window_load_parks[t]));
        if (values[CountHit+t] < warm_hits[t])
          test_error($sformatf("COUNTER[%0d] counts %0d hits of thread %0d, but %0d loads to its filled lines completed",
                               CountHit + t, values[CountHit+t], t, warm_hits[t]));
        if (values[CountHit+t] + values[CountMiss+t] > values[CountAccess+t])
          test_error($sformatf("thread %0d: %0d hits and %0d misses exceed its %0d accesses", t,
                               values[CountHit+t], values[CountMiss+t], values[CountAccess+t]));
      end
      // whether an upgrade's Comp counts as a fill is not stated, so both are taken
      if (values[CountFill] < window_fills || values[CountFill] > window_fills + window_comps)
        test_error($sformatf("COUNTER[%0d] (fills) reads %0d, the ports showed %0d CompData and %0d Comp", CountFill,
                             values[CountFill], window_fills, window_comps));
      compare("snoops", CountSnoop, 0, values);
      compare("dropped prefetches", CountPrefetchDrop, 0, values);
      compare("errors", CountError, 0, values);
      for (int n = CountPfPass; n <= CountPfLate; n++) compare("prefetcher, which is off", n, 0, values);
      $display("test: thread 0 counters: %0d accesses, %0d hits, %0d misses, %0d parks, %0d wakes, %0d replays",
               values[CountAccess], values[CountHit], values[CountMiss], values[CountPark], values[CountWake],
               values[CountReplay]);

      // phase B with the counters disabled changes nothing
      run_phases(3);
      apb.wait_cycles(100);
      read_counters(again);
      foreach (again[n]) if (again[n] !== values[n])
        test_error($sformatf("COUNTER[%0d] moved from %0d to %0d while disabled", n, values[n], again[n]));
      if (ports.fills == window_fills) test_error("phase B made no fill, so the disabled check saw nothing");

      // clear with enable set
      reg_write(CounterCtrlAddr, 32'h3);
      expect_reg(CounterCtrlAddr, 32'h1, "COUNTER_CTRL after enable and clear");
      reg_write(CounterCtrlAddr, 32'h0);
      read_counters(again);
      foreach (again[n]) if (again[n] !== 0) test_error($sformatf("COUNTER[%0d] reads %0d after clear", n, again[n]));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // RECONFIGURATION TESTS
  // ---------------------------------------------------------------------------
  // Background traffic: loads and stores of every thread over lines of a
  // few sets. Atomics are left to the tests of their own, so a failure here
  // points at the reconfiguration.
  virtual class reconfig_test extends apb_test;
    int unsigned background_tag = 6000;

    virtual function void configure(mkl1_tb_config settings);
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    function void background(mkl1_phase p, int unsigned per_thread, int unsigned lines, int unsigned first_set,
                             int unsigned set_count, int unsigned skip_thread = MaxThreads);
      paddr_t pool[$];
      for (int l = 0; l < lines; l++)
        pool.push_back(word_address(background_tag + l, first_set + l % set_count, (l * 3) % 8));
      background_tag += lines;
      for (int t = 0; t < threads; t++) begin
        if (t == skip_thread) continue;
        for (int i = 0; i < per_thread; i++) void'(random_access(p, t, pool, 2));
      end
    endfunction
  endclass

  // Ways 0 to 6 disabled one by one under traffic, then way 7, the last
  // enabled one, is refused. A command while a disable is busy is refused
  // too. The refused bit clears by writing 1.
  class way_refuse_test extends reconfig_test;
    virtual function void build();
      mkl1_phase warm = phase(0);
      mkl1_phase p = phase(0);
      for (int s = 0; s < sets; s++) void'(store(warm, s % threads, word_address(6100 + s, s)));
      fence_all(warm);
      background(p, 300, 24, 0, 8);
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      longint unsigned took;
      bit seen_busy;

      // way 1 full of dirty lines, so its disable stays busy for a while
      if (settings.partition) all_masks(8'h02);
      run_phases(1);
      if (settings.partition) all_masks(8'hff);
      open_phases = 2;
      reg_write(WayCmdAddr, 32'h100 | 32'd1);
      reg_read(WayStatusAddr, status);
      seen_busy = status[0];
      reg_write(WayCmdAddr, 32'h100 | 32'd2);
      reg_read(WayStatusAddr, status);
      if (seen_busy && !status[1]) test_error("a way command while a disable was busy was not refused");
      if (!seen_busy) $display("test: the way 1 disable was no longer busy at the second command, busy refusal not exercised");
      while (status[0]) reg_read(WayStatusAddr, status);
      reg_read(WayEnableAddr, status);
      if (seen_busy && status[7:0] !== 8'hfd)
        test_error($sformatf("WAY_ENABLE reads %02h after disabling way 1 and a refused disable of way 2", status[7:0]));
      reg_write(WayStatusAddr, 32'h2);
      expect_reg(WayStatusAddr, 32'h0000_0200, "WAY_STATUS after clearing refused (way 1 disabled)");

      for (int w = 0; w < 7; w++) if (w != 1) expect_way_change(w, 1'b1);
      expect_reg(WayEnableAddr, 32'h80, "WAY_ENABLE with only way 7 left");
      way_change(7, 1'b1, status, took);
      if (!status[1]) test_error("disabling the last enabled way was not refused");
      if (status[15:8] !== 8'h7f) test_error($sformatf("WAY_STATUS lists ways %02h disabled after the refusal", status[15:8]));
      expect_reg(WayEnableAddr, 32'h80, "WAY_ENABLE after the refused disable");
      reg_write(WayStatusAddr, 32'h2);
      reg_read(WayStatusAddr, status);
      if (status[1]) test_error("WAY_STATUS refused did not clear on writing 1");
      for (int w = 0; w < 7; w++) expect_way_change(w, 1'b0);
      expect_reg(WayEnableAddr, 32'hff, "WAY_ENABLE after enabling every way");
      run_phases(2);
    endtask
  endclass

  // A way disabled while fills are headed for it: threads 0 to 3 may only
  // allocate in way 5 and miss with a slow L2; the disable is written while
  // their reads are open. The fills complete, the sweep removes the lines, so
  // loading them again misses, and the threads, whose mask now holds no
  // enabled way, allocate elsewhere (DR-11).
  class way_disable_inflight_test extends reconfig_test;
    int unsigned target_way = 5;
    paddr_t targets[$];

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      settings.l2_latency = 150;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      mkl1_phase q = phase(0);
      for (int t = 0; t < 4 && t < threads; t++)
      for (int l = 0; l < 2; l++) begin
        paddr_t addr = word_address(6200 + t * 2 + l, 40 + t * 2 + l);
        targets.push_back(addr);
        void'(load(p, t, addr));
        void'(load(q, t, addr | 8));
        void'(store(q, t, addr | 16));
      end
      background(p, 60, 16, 0, 8, 0);
      for (int t = 0; t < 4 && t < threads; t++) void'(load(q, t, word_address(6250 + t, 40 + t * 2)));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      longint unsigned done_at;
      logic [7:0] masks[MaxThreads];
      paddr_t headed[$];
      foreach (masks[t]) masks[t] = t < 4 ? 8'(1 << target_way) : ~8'(1 << target_way);
      if (!settings.partition) test_error("this test needs a build with partitioning");
      set_masks(masks);
      open_phases = 1;
      while (headed.size() < 2) begin
        apb.wait_cycles(1);
        headed.delete();
        foreach (targets[i]) if (ports.open_read.exists(line_of(targets[i]))) headed.push_back(targets[i]);
      end
      reg_write(WayCmdAddr, 32'h100 | 32'(target_way));
      headed.delete();
      foreach (targets[i]) if (ports.open_read.exists(line_of(targets[i]))) headed.push_back(targets[i]);
      reg_read(WayEnableAddr, status);
      if (status[target_way]) test_error("WAY_ENABLE still lists the way right after its disable command");
      do reg_read(WayStatusAddr, status); while (status[0]);
      done_at = now();
      $display("test: way %0d disabled with %0d target reads open, done at %0d", target_way, headed.size(), done_at);
      if (headed.size() == 0) test_error("no fill was headed for the way when its disable was written");
      if (status[1] || !status[8+target_way]) test_error($sformatf("way disable ended with status %08h", status));
      run_phases(1);

      // the lines the fills brought in have been swept out
      run_phases(2);
      foreach (headed[i])
      if (ports.reads_of(line_of(headed[i]), done_at) == 0)
        test_error($sformatf("line %011h was loaded again after the disable without a read, so it stayed in the disabled way",
                             line_of(headed[i])));
      expect_way_change(target_way, 1'b0);
      all_masks(8'hff);
    endtask
  endclass

  // Thread 0 allocates only in way 0 and the others only in ways 1 to 7.
  // Its second line in a set evicts its first, while the other threads'
  // lines stay, and their eighth line never evicts thread 0's line.
  class part_alloc_test extends reconfig_test;
    paddr_t line_a;
    paddr_t line_c;
    paddr_t others[$];

    virtual function void build();
      mkl1_phase a = phase(0);
      mkl1_phase b = phase(4);
      mkl1_phase c = phase(4);
      mkl1_phase d = phase(4);
      mkl1_phase e = phase(4);
      int unsigned set = 13;
      line_a = word_address(6300, set);
      line_c = word_address(6301, set);
      void'(store(a, 0, line_a));
      void'(add(a, 0, OpFence, '0));
      for (int t = 1; t < threads; t++) begin
        others.push_back(word_address(6310 + t, set));
        void'(store(b, t, others[$]));
        void'(add(b, t, OpFence, '0));
      end
      void'(load(c, 0, line_a | 8));
      void'(store(c, 0, line_c));
      void'(add(c, 0, OpFence, '0));
      others.push_back(word_address(6320, set));
      void'(store(d, 1, others[$]));
      void'(add(d, 1, OpFence, '0));
      void'(load(e, 0, line_c | 8));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [7:0] masks[MaxThreads];
      longint unsigned start[5];
      longint unsigned finish[5];
      int unsigned count;
      int unsigned held;
      foreach (masks[t]) masks[t] = t == 0 ? 8'h01 : 8'hfe;
      if (!settings.partition) test_error("this test needs a build with partitioning");
      set_masks(masks);
      for (int k = 0; k < 5; k++) begin
        start[k] = now();
        run_phases(k + 1);
        apb.wait_cycles(40);
        finish[k] = now();
      end

      // phase c: thread 0 hits its line, then its new line evicts it
      if (ports.reads_of(line_of(line_a), start[2]) != 0)
        test_error("thread 0's line in way 0 was read again, so a line of another thread took way 0");
      if (ports.sent(ReqWriteBack, line_of(line_a), start[2], finish[2]) != 1)
        test_error($sformatf("thread 0's dirty line was written back %0d times when its second line took way 0",
                             ports.sent(ReqWriteBack, line_of(line_a), start[2], finish[2])));
      foreach (others[i]) if (i < others.size() - 1 && ports.sent(ReqWriteBack, line_of(others[i]), start[2], finish[2]) != 0)
        test_error($sformatf("line %011h of thread %0d was evicted by thread 0's allocation", line_of(others[i]), i + 1));

      // phase d: the other threads' eighth line evicts one of theirs, never thread 0's
      if (ports.sent(ReqWriteBack, line_of(line_c), start[3]) != 0 || ports.reads_of(line_of(line_c), start[4]) != 0)
        test_error("thread 0's line in way 0 was evicted by another thread's allocation");
      count = 0;
      held = 0;
      foreach (others[i]) if (i < others.size() - 1) begin
        count += ports.sent(ReqWriteBack, line_of(others[i]), start[3], finish[3]);
        if (ports.sent(ReqWriteBack, line_of(others[i]), start[1], start[3]) == 0) held++;
      end
      if (count > 1)
        test_error($sformatf("the other threads' eighth line evicted %0d of their %0d held lines", count, held));
      if (held == 7 && count != 1)
        test_error($sformatf("with ways 1 to 7 full, the other threads' eighth line evicted %0d of their lines, expected 1", count));
      all_masks(8'hff);
    endtask
  endclass

  // Threads 2 and 5 held through THREAD_PARK while every thread runs. They
  // must park, report quiesced with their stores visible, get no wake and
  // complete nothing until released, then finish their work.
  class thread_park_test extends reconfig_test;
    virtual function void build();
      mkl1_phase p = phase(0);
      background(p, 250, 24, 8, 8);
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      logic [7:0] held = 8'h24;
      longint unsigned written;
      longint unsigned quiesced;
      longint unsigned others_before;
      longint unsigned others_after;
      open_phases = 1;
      apb.wait_cycles(300);
      reg_write(ThreadParkAddr, 32'(held));
      written = now();
      expect_reg(ThreadParkAddr, 32'(held), "THREAD_PARK");
      do reg_read(ThreadQuiescedAddr, status); while (status[7:0] != held && now() - written < 5000);
      quiesced = now();
      if (status[7:0] != held) begin
        test_error($sformatf("THREAD_QUIESCED reads %02h %0d cycles after holding %02h", status[7:0], quiesced - written, held));
      end else begin
        $display("test: threads %02h quiesced %0d cycles after THREAD_PARK", held, quiesced - written);
      end

      // quiesced threads have nothing left: their stores are visible
      for (int t = 0; t < threads; t++) if (held[t]) ref_checker.all_visible(t, quiesced, "THREAD_QUIESCED");
      // A thread parked on a miss when it was held may stay parked without a
      // second park outcome. A request taken in the cycle of the read gets its
      // park outcome three cycles later.
      apb.wait_cycles(4);
      for (int t = 0; t < threads; t++)
      if (held[t] && ports.parks[t] != ports.wakes[t] + 1)
        test_error($sformatf("held thread %0d shows %0d parks and %0d wakes when quiesced", t, ports.parks[t], ports.wakes[t]));
      others_before = ports.total_completes - ports.completes[2] - ports.completes[5];
      apb.wait_cycles(400);
      others_after = ports.total_completes - ports.completes[2] - ports.completes[5];
      for (int t = 0; t < threads; t++) begin
        if (!held[t]) continue;
        if (ports.last_complete[t] > quiesced) test_error($sformatf("held thread %0d completed a request at %0d after it quiesced", t, ports.last_complete[t]));
        if (ports.last_wake[t] > quiesced) test_error($sformatf("held thread %0d woke at %0d while held", t, ports.last_wake[t]));
      end
      if (others_after == others_before) test_error("the other threads completed nothing while two threads were held");
      expect_reg(ThreadQuiescedAddr, 32'(held), "THREAD_QUIESCED while held");

      // release
      reg_write(ThreadParkAddr, 32'h0);
      written = now();
      apb.wait_cycles(100);
      for (int t = 0; t < threads; t++)
      if (held[t] && ports.last_wake[t] < written) test_error($sformatf("released thread %0d did not wake within 100 cycles", t));
      expect_reg(ThreadQuiescedAddr, 32'h0, "THREAD_QUIESCED after release");
      run_phases(1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // MAINTENANCE TESTS
  // ---------------------------------------------------------------------------
  // Thread t allocates only in way t, so its line in set s sits in set s,
  // way t. Every thread dirties one line in each of sets 0 to 7. Each
  // operation is then checked at the links: clean sends WriteClean and keeps
  // the line, invalidate and flush send WriteBack for a dirty line and drop
  // it, so a later load reads it again. The reference checker checks the
  // data for lost or duplicated writes.
  class maint_directed_test extends reconfig_test;
    localparam int unsigned MaintSets = 8;

    function paddr_t line_at(int unsigned set, int unsigned way);
      return word_address(6400 + way * MaintSets + set, set);
    endfunction

    virtual function void build();
      mkl1_phase warm = phase(0);
      for (int t = 0; t < threads; t++) for (int s = 0; s < MaintSets; s++) void'(store(warm, t, line_at(s, t)));
      fence_all(warm);
      // one load phase per check, filled in as they run
      for (int k = 0; k < 12; k++) void'(phase(2));
    endfunction

    function logic [31:0] by_set_way(logic [1:0] op, int unsigned set, int unsigned way);
      return {13'h0, 3'(way), 2'h0, 6'(set), 6'h0, op};
    endfunction

    // one load of each listed line by its owner in the next phase
    task load_lines(paddr_t lines[$], int unsigned owners[$]);
      mkl1_phase p = phases[open_phases];
      foreach (lines[i]) void'(load(p, owners[i], lines[i] | 8));
      if (lines.size() == 0) void'(add(p, 0, OpFence, '0));
      run_phases(open_phases + 1);
    endtask

    // WriteClean and WriteBack of one line since start
    task expect_sent(paddr_t line, longint unsigned start, int unsigned cleans, int unsigned backs, string what);
      int unsigned seen_cleans = ports.sent(ReqWriteClean, line_of(line), start);
      int unsigned seen_backs = ports.sent(ReqWriteBack, line_of(line), start);
      if (seen_cleans != cleans || seen_backs != backs)
        test_error($sformatf("%s: line %011h sent %0d WriteClean and %0d WriteBack, expected %0d and %0d", what,
                             line_of(line), seen_cleans, seen_backs, cleans, backs));
    endtask

    task expect_only(longint unsigned start, int unsigned writes, string what);
      int unsigned total = ports.sent_any(ReqWriteClean, start) + ports.sent_any(ReqWriteBack, start);
      if (total != writes) test_error($sformatf("%s: %0d write requests in all, expected %0d", what, total, writes));
    endtask

    task expect_present(paddr_t line, int unsigned owner, bit present, string what);
      paddr_t one[$] = {line};
      int unsigned owners[$] = {owner};
      longint unsigned from = now();
      load_lines(one, owners);
      if ((ports.reads_of(line_of(line), from) == 0) != present)
        test_error($sformatf("%s: line %011h is %s after it", what, line_of(line), present ? "gone" : "still held"));
    endtask

    // one operation on one dirty line, by set and way or by address
    task single(logic [1:0] op, bit by_address, int unsigned set, int unsigned way);
      paddr_t line = line_at(set, way);
      longint unsigned start;
      string what = $sformatf("%s of set %0d way %0d %s", op == MaintClean ? "clean" : (op == MaintInval ? "invalidate" : "flush"),
                              set, way, by_address ? "by address" : "by set and way");
      if (by_address) begin
        reg_write(MaintAddrLoAddr, {line[31:6], 6'h0});
        reg_write(MaintAddrHiAddr, {16'h0, line[47:32]});
      end
      start = now();
      maintain(by_address ? {28'h0, 1'b0, 1'b1, op} : by_set_way(op, set, way));
      apb_wait(20);
      expect_sent(line, start, op == MaintClean, op != MaintClean, what);
      expect_only(start, 1, what);
      expect_present(line, way, op == MaintClean, what);
    endtask

    task apb_wait(int unsigned cycles);
      bus.wait_cycles(cycles);
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      logic [7:0] masks[MaxThreads];
      paddr_t dirty[$];
      paddr_t all[$];
      int unsigned owners[$];
      longint unsigned start;
      if (!settings.partition) test_error("this test needs a build with partitioning");
      foreach (masks[t]) masks[t] = 8'(1 << t);
      set_masks(masks);
      run_phases(1);
      apb.wait_cycles(50);

      single(MaintClean, 1'b0, 3, 2);
      single(MaintInval, 1'b0, 4, 5);
      single(MaintFlush, 1'b0, 5, 6);
      single(MaintClean, 1'b1, 1, 1);
      single(MaintInval, 1'b1, 2, 3);
      single(MaintFlush, 1'b1, 6, 4);

      // whole cache clean: every line still dirty sends one WriteClean
      for (int t = 0; t < threads; t++)
      for (int s = 0; s < MaintSets; s++) begin
        paddr_t line = line_at(s, t);
        all.push_back(line);
        owners.push_back(t);
        if (!((s == 3 && t == 2) || (s == 4 && t == 5) || (s == 5 && t == 6) || (s == 1 && t == 1) ||
              (s == 2 && t == 3) || (s == 6 && t == 4)))
          dirty.push_back(line);
      end
      start = now();
      maintain(32'h8 | 32'(MaintClean));
      apb.wait_cycles(20);
      foreach (dirty[i]) expect_sent(dirty[i], start, 1, 0, "whole-cache clean");
      expect_only(start, dirty.size(), "whole-cache clean");

      // whole cache flush after a few lines are dirtied again
      begin
        mkl1_phase p = phases[open_phases];
        for (int t = 0; t < threads; t++) void'(store(p, t, line_at(7, t) | 16));
        fence_all(p);
        run_phases(open_phases + 1);
      end
      apb.wait_cycles(20);
      start = now();
      maintain(32'h8 | 32'(MaintFlush));
      apb.wait_cycles(20);
      for (int t = 0; t < threads; t++) expect_sent(line_at(7, t), start, 0, 1, "whole-cache flush");
      expect_only(start, threads, "whole-cache flush");
      start = now();
      load_lines(all, owners);
      foreach (all[i]) if (ports.reads_of(line_of(all[i]), start) == 0)
        test_error($sformatf("whole-cache flush: line %011h still held after it", line_of(all[i])));
      all_masks(8'hff);
    endtask
  endclass

  // Random traffic of every thread while clean, invalidate and flush by set
  // and way, by address and of the whole cache run back to back; the
  // reference checker watches for lost or duplicated dirty data.
  class maint_random_test extends reconfig_test;
    paddr_t pool[$];

    virtual function void build();
      mkl1_phase p = phase(0);
      for (int l = 0; l < 32; l++) pool.push_back(word_address(6500 + l, l % 8, l % 8));
      for (int t = 0; t < threads; t++) for (int i = 0; i < 400; i++) void'(random_access(p, t, pool, 2));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      int unsigned operations = 0;
      open_phases = 1;
      apb.wait_cycles(100);
      while (!super.done() && operations < 200) begin
        logic [1:0] op = 2'($urandom_range(2, 0));
        int unsigned pick = $urandom_range(9, 0);
        paddr_t line = pool[$urandom_range(pool.size() - 1, 0)];
        if (pick < 5) begin
          maintain({13'h0, 3'($urandom_range(7, 0)), 2'h0, 6'($urandom_range(7, 0)), 6'h0, op});
        end else if (pick < 9) begin
          reg_write(MaintAddrLoAddr, {line[31:6], 6'h0});
          reg_write(MaintAddrHiAddr, {16'h0, line[47:32]});
          maintain({28'h0, 2'b01, op});
        end else begin
          maintain({28'h0, 2'b10, op});
        end
        operations++;
        apb.wait_cycles($urandom_range(30, 0));
      end
      $display("test: %0d maintenance operations under traffic", operations);
      run_phases(1);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // ERROR REGISTERS
  // ---------------------------------------------------------------------------
  // Loads over lines whose fills carry poison: ERR_STATUS shows poison
  // received, the log holds the first error, the counts and the error
  // counter move, and a write of 1 clears the status and the log's valid bit.
  class err_poison_test extends apb_test;
    virtual function void configure(mkl1_tb_config settings);
      settings.poison_pct = 10;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      for (int t = 0; t < threads; t++)
      for (int l = 0; l < 6; l++) void'(load(p, t, word_address(7800 + t * 6 + l, (t * 6 + l) % sets, l % 8)));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] count;
      if (!settings.secded) test_error("this test needs a build with error logging");
      reg_write(ErrIrqEnableAddr, 32'h08);
      reg_write(CounterCtrlAddr, 32'h1);
      run_phases(1);
      apb.wait_cycles(20);
      reg_write(CounterCtrlAddr, 32'h0);
      $display("test: %0d poisoned CompData beats", ports.poisoned_beats);
      if (ports.poisoned_beats == 0) test_error("no fill carried poison, so nothing was checked");
      reg_read(ErrStatusAddr, status);
      if (!status[3]) test_error($sformatf("ERR_STATUS reads %08h after poisoned fills, poison received not set", status));
      reg_read(ErrLogInfoAddr, info);
      if (!info[0]) test_error($sformatf("ERR_LOG_INFO reads %08h after poisoned fills, no valid entry", info));
      // the kind numbers are not given, so every ERR_COUNT that answers is summed
      count = 0;
      for (int k = 0; k < 8; k++) begin
        logic [31:0] value;
        bit error;
        bus.read(ErrCountAddr + 12'(4 * k), value, error);
        if (!error) count += value;
      end
      if (count == 0) test_error("every ERR_COUNT is zero after poisoned fills");
      if (settings.counters) begin
        reg_read(CounterAddr + 12'(4 * CountError), count);
        if (count == 0) test_error("the error counter is zero after poisoned fills");
      end
      reg_write(ErrStatusAddr, 32'h1f);
      expect_reg(ErrStatusAddr, 32'h0, "ERR_STATUS after writing 1 to every bit");
      reg_read(ErrLogInfoAddr, info);
      if (info[0]) test_error($sformatf("ERR_LOG_INFO reads %08h after ERR_STATUS was cleared, still valid", info));
      reg_write(ErrIrqEnableAddr, 32'h0);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // WAY-DISABLE COST
  // ---------------------------------------------------------------------------
  // Way 3 is filled with a dirty line in every set, then every thread runs
  // an all-hit stream on its own lines in the other ways. The access rate
  // over 600 cycles before the disable is the reference; the disable must
  // finish within 600 cycles and keep at least 70% of that rate.
  localparam int unsigned WayDisableLimit = 600;
  localparam real WayDisableRateShare = 0.70;

  class way_disable_cost_test extends apb_test;
    int unsigned target_way = 3;
    bit streaming;
    bit stop;
    longint unsigned stream_ops;
    int unsigned hot_lines = 4;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.issue_pct = 100;
    endfunction

    function paddr_t hot(int unsigned t, int unsigned index);
      return word_address(7000 + t * hot_lines + index, (t * hot_lines + index) % sets);
    endfunction

    virtual function void build();
      mkl1_phase fill_way = phase(0);
      mkl1_phase warm = phase(4);
      for (int s = 0; s < sets; s++) void'(store(fill_way, s % threads, word_address(6800 + s, s, s % 8)));
      fence_all(fill_way);
      for (int t = 0; t < threads; t++) for (int i = 0; i < hot_lines; i++) void'(store(warm, t, hot(t, i)));
      fence_all(warm);
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      paddr_t addr;
      mkl1_core_op op;
      if (!streaming) return super.next_op(thread, cycle);
      if (stop) return null;
      addr = hot(thread, $urandom_range(hot_lines - 1, 0)) | paddr_t'($urandom_range(7, 0) * 8);
      stream_ops++;
      if ($urandom_range(3, 0) == 0) op = new(thread, OpStore, addr, SizeDouble, word_t'({$urandom, $urandom}));
      else op = new(thread, OpLoad, addr, SizeDouble);
      return op;
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (!streaming) super.completed(op);
    endfunction

    virtual function bit done();
      return apb_done;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      longint unsigned base_start, base_end, base_count;
      longint unsigned disable_start, disable_end, disable_count;
      int unsigned written_back = 0;
      real base_rate, disable_rate;
      bit met;
      if (!settings.partition) test_error("this test needs a build with partitioning");
      all_masks(8'(1 << target_way));
      run_phases(1);
      all_masks(~8'(1 << target_way));
      run_phases(2);
      streaming = 1'b1;
      apb.wait_cycles(300);

      base_start = now();
      base_count = ports.total_completes;
      apb.wait_cycles(WayDisableLimit);
      base_end = now();
      base_count = ports.total_completes - base_count;

      reg_write(WayCmdAddr, 32'h100 | 32'(target_way));
      disable_start = now();
      disable_count = ports.total_completes;
      do reg_read(WayStatusAddr, status); while (status[0] && now() - disable_start < 20 * WayDisableLimit);
      disable_end = now();
      disable_count = ports.total_completes - disable_count;
      stop = 1'b1;
      apb.wait_cycles(50);

      for (int s = 0; s < sets; s++) written_back += ports.sent(ReqWriteBack, line_of(word_address(6800 + s, s)), disable_start);
      base_rate = real'(base_count) / real'(base_end - base_start);
      disable_rate = real'(disable_count) / real'(disable_end - disable_start);
      met = disable_end - disable_start <= WayDisableLimit && disable_rate >= WayDisableRateShare * base_rate &&
          !status[0] && !status[1];
      $display("way-disable: %0d dirty lines written back, disable finished within %0d cycles (limit %0d); access rate %0.3f during it against %0.3f before, %0.1f%% (limit at least %0.0f%%) %s; stream: %0d threads, all-hit loads and stores, 1 in 4 stores",
               written_back, disable_end - disable_start, WayDisableLimit, disable_rate, base_rate,
               100.0 * disable_rate / base_rate, 100.0 * WayDisableRateShare, met ? "met" : "MISSED", threads);
      if (written_back != sets) test_error($sformatf("%0d of the %0d dirty lines in the way were written back", written_back, sets));
      if (status[0] || status[1] || !status[8+target_way]) test_error($sformatf("way disable ended with WAY_STATUS %08h", status));
      if (!met) test_error("the way-disable target was missed");
      all_masks(8'hff);
    endtask
  endclass

  // Every line of every way is dirty, and every thread runs an all-hit
  // stream over lines of every way, one line in each set. The lines of the
  // disabled way are fetched again after the sweep has written them back,
  // and each such fill evicts a dirty victim, so the stream's own write-backs
  // compete with the sweep for the write-back buffers.
  class way_disable_dirty_test extends apb_test;
    localparam int unsigned FillTag = 9000;
    localparam int unsigned RunOn = 150;  // cycles the stream runs on after the disable
    localparam int unsigned RefetchWindow = 200;
    int unsigned target_way;
    bit streaming;
    bit stop;
    paddr_t hot[MaxThreads][$];

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.issue_pct = 100;
      target_way = (settings.seed + 2) % settings.ways;
    endfunction

    function paddr_t filled(int unsigned slot, int unsigned set, int unsigned word = 0);
      return word_address(FillTag + slot, set, word);
    endfunction

    virtual function void build();
      mkl1_phase fill = phase(0);
      for (int s = 0; s < sets; s++) for (int k = 0; k < ways; k++) void'(store(fill, (s + k) % threads, filled(k, s, (s + k) % 8)));
      fence_all(fill);
      for (int s = 0; s < sets; s++) hot[s % threads].push_back(filled($urandom_range(ways - 1, 0), s));
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      paddr_t addr;
      mkl1_core_op op;
      if (!streaming) return super.next_op(thread, cycle);
      if (stop || hot[thread].size() == 0) return null;
      addr = hot[thread][$urandom_range(hot[thread].size() - 1, 0)] | paddr_t'($urandom_range(7, 0) * 8);
      if ($urandom_range(3, 0) == 0) op = new(thread, OpStore, addr, SizeDouble, word_t'({$urandom, $urandom}));
      else op = new(thread, OpLoad, addr, SizeDouble);
      return op;
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (!streaming) super.completed(op);
    endfunction

    virtual function bit done();
      return apb_done;
    endfunction

    function int unsigned write_backs(longint unsigned from, longint unsigned to);
      int unsigned count = 0;
      for (int s = 0; s < sets; s++)
      for (int k = 0; k < ways; k++) count += ports.sent(ReqWriteBack, line_of(filled(k, s)), from, to);
      return count;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      longint unsigned base_start, base_end, base_count;
      longint unsigned disable_start, disable_end, disable_count;
      int unsigned written_back, refetched = 0, fill_evictions;
      real base_rate, disable_rate;
      bit met;
      run_phases(1);

      // A fill that evicted a line would leave a way with a clean or empty
      // entry, so the fill must have written nothing back.
      fill_evictions = write_backs(0, now());
      if (fill_evictions != 0)
        test_error($sformatf("%0d write-backs while every way was being filled, so not every line is dirty", fill_evictions));

      streaming = 1'b1;
      apb.wait_cycles(300);

      base_start = now();
      base_count = ports.total_completes;
      apb.wait_cycles(WayDisableLimit);
      base_end = now();
      base_count = ports.total_completes - base_count;
      if (ports.sent_any(ReqReadShared, base_start, base_end) + ports.sent_any(ReqReadUnique, base_start, base_end) != 0)
        test_error("the stream missed before the disable, so its reference rate is not of an all-hit stream");

      reg_write(WayCmdAddr, 32'h100 | 32'(target_way));
      disable_start = now();
      disable_count = ports.total_completes;
      do reg_read(WayStatusAddr, status); while (status[0] && now() - disable_start < 20 * WayDisableLimit);
      disable_end = now();
      disable_count = ports.total_completes - disable_count;
      written_back = write_backs(disable_start, disable_end);

      // The lines in use are swept last, so the stream runs on to fetch
      // them again.
      apb.wait_cycles(RunOn);
      stop = 1'b1;

      // A miss whose victim is dirty may send its read only after the
      // sweep's last write-back, so the refetches are counted once the
      // stream's last requests have finished.
      apb.wait_cycles(RefetchWindow);
      for (int t = 0; t < threads; t++) foreach (hot[t][i]) refetched += ports.reads_of(line_of(hot[t][i]), disable_start) != 0;

      base_rate = real'(base_count) / real'(base_end - base_start);
      disable_rate = real'(disable_count) / real'(disable_end - disable_start);
      met = disable_end - disable_start <= WayDisableLimit && disable_rate >= WayDisableRateShare * base_rate &&
          !status[0] && !status[1];
      $display("way-disable: %0d dirty lines written back, disable finished within %0d cycles (limit %0d); access rate %0.3f during it against %0.3f before, %0.1f%% (limit at least %0.0f%%) %s; stream: %0d threads, all-hit loads and stores over every way, 1 in 4 stores, every line dirty, %0d stream lines fetched again",
               written_back, disable_end - disable_start, WayDisableLimit, disable_rate, base_rate,
               100.0 * disable_rate / base_rate, 100.0 * WayDisableRateShare, met ? "met" : "MISSED", threads, refetched);
      if (written_back < sets)
        test_error($sformatf("%0d write-backs during the disable, fewer than the %0d dirty lines of the way", written_back, sets));
      if (refetched == 0) test_error("no stream line was fetched again after the disable started, so none was in the disabled way");
      if (status[0] || status[1] || !status[8+target_way]) test_error($sformatf("way disable ended with WAY_STATUS %08h", status));
      if (!met) test_error("the way-disable target was missed");
    endtask
  endclass

`include "mkl1_err_tests.svh"
`include "mkl1_model_tests.svh"
`include "mkl1_coherence_tests.svh"
`include "mkl1_reach_tests.svh"
`include "mkl1_cover_tests.svh"

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
`include "mkl1_order_tests.sv"
`include "mkl1_progress_tests.svh"
`include "mkl1_review3_tests.svh"
`include "mkl1_pf_tests.svh"
`include "mkl1_room_tests.svh"
`include "mkl1_pf_reach_tests.svh"
`include "mkl1_pf_monitor_tests.svh"
`include "mkl1_mutant_tests.svh"
`include "mkl1_pf_stress_tests.svh"
`include "mkl1_upgrade_tests.svh"
`include "mkl1_wp_tests.svh"
`include "mkl1_replay_order_tests.svh"
`include "mkl1_writeback_race_tests.svh"
`include "mkl1_latency_bound_tests.svh"
`include "mkl1_misaligned_tests.svh"
`include "mkl1_snoop_case_tests.svh"
`include "mkl1_snoop_burst_tests.svh"
`include "mkl1_held_snoop_tests.svh"
`include "mkl1_way_sweep_tests.svh"

  class mkl1_test_maker extends mkl1_program_maker;
    virtual function mkl1_program create(string name);
      random_test r;
      mkl1_program error_test = make_err_test(name);
      mkl1_program model_test = make_model_test(name);
      if (error_test != null) return error_test;
      error_test = make_review3_test(name);
      if (error_test != null) return error_test;
      error_test = make_pf_test(name);
      if (error_test != null) return error_test;
      error_test = make_pf_stress_test(name);
      if (error_test != null) return error_test;
      error_test = make_upgrade_test(name);
      if (error_test != null) return error_test;
      error_test = make_wp_test(name);
      if (error_test != null) return error_test;
      if (make_replay_order_test(name) != null) return make_replay_order_test(name);
      error_test = make_writeback_race_test(name);
      if (error_test != null) return error_test;
      if (make_latency_bound_test(name) != null) return make_latency_bound_test(name);
      if (make_misaligned_test(name) != null) return make_misaligned_test(name);
      if (make_snoop_case_test(name) != null) return make_snoop_case_test(name);
      if (make_snoop_burst_test(name) != null) return make_snoop_burst_test(name);
      if (make_held_snoop_test(name) != null) return make_held_snoop_test(name);
      if (make_way_sweep_test(name) != null) return make_way_sweep_test(name);
      error_test = make_room_test(name);
      if (error_test != null) return error_test;
      error_test = make_pf_reach_test(name);
      if (error_test != null) return error_test;
      error_test = make_pf_monitor_test(name);
      if (error_test != null) return error_test;
      if (model_test != null) return model_test;
      model_test = make_coherence_test(name);
      if (model_test != null) return model_test;
      model_test = make_reach_test(name);
      if (model_test != null) return model_test;
      model_test = make_cover_test(name);
      if (model_test != null) return model_test;
      case (name)
        "hit_miss": begin hit_miss_test t = new(); return t; end
        "forward": begin forward_test t = new(); return t; end
        "fence": begin fence_test t = new(); return t; end
        "misaligned": begin misaligned_test t = new(); return t; end
        "merge": begin merge_count_test t = new(); return t; end
        "dirty_evict": begin dirty_evict_test t = new(); return t; end
        "snoop_states": begin snoop_states_test t = new(); return t; end
        "snoop_fill_race": begin snoop_fill_race_count_test t = new(); return t; end
        "evict_snoop_race": begin evict_snoop_race_count_test t = new(); return t; end
        "lrsc": begin lrsc_count_test t = new(); return t; end
        "lrsc_loop": begin lrsc_loop_count_test t = new(); return t; end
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
        "way_disable_fill": begin way_disable_fill_test t = new(); return t; end
        "order_narrow": begin order_narrow_test t = new(); return t; end
        "order_same_word": begin order_same_word_test t = new(); return t; end
        "lr_write_clears": begin lr_write_clears_test t = new(); return t; end
        "lr_removal_clears": begin
          lr_write_clears_test t = new();
          t.removal = 1'b1;
          return t;
        end
        "merge_busy": begin merge_busy_count_test t = new(); return t; end
        "hold_table": begin hold_table_count_test t = new(); return t; end
        "reg_reset": begin reg_reset_test t = new(); return t; end
        "reg_reset_mid": begin reg_reset_mid_test t = new(); return t; end
        "reg_counters": begin reg_counters_test t = new(); return t; end
        "way_refuse_last": begin way_refuse_test t = new(); return t; end
        "way_disable_inflight": begin way_disable_inflight_test t = new(); return t; end
        "part_alloc": begin part_alloc_test t = new(); return t; end
        "thread_park": begin thread_park_test t = new(); return t; end
        "maint_directed": begin maint_directed_test t = new(); return t; end
        "maint_random": begin maint_random_test t = new(); return t; end
        "way_disable_cost": begin way_disable_cost_test t = new(); return t; end
        "way_disable_dirty": begin way_disable_dirty_test t = new(); return t; end
        "err_poison": begin err_poison_test t = new(); return t; end
        "capture_words", "removal_refill", "parity_owned", "sc_reissue_hold", "rmw_back_to_back",
            "side_write_ways", "capture_own_drain", "pf_room_pressure", "pf_room_pressure_loads",
            "pf_counts_demand_joins":
          return mutant_test(name);
        default: ;
      endcase
      r = new();
      case (name)
        "random_mix": ;
        "random_loads": r.mix = 0;
        "random_stores": r.mix = 2;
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
      "dr11_empty_partition", "way_disable_fill", "lr_write_clears", "lr_removal_clears", "merge_busy", "hold_table", "order_narrow", "order_same_word", "reg_reset", "reg_reset_mid", "reg_counters",
      "way_refuse_last", "way_disable_inflight", "part_alloc", "thread_park", "maint_directed",
      "maint_random", "way_disable_cost", "way_disable_dirty", "err_poison", "random_mix", "random_stores", "random_loads",
      "random_hot", "random_peer", "random_set_conflict", "random_long", "capture_words",
      "removal_refill", "parity_owned", "sc_reissue_hold", "rmw_back_to_back", "side_write_ways",
      "capture_own_drain", "pf_room_pressure", "pf_room_pressure_loads", "pf_counts_demand_joins"
    };
  endfunction

  function automatic void register_tests();
    mkl1_test_maker maker = new();
    mkl1_observer reference = mkl1_ref_pkg::make_checker();
    string names[$];
    test_names(names);
    add_err_test_names(names);
    add_review3_test_names(names);
    add_pf_test_names(names);
    add_pf_stress_test_names(names);
    add_upgrade_test_names(names);
    add_wp_test_names(names);
    add_replay_order_test_names(names);
    add_writeback_race_test_names(names);
    add_latency_bound_test_names(names);
    add_misaligned_test_names(names);
    add_snoop_case_test_names(names);
    add_snoop_burst_test_names(names);
    add_held_snoop_test_names(names);
    add_way_sweep_test_names(names);
    add_room_test_names(names);
    add_pf_reach_test_names(names);
    add_pf_monitor_test_names(names);
    add_model_test_names(names);
    add_coherence_test_names(names);
    add_reach_test_names(names);
    add_cover_test_names(names);
    foreach (names[i]) mkl1_test_registry::add_test(names[i], maker);
    void'($cast(ref_checker, reference));
    ports = new();
    corners = new();
    wp_counts = new();
    mkl1_test_registry::add_observer(reference);
    mkl1_test_registry::add_observer(ports);
    mkl1_test_registry::add_observer(corners);
    mkl1_test_registry::add_observer(wp_counts);
  endfunction

endpackage
