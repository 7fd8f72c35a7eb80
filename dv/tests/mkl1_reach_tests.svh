  // ---------------------------------------------------------------------------
  // CASES THAT ONLY A DIRECTED TEST REACHES
  // ---------------------------------------------------------------------------
  // Each test sweeps the offset between its colliding events, one round per
  // offset on fresh lines, as the protocol model cases do. Whether a round
  // reached its case is read from the records of the case's cover point in
  // mkl1_cover_reach, by the round's set or line, and from nothing else of
  // the design. The test fails when fewer rounds than it states reached the
  // case. Data is judged by the reference checker.
  virtual class reach_case_test extends model_case_test;
    int unsigned least = 4;  // rounds that must reach the case
    bit least_checked;
    string offsets;

    // Test-specific text for the summary line
    virtual function string extra();
      return "";
    endfunction

    // A round that reached the case, listed by its offset
    function bit note_reached(model_round r);
      offsets = {offsets, offsets == "" ? "" : " ", $sformatf("%0d", r.offset)};
      details = {extra(), ", offsets ", offsets};
      return 1'b1;
    endfunction

    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!least_checked) begin
        least_checked = 1'b1;
        if (collisions > 0 && collisions < least)
          test_error($sformatf("the case occurred in %0d rounds, below the %0d this test must show (%s)", collisions,
                               least, collision_text));
      end
      return 1'b1;
    endfunction
  endclass

  // E LINE UNDER AN OWNED PARTIAL STORE
  // X is dirty. Thread 0 stores to Z, which misses, and then to the upper
  // half of word 1 of X, which waits behind Z in its store buffer, owned.
  // Thread 2 cleans X, and the WbAck of the WriteClean makes X E under the
  // owned entry. The home holds Z's grant until that WbAck has arrived, so
  // the partial drain of X starts only after Z's store has drained, while X
  // is E. The colliding event of a subclass is released a swept number of
  // cycles after Z's grant: requests listed in late and the peer operations
  // of the round phase wait for it.
  virtual class reach_e_drain_test extends reach_case_test;
    model_round by_z[line_addr_t];
    model_round by_phase[int unsigned];
    longint unsigned release_at[int unsigned];  // by round
    longint unsigned asked_at[line_addr_t];
    mkl1_core_op late[$];

    // Offset of the release from Z's grant
    pure virtual function int unsigned release_offset(model_round r);

    // The colliding event, added to the round phase
    pure virtual function void add_event(model_round r, model_phase round_phase);

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      mkl1_core_op partial;
      r.x = fresh(round_set(r));
      r.y = fresh(52 + r.index % 4);
      r.ops["dirty"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.ops["miss"] = at_op(round_phase, 0, 0, OpStore, r.y);
      partial = at_op(round_phase, 0, 0, OpStore, r.x | paddr_t'(8));
      partial.mask = 8'hf0;
      r.ops["store"] = partial;
      r.ops["fence"] = at_op(round_phase, 0, 0, OpFence, '0);
      r.ops["clean"] = at_op(round_phase, 8, 2, OpCboClean, r.x);
      void'(at_op(round_phase, 8, 2, OpFence, '0));
      add_event(r, round_phase);
      r.ops["check"] = at_op(check_phase, 0, 3, OpLoad, r.x | paddr_t'(8));
      by_z[line_of(r.y)] = r;
      by_phase[phases.size() - 2] = r;
    endfunction

    // Z's data waits for the WbAck of X's WriteClean. A round whose clean
    // sent nothing is let go after a while, so the run cannot hang.
    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      model_round r;
      mkl1_link_msg clean;
      mkl1_link_msg clean_ack;
      if (!by_z.exists(line)) return 1'b1;
      r = by_z[line];
      if (release_at.exists(r.index)) return 1'b1;
      if (!asked_at.exists(line)) asked_at[line] = cycle;
      clean = log.request(ReqWriteClean, r.x, r.ops["miss"].accept_cycle);
      clean_ack = log.ack(clean);
      if ((clean_ack == null || cycle < clean_ack.cycle + 2) && cycle < asked_at[line] + 400) return 1'b0;
      release_at[r.index] = cycle + release_offset(r);
      return 1'b1;
    endfunction

    function bit released(longint unsigned cycle);
      if (!by_phase.exists(current)) return 1'b1;
      return release_at.exists(by_phase[current].index) && cycle >= release_at[by_phase[current].index];
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_phase p;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      if (p.next[thread] < p.ops[thread].size() && p.ops[thread][p.next[thread]] inside {late} &&
          !released(cycle + 1))
        return null;
      return super.next_op(thread, cycle);
    endfunction

    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      mkl1_phase p;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      if (p.peer_next >= p.peer.size() || !released(cycle)) return null;
      return p.peer[p.peer_next++];
    endfunction
  endclass

  // DRAIN CANCELLED IN THE WRITE-HALF QUEUE
  // Every thread allocates in way 0 only. Once X is E under the partial
  // drain, thread 4 misses on V in X's set, so X is its victim, and threads
  // 1 to 3 load words of X's word group, which keeps the group's banks from
  // the drain's write half. When X leaves its way while that write half
  // waits in its queue, the write half must write nothing and the store must
  // ask for ownership again. When X has been written first, it leaves as a
  // dirty victim with the store.
  class reach_drain_cancel_test extends reach_e_drain_test;
    virtual function void tune();
      one_way = 1'b1;
      sweep = 36;
      least = 4;
      collision_text = "a drain's write half was cancelled while it waited in the side unit's queue";
    endfunction

    virtual function int unsigned release_offset(model_round r);
      return 4 + r.offset % 12;
    endfunction

    virtual function void add_event(model_round r, model_phase round_phase);
      mkl1_core_op victim = at_op(round_phase, 0, 4, OpLoad, fresh(round_set(r)));
      late.push_back(victim);
      r.ops["victim"] = victim;
      for (int t = 1; t <= 3; t++)
      for (int unsigned i = 0; i < 3; i++)
        late.push_back(at_op(round_phase, 0, t, OpLoad, word_address(ModelTag - 16 + t, 56 + t, 2 * i + 1)));
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_core_op fence = r.ops["fence"];
      mkl1_core_op victim = r.ops["victim"];
      if (mkl1_cover_reach_pkg::count_set(mkl1_cover_reach_pkg::drain_cancel_sets, set_idx_t'(round_set(r))) == 0)
        return 1'b0;
      // The store outlived its cancelled drain, so it needed X again
      if (log.ownership_requests(r.x, victim.accept_cycle, fence.complete_cycle) == 0)
        fail(r, "the drain was cancelled, but no ownership request for X followed before the FENCE completed");
      return note_reached(r);
    endfunction
  endclass

  // SNPSHARED LOOKUP UNDER A PARTIAL DRAIN OF AN E LINE
  // Once X is E under the partial drain, a peer read of X is released. A
  // SnpShared lookup that finds X in E while the drain's word is locked must
  // wait, because the write half makes X M. Either the snoop takes dirty data
  // or the drain asks for ownership again. A drain does not start on the set
  // of a snoop after the snoop's transfer, so the read's release sweeps eight
  // offsets around the one whose snoop arrives as the drain starts.
  class reach_shared_wait_rmw_test extends reach_e_drain_test;
    virtual function void tune();
      sweep = 48;
      least = 4;
      collision_text = "a SnpShared lookup found X in E under its own partial drain";
    endfunction

    virtual function int unsigned release_offset(model_round r);
      return 4 + r.offset % 8;
    endfunction

    virtual function void add_event(model_round r, model_phase round_phase);
      r.peers["read"] = peer(round_phase, PeerRead, r.x | paddr_t'(8), 0);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_core_op fence = r.ops["fence"];
      mkl1_link_msg snoop_msg = log.snoop(SnpShared, r.x, store_op.accept_cycle);
      mkl1_link_msg resp = log.answer(snoop_msg);
      if (mkl1_cover_reach_pkg::count_line(mkl1_cover_reach_pkg::shared_wait_rmw_lines, line_of(r.x)) == 0)
        return 1'b0;
      if (resp == null) begin
        fail(r, "the SnpShared of X that waited for the drain was not answered");
        return note_reached(r);
      end
      // A clean answer left X without the store, so the drain must own X again
      if (!(resp.l1_rsp.data_follows && resp.l1_rsp.dirty) &&
          log.ownership_requests(r.x, resp.cycle, fence.complete_cycle) == 0)
        fail(r, $sformatf("SnpShared of X answered at %0d without dirty data, and no ownership request for X followed before the FENCE completed at %0d",
                          resp.cycle, fence.complete_cycle));
      return note_reached(r);
    endfunction
  endclass

  // CLEAN SNOOP BESIDE A PARTIAL DRAIN OF ITS SET
  // As above, but thread 1 first reads C, a line of X's set that only this
  // cache holds, and three lines of other sets. At the release the home
  // snoops C and then the other three back to back with SnpShared. C has
  // no store or word lock of its own, so it must be answered within the
  // clean bound while the drain locks a word of X. The younger lookups come
  // ahead of any data pass that C's lookup might ask for, so such a pass
  // shows as a late SnpResp. The ports do not show the drain start, so a
  // round is placed by the gap from Z's first CompData beat to C's snoop.
  // For the gaps of DrainGapFirst to DrainGapLast the drain of X starts
  // within two cycles of that transfer and still holds its lock at C's
  // lookup.
  class snoop_clean_beside_drain_test extends reach_e_drain_test;
    localparam int unsigned DrainGapFirst = 9;
    localparam int unsigned DrainGapLast = 10;
    localparam int unsigned Snooped = 4;
    paddr_t clean_lines[int unsigned][Snooped];  // by round, C first
    bit snooped[int unsigned];
    int unsigned rounds_by_gap[int unsigned];
    int unsigned worst;
    int unsigned shared_grants;

    virtual function void tune();
      sweep = 72;
      least = 4;
      collision_text = "a SnpShared of a clean E line met a partial drain of another line of its set";
    endfunction

    virtual function int unsigned release_offset(model_round r);
      return 2 + r.offset % 12;
    endfunction

    // The setup and check phases are the ones either side of the round phase
    virtual function void add_event(model_round r, model_phase round_phase);
      model_phase setup_phase;
      model_phase check_phase;
      void'($cast(setup_phase, phases[phases.size() - 3]));
      void'($cast(check_phase, phases[phases.size() - 1]));
      for (int i = 0; i < Snooped; i++) begin
        paddr_t line = fresh(i == 0 ? round_set(r) : 56 + (r.index * (Snooped - 1) + i) % 8);
        clean_lines[r.index][i] = line;
        r.ops[$sformatf("read%0d", i)] = at_op(setup_phase, 0, 1, OpLoad, line | paddr_t'(16));
        r.ops[$sformatf("recheck%0d", i)] = at_op(check_phase, 0, 1, OpLoad, line | paddr_t'(8));
      end
    endfunction

    virtual function void home_snoops(longint unsigned cycle, ref line_addr_t lines[$], ref bit shared[$]);
      foreach (release_at[index]) begin
        if (snooped.exists(index) || cycle < release_at[index]) continue;
        snooped[index] = 1'b1;
        for (int i = 0; i < Snooped; i++) begin
          lines.push_back(line_of(clean_lines[index][i]));
          shared.push_back(1'b1);
        end
      end
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op miss = r.ops["miss"];
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg z_read = log.request(ReqReadUnique, r.y, miss.accept_cycle);
      mkl1_link_msg z_grant = log.grant(z_read);
      mkl1_link_msg snoops[Snooped];
      longint unsigned gap;
      bit exclusive = 1'b1;
      if (z_grant == null || z_grant.link != LinkL2Dat) begin
        fail(r, "no CompData answered the ReadUnique of Z");
        return 1'b0;
      end
      for (int i = 0; i < Snooped; i++) begin
        paddr_t line = clean_lines[r.index][i];
        mkl1_link_msg read = log.request(ReqReadShared, line, 0);
        mkl1_link_msg grant = log.grant(read);
        mkl1_link_msg resp;
        longint unsigned took;
        if (grant == null || grant.link != LinkL2Dat) begin
          fail(r, $sformatf("no CompData answered the ReadShared of %011h", line_of(line)));
          return 1'b0;
        end
        // The home grants S to a lone reader in one read of five
        if (i == 0 && grant.l2_dat.grant != MesiE) exclusive = 1'b0;
        snoops[i] = log.snoop(SnpShared, line, store_op.accept_cycle);
        resp = log.answer(snoops[i]);
        if (snoops[i] == null) begin
          fail(r, $sformatf("the home sent no SnpShared of %011h", line_of(line)));
          return 1'b0;
        end
        if (resp == null) begin
          fail(r, $sformatf("the SnpShared of %011h at %0d was not answered", line_of(line), snoops[i].cycle));
          return 1'b0;
        end
        took = resp.cycle - snoops[i].cycle;
        if (took > worst) worst = int'(took);
        if (took > mkl1_perf_pkg::SnoopCleanLimit)
          fail(r, $sformatf("the SnpShared of clean or absent line %011h at %0d, %0d cycles after Z's data, was answered at %0d, %0d cycles (limit %0d)",
                            line_of(line), snoops[i].cycle, snoops[i].cycle - z_grant.cycle, resp.cycle, took,
                            mkl1_perf_pkg::SnoopCleanLimit));
      end
      if (!exclusive) begin
        shared_grants++;
        details = extra();
        return 1'b0;
      end
      if (snoops[0].cycle < z_grant.cycle) return 1'b0;
      gap = snoops[0].cycle - z_grant.cycle;
      if (rounds_by_gap.exists(int'(gap))) rounds_by_gap[int'(gap)]++;
      else rounds_by_gap[int'(gap)] = 1;
      details = extra();
      if (gap < DrainGapFirst || gap > DrainGapLast) return 1'b0;
      return note_reached(r);
    endfunction

    virtual function string extra();
      string text = $sformatf("; %0d rounds with C granted S; worst answer %0d cycles; rounds by gap from Z's data to C's snoop:",
                              shared_grants, worst);
      foreach (rounds_by_gap[gap]) text = {text, $sformatf(" %0d:%0d", gap, rounds_by_gap[gap])};
      return text;
    endfunction
  endclass

  // TWO WRITECLEANS OF ONE LINE FROM THE REGISTERS
  // Thread 0 allocates in way 7 only, so each round's X has a known set and
  // way. In even rounds a set and way clean sends the first WriteClean and
  // the whole-cache clean the second. In odd rounds X sits in the last set,
  // so the whole-cache walk reaches it last, and a set and way clean follows
  // it. Between the two, thread 1 stores to word 1 of X, and a peer read of
  // X waits at the home behind the first WriteClean. A slow L2 keeps the
  // first WbAck out until the second copy is taken. The line must stay dirty
  // until the second WbAck, so the snoop between the WbAcks gets dirty data.
  class reach_clean_twice_test extends reach_case_test;
    localparam int unsigned CleanWay = 7;
    int unsigned setup_of[int unsigned];
    int unsigned store_of[int unsigned];
    int unsigned peer_of[int unsigned];
    int unsigned reached[2];

    virtual function void tune();
      sweep = 8;
      latency = 100;
      least = 8;
      collision_text = "a register clean took a second copy of X while the first one waited for its WbAck";
    endfunction

    function bit whole_first(model_round r);
      return r.index % 2 == 1;
    endfunction

    function int unsigned clean_set(model_round r);
      return whole_first(r) ? sets - 1 : 1 + r.index / 2;
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase store_phase = stage(0);
      model_phase peer_phase = stage(0);
      setup_of[r.index] = phases.size() - 3;
      store_of[r.index] = phases.size() - 2;
      peer_of[r.index] = phases.size() - 1;
      r.x = fresh(clean_set(r));
      r.ops["dirty"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.ops["store"] = at_op(store_phase, 0, 1, OpStore, r.x | paddr_t'(8));
      void'(at_op(store_phase, 0, 1, OpFence, '0));
      r.peers["read"] = peer(peer_phase, PeerRead, r.x | paddr_t'(8), 0);
    endfunction

    function logic [31:0] by_set_way(int unsigned set, int unsigned way);
      return {13'h0, 3'(way), 2'h0, 6'(set), 6'h0, MaintClean};
    endfunction

    task wait_maint_idle();
      logic [31:0] status;
      longint unsigned start = now();
      do reg_read(MaintStatusAddr, status); while (status[0] && now() - start < 4000);
      if (status[0]) test_error("maintenance still busy after 4000 cycles");
    endtask

    // Waits until X's WriteClean has left, sent at or after from
    task wait_clean(paddr_t x, longint unsigned from);
      longint unsigned start = now();
      while (log.request(ReqWriteClean, x, from) == null && now() - start < 4000) bus.wait_cycles(1);
      if (log.request(ReqWriteClean, x, from) == null)
        test_error($sformatf("no WriteClean of line %011h within 4000 cycles of the clean", line_of(x)));
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      if (!settings.partition) begin
        test_error("this test needs a build with partitioning");
        return;
      end
      reg_write(PartMaskAddr, 32'(1 << CleanWay));
      foreach (rounds[i]) begin
        model_round r = rounds[i];
        longint unsigned from;
        run_phases(setup_of[i] + 1);
        from = now();
        if (whole_first(r)) reg_write(MaintCmdAddr, 32'h8 | 32'(MaintClean));
        else reg_write(MaintCmdAddr, by_set_way(clean_set(r), CleanWay));
        wait_clean(r.x, from);
        run_phases(store_of[i] + 1);
        open_phases = peer_of[i] + 1;
        bus.wait_cycles(4);
        wait_maint_idle();
        if (whole_first(r)) reg_write(MaintCmdAddr, by_set_way(clean_set(r), CleanWay));
        else reg_write(MaintCmdAddr, 32'h8 | 32'(MaintClean));
        run_phases(peer_of[i] + 1);
        wait_maint_idle();
        bus.wait_cycles(latency + 20);
      end
      reg_write(PartMaskAddr, 32'hff);
    endtask

    virtual function bit evaluate(model_round r);
      mkl1_core_op dirty = r.ops["dirty"];
      mkl1_link_msg first_clean = log.request(ReqWriteClean, r.x, dirty.complete_cycle);
      mkl1_link_msg second_clean = first_clean == null ? null : log.request(ReqWriteClean, r.x, first_clean.cycle + 1);
      mkl1_link_msg first_ack = log.ack(first_clean);
      mkl1_link_msg second_ack = log.ack(second_clean);
      mkl1_link_msg snoop_msg;
      mkl1_link_msg resp;
      if (first_clean == null || second_clean == null || first_ack == null || second_ack == null) begin
        fail(r, "two WriteCleans of X with their WbAcks were not seen");
        return 1'b0;
      end
      if (mkl1_cover_reach_pkg::count_line(mkl1_cover_reach_pkg::clean_superseded_lines, line_of(r.x)) == 0)
        return 1'b0;
      if (second_clean.cycle >= first_ack.cycle)
        fail(r, $sformatf("the second WriteClean at %0d did not leave before the first WbAck at %0d",
                          second_clean.cycle, first_ack.cycle));
      snoop_msg = log.snoop(SnpShared, r.x, first_ack.cycle);
      resp = log.answer(snoop_msg);
      if (snoop_msg == null || snoop_msg.cycle >= second_ack.cycle)
        fail(r, "no SnpShared of X came between the two WbAcks");
      else if (resp == null || !resp.l1_rsp.data_follows || !resp.l1_rsp.dirty)
        fail(r, $sformatf("SnpShared at %0d, between the WbAcks at %0d and %0d, was not answered with dirty data",
                          snoop_msg.cycle, first_ack.cycle, second_ack.cycle));
      reached[whole_first(r)]++;
      return note_reached(r);
    endfunction

    virtual function string extra();
      return $sformatf(", %0d with the set and way clean first and %0d with the whole-cache clean first", reached[0],
                       reached[1]);
    endfunction
  endclass

  // SNOOP ONE CYCLE BEHIND A FILL OF ITS LINE
  // Thread 0 misses on X, or upgrades it from S, and the peer writes X at a
  // swept offset around the grant, so the home snoops X as soon as this
  // cache's CompAck lets it. A snoop lookup of X would have to leave S2 in
  // the cycle after the fill pass of X did, but the CompAck follows that
  // pass, so the test also reports how close the snoop came.
  class reach_snoop_behind_fill_test extends reach_case_test;
    longint unsigned nearest = NoCycle;

    virtual function void tune();
      sweep = 32;
      latency = 12;
      least = 1;
      collision_text = "a snoop lookup of X left S2 one cycle behind the fill pass of X";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      bit upgrade = r.index % 2 == 1;
      r.x = fresh(round_set(r));
      if (upgrade) begin
        r.peers["share"] = peer(setup_phase, PeerRead, r.x, 0);
        void'(at_op(setup_phase, 4, 0, OpLoad, r.x));
        r.ops["miss"] = at_op(round_phase, 0, 0, OpStore, r.x);
        void'(at_op(round_phase, 0, 0, OpFence, '0));
      end else begin
        r.ops["miss"] = at_op(round_phase, 0, 0, OpLoad, r.x);
      end
      r.peers["write"] = peer(round_phase, PeerWrite, r.x | paddr_t'(8), latency - 8 + r.offset / 2);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op miss = r.ops["miss"];
      mkl1_link_msg ack = log.first(LinkL1Rsp, int'(L1RspCompAck), r.x, miss.accept_cycle);
      mkl1_link_msg snoop_msg = ack == null ? null : log.first(LinkSnp, -1, r.x, ack.cycle);
      if (snoop_msg != null && snoop_msg.cycle - ack.cycle < nearest) nearest = snoop_msg.cycle - ack.cycle;
      details = extra();
      if (mkl1_cover_reach_pkg::count_line(mkl1_cover_reach_pkg::snoop_behind_fill_lines, line_of(r.x)) == 0)
        return 1'b0;
      return note_reached(r);
    endfunction

    virtual function string extra();
      return $sformatf("; shortest gap from a CompAck to the next snoop of its line %0d", nearest);
    endfunction
  endclass

  function automatic mkl1_program make_reach_test(string name);
    case (name)
      "reach_drain_cancel": begin reach_drain_cancel_test t = new(); return t; end
      "reach_shared_wait_rmw": begin reach_shared_wait_rmw_test t = new(); return t; end
      "snoop_clean_beside_drain": begin snoop_clean_beside_drain_test t = new(); return t; end
      "reach_clean_twice": begin reach_clean_twice_test t = new(); return t; end
      "reach_snoop_behind_fill": begin reach_snoop_behind_fill_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_reach_test_names(ref string names[$]);
    names = {names, "reach_drain_cancel", "reach_shared_wait_rmw", "snoop_clean_beside_drain", "reach_clean_twice", "reach_snoop_behind_fill"};
  endfunction
