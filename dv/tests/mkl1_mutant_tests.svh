  // ---------------------------------------------------------------------------
  // TESTS FOR SURVIVING MUTANTS
  // ---------------------------------------------------------------------------
  // Included into mkl1_tests_pkg. Each test checks a rule of the interface
  // that the directed and random tests above leave unchecked.

  function automatic line_addr_t line_of_address(paddr_t addr);
    return addr[PaddrWidth-1:LineOffsetWidth];
  endfunction

  // Requests for a tag parity error, served by mkl1_tag_flip in the tag
  // array: each new count flips the parity bit of every way holding the
  // line of tag_flip_address.
  int unsigned tag_flip_count;
  paddr_t tag_flip_address;

  // PARKED LOAD PROGRESS
  // Every parked load completes within 64 cycles of the first fill of its
  // line after it parked, also when the line is taken away at once.
  class park_progress_check extends mkl1_observer;
    localparam int unsigned Limit = 64;
    longint unsigned parked_at[int unsigned];
    longint unsigned filled_at[int unsigned];
    mkl1_core_op parked_ops[int unsigned];
    int unsigned measured;
    int unsigned worst;
    int unsigned errors;

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (op.op != OpLoad) return;
      if (outcome == OutPark && !parked_at.exists(op.id)) begin
        parked_at[op.id] = cycle;
        parked_ops[op.id] = op;
      end
      if (outcome == OutComplete && parked_at.exists(op.id)) begin
        if (filled_at.exists(op.id)) begin
          longint unsigned took = cycle - filled_at[op.id];
          measured++;
          if (took > worst) worst = int'(took);
          if (took > Limit) begin
            errors++;
            $error("park progress: %s completed %0d cycles after the fill of its line (limit %0d)",
                   op.image(), took, Limit);
          end
        end
        parked_at.delete(op.id);
        parked_ops.delete(op.id);
        filled_at.delete(op.id);
      end
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      if (msg.link != LinkL2Dat || msg.l2_dat.beat) return;
      foreach (parked_ops[id]) begin
        if (!filled_at.exists(id) && line_of_address(parked_ops[id].addr) == msg.line)
          filled_at[id] = msg.cycle;
      end
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      $display("park progress: %0d parked loads measured, worst %0d cycles after the fill", measured, worst);
      if (measured == 0) begin
        errors++;
        $error("park progress: no parked load was measured");
      end
    endfunction

    virtual function int unsigned error_count();
      return errors;
    endfunction
  endclass

  // Eight threads park on one line, each on its own word other than word 0,
  // and the peer writes the line close to its fill on a sweep of delays. A
  // slow L2 makes any second miss of a woken load overrun the limit.
  class capture_words_test extends mkl1_test_base;
    park_progress_check progress;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 80;
      settings.issue_pct = 50;
      progress = new();
      mkl1_test_registry::add_observer(progress);
    endfunction

    virtual function void build();
      for (int round = 0; round < 24; round++) begin
        paddr_t addr = word_address(8000 + round, 60 + round % 4);
        mkl1_phase p = phase(4);
        for (int t = 0; t < threads; t++) void'(load(p, t, addr | paddr_t'((t % 7 + 1) * 8)));
        peer_op(p, PeerWrite, addr | paddr_t'((round % 7 + 1) * 8), settings.l2_latency - 4 + round);
      end
    endfunction
  endclass

  // RESERVATION AFTER MAINTENANCE
  // A CBO invalidate clears every reservation on its line, so an SC after the
  // line has been brought back by another thread's load must fail.
  class removal_refill_test extends mkl1_test_base;
    mkl1_core_op late_sc[$];

    virtual function void build();
      for (int round = 0; round < 16; round++) begin
        paddr_t addr = word_address(8100 + round, 4 + round % 4, round % 8);
        int unsigned holder = round % threads;
        int unsigned cleaner = (round + 1) % threads;
        int unsigned reader = (round + 2) % threads;
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(2);
        mkl1_phase r = phase(2);
        mkl1_phase s = phase(2);
        if (round % 2) void'(load(p, holder, addr));
        void'(add(p, holder, OpLr, addr));
        void'(add(q, cleaner, OpCboInval, addr));
        void'(add(q, cleaner, OpFence, '0));
        void'(load(r, reader, addr));
        late_sc.push_back(add(s, holder, OpSc, addr));
      end
    endfunction

    virtual function void check(mkl1_core_op op);
      if (op.op == OpSc && op.result != 1 && op inside {late_sc})
        test_error($sformatf("%s succeeded after a CBO invalidate of its line", op.image()));
    endfunction
  endclass

  // OWNED ENTRIES AND TAG PARITY
  // A write prefetch brings a line in M with the home's data. The thread's
  // stores to it are owned at once but wait in its store buffer behind a
  // store that misses. A tag parity error then drops the line, which holds
  // no data of the cache yet, so no write may be lost: the stores must get
  // ownership again and be visible after the thread's FENCE.
  class parity_owned_test extends mkl1_test_base;
    mkl1_core_op flip_after[$];
    paddr_t flip_address[$];

    virtual function void build();
      for (int round = 0; round < 8; round++) begin
        int unsigned set = 8 + round % 4;
        paddr_t held = word_address(8200 + round, set);
        paddr_t other = word_address(8300 + round, 16 + set);
        paddr_t neighbour = word_address(8400 + round, set);
        int unsigned writer = round % threads;
        mkl1_phase p = phase(4);
        mkl1_phase q = phase(settings.l2_latency * 2);
        mkl1_phase r = phase(0);
        mkl1_phase s = phase(0);
        mkl1_phase u = phase(2);
        mkl1_core_op last;
        void'(add(p, writer, OpPrefetchW, held));
        void'(store(q, writer, other));
        for (int w = 1; w < 4; w++) last = store(q, writer, held | paddr_t'(w * 8));
        flip_after.push_back(last);
        flip_address.push_back(held);
        void'(load(r, (writer + 1) % threads, neighbour));
        void'(add(s, writer, OpFence, '0));
        for (int w = 1; w < 4; w++) void'(load(u, (writer + 2) % threads, held | paddr_t'(w * 8)));
      end
    endfunction

    virtual function void check(mkl1_core_op op);
      foreach (flip_after[i]) begin
        if (op == flip_after[i]) begin
          tag_flip_address = flip_address[i];
          tag_flip_count++;
        end
      end
    endfunction
  endclass

  // SC RE-ISSUE UNDER ITS HOLD
  // An SC on a shared line parks for its upgrade, and its thread re-issues
  // slowly. The fill hold that the Comp starts must last until the SC is
  // back (checked by ScHoldKept in the bound properties).
  class sc_reissue_hold_test extends mkl1_test_base;
    virtual function void configure(mkl1_tb_config settings);
      settings.issue_pct = 5;
    endfunction

    virtual function void build();
      for (int round = 0; round < 12; round++) begin
        paddr_t addr = word_address(8500 + round, 12 + round % 4);
        int unsigned t = round % threads;
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(2);
        peer_op(p, PeerRead, addr);
        void'(load(p, t, addr));
        void'(add(q, t, OpLr, addr));
        void'(add(q, t, OpSc, addr));
      end
    endfunction
  endclass

  // BACK-TO-BACK ATOMICS OF ONE THREAD
  // One thread alone sends AMOs and SCs to one word in consecutive cycles,
  // so each reads the word while the one ahead of it is in S1 or S2. Every
  // result must follow program order.
  class rmw_back_to_back_test extends mkl1_test_base;
    virtual function void build();
      for (int round = 0; round < 8; round++) begin
        paddr_t addr = word_address(8600 + round, 20 + round % 4);
        int unsigned t = round % threads;
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(2);
        void'(store(p, t, addr));
        void'(add(p, t, OpFence, '0));
        for (int i = 0; i < 6; i++) begin
          if (round % 2 && i % 3 == 2) begin
            void'(add(q, t, OpLr, addr));
            void'(add(q, t, OpSc, addr));
          end else begin
            void'(add(q, t, OpAmo, addr, SizeDouble, 1'b0, i % 2 ? AmoAdd : AmoSwap));
          end
        end
        void'(load(q, t, addr));
      end
    endfunction
  endclass

  // SIDE WRITES TO HIGH WAYS
  // Every thread allocates in ways 4 to 7 only, so no line of the test sits
  // in way 0. A store that hits an E line waits in its buffer behind a store
  // that misses, and another thread cleans the line meanwhile. The drain
  // that follows must leave the line dirty, so that it is written back when
  // four new lines of its set evict it, and a later load sees the store.
  // Between the rounds, AMOs to the low words of resident lines meet the
  // fills of other threads' misses, whose line reads share the data banks
  // with the AMOs' write halves.
  class side_write_ways_test extends apb_test;
    localparam logic [7:0] HighWays = 8'hf0;

    virtual function void build();
      for (int round = 0; round < 16; round++) begin
        int unsigned set = 40 + round % 8;
        int unsigned writer = round % threads;
        int unsigned cleaner = (round + 1) % threads;
        int unsigned evictor = (round + 2) % threads;
        int unsigned reader = (round + 3) % threads;
        paddr_t held = word_address(8800 + round, set);
        paddr_t missed = word_address(8900 + round, 48 + round % 8);
        paddr_t pad = word_address(9000 + cleaner, 56 + cleaner % 8);
        mkl1_phase p = phase(3);
        mkl1_phase q = phase(2);
        mkl1_phase r = phase(2);
        mkl1_phase s = phase(2);
        mkl1_phase u = phase(2);
        void'(load(p, writer, held));
        void'(load(p, cleaner, pad));
        void'(store(q, writer, missed));
        void'(store(q, writer, held | paddr_t'(8 * (1 + round % 7))));
        for (int k = 0; k < round % 6; k++) void'(load(q, cleaner, pad));
        void'(add(q, cleaner, OpCboClean, held));
        void'(add(q, cleaner, OpFence, '0));
        void'(add(q, writer, OpFence, '0));
        for (int w = 0; w < 4; w++) void'(load(r, evictor, word_address(9100 + round * 4 + w, set)));
        void'(load(s, reader, held | paddr_t'(8 * (1 + round % 7))));
        amo_bank_traffic(u, round);
      end
    endfunction

    // Half the threads send AMOs to words 0 and 1 of two resident lines
    // while the other half miss on lines of other sets.
    function void amo_bank_traffic(mkl1_phase p, int unsigned round);
      for (int t = 0; t < threads; t++) begin
        for (int i = 0; i < 8; i++) begin
          if (t % 2 == 0) begin
            paddr_t target = word_address(9300 + t * 2 + i % 2, 8 + t, (i / 2) % 2);
            void'(add(p, t, OpAmo, target, SizeDouble, 1'b0, AmoAdd));
          end else begin
            void'(load(p, t, word_address(9400 + (round * threads + t) * 8 + i, 16 + (t + i) % 16)));
          end
        end
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      if (!settings.partition) begin
        test_error("this test needs a build with partitioning");
        return;
      end
      all_masks(HighWays);
    endtask
  endclass

  // OWN DRAINS INTO A CAPTURED WORD
  // Threads 1 to 7 each write some bytes of their own word of X and then
  // load the whole word, and all park on X's fill. Every thread allocates in
  // way 0 only, and thread 0 evicts X with a load of Y on a sweep of delays
  // around the fill, so a load re-issued after the write-back completes from
  // the word captured at the fill. Its thread's own drain is the only way its
  // bytes reach that word, and the load must return them.
  class capture_own_drain_test extends model_case_test;
    int unsigned from_capture;

    virtual function void tune();
      one_way = 1'b1;
      sweep = 32;
      collision_text = "a parked load re-issued after its line had been written back";
    endfunction

    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      settings.issue_pct = 25;
    endfunction

    virtual function void build_round(model_round r);
      model_phase round_phase = stage(4);
      r.x = fresh(round_set(r));
      r.y = fresh(round_set(r));
      for (int t = 1; t < threads; t++) begin
        mkl1_core_op store_op = at_op(round_phase, 0, t, OpStore, r.x | paddr_t'(8 * t));
        if (store_op != null) store_op.mask = byte_mask_t'(8'h0f << ((t + r.index) % 5));
        r.ops[$sformatf("store%0d", t)] = store_op;
        r.ops[$sformatf("load%0d", t)] = at_op(round_phase, 0, t, OpLoad, r.x | paddr_t'(8 * t));
      end
      r.ops["evict"] = at_op(round_phase, latency - 8 + r.offset, 0, OpLoad, r.y);
    endfunction

    // The values are checked by the reference checker. A round counts when
    // a load was re-issued after X's write-back.
    virtual function bit evaluate(model_round r);
      mkl1_link_msg back = log.request(ReqWriteBack, r.x, r.ops["store1"].accept_cycle);
      bit met = 1'b0;
      for (int t = 1; t < threads; t++) begin
        mkl1_core_op load_op = r.ops[$sformatf("load%0d", t)];
        mkl1_core_op store_op = r.ops[$sformatf("store%0d", t)];
        word_t expected = load_op.result;
        for (int b = 0; b < WordBytes; b++) if (store_op.mask[b]) expected[b*8+:8] = store_op.data[b*8+:8];
        if (load_op.result != expected)
          fail(r, $sformatf("thread %0d's load returned %016h without the bytes %02h of its own store %016h", t,
                            load_op.result, store_op.mask, store_op.data));
        if (back == null || load_op.accept_cycle <= back.cycle) continue;
        met = 1'b1;
        if (log.reads(r.x, back.cycle, load_op.complete_cycle) == 0) from_capture++;
      end
      details = $sformatf(", %0d loads in them completed without a new read of X", from_capture);
      return met;
    endfunction
  endclass

  // PREFETCH ROOM UNDER LOAD
  // Every thread runs a stream at distance 8 against a slow L2, so the
  // streams together ask for far more lines than the MSHRs hold. Threads
  // from first_store on stream stores, whose ownership requests compete
  // with their own prefetches for the miss queue. Lookups dropped for MSHR
  // or queue room must give their lines back, so no stream skips a line
  // (checked by the prefetcher monitor against each thread's exact stream
  // table), and every demand access still completes.
  class pf_room_pressure_test extends pf_test;
    int unsigned first_store = 6;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 150;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      for (int t = 0; t < threads; t++) stream_into(p, stream(t, Strides[(t + 3) % 8], t >= first_store, 120));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5];
      counters_start();
      prefetch_on(8'hff, 8);
      run_phases(1);
      settle(2 * settings.l2_latency);
      read_pf_counters(values);
      check_pf_counters(values);
      check_streams_exact();
      need("prefetch passes dropped for want of MSHRs or room", values[2], 20);
      need("hardware prefetches", mon().hw_requests, threads * 8);
      need("demand accesses that joined a hardware prefetch", mon().late, 10);
      mon().report("test");
    endtask
  endclass

  // PREFETCH COUNTERS WITHOUT PREFETCHES
  // Every prefetcher stays off. All threads load and store words of one
  // new line at a time, so most accesses join the miss that the access one
  // cycle ahead of them has just sent. With no hardware prefetch in the
  // block, counters 57 to 61 must stay at zero.
  class pf_counts_demand_joins_test extends pf_test;
    virtual function void build();
      for (int round = 0; round < 40; round++) begin
        paddr_t line = word_address(9700 + round, round % 64);
        mkl1_phase p = phase(4);
        for (int t = 0; t < threads; t++) begin
          if ((t + round) % 3 == 2) void'(store(p, t, line | paddr_t'(8 * t)));
          else void'(load(p, t, line | paddr_t'(8 * t)));
        end
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5];
      logic [31:0] misses;
      longint unsigned sent = 0;
      if (!settings.counters) begin
        test_error("this test needs a build with counters");
        return;
      end
      counters_start();
      run_phases(phases.size());
      settle();
      for (int t = 0; t < threads; t++) begin
        reg_read(CounterAddr + 12'(4 * (CountMiss + t)), misses);
        sent += misses;
      end
      read_pf_counters(values);
      for (int n = 0; n < 5; n++)
        if (values[n] != 0) test_error($sformatf("COUNTER[%0d] reads %0d with every prefetcher off", CountPfPass + n, values[n]));
      need("misses that joined a miss already sent", sent > mon().requests ? sent - mon().requests : 0, 40);
    endtask
  endclass

  function automatic mkl1_program mutant_test(string name);
    case (name)
      "capture_words": begin capture_words_test t = new(); return t; end
      "removal_refill": begin removal_refill_test t = new(); return t; end
      "parity_owned": begin parity_owned_test t = new(); return t; end
      "sc_reissue_hold": begin sc_reissue_hold_test t = new(); return t; end
      "rmw_back_to_back": begin rmw_back_to_back_test t = new(); return t; end
      "side_write_ways": begin side_write_ways_test t = new(); return t; end
      "capture_own_drain": begin capture_own_drain_test t = new(); return t; end
      "pf_room_pressure": begin pf_room_pressure_test t = new(); return t; end
      "pf_room_pressure_loads": begin
        pf_room_pressure_test t = new();
        t.first_store = MaxThreads;
        return t;
      end
      "pf_counts_demand_joins": begin pf_counts_demand_joins_test t = new(); return t; end
      default: return null;
    endcase
  endfunction
