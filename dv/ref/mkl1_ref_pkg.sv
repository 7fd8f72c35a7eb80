// Coherence-order memory checker, the transaction-level reference model of the cache.
package mkl1_ref_pkg;

  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  localparam int unsigned Slots = 64;  // live writes kept per word
  localparam int unsigned RetireLevel = 40;
  localparam int unsigned RetiredKept = 32;
  localparam int unsigned ErrorsShown = 30;
  localparam longint unsigned Never = 64'hffff_ffff_ffff_ffff;

  // Write sources and observers. Threads are 0 to 7.
  localparam int unsigned SourcePeer = MaxThreads;
  localparam int unsigned SourceHome = MaxThreads + 1;
  localparam int unsigned Observers = MaxThreads + 1;  // threads and the peer keep a history
  localparam int unsigned ObserverHome = MaxThreads + 1;
  localparam int unsigned ObserverFinal = MaxThreads + 2;

  // An AMO or successful SC writes with a side write after its outcome.
  // The bound is loose on purpose because the word is locked until then.
  localparam longint unsigned RmwWriteSlack = 16;

  // A line whose traffic is this recent when the block resets may have lost
  // writes that the links already showed, so its history is restarted.
  localparam longint unsigned ResetReach = 256;

  // LR/SC pairs with any access to another line of the same set this close
  // may have lost the line to a victim choice and are not held to success.
  localparam longint unsigned SetQuietCycles = 200;

  // Tests that run reconfiguration through APB clear this, because a sweep
  // or maintenance operation may clear a reservation without a trace at the ports.
  bit sc_must_succeed = 1'b1;

  typedef logic [Slots-1:0] slot_mask_t;
  typedef class word_history;

  function automatic line_addr_t line_of(paddr_t addr);
    return addr[PaddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic paddr_t line_base(line_addr_t line);
    return {line, {LineOffsetWidth{1'b0}}};
  endfunction

  // ---------------------------------------------------------------------------
  // WRITES AND WORDS
  // ---------------------------------------------------------------------------
  // lo and hi bound the cycle in which the write became globally visible.
  class write_record;
    longint unsigned id;
    int unsigned source;
    byte_mask_t mask;
    word_t data;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned superseded;  // set when retired
    int slot;
    word_history hist;
    string origin;
  endclass

  // No write to one of bytes may come between before and after in the
  // coherence order, except writes of owner (an SC's own thread).
  class atomic_pair;
    write_record prior;
    write_record later;
    byte_mask_t bytes;
    int owner;
  endclass

  class word_history;
    paddr_t addr;
    write_record node[Slots];
    slot_mask_t pred[Slots];
    slot_mask_t succ[Slots];
    slot_mask_t used = '0;
    write_record seen[Observers][WordBytes][$];  // what each observer's last read may have returned
    write_record youngest[Observers][WordBytes];  // each thread's and the peer's last write of each byte
    atomic_pair rmw[$];
    write_record retired[$];
    byte_mask_t wild = '0;  // bytes whose base value was lost in a reset
    bit poisoned;  // this cache's copy may hold poison, set by tests that plant a double-bit error
    bit poison_noted;  // poisoned has been taken in at poison_cycle
    bit poison_seen;  // poison has reached this word at some time
    bit poison_live;  // the last fill of the word carried poison
    longint unsigned poison_from;  // first write id not covered by the poison
    longint unsigned poison_cycle;  // when the poison arrived or was planted
    longint unsigned poison_cleared;  // when a clean fill last replaced a copy that may have held poison
    bit home_poison;  // the copy of the home or the peer may hold poison
    bit peer_after_poison;  // the peer wrote the word after poison reached it
  endclass

  // ---------------------------------------------------------------------------
  // CHECKER
  // ---------------------------------------------------------------------------
  class mkl1_ref_checker extends mkl1_observer;
    mkl1_tb_config settings;
    word_history words[paddr_t];
    longint unsigned next_id;
    longint unsigned now;
    int unsigned errors;
    bit muted;  // one message per observation
    bit quiet;  // failures as notes, for the checker's own tests
    bit final_done;

    // statistics
    longint unsigned reads_checked;
    longint unsigned writes_seen;
    longint unsigned snapshots_checked;
    longint unsigned ambiguous_bytes;
    longint unsigned capacity_drops;
    longint unsigned sc_success;
    longint unsigned sc_fail;
    longint unsigned sc_held;
    longint unsigned data_accesses;  // accepted requests with data, peer accesses and data link words
    longint unsigned peer_reads_unchecked;
    longint unsigned poison_peer_writes;
    longint unsigned poison_peer_reads;
    longint unsigned poison_peer_needed;  // +ref_poison_peer_writes, least count of both

    // per thread
    write_record unperformed[MaxThreads][$];
    longint unsigned park_read_start[longint unsigned];
    bit reserved[MaxThreads];
    line_addr_t reserved_line[MaxThreads];
    paddr_t reserved_word[MaxThreads];
    longint unsigned reserved_from[MaxThreads];
    longint unsigned reserved_done[MaxThreads];
    write_record reserved_read[MaxThreads][WordBytes];

    // per line and set
    longint unsigned request_cycle[line_addr_t];
    longint unsigned snoop_cycle[line_addr_t];
    longint unsigned unique_answer_cycle[line_addr_t];
    longint unsigned line_traffic[line_addr_t];
    longint unsigned set_activity[line_addr_t];  // accesses and fills, read per set
    longint unsigned line_written_back[line_addr_t];
    longint unsigned cbo_cycle[line_addr_t];
    longint unsigned last_reset;
    bit seen_reset;
    l2_snp_op_e pending_snoop_op[line_addr_t];
    longint unsigned open_request[line_addr_t];
    longint unsigned given_up[line_addr_t];  // WriteBack sent, no grant of the line since

    function new();
      next_id = 1;
    endfunction

    // REPORTING
    function void fail(string message);
      errors++;
      if (muted) return;
      muted = 1'b1;
      if (quiet) $display("[cycle %0d] ref, refused: %s", now, message);
      else if (errors <= ErrorsShown) $error("[cycle %0d] ref: %s", now, message);
      else if (errors == ErrorsShown + 1) $display("[cycle %0d] ref: further errors not shown", now);
    endfunction

    virtual function int unsigned error_count();
      return errors;
    endfunction

    function string describe(write_record w);
      if (w == null) return "none";
      return $sformatf("write #%0d (%s, data %016h mask %02h, visible in [%0d, %0s])", w.id,
                       w.origin, w.data, w.mask, w.lo, w.hi == Never ? "open" : $sformatf("%0d", w.hi));
    endfunction

    // ---------------------------------------------------------------------------
    // WORD STATE
    // ---------------------------------------------------------------------------
    function word_history cell_of(paddr_t addr);
      paddr_t key = {addr[PaddrWidth-1:3], 3'b000};
      word_history hist;
      write_record base;
      if (words.exists(key)) begin
        note_poison(words[key]);
        return words[key];
      end
      hist = new();
      hist.addr = key;
      words[key] = hist;
      base = new_node(hist, SourceHome, '1, initial_word(key), 0, 0, "initial value");
      return hist;
    endfunction

    // A test that plants a double-bit error sets poisoned, which is taken in
    // at the next use of the word, so the plant happened at or before that.
    function void note_poison(word_history hist);
      if (!hist.poisoned || hist.poison_noted) return;
      hist.poison_noted = 1'b1;
      hist.poison_seen = 1'b1;
      hist.poison_cycle = now;
      hist.poison_from = next_id;
    endfunction

    function int free_slot(word_history hist);
      for (int s = 0; s < Slots; s++) if (!hist.used[s]) return s;
      return -1;
    endfunction

    function write_record new_node(word_history hist, int unsigned source, byte_mask_t mask, word_t data,
                                longint unsigned lo, longint unsigned hi, string origin);
      write_record w = new();
      int s;
      if ($countones(hist.used) >= RetireLevel) retire(hist);
      s = free_slot(hist);
      if (s < 0) begin
        drop_oldest(hist);
        s = free_slot(hist);
      end
      w.id = next_id++;
      w.source = source;
      w.mask = mask;
      w.data = data;
      w.lo = lo;
      w.hi = hi;
      w.slot = s;
      w.hist = hist;
      w.origin = origin;
      hist.node[s] = w;
      hist.pred[s] = '0;
      hist.succ[s] = '0;
      hist.used[s] = 1'b1;
      return w;
    endfunction

    function void remove_node(word_history hist, write_record w, bit keep_retired);
      int s = w.slot;
      atomic_pair keep[$];
      if (s < 0 || hist.node[s] != w) return;
      for (int i = 0; i < Slots; i++) begin
        hist.pred[i][s] = 1'b0;
        hist.succ[i][s] = 1'b0;
      end
      hist.used[s] = 1'b0;
      hist.node[s] = null;
      w.slot = -1;
      for (int o = 0; o < Observers; o++)
      for (int b = 0; b < WordBytes; b++) begin
        write_record left[$];
        foreach (hist.seen[o][b][i]) if (hist.seen[o][b][i] != w) left.push_back(hist.seen[o][b][i]);
        hist.seen[o][b] = left;
      end
      foreach (hist.rmw[i]) if (hist.rmw[i].prior != w && hist.rmw[i].later != w) keep.push_back(hist.rmw[i]);
      hist.rmw = keep;
      if (keep_retired) begin
        hist.retired.push_back(w);
        if (hist.retired.size() > RetiredKept) void'(hist.retired.pop_front());
      end
    endfunction

    // A write is retired once every byte of it is overwritten by a later write
    // known to be visible, because no read that starts after that can return it.
    function void retire(word_history hist);
      for (int s = 0; s < Slots; s++) begin
        write_record w;
        byte_mask_t covered = '0;
        longint unsigned latest = 0;
        if (!hist.used[s]) continue;
        w = hist.node[s];
        for (int x = 0; x < Slots; x++) begin
          byte_mask_t more;
          if (!hist.succ[s][x] || hist.node[x].hi == Never || hist.node[x].hi + 8 >= now) continue;
          more = hist.node[x].mask & w.mask & ~covered;
          if (more == '0) continue;
          covered |= more;
          if (hist.node[x].hi > latest) latest = hist.node[x].hi;
        end
        if (covered != w.mask) continue;
        w.superseded = latest;
        remove_node(hist, w, 1'b1);
      end
    endfunction

    function void drop_oldest(word_history hist);
      int oldest = -1;
      for (int s = 0; s < Slots; s++) begin
        if (!hist.used[s] || hist.node[s].hi == Never) continue;
        if (oldest < 0 || hist.node[s].hi < hist.node[oldest].hi) oldest = s;
      end
      if (oldest < 0) oldest = 0;
      capacity_drops++;
      hist.node[oldest].superseded = 0;
      remove_node(hist, hist.node[oldest], 1'b0);
    endfunction

    function void restart_word(word_history hist);
      write_record gone[$];
      for (int s = 0; s < Slots; s++) if (hist.used[s]) gone.push_back(hist.node[s]);
      foreach (gone[i]) remove_node(hist, gone[i], 1'b0);
      hist.retired.delete();
      hist.rmw.delete();
      hist.wild = '1;
    endfunction

    function bit ordered(word_history hist, write_record a, write_record b);
      return hist.pred[b.slot][a.slot];
    endfunction

    // ---------------------------------------------------------------------------
    // ORDER
    // ---------------------------------------------------------------------------
    // Adds a before b in the coherence order of the word, keeps the relation
    // transitively closed and narrows the visibility windows along it.
    function bit add_order(word_history hist, write_record a, write_record b, string why);
      slot_mask_t from;
      slot_mask_t to;
      longint unsigned from_lo = 0;
      longint unsigned to_hi = Never;
      if (a == null || b == null || a == b) return 1'b0;
      if (a.slot < 0 || b.slot < 0) return 1'b0;
      if (ordered(hist, a, b)) return 1'b0;
      if (ordered(hist, b, a)) begin
        fail($sformatf("word %012h: %s needs %s before %s, but the order is already the reverse",
                       hist.addr, why, describe(a), describe(b)));
        return 1'b0;
      end
      from = hist.pred[a.slot];
      from[a.slot] = 1'b1;
      to = hist.succ[b.slot];
      to[b.slot] = 1'b1;
      for (int s = 0; s < Slots; s++) begin
        if (from[s] && hist.node[s].lo > from_lo) from_lo = hist.node[s].lo;
        if (to[s] && hist.node[s].hi < to_hi) to_hi = hist.node[s].hi;
      end
      if (from_lo > to_hi) begin
        fail($sformatf("word %012h: %s needs %s before %s, but a write at or before the first became visible no earlier than %0d and one at or after the second by %0d",
                       hist.addr, why, describe(a), describe(b), from_lo, to_hi));
        return 1'b0;
      end
      for (int s = 0; s < Slots; s++) begin
        if (to[s]) begin
          hist.pred[s] |= from;
          if (hist.node[s].lo < from_lo) hist.node[s].lo = from_lo;
        end
        if (from[s]) begin
          hist.succ[s] |= to;
          if (hist.node[s].hi > to_hi) hist.node[s].hi = to_hi;
        end
      end
      return 1'b1;
    endfunction

    // The write was visible by cycle limit.
    function void visible_by(word_history hist, write_record w, longint unsigned limit, string why);
      slot_mask_t from;
      if (w == null || w.slot < 0 || limit >= w.hi) return;
      from = hist.pred[w.slot];
      from[w.slot] = 1'b1;
      for (int s = 0; s < Slots; s++) begin
        if (!from[s]) continue;
        if (hist.node[s].lo > limit) begin
          fail($sformatf("word %012h: %s shows %s by cycle %0d, but %s cannot be visible before %0d",
                         hist.addr, why, describe(w), limit, describe(hist.node[s]), hist.node[s].lo));
          return;
        end
      end
      for (int s = 0; s < Slots; s++) if (from[s] && hist.node[s].hi > limit) hist.node[s].hi = limit;
    endfunction

    // Read-modify-write atomicity: a write of another source that follows
    // before must also follow after, and one that precedes after must
    // precede before.
    function void apply_rmw(word_history hist);
      bit changed = 1'b1;
      for (int round = 0; round < 8 && changed; round++) begin
        changed = 1'b0;
        foreach (hist.rmw[i]) begin
          atomic_pair r = hist.rmw[i];
          if (r.prior.slot < 0 || r.later.slot < 0) continue;
          for (int s = 0; s < Slots; s++) begin
            write_record x;
            if (!hist.used[s]) continue;
            x = hist.node[s];
            if (x == r.prior || x == r.later || (x.mask & r.bytes) == '0) continue;
            if (r.owner >= 0 && x.source == r.owner) continue;
            if (ordered(hist, r.prior, x) && ordered(hist, x, r.later)) begin
              fail($sformatf("word %012h: %s lies between %s and the atomic %s", hist.addr,
                             describe(x), describe(r.prior), describe(r.later)));
              return;
            end
            if (ordered(hist, r.prior, x) && !ordered(hist, r.later, x))
              changed |= add_order(hist, r.later, x, "atomicity");
            else if (ordered(hist, x, r.later) && !ordered(hist, x, r.prior))
              changed |= add_order(hist, x, r.prior, "atomicity");
          end
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // OBSERVATIONS
    // ---------------------------------------------------------------------------
    write_record picked[WordBytes];
    write_record candidates[WordBytes][$];
    bit sure[WordBytes];  // the byte came from one of its candidates
    bit escape[WordBytes];  // a retired write or a reset base may have given the byte
    bit refused[WordBytes];  // already failed
    bit base_read[WordBytes];  // no live write matches, the reset base is taken
    byte_mask_t keep_wild;

    // Slots of the live writes that cover byte b
    function slot_mask_t covering(word_history hist, int b);
      slot_mask_t slots = '0;
      for (int s = 0; s < Slots; s++) if (hist.used[s] && hist.node[s].mask[b]) slots[s] = 1'b1;
      return slots;
    endfunction

    // Writes of byte b at or before every write of the set. A write that has
    // left the history could be anywhere, so the set then bounds nothing.
    function slot_mask_t below_all(word_history hist, int b, write_record set[$]);
      slot_mask_t common = covering(hist, b);
      if (set.size() == 0) return '0;
      foreach (set[i]) begin
        slot_mask_t upto;
        if (set[i] == null || set[i].slot < 0) return '0;
        upto = hist.pred[set[i].slot];
        upto[set[i].slot] = 1'b1;
        common &= upto;
      end
      return common;
    endfunction

    // Writes of byte b after every write of the set
    function slot_mask_t above_all(word_history hist, int b, write_record set[$]);
      slot_mask_t common = covering(hist, b);
      if (set.size() == 0) return '0;
      foreach (set[i]) begin
        if (set[i] == null || set[i].slot < 0) return '0;
        common &= hist.succ[set[i].slot];
      end
      return common;
    endfunction

    function slot_mask_t last_of(word_history hist, slot_mask_t set);
      slot_mask_t last = set;
      for (int s = 0; s < Slots; s++) if (set[s] && (hist.succ[s] & set) != '0) last[s] = 1'b0;
      return last;
    endfunction

    function slot_mask_t first_of(word_history hist, slot_mask_t set);
      slot_mask_t first = set;
      for (int s = 0; s < Slots; s++) if (set[s] && (hist.pred[s] & set) != '0) first[s] = 1'b0;
      return first;
    endfunction

    // Whatever the source's last access of byte b returned is at or before w,
    // and so is every write before all that it may have returned.
    function void after_seen(word_history hist, int unsigned source, int b, write_record w, string why);
      slot_mask_t last;
      if (source >= Observers || w == null || w.slot < 0) return;
      last = last_of(hist, below_all(hist, b, hist.seen[source][b]));
      for (int s = 0; s < Slots; s++) if (last[s]) void'(add_order(hist, hist.node[s], w, why));
    endfunction

    // Byte b from u and byte c from v at one point of the order: no write of
    // b lies after u and at or before v, and no write of c after v and at or
    // before u.
    function bit one_point(word_history hist, int b, write_record u, int c, write_record v,
                           slot_mask_t cover_b, slot_mask_t cover_c);
      slot_mask_t upto_u = hist.pred[u.slot];
      slot_mask_t upto_v = hist.pred[v.slot];
      if (u == v) return 1'b1;
      upto_u[u.slot] = 1'b1;
      upto_v[v.slot] = 1'b1;
      if ((hist.succ[u.slot] & upto_v & cover_b) != '0) return 1'b0;
      if ((hist.succ[v.slot] & upto_u & cover_c) != '0) return 1'b0;
      return 1'b1;
    endfunction

    // The observer's last reads of byte b bound what it may read next: a
    // write ordered before every write that the last read may have returned
    // is older than what it saw.
    function bit below_seen(word_history hist, int unsigned observer, int b, write_record w);
      if (observer >= Observers || hist.seen[observer][b].size() == 0) return 1'b0;
      foreach (hist.seen[observer][b][i]) begin
        write_record u = hist.seen[observer][b][i];
        if (u == w || !ordered(hist, w, u)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function string list_writes(write_record found[$]);
      string text = "";
      foreach (found[i]) text = {text, i == 0 ? "" : ", ", $sformatf("#%0d", found[i].id)};
      return text;
    endfunction

    function bit listed(write_record set[$], write_record w);
      if (w == null) return 1'b0;
      foreach (set[i]) if (set[i] == w) return 1'b1;
      return 1'b0;
    endfunction

    // A read of bytes of the word by observer, taking effect in [start, finish].
    // value holds the bytes in their lanes. picked[] names the write of each
    // byte where exactly one is left. from_buffer marks a load, which may take
    // bytes from its own store buffer.
    function void observe(word_history hist, int unsigned observer, byte_mask_t bytes, word_t value,
                          longint unsigned start, longint unsigned finish, string origin,
                          bit from_buffer = 1'b0);
      slot_mask_t covers[WordBytes];
      int unsigned matched[WordBytes];
      write_record own[WordBytes];
      write_record buffered[WordBytes];
      bit placed[WordBytes];
      slot_mask_t early[WordBytes];
      slot_mask_t late[WordBytes];
      for (int b = 0; b < WordBytes; b++) picked[b] = null;
      muted = 1'b0;
      if (bytes == '0) return;

      // The observer's own last write of each byte comes before its read in
      // program order. Store buffer forwarding gives a load that write and no
      // older one, and only while it may still be in the buffer.
      for (int b = 0; b < WordBytes; b++) begin
        own[b] = null;
        buffered[b] = null;
        if (observer < Observers && hist.youngest[observer][b] != null && hist.youngest[observer][b].slot >= 0)
          own[b] = hist.youngest[observer][b];
        if (from_buffer && own[b] != null && own[b].hi >= start) buffered[b] = own[b];
      end

      // writes that may have produced each byte
      for (int b = 0; b < WordBytes; b++) begin
        write_record found[$];
        candidates[b].delete();
        refused[b] = 1'b0;
        sure[b] = 1'b0;
        escape[b] = 1'b0;
        base_read[b] = 1'b0;
        covers[b] = covering(hist, b);
        matched[b] = 0;
        if (!bytes[b]) continue;
        for (int s = 0; s < Slots; s++) begin
          write_record w;
          if (!hist.used[s]) continue;
          w = hist.node[s];
          if (w.mask[b] && w.data[b*8+:8] == value[b*8+:8]) found.push_back(w);
        end
        matched[b] = found.size();
        escape[b] = hist.wild[b] || retired_match(hist, b, value, start);
        foreach (found[i])
        if (could_read(hist, observer, b, found[i], start, finish, own[b])) candidates[b].push_back(found[i]);
        if (candidates[b].size() > 0) continue;
        if (found.size() == 0 && hist.wild[b]) begin
          base_read[b] = 1'b1;
        end else if (!escape[b]) begin
          if (found.size() == 0)
            fail($sformatf("word %012h byte %0d: %s read %02h, which no write that it may still see produced (word read %016h)",
                           hist.addr, b, origin, value[b*8+:8], value));
          else
            fail($sformatf("word %012h byte %0d: %s read %02h, which only writes that it may no longer see produced (%s, word read %016h)",
                           hist.addr, b, origin, value[b*8+:8], list_writes(found), value));
          refused[b] = 1'b1;
        end
      end

      // One aligned read takes every byte at one point of the coherence
      // order. A candidate of one byte stays only while every other byte has
      // a candidate at a point consistent with it. A byte that a retired
      // write or a reset base may have given narrows the others not at all,
      // and neither does one that the store buffer may have given.
      for (int round = 0; round < 2 * WordBytes; round++) begin
        bit changed = 1'b0;
        for (int b = 0; b < WordBytes; b++) begin
          write_record keep[$];
          if (!bytes[b] || candidates[b].size() == 0) continue;
          foreach (candidates[b][i]) begin
            write_record u = candidates[b][i];
            bit fits = 1'b1;
            if (u == buffered[b]) begin
              keep.push_back(u);
              continue;
            end
            for (int c = 0; c < WordBytes && fits; c++) begin
              bit supported = 1'b0;
              if (c == b || !bytes[c] || escape[c] || candidates[c].size() == 0) continue;
              foreach (candidates[c][j]) begin
                write_record v = candidates[c][j];
                if (v == buffered[c] || one_point(hist, b, u, c, v, covers[b], covers[c])) begin
                  supported = 1'b1;
                  break;
                end
              end
              fits = supported;
            end
            if (fits) keep.push_back(u);
          end
          if (keep.size() == candidates[b].size()) continue;
          changed = 1'b1;
          if (keep.size() == 0 && !escape[b]) begin
            fail($sformatf("word %012h byte %0d: %s read %016h, but no single point of the order gives this byte from any of %s together with the other bytes",
                           hist.addr, b, origin, value, list_writes(candidates[b])));
            refused[b] = 1'b1;
          end
          candidates[b] = keep;
        end
        if (!changed) break;
      end

      // what is left of each byte
      keep_wild = '0;
      for (int b = 0; b < WordBytes; b++) begin
        if (!bytes[b] || refused[b]) continue;
        if (candidates[b].size() > 0 && hist.wild[b] && base_possible(hist, b, start)) begin
          // the base left by the reset may hold the same value, so the byte stays wild
          ambiguous_bytes++;
          keep_wild[b] = 1'b1;
        end else if (candidates[b].size() > 0) begin
          // a single match keeps the older rule that a retired write does not compete with it
          sure[b] = matched[b] == 1 || !retired_match(hist, b, value, start);
          if (candidates[b].size() == 1 && sure[b]) picked[b] = candidates[b][0];
          else ambiguous_bytes++;
        end else if (base_read[b] || hist.wild[b]) begin
          // A wild byte whose matching writes were all ruled out holds the
          // value the reset left, so it gets a base as an unmatched one does.
          base_read[b] = 1'b1;
          picked[b] = rebase(hist, b, value);
          sure[b] = 1'b1;
        end
      end

      // Bytes that the array gave at the read's point: a picked byte, or one
      // whose candidates are all known and none of them may be buffered.
      // early[] holds writes of the byte at or before the point, late[]
      // writes of it after the point.
      for (int b = 0; b < WordBytes; b++) begin
        write_record one[$];
        placed[b] = 1'b0;
        early[b] = '0;
        late[b] = '0;
        if (picked[b] != null) begin
          if (picked[b].slot < 0 || picked[b] == buffered[b]) continue;
          one.push_back(picked[b]);
        end else begin
          if (!bytes[b] || refused[b] || !sure[b] || keep_wild[b] || candidates[b].size() < 2) continue;
          if (listed(candidates[b], buffered[b])) continue;
          one = candidates[b];
        end
        early[b] = below_all(hist, b, one);
        late[b] = above_all(hist, b, one);
        placed[b] = early[b] != '0 || late[b] != '0;
      end

      // One point for the placed bytes: a write at or before one byte's
      // point that covers another byte precedes that byte's picked write,
      // and every write at or before the point precedes every write after it.
      for (int c = 0; c < WordBytes; c++) begin
        slot_mask_t upto;
        if (!placed[c]) continue;
        upto = last_of(hist, early[c]);
        for (int b = 0; b < WordBytes; b++) begin
          slot_mask_t later;
          if (b == c || !placed[b]) continue;
          if (picked[b] != null) begin
            slot_mask_t covered = last_of(hist, early[c] & covers[b]);
            for (int s = 0; s < Slots; s++)
            if (covered[s] && hist.node[s] != picked[b])
              void'(add_order(hist, hist.node[s], picked[b], {origin, " at one point of the order"}));
          end
          later = first_of(hist, late[b]);
          for (int s = 0; s < Slots; s++) begin
            if (!upto[s]) continue;
            for (int x = 0; x < Slots; x++)
            if (later[x] && x != s) void'(add_order(hist, hist.node[s], hist.node[x], {origin, " at one point of the order"}));
          end
        end
      end

      // coherence and visibility of each byte
      for (int b = 0; b < WordBytes; b++) begin
        write_record w = picked[b];
        if (!placed[b]) continue;

        // the observer's own last write of the byte was visible unless it was forwarded
        if (!base_read[b] && own[b] != null && own[b].slot >= 0 && !listed(candidates[b], own[b]) && own[b] != w) begin
          if (w != null) void'(add_order(hist, own[b], w, {origin, " after its own last write"}));
          visible_by(hist, own[b], finish, {origin, ", which did not return its own last write,"});
        end

        // several candidates: the writes before all of them were visible
        if (w == null) begin
          slot_mask_t upto = last_of(hist, early[b]);
          for (int s = 0; s < Slots; s++) if (upto[s]) visible_by(hist, hist.node[s], finish, origin);
          continue;
        end

        after_seen(hist, observer, b, w, {origin, " after an earlier access of the same observer"});
        for (int s = 0; s < Slots; s++) begin
          write_record x;
          if (!hist.used[s]) continue;
          x = hist.node[s];
          if (x == w || !x.mask[b] || x.hi >= start) continue;
          void'(add_order(hist, x, w, {origin, " after a write was visible"}));
        end
        visible_by(hist, w, finish, origin);
      end

      // a picked byte that the buffer may have given still follows what was visible
      for (int b = 0; b < WordBytes; b++) begin
        write_record w = picked[b];
        if (w == null || w.slot < 0 || w != buffered[b]) continue;
        after_seen(hist, observer, b, w, {origin, " after an earlier access of the same observer"});
        for (int s = 0; s < Slots; s++) begin
          write_record x;
          if (!hist.used[s]) continue;
          x = hist.node[s];
          if (x == w || !x.mask[b] || x.hi >= start) continue;
          void'(add_order(hist, x, w, {origin, " after a write was visible"}));
        end
      end

      // the observer's new lower bound: what this read may have returned
      if (observer < Observers)
      for (int b = 0; b < WordBytes; b++) begin
        write_record bound[$];
        if (!bytes[b] || refused[b] || !sure[b]) continue;
        foreach (candidates[b][i]) if (candidates[b][i].slot >= 0) bound.push_back(candidates[b][i]);
        if (picked[b] != null && picked[b].slot >= 0 && candidates[b].size() == 0) bound.push_back(picked[b]);
        if (bound.size() > 0) hist.seen[observer][b] = bound;
      end
      apply_rmw(hist);
      hist.wild &= ~bytes | keep_wild;
    endfunction

    // No write of the byte was visible before start, so the value left by a
    // reset may still be read.
    function bit base_possible(word_history hist, int b, longint unsigned start);
      for (int s = 0; s < Slots; s++)
      if (hist.used[s] && hist.node[s].mask[b] && hist.node[s].hi < start) return 1'b0;
      return 1'b1;
    endfunction

    // own is the observer's last write of the byte, which program order puts
    // at or before whatever it reads.
    function bit could_read(word_history hist, int unsigned observer, int b, write_record w,
                            longint unsigned start, longint unsigned finish, write_record own = null);
      if (below_seen(hist, observer, b, w)) return 1'b0;
      if (own != null && own != w && ordered(hist, w, own)) return 1'b0;
      if (w.lo > finish && !(observer < MaxThreads && w.source == observer)) return 1'b0;
      for (int s = 0; s < Slots; s++) begin
        write_record x;
        if (!hist.used[s]) continue;
        x = hist.node[s];
        if (x != w && x.mask[b] && x.hi < start && ordered(hist, w, x)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // The byte's value before a reset that lost the line becomes a new base.
    function write_record rebase(word_history hist, int b, word_t value);
      write_record base = new_node(hist, SourceHome, byte_mask_t'(1 << b), value, 0, 0,
                                "value left after a reset");
      for (int s = 0; s < Slots; s++)
      if (hist.used[s] && hist.node[s] != base && hist.node[s].mask[b])
        void'(add_order(hist, base, hist.node[s], "reset base"));
      return base;
    endfunction

    // A retired write may still be returned by a read that started before it
    // was overwritten.
    function bit retired_match(word_history hist, int b, word_t value, longint unsigned start);
      foreach (hist.retired[i]) begin
        write_record w = hist.retired[i];
        if (w.mask[b] && w.data[b*8+:8] == value[b*8+:8] && start <= w.superseded) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A write of source into the word, after its own earlier writes and after
    // what the source itself last saw. Bytes left by a reset stay wild,
    // because a read may return their base value until the write is visible,
    // and rebase orders that value first.
    function write_record add_write(word_history hist, int unsigned source, byte_mask_t mask, word_t data,
                                 longint unsigned lo, longint unsigned hi, string origin);
      write_record w;
      if (mask == '0) return null;
      w = new_node(hist, source, mask, data, lo, hi, origin);
      writes_seen++;
      if (mask == '1) hist.poison_live = 1'b0;
      for (int b = 0; b < WordBytes; b++) begin
        if (!mask[b]) continue;
        if (source < Observers) begin
          write_record last = hist.youngest[source][b];
          if (last != null && last.slot >= 0)
            void'(add_order(hist, last, w, {origin, " after its source's earlier write"}));
          after_seen(hist, source, b, w, {origin, " after its source's earlier access"});
        end
        for (int s = 0; s < Slots; s++) begin
          if (!hist.used[s] || hist.node[s] == w || !hist.node[s].mask[b]) continue;
          if (hist.node[s].hi < lo) void'(add_order(hist, hist.node[s], w, {origin, " after an older visible write"}));
        end
        if (source < Observers) begin
          hist.seen[source][b] = '{w};
          hist.youngest[source][b] = w;
        end
      end
      apply_rmw(hist);
      return w;
    endfunction

    // ---------------------------------------------------------------------------
    // CORE OPERATIONS
    // ---------------------------------------------------------------------------
    function bit is_misaligned(mkl1_core_op op);
      return op.op inside {OpLoad, OpLr, OpSc, OpAmo} && misaligned(op.size, op.addr[2:0]);
    endfunction

    function int unsigned size_bytes(size_e size);
      return 1 << size;
    endfunction

    function word_t extend(word_t raw, size_e size, bit sign_extend);
      int unsigned bits = size_bytes(size) * 8;
      word_t mask = bits == 64 ? '1 : (word_t'(1) << bits) - 1;
      word_t value = raw & mask;
      if (sign_extend && bits < 64 && value[bits-1]) value |= ~mask;
      return value;
    endfunction

    function word_t amo_result(amo_e amo, size_e size, word_t old_value, word_t operand);
      longint signed a;
      longint signed b;
      longint unsigned ua;
      longint unsigned ub;
      word_t r;
      if (size == SizeWord) begin
        a = longint'(signed'(old_value[31:0]));
        b = longint'(signed'(operand[31:0]));
        ua = {32'h0, old_value[31:0]};
        ub = {32'h0, operand[31:0]};
      end else begin
        a = signed'(old_value);
        b = signed'(operand);
        ua = old_value;
        ub = operand;
      end
      case (amo)
        AmoSwap: r = operand;
        AmoAdd: r = old_value + operand;
        AmoAnd: r = old_value & operand;
        AmoOr: r = old_value | operand;
        AmoXor: r = old_value ^ operand;
        AmoMin: r = a < b ? old_value : operand;
        AmoMax: r = a > b ? old_value : operand;
        AmoMinu: r = ua < ub ? old_value : operand;
        AmoMaxu: r = ua > ub ? old_value : operand;
        default: r = operand;
      endcase
      return r;
    endfunction

    virtual function void start(mkl1_tb_config settings);
      int value;
      this.settings = settings;
      if ($value$plusargs("ref_sc_must_succeed=%d", value)) sc_must_succeed = value != 0;
      if ($value$plusargs("ref_poison_peer_writes=%d", value)) poison_peer_needed = value;
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
      now = cycle;
      if (op.op inside {OpLoad, OpStore, OpLr, OpSc, OpAmo}) data_accesses++;
      if (op.op inside {OpLoad, OpStore, OpLr, OpSc, OpAmo, OpPrefetchR, OpPrefetchW, OpCboClean, OpCboInval})
        set_activity[line_of(op.addr)] = cycle;
    endfunction

    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
      now = cycle;
      muted = 1'b0;
      if (outcome == OutPark) begin
        if (!park_read_start.exists(op.id)) park_read_start[op.id] = op.accept_cycle;
        return;
      end
      if (outcome != OutComplete) return;
      if ($isunknown(op.result) || $isunknown(op.error)) begin
        fail($sformatf("%s completed with unknown data or error bits", op.image()));
        return;
      end
      complete(op, cycle);
      if (park_read_start.exists(op.id)) park_read_start.delete(op.id);
    endfunction

    // A parked load may take its data at the fill, before it is accepted again.
    function longint unsigned read_start(mkl1_core_op op);
      if (park_read_start.exists(op.id)) return park_read_start[op.id];
      return op.accept_cycle;
    endfunction

    function void complete(mkl1_core_op op, longint unsigned cycle);
      int unsigned t = op.thread;
      word_history hist;
      string origin = op.image();
      byte_mask_t bytes;
      word_t lanes;
      longint unsigned start = read_start(op);

      // ops without data
      if (op.op inside {OpFence, OpPrefetchR, OpPrefetchW, OpCboClean, OpCboInval}) begin
        if (op.error) fail($sformatf("%s completed with the error flag", origin));
        if (op.result != '0) fail($sformatf("%s completed with data %016h, expected 0", origin, op.result));
        if (op.op != OpPrefetchR && op.op != OpPrefetchW) all_visible(t, cycle, origin);
        if (op.op inside {OpCboClean, OpCboInval}) cbo_cycle[line_of(op.addr)] = cycle;
        return;
      end

      if (is_misaligned(op)) begin
        if (!op.error) fail($sformatf("%s is misaligned and completed without the error flag", origin));
        // a misaligned SC still ends the reservation
        if (op.op == OpSc) reserved[t] = 1'b0;
        return;
      end

      hist = cell_of(op.addr);
      bytes = op.op == OpStore ? op.mask : size_mask(op.size, op.addr[2:0]);

      // store
      if (op.op == OpStore) begin
        write_record w;
        if (op.error) fail($sformatf("%s completed with the error flag", origin));
        w = add_write(hist, t, op.mask, op.data, op.accept_cycle, Never, origin);
        if (w != null) unperformed[t].push_back(w);
        return;
      end

      if (hist.peer_after_poison) poison_peer_reads++;

      // SC
      if (op.op == OpSc) begin
        if (op.error) begin
          if (!poison_may_stand(hist, start))
            fail($sformatf("%s completed with the error flag, and no poison may stand in this word", origin));
          reserved[t] = 1'b0;
          return;
        end
        all_visible(t, cycle, origin);
        check_sc(op, hist, bytes, cycle);
        reserved[t] = 1'b0;
        return;
      end

      // the read of a load, LR or AMO
      if (op.error) begin
        if (!poison_may_stand(hist, start))
          fail($sformatf("%s completed with the error flag, and no poison may stand in this word", origin));
        if (op.op == OpLr || op.op == OpAmo) all_visible(t, cycle, origin);
        // such an LR leaves the thread's reservation as it was, on any line
        return;
      end
      if (op.result != extend(op.result, op.size, op.op == OpAmo ? op.size == SizeWord : op.sign_extend))
        fail($sformatf("%s returned %016h, which is not extended by its size and sign", origin, op.result));
      lanes = op.result << (8 * op.addr[2:0]);
      if (op.op != OpLoad) all_visible(t, cycle, origin);
      reads_checked++;
      observe(hist, t, bytes, lanes, start, cycle, origin, op.op == OpLoad);
      if (hist.poison_live && settings != null && settings.secded && !poison_may_be_gone(hist, cycle)) begin
        bit older = 1'b1;
        for (int b = 0; b < WordBytes; b++)
        // a byte of the reader's own store pending at the fill may come from its store buffer
        if (bytes[b] && (picked[b] == null || picked[b].id >= hist.poison_from ||
                         (picked[b].source == t && picked[b].hi > hist.poison_cycle)))
          older = 1'b0;
        if (older) fail($sformatf("%s returned data of a word that arrived poisoned, without the error flag", origin));
      end

      if (op.op == OpLr) begin
        reserved[t] = 1'b1;
        reserved_line[t] = line_of(op.addr);
        reserved_word[t] = hist.addr;
        reserved_from[t] = op.accept_cycle;
        reserved_done[t] = cycle;
        for (int b = 0; b < WordBytes; b++) reserved_read[t][b] = bytes[b] ? picked[b] : null;
      end

      // the write of an AMO
      if (op.op == OpAmo) begin
        write_record read_from[WordBytes];
        write_record w;
        word_t old_value = extend(op.result, op.size, 1'b0);
        word_t operand = op.data >> (8 * op.addr[2:0]);
        word_t new_value = amo_result(op.amo, op.size, old_value, operand);
        for (int b = 0; b < WordBytes; b++) read_from[b] = picked[b];
        w = add_write(hist, t, bytes, new_value << (8 * op.addr[2:0]), op.accept_cycle,
                      cycle + RmwWriteSlack, origin);
        for (int b = 0; b < WordBytes; b++) begin
          if (!bytes[b] || read_from[b] == null || read_from[b].slot < 0) continue;
          add_rmw(hist, read_from[b], w, byte_mask_t'(1 << b), -1);
        end
        apply_rmw(hist);
      end
    endfunction

    // Stores of a thread that were still pending when the poisoned fill
    // arrived may have replaced the whole word since, which ends the poison.
    // The store buffer coalesces them into one word entry, so their bytes
    // count together.
    function bit poison_may_be_gone(word_history hist, longint unsigned cycle);
      byte_mask_t pending[MaxThreads];
      for (int t = 0; t < MaxThreads; t++) pending[t] = '0;
      for (int s = 0; s < Slots; s++) begin
        write_record w;
        if (!hist.used[s]) continue;
        w = hist.node[s];
        if (w.source < MaxThreads && w.hi > hist.poison_cycle && w.lo <= cycle) pending[w.source] |= w.mask;
      end
      for (int t = 0; t < MaxThreads; t++) if (pending[t] == '1) return 1'b1;
      return 1'b0;
    endfunction

    // A read that started at start may find poison while this cache's copy
    // may hold it and no full-word write made after the poison was visible
    // by then, or when a clean fill replaced a poisoned copy only after the
    // read started.
    function bit poison_may_stand(word_history hist, longint unsigned start);
      if (hist.poison_seen && hist.poison_cleared >= start) return 1'b1;
      if (!hist.poisoned) return 1'b0;
      for (int s = 0; s < Slots; s++) begin
        write_record w;
        if (!hist.used[s]) continue;
        w = hist.node[s];
        if (w.source != SourceHome && w.mask == '1 && w.lo >= hist.poison_cycle && w.hi < start) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void add_rmw(word_history hist, write_record prior_write, write_record later_write, byte_mask_t bytes,
                          int owner);
      atomic_pair r = new();
      r.prior = prior_write;
      r.later = later_write;
      r.bytes = bytes;
      r.owner = owner;
      hist.rmw.push_back(r);
      void'(add_order(hist, prior_write, later_write, "atomic pair"));
    endfunction

    // FENCE, LR, SC, AMO and CBO complete only after every older store of
    // their thread is visible.
    function void all_visible(int unsigned t, longint unsigned cycle, string origin);
      for (int i = 0; i < unperformed[t].size(); i++) begin
        write_record w = unperformed[t][i];
        if (w.slot >= 0) visible_by(w.hist, w, cycle, {origin, " (older stores of its thread)"});
      end
      unperformed[t].delete();
    endfunction

    function void check_sc(mkl1_core_op op, word_history hist, byte_mask_t bytes, longint unsigned cycle);
      int unsigned t = op.thread;
      line_addr_t line = line_of(op.addr);
      string origin = op.image();
      bit held = reserved[t] && reserved_line[t] == line;
      if (op.result > 1) begin
        fail($sformatf("%s returned %016h, expected 0 or 1", origin, op.result));
        return;
      end

      // failed SC: no write, and only allowed where something may have cleared the reservation
      if (op.result == 1) begin
        sc_fail++;
        if (sc_must_succeed && held && !reservation_may_clear(t, line, cycle))
          fail($sformatf("%s failed although nothing cleared the reservation of the LR completed at %0d",
                         origin, reserved_done[t]));
        return;
      end

      sc_success++;
      if (!held) begin
        fail($sformatf("%s succeeded without a reservation on its line", origin));
      end else if (unique_answer_cycle.exists(line) && unique_answer_cycle[line] > reserved_done[t] &&
                   unique_answer_cycle[line] < op.accept_cycle) begin
        fail($sformatf("%s succeeded although a SnpUnique to the line was answered at %0d, after its LR",
                       origin, unique_answer_cycle[line]));
      end
      begin
        write_record w = add_write(hist, t, bytes, op.data, op.accept_cycle, cycle + RmwWriteSlack, origin);
        if (held && reserved_word[t] == hist.addr) begin
          for (int b = 0; b < WordBytes; b++) begin
            write_record r = reserved_read[t][b];
            if (!bytes[b] || r == null || r.slot < 0) continue;
            add_rmw(hist, r, w, byte_mask_t'(1 << b), int'(t));
          end
          apply_rmw(hist);
        end
      end
    endfunction

    // Anything that the ports show and that could clear the reservation.
    function bit reservation_may_clear(int unsigned t, line_addr_t line, longint unsigned cycle);
      longint unsigned from = reserved_from[t];
      longint unsigned quiet = from > SetQuietCycles ? from - SetQuietCycles : 0;
      int unsigned set = settings == null ? 0 : int'(line % settings.sets);
      sc_held++;
      if (seen_reset && last_reset >= quiet) return 1'b1;
      if (snoop_cycle.exists(line) && snoop_cycle[line] >= quiet) return 1'b1;
      if (cbo_cycle.exists(line) && cbo_cycle[line] >= quiet) return 1'b1;
      if (line_written_back.exists(line) && line_written_back[line] >= quiet) return 1'b1;
      foreach (set_activity[other]) begin
        if (other != line && settings != null && int'(other % settings.sets) == set &&
            set_activity[other] >= quiet)
          return 1'b1;
      end
      for (int w = 0; w < WordsPerLine; w++) begin
        paddr_t key = line_base(line) | paddr_t'(w * 8);
        word_history hist;
        if (!words.exists(key)) continue;
        hist = words[key];
        for (int s = 0; s < Slots; s++) begin
          if (!hist.used[s]) continue;
          if (hist.node[s].source != t && hist.node[s].source != SourceHome && hist.node[s].hi >= quiet)
            return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // ---------------------------------------------------------------------------
    // PEER AND LINKS
    // ---------------------------------------------------------------------------
    virtual function void peer_access(mkl1_peer_op op);
      word_history hist;
      string origin;
      now = op.cycle;
      if (op.kind == PeerEvict) return;
      data_accesses++;
      hist = cell_of(op.addr);

      // The peer's copy of a word that the home holds poisoned is undefined,
      // and the peer has no error flag to show it.
      if (op.kind == PeerRead) begin
        origin = $sformatf("peer read of %012h at %0d", op.addr, op.cycle);
        if (hist.home_poison) begin
          peer_reads_unchecked++;
          return;
        end
        reads_checked++;
        observe(hist, SourcePeer, '1, op.result, op.cycle, op.cycle, origin);
        return;
      end

      // A peer write is kept in any case. Only a full-word write ends poison.
      origin = $sformatf("peer write of %012h at %0d", op.addr, op.cycle);
      if (hist.home_poison) begin
        peer_reads_unchecked++;
      end else if (op.mask != '1) begin
        reads_checked++;
        observe(hist, SourcePeer, ~op.mask, op.result, op.cycle, op.cycle, origin);
      end
      if (hist.poison_seen) begin
        hist.peer_after_poison = 1'b1;
        poison_peer_writes++;
      end
      void'(add_write(hist, SourcePeer, op.mask, op.data, op.cycle, op.cycle, origin));
      if (op.mask == '1) hist.home_poison = 1'b0;
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
      line_addr_t line = msg.line;
      now = msg.cycle;
      line_traffic[line] = msg.cycle;
      case (msg.link)
        LinkReq: begin
          if (msg.req.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique}) request_cycle[line] = msg.cycle;
          // a second miss request for a line whose data has not come is a second MSHR on it
          if (msg.req.op inside {ReqReadShared, ReqReadUnique}) begin
            if (open_request.exists(line))
              fail($sformatf("%s for line %011h at %0d while its read of cycle %0d has had no data",
                             msg.req.op.name(), line, msg.cycle, open_request[line]));
            open_request[line] = msg.cycle;
          end
          if (msg.req.op inside {ReqReadShared, ReqReadUnique}) set_activity[line] = msg.cycle;
          // A WriteBack gives the line up, so nothing of it is left here to
          // write back until the home grants the line again.
          if (msg.req.op inside {ReqWriteBack, ReqWriteClean}) begin
            if (given_up.exists(line)) begin
              muted = 1'b0;
              fail($sformatf("%s for line %011h at %0d follows its WriteBack at %0d with no grant of the line since",
                             msg.req.op.name(), line, msg.cycle, given_up[line]));
            end
            if (msg.req.op == ReqWriteBack) given_up[line] = msg.cycle;
          end
        end
        LinkL2Rsp: begin
          if (msg.l2_rsp.op == RspComp) given_up.delete(line);
        end
        LinkSnp: begin
          snoop_cycle[line] = msg.cycle;
          pending_snoop_op[line] = msg.snp.op;
        end
        LinkL1Rsp: begin
          if (msg.l1_rsp.op == L1RspSnpResp && pending_snoop_op.exists(line) &&
              pending_snoop_op[line] == SnpUnique)
            unique_answer_cycle[line] = msg.cycle;
        end
        LinkL2Dat: begin
          set_activity[line] = msg.cycle;
          given_up.delete(line);
          if (msg.l2_dat.beat) open_request.delete(line);
          snapshot(line, msg.l2_dat.beat, msg.l2_dat.data, msg.l2_dat.poison, 1'b1,
                   request_cycle.exists(line) ? request_cycle[line] : 0, msg.cycle,
                   $sformatf("CompData beat %0d of line %011h at %0d", msg.l2_dat.beat, line, msg.cycle));
        end
        LinkL1Dat: begin
          longint unsigned start = 0;
          if (msg.l1_dat.op == L1DatSnoop && snoop_cycle.exists(line)) start = snoop_cycle[line];
          else line_written_back[line] = msg.cycle;
          snapshot(line, msg.l1_dat.beat, msg.l1_dat.data, msg.l1_dat.poison, 1'b0, start, msg.cycle,
                   $sformatf("%s beat %0d of line %011h at %0d",
                             msg.l1_dat.op == L1DatSnoop ? "snoop data" : "write-back data",
                             msg.l1_dat.beat, line, msg.cycle));
        end
        default: ;
      endcase
    endfunction

    // A line beat is a read of its four words, taken in [start, finish].
    function void snapshot(line_addr_t line, logic beat, beat_data_t data, beat_poison_t poison,
                           bit fill, longint unsigned start, longint unsigned finish, string origin);
      for (int i = 0; i < WordsPerBeat; i++) begin
        paddr_t addr = line_base(line) | paddr_t'((int'(beat) * WordsPerBeat + i) * WordBytes);
        word_history hist = cell_of(addr);
        data_accesses++;

        // A fill is this cache's new copy, and its poison bit the home's.
        if (fill && poison[i]) begin
          hist.poisoned = 1'b1;
          hist.poison_noted = 1'b1;
          hist.poison_seen = 1'b1;
          hist.poison_live = 1'b1;
          hist.poison_from = next_id;
          hist.poison_cycle = finish;
        end else if (fill) begin
          if (hist.poisoned) hist.poison_cleared = finish;
          hist.poisoned = 1'b0;
          hist.poison_noted = 1'b0;
          hist.poison_live = 1'b0;
        end else if (poison[i] && !hist.poison_seen) begin
          muted = 1'b0;
          fail($sformatf("%s word %0d carries poison, but no poison reached word %012h",
                         origin, int'(beat) * WordsPerBeat + i, addr));
        end
        hist.home_poison = poison[i];
        if (poison[i]) continue;
        snapshots_checked++;
        observe(hist, ObserverHome, '1, data[i*64+:64], start, finish,
                $sformatf("%s word %0d", origin, int'(beat) * WordsPerBeat + i));
      end
    endfunction

    // ---------------------------------------------------------------------------
    // RESET AND END OF TEST
    // ---------------------------------------------------------------------------
    virtual function void reset(longint unsigned cycle, bit asserted);
      now = cycle;
      if (!asserted) return;
      seen_reset = 1'b1;
      last_reset = cycle;
      open_request.delete();
      given_up.delete();
      park_read_start.delete();
      for (int t = 0; t < MaxThreads; t++) begin
        reserved[t] = 1'b0;
        unperformed[t].delete();
      end

      // Stores still in a store buffer are lost, and so are writes of lines
      // whose data was on the links just before.
      foreach (words[key]) begin
        word_history hist = words[key];
        line_addr_t line = line_of(key);
        bit lost = line_traffic.exists(line) && line_traffic[line] + ResetReach >= cycle;
        for (int s = 0; s < Slots && !lost; s++) begin
          if (!hist.used[s] || hist.node[s].source >= MaxThreads) continue;
          if (hist.node[s].hi == Never || hist.node[s].hi + ResetReach >= cycle) lost = 1'b1;
        end
        if (lost) restart_word(hist);
      end
    endfunction

    virtual function void l1_line_dropped(line_addr_t line, mesi_e state, longint unsigned cycle);
      now = cycle;
      // E may have become M silently
      if (state == MesiS) return;
      for (int w = 0; w < WordsPerLine; w++) begin
        paddr_t key = line_base(line) | paddr_t'(w * 8);
        if (words.exists(key)) restart_word(words[key]);
      end
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
      line_addr_t held[$];
      now = cycle;
      final_done = 1'b1;
      for (int t = 0; t < MaxThreads; t++) all_visible(t, cycle, "end of test");

      // every write must be at or before the final value of its bytes
      foreach (words[key]) begin
        word_history hist = words[key];
        word_t value;
        string where;
        if (hist.poisoned || hist.home_poison) continue;
        if (state.peer_word(key, value)) where = "peer copy";
        else begin
          value = state.home_word(key);
          where = "home memory";
        end
        observe(hist, ObserverFinal, '1, value, cycle + 1, cycle + 1,
                $sformatf("final %s of %012h", where, key));
      end

      state.l1_lines(held);
      muted = 1'b0;
      if (reads_checked == 0 && data_accesses > 0)
        fail($sformatf("no read was checked in a run with %0d accesses and link words, so it showed nothing about memory order",
                       data_accesses));
      else if (reads_checked == 0) $display("ref: the run accessed no memory, so no read was checked");
      muted = 1'b0;
      if (poison_peer_needed > 0 && (poison_peer_writes < poison_peer_needed || poison_peer_reads < poison_peer_needed))
        fail($sformatf("%0d peer writes to words that poison had reached and %0d reads of them after such a write, expected at least %0d of each",
                       poison_peer_writes, poison_peer_reads, poison_peer_needed));
      $display("ref: %0d reads and %0d link words checked against %0d writes in %0d words",
               reads_checked, snapshots_checked, writes_seen, words.num());
      $display("ref: SC %0d succeeded, %0d failed, %0d checked for success; %0d ambiguous bytes, %0d writes dropped for capacity, %0d lines still listed here",
               sc_success, sc_fail, sc_held, ambiguous_bytes, capacity_drops, held.size());
      if (poison_peer_writes > 0 || peer_reads_unchecked > 0 || poison_peer_needed > 0)
        $display("ref: %0d peer writes to words that poison had reached, %0d core reads of such words after them, %0d peer reads of poisoned words not checked",
                 poison_peer_writes, poison_peer_reads, peer_reads_unchecked);
      if (capacity_drops > 0)
        $display("ref: note, the checker dropped %0d writes for capacity, so their words were checked more weakly",
                 capacity_drops);
      $display("ref: %0d errors", errors);
    endfunction
  endclass

  function automatic mkl1_observer make_checker();
    mkl1_ref_checker model = new();
    return model;
  endfunction

endpackage
