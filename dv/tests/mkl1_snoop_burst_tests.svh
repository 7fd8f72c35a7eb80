  // ---------------------------------------------------------------------------
  // DIRTY SNOOP BURSTS
  // ---------------------------------------------------------------------------
  // Each round makes its lines dirty (or clean or absent where the variant
  // says) and has the home recall them all in cycle T, BurstLead cycles
  // after its last setup request completed, so no hold is left. The home sends a snoop in every cycle in which it holds a
  // snoop credit, so the first snoops go out back to back from c0 = T + 1
  // and the rest as credits come back. The lines are recalled in order of
  // their addresses, which is the order of the home's snoops. Every snoop of
  // a round is checked against its own bound as the interface counts it.
  // The home gives the most credits the interface allows on the links
  // toward it, so its credit pace never delays an answer.
  typedef enum int {
    BurstPlain,  // four dirty lines, a peer write of another dirty line beside, other threads busy
    BurstCredit,  // six dirty lines, the last two sent as credits come back
    BurstClean,  // clean and absent lines between the dirty ones
    BurstWbBeat,  // write-back data of another line starting around the first transfer
    BurstWbOwed,  // write-backs of two other lines announced around the burst
    BurstRmw,  // AMOs and SCs on the snooped sets, LR reservations, a thread woken by a fill there
    BurstMerge,  // byte and half-word stores of other threads into the snooped lines
    BurstAmo  // AMOs of other threads to the snooped lines, their write halves queued behind others at c0
  } burst_variant_e;

  typedef enum int {
    BurstWarm,
    BurstPrep,
    BurstPrepWait,
    BurstWait
  } burst_stage_e;

  localparam int unsigned BurstLead = 64;  // T after the last setup request, so a miss can be taken 54 cycles ahead of it
  localparam int unsigned BurstQuiet = 60;  // a round lasts at least this long after T
  localparam int unsigned BurstLines = 6;
  localparam int unsigned BurstCredits = 31;  // most credits a link toward the home may give
  localparam int unsigned BurstFillLead = 50;  // a miss taken this long before T is filled around c0
  localparam int unsigned BurstParts = 3;
  localparam int unsigned BurstRun = L2SnpCredits < 4 ? L2SnpCredits : 4;  // snoops sent one a cycle from c0

  // Role of each recalled line in a round with clean lines: d dirty,
  // c clean and present, a absent.
  localparam int unsigned BurstPatternCount = 7;

  function automatic string burst_pattern(int unsigned index);
    case (index)
      0: return "dcdd";
      1: return "ddcdd";
      2: return "dadcd";
      3: return "cdddd";
      4: return "ddddc";
      5: return "dcdcdd";
      default: return "ddadcd";
    endcase
  endfunction

  class snoop_burst_test extends bound_program;
    burst_variant_e variants[$];
    snoop_case_watch events;
    burst_stage_e stage;
    longint unsigned round_start;
    longint unsigned fire_at;  // T
    int unsigned round;

    // the sweep: one entry per round
    burst_variant_e round_variant[$];
    int first_offset[$];
    int second_offset[$];
    int round_pass[$];
    mkl1_core_op wait_ops[$];

    // lines of the round
    paddr_t lines[$];
    string roles;
    paddr_t busy_lines[MaxThreads];
    paddr_t far_lines[3];
    paddr_t reserved_line;  // LR of thread 2, then its SC, on the first line's set
    paddr_t amo_line;  // AMO of thread 4 on the third line's set
    paddr_t woken_line;  // thread 5 parks on it and is woken by its fill

    // recalls to send
    line_addr_t recall_lines[$];
    bit recall_shared[$];
    longint unsigned recall_at[$];

    // figures
    int unsigned count[3];
    int unsigned worst[3];
    int unsigned over;
    int unsigned unanswered;
    int unsigned rounds_of[BurstAmo+1];
    int unsigned reached[BurstAmo+1][BurstParts];
    string first_over;

    virtual function void configure();
      settings.max_cycles = 1_000_000;
      settings.l1_rsp_credits = BurstCredits;
      settings.l1_dat_credits = BurstCredits;
      settings.req_credits = BurstCredits;
      settings.stall_pct = 0;
      settings.link_gap_pct = 0;
      if (threads < 8) fail("this test needs eight threads");
      events = new();
      mkl1_test_registry::add_observer(events);
      for (int t = 0; t < MaxThreads; t++) busy_lines[t] = word_address(18050 + t, (2 + 7 * t) % sets);
      for (int i = 0; i < 3; i++) far_lines[i] = word_address(18060 + i, (58 + 2 * i) % sets);
      foreach (variants[v]) build_sweep(variants[v]);
      stage = BurstWarm;
    endfunction

    function void sweep(burst_variant_e variant, int first_low, int first_high, int second_low, int second_high,
                        int unsigned passes);
      for (int p = 0; p < passes; p++)
      for (int a = first_low; a <= first_high; a++)
      for (int b = second_low; b <= second_high; b++) begin
        round_variant.push_back(variant);
        first_offset.push_back(a);
        second_offset.push_back(b);
        round_pass.push_back(p);
      end
    endfunction

    // Offsets are release cycles relative to T.
    function void build_sweep(burst_variant_e variant);
      case (variant)
        BurstPlain: sweep(variant, -8, 1, 0, 3, 4);  // start of the busy loads; peer write at b - 1, none at 3
        BurstCredit: sweep(variant, -8, 1, 0, 1, 4);  // start of the busy loads; busy AMOs in half
        BurstClean: sweep(variant, 0, BurstPatternCount - 1, -4, 1, 2);  // pattern; start of the busy loads
        BurstWbBeat: sweep(variant, -18, 2, 0, 1, 2);  // CBO.CLEAN or store miss; which of the two
        BurstWbOwed: sweep(variant, -8, 4, 0, 3, 2);  // first CBO.CLEAN; gap to the second
        BurstRmw: sweep(variant, -4, 6, 0, 4, 2);  // SC of the reservation and the woken miss; other AMO and SC
        BurstMerge: sweep(variant, -10, 4, 0, 2, 2);  // first store; gap between the stores
        default: sweep(variant, -8, 2, 0, 2, 2);  // first AMO of a snooped line; gap between them
      endcase
    endfunction

    function int pass();
      return round_pass[round];
    endfunction

    function burst_variant_e variant();
      return round_variant[round];
    endfunction

    function longint unsigned at(int offset);
      return longint'(fire_at) + offset;
    endfunction

    virtual function bit next_recall(longint unsigned cycle, output line_addr_t line, output bit shared);
      line = '0;
      shared = 1'b0;
      if (recall_lines.size() == 0 || cycle < recall_at[0]) return 1'b0;
      line = recall_lines.pop_front();
      shared = recall_shared.pop_front();
      void'(recall_at.pop_front());
      return 1'b1;
    endfunction

    function void wait_for(mkl1_core_op op);
      wait_ops.push_back(op);
    endfunction

    function bit ops_done();
      foreach (wait_ops[i]) if (!wait_ops[i].completed) return 1'b0;
      return 1'b1;
    endfunction

    // LINES
    // Tags rise with the index, so the home snoops the lines in index order.
    // Even passes put two lines in each of a few sets and odd passes give
    // each line a set of its own.
    function void place_lines(int unsigned total);
      lines.delete();
      for (int i = 0; i < total; i++) begin
        int unsigned set = pass() % 2 == 0 ? 13 + 16 * (i / 2) : 13 + 7 * i;
        lines.push_back(word_address(18000 + i, set % sets));
      end
      reserved_line = word_address(18080, int'(lines[0][11:6]));
      amo_line = word_address(18081, int'(lines[2][11:6]));
      woken_line = word_address(18400 + round, int'(lines[3][11:6]));
    endfunction

    function void make_dirty(int unsigned t, paddr_t addr);
      wait_for(give(t, OpStore, addr + paddr_t'(8 * rng.below(WordsPerLine)), now));
    endfunction

    function void make_clean(int unsigned t, paddr_t addr, bit present);
      wait_for(give(t, OpCboInval, addr, now));
      wait_for(give(t, OpFence, '0, now));
      if (present) wait_for(give(t, OpLoad, addr, now));
    endfunction

    function void fence(int unsigned t);
      wait_for(give(t, OpFence, '0, now));
    endfunction

    // Nine lines of one set take turns as the store miss of a round, and
    // the other eight are dirty, so the miss has a dirty victim.
    function paddr_t miss_target();
      return word_address(18070 + round % 9, 56 % sets);
    endfunction

    function void fill_miss_set();
      wait_for(give(4, OpCboInval, miss_target(), now));
      for (int i = 0; i < 9; i++) if (i != round % 9) make_dirty(4, word_address(18070 + i, 56 % sets));
    endfunction

    function void prepare();
      int unsigned total = 4;
      roles = "dddd";
      case (variant())
        BurstCredit: begin
          total = BurstLines;
          roles = "dddddd";
        end
        BurstClean: begin
          roles = burst_pattern(first_offset[round]);
          total = roles.len();
        end
        default: ;
      endcase
      place_lines(total);
      foreach (lines[i]) begin
        if (roles[i] == "d") make_dirty(0, lines[i]);
        else make_clean(0, lines[i], roles[i] == "c");
      end
      fence(0);
      case (variant())
        BurstPlain: if (second_offset[round] < 3) begin
          make_dirty(2, far_lines[2]);
          fence(2);
        end
        BurstWbBeat: begin
          if (second_offset[round] == 1) fill_miss_set();
          make_dirty(4, far_lines[0]);
          fence(4);
        end
        BurstWbOwed: begin
          make_dirty(4, far_lines[0]);
          make_dirty(2, far_lines[1]);
          fence(4);
          fence(2);
        end
        BurstRmw: begin
          wait_for(give(2, OpLr, reserved_line + paddr_t'(4 * (pass() % 2)), now, pass() % 2 == 1 ? SizeWord : SizeDouble));
          wait_for(give(6, OpLr, lines[1] + 16, now));
          wait_for(give(4, OpLoad, amo_line, now));
        end
        default: ;
      endcase
    endfunction

    function void recall_all();
      foreach (lines[i]) begin
        bit shared;
        if (variant() == BurstPlain && pass() % 2 == 0) shared = i != 2;  // SnpShared, SnpShared, SnpUnique, SnpShared
        else shared = rng.below(2) == 0;
        recall_lines.push_back(line_of(lines[i]));
        recall_shared.push_back(shared);
        recall_at.push_back(fire_at);
      end
    endfunction

    // Threads 1 and 3 offer a load in every cycle from T + start to T + 24,
    // so the core competes for every slot. Each may have three in flight.
    function void give_busy(int start, bit with_amos);
      int unsigned busy[2] = '{1, 3};
      foreach (busy[i]) begin
        int unsigned t = busy[i];
        for (int k = start + i; k <= 24; k++) begin
          op_e kind = with_amos && k % 3 == 0 ? OpAmo : OpLoad;
          void'(give(t, kind, busy_lines[t] + paddr_t'(8 * rng.below(WordsPerLine)), at(k)));
        end
      end
    endfunction

    // Loads, a store, an AMO and an LR/SC pair of the other threads, on
    // lines of other sets.
    function void give_background(int start);
      wait_for(give(2, OpStore, busy_lines[2] + 8, at(start + 2)));
      wait_for(give(4, OpAmo, busy_lines[4] + 16, at(start + 3), SizeDouble, AmoAdd));
      wait_for(give(6, OpLr, busy_lines[6], at(-2)));
      wait_for(give(6, OpSc, busy_lines[6], at(4)));
      for (int k = 0; k < 4; k++) wait_for(give(7, OpLoad, busy_lines[7] + paddr_t'(8 * k), at(start + 2 * k)));
    endfunction

    function void fire();
      int a = first_offset[round];
      int b = second_offset[round];
      round_start = now;
      fire_at = now + BurstLead;
      events.clear();
      events.measuring = 1'b1;
      wait_ops.delete();
      recall_all();
      case (variant())
        BurstPlain: begin
          give_busy(a, 1'b0);
          give_background(a);
          if (b < 3) void'(give_peer(PeerWrite, far_lines[2], at(b - 1)));
        end
        BurstCredit: begin
          give_busy(a, b == 1);
          give_background(a);
        end
        BurstClean: give_busy(b, 1'b0);
        BurstWbBeat: begin
          give_busy(-6, 1'b0);
          if (b == 1) wait_for(give(4, OpStore, miss_target(), at(a)));
          else wait_for(give(4, OpCboClean, far_lines[0], at(a)));
        end
        BurstWbOwed: begin
          give_busy(-6, 1'b0);
          wait_for(give(4, OpCboClean, far_lines[0], at(a)));
          wait_for(give(2, OpCboClean, far_lines[1], at(a + b)));
        end
        BurstRmw: begin
          give_busy(-6, pass() % 2 == 1);
          wait_for(give(5, OpLoad, woken_line, at(a - int'(BurstFillLead))));
          wait_for(give(5, OpAmo, woken_line + 8, at(a - int'(BurstFillLead)), SizeDouble, AmoAdd));
          wait_for(give(2, OpSc, reserved_line + paddr_t'(4 * (pass() % 2)), at(a), pass() % 2 == 1 ? SizeWord : SizeDouble));
          wait_for(give(4, OpAmo, amo_line + 24, at(a + 1), SizeDouble, AmoMax));
          wait_for(give(6, OpSc, lines[1] + 16, at(2 * b)));
          wait_for(give(7, OpAmo, lines[2] + 32, at(2 * b + 1), SizeWord, AmoOr));
        end
        BurstAmo: begin
          give_busy(-10, 1'b1);
          for (int k = -20; k <= 0; k++) begin
            void'(give(0, OpAmo, busy_lines[0] + paddr_t'(8 * rng.below(WordsPerLine)), at(k)));
            void'(give(2, OpAmo, busy_lines[2] + paddr_t'(8 * rng.below(WordsPerLine)), at(k)));
          end
          for (int i = 0; i < 4; i++)
            wait_for(give(4 + i, OpAmo, lines[i] + paddr_t'(8 * rng.below(WordsPerLine)), at(a + i * b), SizeDouble,
                          amo_e'(rng.below(9))));
        end
        default: begin
          give_busy(-6, 1'b0);
          for (int i = 0; i < 4; i++) begin
            paddr_t addr = lines[i] + paddr_t'(8 * rng.below(WordsPerLine));
            size_e size = pass() % 2 == 1 ? SizeHalf : SizeByte;
            addr += pass() % 2 == 1 ? paddr_t'(2 * rng.below(4)) : paddr_t'(rng.below(8));
            wait_for(give(4 + i, OpStore, addr, at(a + i * b), size));
          end
        end
      endcase
    endfunction

    virtual function void step();
      case (stage)
        BurstWarm: begin
          for (int t = 1; t < MaxThreads; t++) wait_for(give(t, OpLoad, busy_lines[t], now));
          stage = BurstPrep;
        end
        BurstPrep: begin
          if (!ops_done()) return;
          if (round >= round_variant.size()) begin
            report();
            finished = 1'b1;
            return;
          end
          wait_ops.delete();
          prepare();
          stage = BurstPrepWait;
        end
        BurstPrepWait: begin
          if (!ops_done()) return;
          fire();
          stage = BurstWait;
        end
        BurstWait: begin
          if (!ops_done() || !all_done() || recall_lines.size() != 0 || now < fire_at + BurstQuiet ||
              events.snoops.size() < lines.size() || !events.all_settled()) begin
            if (now > round_start + BoundRoundLimit)
              $fatal(1, "[cycle %0d] watchdog: round %0d (%s) started at %0d did not finish, %0d of %0d snoops sent (test %s seed %0d);%s",
                     now, round, variant().name(), round_start, events.snoops.size(), lines.size(),
                     settings.test_name, settings.seed, watch.parked_image(now));
            return;
          end
          events.measuring = 1'b0;
          evaluate();
          round++;
          stage = BurstPrep;
        end
        default: ;
      endcase
    endfunction

    // CHECKS
    function string round_image();
      return $sformatf("round %0d (%s, offsets %0d and %0d, pass %0d)", round, variant().name(), first_offset[round],
                       second_offset[round], pass());
    endfunction

    function bound_snoop_rec recalled(int unsigned index);
      return events.snoop_of(line_of(lines[index]));
    endfunction

    // The home holds every snoop credit at T, so the first BurstRun
    // recalled lines go out on consecutive cycles and the others follow in
    // order as credits come back. Every dirty line is answered with data.
    function bit back_to_back(output longint unsigned c0, output int unsigned dirty);
      bound_snoop_rec first = recalled(0);
      dirty = 0;
      c0 = first == null ? 0 : first.arrive;
      if (first == null) return 1'b0;
      foreach (lines[i]) begin
        bound_snoop_rec rec = recalled(i);
        if (rec == null || (i < BurstRun && rec.arrive != c0 + longint'(i))) return 1'b0;
        if (i > 0 && rec.arrive <= recalled(i - 1).arrive) return 1'b0;
        if (roles[i] == "d") begin
          if (!rec.with_data) return 1'b0;
          dirty++;
        end
      end
      return 1'b1;
    endfunction

    function bit recalled_line(line_addr_t line);
      foreach (lines[i]) if (line == line_of(lines[i])) return 1'b1;
      return 1'b0;
    endfunction

    function bit near_set(line_addr_t line);
      foreach (lines[i]) if (line % line_addr_t'(sets) == line_of(lines[i]) % line_addr_t'(sets)) return 1'b1;
      return 1'b0;
    endfunction

    function void evaluate();
      longint unsigned c0;
      int unsigned dirty;
      longint unsigned last_data = 0;
      longint unsigned first_answer = 0;
      bit part[BurstParts];
      foreach (events.snoops[i]) begin
        bound_snoop_rec rec = events.snoops[i];
        int unsigned limit;
        int unsigned kind;
        if (!rec.settled) begin
          unanswered++;
          fail($sformatf("%s: %s of line %011h transferred at cycle %0d was never answered", round_image(),
                         rec.op.name(), rec.line, rec.arrive));
          continue;
        end
        limit = events.limit_of(rec);
        kind = events.held(rec) ? 2 : (rec.with_data ? 1 : 0);
        count[kind]++;
        if (rec.took > worst[kind]) worst[kind] = rec.took;
        if (first_answer == 0 || rec.answer < first_answer) first_answer = rec.answer;
        if (rec.with_data && rec.data_start > last_data) last_data = rec.data_start;
        if (rec.took > limit) begin
          string text = $sformatf("%s of %s line %011h transferred at cycle %0d: %s at cycle %0d, %0d cycles (limit %0d)",
                                  rec.op.name(), events.class_of(rec), rec.line, rec.arrive,
                                  rec.with_data ? "first data beat" : "SnpResp",
                                  rec.with_data ? rec.data_start : rec.answer, rec.took, limit);
          over++;
          if (first_over == "") first_over = $sformatf("seed %0d %s: %s", settings.seed, round_image(), text);
          fail($sformatf("%s: %s", round_image(), text));
        end
      end

      rounds_of[variant()]++;
      foreach (part[p]) part[p] = 1'b0;
      part[0] = back_to_back(c0, dirty) && dirty >= (variant() == BurstClean ? 2 : 4);
      case (variant())
        BurstPlain: begin
          bound_snoop_rec peer = events.snoop_of(line_of(far_lines[2]));
          part[1] = peer != null && peer.with_data && peer.arrive >= c0 && peer.arrive <= last_data;
        end
        BurstCredit: begin
          bound_snoop_rec fifth = recalled(4);
          bound_snoop_rec sixth = recalled(5);
          part[1] = fifth != null && sixth != null && fifth.with_data && sixth.with_data &&
              fifth.arrive >= c0 + BurstRun;
        end
        BurstClean: begin
          foreach (lines[i]) begin
            bound_snoop_rec rec = recalled(i);
            if (rec == null || (i > 0 && recalled(i - 1) == null)) continue;
            if (roles[i] != "d" && !rec.with_data) part[1] = 1'b1;
            if (i > 0 && roles[i] == "d" && roles[i-1] != "d" && rec.arrive == recalled(i - 1).arrive + 1)
              part[2] = 1'b1;
          end
        end
        BurstWbBeat: part[1] = events.write_data_between(line_of(lines[0]), c0 - 1, c0 + 2);
        BurstWbOwed: begin
          // a write-back announced before a SnpResp of the burst and started after it
          foreach (events.write_lines[w]) begin
            longint unsigned beat = 0;
            if (events.write_at[w] + 2 < c0 || events.write_at[w] > last_data) continue;
            foreach (events.write_data_lines[k])
            if (events.write_data_lines[k] == events.write_lines[w] && events.write_data_at[k] >= events.write_at[w] &&
                beat == 0)
              beat = events.write_data_at[k];
            if (beat > first_answer) part[1] = 1'b1;
          end
        end
        BurstRmw: begin
          foreach (events.accepted_ops[i]) begin
            mkl1_core_op op = events.accepted_ops[i];
            if (op.op inside {OpAmo, OpSc} && op.thread != 5 && near_set(line_of(op.addr)) &&
                events.accepted_at[i] >= c0 && events.accepted_at[i] <= c0 + 10)
              part[1] = 1'b1;
          end
          foreach (events.ack_lines[i])
          if (events.ack_lines[i] == line_of(woken_line) && events.ack_at[i] + 8 >= c0 && events.ack_at[i] <= c0 + 8 &&
              events.completed_in(5, OpAmo, line_of(woken_line), events.ack_at[i], c0 + 24))
            part[2] = 1'b1;
        end
        BurstAmo: begin
          int unsigned others = 0;
          foreach (events.accepted_ops[i]) begin
            mkl1_core_op op = events.accepted_ops[i];
            if (op.op != OpAmo || events.accepted_at[i] + 6 < c0 || events.accepted_at[i] > c0) continue;
            if (op.thread >= 4 && recalled_line(line_of(op.addr)) && events.accepted_at[i] + 4 >= c0) part[1] = 1'b1;
            if (!recalled_line(line_of(op.addr))) others++;
          end
          part[2] = part[1] && others >= 2;
        end
        default: begin
          foreach (events.done_ops[i]) begin
            mkl1_core_op op = events.done_ops[i];
            if (op.op == OpStore && op.thread >= 4 && recalled_line(line_of(op.addr)) && events.done_at[i] + 6 >= c0 &&
                events.done_at[i] <= c0)
              part[1] = 1'b1;
          end
        end
      endcase
      foreach (part[p]) if (part[p]) reached[variant()][p]++;
    endfunction

    function string part_names(burst_variant_e v);
      case (v)
        BurstPlain: return "the peer's snoop of another dirty line transferred before the last data of the burst";
        BurstCredit: return "the fifth and sixth snoops sent as credits came back";
        BurstClean: return "a clean or absent line answered without data; a dirty line sent in the cycle after a clean or absent one";
        BurstWbBeat: return "write-back data of another line starting from c0 - 1 to c0 + 1";
        BurstWbOwed: return "a write-back announced from c0 - 2 on whose data started after the first SnpResp";
        BurstRmw: return "an AMO or SC of another thread taken on a snooped set within 10 cycles of c0; a thread woken by a fill of a snooped set around c0 whose AMO completed";
        BurstMerge: return "a byte or half-word store of another thread into a snooped line completed in the 6 cycles up to c0";
        default: return "an AMO of a snooped line taken in the 4 cycles up to c0; that with two AMOs of other lines taken in the 6 cycles up to c0";
      endcase
    endfunction

    function void report();
      $display("%s: %0d rounds, %0d snoops checked: clean or absent %0d, worst %0d cycles (limit %0d); dirty %0d, worst %0d (limit %0d); held %0d, worst %0d (limit %0d); %0d over their bound, %0d unanswered",
               settings.test_name, round_variant.size(), count[0] + count[1] + count[2], count[0], worst[0],
               BoundSnoopClean, count[1], worst[1], BoundSnoopDirty, count[2], worst[2], BoundSnoopHeld, over,
               unanswered);
      foreach (variants[v]) begin
        burst_variant_e kind = variants[v];
        $display("%s: %s: %0d rounds, recalls sent one a cycle for the first %0d and in order after, every dirty line answered with data, in %0d; %s: %0d, %0d",
                 settings.test_name, kind.name(), rounds_of[kind], BurstRun, reached[kind][0], part_names(kind),
                 reached[kind][1], reached[kind][2]);
        if (reached[kind][0] == 0) fail($sformatf("%s: no round sent its snoops as fast as the credits allow", kind.name()));
        if (reached[kind][1] == 0) fail($sformatf("%s: no round reached the first condition", kind.name()));
        if (kind inside {BurstClean, BurstRmw, BurstAmo} && reached[kind][2] == 0)
          fail($sformatf("%s: no round reached the second condition", kind.name()));
      end
      if (first_over != "") $display("%s: first over the bound: %s", settings.test_name, first_over);
      if (count[1] == 0) fail("no snoop to a dirty line was measured");
    endfunction
  endclass

  function automatic mkl1_program make_snoop_burst_test(string name);
    snoop_burst_test t = new();
    case (name)
      "snoop_dirty_burst": t.variants = {BurstPlain, BurstCredit, BurstClean};
      "snoop_dirty_burst_writeback": t.variants = {BurstWbBeat, BurstWbOwed};
      "snoop_dirty_burst_rmw": t.variants = {BurstRmw};
      "snoop_dirty_burst_merge": t.variants = {BurstMerge};
      "snoop_dirty_burst_amo": t.variants = {BurstAmo};
      default: return null;
    endcase
    return t;
  endfunction

  function automatic void add_snoop_burst_test_names(ref string names[$]);
    names = {names, "snoop_dirty_burst", "snoop_dirty_burst_writeback", "snoop_dirty_burst_rmw",
             "snoop_dirty_burst_merge", "snoop_dirty_burst_amo"};
  endfunction
