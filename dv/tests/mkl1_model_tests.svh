  // ---------------------------------------------------------------------------
  // PROTOCOL MODEL CASES
  // ---------------------------------------------------------------------------
  // Each counterexample of the protocol models, driven at the ports. The two
  // events of a case cannot be put into one cycle from the ports, so every
  // test sweeps the offset between them, one round per offset on fresh
  // lines, and decides per round from the link messages whether the case
  // occurred. A test fails when it occurred in no round.
  localparam longint unsigned NoCycle = 64'hffff_ffff_ffff_ffff;
  localparam int unsigned ModelWbb = 4;  // write-back buffers of the full build
  localparam int unsigned ModelTag = 20000;

  // Every link message and wake seen by the testbench
  class model_link_log extends mkl1_observer;
    mkl1_link_msg msgs[$];
    longint unsigned wakes[MaxThreads][$];

    virtual function void link_message(mkl1_link_msg msg);
      msgs.push_back(msg);
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      wakes[thread].push_back(cycle);
    endfunction

    mkl1_core_op parked[$];
    longint unsigned parked_cycle[$];

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (outcome != OutPark) return;
      parked.push_back(op);
      parked_cycle.push_back(cycle);
    endfunction

    function int code_of(mkl1_link_msg msg);
      case (msg.link)
        LinkReq: return int'(msg.req.op);
        LinkL2Rsp: return int'(msg.l2_rsp.op);
        LinkL2Dat: return int'(msg.l2_dat.beat);
        LinkSnp: return int'(msg.snp.op);
        LinkL1Rsp: return int'(msg.l1_rsp.op);
        default: return int'(msg.l1_dat.op);
      endcase
    endfunction

    // First message of a link for a line in [from, to]; code -1 takes any kind
    function mkl1_link_msg first(link_e link, int code, paddr_t addr, longint unsigned from,
                                 longint unsigned to = NoCycle);
      foreach (msgs[i]) begin
        if (msgs[i].cycle < from || msgs[i].cycle > to) continue;
        if (msgs[i].link != link || msgs[i].line != line_of(addr)) continue;
        if (code >= 0 && code_of(msgs[i]) != code) continue;
        return msgs[i];
      end
      return null;
    endfunction

    function int unsigned count(link_e link, int code, paddr_t addr, longint unsigned from,
                                longint unsigned to = NoCycle);
      int unsigned found = 0;
      foreach (msgs[i]) begin
        if (msgs[i].cycle < from || msgs[i].cycle > to) continue;
        if (msgs[i].link != link || msgs[i].line != line_of(addr)) continue;
        if (code >= 0 && code_of(msgs[i]) != code) continue;
        found++;
      end
      return found;
    endfunction

    function mkl1_link_msg request(l2_req_op_e op, paddr_t addr, longint unsigned from,
                                   longint unsigned to = NoCycle);
      return first(LinkReq, int'(op), addr, from, to);
    endfunction

    function int unsigned reads(paddr_t addr, longint unsigned from, longint unsigned to = NoCycle);
      return count(LinkReq, int'(ReqReadShared), addr, from, to) + count(LinkReq, int'(ReqReadUnique), addr, from, to);
    endfunction

    function int unsigned ownership_requests(paddr_t addr, longint unsigned from, longint unsigned to = NoCycle);
      return count(LinkReq, int'(ReqCleanUnique), addr, from, to) + count(LinkReq, int'(ReqReadUnique), addr, from, to);
    endfunction

    // a request of this cache for the line still waits for its Comp or data
    function bit miss_open(paddr_t addr, longint unsigned cycle);
      foreach (msgs[i]) begin
        mkl1_link_msg answered;
        if (msgs[i].link != LinkReq || msgs[i].line != line_of(addr) || msgs[i].cycle > cycle) continue;
        if (!(msgs[i].req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})) continue;
        answered = grant(msgs[i]);
        if (answered == null || answered.cycle >= cycle) return 1'b1;
      end
      return 1'b0;
    endfunction

    function mkl1_link_msg snoop(l2_snp_op_e op, paddr_t addr, longint unsigned from);
      return first(LinkSnp, int'(op), addr, from);
    endfunction

    // the SnpResp that answers a snoop
    function mkl1_link_msg answer(mkl1_link_msg snoop_msg);
      if (snoop_msg == null) return null;
      return first(LinkL1Rsp, int'(L1RspSnpResp), paddr_t'({snoop_msg.line, {LineOffsetWidth{1'b0}}}),
                   snoop_msg.cycle);
    endfunction

    // WbAck of a WriteBack or WriteClean
    function mkl1_link_msg ack(mkl1_link_msg req);
      if (req == null) return null;
      foreach (msgs[i])
      if (msgs[i].link == LinkL2Rsp && msgs[i].l2_rsp.op == RspWbAck && msgs[i].l2_rsp.txn == req.req.txn &&
          msgs[i].cycle > req.cycle)
        return msgs[i];
      return null;
    endfunction

    // Comp or the first CompData beat that answers a read or upgrade
    function mkl1_link_msg grant(mkl1_link_msg req);
      if (req == null) return null;
      foreach (msgs[i]) begin
        if (msgs[i].cycle <= req.cycle) continue;
        if (msgs[i].link == LinkL2Rsp && msgs[i].l2_rsp.op == RspComp && msgs[i].l2_rsp.txn == req.req.txn) return msgs[i];
        if (msgs[i].link == LinkL2Dat && msgs[i].l2_dat.beat == 1'b0 && msgs[i].l2_dat.txn == req.req.txn) return msgs[i];
      end
      return null;
    endfunction

    // Data of one word as sent for the n-th message of its kind on the line:
    // write-back data follows the WriteBack and WriteClean requests of the
    // line in order, and snoop data the SnpResps that announced data.
    function bit word_sent(mkl1_link_msg announce, int unsigned word, output word_t value);
      int unsigned index = 0;
      int unsigned seen = 0;
      l1_dat_op_e op;
      value = '0;
      if (announce == null) return 1'b0;
      op = announce.link == LinkReq ? L1DatWrite : L1DatSnoop;
      foreach (msgs[i]) begin
        if (msgs[i].line != announce.line || msgs[i].cycle >= announce.cycle) continue;
        if (op == L1DatWrite && msgs[i].link == LinkReq && msgs[i].req.op inside {ReqWriteBack, ReqWriteClean}) index++;
        if (op == L1DatSnoop && msgs[i].link == LinkL1Rsp && msgs[i].l1_rsp.op == L1RspSnpResp &&
            msgs[i].l1_rsp.data_follows)
          index++;
      end
      foreach (msgs[i]) begin
        if (msgs[i].link != LinkL1Dat || msgs[i].line != announce.line || msgs[i].l1_dat.op != op) continue;
        if (msgs[i].l1_dat.beat != 1'b0) continue;
        if (seen != index) begin
          seen++;
          continue;
        end
        for (int j = i; j < msgs.size(); j++) begin
          if (msgs[j].link != LinkL1Dat || msgs[j].line != announce.line || msgs[j].l1_dat.op != op) continue;
          if (int'(msgs[j].l1_dat.beat) != int'(word / WordsPerBeat)) continue;
          value = msgs[j].l1_dat.data[(word%WordsPerBeat)*64+:64];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Write-back buffers holding a request without its WbAck at a cycle
    function int unsigned buffers_busy(longint unsigned cycle);
      int unsigned busy = 0;
      foreach (msgs[i]) begin
        mkl1_link_msg done_msg;
        if (msgs[i].link != LinkReq || !(msgs[i].req.op inside {ReqWriteBack, ReqWriteClean})) continue;
        if (msgs[i].cycle > cycle) continue;
        done_msg = ack(msgs[i]);
        if (done_msg == null || done_msg.cycle > cycle) busy++;
      end
      return busy;
    endfunction

    function longint unsigned first_wback_after(longint unsigned from);
      foreach (msgs[i]) if (msgs[i].link == LinkL2Rsp && msgs[i].l2_rsp.op == RspWbAck && msgs[i].cycle > from) return msgs[i].cycle;
      return NoCycle;
    endfunction

    function longint unsigned wake_after(int unsigned thread, longint unsigned from);
      for (int i = 0; i < wakes[thread].size(); i++) if (wakes[thread][i] >= from) return wakes[thread][i];
      return NoCycle;
    endfunction

    // A transaction ID names one MSHR or buffer, so it is not sent again
    // before the CompAck or WbAck that ends its previous use.
    // A CompAck in the cycle of the next request closes the ID in time, as
    // the two travel on different links.
    function int unsigned reused_ids();
      int unsigned faults = 0;
      foreach (msgs[i]) begin
        if (msgs[i].link != LinkReq) continue;
        for (int j = i + 1; j < msgs.size(); j++) begin
          mkl1_link_msg m = msgs[j];
          if (m.link == LinkReq && m.req.txn == msgs[i].req.txn) begin
            bit closed = 1'b0;
            foreach (msgs[k]) begin
              mkl1_link_msg c = msgs[k];
              if (c.cycle < msgs[i].cycle || c.cycle > m.cycle) continue;
              if (c.link == LinkL1Rsp && c.l1_rsp.op == L1RspCompAck && c.l1_rsp.txn == msgs[i].req.txn) closed = 1'b1;
              if (c.link == LinkL2Rsp && c.l2_rsp.op == RspWbAck && c.l2_rsp.txn == msgs[i].req.txn) closed = 1'b1;
            end
            if (!closed) begin
              faults++;
              mkl1_tb_pkg::mkl1_tb_log::error("test", $sformatf(
                  "%s line %011h at %0d uses txn %0d, still open from %s line %011h at %0d", m.req.op.name(),
                  m.line, m.cycle, m.req.txn, msgs[i].req.op.name(), msgs[i].line, msgs[i].cycle));
            end
            break;
          end
        end
      end
      return faults;
    endfunction
  endclass

  // A phase whose requests each wait until their offset from the phase start
  class model_phase extends mkl1_phase;
    int unsigned at[MaxThreads][$];
  endclass

  // The requests, peer operations and lines of one round
  class model_round;
    int unsigned index;
    int unsigned offset;
    paddr_t x;
    paddr_t y;
    mkl1_core_op ops[string];
    mkl1_peer_op peers[string];
  endclass

  virtual class model_case_test extends apb_test;
    model_link_log log;
    model_round rounds[$];
    int unsigned sweep = 16;
    int unsigned latency = 30;
    bit one_way;  // every thread allocates in way 0 only, as in the pipeline model
    int unsigned next_tag = ModelTag;
    int unsigned collisions;
    string collision_text = "the case's events met";
    string details;
    bit evaluated;

    // Sweep, latency and way mask of the test
    pure virtual function void tune();

    pure virtual function void build_round(model_round r);

    // Checks one round and says whether its case occurred
    pure virtual function bit evaluate(model_round r);

    virtual function void configure(mkl1_tb_config settings);
      tune();
      settings.l2_latency = latency;
    endfunction

    virtual function void setup(mkl1_tb_config settings);
      super.setup(settings);
      log = new();
      mkl1_test_registry::add_observer(log);
    endfunction

    virtual function void build();
      for (int unsigned i = 0; i < sweep; i++) begin
        model_round r = new();
        r.index = i;
        r.offset = i;
        rounds.push_back(r);
        build_round(r);
      end
      void'(stage(200));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      if (!one_way) return;
      if (!settings.partition) begin
        test_error("this test needs a build with partitioning");
        return;
      end
      for (int t = 0; t < threads; t++) reg_write(PartMaskAddr + 12'(4 * t), 32'h1);
    endtask

    // BUILDING
    function model_phase stage(int unsigned gap = 4);
      model_phase p = new();
      p.gap = gap;
      phases.push_back(p);
      return p;
    endfunction

    function mkl1_core_op at_op(model_phase p, int unsigned at, int unsigned t, op_e kind, paddr_t addr);
      mkl1_core_op op = add(p, t, kind, addr);
      if (op != null) p.at[t].push_back(at);
      return op;
    endfunction

    function mkl1_peer_op peer(mkl1_phase p, peer_kind_e kind, paddr_t addr, int unsigned at);
      mkl1_peer_op op = new(kind, addr, kind == PeerWrite ? unique_data() : '0, '1);
      p.peer.push_back(op);
      p.peer_at.push_back(at);
      return op;
    endfunction

    // Round lines sit in sets 4 to 51, and the lines that hold buffers or
    // keep the pipeline busy in sets 52 to 63.
    function paddr_t fresh(int unsigned set, int unsigned word = 0);
      return word_address(next_tag++, set % sets, word);
    endfunction

    function int unsigned round_set(model_round r);
      return 4 + r.index % 48;
    endfunction

    // Dirty lines that hold every write-back buffer but the last `left`:
    // stored in the setup phase, cleaned at the start of the round.
    // Threads 4 to 7 clean one line each, because a thread's CBO operations
    // follow one another.
    function void occupy_buffers(model_round r, model_phase setup_phase, model_phase round_phase, int unsigned left);
      for (int unsigned i = 0; i < ModelWbb - left; i++) begin
        int unsigned t = threads - 1 - i;
        paddr_t z = fresh(52 + (r.index * ModelWbb + i) % 8);
        void'(at_op(setup_phase, 0, t, OpStore, z));
        void'(at_op(setup_phase, 0, t, OpFence, '0));
        void'(at_op(round_phase, 0, t, OpCboClean, z));
      end
    endfunction

    // Hit loads of threads 2 and up on lines of their own, to keep the
    // pipeline full from an offset on
    function void busy(model_phase p, int unsigned at, int unsigned count);
      for (int t = 2; t < threads; t++)
      for (int unsigned i = 0; i < count; i++)
        void'(at_op(p, at, t, OpLoad, word_address(ModelTag - 16 + t, 56 + t, i % 8)));
    endfunction

    // RUNNING
    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_phase p;
      model_phase timed;
      advance(cycle);
      if (current >= phases.size() || !started) return null;
      p = phases[current];
      if (p.next[thread] >= p.ops[thread].size()) return null;
      if ($cast(timed, p) && p.next[thread] < timed.at[thread].size() &&
          cycle + 1 < start_cycle + timed.at[thread][p.next[thread]])
        return null;
      return p.ops[thread][p.next[thread]++];
    endfunction

    virtual function bit done();
      if (!super.done()) return 1'b0;
      if (!evaluated) begin
        evaluated = 1'b1;
        foreach (rounds[i]) if (evaluate(rounds[i])) collisions++;
        void'(log.reused_ids());
        $display("%s: %s in %0d of %0d rounds%s", settings.test_name, collision_text, collisions, rounds.size(),
                 details);
        if (collisions == 0)
          test_error($sformatf("the case did not occur in any of the %0d rounds (%s)", rounds.size(), collision_text));
      end
      return 1'b1;
    endfunction

    // CHECKS
    function void fail(model_round r, string message);
      test_error($sformatf("round %0d, line %011h: %s", r.index, line_of(r.x), message));
    endfunction

    function void expect_value(model_round r, string what, word_t seen, word_t expected);
      if (seen !== expected) fail(r, $sformatf("%s is %016h, expected %016h", what, seen, expected));
    endfunction

    function void expect_word_sent(model_round r, string what, mkl1_link_msg announce, word_t expected);
      word_t value;
      if (!log.word_sent(announce, 0, value)) fail(r, $sformatf("%s: no data on the link", what));
      else expect_value(r, what, value, expected);
    endfunction

    function word_t sent_word(mkl1_link_msg announce);
      word_t value;
      if (!log.word_sent(announce, 0, value)) return 'x;
      return value;
    endfunction

    function longint unsigned cycle_of(mkl1_link_msg msg);
      return msg == null ? NoCycle : msg.cycle;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PIPELINE MODEL CASES
  // ---------------------------------------------------------------------------
  // A WriteClean of X is in flight when a miss in X's set evicts it; each
  // read-out must take a buffer of its own.
  class model_buffer_claim_test extends model_case_test;
    int unsigned both;

    virtual function void tune();
      one_way = 1'b1;
      latency = 40;
      sweep = 16;
      collision_text = "the eviction read of X went out while its WriteClean held a buffer";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      r.y = fresh(round_set(r));
      r.ops["store"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.ops["clean"] = at_op(round_phase, 0, 0, OpCboClean, r.x);
      void'(at_op(round_phase, 0, 0, OpFence, '0));
      r.ops["evict"] = at_op(round_phase, r.offset, 1, OpLoad, r.y);
      r.ops["check"] = at_op(check_phase, 0, 2, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg clean = log.request(ReqWriteClean, r.x, store_op.complete_cycle);
      mkl1_link_msg clean_ack = log.ack(clean);
      mkl1_link_msg back;
      expect_value(r, "load of X after the round", r.ops["check"].result, store_op.data);
      // a miss that evicted X first leaves the clean nothing to write
      if (clean == null) begin
        if (log.request(ReqWriteBack, r.x, store_op.complete_cycle) == null)
          fail(r, "CBO clean of a dirty line sent no WriteClean, and X was not written back");
        return 1'b0;
      end
      expect_word_sent(r, "WriteClean data", clean, store_op.data);
      back = log.request(ReqWriteBack, r.x, clean.cycle);
      if (back == null) return 1'b0;
      expect_word_sent(r, "WriteBack data", back, store_op.data);
      if (clean_ack == null || back.cycle >= clean_ack.cycle) return 1'b0;
      if (back.req.txn == clean.req.txn) fail(r, $sformatf("WriteBack and open WriteClean share buffer txn %0d", back.req.txn));
      return 1'b1;
    endfunction
  endclass

  // Waiting loads' words are captured at the fill, merged with their own
  // threads' stores, and re-issued loads find the line evicted. Six threads
  // store to X and wait on its fill, and the core offers a request in one
  // cycle of four, so the last of them re-issue after the fill hold.
  class model_capture_own_store_test extends model_case_test;
    localparam int unsigned Waiters = 6;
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
      for (int t = 1; t <= Waiters; t++) begin
        r.ops[$sformatf("store%0d", t)] = at_op(round_phase, 0, t, OpStore, r.x | paddr_t'(8 * t));
        r.ops[$sformatf("load%0d", t)] = at_op(round_phase, 0, t, OpLoad, r.x | paddr_t'(8 * t));
      end
      r.ops["evict"] = at_op(round_phase, latency - 8 + r.offset, 0, OpLoad, r.y);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_link_msg back = log.request(ReqWriteBack, r.x, r.ops["store1"].accept_cycle);
      bit met = 1'b0;
      for (int t = 1; t <= Waiters; t++) begin
        mkl1_core_op store_op = r.ops[$sformatf("store%0d", t)];
        mkl1_core_op load_op = r.ops[$sformatf("load%0d", t)];
        expect_value(r, $sformatf("re-issued load of thread %0d", t), load_op.result, store_op.data);
        if (back == null || load_op.accept_cycle <= back.cycle) continue;
        met = 1'b1;
        if (log.reads(r.x, back.cycle, load_op.complete_cycle) == 0) from_capture++;
      end
      details = $sformatf(", %0d loads in them completed without a new read of X", from_capture);
      return met;
    endfunction
  endclass

  // X's eviction read waits for a buffer while a SnpUnique takes X; the
  // LR miss that chose X's way sends its request only after that read ran.
  // Cleans of other lines hold every buffer, since the home takes no snoop
  // for X while X's own WriteClean is open.
  class model_evict_before_fill_test extends model_case_test;
    virtual function void tune();
      one_way = 1'b1;
      latency = 60;
      sweep = 16;
      collision_text = "a SnpUnique took X while its eviction read waited for a buffer";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      r.y = fresh(round_set(r));
      r.ops["store"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      occupy_buffers(r, setup_phase, round_phase, 0);
      r.ops["lr"] = at_op(round_phase, 20, 1, OpLr, r.y);
      r.peers["write"] = peer(round_phase, PeerWrite, r.x | 8, 22 + 2 * r.offset);
      r.ops["check"] = at_op(check_phase, 0, 2, OpLoad, r.x | 8);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op lr = r.ops["lr"];
      mkl1_link_msg take = log.snoop(SnpUnique, r.x, r.ops["store"].complete_cycle);
      mkl1_link_msg resp = log.answer(take);
      mkl1_link_msg read_y = log.request(ReqReadShared, r.y, lr.issue_cycle);
      longint unsigned freed;
      if (log.request(ReqReadUnique, r.y, lr.issue_cycle) != null) fail(r, "the LR miss sent ReadUnique");
      if (read_y == null) fail(r, "the LR miss sent no ReadShared");
      expect_value(r, "load of X after the peer write", r.ops["check"].result, r.peers["write"].result);
      if (resp == null || lr.issue_cycle >= resp.cycle || cycle_of(read_y) <= resp.cycle) return 1'b0;
      if (log.buffers_busy(resp.cycle) < ModelWbb) return 1'b0;
      if (resp.l1_rsp.final_state != MesiI || !resp.l1_rsp.data_follows || !resp.l1_rsp.dirty)
        fail(r, $sformatf("SnpUnique of dirty X answered %s data=%0d dirty=%0d, expected I with dirty data",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows, resp.l1_rsp.dirty));
      else expect_word_sent(r, "snoop data", resp, r.ops["store"].data);
      if (log.request(ReqWriteBack, r.x, resp.cycle) != null) fail(r, "WriteBack of X after the snoop took it");
      freed = log.first_wback_after(lr.issue_cycle);
      if (read_y != null && read_y.cycle <= freed)
        fail(r, $sformatf("ReadShared Y at %0d before any buffer freed (first WbAck %0d), so the eviction read had not run",
                          read_y.cycle, freed));
      return 1'b1;
    endfunction
  endclass

  // A load one cycle behind a fill hits the line and must return the
  // filled data.
  class model_fill_bypass_data_test extends model_case_test;
    longint unsigned nearest = NoCycle;

    virtual function void tune();
      sweep = 24;
      collision_text = "a second load hit X within 4 cycles of its last fill beat";
    endfunction

    virtual function void build_round(model_round r);
      model_phase round_phase = stage(4);
      r.x = fresh(round_set(r));
      r.ops["miss"] = at_op(round_phase, 0, 1, OpLoad, r.x);
      r.ops["behind"] = at_op(round_phase, latency - 6 + r.offset, 0, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op behind = r.ops["behind"];
      mkl1_link_msg fill = log.first(LinkL2Dat, 1, r.x, 0);
      expect_value(r, "missing load", r.ops["miss"].result, initial_word(r.x));
      expect_value(r, "load behind the fill", behind.result, initial_word(r.x));
      if (fill == null) begin
        fail(r, "no fill of X");
        return 1'b0;
      end
      if (behind.accepts != 1 || behind.accept_cycle < fill.cycle || behind.accept_cycle > fill.cycle + 4) return 1'b0;
      if (behind.accept_cycle - fill.cycle < nearest) nearest = behind.accept_cycle - fill.cycle;
      details = $sformatf(", nearest hit %0d cycles after the last fill beat", nearest);
      return 1'b1;
    endfunction
  endclass

  // WbAck makes X E under an owned store buffer entry; the drain makes it M.
  class model_owned_entry_after_wback_test extends model_case_test;
    virtual function void tune();
      sweep = 48;
      collision_text = "X was cleaned while the joined store still waited in its buffer";
    endfunction

    virtual function void build_round(model_round r);
      model_phase round_phase = stage(4);
      model_phase check_phase = stage(8);
      r.x = fresh(round_set(r));
      r.ops["lr"] = at_op(round_phase, 0, 1, OpLr, r.x);
      r.ops["store"] = at_op(round_phase, 1, 0, OpStore, r.x);
      void'(at_op(round_phase, 1, 0, OpFence, '0));
      r.ops["clean"] = at_op(round_phase, latency - 4 + r.offset % 24, 2, OpCboClean, r.x);
      void'(at_op(round_phase, latency - 4 + r.offset % 24, 2, OpFence, '0));
      if (r.offset >= 24) busy(round_phase, latency - 6, 12);
      r.peers["read"] = peer(check_phase, PeerRead, r.x, 0);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg clean = log.request(ReqWriteClean, r.x, store_op.accept_cycle);
      mkl1_link_msg clean_ack = log.ack(clean);
      mkl1_link_msg later;
      mkl1_link_msg resp;
      expect_value(r, "peer read after the round", r.peers["read"].result, store_op.data);
      if (clean == null || clean_ack == null || sent_word(clean) === store_op.data) return 1'b0;
      later = log.snoop(SnpShared, r.x, clean_ack.cycle);
      resp = log.answer(later);
      if (resp == null) fail(r, "peer read of X after the WbAck found no SnpShared answered");
      else if (!resp.l1_rsp.data_follows || !resp.l1_rsp.dirty)
        fail(r, $sformatf("SnpShared after the WbAck answered data=%0d dirty=%0d, expected the store's dirty data",
                          resp.l1_rsp.data_follows, resp.l1_rsp.dirty));
      else expect_word_sent(r, "snoop data", resp, store_op.data);
      return 1'b1;
    endfunction
  endclass

  // An SC reaches X while a SnpShared owes its data pass. The SC may
  // complete, and then the snoop data holds its write. An SC on the set of a
  // waiting snoop replays until the data pass unless a hold waits for its
  // thread, so the rounds from HoldRound on send the SC inside its LR's hold.
  class model_sc_behind_snoop_test extends model_case_test;
    localparam int unsigned HoldRound = 40;
    localparam int unsigned LateSc = 20;  // past the LR hold
    localparam int unsigned HeldSc = 8;  // inside the LR hold, cut or not
    int unsigned replayed;
    int unsigned written_under_snoop;

    virtual function void tune();
      sweep = HoldRound + 20;
      collision_text = "the SC was taken while a SnpShared to dirty X waited for its answer";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      bit held = r.offset >= HoldRound;
      r.x = fresh(round_set(r));
      r.ops["store"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.ops["lr"] = at_op(round_phase, 0, 0, OpLr, r.x);
      r.ops["sc"] = at_op(round_phase, held ? HeldSc : LateSc, 0, OpSc, r.x);
      r.peers["read"] = peer(round_phase, PeerRead, r.x | 8, held ? r.offset - HoldRound : r.offset);
      void'(peer(check_phase, PeerEvict, r.x, 0));
      r.peers["after"] = peer(check_phase, PeerRead, r.x, 4);
      r.ops["check"] = at_op(check_phase, 0, 1, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op sc = r.ops["sc"];
      mkl1_link_msg snoop_msg = log.snoop(SnpShared, r.x, r.ops["store"].complete_cycle);
      mkl1_link_msg resp = log.answer(snoop_msg);
      word_t final_value = sc.result == 0 ? sc.data : r.ops["store"].data;
      bit met;
      expect_value(r, "peer read after the round", r.peers["after"].result, final_value);
      expect_value(r, "load after the round", r.ops["check"].result, final_value);
      if (resp == null) begin
        fail(r, "peer read of dirty X got no snoop answered");
        return 1'b0;
      end
      // an SC that succeeded with no upgrade after the snoop wrote while X was M
      if (sc.result == 0 && log.ownership_requests(r.x, snoop_msg.cycle, sc.complete_cycle) == 0) begin
        if (!resp.l1_rsp.data_follows) fail(r, "SC wrote dirty X but the snoop answer has no data");
        else expect_word_sent(r, "snoop data after the SC", resp, sc.data);
      end
      met = sc.accept_cycle > snoop_msg.cycle && sc.accept_cycle <= resp.cycle && resp.l1_rsp.data_follows;
      if (met && sc.accepts > 1) replayed++;
      if (met && sc.result == 0 && log.ownership_requests(r.x, snoop_msg.cycle, sc.complete_cycle) == 0)
        written_under_snoop++;
      details = $sformatf(", the SC completing before the answer with its write in the snoop data in %0d, replayed first in %0d",
                          written_under_snoop, replayed);
      return met;
    endfunction
  endclass

  // Another thread's store drains into X while an SC to X is in flight.
  // The store must end up last, whether the SC succeeds or fails.
  class model_sc_drain_window_test extends model_case_test;
    int unsigned succeeded;

    virtual function void tune();
      sweep = 20;
      collision_text = "the SC failed within 8 cycles of the store entering its buffer";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase reserve_phase = stage(2);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      void'(at_op(setup_phase, 0, 2, OpStore, r.x));
      void'(at_op(setup_phase, 0, 2, OpFence, '0));
      r.ops["lr"] = at_op(reserve_phase, 0, 1, OpLr, r.x);
      r.ops["store"] = at_op(round_phase, 0, 0, OpStore, r.x);
      void'(at_op(round_phase, 0, 0, OpFence, '0));
      r.ops["sc"] = at_op(round_phase, r.offset / 2, 1, OpSc, r.x);
      r.ops["check"] = at_op(check_phase, 0, 3, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op sc = r.ops["sc"];
      mkl1_core_op store_op = r.ops["store"];
      expect_value(r, "load after the store and the SC", r.ops["check"].result, store_op.data);
      if (sc.result == 0) succeeded++;
      details = $sformatf(", SC succeeded in %0d of %0d rounds", succeeded, rounds.size());
      return sc.result == 1 && sc.issue_cycle <= store_op.complete_cycle + 8;
    endfunction
  endclass

  // A SnpShared reaches dirty X between a miss choosing X as victim and
  // X's eviction read, which then finds X in S and drops it.
  class model_victim_downgraded_test extends model_case_test;
    virtual function void tune();
      one_way = 1'b1;
      latency = 60;
      sweep = 16;
      collision_text = "a SnpShared downgraded X while its eviction read waited for a buffer";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      r.y = fresh(round_set(r));
      r.ops["store"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      occupy_buffers(r, setup_phase, round_phase, 0);
      r.ops["miss"] = at_op(round_phase, 20, 1, OpLoad, r.y);
      r.peers["read"] = peer(round_phase, PeerRead, r.x, 22 + 2 * r.offset);
      r.ops["check"] = at_op(check_phase, 0, 2, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op miss = r.ops["miss"];
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg resp = log.answer(log.snoop(SnpShared, r.x, store_op.complete_cycle));
      mkl1_link_msg read_y = log.first(LinkReq, -1, r.y, miss.issue_cycle);
      expect_value(r, "peer read of X", r.peers["read"].result, store_op.data);
      expect_value(r, "load of X after the round", r.ops["check"].result, store_op.data);
      if (resp == null || miss.issue_cycle >= resp.cycle || cycle_of(read_y) <= resp.cycle) return 1'b0;
      if (log.buffers_busy(resp.cycle) < ModelWbb) return 1'b0;
      if (resp.l1_rsp.final_state != MesiS || !resp.l1_rsp.data_follows || !resp.l1_rsp.dirty)
        fail(r, $sformatf("SnpShared of dirty X answered %s data=%0d dirty=%0d, expected S with dirty data",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows, resp.l1_rsp.dirty));
      else expect_word_sent(r, "snoop data", resp, store_op.data);
      if (log.request(ReqWriteBack, r.x, resp.cycle) != null) fail(r, "WriteBack of X after the snoop made it S");
      if (read_y == null) fail(r, "the miss to Y sent no request");
      if (log.reads(r.x, r.ops["check"].issue_cycle) == 0) fail(r, "X still hit after Y took its only way");
      return 1'b1;
    endfunction
  endclass

  // A SnpShared to dirty X owes its data pass when a miss in X's set moves
  // X to a write-back buffer; the data pass answers from the buffer.
  class model_snoop_data_after_evict_test extends model_case_test;
    virtual function void tune();
      one_way = 1'b1;
      sweep = 24;
      collision_text = "X left for a write-back buffer between a SnpShared and its answer";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      r.y = fresh(round_set(r));
      r.ops["store"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.peers["read"] = peer(round_phase, PeerRead, r.x, r.offset);
      r.ops["miss"] = at_op(round_phase, 6, 1, OpLoad, r.y);
      r.ops["check"] = at_op(check_phase, 0, 2, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg snoop_msg = log.snoop(SnpShared, r.x, store_op.complete_cycle);
      mkl1_link_msg resp = log.answer(snoop_msg);
      mkl1_link_msg back = log.request(ReqWriteBack, r.x, store_op.complete_cycle);
      expect_value(r, "peer read of X", r.peers["read"].result, store_op.data);
      expect_value(r, "load of X after the round", r.ops["check"].result, store_op.data);
      if (back != null) expect_word_sent(r, "WriteBack data", back, store_op.data);
      if (resp == null || back == null || snoop_msg.cycle >= back.cycle || resp.cycle < back.cycle) return 1'b0;
      if (resp.l1_rsp.final_state != MesiI || !resp.l1_rsp.data_follows || !resp.l1_rsp.dirty)
        fail(r, $sformatf("SnpShared answered from the buffer with %s data=%0d dirty=%0d, expected I with dirty data",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows, resp.l1_rsp.dirty));
      else expect_word_sent(r, "snoop data from the buffer", resp, store_op.data);
      return 1'b1;
    endfunction
  endclass

  // A store hits M between a SnpShared's lookup and its data pass, and must
  // ask for ownership again before it drains.
  class model_store_between_snoop_passes_test extends model_case_test;
    virtual function void tune();
      sweep = 24;
      collision_text = "a store was taken between a SnpShared's arrival and its answer, and the answer missed it";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      r.ops["old"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.peers["read"] = peer(round_phase, PeerRead, r.x | 8, 4);
      r.ops["store"] = at_op(round_phase, r.offset, 0, OpStore, r.x);
      r.ops["fence"] = at_op(round_phase, r.offset, 0, OpFence, '0);
      void'(peer(check_phase, PeerEvict, r.x, 0));
      r.peers["after"] = peer(check_phase, PeerRead, r.x, 4);
      r.ops["check"] = at_op(check_phase, 0, 1, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg snoop_msg = log.snoop(SnpShared, r.x, r.ops["old"].complete_cycle);
      mkl1_link_msg resp = log.answer(snoop_msg);
      expect_value(r, "peer read after the round", r.peers["after"].result, store_op.data);
      expect_value(r, "load after the round", r.ops["check"].result, store_op.data);
      if (resp == null || store_op.accept_cycle <= snoop_msg.cycle || store_op.accept_cycle > resp.cycle) return 1'b0;
      if (!resp.l1_rsp.data_follows || sent_word(resp) !== r.ops["old"].data) return 1'b0;
      if (log.ownership_requests(r.x, resp.cycle, r.ops["fence"].complete_cycle) == 0)
        fail(r, "the store drained after the snoop made X shared without asking for ownership again");
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // MESSAGE MODEL CASES
  // ---------------------------------------------------------------------------
  // A store drains while X's WriteClean is in flight; the WbAck must leave
  // X dirty.
  class model_wback_clean_pending_test extends model_case_test;
    virtual function void tune();
      sweep = 20;
      collision_text = "a store became visible between X's WriteClean and its WbAck";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(8);
      r.x = fresh(round_set(r));
      r.ops["old"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      r.ops["clean"] = at_op(round_phase, 0, 0, OpCboClean, r.x);
      r.ops["store"] = at_op(round_phase, 2 * r.offset, 1, OpStore, r.x);
      r.ops["fence"] = at_op(round_phase, 2 * r.offset, 1, OpFence, '0);
      r.peers["read"] = peer(check_phase, PeerRead, r.x, 0);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_core_op fence = r.ops["fence"];
      mkl1_link_msg clean = log.request(ReqWriteClean, r.x, r.ops["old"].complete_cycle);
      mkl1_link_msg clean_ack = log.ack(clean);
      mkl1_link_msg resp;
      expect_value(r, "peer read after the round", r.peers["read"].result, store_op.data);
      if (clean_ack == null || sent_word(clean) !== r.ops["old"].data) return 1'b0;
      if (fence.complete_cycle <= clean.cycle || fence.complete_cycle >= clean_ack.cycle) return 1'b0;
      resp = log.answer(log.snoop(SnpShared, r.x, clean_ack.cycle));
      if (resp == null || !resp.l1_rsp.data_follows || !resp.l1_rsp.dirty)
        fail(r, "SnpShared after the WbAck did not answer with dirty data, so the store was treated as clean");
      else expect_word_sent(r, "snoop data", resp, store_op.data);
      return 1'b1;
    endfunction
  endclass

  // A newer store sits in X while X's WriteClean is in flight and a
  // SnpShared arrives. With home_first the home orders the peer read ahead
  // of the WriteClean and must drop the WriteClean's older data.
  class model_writeclean_snoop_test extends model_case_test;
    bit home_first;

    // The request link takes one request at a time and returns its credit
    // late, and other threads' misses queue ahead of the WriteClean, so a
    // snoop can reach X while the WriteClean is still in this cache. The
    // store comes 9 to 11 cycles behind the clean, after its eviction read
    // has been decided, and the peer read is swept across the cycles in
    // which the store reaches the array.
    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      if (home_first) return;
      settings.req_credits = 1;
      settings.stall_pct = 90;
    endfunction

    virtual function void tune();
      sweep = 45;
      collision_text = home_first ? "the home took the peer read before the WriteClean, whose data was older than the snoop's" :
          "a SnpShared arrived after another thread had read the newer store and before the older WriteClean's WbAck";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      r.ops["old"] = at_op(setup_phase, 0, 0, OpStore, r.x);
      void'(at_op(setup_phase, 0, 0, OpFence, '0));
      if (home_first) begin
        r.peers["read"] = peer(round_phase, PeerRead, r.x, 2 + 2 * (r.offset / 9));
        r.ops["clean"] = at_op(round_phase, 0, 1, OpCboClean, r.x);
        r.ops["store"] = at_op(round_phase, r.offset % 9, 0, OpStore, r.x);
      end else begin
        for (int t = 4; t < 8; t++) void'(at_op(round_phase, 0, t, OpLoad, fresh(52 + t)));
        r.ops["clean"] = at_op(round_phase, 2, 1, OpCboClean, r.x);
        r.ops["store"] = at_op(round_phase, 11 + r.offset % 3, 0, OpStore, r.x);
        r.peers["read"] = peer(round_phase, PeerRead, r.x, 14 + r.offset / 3);
        // another thread's loads show when the newer store is in the array
        for (int i = 0; i < 12; i++)
          r.ops[$sformatf("probe%0d", i)] = at_op(round_phase, 12 + r.offset % 3, 3, OpLoad, r.x);
      end
      r.ops["fence"] = at_op(round_phase, 0, 0, OpFence, '0);
      void'(at_op(round_phase, 0, 1, OpFence, '0));
      void'(peer(check_phase, PeerEvict, r.x, 0));
      r.peers["after"] = peer(check_phase, PeerRead, r.x, 4);
      r.ops["check"] = at_op(check_phase, 0, 2, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg clean = log.request(ReqWriteClean, r.x, r.ops["old"].complete_cycle);
      mkl1_link_msg clean_ack = log.ack(clean);
      mkl1_link_msg snoop_msg = log.snoop(SnpShared, r.x, r.ops["old"].complete_cycle);
      mkl1_link_msg resp = log.answer(snoop_msg);
      expect_value(r, "home copy read by the peer after the round", r.peers["after"].result, store_op.data);
      expect_value(r, "load after the round", r.ops["check"].result, store_op.data);
      if (clean == null || clean_ack == null || resp == null) return 1'b0;
      if (home_first) begin
        if (snoop_msg.cycle > clean.cycle + 1 || sent_word(clean) !== r.ops["old"].data) return 1'b0;
        if (!resp.l1_rsp.data_follows || sent_word(resp) !== store_op.data) return 1'b0;
        if (resp.l1_rsp.final_state != MesiS || !resp.l1_rsp.dirty)
          fail(r, $sformatf("SnpShared answered %s dirty=%0d, expected S with dirty data", resp.l1_rsp.final_state.name(),
                            resp.l1_rsp.dirty));
        expect_value(r, "peer read that the snoop served", r.peers["read"].result, store_op.data);
        return 1'b1;
      end
      if (snoop_msg.cycle >= clean_ack.cycle || sent_word(clean) !== r.ops["old"].data) return 1'b0;
      begin
        longint unsigned visible = NoCycle;
        for (int i = 0; i < 12; i++) begin
          mkl1_core_op probe = r.ops[$sformatf("probe%0d", i)];
          if (probe.result === store_op.data && probe.accept_cycle < visible) visible = probe.accept_cycle;
        end
        if (visible >= snoop_msg.cycle) return 1'b0;
      end
      if (resp.l1_rsp.final_state != MesiS || !resp.l1_rsp.data_follows || !resp.l1_rsp.dirty)
        fail(r, $sformatf("SnpShared answered %s data=%0d dirty=%0d, expected S with the array's dirty data",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows, resp.l1_rsp.dirty));
      else expect_word_sent(r, "snoop data (never the WriteClean's older copy)", resp, store_op.data);
      expect_value(r, "peer read that the snoop served", r.peers["read"].result, store_op.data);
      return 1'b1;
    endfunction
  endclass

  // Invalidate by address meets X in S under an upgrade (SM_A); it must
  // wait for the upgrade and then write the store back.
  class model_sweep_skips_upgrade_test extends model_case_test;
    virtual function void tune();
      sweep = 20;
      collision_text = "the CBO invalidate was taken between X's CleanUnique and its Comp";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      void'(peer(setup_phase, PeerRead, r.x | 8, 0));
      void'(at_op(setup_phase, 0, 0, OpLoad, r.x));
      r.ops["store"] = at_op(round_phase, 0, 0, OpStore, r.x);
      r.ops["fence"] = at_op(round_phase, 0, 0, OpFence, '0);
      r.ops["inval"] = at_op(round_phase, 2 + 2 * r.offset, 1, OpCboInval, r.x);
      void'(at_op(round_phase, 2 + 2 * r.offset, 1, OpFence, '0));
      r.ops["check"] = at_op(check_phase, 0, 2, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_core_op inval = r.ops["inval"];
      mkl1_link_msg upgrade = log.request(ReqCleanUnique, r.x, store_op.issue_cycle);
      mkl1_link_msg granted = log.grant(upgrade);
      mkl1_link_msg back;
      expect_value(r, "load after the round", r.ops["check"].result, store_op.data);
      if (granted == null || inval.accept_cycle <= upgrade.cycle || inval.accept_cycle >= granted.cycle) return 1'b0;
      if (granted.link != LinkL2Rsp) fail(r, "the home answered the CleanUnique with CompData, so X had lost its copy");
      if (log.first(LinkL1Rsp, int'(L1RspCompAck), r.x, granted.cycle) == null) fail(r, "no CompAck after the Comp");
      back = log.request(ReqWriteBack, r.x, granted.cycle);
      if (back == null) fail(r, "the invalidate wrote nothing back after the upgrade completed");
      else if (sent_word(back) !== store_op.data && log.ownership_requests(r.x, back.cycle) == 0)
        fail(r, "WriteBack after the upgrade carries neither the store nor is the store given ownership again");
      return 1'b1;
    endfunction
  endclass

  // A SnpUnique takes X in S under an upgrade; the upgrade continues in the
  // same way and the CompData M that answers it installs the store.
  class model_upgrade_loses_copy_test extends model_case_test;
    virtual function void tune();
      sweep = 16;
      collision_text = "a SnpUnique took X between its CleanUnique and the home's answer";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      void'(peer(setup_phase, PeerRead, r.x | 8, 0));
      void'(at_op(setup_phase, 0, 0, OpLoad, r.x));
      r.ops["store"] = at_op(round_phase, 0, 0, OpStore, r.x);
      void'(at_op(round_phase, 0, 0, OpFence, '0));
      r.peers["write"] = peer(round_phase, PeerWrite, r.x | 8, r.offset);
      r.peers["read"] = peer(check_phase, PeerRead, r.x, 0);
      r.ops["check"] = at_op(check_phase, 0, 1, OpLoad, r.x | 8);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op store_op = r.ops["store"];
      mkl1_link_msg upgrade = log.request(ReqCleanUnique, r.x, store_op.issue_cycle);
      mkl1_link_msg take = log.snoop(SnpUnique, r.x, store_op.issue_cycle);
      mkl1_link_msg resp = log.answer(take);
      mkl1_link_msg granted = log.grant(upgrade);
      expect_value(r, "peer read after the round", r.peers["read"].result, store_op.data);
      expect_value(r, "load of the peer's word", r.ops["check"].result, r.peers["write"].result);
      if (upgrade == null || resp == null || granted == null) return 1'b0;
      if (take.cycle <= upgrade.cycle || take.cycle >= granted.cycle) return 1'b0;
      if (resp.l1_rsp.final_state != MesiI || resp.l1_rsp.data_follows)
        fail(r, $sformatf("SnpUnique of shared X answered %s data=%0d, expected I without data",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows));
      if (granted.link != LinkL2Dat || granted.l2_dat.grant != MesiM)
        fail(r, "the home's answer to the CleanUnique of a lost copy was not CompData M");
      if (log.count(LinkReq, -1, r.x, upgrade.cycle + 1, granted.cycle) != 0)
        fail(r, "another request for X was sent while the upgrade waited");
      return 1'b1;
    endfunction
  endclass

  // A woken SC re-issues inside the fill hold of its upgrade, ahead of the
  // peer's SnpUnique, and succeeds.
  class model_sc_reissue_hold_test extends model_case_test;
    int unsigned late;
    longint unsigned slowest;

    // The core offers a request in two cycles of five, so with the other
    // threads busy the woken SC re-issues some cycles after its wake.
    virtual function void configure(mkl1_tb_config settings);
      super.configure(settings);
      settings.issue_pct = 40;
    endfunction

    virtual function void tune();
      sweep = 28;
      collision_text = "the peer's SnpUnique arrived after the Comp of the SC's upgrade and before the SC re-issued";
    endfunction

    virtual function void build_round(model_round r);
      model_phase setup_phase = stage(4);
      model_phase reserve_phase = stage(2);
      model_phase round_phase = stage(0);
      model_phase check_phase = stage(4);
      r.x = fresh(round_set(r));
      void'(peer(setup_phase, PeerRead, r.x | 8, 0));
      void'(at_op(setup_phase, 4, 0, OpLoad, r.x));
      busy(setup_phase, 0, 1);
      r.ops["lr"] = at_op(reserve_phase, 0, 0, OpLr, r.x);
      r.ops["sc"] = at_op(round_phase, 0, 0, OpSc, r.x);
      r.peers["write"] = peer(round_phase, PeerWrite, r.x | 8, 2 + 2 * (r.offset % 14));
      // a full pipeline delays the woken SC in the second half of the sweep
      if (r.offset >= 14) busy(round_phase, latency - 4, 16);
      r.ops["check"] = at_op(check_phase, 0, 1, OpLoad, r.x);
    endfunction

    virtual function bit evaluate(model_round r);
      mkl1_core_op sc = r.ops["sc"];
      mkl1_link_msg upgrade = log.request(ReqCleanUnique, r.x, sc.issue_cycle);
      mkl1_link_msg granted = log.grant(upgrade);
      mkl1_link_msg take;
      mkl1_link_msg resp;
      longint unsigned woken;
      if (granted == null || granted.link != LinkL2Rsp) return 1'b0;
      take = log.snoop(SnpUnique, r.x, granted.cycle);
      resp = log.answer(take);
      woken = log.wake_after(0, upgrade.cycle);
      if (resp == null || take.cycle > sc.accept_cycle + 2) return 1'b0;
      if (woken == NoCycle || sc.accept_cycle > woken + 12) begin
        late++;
        return 1'b0;
      end
      if (sc.accept_cycle - woken > slowest) slowest = sc.accept_cycle - woken;
      details = $sformatf(", SC re-issued up to %0d cycles after its wake; %0d more re-issued later than 12 cycles",
                          slowest, late);
      begin
        mkl1_link_msg data_start = log.first(LinkL1Dat, int'(L1DatSnoop), r.x, resp.cycle);
        if (data_start == null || data_start.cycle > take.cycle + 24)
          fail(r, $sformatf("data of the SnpUnique to held X started %0d cycles after it arrived, limit 24",
                            cycle_of(data_start) - take.cycle));
      end
      if (sc.result != 0) fail(r, "the SC re-issued within 12 cycles of its wake failed, so the fill hold ended early");
      else if (resp.cycle <= sc.accept_cycle)
        fail(r, $sformatf("SnpUnique answered at %0d, before the SC taken at %0d", resp.cycle, sc.accept_cycle));
      else if (resp.l1_rsp.final_state != MesiI || !resp.l1_rsp.data_follows || !resp.l1_rsp.dirty)
        fail(r, $sformatf("SnpUnique after the SC answered %s data=%0d dirty=%0d, expected I with dirty data",
                          resp.l1_rsp.final_state.name(), resp.l1_rsp.data_follows, resp.l1_rsp.dirty));
      else expect_word_sent(r, "snoop data after the SC", resp, sc.data);
      return 1'b1;
    endfunction
  endclass

  // LR/SC loops in this cache and the peer on one line. The peer runs its
  // own loop: a read as its LR and a write as its SC, which it skips (the
  // SC fails) when this cache sent an upgrade after the peer's read. No
  // LR miss may ask for ownership, and no more than three SCs in a row may
  // fail across both caches.
  class model_lrsc_readunique_livelock_test extends model_case_test;
    localparam int unsigned Pairs = 6;
    localparam int unsigned NoRound = 32'hffff_ffff;
    bit outcome_ok[$];  // SC outcomes of both caches in time order
    longint unsigned outcome_cycle[$];
    int unsigned worst_run;
    int unsigned contested;
    mkl1_peer_op peer_lr;
    longint unsigned peer_next;
    int unsigned peer_gap;
    int unsigned loop_round = NoRound;

    virtual function void tune();
      sweep = 8;
      collision_text = "an SC of this cache failed after the peer's write took the line";
    endfunction

    virtual function void build_round(model_round r);
      model_phase round_phase = stage(4);
      if (r.index == 0) r.x = fresh(round_set(r));
      else r.x = rounds[0].x;
      for (int i = 0; i < Pairs; i++) begin
        r.ops[$sformatf("lr%0d", i)] = at_op(round_phase, 0, 0, OpLr, r.x);
        r.ops[$sformatf("sc%0d", i)] = at_op(round_phase, 0, 0, OpSc, r.x);
      end
    endfunction

    // The peer loop runs during every round, its period swept per round.
    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      int unsigned round_index;
      mkl1_peer_op op;
      advance(cycle);
      if (current >= phases.size() || !started || current >= rounds.size()) return null;
      round_index = current;
      if (round_index != loop_round) begin
        loop_round = round_index;
        peer_gap = 2 + 3 * round_index;
        peer_next = cycle + round_index;
        peer_lr = null;
      end
      if (cycle < peer_next) return null;
      if (peer_lr == null) begin
        peer_lr = new(PeerRead, rounds[0].x | 8);
        peer_next = cycle + peer_gap;
        return peer_lr;
      end
      if (peer_lr.cycle == 0) return null;
      if (log.ownership_requests(rounds[0].x, peer_lr.cycle) == 0) begin
        outcome_ok.push_back(1'b1);
        op = new(PeerWrite, rounds[0].x | 8, unique_data(), '1);
      end else begin
        outcome_ok.push_back(1'b0);
      end
      outcome_cycle.push_back(cycle);
      peer_lr = null;
      peer_next = cycle + peer_gap;
      return op;
    endfunction

    virtual function void check(mkl1_core_op op);
      if (op.op != OpSc) return;
      outcome_ok.push_back(op.result == 0);
      outcome_cycle.push_back(op.complete_cycle);
    endfunction

    virtual function bit evaluate(model_round r);
      bit met = 1'b0;
      // the read request that an LR miss sends, unless it joined one in flight
      for (int i = 0; i < Pairs; i++) begin
        mkl1_core_op lr = r.ops[$sformatf("lr%0d", i)];
        foreach (log.parked[j]) begin
          mkl1_link_msg sent;
          if (log.parked[j] != lr) continue;
          if (log.miss_open(r.x, log.parked_cycle[j] - 3)) continue;
          sent = log.first(LinkReq, -1, r.x, log.parked_cycle[j] - 3, log.parked_cycle[j] + 8);
          if (sent != null && sent.req.op == ReqReadUnique)
            fail(r, $sformatf("the LR that parked at %0d missed with ReadUnique at %0d", log.parked_cycle[j], sent.cycle));
        end
      end
      for (int i = 0; i < Pairs; i++) begin
        mkl1_core_op lr = r.ops[$sformatf("lr%0d", i)];
        mkl1_core_op sc = r.ops[$sformatf("sc%0d", i)];
        if (sc.result == 1 && log.snoop(SnpUnique, r.x, lr.complete_cycle) != null &&
            log.snoop(SnpUnique, r.x, lr.complete_cycle).cycle <= sc.complete_cycle) begin
          met = 1'b1;
          contested++;
        end
      end
      if (r.index == rounds.size() - 1) begin
        int unsigned run = 0;
        foreach (outcome_ok[i]) begin
          run = outcome_ok[i] ? 0 : run + 1;
          if (run > worst_run) worst_run = run;
        end
        if (worst_run > 3) test_error($sformatf("%0d SCs failed in a row across both caches, at most 3 allowed", worst_run));
        details = $sformatf(", %0d SCs of this cache lost to the peer; longest run of failures %0d of %0d SC outcomes",
                            contested, worst_run, outcome_ok.size());
      end
      return met;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  function automatic mkl1_program make_model_test(string name);
    case (name)
      "model_buffer_claim": begin model_buffer_claim_test t = new(); return t; end
      "model_capture_own_store": begin model_capture_own_store_test t = new(); return t; end
      "model_evict_before_fill": begin model_evict_before_fill_test t = new(); return t; end
      "model_fill_bypass_data": begin model_fill_bypass_data_test t = new(); return t; end
      "model_lrsc_readunique_livelock": begin model_lrsc_readunique_livelock_test t = new(); return t; end
      "model_owned_entry_after_wback": begin model_owned_entry_after_wback_test t = new(); return t; end
      "model_sc_behind_snoop": begin model_sc_behind_snoop_test t = new(); return t; end
      "model_sc_drain_window": begin model_sc_drain_window_test t = new(); return t; end
      "model_sc_reissue_hold": begin model_sc_reissue_hold_test t = new(); return t; end
      "model_snoop_data_after_evict": begin model_snoop_data_after_evict_test t = new(); return t; end
      "model_snoop_from_array": begin model_writeclean_snoop_test t = new(); return t; end
      "model_stale_writeclean": begin
        model_writeclean_snoop_test t = new();
        t.home_first = 1'b1;
        return t;
      end
      "model_store_between_snoop_passes": begin model_store_between_snoop_passes_test t = new(); return t; end
      "model_sweep_skips_upgrade": begin model_sweep_skips_upgrade_test t = new(); return t; end
      "model_upgrade_loses_copy": begin model_upgrade_loses_copy_test t = new(); return t; end
      "model_victim_downgraded": begin model_victim_downgraded_test t = new(); return t; end
      "model_wback_clean_pending": begin model_wback_clean_pending_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_model_test_names(ref string names[$]);
    names = {names, "model_buffer_claim", "model_capture_own_store", "model_evict_before_fill",
             "model_fill_bypass_data", "model_lrsc_readunique_livelock", "model_owned_entry_after_wback",
             "model_sc_behind_snoop", "model_sc_drain_window", "model_sc_reissue_hold",
             "model_snoop_data_after_evict", "model_snoop_from_array", "model_stale_writeclean",
             "model_store_between_snoop_passes", "model_sweep_skips_upgrade", "model_upgrade_loses_copy",
             "model_victim_downgraded", "model_wback_clean_pending"};
  endfunction
