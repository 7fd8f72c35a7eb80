  // ---------------------------------------------------------------------------
  // STRIDE PREFETCHER TESTS
  // ---------------------------------------------------------------------------
  // Streams live in a region of their own, 1 MiB a thread, so no two threads
  // share a page and every line of a stream is new to the cache.
  localparam paddr_t PfRegion = 48'h0000_8000_0000;
  localparam paddr_t PfThreadSpan = 48'h0000_0010_0000;
  localparam int Strides[8] = '{1, 2, -1, 3, 5, -2, 4, -3};

  // Snoop limits of the interface for lines that carry no hold
  localparam int unsigned PfSnoopCleanLimit = 8;
  localparam int unsigned PfSnoopDirtyLimit = 12;

  // a string operand keeps a choice of literals from being padded to the longer one
  function automatic string either(bit pick_first, string first, string second);
    return pick_first ? first : second;
  endfunction

  function automatic bit listed_line(line_addr_t lines[$], line_addr_t line);
    foreach (lines[i]) if (lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  virtual class pf_test extends apb_test;
    mkl1_stride_stream streams[$];
    int unsigned region_next;
    bit exact_expected = 1'b1;  // every stream thread keeps an exact stream table
    thread_mask_t stream_threads = '0;
    thread_mask_t store_threads = '0;

    function mkl1_pf_monitor mon();
      return mkl1_pf_pkg::monitor;
    endfunction

    // A stream of length accesses in a region of its own. A falling stream
    // starts at the top of its region.
    function mkl1_stride_stream stream(int unsigned t, int stride, bit store, int unsigned length);
      paddr_t base = PfRegion + paddr_t'(region_next++) * PfThreadSpan;
      mkl1_stride_stream s;
      if (stride < 0) base += paddr_t'(longint'(length) * longint'(-stride) * LineBytes);
      s = new(t, base, stride, store, length);
      streams.push_back(s);
      stream_threads[t] = 1'b1;
      if (store) store_threads[t] = 1'b1;
      return s;
    endfunction

    // A store completes into its buffer at once, so a store stream that
    // runs at full rate keeps its miss queue full of ownership requests and
    // leaves no room for a prefetch. Its stores are therefore each followed
    // by pad hits on a line of the thread's own, unless pad is given.
    function void stream_into(mkl1_phase p, mkl1_stride_stream s, int pad = -1);
      mkl1_core_op op;
      paddr_t own = PfRegion + 48'h0800_0000 + paddr_t'(s.thread) * (4096 + LineBytes);
      if (s.thread >= threads) return;
      if (pad < 0) pad = s.store ? 3 : 0;
      forever begin
        op = s.take();
        if (op == null) break;
        p.ops[s.thread].push_back(op);
        p.total++;
        for (int k = 0; k < pad; k++) void'(load(p, s.thread, own + paddr_t'(8 * ((p.ops[s.thread].size() + k) % 8))));
      end
    endfunction

    // the stream whose region holds a line, or -1
    function int stream_of(line_addr_t line);
      paddr_t addr = mkl1_tb_pkg::line_base(line);
      longint unsigned index;
      if (addr < PfRegion) return -1;
      index = longint'((addr - PfRegion) / PfThreadSpan);
      if (index >= streams.size()) return -1;
      return int'(index);
    endfunction

    // REGISTERS
    task prefetch_on(thread_mask_t mask, int unsigned distance);
      reg_write(PrefetchCtrlAddr, {21'h0, 3'(distance - 1), mask});
    endtask

    task counters_start();
      if (!settings.counters) return;
      reg_write(CounterCtrlAddr, 32'h3);
      mon().clear_counts();
    endtask

    task read_pf_counters(output logic [31:0] values[5]);
      for (int n = 0; n < 5; n++) reg_read(CounterAddr + 12'(4 * (CountPfPass + n)), values[n]);
    endtask

    // Counters 57 to 61 against the monitor's counts since counters_start().
    // A pass whose miss the link shows as a demand's was joined before its
    // request went out, so it is also a late prefetch.
    function void check_pf_counters(logic [31:0] values[5]);
      mkl1_pf_monitor m = mon();
      longint unsigned passes = values[0];
      longint unsigned sent = values[1];
      longint unsigned dropped = values[2];
      longint unsigned used = values[3];
      longint unsigned joined = values[4];
      longint unsigned early = sent >= m.hw_requests ? sent - m.hw_requests : 0;
      longint unsigned unclear;
      // A request beside a store that may have waited for room is a prefetch
      // only if its pass is one of those that went out as a demand's
      unclear = m.unclear_requests - m.store_wait_unclear + (m.store_wait_unclear < early ? m.store_wait_unclear : early);
      $display("test: counters 57 to 61: %0d passes, %0d sent, %0d dropped, %0d useful, %0d late; at the ports %0d hardware prefetches, %0d of unclear cause (%0d taken as possible prefetches), %0d useful, %0d late, %0d with an unclear first use",
               passes, sent, dropped, used, joined, m.hw_requests, m.unclear_requests, unclear, m.useful, m.late, m.uncertain);
      if (passes != sent + dropped)
        test_error($sformatf("COUNTER[57] counts %0d passes, but %0d sent and %0d dropped", passes, sent, dropped));
      if (sent < m.hw_requests)
        test_error($sformatf("COUNTER[58] counts %0d passes that sent a miss, but the request link showed %0d hardware prefetches",
                             sent, m.hw_requests));
      if (joined + unclear < early + m.late)
        test_error($sformatf("COUNTER[61] counts %0d late prefetches, but %0d passes sent a miss that went out as a demand's (%0d of unclear cause) and %0d demand accesses joined a hardware prefetch at the ports",
                             joined, early, unclear, m.late));
      if (joined > early + m.late + m.uncertain)
        test_error($sformatf("COUNTER[61] counts %0d late prefetches, more than the %0d joined before their request and the %0d joined after it, with %0d unclear",
                             joined, early, m.late, m.uncertain));
      if (used < m.useful || used > m.useful + m.uncertain + unclear)
        test_error($sformatf("COUNTER[60] counts %0d useful prefetches, the ports showed %0d first hits on prefetched lines, with %0d unclear",
                             used, m.useful, m.uncertain + unclear));
    endfunction

    // CASE COUNTS
    function void need(string what, longint unsigned seen, longint unsigned least);
      $display("test: %s: %0d (at least %0d)", what, seen, least);
      if (seen < least) test_error($sformatf("%s: %0d, expected at least %0d, so the case was not reached", what, seen, least));
    endfunction

    // Every load stream prefetched, every stream thread was checked against
    // an exact table and kept it. A store stream may find no room in its
    // miss queue for a prefetch, so tests that need its prefetches count them.
    function void check_streams_exact();
      mkl1_pf_monitor m = mon();
      for (int t = 0; t < threads; t++) begin
        if (!stream_threads[t]) continue;
        if (m.hw_per_thread[t] == 0 && !store_threads[t])
          test_error($sformatf("thread %0d's load stream sent no hardware prefetch", t));
        if (exact_expected && m.exact_lost[t] != 0)
          test_error($sformatf("thread %0d had %0d accesses whose training the ports do not show, so its stream table was not checked exactly",
                               t, m.uncertain_events[t]));
      end
      if (exact_expected && m.loose_checked != 0)
        test_error($sformatf("%0d hardware prefetches were checked by page only", m.loose_checked));
    endfunction

    // Waits until no read of this cache is open, then a little longer
    task settle(int unsigned extra = 200);
      longint unsigned start = now();
      while (ports.open_read.num() != 0 && now() - start < 20000) bus.wait_cycles(8);
      bus.wait_cycles(extra);
    endtask
  endclass

  // Stride streams of loads (or stores) on every thread, with strides of
  // 1 to 5 lines both ways, crossing pages. Every hardware prefetch is
  // checked against the exact stream table of its thread, and the counters
  // against the ports.
  class pf_streams_test extends pf_test;
    bit stores;
    int unsigned length = 160;

    // A thread's stores are spread so that a round trip to the L2 fits
    // within the stores its prefetches run ahead, with the threads taking
    // turns at the core port. At distance 4 that is the usual three pad hits
    // a store, and at distance 1 more.
    virtual function void build();
      mkl1_phase p = phase(0);
      int unsigned distance = settings.pf_distance;
      int pad = -1;
      // the plusargs are applied after the build
      mkl1_tb_pkg::plusarg_uint("pf_distance", distance);
      if (stores) begin
        pad = int'(settings.l2_latency + 24) / int'(threads * distance);
        if (pad < 3) pad = 3;
      end
      for (int t = 0; t < threads; t++) stream_into(p, stream(t, Strides[t % 8], stores, length), pad);
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5];
      counters_start();
      prefetch_on(8'hff, settings.pf_distance);
      run_phases(1);
      settle();
      read_pf_counters(values);
      check_pf_counters(values);
      check_streams_exact();
      need("hardware prefetches", mon().hw_requests, threads * 8);
      for (int t = 0; t < threads; t++) need($sformatf("hardware prefetches of thread %0d", t), mon().hw_per_thread[t], 2);
      need("first hits on prefetched lines", mon().useful, threads * 4);
      mon().report("test");
    endtask
  endclass

  // The peer reads and writes lines that the streams have just prefetched
  // or are prefetching. Snoops to lines that only a prefetch brought in meet
  // no hold, so they are held to the limits for clean and dirty lines.
  class pf_snoop_watch extends mkl1_observer;
    pf_test owner;
    longint unsigned to_prefetched;
    longint unsigned to_in_flight;
    longint unsigned by_case[l2_snp_op_e][3];  // filled, waiting for CompData, CleanUnique waiting for Comp
    longint unsigned by_read[l2_req_op_e];  // waiting for CompData, by the prefetch's request
    bit gone[line_addr_t];  // taken by a SnpUnique or written back since its grant
    longint unsigned after_ack;
    longint unsigned unique_count;
    longint unsigned shared_count;
    longint unsigned open_arrive[line_addr_t];
    bit open_plain[line_addr_t];
    line_addr_t requested[$];  // lines this cache asked for lately
    int unsigned worst_clean;
    int unsigned worst_dirty;

    function new(pf_test owner);
      this.owner = owner;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      mkl1_pf_monitor m = mkl1_pf_pkg::monitor;
      pf_request r;
      case (msg.link)
        LinkReq: begin
          if (msg.req.op == ReqWriteBack) gone[msg.line] = 1'b1;
          if (!(msg.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})) return;
          gone.delete(msg.line);
          requested.push_back(msg.line);
          if (requested.size() > 24) void'(requested.pop_front());
        end
        LinkSnp: begin
          bit filled;
          if (!m.latest.exists(msg.line) || !m.latest[msg.line].hw) return;
          r = m.latest[msg.line];
          // the monitor may already have marked the line removed by this snoop
          filled = r.granted && !gone.exists(msg.line);
          if (msg.snp.op == SnpUnique) begin
            unique_count++;
            gone[msg.line] = 1'b1;
          end else begin
            shared_count++;
          end
          if (!r.granted) to_in_flight++;
          else if (filled) to_prefetched++;
          if (filled) by_case[msg.snp.op][0]++;
          else if (!r.granted) by_case[msg.snp.op][r.op == ReqCleanUnique ? 2 : 1]++;
          if (!r.granted && r.op != ReqCleanUnique) by_read[r.op]++;
          if (r.acked && msg.cycle <= r.ack_cycle + 4) after_ack++;
          open_arrive[msg.line] = msg.cycle;
          // a line that only a prefetch filled carries no hold
          open_plain[msg.line] = r.fate inside {FateOpen, FateUseful, FateMissed};
        end
        LinkL1Rsp: begin
          longint unsigned took;
          if (msg.l1_rsp.op != L1RspSnpResp || !open_arrive.exists(msg.line)) return;
          took = msg.cycle - open_arrive[msg.line];
          if (!msg.l1_rsp.data_follows) begin
            if (took > worst_clean) worst_clean = int'(took);
            if (open_plain[msg.line] && took > PfSnoopCleanLimit)
              mkl1_tb_pkg::mkl1_tb_log::error("test", $sformatf(
                  "snoop to line %011h, which only a prefetch filled, answered after %0d cycles (limit %0d)", msg.line, took,
                  PfSnoopCleanLimit));
            open_arrive.delete(msg.line);
          end
        end
        LinkL1Dat: begin
          longint unsigned took;
          if (msg.l1_dat.op != L1DatSnoop || msg.l1_dat.beat || !open_arrive.exists(msg.line)) return;
          took = msg.cycle - open_arrive[msg.line];
          if (took > worst_dirty) worst_dirty = int'(took);
          if (open_plain[msg.line] && took > PfSnoopDirtyLimit)
            mkl1_tb_pkg::mkl1_tb_log::error("test", $sformatf(
                "snoop data of line %011h, which only a prefetch filled, started after %0d cycles (limit %0d)", msg.line, took,
                PfSnoopDirtyLimit));
          open_arrive.delete(msg.line);
        end
        default: ;
      endcase
    endfunction
  endclass

  // A second part makes a store stream meet lines this cache holds shared:
  // the peer reads them first, another thread loads them, and the stream's
  // prefetches send CleanUnique, which the peer's writes then overtake.
  // Throughout, the home orders a peer read or write ahead of some of the
  // hardware prefetches that reach it, and snoops this cache for it while
  // the prefetch waits for its answer.
  //
  // pf_snoop snoops this cache for such a peer request even when the home's
  // directory holds no copy here. pf_snoop_exact runs with a home that
  // snoops only as its directory asks. Before the prefetcher is turned on,
  // other threads load the lines that each stream will prefetch and
  // invalidate them with a CBO. Clean evictions are silent, so the directory
  // still records an S or E copy here when the stream's prefetch of the
  // line reaches the home behind the peer's request.
  class pf_snoop_test extends pf_test;
    int unsigned ahead_pct = 40;  // hardware prefetches that get a peer request beside them
    bit [1:0] beside_turn;  // read or write, ahead or behind
    int unsigned beside_offered;
    int unsigned cleanunique_seen;
    pf_snoop_watch watch;
    int unsigned length = 200;
    int unsigned shared_lines = 60;
    paddr_t region = PfRegion + 48'h0400_0000;
    int unsigned shared_next;  // the shared line the store stream writes next
    mkl1_tb_pkg::mkl1_rng rng;
    longint unsigned next_peer;
    int unsigned progress[MaxThreads];  // accesses of each thread's stream completed
    bit exact;  // the home snoops only as its directory asks
    int unsigned prep_lines = 40;  // lines of each stream loaded and invalidated first
    bit prepped[line_addr_t];
    bit prepped_turn;
    int unsigned stream_phase;
    int unsigned store_phase;

    // The home holds the snoop of a peer request for a while, so that a
    // CleanUnique of this cache can go out before the snoop arrives.
    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 40;
      settings.snoop_delay = 90;
      settings.home_exact = exact;
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    // Lines 4 on of each stream, the first it prefetches, are loaded by
    // the other threads in turn and then invalidated.
    function void prep_into(mkl1_phase prep);
      foreach (streams[k]) begin
        mkl1_stride_stream s = streams[k];
        for (int unsigned i = 4; i < 4 + prep_lines && i < s.length; i++) begin
          int unsigned other = (s.thread + 1 + i % (threads - 1)) % threads;
          void'(load(prep, other, s.line_address(i) + paddr_t'(8 * (i % WordsPerLine))));
          void'(add(prep, other, OpCboInval, s.line_address(i)));
          prepped[line_of(s.line_address(i))] = 1'b1;
        end
      end
    endfunction

    virtual function void build();
      mkl1_phase prep = exact ? phase(0) : null;
      mkl1_phase p = phase(exact ? 20 : 0);
      mkl1_phase peer_reads = phase(20);
      mkl1_phase loads = phase(20);
      mkl1_phase stores = phase(20);
      stream_phase = exact ? 1 : 0;
      store_phase = stream_phase + 3;
      if (exact) length = 120;
      rng = new(settings.seed + 101);
      for (int t = 0; t < threads; t++) stream_into(p, stream(t, Strides[t % 8], t % 2 == 1, length));
      if (exact) prep_into(prep);
      for (int l = 0; l < shared_lines; l++) begin
        peer_op(peer_reads, PeerRead, region + paddr_t'(l * LineBytes), 0);
        void'(load(loads, 1 % threads, region + paddr_t'(l * LineBytes + 8)));
      end
      // Each store waits out most of an ownership request's round trip
      // behind hits, so that the thread's miss queue keeps room for the
      // stream's prefetches.
      begin
        mkl1_stride_stream s = new(2 % threads, region, 1, 1'b1, shared_lines);
        stream_into(stores, s, int'(settings.l2_latency) / 2 + 10);
      end
      watch = new(this);
      mkl1_test_registry::add_observer(watch);
    endfunction

    virtual function void check(mkl1_core_op op);
      progress[op.thread]++;
      if (op.op == OpStore && op.addr >= region && op.addr < region + paddr_t'(shared_lines * LineBytes))
        shared_next = int'((op.addr - region) / LineBytes) + 1;
    endfunction

    // Aims at a line that a hardware prefetch has just asked for, or a few
    // strides ahead of a stream's present access.
    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      mkl1_stride_stream s;
      mkl1_peer_op op;
      mkl1_pf_monitor m = mon();
      int unsigned index;
      op = super.next_peer_op(cycle);
      if (op != null) return op;
      if (current >= phases.size() || current < stream_phase || !started || cycle < next_peer) return null;
      next_peer = cycle + 6 + rng.below(12);
      // the store stream on shared lines leaves the peer to its prefetches
      if (current == store_phase) return null;
      if (rng.below(2) == 0 && watch.requested.size() > 0) begin
        line_addr_t line = watch.requested[rng.below(watch.requested.size())];
        if (m.latest.exists(line) && m.latest[line].hw) begin
          op = new(rng.below(2) == 0 ? PeerRead : PeerWrite, mkl1_tb_pkg::line_base(line) + paddr_t'(8 * rng.below(WordsPerLine)),
                   unique_data(), '1);
          return op;
        end
      end
      s = streams[rng.below(streams.size())];
      index = progress[s.thread] + 1 + rng.below(2 * settings.pf_distance + 2);
      if (index >= s.length) return null;
      op = new(rng.below(2) == 0 ? PeerRead : PeerWrite, s.line_address(index) + paddr_t'(8 * rng.below(WordsPerLine)),
               unique_data(), '1);
      return op;
    endfunction

    // A peer read or write of the line, in turn, ahead of a hardware
    // prefetch, or behind it so that its snoop follows the CompAck. A
    // CleanUnique always gets a write ahead, since on a line held shared
    // only a write needs a transaction.
    virtual function mkl1_peer_op peer_at_request(l2_req_t req, longint unsigned cycle, output bit behind);
      mkl1_pf_monitor m = mon();
      mkl1_peer_op op;
      peer_kind_e kind;
      behind = 1'b0;
      if (current >= phases.size() || current < stream_phase || !started) return null;
      // The monitor may not have decided a CleanUnique yet. One beyond the
      // next store of the shared store stream can only be a prefetch.
      if (req.op == ReqCleanUnique && req.line > line_of(region) + line_addr_t'(shared_next) &&
          req.line < line_of(region) + line_addr_t'(shared_lines)) begin
        cleanunique_seen++;
        kind = PeerWrite;
        op = new(kind, mkl1_tb_pkg::line_base(req.line) + paddr_t'(8 * rng.below(WordsPerLine)), unique_data(), '1);
        beside_offered++;
        return op;
      end
      if (!m.latest.exists(req.line) || !m.latest[req.line].hw) return null;
      if (req.op == ReqCleanUnique) begin
        cleanunique_seen++;
        kind = PeerWrite;
      end else if (exact && prepped.exists(req.line)) begin
        // the directory still lists a copy here, so a request put ahead snoops
        kind = prepped_turn ? PeerWrite : PeerRead;
        prepped_turn = !prepped_turn;
      end else begin
        if (rng.below(100) >= ahead_pct) return null;
        kind = beside_turn[0] ? PeerWrite : PeerRead;
        behind = beside_turn[1];
        beside_turn++;
      end
      op = new(kind, mkl1_tb_pkg::line_base(req.line) + paddr_t'(8 * rng.below(WordsPerLine)), unique_data(), '1);
      beside_offered++;
      return op;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      if (exact) begin
        run_phases(1);
        settle();
      end
      prefetch_on(8'hff, settings.pf_distance);
      run_phases(phases.size());
      settle();
      $display("test: snoops to hardware-prefetched lines: %0d SnpShared, %0d SnpUnique; worst answer %0d cycles without data, %0d to the first data beat; %0d peer requests offered beside a prefetch, %0d hardware CleanUnique; home %s",
               watch.shared_count, watch.unique_count, watch.worst_clean, watch.worst_dirty, beside_offered, cleanunique_seen,
               either(exact, "snooping as its directory asks", "snooping for every peer request put ahead"));
      $display("test: snoops while a hardware prefetch waited for its CompData: %0d SnpShared, %0d SnpUnique; %0d to a ReadShared, %0d to a ReadUnique",
               watch.by_case[SnpShared][1], watch.by_case[SnpUnique][1], watch.by_read[ReqReadShared],
               watch.by_read[ReqReadUnique]);
      if (exact) begin
        need("snoops to lines whose hardware ReadShared waited for its CompData", watch.by_read[ReqReadShared], 1);
        need("snoops to lines whose hardware ReadUnique waited for its CompData", watch.by_read[ReqReadUnique], 1);
      end
      need("snoops to lines a hardware prefetch had filled", watch.to_prefetched, 20);
      need("snoops to lines whose hardware prefetch had no grant yet", watch.to_in_flight, 2);
      need("snoops to lines within four cycles of their hardware prefetch's CompAck", watch.after_ack, 1);
      need("SnpShared to hardware-prefetched lines", watch.shared_count, 5);
      need("SnpUnique to hardware-prefetched lines", watch.unique_count, 5);
      need("SnpShared to lines a hardware prefetch had filled", watch.by_case[SnpShared][0], 3);
      need("SnpUnique to lines a hardware prefetch had filled", watch.by_case[SnpUnique][0], 3);
      need("SnpShared to lines whose hardware prefetch waited for its CompData", watch.by_case[SnpShared][1], 2);
      need("SnpUnique to lines whose hardware prefetch waited for its CompData", watch.by_case[SnpUnique][1], 2);
      need("snoops to lines whose hardware prefetch's CleanUnique waited for its Comp",
           watch.by_case[SnpShared][2] + watch.by_case[SnpUnique][2], 2);
      mon().report("test");
    endtask
  endclass

  // A way disabled while prefetch fills are headed for it: threads 0 to 3
  // stream with only way 5 allowed and a slow L2. The disable is written
  // while hardware prefetches of theirs are open. It must finish, the lines
  // those prefetches brought in must leave the way, and the streams must go
  // on prefetching into the other ways (PF-2).
  class pf_way_disable_test extends pf_test;
    int unsigned target_way = 5;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 120;
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      for (int t = 0; t < threads; t++) stream_into(p, stream(t, Strides[t % 8], t % 2 == 1, t < 4 ? 240 : 120));
      void'(phase(0));  // reloads of the lines headed for the way, filled in by apb_program
    endfunction

    function void open_headed(ref line_addr_t headed[$]);
      mkl1_pf_monitor m = mon();
      headed.delete();
      foreach (m.latest[line]) begin
        pf_request r = m.latest[line];
        if (r.hw && !r.granted && r.owner >= 0 && r.owner < 4) headed.push_back(line);
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      logic [7:0] masks[MaxThreads];
      line_addr_t headed[$];
      longint unsigned written, done_at;
      longint unsigned after_before[MaxThreads];
      int unsigned after_disable = 0;
      if (!settings.partition) test_error("this test needs a build with partitioning");
      foreach (masks[t]) masks[t] = t < 4 ? 8'(1 << target_way) : ~8'(1 << target_way);
      set_masks(masks);
      prefetch_on(8'hff, settings.pf_distance);
      open_phases = 1;

      // wait for open hardware prefetches of the masked threads
      do begin
        apb.wait_cycles(1);
        open_headed(headed);
      end while (headed.size() < 3 && now() < 20000);
      reg_write(WayCmdAddr, 32'h100 | 32'(target_way));
      written = now();
      open_headed(headed);
      for (int t = 0; t < 4; t++) after_before[t] = mon().hw_per_thread[t];
      do reg_read(WayStatusAddr, status); while (status[0] && now() - written < 20000);
      done_at = now();
      $display("test: way %0d disable with %0d hardware prefetches headed for it finished %0d cycles after its command",
               target_way, headed.size(), done_at - written);
      need("hardware prefetches of the one-way threads open at the disable", headed.size(), 1);
      if (status[0]) test_error("the way disable did not finish");
      if (status[1] || !status[8+target_way]) test_error($sformatf("way disable ended with WAY_STATUS %08h", status));
      run_phases(1);
      for (int t = 0; t < 4; t++) after_disable += int'(mon().hw_per_thread[t] - after_before[t]);
      need("hardware prefetches of the one-way threads after the disable", after_disable, 4);

      // the lines those prefetches brought in have left the way
      foreach (headed[i]) void'(load(phases[1], i % threads, mkl1_tb_pkg::line_base(headed[i]) | 8));
      settle();
      run_phases(2);
      foreach (headed[i])
      if (ports.reads_of(headed[i], done_at) == 0 && ports.sent(ReqCleanUnique, headed[i], done_at) == 0)
        test_error($sformatf("line %011h, prefetched into way %0d, was loaded after the disable without a read, so it stayed in the way",
                             headed[i], target_way));
      expect_way_change(target_way, 1'b0);
      all_masks(8'hff);
      mon().report("test");
    endtask
  endclass

  // Store streams with two ways allowed to each thread, thread t in ways t
  // and t+1. Every line is then cleaned by set and way, and the WriteClean
  // that a dirty line sends tells its way. Lines that only a prefetch
  // brought in are in M and show up too.
  class pf_partition_test extends pf_test;
    virtual function void build();
      mkl1_phase p = phase(0);
      // one page a thread, so no thread has two lines in a set
      for (int t = 0; t < threads; t++) begin
        int stride = t % 3 == 0 ? 1 : (t % 3 == 1 ? 2 : -1);
        int unsigned length = stride == 2 ? 28 : 56;
        stream_into(p, stream(t, stride, 1'b1, length));
      end
      fence_all(p);
    endfunction

    function logic [7:0] mask_of(int unsigned t);
      return 8'(1 << t) | 8'(1 << ((t + 1) % ways));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [7:0] masks[MaxThreads];
      int unsigned checked = 0;
      int unsigned prefetched = 0;
      if (!settings.partition) test_error("this test needs a build with partitioning");
      foreach (masks[t]) masks[t] = mask_of(t);
      set_masks(masks);
      prefetch_on(8'hff, settings.pf_distance);
      run_phases(1);
      settle();
      for (int s = 0; s < sets; s++)
      for (int w = 0; w < ways; w++) begin
        int unsigned seen_before = ports.requests.size();
        maintain({13'h0, 3'(w), 2'b0, 6'(s), 6'b0, MaintClean});
        for (int i = seen_before; i < ports.requests.size(); i++) begin
          mkl1_link_msg msg = ports.requests[i];
          int k;
          logic [7:0] allowed;
          if (msg.req.op != ReqWriteClean) continue;
          k = stream_of(msg.line);
          if (k < 0) continue;
          checked++;
          if (mon().latest.exists(msg.line) && mon().latest[msg.line].hw) prefetched++;
          allowed = mask_of(streams[k].thread);
          if (!allowed[w])
            test_error($sformatf("line %011h of thread %0d (allowed ways %02h) was found in set %0d way %0d%s", msg.line,
                                 streams[k].thread, mask_of(streams[k].thread), s, w,
                                 either(mon().latest.exists(msg.line) && mon().latest[msg.line].hw, ", filled by a hardware prefetch", "")));
        end
      end
      need("stream lines found by set and way", checked, 100);
      need("of them filled by a hardware prefetch", prefetched, 40);
      all_masks(8'hff);
      mon().report("test");
    endtask
  endclass

  // Threads held through THREAD_PARK while their streams have prefetches
  // in flight. THREAD_QUIESCED may read one only after their last pass and
  // its miss are done, and no prefetch of theirs may follow until they are
  // released (PF-4). The monitor checks both at every read.
  class pf_quiesce_test extends pf_test;
    int unsigned rounds = 6;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 60;
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      for (int t = 0; t < threads; t++) stream_into(p, stream(t, Strides[t % 8], t % 3 == 2, 420));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      int unsigned in_flight_rounds = 0;
      prefetch_on(8'hff, settings.pf_distance);
      open_phases = 1;
      apb.wait_cycles(300);
      for (int r = 0; r < rounds; r++) begin
        thread_mask_t hold = 8'(8'h21 << (r % 3)) | 8'(1 << ((r + 3) % threads));
        longint unsigned written, quiesced;
        longint unsigned sent_before[MaxThreads];
        bit open_at_write = 1'b0;
        mkl1_pf_monitor m = mon();
        hold &= thread_mask_t'((1 << threads) - 1);
        foreach (m.latest[line]) begin
          pf_request q = m.latest[line];
          if (q.hw && !q.granted && q.owner >= 0 && hold[q.owner]) open_at_write = 1'b1;
        end
        for (int t = 0; t < threads; t++) sent_before[t] = mon().hw_per_thread[t];
        reg_write(ThreadParkAddr, 32'(hold));
        written = now();
        do reg_read(ThreadQuiescedAddr, status); while (status[7:0] != hold && now() - written < 5000);
        quiesced = now();
        if (status[7:0] != hold)
          test_error($sformatf("THREAD_QUIESCED reads %02h %0d cycles after holding %02h", status[7:0], quiesced - written, hold));
        for (int t = 0; t < threads; t++) begin
          if (!hold[t]) continue;
          ref_checker.all_visible(t, quiesced, "THREAD_QUIESCED");
          if (mon().hw_per_thread[t] != sent_before[t]) open_at_write = 1'b1;
        end
        if (open_at_write) in_flight_rounds++;
        $display("test: round %0d held %02h, quiesced %0d cycles after the write%s", r, hold, quiesced - written,
                 either(open_at_write, ", with a prefetch of a held thread in flight", ""));
        apb.wait_cycles(150);
        expect_reg(ThreadQuiescedAddr, 32'(hold), "THREAD_QUIESCED while held");
        reg_write(ThreadParkAddr, 32'h0);
        apb.wait_cycles(200 + 37 * r);
      end
      need("rounds that held a thread with a hardware prefetch in flight", in_flight_rounds, 2);
      need("reads of THREAD_QUIESCED checked against the prefetches", mon().quiesce_reads, rounds);
      run_phases(1);
      settle();
      check_streams_exact();
      mon().report("test");
    endtask
  endclass

  // Resets in mid-stream. PREFETCH_CTRL is read in the first cycle after
  // each reset, then turned on again. Until then no hardware prefetch may
  // go out, and the streams train from the start again. The monitor drops
  // its tables at the reset, as the block must.
  class pf_reset_test extends pf_test;
    virtual function void configure(mkl1_tb_config settings);
      if (settings.reset_cycles.size() == 0) begin
        settings.reset_cycles.push_back(2200);
        settings.reset_cycles.push_back(4700);
      end
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      for (int t = 0; t < threads; t++) stream_into(p, stream(t, Strides[t % 8], t % 2 == 1, 500));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] data;
      bit error;
      longint unsigned resets;
      longint unsigned marks[$];
      int unsigned seen = 0;
      prefetch_on(8'hff, settings.pf_distance);
      open_phases = 1;
      while (seen < settings.reset_cycles.size()) begin
        resets = ports.resets;
        marks.push_back(mon().hw_requests);
        while (ports.resets == resets) apb.wait_cycles(1);
        // the driver holds a request queued in reset until the release cycle
        if (ports.in_reset) apb.wait_cycles(1);
        bus.read(PrefetchCtrlAddr, data, error);
        if (error || data !== 32'h300)
          test_error($sformatf("PREFETCH_CTRL in the first cycle after a reset: %08h error %0d, expected 00000300", data, error));
        seen++;
        apb.wait_cycles(20 * seen);
        prefetch_on(8'hff, settings.pf_distance);
      end
      run_phases(1);
      settle();
      marks.push_back(mon().hw_requests);
      for (int i = 0; i + 1 < marks.size(); i++)
        need($sformatf("hardware prefetches before reset %0d, since the one before", i + 1), marks[i+1] - marks[i], 8);
      need("hardware prefetches waiting for their grant when a reset came", mon().killed_by_reset, 1);
      mon().report("test");
    endtask
  endclass

  // MSHRs full of prefetches: seven threads stream with distance 8 against
  // a slow L2, and their own loads and thread 7's loads and stores to lines
  // all over the cache are demand misses and ownership requests meanwhile.
  // Thread 7 may allocate in one way only, and a way disable runs. Every
  // parked demand must complete within its bound, the disable must end,
  // and a prefetch that was queued is never dropped, so each one's request
  // goes out (PF-2).
  class pf_mshrs_full_watch extends mkl1_observer;
    longint unsigned parked_at[int unsigned];
    longint unsigned worst;
    longint unsigned demands_while_full;
    int unsigned full_at = 6;  // hardware prefetches waiting
    int unsigned busy_at = 14;  // requests waiting, of every kind
    int unsigned bound;
    int unsigned lone[MaxThreads];

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      if (!(op.op inside {OpLoad, OpStore})) return;
      if (outcome == OutPark && !parked_at.exists(op.id)) parked_at[op.id] = cycle;
      if (outcome == OutComplete && parked_at.exists(op.id)) begin
        longint unsigned took = cycle - parked_at[op.id];
        parked_at.delete(op.id);
        if (took > worst) worst = took;
        if (took > bound)
          mkl1_tb_pkg::mkl1_tb_log::error("test", $sformatf("%s completed %0d cycles after its park, beyond %0d, with prefetches holding the MSHRs",
                                               op.image(), took, bound));
      end
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      mkl1_pf_monitor m = mkl1_pf_pkg::monitor;
      if (msg.link != LinkReq || !(msg.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})) return;
      if (m.latest.exists(msg.line) && !m.latest[msg.line].hw && !m.latest[msg.line].deciding &&
          m.outstanding(-1) >= full_at && m.waiting_requests() >= busy_at)
        demands_while_full++;
    endfunction
  endclass

  class pf_mshrs_full_test extends pf_test;
    pf_mshrs_full_watch watch;
    int unsigned latency = 200;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = latency;
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      for (int t = 0; t < 7 && t < threads; t++) stream_into(p, stream(t, Strides[t % 8], 1'b0, 200));
      for (int t = 7; t < threads; t++)
      for (int i = 0; i < 80; i++) begin
        paddr_t addr = word_address(9000 + t * 100 + i, (i * 11 + t) % sets, i % 8);
        if (i % 3 == 1) void'(store(p, t, addr));
        else void'(load(p, t, addr));
      end
      watch = new();
      // every MSHR turns over within one round trip, demand misses come
      // first in allocation, and at least three MSHRs are never held by
      // prefetches, so a demand waits at most a few round trips
      watch.bound = 4 * latency + 200;
      mkl1_test_registry::add_observer(watch);
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5];
      logic [31:0] status;
      longint unsigned written;
      if (!settings.partition) test_error("this test needs a build with partitioning");
      if (threads > 7) reg_write(PartMaskAddr + 12'(4 * 7), 32'h04);
      counters_start();
      prefetch_on(8'h7f, 8);
      open_phases = 1;
      apb.wait_cycles(600);
      reg_write(WayCmdAddr, 32'h100 | 32'd6);
      written = now();
      do reg_read(WayStatusAddr, status); while (status[0] && now() - written < 20000);
      if (status[0] || status[1]) test_error($sformatf("way 6 disable ended with WAY_STATUS %08h after %0d cycles", status, now() - written));
      else $display("test: way 6 disable finished %0d cycles after its command", now() - written);
      run_phases(1);
      settle(2 * latency);
      read_pf_counters(values);
      check_pf_counters(values);
      $display("test: worst demand %0d cycles from park to completion (bound %0d), peak %0d hardware prefetches waiting",
               watch.worst, watch.bound, mon().outstanding_peak);
      need("peak hardware prefetches waiting for their grant", mon().outstanding_peak, watch.full_at);
      need($sformatf("demand requests sent while %0d requests waited for their grant, %0d of them hardware prefetches",
                     watch.busy_at, watch.full_at), watch.demands_while_full, 5);
      need("prefetch passes dropped for want of MSHRs or room", values[2], 1);
      expect_way_change(6, 1'b0);
      all_masks(8'hff);
      mon().report("test");
    endtask
  endclass

  // One thread streams against a slow L2, so its loads catch up with its
  // prefetches and park. Its stream must go on sending prefetches while it
  // is parked (PF-3).
  class pf_parked_stream_test extends pf_test;
    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 80;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      stream_into(p, stream(0, 1, 1'b0, 200));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5];
      counters_start();
      prefetch_on(8'h01, settings.pf_distance);
      run_phases(1);
      settle();
      read_pf_counters(values);
      check_pf_counters(values);
      check_streams_exact();
      need("hardware prefetches of thread 0 sent while it was parked on a miss", mon().sent_while_parked[0], 20);
      mon().report("test");
    endtask
  endclass

  // Fills that no prefetch caused, an SC upgrade, a store's ownership, core
  // prefetches and a demand miss, then hits on their lines: the useful count
  // must not move (PF-5). Then a load stream whose first hits count, a load
  // of another thread on a prefetched line, and loads that join a prefetch
  // in flight, which count late and leave no useful hit behind.
  //
  // The stream's loads are paced so that each prefetch fill lands before its
  // demand, and the test requires 20 useful prefetches. That minimum is the
  // test's own reach requirement. The interface gives the timely share no
  // bound, and at full rate (pf_useful_count_full_rate) nearly every line is
  // joined late, so that run prints its useful count and requires none.
  class pf_useful_count_test extends pf_test;
    localparam int unsigned UsefulLeast = 20;
    bit paced = 1'b1;
    paddr_t sc_line, own_line, read_line, write_line, miss_line;
    mkl1_stride_stream feed;
    int unsigned joins_sent;
    int unsigned reads_sent;
    line_addr_t joined_lines[$];
    line_addr_t read_lines[$];
    bit joining;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = paced ? 30 : 50;
    endfunction

    // Hits on a line of the thread's own between the stream's loads. The
    // prefetch of a line goes out about when the stream is a distance
    // short of it, so the loads of that distance must outlast a round trip
    // to the L2 with the pipeline and the fill pass. We take twice that.
    function int pace_pad();
      int unsigned distance = settings.pf_distance;
      mkl1_tb_pkg::plusarg_uint("pf_distance", distance);
      return 2 * int'(settings.l2_latency + 24) / int'(distance);
    endfunction

    virtual function void build();
      mkl1_phase a = phase(0);
      mkl1_phase b = phase(20);
      mkl1_phase c = phase(40);
      mkl1_phase d = phase(20);
      sc_line = word_address(9500, 3);
      own_line = word_address(9501, 4);
      read_line = word_address(9502, 5);
      write_line = word_address(9503, 6);
      miss_line = word_address(9504, 7);

      // the peer holds the SC line, so the LR gets it shared
      peer_op(a, PeerRead, sc_line, 0);
      void'(add(b, 0, OpLr, sc_line));
      void'(add(b, 0, OpSc, sc_line));
      void'(store(b, 1, own_line));
      void'(add(b, 1, OpFence, '0));
      void'(add(b, 2, OpPrefetchR, read_line));
      void'(add(b, 2, OpPrefetchW, write_line));
      void'(load(b, 3, miss_line));
      for (int t = 0; t < 4 && t < threads; t++) begin
        void'(load(c, t, sc_line | 8));
        void'(load(c, t, own_line | 8));
        void'(load(c, t, read_line | 8));
        void'(load(c, t, write_line | 8));
        void'(load(c, t, miss_line | 8));
      end
      feed = stream(7 % threads, 1, 1'b0, 180);
      stream_into(d, feed, paced ? pace_pad() : -1);
    endfunction

    // Threads 5 and 6 chase the stream's prefetches: a load of a line whose
    // prefetch has no data yet, and a load of a line that a prefetch filled
    // and nothing has used. A store would not do for the join, because it
    // joins only with queue room that the ports do not show.
    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      mkl1_pf_monitor m = mon();
      if (!joining || !(thread inside {5, 6}) || thread >= threads) return super.next_op(thread, cycle);
      foreach (m.latest[line]) begin
        pf_request r = m.latest[line];
        if (!r.hw || r.owner != int'(feed.thread) || r.fate != FateOpen) continue;
        if (thread == 5 && !r.granted && joins_sent < 6 && !listed_line(joined_lines, line)) begin
          joined_lines.push_back(line);
          joins_sent++;
          op = new(thread, OpLoad, mkl1_tb_pkg::line_base(line) | 16, SizeDouble);
          return op;
        end
        if (thread == 6 && r.acked && cycle > r.ack_cycle + 4 && reads_sent < 6 && !listed_line(read_lines, line)) begin
          read_lines.push_back(line);
          reads_sent++;
          op = new(thread, OpLoad, mkl1_tb_pkg::line_base(line) | 24, SizeDouble);
          return op;
        end
      end
      return null;
    endfunction

    // the chasing threads' requests belong to no phase
    virtual function void completed(mkl1_core_op op);
      if (op.thread inside {5, 6}) return;
      super.completed(op);
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5];
      longint unsigned phase_b;
      if (!settings.counters) test_error("this test needs a build with counters");
      counters_start();
      prefetch_on(8'(1 << feed.thread), settings.pf_distance);
      phase_b = now();
      run_phases(3);
      settle();
      read_pf_counters(values);
      for (int n = 0; n < 5; n++)
      if (values[n] != 0)
        test_error($sformatf("COUNTER[%0d] reads %0d after fills that no hardware prefetch caused and hits on their lines",
                             CountPfPass + n, values[n]));
      need("CleanUnique of the SC's upgrade", ports.sent(ReqCleanUnique, line_of(sc_line), phase_b), 1);
      need("Comp responses", ports.comps, 1);
      need("ReadUnique of the store's ownership", ports.sent(ReqReadUnique, line_of(own_line), phase_b), 1);
      need("reads of the core prefetches", ports.reads_of(line_of(read_line), phase_b) + ports.reads_of(line_of(write_line), phase_b), 2);
      need("reads of the demand miss", ports.reads_of(line_of(miss_line), phase_b), 1);
      // the counters read zero, so the port counts start again with them
      mon().clear_counts();

      joining = 1'b1;
      run_phases(4);
      apb.wait_cycles(400);
      joining = 1'b0;
      settle();
      read_pf_counters(values);
      check_pf_counters(values);
      check_streams_exact();
      if (mon().uncertain != 0 || mon().unclear_requests != 0)
        test_error($sformatf("%0d first uses and %0d requests the ports leave unclear, so the useful count is not checked exactly",
                             mon().uncertain, mon().unclear_requests));
      need("loads of thread 5 that joined a prefetch in flight", joins_sent, 3);
      need("loads of thread 6 of prefetched lines", reads_sent, 3);
      need("late prefetches at the ports", mon().late, 3);
      if (paced) need("useful prefetches at the ports", mon().useful, UsefulLeast);
      else $display("test: useful prefetches at the ports: %0d, with %0d late, on the stream at full rate (no minimum)", mon().useful,
                    mon().late);
      mon().report("test");
    endtask
  endclass

  // The minimal build has no prefetcher: PREFETCH_CTRL reads zero after a
  // write, and stride streams of every thread send no hardware prefetch.
  class pf_minimal_test extends pf_test;
    virtual function void build();
      mkl1_phase p = phase(0);
      for (int t = 0; t < threads; t++) stream_into(p, stream(t, Strides[t % 8], t % 2 == 1, 100));
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] data;
      logic [31:0] build_value;
      if (settings.prefetch) test_error("this test is meant for a build without the prefetcher");
      reg_write(PrefetchCtrlAddr, 32'h7ff);
      reg_read(PrefetchCtrlAddr, data);
      if (data !== 32'h0) test_error($sformatf("PREFETCH_CTRL reads %08h after a write in a build without the prefetcher", data));
      reg_read(BuildAddr, build_value);
      if (build_value[3] !== 1'b0) test_error("BUILD bit 3 is set in a build without the prefetcher");
      run_phases(1);
      settle();
      need("demand requests of the streams", mon().requests, threads * 50);
      if (mon().hw_requests != 0) test_error($sformatf("%0d hardware prefetches in a build without the prefetcher", mon().hw_requests));
    endtask
  endclass

  // Random traffic of every kind on sixteen shared pages, so that
  // prefetches meet stores, atomics, CBOs, snoops and the peer. The random
  // accesses go mostly to the first four pages, which stay in the cache.
  // Odd threads walk short stride runs between random accesses. Even
  // threads are stream-shaped: long stride runs within one page across all
  // sixteen, which are twice the cache, so their lines mostly miss and
  // train, with few random accesses between runs.
  class pf_random_test extends pf_test;
    localparam int unsigned SharedLines = 16 * 64;
    localparam int unsigned HotLines = 4 * 64;
    int unsigned length = 300;
    int unsigned peer_share = 0;

    virtual function void configure(mkl1_tb_config settings);
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
      exact_expected = 1'b0;
    endfunction

    function paddr_t shared(int unsigned line, int unsigned word);
      return PfRegion + paddr_t'((line % SharedLines) * LineBytes + (word % 8) * WordBytes);
    endfunction

    // One stride run of up to run accesses that stays in one page
    function int unsigned stride_run(mkl1_phase p, int unsigned t, int unsigned run);
      int stride = Strides[$urandom_range(7, 0)];
      int unsigned page = $urandom_range(SharedLines / 64 - 1, 0);
      int unsigned start = $urandom_range(63, 0);
      bit is_store = $urandom_range(3, 0) == 0;
      int unsigned taken = 0;
      for (int i = 0; i < int'(run); i++) begin
        int offset = int'(start) + i * stride;
        if (offset < 0 || offset > 63) break;
        if (is_store) void'(store(p, t, shared(page * 64 + offset, i)));
        else void'(load(p, t, shared(page * 64 + offset, i)));
        taken++;
      end
      return taken;
    endfunction

    virtual function void build();
      mkl1_phase p = phase(0);
      paddr_t pool[$];
      for (int l = 0; l < HotLines; l += 5) pool.push_back(shared(l, l));
      for (int l = HotLines; l < SharedLines; l += 16) pool.push_back(shared(l, l));
      for (int t = 0; t < threads; t++) begin
        bit streaming = t % 2 == 0;
        int unsigned done_ops = 0;
        while (done_ops < length) begin
          done_ops += stride_run(p, t, streaming ? $urandom_range(24, 8) : $urandom_range(12, 4));
          for (int i = $urandom_range(streaming ? 2 : 6, 0); i > 0; i--) begin
            void'(random_access(p, t, pool, 1));
            done_ops++;
          end
        end
      end
      for (int i = 0; i < peer_share * length / 100; i++) begin
        int unsigned pick = $urandom_range(9, 0);
        int unsigned line = $urandom_range(3, 0) == 0 ? $urandom_range(SharedLines - 1, 0) : $urandom_range(HotLines - 1, 0);
        peer_op(p, pick < 4 ? PeerRead : (pick < 9 ? PeerWrite : PeerEvict), shared(line, i), $urandom_range(length * 6, 0));
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      counters_start();
      prefetch_on(8'hff, settings.pf_distance);
      run_phases(1);
      settle();
      need("hardware prefetches", mon().hw_requests, 20);
      mon().report("test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // PF-1: A STORE THAT JOINS A QUEUED PREFETCH
  // ---------------------------------------------------------------------------
  // Thread 0 stores to line B, so that it is dirty whatever the earlier
  // rounds' stores evicted, then writes B back with a CBO invalidate and at
  // once sends a PREFETCH.W of B, which waits in its miss queue for the
  // write-back's WbAck. Meanwhile the other threads send stores to new
  // lines, one a cycle, so ownership requests fill every MSHR and queue
  // behind them.
  // Thread 0's store to B then joins the queued prefetch, and its FENCE
  // waits for the store. A joined entry is allocated as an ownership
  // request, so its ReadUnique must go out soon after the WbAck. The
  // interface gives no figure for that; the test allows JoinBound cycles
  // from the store, several times what round robin allocation over eight
  // threads takes with this traffic, and keeps the other threads' stores
  // coming for Pressure cycles, well past it.
  //
  // Each round also checks the PREFETCH.W at the request link against
  // COUNTER[54]. One that the counter reports dropped sends no request for B
  // before the store is taken, and one that is kept sends a ReadUnique or
  // CleanUnique first. Since the store's own request cannot be told from a
  // joined one, pf_join_class_alone runs rounds without the store, FENCE and
  // load, so that nothing else asks for B.
  //
  // The CBO acts on B only after it completes, so a PREFETCH.W taken before
  // the CBO's WriteBack, with no FENCE between them, may still find B in M.
  // It then sends nothing and counts no drop. pf_join_class_alone adds
  // rounds with a FENCE between the CBO and the PREFETCH.W, and rounds whose
  // PREFETCH.W is taken after the WriteBack. Those find B evicting or absent,
  // so the PREFETCH.W is either dropped and sends nothing for B, or kept and
  // sends exactly one ReadUnique or CleanUnique and no ReadShared. Their
  // other threads start either with the CBO, to fill the MSHRs before the
  // PREFETCH.W, or 12 cycles after the PREFETCH.W is taken.
  //
  // Every PREFETCH.W that pf_join_class keeps is taken before the
  // WriteBack, so it may have found B present, and its store then missed
  // alone. pf_join_class_after_writeback takes the PREFETCH.W after the
  // WriteBack and the store StoreLead cycles later, while the kept
  // PREFETCH.W still waits for the WbAck, so that the store joins it.
  typedef enum int {
    JoinPlain,  // PREFETCH.W gap cycles after the CBO
    JoinFenced,  // FENCE gap cycles after the CBO, then the PREFETCH.W
    JoinAfterWriteBack  // PREFETCH.W gap cycles after the CBO's WriteBack
  } join_kind_e;

  class pf_join_round;
    int unsigned index;
    join_kind_e kind;
    int unsigned gap;
    int unsigned delay;  // cycles to the other threads' first stores
    bit delay_from_prefetch;  // delay counts from the PREFETCH.W, not the CBO
    paddr_t line_b;
    mkl1_core_op ops[$];
    int unsigned at[$];
    mkl1_core_op prefetch;
    int unsigned prefetch_index;
    longint unsigned wback;  // the CBO's WriteBack at the request link
  endclass

  class pf_join_class_test extends pf_test;
    localparam int unsigned Pressure = 2600;
    localparam int unsigned AlonePressure = 300;  // no store waits on the prefetch
    localparam int unsigned AfterWriteBackPressure = 1400;
    localparam int unsigned StoreLead = 10;  // from the PREFETCH.W, well before the WbAck
    localparam int unsigned JoinBound = 1000;
    pf_join_round rounds[$];
    pf_join_round round;
    bit round_on;
    longint unsigned round_start;
    int unsigned pressure;
    int unsigned next0;
    int unsigned fresh_next;
    int unsigned scan_next;
    int unsigned cases;
    int unsigned ruled_joins;
    longint unsigned worst_wait;
    longint unsigned worst_fence;
    mkl1_core_op prep[$];  // thread 0's store to B and FENCE before a round
    mkl1_core_op prep_sent[$];
    bit alone;  // rounds without the store, FENCE and load
    bit after_writeback;  // PREFETCH.W after the WriteBack, then the store
    int unsigned kept_rounds;
    int unsigned dropped_rounds;
    int unsigned present_rounds;
    int unsigned ruled_kept;
    int unsigned ruled_dropped;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 40;
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    function void add_round(join_kind_e kind, int unsigned gap, int unsigned delay, bit delay_from_prefetch);
      pf_join_round r = new();
      r.index = rounds.size();
      r.kind = kind;
      r.gap = gap;
      r.delay = delay;
      r.delay_from_prefetch = delay_from_prefetch;
      r.line_b = word_address(9800 + r.index, 2 * r.index % sets);
      rounds.push_back(r);
    endfunction

    virtual function void build();
      int unsigned gaps[4] = '{0, 1, 3, 6};
      int unsigned delays[4] = '{0, 4, 12, 24};
      int unsigned ruled_gaps[2] = '{0, 3};
      mkl1_phase warm = phase(0);
      pressure = alone ? AlonePressure : after_writeback ? AfterWriteBackPressure : Pressure;
      if (after_writeback)
      foreach (ruled_gaps[g]) begin
        add_round(JoinAfterWriteBack, ruled_gaps[g], 4, 1'b1);
        add_round(JoinAfterWriteBack, ruled_gaps[g], 12, 1'b1);
      end
      if (!after_writeback)
      foreach (gaps[g])
      foreach (delays[d]) begin
        if (alone && (gaps[g] == 1 || !(delays[d] inside {0, 12}))) continue;
        add_round(JoinPlain, gaps[g], delays[d], 1'b0);
      end
      if (alone)
      foreach (ruled_gaps[g]) begin
        add_round(JoinFenced, ruled_gaps[g], 0, 1'b0);
        add_round(JoinFenced, ruled_gaps[g], 12, 1'b1);
        add_round(JoinAfterWriteBack, ruled_gaps[g], 0, 1'b0);
        add_round(JoinAfterWriteBack, ruled_gaps[g], 12, 1'b1);
      end

      // B starts dirty in this cache
      foreach (rounds[i]) begin
        void'(store(warm, 0, rounds[i].line_b | 8));
        if (alone) void'(load(warm, 0, rounds[i].line_b | 8));
      end
      fence_all(warm);
    endfunction

    function void round_op(pf_join_round r, int unsigned at, op_e kind, paddr_t addr);
      mkl1_core_op op;
      word_t data = kind == OpStore ? unique_data() : '0;
      op = new(0, kind, addr, SizeDouble, data);
      r.ops.push_back(op);
      r.at.push_back(at);
    endfunction

    // the first WriteBack of B at the request link since the round began
    function void find_writeback();
      mkl1_link_msg m;
      while (round.wback == 0 && scan_next < ports.requests.size()) begin
        m = ports.requests[scan_next];
        scan_next++;
        if (m.cycle >= round_start && m.line == line_of(round.line_b) && m.req.op == ReqWriteBack) round.wback = m.cycle;
      end
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      paddr_t addr;
      mkl1_core_op op;
      if (!round_on && thread == 0 && prep.size() > 0) begin
        prep_sent.push_back(prep[0]);
        return prep.pop_front();
      end
      if (!round_on) return super.next_op(thread, cycle);
      if (thread == 0) begin
        if (next0 >= round.ops.size()) return null;
        if (round.kind == JoinAfterWriteBack && round.ops[next0] == round.prefetch) begin
          find_writeback();
          if (round.wback == 0 || cycle < round.wback + round.at[next0]) return null;
        end else if (round.kind == JoinAfterWriteBack && next0 > round.prefetch_index) begin
          if (round.prefetch.accept_cycle < round_start || cycle < round.prefetch.accept_cycle + round.at[next0]) return null;
        end else if (cycle < round_start + round.at[next0]) begin
          return null;
        end
        return round.ops[next0++];
      end
      if (round.delay_from_prefetch) begin
        if (round.prefetch.accept_cycle < round_start || cycle < round.prefetch.accept_cycle + round.delay) return null;
      end else if (cycle < round_start + round.delay) begin
        return null;
      end
      if (cycle >= round_start + pressure) return null;
      addr = PfRegion + 48'h0100_0000 + paddr_t'(fresh_next++) * LineBytes + paddr_t'(thread * 8);
      op = new(thread, OpStore, addr, SizeDouble, unique_data());
      return op;
    endfunction

    virtual function void completed(mkl1_core_op op);
      foreach (prep_sent[i]) if (prep_sent[i] == op) return;
      if (!round_on) super.completed(op);
    endfunction

    function longint unsigned first_request(line_addr_t line, longint unsigned from);
      foreach (ports.requests[i]) begin
        mkl1_link_msg m = ports.requests[i];
        if (m.cycle >= from && m.line == line && m.req.op inside {ReqReadUnique, ReqCleanUnique, ReqReadShared})
          return m.cycle;
      end
      return 0;
    endfunction

    // The PREFETCH.W at the request link, against COUNTER[54]: reads and
    // upgrades of B from the prefetch's acceptance up to store_cycle (no
    // store taken yet) and up to end_cycle (the end of the round). Under the
    // kept-or-dropped rule (ruled) a PREFETCH.W that counts no drop must send
    // a request. Otherwise it may also have found B present and sent nothing.
    function string check_fate(int unsigned index, mkl1_core_op prefetch_op, longint unsigned rose, longint unsigned store_cycle,
                               longint unsigned end_cycle, bit ruled);
      line_addr_t line = line_of(prefetch_op.addr);
      int unsigned early = 0;
      int unsigned ownership = 0;
      int unsigned shared = 0;
      l2_req_op_e first_op = ReqReadShared;
      bit first_seen = 1'b0;
      foreach (ports.requests[i]) begin
        mkl1_link_msg m = ports.requests[i];
        if (m.line != line || m.cycle < prefetch_op.accept_cycle || m.cycle > end_cycle) continue;
        if (!(m.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})) continue;
        if (!first_seen) first_op = m.req.op;
        first_seen = 1'b1;
        if (m.cycle <= store_cycle) early++;
        if (m.req.op == ReqReadShared) shared++;
        else ownership++;
      end
      if (rose > 1) begin
        test_error($sformatf("round %0d: COUNTER[54] rose by %0d for thread 0's one PREFETCH.W", index, rose));
        return "dropped more than once";
      end
      if (rose == 1) begin
        dropped_rounds++;
        if (ruled) ruled_dropped++;
        if (early != 0)
          test_error($sformatf("round %0d: COUNTER[54] reports the PREFETCH.W of line %011h dropped, but %0d requests for the line went out before %s",
                               index, line, early, either(alone, "the end of the round", "the store was taken")));
        return "dropped";
      end
      if (!first_seen && !ruled) begin
        present_rounds++;
        return "found its line present";
      end
      kept_rounds++;
      if (ruled) ruled_kept++;
      if (!first_seen)
        test_error($sformatf("round %0d: COUNTER[54] reports the PREFETCH.W of line %011h kept, but no request for the line went out%s",
                             index, line, either(alone, ", although it was taken after a FENCE or the WriteBack that followed the CBO", "")));
      else if (first_op == ReqReadShared)
        test_error($sformatf("round %0d: the PREFETCH.W of line %011h was kept, but the line's first request was a ReadShared",
                             index, line));
      else if (alone && (ownership != 1 || shared != 0))
        test_error($sformatf("round %0d: the kept PREFETCH.W of line %011h, with no other access to the line, sent %0d ReadUnique or CleanUnique and %0d ReadShared, expected one and none",
                             index, line, ownership, shared));
      return "kept";
    endfunction

    // Checks that each round of pf_join_class_alone took its PREFETCH.W
    // where its kind says, and whether the kept-or-dropped rule applies.
    function bit ruled_round(pf_join_round r);
      mkl1_core_op prefetch_op = r.prefetch;
      case (r.kind)
        JoinFenced: begin
          mkl1_core_op fence_op = r.ops[1];
          if (!fence_op.completed || prefetch_op.accept_cycle <= fence_op.complete_cycle)
            test_error($sformatf("round %0d: the PREFETCH.W was taken at %0d, not after its FENCE (completed %0d at %0d)",
                                 r.index, prefetch_op.accept_cycle, fence_op.completed, fence_op.complete_cycle));
          return 1'b1;
        end
        JoinAfterWriteBack: begin
          if (r.wback == 0 || prefetch_op.accept_cycle <= r.wback)
            test_error($sformatf("round %0d: the PREFETCH.W was taken at %0d, not after the CBO's WriteBack (at %0d)",
                                 r.index, prefetch_op.accept_cycle, r.wback));
          return 1'b1;
        end
        default: return r.wback != 0 && prefetch_op.accept_cycle > r.wback;
      endcase
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] dropped_before, dropped_after;
      if (!settings.counters) test_error("this test needs a build with counters");
      reg_write(CounterCtrlAddr, 32'h3);
      run_phases(1);
      settle();
      foreach (rounds[i]) begin
        pf_join_round r = rounds[i];
        mkl1_core_op prefetch_op, store_op, fence_op;
        longint unsigned request, waited, wback;
        bit joined;
        round_op(r, 0, OpCboInval, r.line_b);
        if (r.kind == JoinFenced) round_op(r, r.gap, OpFence, '0);
        round_op(r, r.kind == JoinFenced ? r.gap + 1 : r.gap, OpPrefetchW, r.line_b);
        r.prefetch = r.ops[$];
        r.prefetch_index = r.ops.size() - 1;
        prefetch_op = r.prefetch;
        if (!alone) begin
          int unsigned lead = r.kind == JoinAfterWriteBack ? StoreLead : r.gap + 30;
          round_op(r, lead, OpStore, r.line_b);
          round_op(r, lead + 1, OpFence, '0);
          round_op(r, lead + 2, OpLoad, r.line_b);
          store_op = r.ops[2];
          fence_op = r.ops[3];
        end
        begin
          mkl1_core_op dirty = new(0, OpStore, r.line_b | 8, SizeDouble, unique_data());
          mkl1_core_op drained = new(0, OpFence, '0);
          longint unsigned start = now();
          prep = '{dirty, drained};
          while (!drained.completed && now() - start < 5000) apb.wait_cycles(4);
          if (!drained.completed) test_error($sformatf("round %0d: thread 0's store to line B did not drain", i));
        end
        reg_read(CounterAddr + 12'(4 * CountPrefetchDrop), dropped_before);
        round = r;
        next0 = 0;
        round_start = now() + 1;
        scan_next = ports.requests.size();
        round_on = 1'b1;
        while (!(r.ops[$].completed && now() >= round_start + pressure) && now() < round_start + 20 * pressure)
          apb.wait_cycles(16);
        if (!r.ops[$].completed) test_error($sformatf("round %0d: thread 0's requests did not complete", i));
        round_on = 1'b0;
        settle();
        reg_read(CounterAddr + 12'(4 * CountPrefetchDrop), dropped_after);
        if (alone) begin
          bit ruled;
          string fate;
          find_writeback();
          ruled = ruled_round(r);
          fate = check_fate(i, prefetch_op, dropped_after - dropped_before, now(), now(), ruled);
          $display("test: round %0d %s gap %0d delay %0d%s: write-back at %0d, PREFETCH.W taken at %0d %s the rule, %s; reads of its line %0d, ReadUnique %0d, CleanUnique %0d",
                   i, r.kind.name(), r.gap, r.delay, either(r.delay_from_prefetch, " from the PREFETCH.W", ""), r.wback,
                   prefetch_op.accept_cycle, either(ruled, "under", "outside"), fate,
                   ports.reads_of(line_of(r.line_b), prefetch_op.accept_cycle),
                   ports.sent(ReqReadUnique, line_of(r.line_b), prefetch_op.accept_cycle),
                   ports.sent(ReqCleanUnique, line_of(r.line_b), prefetch_op.accept_cycle));
          continue;
        end
        if (after_writeback) begin
          find_writeback();
          void'(ruled_round(r));
        end
        void'(check_fate(i, prefetch_op, dropped_after - dropped_before, store_op.accept_cycle, fence_op.complete_cycle, 1'b1));

        wback = 0;
        foreach (ports.requests[k])
        if (ports.requests[k].cycle >= round_start && ports.requests[k].line == line_of(r.line_b) &&
            ports.requests[k].req.op == ReqWriteBack && wback == 0)
          wback = ports.requests[k].cycle;
        request = first_request(line_of(r.line_b), prefetch_op.accept_cycle);
        joined = dropped_after == dropped_before && wback != 0 && request > store_op.accept_cycle + 2;
        waited = request > store_op.accept_cycle ? request - store_op.accept_cycle : 0;
        if (fence_op.complete_cycle - fence_op.issue_cycle > worst_fence) worst_fence = fence_op.complete_cycle - fence_op.issue_cycle;
        $display("test: round %0d gap %0d delay %0d: prefetch %s, taken at %0d, write-back at %0d, store taken at %0d, ownership request at %0d, FENCE done %0d cycles after it was first presented%s",
                 i, r.gap, r.delay, either(dropped_after == dropped_before, "kept", "dropped"), prefetch_op.accept_cycle, wback,
                 store_op.accept_cycle, request, fence_op.complete_cycle - fence_op.issue_cycle,
                 either(joined, either(prefetch_op.accept_cycle > wback, ", store joined the queued prefetch",
                                       ", store joined the queued prefetch or missed after it found the line present"), ""));
        if (request == 0) test_error($sformatf("round %0d: no ownership request for line %011h", i, line_of(r.line_b)));
        if (joined) begin
          cases++;
          if (prefetch_op.accept_cycle > wback) ruled_joins++;
          if (waited > worst_wait) worst_wait = waited;
        end
        if (waited > JoinBound)
          test_error($sformatf("round %0d: the store to line %011h, taken at %0d, %s, and its ownership request went out %0d cycles later, beyond %0d, while other threads' ownership requests kept coming",
                               i, line_of(r.line_b), store_op.accept_cycle,
                               either(joined, "joined thread 0's queued PREFETCH.W", "waited for ownership"), waited, JoinBound));
      end
      $display("test: PREFETCH.W kept in %0d rounds and dropped in %0d by COUNTER[54]", kept_rounds, dropped_rounds);
      if (alone) begin
        $display("test: under the kept-or-dropped rule %0d kept and %0d dropped; outside it %0d found the line present",
                 ruled_kept, ruled_dropped, present_rounds);
        need("rounds that kept the PREFETCH.W", kept_rounds, 1);
        need("rounds that dropped the PREFETCH.W", dropped_rounds, 1);
        need("rounds under the kept-or-dropped rule that kept the PREFETCH.W", ruled_kept, 1);
        need("rounds under the kept-or-dropped rule that dropped the PREFETCH.W", ruled_dropped, 1);
        need("rounds whose PREFETCH.W, taken before the WriteBack with no FENCE, found its line present", present_rounds, 1);
        return;
      end
      $display("test: worst wait of a joined store for its ownership request %0d cycles (bound %0d), worst FENCE %0d cycles",
               worst_wait, JoinBound, worst_fence);
      $display("test: %0d of the %0d rounds counted as joins took the PREFETCH.W after the WriteBack, where it could not find the line present",
               ruled_joins, cases);
      need("rounds in which the store joined a queued PREFETCH.W", cases, 1);
      if (after_writeback) need("rounds in which the store joined a queued PREFETCH.W taken after the WriteBack", ruled_joins, 1);
    endtask

    virtual function bit done();
      return apb_done && !round_on;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PROTOCOL MODEL CASE: A STORE JOINS A PREFETCH AHEAD OF ITS FILL
  // ---------------------------------------------------------------------------
  // Thread 0 trains a stream at distance 1 on four lines of a new page, so
  // that it asks for the fifth, X, as a load stream (ReadShared) or a store
  // stream (ReadUnique). The home holds X's CompData until Hold cycles after
  // the request. Thread 1 stores to X at an offset swept either across the
  // fill (from the release of the CompData) or across the prefetch's pass
  // and MSHR allocation (from thread 0's fourth access), in rounds with and
  // without demand misses of threads 3 to 7 competing for the MSHRs.
  // Thread 2 then loads X.
  //
  // A prefetch whose miss a request joined is late, and its fill must not
  // set the prefetched mark, so a later hit on X is not useful. Counters 58,
  // 60 and 61 are read around each round: a round in which the one prefetch
  // counts both late and useful has the fault.
  typedef enum int {
    JoinNearFill,
    JoinNearPass
  } join_aim_e;

  class pf_late_join_round;
    int unsigned index;
    join_aim_e aim;
    int offset;  // store presented this many cycles after the aim's event
    bit write_stream;
    bit pressure;
    paddr_t first;  // the stream's first line
    line_addr_t target;
    longint unsigned trained_cycle;  // fourth access first taken
    longint unsigned request_cycle;
    longint unsigned data_cycle;  // last CompData beat of X at the ports
    mkl1_core_op store_op;
    mkl1_core_op fence_op;
    mkl1_core_op load_op;
    mkl1_core_op training[$];
    logic [31:0] counts_before[5];
    logic [31:0] counts_after[5];
  endclass

  class pf_late_join_watch extends mkl1_observer;
    pf_late_join_round round;

    virtual function void link_message(mkl1_link_msg msg);
      if (round == null || msg.line != round.target) return;
      if (msg.link == LinkReq && round.request_cycle == 0 &&
          msg.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})
        round.request_cycle = msg.cycle;
      if (msg.link == LinkL2Dat && msg.l2_dat.beat && round.data_cycle == 0) round.data_cycle = msg.cycle;
    endfunction
  endclass

  class pf_late_join_test extends pf_test;
    localparam int unsigned Hold = 40;
    // The prefetch of X was seen to go out 95 to 105 cycles after the
    // fourth access was first taken.
    localparam int FirstOffset[2] = '{-6, 76};  // by aim, and Steps offsets from there
    localparam int unsigned Steps = 24;
    pf_late_join_watch watch;
    pf_late_join_round rounds[$];
    pf_late_join_round round;
    bit round_on;
    mkl1_core_op queued[MaxThreads][$];
    longint unsigned due[MaxThreads][$];
    int unsigned fresh_next;
    int unsigned sent_rounds;
    int unsigned joined_rounds[2];
    int unsigned close_joins[2];
    int unsigned faults;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.issue_pct = 100;
      settings.peer_pct = 0;
      mkl1_ref_pkg::sc_must_succeed = 1'b0;
    endfunction

    virtual function void build();
      int unsigned index = 0;
      for (int aim = 0; aim < 2; aim++)
      for (int kind = 0; kind < 2; kind++)
      for (int busy = 0; busy < 2; busy++)
      for (int step = 0; step < Steps; step++) begin
        pf_late_join_round r = new();
        r.index = index;
        r.aim = join_aim_e'(aim);
        r.offset = FirstOffset[aim] + step;
        r.write_stream = kind == 1;
        r.pressure = busy == 1;
        r.first = PfRegion + 48'h0200_0000 + paddr_t'(index) * 2 * 4096 + 8 * LineBytes;
        r.target = line_of(r.first) + line_addr_t'(4);
        rounds.push_back(r);
        index++;
      end
      watch = new();
      mkl1_test_registry::add_observer(watch);
    endfunction

    function mkl1_core_op queue_op(int unsigned t, op_e kind, paddr_t addr, longint at = 0);
      mkl1_core_op op;
      if (t >= threads) return null;
      op = new(t, kind, addr, SizeDouble, kind == OpStore ? unique_data() : '0);
      queued[t].push_back(op);
      due[t].push_back(at < 0 ? 64'd0 : 64'(at));
      return op;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (!round_on) return super.next_op(thread, cycle);
      if (queued[thread].size() == 0 || cycle + 1 < due[thread][0]) return null;
      void'(due[thread].pop_front());
      return queued[thread].pop_front();
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (!round_on) super.completed(op);
    endfunction

    // X's CompData waits for the release
    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      if (round_on && round != null && line == round.target)
        return round.request_cycle != 0 && cycle >= round.request_cycle + Hold;
      return 1'b1;
    endfunction

    function bit all_done(mkl1_core_op ops[$]);
      foreach (ops[i]) if (ops[i] != null && !ops[i].completed) return 1'b0;
      return 1'b1;
    endfunction

    task wait_done(mkl1_core_op ops[$], int unsigned limit = 5000);
      longint unsigned start = now();
      while (!all_done(ops) && now() - start < limit) bus.wait_cycles(4);
    endtask

    // The store, its FENCE and the competing misses, from the aim's cycle
    function void queue_store(pf_late_join_round r, longint unsigned from, ref mkl1_core_op busy[$]);
      r.store_op = queue_op(1, OpStore, mkl1_tb_pkg::line_base(r.target) | 16, longint'(from) + r.offset);
      r.fence_op = queue_op(1, OpFence, '0);
      if (r.pressure)
        for (int t = 3; t < threads; t++)
          busy.push_back(queue_op(t, OpLoad, PfRegion + 48'h0300_0000 + paddr_t'(fresh_next++) * LineBytes,
                                  longint'(from) + r.offset - 2));
    endfunction

    task play(pf_late_join_round r);
      mkl1_core_op busy[$];
      longint unsigned start;
      read_pf_counters(r.counts_before);
      round = r;
      watch.round = r;
      round_on = 1'b1;

      // train on four lines, the last a store for a store stream
      for (int i = 0; i < 4; i++)
        r.training.push_back(queue_op(0, r.write_stream && i == 3 ? OpStore : OpLoad, r.first + paddr_t'(i * LineBytes)));
      start = now();
      while (r.training[3].accepts == 0 && now() - start < 2000) bus.wait_cycles(1);
      r.trained_cycle = r.training[3].accept_cycle;
      if (r.aim == JoinNearPass && r.training[3].accepts != 0) queue_store(r, r.trained_cycle, busy);
      while (r.request_cycle == 0 && now() - start < 2000) bus.wait_cycles(1);
      if (r.aim == JoinNearFill && r.request_cycle != 0) queue_store(r, r.request_cycle + Hold, busy);
      if (r.store_op != null) begin
        wait_done('{r.store_op, r.fence_op});
        r.load_op = queue_op(2, OpLoad, mkl1_tb_pkg::line_base(r.target) | 40);
      end
      wait_done(r.training);
      wait_done(busy);
      wait_done('{r.load_op});
      settle(40);
      round_on = 1'b0;
      watch.round = null;
      read_pf_counters(r.counts_after);
    endtask

    function void evaluate(pf_late_join_round r);
      longint unsigned sent = r.counts_after[1] - r.counts_before[1];
      longint unsigned useful = r.counts_after[3] - r.counts_before[3];
      longint unsigned late = r.counts_after[4] - r.counts_before[4];
      longint unsigned taken = r.store_op == null ? 0 : r.store_op.accept_cycle;
      longint from_data = longint'(taken) - longint'(r.data_cycle);
      longint from_request = longint'(taken) - longint'(r.request_cycle);
      $display("test: round %0d, %s stream, %s, store offset %0d from the %s: X %011h, fourth access at %0d, request at %0d, CompData done at %0d, store taken at %0d (%0d from the request, %0d from the data); counters 58, 60, 61 moved by %0d, %0d, %0d",
               r.index, either(r.write_stream, "store", "load"), either(r.pressure, "misses competing", "no other misses"), r.offset,
               either(r.aim == JoinNearFill, "release", "fourth access"), r.target, r.trained_cycle, r.request_cycle,
               r.data_cycle, taken, from_request, from_data, sent, useful, late);
      if (r.store_op == null || r.request_cycle == 0) return;
      if (!r.store_op.completed) test_error($sformatf("round %0d: thread 1's store did not complete", r.index));
      if (r.load_op != null && !r.load_op.completed) test_error($sformatf("round %0d: thread 2's load did not complete", r.index));
      if (sent == 0) return;
      sent_rounds++;
      if (late != 0) begin
        joined_rounds[r.aim]++;
        if (r.aim == JoinNearFill && from_data >= -12 && from_data <= 4) close_joins[r.aim]++;
        if (r.aim == JoinNearPass && from_request <= 0) close_joins[r.aim]++;
      end
      if (late != 0 && useful != 0) begin
        faults++;
        test_error($sformatf("round %0d, cycle %0d: the prefetch of line %011h was counted late (COUNTER[61] +%0d) and its line then useful (COUNTER[60] +%0d), but a joined prefetch's fill must not set the prefetched mark (fourth access at %0d, request at %0d, store taken at %0d, last CompData beat at %0d)",
                             r.index, r.load_op == null ? 0 : r.load_op.complete_cycle, r.target, late, useful,
                             r.trained_cycle, r.request_cycle, taken, r.data_cycle));
      end else if (useful + late > sent) begin
        test_error($sformatf("round %0d: %0d prefetch sent, but %0d useful and %0d late counted", r.index, sent, useful, late));
      end
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      if (!settings.counters || !settings.prefetch) begin
        test_error("this test needs a build with the counters and the prefetcher");
        return;
      end
      counters_start();
      prefetch_on(8'h01, 1);
      foreach (rounds[i]) begin
        play(rounds[i]);
        evaluate(rounds[i]);
      end
      $display("test: %0d of %0d rounds sent the prefetch of X; near the fill %0d counted it late, %0d with the store taken 12 cycles before to 4 after the last CompData beat; near the pass %0d counted it late, %0d with the store taken before the request; %0d counted it late and useful",
               sent_rounds, rounds.size(), joined_rounds[JoinNearFill], close_joins[JoinNearFill], joined_rounds[JoinNearPass],
               close_joins[JoinNearPass], faults);
      need("rounds that sent the prefetch of X", sent_rounds, rounds.size() / 2);
      need("joins with the store taken 12 cycles before to 4 after the last CompData beat", close_joins[JoinNearFill], 4);
      need("joins with the store taken before the prefetch's request went out", close_joins[JoinNearPass], 2);
      mon().report("test");
    endtask

    virtual function bit done();
      return apb_done && !round_on;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TARGET: STRIDE STREAMS WITH AND WITHOUT THE PREFETCHER
  // ---------------------------------------------------------------------------
  // Eight threads each load one word per line along an array of their own,
  // with strides of +1, +2, -1 and +3 lines, against a 30-cycle L2. The
  // access rate is measured over the same window with the prefetcher off
  // and then on at distance 4, each on new arrays. The share of prefetch
  // fills used is the monitor's: first demand hits on prefetched lines and
  // demand accesses that joined a prefetch's miss, over the CompData of
  // hardware prefetches at the ports. The timely share counts the hits
  // alone and has no bound.
  //
  // The printout also splits the lines that demands took in the window into
  // those found filled, joined late and missed, from the monitor, and gives
  // the busy MSHRs and the main passes a cycle from probes inside the block,
  // so that the bound that holds the rate can be read off. Those figures
  // are never checked.
  localparam real StrideRateGain = 1.5;
  localparam real StrideUsedShare = 0.80;

  class stride_window;
    real rate;
    longint unsigned completes;
    longint unsigned filled;
    longint unsigned joined;
    longint unsigned missed;
    longint unsigned cycles;
    real mshrs;
    real main_slots;
    real core_passes;
    real fill_passes;
    real prefetch_passes;
    real other_passes;

    function longint unsigned lines();
      return filled + joined + missed;
    endfunction

    function real share(longint unsigned count);
      return lines() == 0 ? 0.0 : 100.0 * real'(count) / real'(lines());
    endfunction

    function string lines_image();
      return $sformatf("%0d lines taken by demands, %0.1f%% found filled, %0.1f%% joined late, %0.1f%% missed", lines(),
                       share(filled), share(joined), share(missed));
    endfunction

    function string inside_image();
      return $sformatf("%0.2f MSHRs busy on average, %0.3f fill passes, %0.3f main slots a cycle (core %0.3f, fill %0.3f, prefetch %0.3f, other %0.3f) over %0d cycles",
                       mshrs, fill_passes, main_slots, core_passes, fill_passes, prefetch_passes, other_passes, cycles);
    endfunction
  endclass

  class perf_stride_test extends pf_test;
    int unsigned window = 3000;
    int unsigned warm = 300;
    bit streaming;
    mkl1_stride_stream gens[MaxThreads];
    longint unsigned handed;
    longint unsigned finished;
    longint unsigned window_start;
    longint unsigned window_completes;
    int target_strides[4] = '{1, 2, -1, 3};

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.issue_pct = 100;
      settings.peer_pct = 0;
    endfunction

    virtual function void build();
    endfunction

    function void new_arrays();
      streams.delete();
      for (int t = 0; t < threads; t++) gens[t] = stream(t, target_strides[t % 4], 1'b0, 4000);
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      mkl1_core_op op;
      if (!streaming) return null;
      op = gens[thread].take();
      if (op != null) handed++;
      return op;
    endfunction

    virtual function void completed(mkl1_core_op op);
      finished++;
      if (now() >= window_start && now() < window_start + window) window_completes++;
    endfunction

    function longint unsigned demand_requests();
      return mon().requests - mon().hw_requests;
    endfunction

    task measure(stride_window w);
      longint unsigned filled, joined, missed;
      new_arrays();
      window_start = now() + warm;
      window_completes = 0;
      streaming = 1'b1;
      bus.wait_cycles(warm);

      // window
      filled = mon().useful;
      joined = mon().late;
      missed = demand_requests();
      mkl1_perf_pkg::probe_start();
      bus.wait_cycles(window);
      mkl1_perf_pkg::probe_stop();
      w.filled = mon().useful - filled;
      w.joined = mon().late - joined;
      w.missed = demand_requests() - missed;
      w.cycles = mkl1_perf_pkg::probe_cycles;
      w.mshrs = mkl1_perf_pkg::probe_rate(mkl1_perf_pkg::probe_mshr_busy);
      w.main_slots = mkl1_perf_pkg::probe_main_rate();
      w.core_passes = mkl1_perf_pkg::probe_rate(mkl1_perf_pkg::probe_passes[MainCore]);
      w.fill_passes = mkl1_perf_pkg::probe_rate(mkl1_perf_pkg::probe_passes[MainFill]);
      w.prefetch_passes = mkl1_perf_pkg::probe_rate(mkl1_perf_pkg::probe_passes[MainPrefetch]);
      w.other_passes = mkl1_perf_pkg::probe_main_rate('{MainCore, MainFill, MainPrefetch});

      streaming = 1'b0;
      while (finished != handed) bus.wait_cycles(8);
      settle();
      w.completes = window_completes;
      w.rate = real'(window_completes) / real'(window);
    endtask

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] values[5] = '{default: 0};
      stride_window off = new();
      stride_window on = new();
      real gain, share, timely, counter_share;
      bit met;
      measure(off);
      if (mon().hw_requests != 0) test_error("hardware prefetches were sent with the prefetcher off");
      counters_start();
      prefetch_on(8'hff, 4);
      measure(on);
      if (settings.counters) begin
        read_pf_counters(values);
        check_pf_counters(values);
      end
      check_streams_exact();
      gain = off.rate > 0.0 ? on.rate / off.rate : 0.0;
      share = mon().hw_fills > 0 ? real'(mon().useful + mon().late) / real'(mon().hw_fills) : 0.0;
      timely = mon().hw_fills > 0 ? real'(mon().useful) / real'(mon().hw_fills) : 0.0;
      counter_share = values[1] != 0 ? real'(values[3] + values[4]) / real'(values[1]) : 0.0;
      met = gain >= StrideRateGain && share >= StrideUsedShare;
      $display("perf-stride: %0.3f accesses per cycle with the prefetcher on against %0.3f off, %0.2f times (target at least %0.1f); %0.1f%% of prefetch fills used, %0d first hits and %0d late joins over %0d prefetch fills at the ports (target at least %0.0f%%), timely share %0.1f%%; counters 60 and 61 over 58: %0d and %0d over %0d, %0.1f%%; %s; stream: %0d threads loading one word a line, strides +1, +2, -1, +3 lines, L2 latency %0d, distance 4, %0d-cycle windows",
               on.rate, off.rate, gain, StrideRateGain, 100.0 * share, mon().useful, mon().late, mon().hw_fills,
               100.0 * StrideUsedShare, 100.0 * timely, values[3], values[4], values[1], 100.0 * counter_share,
               either(met, "met", "MISSED"), threads, settings.l2_latency, window);
      $display("perf-stride: lines in the window, from the port monitor: off %s; on %s", off.lines_image(), on.lines_image());
      $display("perf-stride: inside the block, read through hierarchical probes and not checked: off %s; on %s",
               off.inside_image(), on.inside_image());
      if (gain < StrideRateGain) test_error($sformatf("the prefetcher raises the access rate %0.2f times, below %0.1f", gain, StrideRateGain));
      if (share < StrideUsedShare) test_error($sformatf("%0.1f%% of prefetch fills were used, below %0.0f%%", 100.0 * share, 100.0 * StrideUsedShare));
    endtask

    virtual function bit done();
      return apb_done;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // WAY-DISABLE COST UNDER STRIDE STREAMS
  // ---------------------------------------------------------------------------
  // The way-disable target with the prefetcher at work. Way 3 holds a dirty
  // line in every set, and every thread then loads one word a line along
  // an array of its own, with strides of +1, +2, -1 and +3 lines and the
  // prefetcher on at distance 4, allocating in the other ways. The access
  // rate over 600 cycles before the disable is the reference. The disable
  // must finish within 600 cycles and keep at least 70% of that rate, and
  // hardware prefetches must go out while it runs.
  class pf_way_disable_cost_test extends pf_test;
    int unsigned target_way = 3;
    int unsigned warm = 300;
    bit streaming;
    mkl1_stride_stream gens[MaxThreads];
    int target_strides[4] = '{1, 2, -1, 3};
    bit moved;  // the seed deals the strides and moves the start lines
    int unsigned start_shift[MaxThreads];  // lines
    longint unsigned mix;

    virtual function void configure(mkl1_tb_config settings);
      settings.l2_latency = 30;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      settings.issue_pct = 100;
      settings.peer_pct = 0;
    endfunction

    // A generator of its own rather than $urandom, so that a seed gives the
    // same streams in both simulators.
    function int unsigned draw(int unsigned range);
      mix = mix * 64'd6364136223846793005 + 64'd1442695040888963407;
      return int'((mix >> 33) % range);
    endfunction

    virtual function void build();
      int strides[MaxThreads];
      int swap;
      int unsigned other;
      mkl1_phase fill_way = phase(0);
      for (int s = 0; s < sets; s++) void'(store(fill_way, s % threads, word_address(6800 + s, s, s % 8)));
      fence_all(fill_way);
      moved = $test$plusargs("moved_streams");
      mix = 64'h2545_f491_4f6c_dd1d ^ longint'(mkl1_tb_pkg::mkl1_tb_log::seed);
      for (int t = 0; t < threads; t++) strides[t] = target_strides[t % 4];

      // shuffle the strides, each still taken by threads / 4 threads
      if (moved)
      for (int t = threads - 1; t > 0; t--) begin
        other = draw(t + 1);
        swap = strides[t];
        strides[t] = strides[other];
        strides[other] = swap;
      end

      for (int t = 0; t < threads; t++) begin
        gens[t] = stream(t, strides[t], 1'b0, 4000);
        start_shift[t] = moved ? draw(512) : 0;
        gens[t].base += paddr_t'(start_shift[t]) * LineBytes;
      end
    endfunction

    function string stream_list();
      string text = "";
      for (int t = 0; t < threads; t++)
        text = {text, $sformatf("%s%0d from line %0d of its region", either(t == 0, "", ", "), gens[t].stride,
                                int'((gens[t].base - PfRegion) % PfThreadSpan / LineBytes))};
      return text;
    endfunction

    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (!streaming) return super.next_op(thread, cycle);
      return gens[thread].take();
    endfunction

    virtual function void completed(mkl1_core_op op);
      if (!streaming) super.completed(op);
    endfunction

    virtual function bit done();
      return apb_done;
    endfunction

    virtual task apb_program(mkl1_apb_access apb);
      logic [31:0] status;
      longint unsigned base_start, base_end, base_count, base_prefetches;
      longint unsigned disable_start, disable_end, disable_count, disable_prefetches;
      int unsigned written_back = 0;
      real base_rate, disable_rate;
      bit met;
      if (!settings.partition || !settings.prefetch) begin
        test_error("this test needs a build with partitioning and the prefetcher");
        return;
      end
      all_masks(8'(1 << target_way));
      run_phases(1);
      all_masks(~8'(1 << target_way));
      prefetch_on(8'hff, 4);
      streaming = 1'b1;
      apb.wait_cycles(warm);

      base_start = now();
      base_count = ports.total_completes;
      base_prefetches = mon().hw_requests;
      apb.wait_cycles(WayDisableLimit);
      base_end = now();
      base_count = ports.total_completes - base_count;
      base_prefetches = mon().hw_requests - base_prefetches;

      reg_write(WayCmdAddr, 32'h100 | 32'(target_way));
      disable_start = now();
      disable_count = ports.total_completes;
      disable_prefetches = mon().hw_requests;
      do reg_read(WayStatusAddr, status); while (status[0] && now() - disable_start < 20 * WayDisableLimit);
      disable_end = now();
      disable_count = ports.total_completes - disable_count;
      disable_prefetches = mon().hw_requests - disable_prefetches;
      streaming = 1'b0;
      settle();

      for (int s = 0; s < sets; s++) written_back += ports.sent(ReqWriteBack, line_of(word_address(6800 + s, s)), disable_start);
      base_rate = real'(base_count) / real'(base_end - base_start);
      disable_rate = real'(disable_count) / real'(disable_end - disable_start);
      met = disable_end - disable_start <= WayDisableLimit && disable_rate >= WayDisableRateShare * base_rate &&
          !status[0] && !status[1];
      $display("way-disable: %0d dirty lines written back, disable finished within %0d cycles (limit %0d); access rate %0.3f during it against %0.3f before, %0.1f%% (limit at least %0.0f%%) %s; stream: %0d threads loading one word a line, %s, prefetcher on at distance 4, %0d hardware prefetches before and %0d during the disable",
               written_back, disable_end - disable_start, WayDisableLimit, disable_rate, base_rate,
               100.0 * disable_rate / base_rate, 100.0 * WayDisableRateShare, either(met, "met", "MISSED"), threads,
               either(moved, "strides moved by the seed", "strides +1, +2, -1, +3 lines"), base_prefetches, disable_prefetches);
      if (moved) $display("test: strides in lines by thread: %s", stream_list());
      if (written_back != sets) test_error($sformatf("%0d of the %0d dirty lines in the way were written back", written_back, sets));
      if (status[0] || status[1] || !status[8+target_way]) test_error($sformatf("way disable ended with WAY_STATUS %08h", status));
      need("hardware prefetches sent while the way was being disabled", disable_prefetches, threads);
      check_streams_exact();
      if (!met) test_error("the way-disable target was missed");
      all_masks(8'hff);
      mon().report("test");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // REGISTRY
  // ---------------------------------------------------------------------------
  function automatic mkl1_program make_pf_test(string name);
    case (name)
      "pf_streams_load": begin pf_streams_test t = new(); return t; end
      "pf_streams_store": begin pf_streams_test t = new(); t.stores = 1'b1; return t; end
      "pf_snoop": begin pf_snoop_test t = new(); return t; end
      "pf_snoop_exact": begin pf_snoop_test t = new(); t.exact = 1'b1; return t; end
      "pf_way_disable": begin pf_way_disable_test t = new(); return t; end
      "pf_partition": begin pf_partition_test t = new(); return t; end
      "pf_quiesce": begin pf_quiesce_test t = new(); return t; end
      "pf_reset": begin pf_reset_test t = new(); return t; end
      "pf_mshrs_full": begin pf_mshrs_full_test t = new(); return t; end
      "pf_parked_stream": begin pf_parked_stream_test t = new(); return t; end
      "pf_useful_count": begin pf_useful_count_test t = new(); return t; end
      "pf_useful_count_full_rate": begin pf_useful_count_test t = new(); t.paced = 1'b0; return t; end
      "pf_minimal": begin pf_minimal_test t = new(); return t; end
      "pf_random": begin pf_random_test t = new(); return t; end
      "pf_random_peer": begin pf_random_test t = new(); t.peer_share = 30; return t; end
      "pf_join_class": begin pf_join_class_test t = new(); return t; end
      "pf_join_class_alone": begin pf_join_class_test t = new(); t.alone = 1'b1; return t; end
      "pf_join_class_after_writeback": begin pf_join_class_test t = new(); t.after_writeback = 1'b1; return t; end
      "pf_way_disable_cost": begin pf_way_disable_cost_test t = new(); return t; end
      "perf_stride": begin perf_stride_test t = new(); return t; end
      "model_prefetch_late_join": begin pf_late_join_test t = new(); return t; end
      default: return null;
    endcase
  endfunction

  function automatic void add_pf_test_names(ref string names[$]);
    names = {names, "pf_streams_load", "pf_streams_store", "pf_snoop", "pf_snoop_exact", "pf_way_disable", "pf_partition", "pf_quiesce",
             "pf_reset", "pf_mshrs_full", "pf_parked_stream", "pf_useful_count", "pf_useful_count_full_rate", "pf_minimal", "pf_random",
             "pf_random_peer", "pf_join_class", "pf_join_class_alone",
             "pf_join_class_after_writeback", "pf_way_disable_cost", "perf_stride", "model_prefetch_late_join"};
  endfunction
