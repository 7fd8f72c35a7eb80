// Thread pipeline, L2 home, peer cache and APB models of the top-level testbench.
package mkl1_tb_pkg;

  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;

  localparam int unsigned MaxInFlight = 3;
  localparam int unsigned OutcomeDelay = 3;

  // ---------------------------------------------------------------------------
  // LOG AND RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  class mkl1_tb_log;
    static int unsigned errors;
    static longint unsigned cycle;
    static string test_name;
    static int unsigned seed;

    static function void error(string unit, string message);
      errors++;
      $error("[cycle %0d] %s: %s (test %s seed %0d)", cycle, unit, message, test_name, seed);
    endfunction

    static function void note(string unit, string message);
      $display("[cycle %0d] %s: %s", cycle, unit, message);
    endfunction
  endclass

  // Own generator, so a seed gives the same run in every simulator.
  class mkl1_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9e37_79b9_7f4a_7c15 + 64'h2545_f491_4f6c_dd1d;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % longint'(limit));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  function automatic longint unsigned parse_number(string text);
    longint unsigned value = 0;
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X")) begin
      for (int i = 2; i < text.len(); i++) begin
        byte c = text[i];
        value = value << 4;
        if (c >= "0" && c <= "9") value += longint'(c - "0");
        else if (c >= "a" && c <= "f") value += longint'(c - "a" + 10);
        else if (c >= "A" && c <= "F") value += longint'(c - "A" + 10);
      end
      return value;
    end
    for (int i = 0; i < text.len(); i++) begin
      byte c = text[i];
      if (c < "0" || c > "9") break;
      value = value * 10 + longint'(c - "0");
    end
    return value;
  endfunction

  function automatic void parse_list(string text, ref longint unsigned values[$]);
    int start = 0;
    values.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) values.push_back(parse_number(text.substr(start, i - 1)));
        start = i + 1;
      end
    end
  endfunction

  function automatic void plusarg_uint(string name, ref int unsigned value);
    string text;
    if ($value$plusargs({name, "=%s"}, text)) value = int'(parse_number(text));
  endfunction

  function automatic void plusarg_ulong(string name, ref longint unsigned value);
    string text;
    if ($value$plusargs({name, "=%s"}, text)) value = parse_number(text);
  endfunction

  function automatic void apply_plusargs(mkl1_tb_config settings);
    string text;
    int unsigned flag;
    longint unsigned values[$];
    plusarg_ulong("max_cycles", settings.max_cycles);
    plusarg_uint("issue_pct", settings.issue_pct);
    plusarg_uint("wake_delay", settings.wake_delay);
    plusarg_uint("reset_length", settings.reset_length);
    plusarg_uint("l2_latency", settings.l2_latency);
    plusarg_uint("req_credits", settings.req_credits);
    plusarg_uint("l1_rsp_credits", settings.l1_rsp_credits);
    plusarg_uint("l1_dat_credits", settings.l1_dat_credits);
    plusarg_uint("stall_pct", settings.stall_pct);
    plusarg_uint("poison_pct", settings.poison_pct);
    plusarg_uint("link_gap_pct", settings.link_gap_pct);
    plusarg_uint("peer_pct", settings.peer_pct);
    plusarg_uint("snoop_delay", settings.snoop_delay);
    if ($test$plusargs("home_exact")) settings.home_exact = 1'b1;
    if ($test$plusargs("reissue_earliest")) settings.reissue_earliest = 1'b1;
    if ($test$plusargs("present_woken")) settings.present_woken = 1'b1;
    flag = settings.drain_at_end;
    plusarg_uint("drain_at_end", flag);
    settings.drain_at_end = flag != 0;
    if ($value$plusargs("reset_at=%s", text)) begin
      parse_list(text, values);
      settings.reset_cycles = values;
    end
    if ($value$plusargs("pf_enable=%s", text)) begin
      settings.pf_program = 1'b1;
      settings.pf_enable = thread_mask_t'(parse_number(text));
    end
    plusarg_uint("pf_distance", settings.pf_distance);
    if (settings.pf_distance < 1 || settings.pf_distance > PrefetchMaxDistance)
      $fatal(1, "+pf_distance=%0d is outside 1 to %0d", settings.pf_distance, PrefetchMaxDistance);
    if ($value$plusargs("peer_addrs=%s", text)) begin
      parse_list(text, values);
      settings.peer_addrs.delete();
      foreach (values[i]) settings.peer_addrs.push_back(paddr_t'(values[i]));
    end
  endfunction

  function automatic line_addr_t line_of(paddr_t addr);
    return addr[PaddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic paddr_t line_base(line_addr_t line);
    return {line, {LineOffsetWidth{1'b0}}};
  endfunction

  // ---------------------------------------------------------------------------
  // THREAD PIPELINE MODEL
  // ---------------------------------------------------------------------------
  class mkl1_accept_rec;
    mkl1_core_op op;
    longint unsigned cycle;
    bit doomed;  // an older request of its thread parked or replayed
  endclass

  class mkl1_core_model;
    mkl1_tb_config settings;
    mkl1_program test_program;
    mkl1_observer observers[$];
    mkl1_rng rng;

    // per thread
    mkl1_core_op pending[MaxThreads][$];  // program order, oldest first, not yet complete
    int unsigned next_issue[MaxThreads];
    int unsigned in_flight[MaxThreads];
    bit parked[MaxThreads];
    bit flushing[MaxThreads];
    bit exhausted[MaxThreads];
    mkl1_core_op parked_op[MaxThreads];  // the request that parked the thread, until it is taken again
    mkl1_core_op woken_op[MaxThreads];  // woken and not yet complete, kept only with present_woken
    longint unsigned wake_cycle[MaxThreads];
    int unsigned rr_next;
    int unsigned next_id;

    mkl1_accept_rec accepts[$];

    // what is driven in the current cycle
    bit drive_valid;
    int unsigned drive_thread;
    mkl1_core_op drive_op;

    bit stop_fetch;  // end sequence owns the threads
    longint unsigned last_progress;
    longint unsigned completes;
    longint unsigned parks;
    longint unsigned replays;
    longint unsigned wakes;

    function new(mkl1_tb_config settings, mkl1_rng rng);
      this.settings = settings;
      this.rng = rng;
    endfunction

    function void reset_asserted(longint unsigned cycle);
      // Every request without a complete outcome is issued again after the reset.
      for (int t = 0; t < MaxThreads; t++) begin
        next_issue[t] = 0;
        in_flight[t] = 0;
        parked[t] = 1'b0;
        flushing[t] = 1'b0;
        parked_op[t] = null;
        woken_op[t] = null;
      end
      accepts.delete();
      drive_valid = 1'b0;
      last_progress = cycle;
    endfunction

    function void push_op(int unsigned thread, mkl1_core_op op);
      op.id = next_id++;
      op.thread = thread;
      pending[thread].push_back(op);
    endfunction

    function bit thread_idle(int unsigned thread);
      return pending[thread].size() == 0 && in_flight[thread] == 0 && !parked[thread];
    endfunction

    function bit all_idle();
      for (int t = 0; t < settings.threads; t++) if (!thread_idle(t)) return 1'b0;
      return 1'b1;
    endfunction

    function bit all_exhausted();
      for (int t = 0; t < settings.threads; t++) if (!exhausted[t]) return 1'b0;
      return 1'b1;
    endfunction

    // Sampled values of cycle `cycle`, before the edge that ends it.
    function void sample(longint unsigned cycle, bit ready, bit rsp_valid, core_rsp_t rsp,
                         thread_mask_t wake);
      mkl1_accept_rec rec;
      take_accept_outcome(cycle, ready, rsp_valid, rsp);
      for (int t = 0; t < MaxThreads; t++) begin
        if (!wake[t]) continue;
        if (t >= settings.threads) begin
          mkl1_tb_log::error("core", $sformatf("wake for thread %0d outside the build", t));
          continue;
        end
        if (!parked[t]) begin
          mkl1_tb_log::error("core", $sformatf("wake for thread %0d, which is not parked", t));
          continue;
        end
        parked[t] = 1'b0;
        wake_cycle[t] = cycle;
        if (settings.present_woken) woken_op[t] = parked_op[t];
        wakes++;
        foreach (observers[i]) observers[i].wake(t, cycle);
      end
    endfunction

    function void take_accept_outcome(longint unsigned cycle, bit ready, bit rsp_valid,
                               core_rsp_t rsp);
      mkl1_accept_rec rec;
      mkl1_accept_rec due;

      // acceptance
      if (drive_valid && ready) begin
        rec = new();
        rec.op = drive_op;
        rec.cycle = cycle;
        accepts.push_back(rec);
        in_flight[drive_thread]++;
        next_issue[drive_thread]++;
        drive_op.accepts++;
        drive_op.accept_cycle = cycle;
        if (parked_op[drive_thread] == drive_op) parked_op[drive_thread] = null;
        rr_next = (drive_thread + 1) % settings.threads;
        foreach (observers[i]) observers[i].accepted(drive_op, cycle);
      end

      // outcome three cycles after acceptance
      due = null;
      if (accepts.size() > 0 && accepts[0].cycle + OutcomeDelay == cycle) due = accepts.pop_front();
      if (accepts.size() > 0 && accepts[0].cycle + OutcomeDelay < cycle) begin
        mkl1_tb_log::error("core", "accept queue out of order");
        accepts.pop_front();
      end
      if (rsp_valid && due == null) begin
        mkl1_tb_log::error("core", $sformatf(
                           "outcome %s for thread %0d with no request accepted three cycles before",
                           rsp.outcome.name(), rsp.thread));
        return;
      end
      if (due == null) return;
      if (!rsp_valid) begin
        mkl1_tb_log::error("core", $sformatf("no outcome for %s accepted at cycle %0d",
                                             due.op.image(), due.cycle));
        handle_outcome(due, OutReplay, '0, 1'b0, cycle);
        return;
      end
      if (int'(rsp.thread) != due.op.thread) begin
        mkl1_tb_log::error("core", $sformatf("outcome names thread %0d, request was %s", rsp.thread,
                                             due.op.image()));
      end
      if (!(rsp.outcome inside {OutComplete, OutPark, OutReplay})) begin
        mkl1_tb_log::error("core", $sformatf("outcome code %0d is not defined", rsp.outcome));
        handle_outcome(due, OutReplay, '0, 1'b0, cycle);
        return;
      end
      handle_outcome(due, rsp.outcome, rsp.data, rsp.error, cycle);
    endfunction

    function void handle_outcome(mkl1_accept_rec rec, outcome_e outcome, word_t data, bit error,
                                 longint unsigned cycle);
      int unsigned t = rec.op.thread;
      in_flight[t]--;
      if (rec.doomed && outcome != OutReplay) begin
        mkl1_tb_log::error("core", $sformatf(
                           "%s got %s although an older request of its thread did not complete",
                           rec.op.image(), outcome.name()));
      end
      if (outcome == OutComplete) begin
        if (pending[t].size() == 0 || pending[t][0] != rec.op) begin
          mkl1_tb_log::error("core", $sformatf("%s completed out of program order", rec.op.image()));
        end else begin
          void'(pending[t].pop_front());
          if (next_issue[t] > 0) next_issue[t]--;
        end
        if (woken_op[t] == rec.op) woken_op[t] = null;
        rec.op.completed = 1'b1;
        rec.op.result = data;
        rec.op.error = error;
        rec.op.complete_cycle = cycle;
        completes++;
        last_progress = cycle;
        foreach (observers[i]) observers[i].outcome(rec.op, outcome, cycle);
        if (test_program != null && rec.op.id < 32'hffff_0000) test_program.completed(rec.op);
        return;
      end
      if (outcome == OutPark) parks++;
      else replays++;
      foreach (observers[i]) observers[i].outcome(rec.op, outcome, cycle);
      if (rec.doomed) return;

      // Rewind the thread to this request and replay everything younger.
      next_issue[t] = 0;
      for (int i = 0; i < pending[t].size(); i++) begin
        if (pending[t][i] == rec.op) break;
        mkl1_tb_log::error("core", $sformatf("%s is older than %s and still open", pending[t][i].image(),
                                             rec.op.image()));
      end
      foreach (accepts[i]) if (accepts[i].op.thread == t) accepts[i].doomed = 1'b1;
      flushing[t] = 1'b1;
      if (outcome == OutPark) begin
        parked[t] = 1'b1;
        parked_op[t] = rec.op;
      end
    endfunction

    // Requests of thread t whose outcome is presented in cycle at
    function int unsigned outcomes_at(int unsigned t, longint unsigned at);
      int unsigned count = 0;
      foreach (accepts[i]) if (accepts[i].op.thread == t && accepts[i].cycle + OutcomeDelay == at) count++;
      return count;
    endfunction

    function bit awaits_outcome(mkl1_core_op op);
      foreach (accepts[i]) if (accepts[i].op == op) return 1'b1;
      return 1'b0;
    endfunction

    // With reissue_earliest a thread does not wait for the outcomes of its
    // doomed requests. Each request is presented again from the cycle after
    // its own outcome, and a request whose outcome is presented in the
    // driven cycle no longer counts against the three in flight.
    function bit eligible(int unsigned t, longint unsigned cycle);
      mkl1_core_op op;
      if (parked[t]) return 1'b0;
      if (settings.reissue_earliest) begin
        flushing[t] = 1'b0;
        if (in_flight[t] - outcomes_at(t, cycle + 1) >= MaxInFlight) return 1'b0;
      end else begin
        if (flushing[t]) begin
          if (in_flight[t] != 0) return 1'b0;
          flushing[t] = 1'b0;
        end
        if (in_flight[t] >= MaxInFlight) return 1'b0;
      end
      if (parked_op[t] != null && parked_op[t].op != OpSc && cycle + 1 < wake_cycle[t] + settings.wake_delay)
        return 1'b0;
      if (next_issue[t] < pending[t].size()) return !awaits_outcome(pending[t][next_issue[t]]);
      if (stop_fetch || test_program == null) return 1'b0;
      op = test_program.next_op(t, cycle);
      if (op == null) begin
        exhausted[t] = 1'b1;
        return 1'b0;
      end
      exhausted[t] = 1'b0;
      push_op(t, op);
      return 1'b1;
    endfunction

    // Choose the request for the next cycle.
    // A woken SC goes ahead of the round robin, so that the block takes it
    // within the 12 cycles after its wake that its fill hold counts on. A
    // test that throttles the core keeps the plain round robin, because it
    // delays woken requests on purpose.
    function void drive(longint unsigned cycle, bit in_reset);
      drive_valid = 1'b0;
      drive_op = null;
      if (in_reset) return;
      if (!rng.chance(settings.issue_pct)) return;
      if (settings.issue_pct >= 100)
      for (int t = 0; t < settings.threads; t++) begin
        if (parked[t] || parked_op[t] == null || parked_op[t].op != OpSc) continue;
        if (!eligible(t, cycle) || pending[t][next_issue[t]] != parked_op[t]) continue;
        drive_valid = 1'b1;
        drive_thread = t;
        drive_op = parked_op[t];
        return;
      end
      // re-issues first, so that each is presented at its earliest cycle
      if (settings.reissue_earliest)
      for (int k = 0; k < settings.threads; k++) begin
        int unsigned t = (rr_next + k) % settings.threads;
        if (!eligible(t, cycle) || next_issue[t] >= pending[t].size() || pending[t][next_issue[t]].accepts == 0) continue;
        drive_valid = 1'b1;
        drive_thread = t;
        drive_op = pending[t][next_issue[t]];
        return;
      end
      // With present_woken a woken request, and its re-issues after replays,
      // go ahead of the round robin until it completes.
      if (settings.present_woken)
      for (int k = 0; k < settings.threads; k++) begin
        int unsigned t = (rr_next + k) % settings.threads;
        if (woken_op[t] == null || !eligible(t, cycle)) continue;
        if (pending[t][next_issue[t]] != woken_op[t]) continue;
        drive_valid = 1'b1;
        drive_thread = t;
        drive_op = woken_op[t];
        return;
      end
      for (int k = 0; k < settings.threads; k++) begin
        int unsigned t = (rr_next + k) % settings.threads;
        if (!eligible(t, cycle)) continue;
        drive_valid = 1'b1;
        drive_thread = t;
        drive_op = pending[t][next_issue[t]];
        if (drive_op.accepts == 0 && drive_op.issue_cycle == 0) drive_op.issue_cycle = cycle + 1;
        return;
      end
    endfunction

    function core_req_t request();
      core_req_t req;
      req = '0;
      if (drive_op == null) return req;
      req.thread = thread_id_t'(drive_op.thread);
      req.op = drive_op.op;
      req.size = drive_op.size;
      req.sign_extend = drive_op.sign_extend;
      req.amo = drive_op.amo;
      req.offset = drive_op.addr[PageOffsetWidth-1:0];
      req.data = drive_op.data;
      req.mask = drive_op.mask;
      return req;
    endfunction

    function ppn_t ppn();
      if (drive_op == null) return '0;
      return drive_op.addr[PaddrWidth-1:PageOffsetWidth];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // L2 HOME AND PEER
  // ---------------------------------------------------------------------------
  typedef enum int {
    SrcL1,
    SrcPeer,
    SrcDrain,
    SrcRecall  // a snoop the test program asks for
  } txn_src_e;

  class mkl1_home_txn;
    txn_src_e src;
    l2_req_op_e op;
    line_addr_t line;
    txn_id_t txn;
    longint unsigned arrive;
    longint unsigned due;
    bit started;
    bit snoop_held;  // its snoop waits until snoop_at
    bit snoop_always;  // a peer request put ahead of this cache's request
    bit beside;  // a peer request put beside one of this cache's requests
    longint unsigned snoop_at;
    bit snoop_sent;
    bit snoop_answered;
    bit snoop_wait_data;
    l1_rsp_t snoop_rsp;
    bit wait_ack;
    bit finished;
  endclass

  class mkl1_beat;
    l2_dat_t l2;
    l1_dat_t l1;
    line_addr_t line;
  endclass

  class mkl1_home_model extends mkl1_tb_state;
    mkl1_tb_config settings;
    mkl1_observer observers[$];
    mkl1_rng rng;
    mkl1_program test_program;

    // memory and directory
    line_data_t memory[line_addr_t];
    line_poison_t memory_poison[line_addr_t];
    mesi_e l1_dir[line_addr_t];
    mesi_e peer_state[line_addr_t];
    line_data_t peer_data[line_addr_t];
    bit touched[line_addr_t];
    line_addr_t l1_lines_seen[$];

    // transactions
    mkl1_home_txn active[line_addr_t];
    mkl1_home_txn waiting[$];
    l1_dat_t write_beats[line_addr_t][$];
    l1_dat_t snoop_beats[line_addr_t][$];

    // data owed by this cache, each kind in the order announced
    line_addr_t owed_write[$];
    longint unsigned owed_write_at[$];
    line_addr_t owed_snoop[$];
    int unsigned snoop_passed;  // snoop messages started while write-back data waited
    bit beat_open;
    l1_dat_op_e open_op;
    line_addr_t open_line;

    // links toward this cache
    l2_rsp_t rsp_queue[$];
    line_addr_t rsp_lines[$];
    mkl1_beat dat_queue[$];
    l2_snp_t snp_queue[$];
    int unsigned rsp_credits;
    int unsigned dat_credits;
    int unsigned snp_credits;

    // links from this cache: credits held by the cache and credits owed to it
    int unsigned req_held;
    int unsigned l1_rsp_held;
    int unsigned l1_dat_held;
    int unsigned req_owed;
    int unsigned l1_rsp_owed;
    int unsigned l1_dat_owed;

    // drive for the next cycle
    bit active_out;
    bit rsp_valid;
    l2_rsp_t rsp_out;
    bit dat_valid;
    l2_dat_t dat_out;
    bit snp_valid;
    l2_snp_t snp_out;
    bit req_credit;
    bit l1_rsp_credit;
    bit l1_dat_credit;

    bit link_up_q;
    int unsigned start_delay;
    bit l2_follows_reset;  // +l2_reset: the L2 side also resets with this cache
    bit l2_down_q;

    // peer
    mkl1_peer_op peer_op;
    bit peer_txn_open;
    bit peer_enable;
    longint unsigned peer_ops;

    // directory view for the assertions
    bit dir_event;
    line_addr_t dir_line;
    mesi_e dir_l1;
    mesi_e dir_peer;

    longint unsigned last_l1_activity;
    longint unsigned snoops_sent;
    longint unsigned fills_sent;
    longint unsigned peers_beside;

    function new(mkl1_tb_config settings, mkl1_rng rng);
      this.settings = settings;
      this.rng = rng;
      start_delay = 3 + rng.below(8);
      peer_enable = 1'b1;
      l2_follows_reset = $test$plusargs("l2_reset");
    endfunction

    // END-OF-TEST STATE
    virtual function word_t home_word(paddr_t addr);
      line_addr_t line = line_of(addr);
      if (!memory.exists(line)) return initial_word(addr);
      return memory[line][addr[5:3]*64+:64];
    endfunction

    virtual function bit peer_word(paddr_t addr, output word_t value);
      line_addr_t line = line_of(addr);
      value = '0;
      if (!peer_state.exists(line) || peer_state[line] == MesiI) return 1'b0;
      value = peer_data[line][addr[5:3]*64+:64];
      return 1'b1;
    endfunction

    virtual function void l1_lines(ref line_addr_t lines[$]);
      lines.delete();
      foreach (l1_dir[line]) if (l1_dir[line] != MesiI) lines.push_back(line);
    endfunction

    virtual function void touched_lines(ref line_addr_t lines[$]);
      lines.delete();
      foreach (touched[line]) lines.push_back(line);
    endfunction

    // MEMORY
    function void ensure_line(line_addr_t line);
      line_data_t data;
      if (memory.exists(line)) return;
      for (int w = 0; w < WordsPerLine; w++) data[w*64+:64] = initial_word(line_base(line) | paddr_t'(w * 8));
      memory[line] = data;
      memory_poison[line] = '0;
      if (!l1_dir.exists(line)) l1_dir[line] = MesiI;
      if (!peer_state.exists(line)) peer_state[line] = MesiI;
    endfunction

    function void dir_update(line_addr_t line, longint unsigned cycle);
      bit l1_owner = l1_dir[line] inside {MesiE, MesiM};
      bit peer_owner = peer_state[line] inside {MesiE, MesiM};
      dir_event = 1'b1;
      dir_line = line;
      dir_l1 = l1_dir[line];
      dir_peer = peer_state[line];
      if ((l1_owner && peer_state[line] != MesiI) || (peer_owner && l1_dir[line] != MesiI)) begin
        mkl1_tb_log::error("home", $sformatf("line %011h held as %s here and %s in the peer", line,
                                             l1_dir[line].name(), peer_state[line].name()));
      end
    endfunction

    function void report(mkl1_link_msg msg);
      foreach (observers[i]) observers[i].link_message(msg);
    endfunction

    function bit link_up(bit l1_active);
      return l1_active && active_out;
    endfunction

    function bit idle();
      return active.num() == 0 && waiting.size() == 0 && rsp_queue.size() == 0 &&
          dat_queue.size() == 0 && snp_queue.size() == 0 && !peer_txn_open && peer_op == null;
    endfunction

    // Line state of this cache is lost with its reset.
    function void l1_reset(longint unsigned cycle);
      mkl1_home_txn keep[$];
      rsp_queue.delete();
      rsp_lines.delete();
      dat_queue.delete();
      snp_queue.delete();
      rsp_credits = 0;
      dat_credits = 0;
      snp_credits = 0;
      req_held = 0;
      l1_rsp_held = 0;
      l1_dat_held = 0;
      req_owed = 0;
      l1_rsp_owed = 0;
      l1_dat_owed = 0;
      write_beats.delete();
      snoop_beats.delete();
      owed_write.delete();
      owed_write_at.delete();
      owed_snoop.delete();
      snoop_passed = 0;
      beat_open = 1'b0;
      foreach (waiting[i]) if (waiting[i].src != SrcL1) keep.push_back(waiting[i]);
      waiting = keep;
      foreach (active[line]) begin
        mkl1_home_txn txn = active[line];
        if (txn.src == SrcL1) begin
          txn.finished = 1'b1;
        end else if (txn.snoop_sent && !txn.snoop_answered) begin
          txn.snoop_answered = 1'b1;
          txn.snoop_wait_data = 1'b0;
          txn.snoop_rsp = '0;
          txn.snoop_rsp.final_state = MesiI;
        end else if (txn.snoop_wait_data) begin
          txn.snoop_wait_data = 1'b0;
          txn.snoop_rsp.data_follows = 1'b0;
        end
      end
      retire_finished();
      foreach (l1_dir[line]) begin
        if (l1_dir[line] == MesiI) continue;
        foreach (observers[i]) observers[i].l1_line_dropped(line, l1_dir[line], cycle);
        l1_dir[line] = MesiI;
        dir_update(line, cycle);
      end
    endfunction

    function void retire_finished();
      line_addr_t done_lines[$];
      foreach (active[line]) if (active[line].finished) done_lines.push_back(line);
      foreach (done_lines[i]) active.delete(done_lines[i]);
    endfunction

    // RECEIVE FROM THIS CACHE
    function void receive(longint unsigned cycle, bit l1_active, bit req_valid, l2_req_t req,
                          bit rsp_valid_in, l1_rsp_t rsp, bit dat_valid_in, l1_dat_t dat,
                          bit rsp_credit_in, bit dat_credit_in, bit snp_credit_in);
      bit up = link_up(l1_active);
      mkl1_link_msg msg;

      if (!up) begin
        if (req_valid || rsp_valid_in || dat_valid_in)
          mkl1_tb_log::error("home", "transfer from the cache while a link side is inactive");
        if (rsp_credit_in || dat_credit_in || snp_credit_in)
          mkl1_tb_log::error("home", "credit return from the cache while a link side is inactive");
        return;
      end
      if (req_valid || rsp_valid_in || dat_valid_in) last_l1_activity = cycle;

      // credits returned by the cache
      if (rsp_credit_in) begin
        rsp_credits++;
        if (rsp_credits > L2RspCredits) mkl1_tb_log::error("home", "response link credits above their count");
      end
      if (dat_credit_in) begin
        dat_credits++;
        if (dat_credits > L2DatCredits) mkl1_tb_log::error("home", "data link credits above their count");
      end
      if (snp_credit_in) begin
        snp_credits++;
        if (snp_credits > L2SnpCredits) mkl1_tb_log::error("home", "snoop link credits above their count");
      end

      if (req_valid) begin
        mkl1_home_txn txn;
        if (req_held == 0) mkl1_tb_log::error("home", "request sent without a credit");
        else req_held--;
        req_owed++;
        msg = new();
        msg.link = LinkReq;
        msg.cycle = cycle;
        msg.line = req.line;
        msg.req = req;
        report(msg);
        if (!(req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqWriteBack, ReqWriteClean})) begin
          mkl1_tb_log::error("home", $sformatf("request code %0d is not defined", req.op));
        end else begin
          txn = new();
          txn.src = SrcL1;
          txn.op = req.op;
          txn.line = req.line;
          txn.txn = req.txn;
          txn.arrive = cycle;
          touched[req.line] = 1'b1;
          ensure_line(req.line);
          l1_lines_seen.push_back(req.line);
          if (l1_lines_seen.size() > 256) void'(l1_lines_seen.pop_front());
          if (req.op inside {ReqWriteBack, ReqWriteClean}) owe_data(L1DatWrite, req.line, cycle);
          if (!put_peer_beside(req, txn, cycle)) waiting.push_back(txn);
        end
      end

      if (rsp_valid_in) begin
        if (l1_rsp_held == 0) mkl1_tb_log::error("home", "response sent without a credit");
        else l1_rsp_held--;
        l1_rsp_owed++;
        msg = new();
        msg.link = LinkL1Rsp;
        msg.cycle = cycle;
        msg.line = rsp.line;
        msg.l1_rsp = rsp;
        report(msg);
        take_l1_rsp(rsp, cycle);
        if (rsp.op == L1RspSnpResp && rsp.data_follows) owe_data(L1DatSnoop, rsp.line, cycle);
      end

      if (dat_valid_in) begin
        if (l1_dat_held == 0) mkl1_tb_log::error("home", "data sent without a credit");
        else l1_dat_held--;
        l1_dat_owed++;
        msg = new();
        msg.link = LinkL1Dat;
        msg.cycle = cycle;
        msg.line = dat.line;
        msg.l1_dat = dat;
        report(msg);
        check_data_order(dat, cycle);
        if (dat.op == L1DatWrite) write_beats[dat.line].push_back(dat);
        else snoop_beats[dat.line].push_back(dat);
      end

      // credit pulses driven in this cycle count from the next one
      if (req_credit) req_held++;
      if (l1_rsp_credit) l1_rsp_held++;
      if (l1_dat_credit) l1_dat_held++;
    endfunction

    function void owe_data(l1_dat_op_e op, line_addr_t line, longint unsigned cycle);
      if (op == L1DatSnoop) begin
        owed_snoop.push_back(line);
      end else begin
        owed_write.push_back(line);
        owed_write_at.push_back(cycle);
      end
    endfunction

    // Write-back data follows its WriteBacks and WriteCleans in their order,
    // and snoop data its SnpResps in theirs. Snoop messages that start while
    // write-back data waits from an earlier cycle are counted until the next
    // write-back message. A write-back message starts while snoop data is
    // owed, a SnpResp of the same cycle included, only at a count of four, and
    // then it must. The two beats of a message are never split by another.
    function void check_data_order(l1_dat_t dat, longint unsigned cycle);
      bit announced;
      if (beat_open) begin
        if (dat.beat != 1'b1 || dat.op != open_op || dat.line != open_line) begin
          mkl1_tb_log::error("home", $sformatf("%s beat %0d for line %011h splits the beats of %s for line %011h",
                                               dat.op.name(), dat.beat, dat.line, open_op.name(),
                                               open_line));
        end
        beat_open = 1'b0;
        if (open_op == L1DatSnoop) begin
          void'(owed_snoop.pop_front());
        end else begin
          void'(owed_write.pop_front());
          void'(owed_write_at.pop_front());
        end
        return;
      end
      if (dat.op == L1DatSnoop) announced = owed_snoop.size() != 0 && owed_snoop[0] == dat.line;
      else announced = owed_write.size() != 0 && owed_write[0] == dat.line;
      if (dat.beat != 1'b0 || !announced) begin
        mkl1_tb_log::error("home", $sformatf("%s beat %0d for line %011h was not announced next",
                                             dat.op.name(), dat.beat, dat.line));
        return;
      end
      if (dat.op == L1DatWrite) begin
        if (owed_snoop.size() != 0 && snoop_passed < SnoopEntries)
          mkl1_tb_log::error("home", $sformatf("write-back data for line %011h starts while snoop data for line %011h is owed",
                                               dat.line, owed_snoop[0]));
        snoop_passed = 0;
      end else if (owed_write.size() != 0 && owed_write_at[0] < cycle) begin
        if (snoop_passed >= SnoopEntries)
          mkl1_tb_log::error("home", $sformatf("snoop data for line %011h starts after %0d snoop messages passed write-back data for line %011h",
                                               dat.line, snoop_passed, owed_write[0]));
        snoop_passed++;
      end
      open_op = dat.op;
      open_line = dat.line;
      beat_open = 1'b1;
    endfunction

    function void take_l1_rsp(l1_rsp_t rsp, longint unsigned cycle);
      mkl1_home_txn txn;
      if (!active.exists(rsp.line)) begin
        mkl1_tb_log::error("home", $sformatf("%s for line %011h with no transaction open",
                                             rsp.op.name(), rsp.line));
        return;
      end
      txn = active[rsp.line];
      if (rsp.op == L1RspCompAck) begin
        if (txn.src != SrcL1 || !txn.wait_ack) begin
          mkl1_tb_log::error("home", $sformatf("CompAck for line %011h not expected", rsp.line));
          return;
        end
        if (rsp.txn != txn.txn)
          mkl1_tb_log::error("home", $sformatf("CompAck for line %011h names txn %0d, expected %0d",
                                               rsp.line, rsp.txn, txn.txn));
        txn.wait_ack = 1'b0;
        txn.finished = 1'b1;
        return;
      end
      if (txn.src == SrcL1 || !txn.snoop_sent || txn.snoop_answered) begin
        mkl1_tb_log::error("home", $sformatf("SnpResp for line %011h with no snoop open", rsp.line));
        return;
      end
      if (!(rsp.final_state inside {MesiI, MesiS}))
        mkl1_tb_log::error("home", $sformatf("SnpResp final state %s", rsp.final_state.name()));
      if (rsp.final_state == MesiS && (txn.src == SrcDrain || txn.op != ReqReadShared))
        mkl1_tb_log::error("home", $sformatf("SnpResp keeps line %011h shared after SnpUnique", rsp.line));
      if (rsp.dirty && !rsp.data_follows)
        mkl1_tb_log::error("home", $sformatf("SnpResp for line %011h is dirty without data", rsp.line));
      if (rsp.data_follows && l1_dir[rsp.line] == MesiS)
        mkl1_tb_log::error("home", $sformatf("SnpResp for line %011h sends data from a shared copy",
                                             rsp.line));
      txn.snoop_answered = 1'b1;
      txn.snoop_rsp = rsp;
      txn.snoop_wait_data = rsp.data_follows;
    endfunction

    // A peer operation that the program orders just ahead of or just behind
    // this cache's request, when the peer needs a transaction for it. The
    // request is then queued here too, so that the order is kept, and the
    // function returns 1. Unless home_exact is set, a peer request put
    // ahead snoops this cache even when the directory holds no copy here,
    // so that the snoop meets this cache's own request in flight.
    function bit put_peer_beside(l2_req_t req, mkl1_home_txn txn, longint unsigned cycle);
      mkl1_peer_op op;
      l2_req_op_e peer_req;
      bit behind;
      if (test_program == null || peer_op != null || peer_txn_open || !peer_enable) return 1'b0;
      op = test_program.peer_at_request(req, cycle, behind);
      if (op == null || line_of(op.addr) != req.line) return 1'b0;
      if (op.kind == PeerRead && peer_state[req.line] == MesiI) peer_req = ReqReadShared;
      else if (op.kind == PeerWrite && !(peer_state[req.line] inside {MesiE, MesiM})) peer_req = ReqReadUnique;
      else return 1'b0;
      peer_op = op;
      peer_ops++;
      peers_beside++;
      if (behind) waiting.push_back(txn);
      add_home_txn(SrcPeer, peer_req, req.line, cycle);
      waiting[$].beside = 1'b1;
      waiting[$].snoop_always = !settings.home_exact;
      if (!behind) waiting.push_back(txn);
      peer_txn_open = 1'b1;
      return 1'b1;
    endfunction

    // TRANSACTIONS
    function void peer_snoop(line_addr_t line, bit invalidate);
      if (peer_state[line] == MesiM) begin
        memory[line] = peer_data[line];
      end
      if (invalidate) peer_state[line] = MesiI;
      else if (peer_state[line] != MesiI) peer_state[line] = MesiS;
    endfunction

    function void send_grant(mkl1_home_txn txn, longint unsigned cycle);
      mesi_e grant;
      mkl1_beat beat;
      line_data_t data;
      line_poison_t poison;
      l2_rsp_t rsp;
      if (txn.op == ReqCleanUnique && l1_dir[txn.line] != MesiI) begin
        rsp.op = RspComp;
        rsp.txn = txn.txn;
        rsp_queue.push_back(rsp);
        rsp_lines.push_back(txn.line);
        l1_dir[txn.line] = MesiM;
        dir_update(txn.line, cycle);
        txn.wait_ack = 1'b1;
        return;
      end
      if (txn.op == ReqReadShared) begin
        grant = (peer_state[txn.line] != MesiI || rng.chance(20)) ? MesiS : MesiE;
      end else begin
        grant = MesiM;
      end
      data = memory[txn.line];
      for (int w = 0; w < WordsPerLine; w++)
        if (settings.poison_pct != 0 && rng.chance(settings.poison_pct)) memory_poison[txn.line][w] = 1'b1;
      poison = memory_poison[txn.line];
      for (int b = 0; b < BeatsPerLine; b++) begin
        beat = new();
        beat.line = txn.line;
        beat.l2.txn = txn.txn;
        beat.l2.grant = grant;
        beat.l2.beat = b[0];
        beat.l2.poison = poison[b*WordsPerBeat+:WordsPerBeat];
        beat.l2.data = data[b*BeatWidth+:BeatWidth];
        dat_queue.push_back(beat);
      end
      fills_sent++;
      l1_dir[txn.line] = grant;
      dir_update(txn.line, cycle);
      txn.wait_ack = 1'b1;
    endfunction

    function void step_l1_txn(mkl1_home_txn txn, longint unsigned cycle);
      if (!txn.started) begin
        txn.started = 1'b1;
        txn.due = txn.arrive + settings.l2_latency;
        if (txn.op inside {ReqReadUnique, ReqCleanUnique}) peer_snoop(txn.line, 1'b1);
        if (txn.op == ReqReadShared) peer_snoop(txn.line, 1'b0);
        dir_update(txn.line, cycle);
      end
      if (txn.wait_ack || cycle < txn.due) return;
      if (txn.op inside {ReqWriteBack, ReqWriteClean}) begin
        l2_rsp_t rsp;
        if (!write_beats.exists(txn.line) || write_beats[txn.line].size() < BeatsPerLine) return;
        if (test_program != null && !test_program.wback_now(txn.line, cycle)) return;
        for (int b = 0; b < BeatsPerLine; b++) begin
          l1_dat_t beat = write_beats[txn.line].pop_front();
          if (beat.beat != b[0])
            mkl1_tb_log::error("home", $sformatf("write data for line %011h out of beat order", txn.line));
          if (l1_dir[txn.line] inside {MesiE, MesiM}) begin
            memory[txn.line][int'(beat.beat)*BeatWidth+:BeatWidth] = beat.data;
            memory_poison[txn.line][int'(beat.beat)*WordsPerBeat+:WordsPerBeat] = beat.poison;
          end
        end
        if (txn.op == ReqWriteBack && l1_dir[txn.line] inside {MesiE, MesiM}) begin
          l1_dir[txn.line] = MesiI;
          dir_update(txn.line, cycle);
        end
        rsp.op = RspWbAck;
        rsp.txn = txn.txn;
        rsp_queue.push_back(rsp);
        rsp_lines.push_back(txn.line);
        txn.finished = 1'b1;
        return;
      end
      if (test_program != null && !test_program.grant_now(txn.line, txn.op, cycle)) return;
      send_grant(txn, cycle);
    endfunction

    function void step_snoop_txn(mkl1_home_txn txn, longint unsigned cycle);
      if (!txn.started) begin
        bit need;
        txn.started = 1'b1;
        txn.due = cycle + 2 + rng.below(settings.l2_latency / 2 + 1);
        if (txn.src == SrcDrain) need = l1_dir[txn.line] != MesiI;
        else if (txn.op == ReqReadShared) need = l1_dir[txn.line] inside {MesiE, MesiM};
        else if (txn.op == ReqWriteBack) need = 1'b0;
        else need = l1_dir[txn.line] != MesiI;
        if (txn.snoop_always || txn.src == SrcRecall) need = 1'b1;
        if (need) begin
          txn.snoop_held = 1'b1;
          txn.snoop_at = cycle + (txn.src == SrcPeer && !txn.beside ? settings.snoop_delay : 0);
        end
      end
      if (txn.snoop_held) begin
        l2_snp_t snp;
        if (cycle < txn.snoop_at) return;
        snp.op = (txn.src != SrcDrain && txn.op == ReqReadShared) ? SnpShared : SnpUnique;
        snp.line = txn.line;
        snp_queue.push_back(snp);
        txn.snoop_held = 1'b0;
        txn.snoop_sent = 1'b1;
      end
      if (txn.snoop_sent) begin
        if (!txn.snoop_answered) return;
        if (txn.snoop_wait_data) begin
          if (!snoop_beats.exists(txn.line) || snoop_beats[txn.line].size() < BeatsPerLine) return;
          for (int b = 0; b < BeatsPerLine; b++) begin
            l1_dat_t beat = snoop_beats[txn.line].pop_front();
            if (beat.beat != b[0])
              mkl1_tb_log::error("home", $sformatf("snoop data for line %011h out of beat order", txn.line));
            memory[txn.line][int'(beat.beat)*BeatWidth+:BeatWidth] = beat.data;
            memory_poison[txn.line][int'(beat.beat)*WordsPerBeat+:WordsPerBeat] = beat.poison;
          end
          txn.snoop_wait_data = 1'b0;
        end
        l1_dir[txn.line] = txn.snoop_rsp.final_state;
        dir_update(txn.line, cycle);
        txn.snoop_sent = 1'b0;
      end
      if (cycle < txn.due) return;
      if (txn.src == SrcPeer) begin
        case (txn.op)
          ReqReadShared: begin
            peer_data[txn.line] = memory[txn.line];
            peer_state[txn.line] = (l1_dir[txn.line] == MesiI) ? MesiE : MesiS;
          end
          ReqReadUnique: begin
            peer_data[txn.line] = memory[txn.line];
            peer_state[txn.line] = MesiM;
          end
          default: begin
            if (peer_state[txn.line] == MesiM) memory[txn.line] = peer_data[txn.line];
            peer_state[txn.line] = MesiI;
          end
        endcase
        dir_update(txn.line, cycle);
        peer_txn_open = 1'b0;
      end
      txn.finished = 1'b1;
    endfunction

    function void advance(longint unsigned cycle, bit up);
      mkl1_home_txn keep[$];
      line_addr_t recall_line;
      bit recall_shared;
      if (!up) return;
      if (test_program != null)
        while (test_program.next_recall(cycle, recall_line, recall_shared))
          add_home_txn(SrcRecall, recall_shared ? ReqReadShared : ReqReadUnique, recall_line, cycle);
      retire_finished();
      if (test_program != null) begin
        line_addr_t lines[$];
        bit shared[$];
        test_program.home_snoops(cycle, lines, shared);
        foreach (lines[i]) add_home_txn(SrcRecall, shared[i] ? ReqReadShared : ReqReadUnique, lines[i], cycle);
      end
      foreach (waiting[i]) begin
        mkl1_home_txn txn = waiting[i];
        if (active.exists(txn.line)) begin
          keep.push_back(txn);
          continue;
        end
        // a later request to a line waits behind an earlier one
        begin
          bit behind = 1'b0;
          foreach (keep[j]) if (keep[j].line == txn.line) behind = 1'b1;
          if (behind) begin
            keep.push_back(txn);
            continue;
          end
        end
        active[txn.line] = txn;
      end
      waiting = keep;
      foreach (active[line]) begin
        if (active[line].src == SrcL1) step_l1_txn(active[line], cycle);
        else step_snoop_txn(active[line], cycle);
      end
      retire_finished();
    endfunction

    function void add_home_txn(txn_src_e src, l2_req_op_e op, line_addr_t line, longint unsigned cycle);
      mkl1_home_txn txn = new();
      txn.src = src;
      txn.op = op;
      txn.line = line;
      txn.arrive = cycle;
      ensure_line(line);
      waiting.push_back(txn);
    endfunction

    function void drain_all(longint unsigned cycle);
      line_addr_t lines[$];
      l1_lines(lines);
      foreach (lines[i]) add_home_txn(SrcDrain, ReqReadUnique, lines[i], cycle);
    endfunction

    // PEER CACHE
    function mkl1_peer_op random_peer_op();
      mkl1_peer_op op;
      paddr_t addr;
      int unsigned pick;
      if (settings.peer_addrs.size() > 0) addr = settings.peer_addrs[rng.below(settings.peer_addrs.size())];
      else if (l1_lines_seen.size() > 0) addr = line_base(l1_lines_seen[rng.below(l1_lines_seen.size())]);
      else return null;
      addr = {addr[PaddrWidth-1:LineOffsetWidth], 3'(rng.below(WordsPerLine)), 3'b000};
      pick = rng.below(10);
      op = new(pick < 4 ? PeerRead : (pick < 8 ? PeerWrite : PeerEvict), addr, word_t'(rng.next()),
               byte_mask_t'(rng.below(4) == 0 ? 8'hff : rng.below(256)));
      return op;
    endfunction

    function void peer_step(longint unsigned cycle, bit up);
      line_addr_t line;
      if (!up) return;
      if (peer_op == null && peer_enable) begin
        if (test_program != null) peer_op = test_program.next_peer_op(cycle);
        if (peer_op == null && settings.peer_pct != 0 && rng.chance(settings.peer_pct))
          peer_op = random_peer_op();
        if (peer_op != null) begin
          peer_ops++;
          ensure_line(line_of(peer_op.addr));
          touched[line_of(peer_op.addr)] = 1'b1;
        end
      end
      if (peer_op == null || peer_txn_open) return;
      line = line_of(peer_op.addr);
      case (peer_op.kind)
        PeerRead: begin
          if (peer_state[line] == MesiI) begin
            add_home_txn(SrcPeer, ReqReadShared, line, cycle);
            peer_txn_open = 1'b1;
            return;
          end
          peer_op.result = peer_data[line][peer_op.addr[5:3]*64+:64];
        end
        PeerWrite: begin
          word_t word;
          if (!(peer_state[line] inside {MesiE, MesiM})) begin
            add_home_txn(SrcPeer, ReqReadUnique, line, cycle);
            peer_txn_open = 1'b1;
            return;
          end
          peer_state[line] = MesiM;
          word = peer_data[line][peer_op.addr[5:3]*64+:64];
          for (int b = 0; b < WordBytes; b++) if (peer_op.mask[b]) word[b*8+:8] = peer_op.data[b*8+:8];
          peer_data[line][peer_op.addr[5:3]*64+:64] = word;
          if (peer_op.mask == '1) memory_poison[line][peer_op.addr[5:3]] = 1'b0;
          peer_op.result = word;
        end
        default: begin
          if (peer_state[line] == MesiM) begin
            add_home_txn(SrcPeer, ReqWriteBack, line, cycle);
            peer_txn_open = 1'b1;
            peer_op = null;
            return;
          end
          peer_state[line] = MesiI;
          dir_update(line, cycle);
          peer_op = null;
          return;
        end
      endcase
      peer_op.cycle = cycle;
      foreach (observers[i]) observers[i].peer_access(peer_op);
      peer_op = null;
    endfunction

    // SEND TO THIS CACHE
    function void drive(longint unsigned cycle, bit l1_active, bit in_reset);
      bit up = link_up(l1_active);
      mkl1_link_msg msg;
      rsp_valid = 1'b0;
      dat_valid = 1'b0;
      snp_valid = 1'b0;
      req_credit = 1'b0;
      l1_rsp_credit = 1'b0;
      l1_dat_credit = 1'b0;

      // The L2 side may go down only while this cache is in reset.
      if (l2_follows_reset && in_reset && active_out && cycle > start_delay) begin
        active_out = 1'b0;
        l2_down_q = 1'b1;
      end
      if (l2_down_q && !in_reset) begin
        l2_down_q = 1'b0;
        start_delay = int'(cycle) + 2 + rng.below(10);
      end
      if (!active_out && !l2_down_q && cycle >= start_delay) active_out = 1'b1;
      if (link_up_q && !up) l1_reset(cycle);
      if (!link_up_q && up) begin
        req_owed = settings.req_credits;
        l1_rsp_owed = settings.l1_rsp_credits;
        l1_dat_owed = settings.l1_dat_credits;
      end
      link_up_q = up;
      if (!up) return;

      // credit returns, one a cycle on each link
      if (req_owed > 0 && !rng.chance(settings.stall_pct)) begin
        req_credit = 1'b1;
        req_owed--;
      end
      if (l1_rsp_owed > 0 && !rng.chance(settings.stall_pct)) begin
        l1_rsp_credit = 1'b1;
        l1_rsp_owed--;
      end
      if (l1_dat_owed > 0 && !rng.chance(settings.stall_pct)) begin
        l1_dat_credit = 1'b1;
        l1_dat_owed--;
      end

      if (rsp_queue.size() > 0 && rsp_credits > 0 && !rng.chance(settings.link_gap_pct)) begin
        rsp_valid = 1'b1;
        rsp_out = rsp_queue.pop_front();
        rsp_credits--;
        msg = new();
        msg.link = LinkL2Rsp;
        msg.cycle = cycle + 1;
        msg.line = rsp_lines.pop_front();
        msg.l2_rsp = rsp_out;
        report(msg);
      end
      if (dat_queue.size() > 0 && dat_credits > 0 && !rng.chance(settings.link_gap_pct)) begin
        mkl1_beat beat = dat_queue.pop_front();
        dat_valid = 1'b1;
        dat_out = beat.l2;
        dat_credits--;
        msg = new();
        msg.link = LinkL2Dat;
        msg.cycle = cycle + 1;
        msg.line = beat.line;
        msg.l2_dat = beat.l2;
        report(msg);
      end
      if (snp_queue.size() > 0 && snp_credits > 0 && !rng.chance(settings.link_gap_pct)) begin
        snp_valid = 1'b1;
        snp_out = snp_queue.pop_front();
        snp_credits--;
        snoops_sent++;
        msg = new();
        msg.link = LinkSnp;
        msg.cycle = cycle + 1;
        msg.line = snp_out.line;
        msg.snp = snp_out;
        report(msg);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // APB DRIVER
  // ---------------------------------------------------------------------------
  class mkl1_apb_item;
    bit is_write;
    bit is_wait;
    bit posted;  // the testbench's own write, with no caller waiting
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe = 4'hf;
    int unsigned cycles;
    bit error;
  endclass

  class mkl1_apb_driver extends mkl1_apb_access;
    mailbox #(mkl1_apb_item) requests;
    mailbox #(mkl1_apb_item) responses;
    mkl1_apb_item current;
    int unsigned phase;  // 0 idle, 1 setup, 2 access
    int unsigned waited;

    bit psel;
    bit penable;
    bit pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb = 4'h0;

    mkl1_observer observers[$];
    longint unsigned cycle;
    int unsigned posted_open;  // the testbench's own writes not yet done
    int unsigned posted_done;

    function new();
      requests = new();
      responses = new();
    endfunction

    // A write queued behind whatever the test has asked for. Its completion
    // goes to the observers only, and a PSLVERR on it is an error.
    function void post_write(logic [11:0] addr, logic [31:0] data);
      mkl1_apb_item item = new();
      item.is_write = 1'b1;
      item.posted = 1'b1;
      item.addr = addr;
      item.data = data;
      posted_open++;
      void'(requests.try_put(item));
    endfunction

    function void finish(mkl1_apb_item item);
      mkl1_apb_rec rec = new();
      rec.write = item.is_write;
      rec.addr = item.addr;
      rec.data = item.data;
      rec.strobe = item.strobe;
      rec.error = item.error;
      rec.cycle = cycle;
      foreach (observers[i]) observers[i].apb_access(rec);
      if (item.posted) begin
        posted_open--;
        posted_done++;
      end
      if (!item.posted) begin
        void'(responses.try_put(item));
      end else if (item.error) begin
        mkl1_tb_log::error("apb", $sformatf("the testbench's write of %08h to %03h was answered with PSLVERR",
                                            item.data, item.addr));
      end
    endfunction

    virtual task write(logic [11:0] addr, logic [31:0] data, output bit error);
      mkl1_apb_item item = new();
      item.is_write = 1'b1;
      item.addr = addr;
      item.data = data;
      requests.put(item);
      responses.get(item);
      error = item.error;
    endtask

    virtual task write_bytes(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe, output bit error);
      mkl1_apb_item item = new();
      item.is_write = 1'b1;
      item.addr = addr;
      item.data = data;
      item.strobe = strobe;
      requests.put(item);
      responses.get(item);
      error = item.error;
    endtask

    virtual task read(logic [11:0] addr, output logic [31:0] data, output bit error);
      mkl1_apb_item item = new();
      item.addr = addr;
      requests.put(item);
      responses.get(item);
      data = item.data;
      error = item.error;
    endtask

    virtual task wait_cycles(int unsigned cycles);
      mkl1_apb_item item = new();
      item.is_wait = 1'b1;
      item.cycles = cycles;
      requests.put(item);
      responses.get(item);
    endtask

    function void reset();
      phase = 0;
      psel = 1'b0;
      penable = 1'b0;
      if (current != null) begin
        current.error = 1'b1;
        if (!current.posted) void'(responses.try_put(current));
        else posted_open--;
        current = null;
      end
    endfunction

    function void step(bit in_reset, bit pready, logic [31:0] prdata, bit pslverr);
      if (in_reset) begin
        reset();
        return;
      end
      if (phase == 2 && pready) begin
        if (!current.is_write) current.data = prdata;
        current.error = pslverr;
        finish(current);
        current = null;
        phase = 0;
        psel = 1'b0;
        penable = 1'b0;
      end else if (phase == 1) begin
        phase = 2;
        penable = 1'b1;
        return;
      end
      if (phase == 0 && current == null) begin
        if (requests.try_get(current) == 0) return;
        waited = 0;
      end
      if (current != null && current.is_wait) begin
        if (++waited >= current.cycles) begin
          void'(responses.try_put(current));
          current = null;
        end
        return;
      end
      if (phase == 0 && current != null) begin
        phase = 1;
        psel = 1'b1;
        penable = 1'b0;
        pwrite = current.is_write;
        paddr = current.addr;
        pwdata = current.data;
        pstrb = current.is_write ? current.strobe : 4'h0;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TRACE
  // ---------------------------------------------------------------------------
  // +trace prints every port event, for reading a failing seed.
  class mkl1_trace extends mkl1_observer;
    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      $display("[%0d] accept %s", cycle, op.image());
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      $display("[%0d] %s %s result=%016h error=%0d", cycle, outcome.name(), op.image(), op.result,
               op.error);
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      $display("[%0d] wake t%0d", cycle, thread);
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      $display("[%0d] reset %0d", cycle, asserted);
    endfunction

    virtual function void peer_access(mkl1_peer_op op);
      $display("[%0d] peer %s %012h value=%016h", op.cycle, op.kind.name(), op.addr, op.result);
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      string text;
      case (msg.link)
        LinkReq: text = $sformatf("%s txn=%0d", msg.req.op.name(), msg.req.txn);
        LinkL2Rsp: text = $sformatf("%s txn=%0d", msg.l2_rsp.op.name(), msg.l2_rsp.txn);
        LinkL2Dat: text = $sformatf("CompData %s beat=%0d txn=%0d poison=%h", msg.l2_dat.grant.name(),
                                    msg.l2_dat.beat, msg.l2_dat.txn, msg.l2_dat.poison);
        LinkSnp: text = msg.snp.op.name();
        LinkL1Rsp: text = $sformatf("%s txn=%0d final=%s data=%0d dirty=%0d", msg.l1_rsp.op.name(),
                                    msg.l1_rsp.txn, msg.l1_rsp.final_state.name(),
                                    msg.l1_rsp.data_follows, msg.l1_rsp.dirty);
        default: text = $sformatf("%s beat=%0d", msg.l1_dat.op.name(), msg.l1_dat.beat);
      endcase
      $display("[%0d] %s %s line=%011h %s", msg.cycle, msg.to_l2() ? "to-L2  " : "from-L2", msg.link.name(),
               msg.line, text);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SC RE-ISSUE AFTER ITS UPGRADE
  // ---------------------------------------------------------------------------
  // The bound on SC failures in a row holds only while the core has the
  // block take every SC woken by its own upgrade within 12 cycles of the
  // wake. An SC counts as woken by its upgrade when a Comp or CompData for
  // its line arrived between its park and its wake. A test that throttles
  // the core (issue_pct below 100) gives up the premise on purpose, and its
  // late SCs are counted apart instead of failing the run.
  class mkl1_sc_reissue_watch extends mkl1_observer;
    int unsigned bound = 12;
    mkl1_core_op parked_sc[MaxThreads];
    bit upgraded[MaxThreads];
    bit waiting[MaxThreads];
    bit throttled[MaxThreads];
    bit reported[MaxThreads];
    longint unsigned wake_at[MaxThreads];
    longint unsigned woken;
    longint unsigned throttled_late;
    longint unsigned worst;
    longint unsigned worst_throttled;

    function void clear(int unsigned t);
      parked_sc[t] = null;
      upgraded[t] = 1'b0;
      waiting[t] = 1'b0;
      throttled[t] = 1'b0;
      reported[t] = 1'b0;
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      for (int t = 0; t < MaxThreads; t++) clear(t);
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (outcome != OutPark || waiting[op.thread]) return;
      clear(op.thread);
      if (op.op == OpSc) parked_sc[op.thread] = op;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      bit granted = (msg.link == LinkL2Rsp && msg.l2_rsp.op == RspComp) || (msg.link == LinkL2Dat && msg.l2_dat.beat);
      if (!granted) return;
      for (int t = 0; t < MaxThreads; t++)
      if (parked_sc[t] != null && !waiting[t] && line_of(parked_sc[t].addr) == msg.line) upgraded[t] = 1'b1;
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
      if (parked_sc[thread] == null) return;
      if (!upgraded[thread]) begin
        clear(thread);
        return;
      end
      waiting[thread] = 1'b1;
      wake_at[thread] = cycle;
      woken++;
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      int unsigned t = op.thread;
      if (!waiting[t] || parked_sc[t] != op) return;
      if (cycle - wake_at[t] > worst && !throttled[t]) worst = cycle - wake_at[t];
      if (cycle - wake_at[t] > worst_throttled && throttled[t]) worst_throttled = cycle - wake_at[t];
      if (cycle > wake_at[t] + bound && throttled[t]) throttled_late++;
      clear(t);
    endfunction

    // Called once a cycle, after the outputs of the cycle were taken.
    function void tick(longint unsigned cycle, int unsigned issue_pct);
      for (int t = 0; t < MaxThreads; t++) begin
        if (!waiting[t]) continue;
        if (issue_pct < 100) throttled[t] = 1'b1;
        if (cycle > wake_at[t] + bound && !throttled[t] && !reported[t]) begin
          reported[t] = 1'b1;
          mkl1_tb_log::error("core", $sformatf(
                             "%s, woken by its upgrade at cycle %0d, was not taken within %0d cycles of the wake",
                             parked_sc[t].image(), wake_at[t], bound));
        end
      end
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      for (int t = 0; t < MaxThreads; t++)
      if (waiting[t] && !throttled[t] && !reported[t])
        mkl1_tb_log::error("core", $sformatf("%s, woken by its upgrade at cycle %0d, was never taken again",
                                             parked_sc[t].image(), wake_at[t]));
      $display("sc_reissue: %0d SCs woken by their upgrade, latest taken %0d cycles after its wake (bound %0d); with the core throttled, %0d taken later than the bound, latest %0d cycles",
               woken, worst, bound, throttled_late, worst_throttled);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  typedef enum int {
    PhaseRun,
    PhaseFence,
    PhaseSettle,
    PhaseDrain,
    PhaseFinal,
    PhaseOver
  } env_phase_e;

  class mkl1_env;
    mkl1_tb_config settings;
    mkl1_program test_program;
    mkl1_observer observers[$];
    mkl1_rng rng;
    mkl1_core_model core;
    mkl1_home_model home;
    mkl1_apb_driver apb;
    mkl1_sc_reissue_watch sc_watch;

    longint unsigned cycle;
    env_phase_e phase;
    longint unsigned phase_start;
    longint unsigned quiet_since;
    longint unsigned stall_limit = 20_000;

    // reset drive
    bit rst_n;
    int unsigned reset_left;
    bit in_reset_q;

    // sampled outputs of the block
    bit s_ready;
    bit s_rsp_valid;
    core_rsp_t s_rsp;
    thread_mask_t s_wake;
    bit s_l1_active;
    bit s_req_valid;
    l2_req_t s_req;
    bit s_rsp_credit;
    bit s_dat_credit;
    bit s_snp_credit;
    bit s_l1_rsp_valid;
    l1_rsp_t s_l1_rsp;
    bit s_l1_dat_valid;
    l1_dat_t s_l1_dat;
    bit s_pready;
    logic [31:0] s_prdata;
    bit s_pslverr;
    bit s_rst_n;

    function new(mkl1_tb_config settings, mkl1_program test_program);
      this.settings = settings;
      this.test_program = test_program;
      rng = new(settings.seed);
      core = new(settings, rng);
      home = new(settings, rng);
      apb = new();
      core.test_program = test_program;
      home.test_program = test_program;
      foreach (mkl1_test_registry::observers[i]) observers.push_back(mkl1_test_registry::observers[i]);
      if ($test$plusargs("trace")) begin
        mkl1_trace trace = new();
        observers.push_back(trace);
      end
      sc_watch = new();
      observers.push_back(sc_watch);
      core.observers = observers;
      home.observers = observers;
      apb.observers = observers;
      rst_n = 1'b0;
      reset_left = 10;
      phase = PhaseRun;
    endfunction

    function void start();
      foreach (observers[i]) observers[i].start(settings);
    endfunction

    function void tick();
      bit in_reset = !s_rst_n;
      bit up;
      cycle++;
      mkl1_tb_log::cycle = cycle;

      // The block's flops take the reset at the first edge when they start
      // from random values (see mkl1_port_sva), so its outputs are not read
      // before the second edge.
      if (cycle <= 1) begin
        s_rsp_valid = 1'b0;
        s_wake = '0;
        s_l1_active = 1'b0;
        s_req_valid = 1'b0;
        s_rsp_credit = 1'b0;
        s_dat_credit = 1'b0;
        s_snp_credit = 1'b0;
        s_l1_rsp_valid = 1'b0;
        s_l1_dat_valid = 1'b0;
        s_pready = 1'b0;
      end

      // reset edges
      if (in_reset && !in_reset_q) begin
        core.reset_asserted(cycle);
        foreach (observers[i]) observers[i].reset(cycle, 1'b1);
      end
      if (!in_reset && in_reset_q) begin
        foreach (observers[i]) observers[i].reset(cycle, 1'b0);
        if (settings.pf_program)
          apb.post_write(RegPrefetchCtrl, {21'h0, 3'(settings.pf_distance - 1), settings.pf_enable});
      end
      in_reset_q = in_reset;

      // the block's outputs in this cycle
      if (in_reset) begin
        if (s_rsp_valid || s_wake != '0 || s_req_valid || s_l1_rsp_valid || s_l1_dat_valid)
          mkl1_tb_log::error("env", "output valid during reset");
      end else begin
        core.sample(cycle, s_ready, s_rsp_valid, s_rsp, s_wake);
      end
      home.dir_event = 1'b0;
      home.receive(cycle, s_l1_active && !in_reset, s_req_valid, s_req, s_l1_rsp_valid, s_l1_rsp,
                   s_l1_dat_valid, s_l1_dat, s_rsp_credit, s_dat_credit, s_snp_credit);
      up = home.link_up(s_l1_active && !in_reset);
      home.advance(cycle, up);
      home.peer_step(cycle, up);
      apb.cycle = cycle;
      apb.step(in_reset, s_pready, s_prdata, s_pslverr);
      if (!in_reset) sc_watch.tick(cycle, settings.issue_pct);
      if (test_program != null) test_program.cycle_tick(cycle);

      // next cycle
      schedule_reset();
      end_sequence();
      watchdog();
      core.drive(cycle, !rst_n || in_reset);
      home.drive(cycle, s_l1_active && !in_reset && rst_n, in_reset);
    endfunction

    function void schedule_reset();
      if (reset_left > 0) begin
        reset_left--;
        rst_n = reset_left == 0;
        return;
      end
      foreach (settings.reset_cycles[i]) begin
        if (settings.reset_cycles[i] == cycle) begin
          mkl1_tb_log::note("env", "reset asserted");
          reset_left = settings.reset_length;
          rst_n = 1'b0;
        end
      end
    endfunction

    function void end_sequence();
      case (phase)
        PhaseRun: begin
          if (rst_n && s_rst_n && (test_program == null || test_program.done()) && core.all_exhausted() &&
              core.all_idle()) begin
            core.stop_fetch = 1'b1;
            home.peer_enable = 1'b0;
            for (int t = 0; t < settings.threads; t++) begin
              mkl1_core_op fence = new(t, OpFence, '0);
              core.push_op(t, fence);
              fence.id = 32'hffff_0000 + t;
            end
            phase = PhaseFence;
            phase_start = cycle;
          end
        end
        PhaseFence: begin
          if (core.all_idle() && home.peer_op == null && !home.peer_txn_open) begin
            phase = PhaseSettle;
            quiet_since = cycle;
          end
        end
        PhaseSettle: begin
          if (!home.idle() || home.last_l1_activity > quiet_since) quiet_since = cycle;
          if (cycle - quiet_since >= 64) begin
            if (settings.drain_at_end) home.drain_all(cycle);
            phase = PhaseDrain;
            quiet_since = cycle;
          end
        end
        PhaseDrain: begin
          if (!home.idle() || home.last_l1_activity > quiet_since) quiet_since = cycle;
          if (cycle - quiet_since >= 32) phase = PhaseFinal;
        end
        PhaseFinal: begin
          foreach (observers[i]) observers[i].end_of_test(home, cycle);
          phase = PhaseOver;
        end
        default: ;
      endcase
    endfunction

    function void watchdog();
      if (cycle >= settings.max_cycles)
        $fatal(1, "[cycle %0d] watchdog: run passed %0d cycles in phase %s (test %s seed %0d)", cycle,
               settings.max_cycles, phase.name(), settings.test_name, settings.seed);
      if (s_rst_n && phase <= PhaseFence && !core.all_idle() && cycle - core.last_progress > stall_limit)
        $fatal(1, "[cycle %0d] watchdog: no request completed for %0d cycles (test %s seed %0d)", cycle,
               stall_limit, settings.test_name, settings.seed);
      if (phase == PhaseDrain && cycle - phase_start > stall_limit && !home.idle())
        $fatal(1, "[cycle %0d] watchdog: drain did not finish (test %s seed %0d)", cycle,
               settings.test_name, settings.seed);
    endfunction

    function int unsigned total_errors();
      int unsigned total = mkl1_tb_log::errors;
      foreach (observers[i]) total += observers[i].error_count();
      return total;
    endfunction

    function void summary();
      $display("summary: cycles %0d completes %0d parks %0d replays %0d wakes %0d fills %0d snoops %0d peer %0d",
               cycle, core.completes, core.parks, core.replays, core.wakes, home.fills_sent,
               home.snoops_sent, home.peer_ops);
    endfunction
  endclass

endpackage
