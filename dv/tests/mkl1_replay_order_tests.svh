  // ---------------------------------------------------------------------------
  // REPLAY ORDER, AMO.W DATA AND LR RESERVATIONS
  // ---------------------------------------------------------------------------
  // A request of a thread alone must complete within this many cycles of
  // its first acceptance. Its longest legal wait is a FENCE behind eight
  // store buffer lines, whose ownership requests leave four at a time
  // through the thread's miss queue. Each round trip takes the home's
  // latency of 30 cycles and about 10 more for the fill and the drains, so
  // two rounds, two misses of its own ahead of them and the 64 cycles that a
  // parked load may take after its fill come to about 224 cycles. The bound
  // is over twice that, and a thread that replays for good passes it.
  localparam longint unsigned ReplayProgressBound = 512;

  // Outcomes of every request, for the tests' own checks
  class replay_watch extends mkl1_observer;
    longint unsigned first_accept[int unsigned];
    int unsigned replays_in_row[int unsigned];
    int unsigned replays[MaxThreads];
    int unsigned earliest_reissues;  // re-issues taken in the cycle after the request's replay outcome
    int unsigned worst_replays;
    longint unsigned worst_latency;
    longint unsigned last_replay[int unsigned];
    bit late[int unsigned];  // past the bound, reported once
    longint unsigned bound = ReplayProgressBound;
    bit bounded;
    int unsigned errors;

    function void fail(string message);
      errors++;
      mkl1_tb_pkg::mkl1_tb_log::error("replay watch", message);
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      if (!asserted) return;
      first_accept.delete();
      replays_in_row.delete();
      last_replay.delete();
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      if (!first_accept.exists(op.id)) first_accept[op.id] = cycle;
      if (last_replay.exists(op.id) && last_replay[op.id] + 1 == cycle) earliest_reissues++;
      if (bounded && cycle - first_accept[op.id] > bound && !late.exists(op.id)) begin
        late[op.id] = 1'b1;
        fail($sformatf("%s taken again %0d cycles after its first acceptance, past the bound of %0d", op.image(),
                       cycle - first_accept[op.id], bound));
      end
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (op.thread >= MaxThreads || !first_accept.exists(op.id)) return;
      if (outcome == OutReplay) begin
        replays[op.thread]++;
        last_replay[op.id] = cycle;
        if (!replays_in_row.exists(op.id)) replays_in_row[op.id] = 0;
        replays_in_row[op.id]++;
        if (replays_in_row[op.id] > worst_replays) worst_replays = replays_in_row[op.id];
        return;
      end
      replays_in_row[op.id] = 0;
      if (outcome != OutComplete) return;
      if (cycle - first_accept[op.id] > worst_latency) worst_latency = cycle - first_accept[op.id];
      if (bounded && cycle - first_accept[op.id] > bound && !late.exists(op.id))
        fail($sformatf("%s completed %0d cycles after its first acceptance, past the bound of %0d", op.image(),
                       cycle - first_accept[op.id], bound));
      first_accept.delete(op.id);
      replays_in_row.delete(op.id);
      last_replay.delete(op.id);
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      int unsigned total = 0;
      foreach (replays[t]) total += replays[t];
      $display("replay watch: %0d replays, %0d re-issues in the cycle after their outcome, %0d in a row at most, %0d cycles from first acceptance to completion at most",
               total, earliest_reissues, worst_replays, worst_latency);
    endfunction

    virtual function int unsigned error_count();
      return errors;
    endfunction
  endclass

  // Phases whose requests may wait for a cycle of their phase
  virtual class replay_order_base extends mkl1_test_base;
    replay_watch watch;
    int unsigned at_cycle[longint unsigned];  // by phase, thread and position
    bit earliest = 1'b1;
    bit reported;

    virtual function void configure(mkl1_tb_config settings);
      settings.reissue_earliest = earliest;
      settings.max_cycles = 40_000;
    endfunction

    virtual function void setup(mkl1_tb_config settings);
      watch = new();
      mkl1_test_registry::add_observer(watch);
      super.setup(settings);
    endfunction

    // The case needs a replayed request of thread 0 presented again in the
    // cycle after its outcome.
    function void require_earliest_reissue();
      if (current < phases.size() || reported) return;
      reported = 1'b1;
      if (watch.replays[0] == 0 || watch.earliest_reissues == 0)
        test_error($sformatf("thread 0 replayed %0d times with %0d re-issues in the cycle after the outcome, so the case did not occur",
                             watch.replays[0], watch.earliest_reissues));
    endfunction

    function longint unsigned at_key(int unsigned index, int unsigned t, int unsigned position);
      return (longint'(index) << 32) | (longint'(t) << 16) | longint'(position);
    endfunction

    // The request is first presented no earlier than at cycles into its phase.
    function mkl1_core_op timed(mkl1_core_op op, int unsigned at);
      mkl1_phase p;
      if (op == null) return null;
      p = phases[phases.size() - 1];
      at_cycle[at_key(phases.size() - 1, op.thread, p.ops[op.thread].size() - 1)] = at;
      return op;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_phase p;
      longint unsigned key;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      key = at_key(current, thread, p.next[thread]);
      if (at_cycle.exists(key) && cycle + 1 < start_cycle + at_cycle[key]) return null;
      return super.next_op(thread, cycle);
    endfunction

    function mkl1_core_op amo_op(mkl1_phase p, int unsigned t, paddr_t addr, size_e size, amo_e amo, word_t data,
                                 bit sign_extend);
      mkl1_core_op op = add(p, t, OpAmo, addr, size, sign_extend, amo);
      if (op == null) return null;
      op.data = data;
      op.sign_extend = sign_extend;
      return op;
    endfunction

    function mkl1_core_op store_word(mkl1_phase p, int unsigned t, paddr_t addr, word_t data);
      mkl1_core_op op = store(p, t, addr);
      if (op == null) return null;
      op.data = data;
      op.mask = '1;
      return op;
    endfunction

    function int unsigned set_of(int unsigned set);
      return set % sets;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // ITEM ORDER BEHIND A REPLAY
  // ---------------------------------------------------------------------------
  // Thread 0 alone after reset, every line absent: a full-word store to X, a
  // store to Y of the same set, an access to Z and a FENCE, taken in four
  // cycles in a row, with every replayed request presented again in the
  // cycle after its outcome. The access to Z is a load, a store or an AMO,
  // and Z lies in the set of X or in the next. Later rounds take fresh
  // lines, and half of them read X and Y back behind the FENCE. The core
  // model fails any request that completes or parks while an older one of
  // its thread has replayed, and the reference checker every value.
  class replay_fence_test extends replay_order_base;
    int unsigned rounds = 12;

    virtual function void build();
      for (int unsigned r = 0; r < rounds; r++) begin
        int unsigned set = set_of(9 + 3 * r);
        paddr_t x = word_address('h3000 + 4 * r, set);
        paddr_t y = word_address('h3001 + 4 * r, set, 1);
        paddr_t z = word_address('h3002 + 4 * r, r % 2 ? set : set_of(set + 1), 2);
        mkl1_phase p = phase(r == 0 ? 0 : 40);
        void'(store_word(p, 0, x, unique_data()));
        void'(store_word(p, 0, y, unique_data()));
        case (r % 3)
          0: void'(load(p, 0, z));
          1: void'(store(p, 0, z));
          default: void'(amo_op(p, 0, z, SizeDouble, AmoAdd, 64'h11, 1'b0));
        endcase
        void'(add(p, 0, OpFence, '0));
        if (r % 2) begin
          void'(load(p, 0, x));
          void'(load(p, 0, y));
        end
      end
    endfunction

    virtual function bit done();
      require_earliest_reissue();
      return current >= phases.size();
    endfunction

  endclass

  // ---------------------------------------------------------------------------
  // PROGRESS BEHIND A REPEATED REPLAY
  // ---------------------------------------------------------------------------
  // Thread 0 alone keeps three requests in flight and presents every
  // replayed request in the cycle after its outcome. Its stream stores to
  // lines of one set, loads others of it, runs AMOs and ends rounds with a
  // FENCE, so store after store replays behind an older one of the set.
  // Every request must complete within the progress bound of its first
  // acceptance, and the watchdog ends a run that stops.
  class replay_progress_test extends replay_order_base;
    int unsigned rounds = 16;

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      watch.bounded = 1'b1;
    endfunction

    virtual function void build();
      mkl1_phase p = phase();
      for (int unsigned r = 0; r < rounds; r++) begin
        int unsigned set = set_of(5 + r % 2);
        for (int unsigned k = 0; k < 4; k++) void'(store_word(p, 0, word_address('h3100 + 6 * r + k, set, k), unique_data()));
        void'(load(p, 0, word_address('h3100 + 6 * r + 4, set)));
        void'(store(p, 0, word_address('h3100 + 6 * r, set, 5), SizeByte));
        if (r % 4 == 3) void'(amo_op(p, 0, word_address('h3100 + 6 * r + 1, set), SizeDouble, AmoSwap, unique_data(), 1'b0));
        void'(load(p, 0, word_address('h3100 + 6 * r + 1, set, 1)));
        if (r % 2) void'(add(p, 0, OpFence, '0));
      end
    endfunction

    virtual function bit done();
      require_earliest_reissue();
      return current >= phases.size();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // AMO.W OLD VALUE
  // ---------------------------------------------------------------------------
  // Every AMO function at word size on either half of a double word, with
  // bit 31 of the old value set and clear and sign_extend 0 and 1. The old
  // value comes back sign-extended from bit 31 whatever sign_extend says,
  // and a load behind it returns the other half unchanged and the result of
  // the function in the AMO's half.
  class amo_word_sign_test extends replay_order_base;
    mkl1_core_op expected_ops[$];
    word_t expected_values[$];
    int unsigned checked;

    virtual function void configure(mkl1_tb_config settings);
      earliest = 1'b0;
      super.configure(settings);
    endfunction

    function word_t apply(amo_e amo, logic [31:0] old_half, logic [31:0] operand);
      logic [31:0] r;
      case (amo)
        AmoSwap: r = operand;
        AmoAdd: r = old_half + operand;
        AmoAnd: r = old_half & operand;
        AmoOr: r = old_half | operand;
        AmoXor: r = old_half ^ operand;
        AmoMin: r = $signed(old_half) < $signed(operand) ? old_half : operand;
        AmoMax: r = $signed(old_half) > $signed(operand) ? old_half : operand;
        AmoMinu: r = old_half < operand ? old_half : operand;
        default: r = old_half > operand ? old_half : operand;
      endcase
      return word_t'(r);
    endfunction

    virtual function void build();
      mkl1_phase fill = phase();
      mkl1_phase atomics = phase(4);
      mkl1_phase reads = phase(4);
      for (int unsigned i = 0; i < 72; i++) begin
        amo_e amo = amo_e'(i % 9);
        bit high_bit = (i / 9) % 2;
        bit sign_extend = (i / 18) % 2;
        int unsigned half = (i / 36) % 2;
        int unsigned t = i % threads;
        paddr_t addr = word_address('h3400 + i, set_of(20 + i), i % WordsPerLine);
        word_t old_word = {$urandom(), $urandom()};
        logic [31:0] operand = $urandom();
        logic [31:0] old_half;
        mkl1_core_op amo_request;
        mkl1_core_op load_request;
        old_word[32*half+31] = high_bit;
        if (i % 4 == 0) operand[31] = ~high_bit;
        old_half = old_word[32*half+:32];
        void'(store_word(fill, t, addr, old_word));
        amo_request = amo_op(atomics, t, addr + paddr_t'(4 * half), SizeWord, amo, word_t'(operand) << (32 * half),
                             sign_extend);
        load_request = load(reads, t, addr);
        if (amo_request == null || load_request == null) continue;
        load_request.sign_extend = 1'b0;
        expected_ops.push_back(amo_request);
        expected_values.push_back({{32{old_half[31]}}, old_half});
        old_word[32*half+:32] = apply(amo, old_half, operand);
        expected_ops.push_back(load_request);
        expected_values.push_back(old_word);
      end
    endfunction

    virtual function void check(mkl1_core_op op);
      foreach (expected_ops[i]) begin
        if (expected_ops[i] != op) continue;
        checked++;
        if (op.error) test_error($sformatf("%s completed with the error flag", op.image()));
        else if (op.result != expected_values[i])
          test_error($sformatf("%s (sign_extend %0d) returned %016h, expected %016h", op.image(), op.sign_extend,
                               op.result, expected_values[i]));
        return;
      end
    endfunction

    virtual function bit done();
      if (current >= phases.size() && checked != expected_ops.size() && !reported) begin
        reported = 1'b1;
        test_error($sformatf("%0d of %0d AMOs and loads were checked", checked, expected_ops.size()));
      end
      return current >= phases.size();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // LR REPLACES THE RESERVATION
  // ---------------------------------------------------------------------------
  // The SC of a thread pairs with its latest LR. An SC to another line than
  // that of the thread's latest LR that completed without the error flag
  // must fail, and the test checks it beside the reference checker.
  virtual class lr_replace_base extends replay_order_base;
    bit lr_known[MaxThreads];
    line_addr_t lr_line[MaxThreads];
    int unsigned must_fail;

    virtual function void configure(mkl1_tb_config settings);
      earliest = 1'b0;
      super.configure(settings);
    endfunction

    virtual function void check(mkl1_core_op op);
      line_addr_t line = op.addr[PaddrWidth-1:LineOffsetWidth];
      if (op.op == OpLr && !op.error) begin
        lr_known[op.thread] = 1'b1;
        lr_line[op.thread] = line;
      end
      if (op.op != OpSc || op.error) return;
      if (lr_known[op.thread] && lr_line[op.thread] != line) begin
        must_fail++;
        if (op.result != 1)
          test_error($sformatf("%s returned %0d, but the thread's latest LR was of line %012h", op.image(), op.result,
                               {lr_line[op.thread], 6'h0}));
      end
      lr_known[op.thread] = 1'b0;
    endfunction

    function int unsigned lr_thread();
      return threads > 6 ? 6 : threads - 1;
    endfunction

    function int unsigned writer_thread();
      return (lr_thread() + threads - 1) % threads;
    endfunction

    virtual function bit done();
      if (current >= phases.size() && must_fail == 0 && !reported) begin
        reported = 1'b1;
        test_error("no SC followed an LR of another line, so the case did not occur");
      end
      return current >= phases.size();
    endfunction
  endclass

  // Case A: the thread's LR of A completes. Its LR of B, a line of the same
  // set, misses and parks, and another thread writes B (an AMO or a store)
  // at an offset swept over the rounds, so the write passes around the
  // re-issued LR. The SC to A behind the LR of B must fail.
  class lr_replace_refill_test extends lr_replace_base;
    int unsigned rounds = 24;

    virtual function void build();
      int unsigned lt = lr_thread();
      int unsigned wt = writer_thread();
      for (int unsigned r = 0; r < rounds; r++) begin
        int unsigned set = set_of(30 + r);
        paddr_t a = word_address('h3600 + 2 * r, set);
        paddr_t b = word_address('h3601 + 2 * r, set);
        mkl1_phase first = phase(r == 0 ? 0 : 20);
        mkl1_phase second = phase(0);
        mkl1_phase last = phase(0);
        void'(add(first, lt, OpLr, a));
        void'(add(second, lt, OpLr, b));
        void'(add(second, lt, OpSc, a));
        if (r % 2 == 0) void'(timed(amo_op(second, wt, b, SizeDouble, AmoSwap, unique_data(), 1'b0), r / 2));
        else void'(timed(store(second, wt, b), r / 2));
        void'(load(last, lt, a));
        void'(load(last, wt, b));
      end
    endfunction
  endclass

  // Case B and the LR/LR/SC sequences: lines A and B present, B in the set
  // of A or in another. The thread takes LR A, LR B and an SC at 0 to 3
  // cycles after the second LR, to A (must fail) or to B (the reference
  // checker holds it to success while nothing may clear the reservation),
  // and LR A, LR A, SC A. Several threads run their own lines at once.
  class lr_replace_back_to_back_test extends lr_replace_base;
    int unsigned rounds = 16;

    virtual function void build();
      for (int unsigned r = 0; r < rounds; r++) begin
        mkl1_phase warm = phase(r == 0 ? 0 : 8);
        mkl1_phase pairs = phase(0);
        mkl1_phase again = phase(0);
        for (int unsigned t = 0; t < threads; t++) begin
          int unsigned lt = (lr_thread() + t) % threads;
          int unsigned set = set_of(40 + 2 * t + (r % 4) * 16);
          paddr_t a = word_address('h3700 + 32 * r + 2 * t, set);
          paddr_t b = word_address('h3701 + 32 * r + 2 * t, r % 2 ? set_of(set + 1) : set, 1);
          int unsigned gap = (r / 2 + t) % 4;
          if (t > 0 && r % 4 != 3) continue;
          void'(load(warm, lt, a));
          void'(load(warm, lt, b));
          void'(timed(add(pairs, lt, OpLr, a), 0));
          void'(timed(add(pairs, lt, OpLr, b), 1));
          void'(timed(add(pairs, lt, OpSc, (r / 4) % 2 ? b : a), 2 + gap));
          void'(add(again, lt, OpLr, a));
          void'(add(again, lt, OpLr, a));
          void'(add(again, lt, OpSc, a));
          void'(add(again, lt, OpLr, b));
          void'(add(again, lt, OpSc, a));
          void'(load(again, lt, a));
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  function automatic mkl1_program make_replay_order_test(string name);
    case (name)
      "replay_fence": begin replay_fence_test t = new(); return t; end
      "replay_progress": begin replay_progress_test t = new(); return t; end
      "amo_word_sign": begin amo_word_sign_test t = new(); return t; end
      "lr_replace_refill": begin lr_replace_refill_test t = new(); return t; end
      "lr_replace_back_to_back": begin lr_replace_back_to_back_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_replay_order_test_names(ref string names[$]);
    names = {names, "replay_fence", "replay_progress", "amo_word_sign", "lr_replace_refill", "lr_replace_back_to_back"};
  endfunction
