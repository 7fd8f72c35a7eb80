// Snoop bounds under eight threads of random traffic in a few crowded sets.
package mkl1_snoop_stress_pkg;

  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;
  import mkl1_tb_pkg::*;

  // The bounds of the requirements, the fill hold window and the AMO window
  // are those of the target tests (mkl1_perf_pkg). A snoop this soon after an
  // LR hold's last cycle may still see it in the pipeline.
  localparam int unsigned StressLrMargin = 4;

  // An LR hold starts in the LR's S2, the cycle before its complete outcome
  // is presented, so a snoop transferred in that cycle meets it.
  localparam int unsigned StressLrLead = 1;

  // Stress windows around a snoop's transfer: an AMO or SC of its set taken
  // in the AMO window, and three or more snoops transferred within three
  // cycles, or as many as the snoop credits let the home send.
  localparam int unsigned StressBurstSpan = 3;
  localparam int unsigned StressBurstSize = L2SnpCredits < 3 ? L2SnpCredits : 3;  // no more can come within the span
  localparam int unsigned StressListSlack = 64;  // cycles or entries a search of the event lists reaches past its window

  // Traffic shape
  localparam int unsigned StressHotSets = 4;
  localparam int unsigned StressLinesPerSet = 11;  // three past the ways, so dirty victims leave
  localparam int unsigned StressBurstMax = 4;
  localparam int unsigned StressDirtyAhead = (L2SnpCredits < 4 ? L2SnpCredits : 4) - 1;  // dirty snoops sent one a cycle just before

  // Fewest snoops of each class that make a figure
  localparam int unsigned StressClassSamples = 20;
  localparam int unsigned StressDetailLimit = 15;  // over-bound snoops of a class printed in full

  typedef enum int {
    ClassClean,
    ClassDirty,
    ClassHeld
  } snoop_class_e;

  typedef enum int {
    MeetAmoSc,
    MeetWbBeside,
    MeetWbOwed,
    MeetWbAhead,  // printed only, since the block may always send snoop data first
    MeetQueued,
    MeetBurst,
    MeetHeldWrite,
    MeetHeldTogether,
    MeetDirtyRun,  // required only with +dirty_bursts
    MeetCount
  } stress_meet_e;

  typedef enum int {
    ListRmw,
    ListWbRequest,
    ListWbBeat,
    ListWrite
  } stress_list_e;

  class stress_snoop_rec;
    longint unsigned arrive;
    line_addr_t line;
    l2_snp_op_e op;
    bit held;
    bit answered;
    longint unsigned answer;
    bit with_data;
    bit merging;  // an E line under a store of this cache, which counts as dirty
    bit data_seen;
    longint unsigned data_start;
    int unsigned took;
    snoop_class_e kind;
    int unsigned queued;  // other snoops open at the transfer
    int unsigned recent;  // other snoops transferred in the cycles just before
    stress_snoop_rec ahead[$];  // up to three snoops transferred in the cycles just before, one a cycle
    bit meets[MeetCount];
  endclass

  class stress_lr_hold;
    line_addr_t line;
    longint unsigned start;
    longint unsigned last;  // last cycle the hold can run
  endclass

  // ---------------------------------------------------------------------------
  // METER
  // ---------------------------------------------------------------------------
  class mkl1_snoop_stress_meter extends mkl1_observer;
    int unsigned errors;
    bit closed;
    int unsigned sets = MaxSets;
    string build_name;
    int unsigned seed;

    stress_snoop_rec open[line_addr_t];
    stress_snoop_rec settled[$];
    longint unsigned transfers[$];  // cycles of every snoop transfer
    stress_snoop_rec run[$];  // the last snoops transferred on consecutive cycles
    bit need_dirty_run;
    int unsigned details[3];

    // port history
    longint unsigned last_ack[line_addr_t];
    mesi_e granted[line_addr_t];
    longint unsigned grant_cycle[line_addr_t];
    longint unsigned store_done[line_addr_t];
    bit here[line_addr_t];  // held by this cache as far as the links show
    bit dirty[line_addr_t];  // likely dirty here as far as the ports show, to choose recalls
    stress_lr_hold lr_open[MaxThreads];
    stress_lr_hold lr_closed[$];
    line_addr_t rmw_lines[$];  // AMOs and SCs completed, by acceptance
    longint unsigned rmw_cycles[$];
    line_addr_t write_lines[$];  // stores, AMOs and SCs completed, by completion
    longint unsigned write_cycles[$];
    longint unsigned wb_requests[$];  // WriteBack and WriteClean requests
    line_addr_t wb_lines[$];
    longint unsigned wb_done[$];  // cycle of the request's last beat, 0 until then
    int unsigned wb_oldest;  // first write-back whose data has not all gone
    longint unsigned wb_beats[$];  // first beats of write-back data

    function void fail(string message);
      errors++;
      $error("snoop-latency: %s", message);
    endfunction

    virtual function int unsigned error_count();
      return errors;
    endfunction

    virtual function void start(mkl1_tb_config settings);
      sets = settings.sets;
    endfunction

    virtual function void reset(longint unsigned cycle, bit asserted);
      open.delete();
      dirty.delete();
    endfunction

    function int unsigned set_of(line_addr_t line);
      return int'(line % line_addr_t'(sets));
    endfunction

    function bit lr_held(line_addr_t line, longint unsigned arrive);
      foreach (lr_open[t])
        if (lr_open[t] != null && lr_open[t].line == line && lr_open[t].start <= arrive + StressLrLead &&
            arrive <= lr_open[t].last + StressLrMargin)
          return 1'b1;
      for (int i = lr_closed.size() - 1; i >= 0 && lr_closed[i].start + StressListSlack >= arrive; i--)
        if (lr_closed[i].line == line && lr_closed[i].start <= arrive + StressLrLead &&
            arrive <= lr_closed[i].last + StressLrMargin)
          return 1'b1;
      return 1'b0;
    endfunction

    // A line chosen for a dirty burst is one that no hold can keep, so that
    // its snoop is held to the dirty bound.
    function bit held_at(line_addr_t line, longint unsigned cycle);
      return (last_ack.exists(line) && cycle - last_ack[line] <= mkl1_perf_pkg::HeldWindow) || lr_held(line, cycle);
    endfunction

    function void close_lr(int unsigned thread, longint unsigned cycle);
      if (lr_open[thread] == null) return;
      if (cycle < lr_open[thread].last) lr_open[thread].last = cycle;
      lr_closed.push_back(lr_open[thread]);
      lr_open[thread] = null;
    endfunction

    // An E line whose store of this cache completed since its grant and by
    // the snoop may still be merging (Marikina-L1D interface, The home's
    // obligations).
    function bit merging_store(line_addr_t line, longint unsigned arrive);
      if (!granted.exists(line) || granted[line] != MesiE || !store_done.exists(line)) return 1'b0;
      return store_done[line] >= grant_cycle[line] && store_done[line] <= arrive;
    endfunction

    function void settle(stress_snoop_rec rec);
      if (!rec.answered || (rec.with_data && !rec.data_seen)) return;
      open.delete(rec.line);
      rec.took = int'((rec.with_data ? rec.data_start : rec.answer) - rec.arrive);
      rec.held = (last_ack.exists(rec.line) && rec.arrive - last_ack[rec.line] <= mkl1_perf_pkg::HeldWindow) ||
          lr_held(rec.line, rec.arrive);
      if (rec.held) rec.kind = ClassHeld;
      else if (rec.with_data || rec.merging) rec.kind = ClassDirty;
      else rec.kind = ClassClean;
      settled.push_back(rec);
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      line_addr_t line = line_of(op.addr);
      if (outcome != OutComplete) return;
      case (op.op)
        OpLr: begin
          close_lr(op.thread, cycle);
          if (!op.error) begin
            stress_lr_hold hold = new();
            hold.line = line;
            hold.start = cycle;
            hold.last = cycle + HoldCycles;
            lr_open[op.thread] = hold;
          end
        end
        OpSc, OpAmo: begin
          if (op.op == OpSc) close_lr(op.thread, cycle);
          if (here.exists(line) && here[line] && !op.error && (op.op == OpAmo || op.result == '0)) dirty[line] = 1'b1;
          rmw_lines.push_back(line);
          rmw_cycles.push_back(op.accept_cycle);
          write_lines.push_back(line);
          write_cycles.push_back(cycle);
        end
        OpStore: begin
          store_done[line] = cycle;
          if (here.exists(line) && here[line]) dirty[line] = 1'b1;
          write_lines.push_back(line);
          write_cycles.push_back(cycle);
        end
        default: ;
      endcase
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      stress_snoop_rec rec;
      case (msg.link)
        LinkReq: begin
          if (msg.req.op inside {ReqWriteBack, ReqWriteClean}) begin
            wb_requests.push_back(msg.cycle);
            wb_lines.push_back(msg.line);
            wb_done.push_back(0);
            dirty[msg.line] = 1'b0;
          end
          if (msg.req.op == ReqWriteBack) here[msg.line] = 1'b0;
        end
        LinkL2Rsp: begin
          if (msg.l2_rsp.op == RspComp) begin
            granted[msg.line] = MesiM;
            grant_cycle[msg.line] = msg.cycle;
            here[msg.line] = 1'b1;
            dirty[msg.line] = 1'b1;
          end
        end
        LinkL2Dat: begin
          if (msg.l2_dat.beat == 1'b1) begin
            granted[msg.line] = msg.l2_dat.grant;
            grant_cycle[msg.line] = msg.cycle;
            here[msg.line] = 1'b1;
            dirty[msg.line] = msg.l2_dat.grant == MesiM;
          end
        end
        LinkL1Rsp: begin
          if (msg.l1_rsp.op == L1RspCompAck) begin
            last_ack[msg.line] = msg.cycle;
          end else begin
            if (msg.l1_rsp.final_state == MesiI) here[msg.line] = 1'b0;
            dirty[msg.line] = 1'b0;
            if (open.exists(msg.line) && !open[msg.line].answered) begin
              rec = open[msg.line];
              rec.answered = 1'b1;
              rec.answer = msg.cycle;
              rec.with_data = msg.l1_rsp.data_follows;
              rec.merging = !rec.with_data && merging_store(msg.line, rec.arrive);
              settle(rec);
            end
          end
        end
        LinkL1Dat: begin
          if (msg.l1_dat.beat == 1'b0 && msg.l1_dat.op == L1DatWrite) wb_beats.push_back(msg.cycle);
          if (msg.l1_dat.beat == 1'b1 && msg.l1_dat.op == L1DatWrite) begin
            int unsigned k = wb_oldest;
            while (k < wb_lines.size() && (wb_lines[k] != msg.line || wb_done[k] != 0)) k++;
            if (k < wb_lines.size()) wb_done[k] = msg.cycle;
            while (wb_oldest < wb_done.size() && wb_done[wb_oldest] != 0) wb_oldest++;
          end
          if (msg.l1_dat.op == L1DatSnoop && msg.l1_dat.beat == 1'b0 && open.exists(msg.line) &&
              !open[msg.line].data_seen) begin
            rec = open[msg.line];
            rec.data_seen = 1'b1;
            rec.data_start = msg.cycle;
            settle(rec);
          end
        end
        LinkSnp: begin
          if (closed) return;
          rec = new();
          rec.arrive = msg.cycle;
          rec.line = msg.line;
          rec.op = msg.snp.op;
          rec.queued = open.num();
          foreach (transfers[i]) if (transfers[i] + StressBurstSpan > msg.cycle) rec.recent++;
          while (transfers.size() > 0 && transfers[0] + StressBurstSpan <= msg.cycle) void'(transfers.pop_front());
          transfers.push_back(msg.cycle);
          if (run.size() == 0 || run[$].arrive + 1 != msg.cycle) run.delete();
          rec.ahead = run;
          run.push_back(rec);
          if (run.size() > 3) void'(run.pop_front());
          open[msg.line] = rec;
        end
        default: ;
      endcase
    endfunction

    // STRESS CONDITIONS
    // The event lists are appended in time order, the AMO and SC list by
    // acceptance at completion, a few cycles out of order at most, so each
    // search starts StressListSlack cycles early and stops as late.
    function longint unsigned list_cycle(stress_list_e list, int unsigned index);
      case (list)
        ListRmw: return rmw_cycles[index];
        ListWbRequest: return wb_requests[index];
        ListWbBeat: return wb_beats[index];
        default: return write_cycles[index];
      endcase
    endfunction

    function int unsigned list_size(stress_list_e list);
      case (list)
        ListRmw: return rmw_cycles.size();
        ListWbRequest: return wb_requests.size();
        ListWbBeat: return wb_beats.size();
        default: return write_cycles.size();
      endcase
    endfunction

    function int unsigned first_from(stress_list_e list, longint unsigned at);
      int unsigned low = 0;
      int unsigned high = list_size(list);
      while (low < high) begin
        int unsigned middle = (low + high) >> 1;
        if (list_cycle(list, middle) < at) low = middle + 1;
        else high = middle;
      end
      return low;
    endfunction

    function longint unsigned earlier(longint unsigned cycle, int unsigned span);
      return cycle > span ? cycle - span : 0;
    endfunction

    function void mark(stress_snoop_rec rec, int unsigned index);
      longint unsigned done = rec.with_data ? rec.data_start : rec.answer;
      longint unsigned stop = rec.arrive + mkl1_perf_pkg::LockAmoAfter + StressListSlack;
      for (int unsigned k = first_from(ListRmw, earlier(rec.arrive, mkl1_perf_pkg::LockAmoBefore + StressListSlack));
           k < rmw_cycles.size() && rmw_cycles[k] <= stop; k++)
        if (set_of(rmw_lines[k]) == set_of(rec.line) && rmw_cycles[k] + mkl1_perf_pkg::LockAmoBefore >= rec.arrive &&
            rmw_cycles[k] <= rec.arrive + mkl1_perf_pkg::LockAmoAfter)
          rec.meets[MeetAmoSc] = 1'b1;
      for (int unsigned k = first_from(ListWbRequest, earlier(rec.arrive, StressListSlack));
           k < wb_requests.size() && wb_requests[k] <= rec.answer; k++) begin
        if (wb_requests[k] >= rec.arrive) rec.meets[MeetWbBeside] = 1'b1;
        if (wb_done[k] == 0 || wb_done[k] > rec.answer) rec.meets[MeetWbOwed] = 1'b1;
      end
      if (rec.with_data)
        for (int unsigned k = first_from(ListWbBeat, rec.answer); k < wb_beats.size() && wb_beats[k] < rec.data_start; k++)
          rec.meets[MeetWbAhead] = 1'b1;
      rec.meets[MeetQueued] = rec.queued != 0;
      rec.meets[MeetBurst] = rec.recent + 1 >= StressBurstSize;
      rec.meets[MeetDirtyRun] = rec.with_data && rec.ahead.size() >= StressDirtyAhead;
      foreach (rec.ahead[k])
        if (k + StressDirtyAhead >= rec.ahead.size() && !rec.ahead[k].with_data) rec.meets[MeetDirtyRun] = 1'b0;
      if (!rec.held) return;
      for (int unsigned k = first_from(ListWrite, rec.arrive); k < write_cycles.size() && write_cycles[k] <= done; k++)
        if (write_lines[k] == rec.line) rec.meets[MeetHeldWrite] = 1'b1;
      // Only snoops within StressListSlack entries in settling order are
      // compared. Here a snoop is transferred every few cycles and settles
      // within about 30, so that takes in every snoop that overlaps.
      for (int k = int'(index) - int'(StressListSlack); k <= int'(index) + int'(StressListSlack); k++) begin
        stress_snoop_rec other;
        if (k < 0 || k >= settled.size() || k == int'(index)) continue;
        other = settled[k];
        if (other.held && set_of(other.line) == set_of(rec.line) && other.arrive <= done &&
            (other.with_data ? other.data_start : other.answer) >= rec.arrive)
          rec.meets[MeetHeldTogether] = 1'b1;
      end
    endfunction

    function string meet_name(stress_meet_e meet);
      case (meet)
        MeetAmoSc: return "an AMO or SC of its set taken near the transfer";
        MeetWbBeside: return "a write-back request between the transfer and the SnpResp";
        MeetWbOwed: return "write-back data owed at the SnpResp";
        MeetWbAhead: return "write-back data ahead of its data";
        MeetQueued: return "queued behind another snoop";
        MeetBurst: return $sformatf("in a burst of %0d or more within three cycles", StressBurstSize);
        MeetHeldWrite: return "held, with a write of its line done under the hold";
        MeetHeldTogether: return "held, beside another held snoop of its set";
        MeetDirtyRun: return $sformatf("dirty, behind %0d dirty snoops transferred one a cycle", StressDirtyAhead);
        default: return "none";
      endcase
    endfunction

    function string class_name(snoop_class_e kind);
      case (kind)
        ClassClean: return "clean or absent";
        ClassDirty: return "dirty";
        default: return "held";
      endcase
    endfunction

    function int unsigned limit_of(snoop_class_e kind);
      case (kind)
        ClassClean: return mkl1_perf_pkg::SnoopCleanLimit;
        ClassDirty: return mkl1_perf_pkg::SnoopDirtyLimit;
        default: return mkl1_perf_pkg::SnoopHeldLimit;
      endcase
    endfunction

    function string meets_image(stress_snoop_rec rec);
      string text = "";
      for (int m = 0; m < MeetCount; m++) begin
        if (!rec.meets[m]) continue;
        if (text.len() != 0) text = {text, "; "};
        text = {text, meet_name(stress_meet_e'(m))};
      end
      if (text.len() == 0) text = "no stress condition";
      return text;
    endfunction

    function string data_image(stress_snoop_rec rec);
      string text = ", no data";
      if (rec.with_data) text = $sformatf(", first data beat at %0d", rec.data_start);
      return text;
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      int unsigned count[3], worst[3], over[3];
      int unsigned meet_count[MeetCount];
      int unsigned meet_worst[MeetCount][3];
      int unsigned meet_over[MeetCount];
      string label = $sformatf("snoop_stress seed %0d, %s build", seed, build_name);
      string line;

      foreach (settled[i]) begin
        stress_snoop_rec rec = settled[i];
        int unsigned kind = int'(rec.kind);
        bit late = rec.took > limit_of(rec.kind);
        mark(rec, i);
        count[kind]++;
        if (rec.took > worst[kind]) worst[kind] = rec.took;
        if (late) over[kind]++;
        for (int m = 0; m < MeetCount; m++) begin
          if (!rec.meets[m]) continue;
          meet_count[m]++;
          if (rec.took > meet_worst[m][kind]) meet_worst[m][kind] = rec.took;
          if (late) meet_over[m]++;
        end
        if (late && details[kind] < StressDetailLimit) begin
          details[kind]++;
          $display("snoop-latency: over the bound: %s of %s line %011h (set %0d) transferred at cycle %0d, SnpResp at %0d%s, took %0d cycles (limit %0d); met: %s",
                   rec.op.name(), class_name(rec.kind), rec.line, set_of(rec.line), rec.arrive, rec.answer,
                   data_image(rec),
                   rec.took, limit_of(rec.kind), meets_image(rec));
        end
      end

      $display("snoop-latency: %s: clean or absent %0d snoops, worst %0d cycles (limit %0d), %0d over; dirty %0d, worst %0d (limit %0d), %0d over; held %0d, worst %0d (limit %0d), %0d over",
               label, count[ClassClean], worst[ClassClean], mkl1_perf_pkg::SnoopCleanLimit, over[ClassClean], count[ClassDirty],
               worst[ClassDirty], mkl1_perf_pkg::SnoopDirtyLimit, over[ClassDirty], count[ClassHeld], worst[ClassHeld],
               mkl1_perf_pkg::SnoopHeldLimit, over[ClassHeld]);
      line = "";
      for (int m = 0; m < MeetCount; m++) begin
        if (m != 0) line = {line, "; "};
        line = {line, $sformatf("%s %0d (worst clean %0d, dirty %0d, held %0d; %0d over)",
                                                     meet_name(stress_meet_e'(m)), meet_count[m], meet_worst[m][0],
                                                     meet_worst[m][1], meet_worst[m][2], meet_over[m])};
      end
      $display("snoop-latency: %s: snoops that met %s", label, line);

      for (int k = 0; k < 3; k++) begin
        if (over[k] != 0)
          fail($sformatf("%0d snoops to %s lines over %0d cycles, worst %0d", over[k],
                         class_name(snoop_class_e'(k)), limit_of(snoop_class_e'(k)), worst[k]));
        if (count[k] < StressClassSamples)
          fail($sformatf("only %0d snoops to %s lines measured (at least %0d needed)", count[k],
                         class_name(snoop_class_e'(k)), StressClassSamples));
      end
      for (int m = 0; m < MeetCount; m++)
        if (meet_count[m] == 0 && m != MeetWbAhead && (m != MeetDirtyRun || need_dirty_run)) fail($sformatf("no snoop met the stress condition: %s", meet_name(stress_meet_e'(m))));
      if (open.num() != 0) fail($sformatf("%0d snoops never answered", open.num()));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PROGRAM
  // ---------------------------------------------------------------------------
  // Eight threads load, store (half of them bytes and half-words), run AMOs,
  // LR/SC pairs and lone SCs, CBO.CLEAN, CBO.INVAL and FENCE over eleven
  // lines in each of four sets. The peer reads, writes and evicts the same
  // lines, and snoops lines just filled or reserved here, and the home
  // recalls up to four lines of one set at once.
  class mkl1_snoop_stress_program extends mkl1_program;
    mkl1_snoop_stress_meter meter;
    mkl1_rng rng;
    int unsigned threads;
    int unsigned sets;
    int unsigned ops = 3000;  // +ops, a thread
    int unsigned peer_gap = 8;  // +peer_gap, mean cycles between peer operations
    int unsigned burst_gap = 40;  // +burst_gap, mean cycles between home recalls
    int unsigned burst_max = StressBurstMax;  // +burst_max, lines a recall takes at most
    bit dirty_bursts;  // +dirty_bursts, recalls take dirty lines of any hot set
    int unsigned hot_set[StressHotSets];

    int unsigned left[MaxThreads];
    mkl1_core_op lr_pending[MaxThreads];
    bit finished;
    longint unsigned next_peer;
    longint unsigned next_burst;
    line_addr_t recent_fills[$];
    line_addr_t recent_lrs[$];

    function new();
      meter = new();
    endfunction

    virtual function void setup(mkl1_tb_config settings);
      threads = settings.threads;
      sets = settings.sets;
      plusarg_uint("ops", ops);
      plusarg_uint("peer_gap", peer_gap);
      plusarg_uint("burst_gap", burst_gap);
      plusarg_uint("burst_max", burst_max);
      dirty_bursts = $test$plusargs("dirty_bursts");
      rng = new(settings.seed + 41);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.poison_pct = 0;
      settings.peer_pct = 0;
      settings.issue_pct = 100;
      // The home gives the most credits the interface allows on the links
      // toward it, so that only the snoop credits pace a dirty burst.
      if (dirty_bursts) begin
        settings.req_credits = 31;
        settings.l1_rsp_credits = 31;
        settings.l1_dat_credits = 31;
      end
      meter.need_dirty_run = dirty_bursts;
      for (int k = 0; k < StressHotSets; k++) hot_set[k] = (5 + 17 * k) % sets;
      for (int t = 0; t < MaxThreads; t++) left[t] = t < threads ? ops : 0;
      meter.seed = settings.seed;
      if (settings.secded && settings.partition && settings.counters && settings.prefetch) meter.build_name = "full";
      else if (!settings.secded && !settings.partition && !settings.counters && !settings.prefetch)
        meter.build_name = "minimal";
      else meter.build_name = "other";
      mkl1_test_registry::add_observer(meter);
    endfunction

    function line_addr_t hot_line(int unsigned set_index, int unsigned tag);
      return line_addr_t'((tag + 'h300) * sets + hot_set[set_index]);
    endfunction

    function line_addr_t any_hot_line();
      return hot_line(rng.below(StressHotSets), rng.below(StressLinesPerSet));
    endfunction

    function paddr_t sized_addr(line_addr_t line, size_e size);
      paddr_t addr = line_base(line) + paddr_t'(8 * rng.below(WordsPerLine));
      case (size)
        SizeByte: addr += paddr_t'(rng.below(8));
        SizeHalf: addr += paddr_t'(2 * rng.below(4));
        SizeWord: addr += paddr_t'(4 * rng.below(2));
        default: ;
      endcase
      return addr;
    endfunction

    function word_t masked(word_t data, byte_mask_t mask);
      for (int b = 0; b < WordBytes; b++) if (!mask[b]) data[b*8+:8] = 8'h00;
      return data;
    endfunction

    function mkl1_core_op store(int unsigned thread, line_addr_t line, size_e size);
      mkl1_core_op op = new(thread, OpStore, sized_addr(line, size), size);
      op.data = masked(word_t'(rng.next()), op.mask);
      return op;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      line_addr_t line;
      size_e size;
      int unsigned pick;
      if (left[thread] == 0) return null;
      left[thread]--;

      // SC of an LR pair, now or after one other request
      if (lr_pending[thread] != null && rng.below(5) != 0) begin
        op = new(thread, OpSc, lr_pending[thread].addr, lr_pending[thread].size, word_t'(rng.next()));
        lr_pending[thread] = null;
        return op;
      end

      line = any_hot_line();
      pick = rng.below(100);
      if (pick < 28) begin
        size = size_e'(rng.below(4));
        op = new(thread, OpLoad, sized_addr(line, size), size, '0, rng.below(2) == 0);
      end else if (pick < 42) begin
        op = store(thread, line, rng.below(2) == 0 ? SizeByte : SizeHalf);
      end else if (pick < 52) begin
        op = store(thread, line, rng.below(2) == 0 ? SizeWord : SizeDouble);
      end else if (pick < 66) begin
        size = rng.below(2) == 0 ? SizeWord : SizeDouble;
        op = new(thread, OpAmo, sized_addr(line, size), size, word_t'(rng.next()), 1'b0, amo_e'(rng.below(9)));
      end else if (pick < 78) begin
        size = rng.below(2) == 0 ? SizeWord : SizeDouble;
        op = new(thread, OpLr, sized_addr(line, size), size, '0, 1'b1);
        lr_pending[thread] = op;
      end else if (pick < 82) begin
        size = rng.below(2) == 0 ? SizeWord : SizeDouble;
        op = new(thread, OpSc, sized_addr(line, size), size, word_t'(rng.next()));
      end else if (pick < 88) begin
        op = new(thread, OpCboClean, line_base(line));
      end else if (pick < 93) begin
        op = new(thread, OpCboInval, line_base(line));
      end else if (pick < 95) begin
        op = new(thread, OpFence);
      end else begin
        op = new(thread, OpLoad, sized_addr(line, SizeDouble), SizeDouble);
      end
      return op;
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (op.op == OpLr && !op.error && recent_lrs.size() < 4 && rng.below(3) == 0)
        recent_lrs.push_back(line_of(op.addr));
    endfunction

    virtual function bit done();
      for (int t = 0; t < threads; t++) if (left[t] != 0) return 1'b0;
      finished = 1'b1;
      meter.closed = 1'b1;
      return 1'b1;
    endfunction

    // PEER
    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      mkl1_peer_op op;
      line_addr_t line;
      int unsigned pick;
      if (finished) return null;
      // a line just filled or reserved here, snooped inside its hold
      if (recent_lrs.size() > 0 && rng.below(2) == 0) begin
        op = new(rng.below(2) == 0 ? PeerRead : PeerWrite, line_base(recent_lrs.pop_front()), word_t'(rng.next()));
        return op;
      end
      if (recent_fills.size() > 0 && rng.below(2) == 0) begin
        op = new(rng.below(2) == 0 ? PeerRead : PeerWrite, line_base(recent_fills.pop_front()), word_t'(rng.next()));
        return op;
      end
      if (cycle < next_peer) return null;
      next_peer = cycle + peer_gap / 2 + rng.below(peer_gap + 1);
      line = any_hot_line();
      pick = rng.below(100);
      op = new(pick < 40 ? PeerRead : (pick < 85 ? PeerWrite : PeerEvict),
               line_base(line) + paddr_t'(8 * rng.below(WordsPerLine)), word_t'(rng.next()),
               byte_mask_t'(rng.below(2) == 0 ? 8'hff : rng.below(256)));
      return op;
    endfunction

    // HOME RECALLS
    // Up to four lines of one hot set that this cache holds, snooped at once.
    // With +dirty_bursts, up to burst_max lines of any hot set that the
    // ports show as dirty, so the home sends them as fast as its snoop
    // credits allow.
    virtual function void home_snoops(longint unsigned cycle, ref line_addr_t lines[$], ref bit shared[$]);
      line_addr_t held[$];
      int unsigned set_index;
      if (finished || cycle < next_burst) return;
      next_burst = cycle + burst_gap / 2 + rng.below(burst_gap + 1);
      set_index = rng.below(StressHotSets);
      for (int tag = 0; tag < StressLinesPerSet; tag++) begin
        if (dirty_bursts) begin
          for (int k = 0; k < StressHotSets; k++) begin
            line_addr_t line = hot_line(k, tag);
            if (meter.dirty.exists(line) && meter.dirty[line] && !meter.held_at(line, cycle)) held.push_back(line);
          end
          continue;
        end
        if (meter.here.exists(hot_line(set_index, tag)) && meter.here[hot_line(set_index, tag)])
          held.push_back(hot_line(set_index, tag));
      end
      held.shuffle();
      for (int i = 0; i < held.size() && i < burst_max; i++) begin
        lines.push_back(held[i]);
        shared.push_back(rng.below(2) == 0);
      end
    endfunction

    // fills seen by the meter's CompAck are offered to the peer
    virtual function void cycle_tick(longint unsigned cycle);
      foreach (meter.last_ack[line])
        if (meter.last_ack[line] + 1 == cycle && recent_fills.size() < 4 && rng.below(4) == 0)
          recent_fills.push_back(line);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  class mkl1_snoop_stress_maker extends mkl1_program_maker;
    virtual function mkl1_program create(string name);
      mkl1_snoop_stress_program stress;
      if (name != "snoop_stress") return null;
      stress = new();
      return stress;
    endfunction
  endclass

  function automatic void register_tests();
    mkl1_snoop_stress_maker maker = new();
    mkl1_test_registry::add_test("snoop_stress", maker);
  endfunction

endpackage
