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

  function automatic mkl1_program mutant_test(string name);
    case (name)
      "capture_words": begin capture_words_test t = new(); return t; end
      "removal_refill": begin removal_refill_test t = new(); return t; end
      "parity_owned": begin parity_owned_test t = new(); return t; end
      "sc_reissue_hold": begin sc_reissue_hold_test t = new(); return t; end
      "rmw_back_to_back": begin rmw_back_to_back_test t = new(); return t; end
      default: return null;
    endcase
  endfunction
