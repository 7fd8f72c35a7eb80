  // ---------------------------------------------------------------------------
  // WRITECLEAN CASES
  // ---------------------------------------------------------------------------
  // Two WriteCleans of X in flight with a store to X between them. Thread 0
  // cleans X, thread 1 stores to word 1 of X, and thread 0 cleans X again
  // while the first WriteClean waits for its WbAck. A peer read of X is swept
  // across the two WbAcks. Only the second copy can hold the store, so the
  // first WbAck must leave the line dirty, a snoop between the WbAcks must be
  // answered with dirty data, and the store must reach the home.
  class writeclean_twice_test extends model_case_test;
    int unsigned least_twice = 16;  // rounds with both WriteCleans in flight around the store
    int unsigned least_between = 4;  // rounds with a snoop between the two WbAcks
    int unsigned between;
    bit counted;

    virtual function void tune();
      sweep = 48;
      collision_text = "two WriteCleans of X were in flight with a store to X between them";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(8);
      int unsigned store_at = 14 + r.offset % 3;
      int unsigned second_clean = 16 + 2 * (r.offset % 6);
      r.x = fresh(round_set(r));
      r.ops["old"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.ops["clean"] = at_op(round_phase, 0, 0, OpCboClean, r.x);
      r.ops["store"] = at_op(round_phase, store_at, 1, OpStore, r.x | paddr_t'(8));
      r.ops["fence"] = at_op(round_phase, store_at, 1, OpFence, '0);
      r.ops["again"] = at_op(round_phase, second_clean, 0, OpCboClean, r.x);
      r.peers["snoop"] = peer(round_phase, PeerRead, r.x | paddr_t'(8), 12 + 3 * (r.offset / 6));
      r.peers["read"] = peer(check_phase, PeerRead, r.x | paddr_t'(8), 0);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op old_op = r.ops["old"];
      mkl1_core_op store_op = r.ops["store"];
      mkl1_core_op fence = r.ops["fence"];
      mkl1_link_msg first_clean = log.request(ReqWriteClean, r.x, old_op.complete_cycle);
      mkl1_link_msg second_clean = first_clean == null ? null : log.request(ReqWriteClean, r.x, first_clean.cycle + 1);
      mkl1_link_msg first_ack = log.ack(first_clean);
      mkl1_link_msg second_ack = log.ack(second_clean);
      mkl1_link_msg snoop_msg;
      mkl1_link_msg resp;
      word_t value;
      expect_value(r, "peer read after the round", r.peers["read"].result, store_op.data);
      if (first_clean == null || second_clean == null || first_ack == null || second_ack == null) return 1'b0;
      if (second_clean.cycle >= first_ack.cycle) return 1'b0;
      if (store_op.complete_cycle <= first_clean.cycle || store_op.complete_cycle >= second_clean.cycle) return 1'b0;
      if (log.request(ReqWriteBack, r.x, first_clean.cycle) != null) return 1'b1;

      // Snoop between the two WbAcks
      snoop_msg = log.snoop(SnpShared, r.x, first_ack.cycle);
      if (snoop_msg == null || snoop_msg.cycle >= second_ack.cycle) return 1'b1;
      between++;
      resp = log.answer(snoop_msg);
      if (resp == null || !resp.l1_rsp.data_follows || !resp.l1_rsp.dirty) begin
        fail(r, $sformatf("SnpShared at %0d, between the WbAcks at %0d and %0d, was not answered with dirty data",
                          snoop_msg.cycle, first_ack.cycle, second_ack.cycle));
      end else if (fence.complete_cycle < snoop_msg.cycle) begin
        if (!log.word_sent(resp, 1, value)) fail(r, "the snoop answer has no data on the link");
        else expect_value(r, "word 1 of the snoop answer", value, store_op.data);
      end
      return 1'b1;
    endfunction

    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!counted) begin
        counted = 1'b1;
        $display("%s: a snoop came between the two WbAcks in %0d of %0d rounds", settings.test_name, between,
                 rounds.size());
        if (collisions < least_twice)
          test_error($sformatf("two WriteCleans around a store occurred in %0d rounds, below the %0d required",
                               collisions, least_twice));
        if (between < least_between)
          test_error($sformatf("a snoop between the two WbAcks occurred in %0d rounds, below the %0d required",
                               between, least_between));
      end
      return 1'b1;
    endfunction
  endclass

  function automatic mkl1_program make_coherence_test(string name);
    case (name)
      "writeclean_twice": begin writeclean_twice_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_coherence_test_names(ref string names[$]);
    names = {names, "writeclean_twice"};
  endfunction
