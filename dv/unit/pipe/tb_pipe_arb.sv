// Self-checking testbench of the pipeline arbiter against a cycle model.
module tb_pipe_arb;
  import mkl1_pkg::*;

  localparam int unsigned Ways = 8;
  localparam int unsigned Locks = 4;
  localparam int unsigned SnpSlots = 3;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned PrefetchWait = 2;  // cycles a candidate waits before it takes a core slot
  localparam int unsigned PrefetchRound = PrefetchWait + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // STIMULUS
  logic core_valid, core_reads, core_group, core_rmw;
  logic core_held;  // a hold of a snooped line waits for the request's thread
  set_idx_t core_set, own_set, sweep_set, pf_set;
  logic snp_lookup_valid, snp_data_valid, fill_valid, fill_with_data, evict_valid, own_valid;
  logic sweep_valid;
  logic pf_valid;
  logic evict_hold, own_hold, sweep_hold;  // the pass in S1 is on the requester's set
  logic evict_hold_rand, own_hold_rand, sweep_hold_rand;
  set_idx_t snp_data_set, evict_set;
  way_idx_t snp_data_way, fill_way, evict_way;
  logic write_valid;
  way_idx_t write_way;
  word_idx_t write_word;
  logic drain_valid, drain_forced, drain_full;
  set_idx_t drain_set;
  way_idx_t drain_way;
  word_idx_t drain_word;
  logic scrub_valid;
  set_idx_t scrub_set;
  way_idx_t scrub_way;
  word_idx_t scrub_word;
  logic room;
  logic core_room;  // write-half room for the core's next request
  logic s1_remove, s2_remove;
  set_idx_t s1_remove_set, s2_remove_set;
  logic [Locks-1:0] lock_valid;
  logic [Locks-1:0] lock_any_way;  // an AMO or SC pass in S1 or S2
  set_idx_t [Locks-1:0] lock_set;
  way_idx_t [Locks-1:0] lock_way;
  word_idx_t [Locks-1:0] lock_word;
  logic [Locks-1:0] lock_valid_rand;
  // Snoops before their data pass
  logic snp_arrive, snp_lookup_more, snp_lookup_s2, snp_lookup_s2_rand, snp_waiting;
  set_idx_t snp_arrive_set;
  logic [SnpSlots-1:0] snp_set_valid;
  logic [SnpSlots-1:0] snp_set_held;
  set_idx_t [SnpSlots-1:0] snp_set;
  logic [Locks-1:0] lock_any_way_rand;
  set_idx_t [Locks-1:0] lock_set_rand;

  // PIPELINE LOOP
  // In loop mode the holds and the locks of AMO and SC passes come from the
  // passes that the arbiter granted, as S1 and S2 give them in the pipeline.
  // Slots 0 and 1 are then S1 and S2, and the others stay side locks.
  logic loop_mode = 1'b0;
  logic s1_pass_q = 1'b0, s2_pass_q = 1'b0;
  logic s1_rmw_q = 1'b0, s2_rmw_q = 1'b0;
  logic s1_lookup_q = 1'b0, s2_lookup_q = 1'b0;
  logic evict_taken_q = 1'b0, snp_data_taken_q = 1'b0;  // grants at the last edge
  set_idx_t s1_set_q, s2_set_q, other_set;

  always_comb begin
    lock_valid = lock_valid_rand;
    lock_any_way = lock_any_way_rand;
    lock_set = lock_set_rand;
    evict_hold = evict_hold_rand;
    own_hold = own_hold_rand;
    sweep_hold = sweep_hold_rand;
    snp_lookup_s2 = snp_lookup_s2_rand;
    if (loop_mode) begin
      snp_lookup_s2 = s2_lookup_q;
      lock_valid[0] = s1_rmw_q;
      lock_any_way[0] = 1'b1;
      lock_set[0] = s1_set_q;
      lock_valid[1] = s2_rmw_q;
      lock_any_way[1] = 1'b1;
      lock_set[1] = s2_set_q;
      for (int slot = 2; slot < Locks; slot++) lock_any_way[slot] = 1'b0;
      evict_hold = s1_pass_q && s1_set_q == evict_set;
      own_hold = s1_pass_q && s1_set_q == own_set;
      sweep_hold = s1_pass_q && s1_set_q == sweep_set;
    end
  end

  always @(posedge clk) begin
    set_idx_t granted_set;
    unique case (main_op)
      MainCore: granted_set = core_set;
      MainSbOwn: granted_set = own_set;
      MainSweep: granted_set = sweep_set;
      MainPrefetch: granted_set = pf_set;
      MainEvict: granted_set = evict_set;
      MainSnpData: granted_set = snp_data_set;
      default: granted_set = other_set;
    endcase
    evict_taken_q <= evict_ready;
    snp_data_taken_q <= snp_data_ready;
    s1_pass_q <= !(main_op inside {MainNone, MainSide});
    s1_set_q  <= granted_set;
    s1_rmw_q  <= main_op == MainCore && core_rmw && !core_yield;
    s2_pass_q <= s1_pass_q;
    s2_set_q  <= s1_set_q;
    s2_rmw_q  <= s1_rmw_q;
    s1_lookup_q <= main_op == MainSnpLookup;
    s2_lookup_q <= s1_lookup_q;
  end

  // DUT OUTPUTS
  logic core_ready, core_accept, core_yield;
  logic snp_lookup_ready, snp_data_ready, fill_ready, evict_ready, own_ready, sweep_ready;
  logic pf_ready;
  logic write_go, drain_go, scrub_go;
  main_op_e main_op;
  side_op_e side_op;
  logic side_in_main;

  mkl1_pipe_arb #(
      .NumWays  (Ways),
      .LockSlots(Locks),
      .SnpSlots (SnpSlots)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_valid_i      (core_valid),
      .core_reads_word_i (core_reads),
      .core_group_i      (core_group),
      .core_rmw_i        (core_rmw),
      .core_set_i        (core_set),
      .core_held_i       (core_held),
      .core_ready_o      (core_ready),
      .core_accept_o     (core_accept),
      .core_yield_o      (core_yield),
      .snp_lookup_valid_i(snp_lookup_valid),
      .snp_lookup_ready_o(snp_lookup_ready),
      .snp_data_valid_i  (snp_data_valid),
      .snp_data_set_i    (snp_data_set),
      .snp_data_way_i    (snp_data_way),
      .snp_data_ready_o  (snp_data_ready),
      .snp_arrive_i      (snp_arrive),
      .snp_arrive_set_i  (snp_arrive_set),
      .snp_lookup_more_i (snp_lookup_more),
      .snp_lookup_s2_i   (snp_lookup_s2),
      .snp_waiting_i     (snp_waiting),
      .snp_set_valid_i   (snp_set_valid),
      .snp_set_held_i    (snp_set_held),
      .snp_set_i         (snp_set),
      .fill_valid_i      (fill_valid),
      .fill_with_data_i  (fill_with_data),
      .fill_way_i        (fill_way),
      .fill_ready_o      (fill_ready),
      .evict_valid_i     (evict_valid),
      .evict_set_i       (evict_set),
      .evict_way_i       (evict_way),
      .evict_hold_i      (evict_hold),
      .evict_ready_o     (evict_ready),
      .own_valid_i       (own_valid),
      .own_set_i         (own_set),
      .own_hold_i        (own_hold),
      .own_ready_o       (own_ready),
      .sweep_valid_i     (sweep_valid),
      .sweep_set_i       (sweep_set),
      .sweep_hold_i      (sweep_hold),
      .sweep_ready_o     (sweep_ready),
      .pf_valid_i        (pf_valid),
      .pf_set_i          (pf_set),
      .pf_ready_o        (pf_ready),
      .rmw_write_valid_i (write_valid),
      .rmw_write_way_i   (write_way),
      .rmw_write_word_i  (write_word),
      .rmw_write_go_o    (write_go),
      .drain_valid_i     (drain_valid),
      .drain_forced_i    (drain_forced),
      .drain_full_i      (drain_full),
      .drain_set_i       (drain_set),
      .drain_way_i       (drain_way),
      .drain_word_i      (drain_word),
      .drain_go_o        (drain_go),
      .scrub_valid_i     (scrub_valid),
      .scrub_set_i       (scrub_set),
      .scrub_way_i       (scrub_way),
      .scrub_word_i      (scrub_word),
      .scrub_go_o        (scrub_go),
      .rmw_room_i        (room),
      .rmw_core_room_i   (core_room),
      .s1_remove_valid_i (s1_remove),
      .s1_remove_set_i   (s1_remove_set),
      .s2_remove_valid_i (s2_remove),
      .s2_remove_set_i   (s2_remove_set),
      .lock_valid_i      (lock_valid),
      .lock_any_way_i    (lock_any_way),
      .lock_set_i        (lock_set),
      .lock_way_i        (lock_way),
      .lock_word_i       (lock_word),
      .main_op_o         (main_op),
      .side_op_o         (side_op),
      .side_in_main_o    (side_in_main)
  );

  // REFERENCE MODEL
  // Bank of word w of way v: group w%2, bank (w/2 + v) mod 8
  typedef logic [15:0] banks_t;

  function automatic banks_t bank_bit(int way, int word);
    banks_t banks = '0;
    banks[(word%2)*8+((word/2+way)%8)] = 1'b1;
    return banks;
  endfunction

  function automatic banks_t line_bits(int way);
    banks_t banks = '0;
    for (int word = 0; word < 8; word++) banks |= bank_bit(way, word);
    return banks;
  endfunction

  // A read-out of a line waits for the AMO and SC passes of its set and for
  // the side locks of its own way
  function automatic logic line_locked(set_idx_t set, way_idx_t way);
    for (int slot = 0; slot < Locks; slot++) begin
      if (lock_valid[slot] && lock_set[slot] == set && (lock_any_way[slot] || lock_way[slot] == way))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic word_locked(set_idx_t set, word_idx_t word);
    for (int slot = 0; slot < Locks; slot++) begin
      if (lock_valid[slot] && lock_set[slot] == set && lock_word[slot] == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sets of snoops between their transfer and their data pass
  function automatic logic set_snooped(set_idx_t set);
    for (int slot = 0; slot < SnpSlots; slot++) begin
      if (snp_set_valid[slot] && snp_set[slot] == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A snoop whose line no hold has may need its data pass soon
  function automatic logic set_open(set_idx_t set);
    for (int slot = 0; slot < SnpSlots; slot++) begin
      if (snp_set_valid[slot] && !snp_set_held[slot] && snp_set[slot] == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic set_waited(set_idx_t set);
    return (evict_valid && evict_set == set) || (snp_data_valid && snp_data_set == set)
        || set_snooped(set);
  endfunction

  function automatic logic set_removing(set_idx_t set);
    return (s1_remove && s1_remove_set == set) || (s2_remove && s2_remove_set == set);
  endfunction

  logic model_ready = 1'b0;
  int model_low = 1;
  int model_sweep_wait = 0;
  logic model_sweep_turn = 1'b0;
  int model_pf_wait = 0;
  logic model_pf_turn = 1'b0;
  int model_write_wait = 0;
  int room_lows = 0;
  int room_over_turn = 0;
  int forced_over_aged = 0;  // forced core cycles that an aged turn gave way to
  int sweep_late = 0;
  int sweep_late_max = 0;
  int pf_late = 0;
  int pf_late_max = 0;

  main_op_e exp_main;
  side_op_e exp_side;
  banks_t exp_main_banks;
  logic drain_ok, scrub_ok, snp_data_ok, evict_ok;
  logic own_ok, sweep_ok, pf_ok, exp_yield;

  logic write_urgent, write_forced;

  always_comb begin
    write_urgent = snp_data_valid || evict_valid || snp_waiting;
    write_forced = write_valid && (model_write_wait >= 2 || (write_urgent && model_write_wait >= 1));
    drain_ok = drain_valid && !word_locked(drain_set, drain_word) && !set_removing(drain_set) &&
        (drain_full || room) && !set_waited(drain_set);
    scrub_ok = scrub_valid && !word_locked(scrub_set, scrub_word) && !set_removing(scrub_set) &&
        room && !set_waited(scrub_set);
    snp_data_ok = snp_data_valid && !line_locked(snp_data_set, snp_data_way);
    evict_ok = evict_valid && !line_locked(evict_set, evict_way);
    // Lower passes keep off the set of a waiting eviction read
    own_ok = own_valid && !own_hold && !(evict_valid && own_set == evict_set);
    sweep_ok = sweep_valid && !sweep_hold && !(evict_valid && sweep_set == evict_set);
    pf_ok = pf_valid && !(evict_valid && pf_set == evict_set);
    exp_yield = model_ready && core_valid && core_rmw
        && ((evict_valid && core_set == evict_set) || (snp_data_valid && core_set == snp_data_set)
            || set_open(core_set)
            || ((set_snooped(core_set) || (snp_arrive && snp_arrive_set == core_set))
                && !core_held));

    // A held eviction read, ownership lookup or sweep is not issued
    if (model_ready && core_valid) exp_main = MainCore;
    else if (snp_lookup_valid) exp_main = MainSnpLookup;
    else if (snp_data_ok) exp_main = MainSnpData;
    else if (write_forced || (drain_ok && drain_forced)) exp_main = MainSide;
    else if (model_sweep_turn && sweep_ok) exp_main = MainSweep;
    else if (model_pf_turn && pf_ok && !(evict_ok && !evict_hold)) exp_main = MainPrefetch;
    else if (fill_valid) exp_main = MainFill;
    else if (evict_ok && !evict_hold) exp_main = MainEvict;
    else if (own_ok) exp_main = MainSbOwn;
    else if (pf_ok) exp_main = MainPrefetch;
    else if (sweep_ok) exp_main = MainSweep;
    else exp_main = MainNone;

    exp_main_banks = '0;
    case (exp_main)
      MainCore: if (core_reads) exp_main_banks = core_group ? 16'hff00 : 16'h00ff;
      MainSnpData: exp_main_banks = line_bits(snp_data_way);
      MainFill: if (fill_with_data) exp_main_banks = line_bits(fill_way);
      MainEvict: exp_main_banks = line_bits(evict_way);
      default: ;
    endcase

    exp_side = SideNone;
    if (exp_main == MainSide) begin
      if (write_forced) exp_side = SideRmwWrite;
      else exp_side = drain_full ? SideDrainWrite : SideDrainRead;
    end else if (write_valid && (bank_bit(write_way, write_word) & exp_main_banks) == 0) begin
      exp_side = SideRmwWrite;
    end else if (drain_ok && (bank_bit(drain_way, drain_word) & exp_main_banks) == 0) begin
      exp_side = drain_full ? SideDrainWrite : SideDrainRead;
    end else if (scrub_ok && (bank_bit(scrub_way, scrub_word) & exp_main_banks) == 0) begin
      exp_side = SideScrubRead;
    end
  end

  // Next ready: low while something that outranks the core still waits,
  // high after three low cycles, and an aged sweep takes one core cycle. A
  // prefetch that has waited two cycles takes the next core cycle that no
  // aged sweep takes. The cycle after three low ones is the core's even over
  // an aged sweep or prefetch, which keep waiting and ask again. Ready is low
  // whenever the write-half queue has no room for the core's next request,
  // even after three low cycles, and an aged turn is then taken as usual.
  logic exp_outranks;
  always_comb begin
    exp_outranks = (snp_lookup_valid && exp_main != MainSnpLookup)
        || snp_arrive || snp_lookup_more || snp_lookup_s2
        || (snp_data_ok && exp_main != MainSnpData)
        || (write_valid && exp_side != SideRmwWrite && (model_write_wait >= 1 || write_urgent))
        || (drain_ok && drain_forced && !(exp_side inside {SideDrainWrite, SideDrainRead}))
        || (fill_valid && exp_main != MainFill)
        || (evict_ok && exp_main != MainEvict)
        || (evict_valid && line_locked(evict_set, evict_way))
        || (snp_data_valid && line_locked(snp_data_set, snp_data_way))
        || (own_valid && exp_main != MainSbOwn);
  end

  int errors = 0;
  int cycles = 0;
  int last_pf_aged = -100;

  task automatic check(logic ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      logic sweep_due, pf_due, forced, aged, pf_aged, turn, next_ready;
      check(core_ready == model_ready, $sformatf(
            "core ready %0b, model %0b", core_ready, model_ready));
      check(main_op == exp_main, $sformatf("main %s, model %s", main_op.name(), exp_main.name()));
      check(side_op == exp_side, $sformatf("side %s, model %s", side_op.name(), exp_side.name()));
      check(core_accept == (core_ready && core_valid), "core accept");
      check(core_yield == exp_yield, $sformatf("core yield %0b, model %0b", core_yield, exp_yield));
      check(snp_lookup_ready == (main_op == MainSnpLookup), "snoop lookup grant");
      check(pf_ready == (main_op == MainPrefetch), "prefetch grant");
      check(drain_go == (side_op inside {SideDrainWrite, SideDrainRead}), "drain grant");
      check(write_go == (side_op == SideRmwWrite), "write grant");
      check(scrub_go == (side_op == SideScrubRead), "scrub grant");
      check(!(drain_go && set_removing(drain_set)), "drain on a set being removed");
      check(!(drain_go && word_locked(drain_set, drain_word)), "drain on a locked word");

      forced = model_low >= 3 && core_room;
      sweep_due = sweep_valid && exp_main != MainSweep && !model_sweep_turn
          && model_sweep_wait >= 3;
      pf_due = pf_valid && exp_main != MainPrefetch && !model_pf_turn
          && model_pf_wait >= PrefetchWait - 1;
      aged = sweep_due && !forced;
      pf_aged = pf_due && !sweep_due && !forced;
      turn = !exp_outranks || model_low >= 3;
      next_ready = turn && !aged && !pf_aged && core_room;
      if (forced && (sweep_due || pf_due)) forced_over_aged <= forced_over_aged + 1;

      // A deferred sweep asks again in the next cycle. A deferred prefetch
      // can also give way to the sweep's turn on either side of the forced
      // cycle.
      sweep_late = (sweep_due && !aged) ? sweep_late + 1 : 0;
      pf_late = (pf_due && !pf_aged) ? pf_late + 1 : 0;
      if (sweep_late > sweep_late_max) sweep_late_max = sweep_late;
      if (pf_late > pf_late_max) pf_late_max = pf_late;
      check(sweep_late <= 1, $sformatf("sweep turn deferred %0d cycles", sweep_late));
      check(pf_late <= 3, $sformatf("prefetch turn deferred %0d cycles", pf_late));
      if (!core_room && turn && !aged && !pf_aged) room_lows <= room_lows + 1;
      if (!core_room && model_low >= 3) room_over_turn <= room_over_turn + 1;
      model_sweep_turn <= aged;
      model_pf_turn <= pf_aged;
      if (pf_aged) begin
        check(cycles - last_pf_aged >= PrefetchRound, $sformatf(
              "prefetch took a core slot %0d cycles after the last", cycles - last_pf_aged));
        last_pf_aged = cycles;
      end
      model_pf_wait <= (!pf_valid || exp_main == MainPrefetch || model_pf_turn) ? 0
          : (model_pf_wait >= PrefetchWait - 1 ? PrefetchWait - 1 : model_pf_wait + 1);
      model_low <= next_ready ? 0 : (model_low >= 3 ? 3 : model_low + 1);
      model_sweep_wait <= (!sweep_valid || exp_main == MainSweep) ? 0 : model_sweep_wait + 1;
      model_write_wait <= (write_valid && exp_side != SideRmwWrite)
          ? (model_write_wait >= 2 ? 2 : model_write_wait + 1) : 0;
      model_ready <= next_ready;
    end
  end

  // STIMULUS CONTROL
  // Main requesters hold their request until granted, as a valid/ready
  // source must. Rates are percentages a cycle.
  int rate_core = 0, rate_snoop = 0, rate_snp_data = 0, rate_fill = 0, rate_evict = 0;
  int rate_own = 0, rate_sweep = 0, rate_write = 0, rate_drain = 0, rate_scrub = 0;
  int rate_forced = 0, rate_lock = 0, rate_remove = 0, rate_hold = 0, rate_pf = 0;
  int rate_room_low = 0;
  int rate_queue = 0;  // another lookup waits behind the one offered
  int rate_core_rmw = 10;
  int rate_same_set = 0;  // requests drawn on set 0 rather than at random
  int room_low_run = 0;

  function automatic logic chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      {core_valid, snp_lookup_valid, snp_data_valid, fill_valid, evict_valid, own_valid} <= '0;
      {sweep_valid, write_valid, drain_valid, scrub_valid, pf_valid} <= '0;
      {evict_hold_rand, own_hold_rand, sweep_hold_rand} <= '0;
      {snp_arrive, snp_lookup_more, snp_lookup_s2_rand, snp_waiting} <= '0;
      snp_set_valid <= '0;
      snp_set_held <= '0;
      lock_valid_rand <= '0;
      core_room <= 1'b1;
      core_rmw <= 1'b0;
      core_held <= 1'b0;
    end else begin
      other_set <= $urandom % 4;
      if (core_accept || !core_valid) begin
        core_valid <= chance(rate_core);
        core_reads <= chance(60);
        core_group <= $urandom;
        core_rmw <= chance(rate_core_rmw);
        core_held <= chance(20);
        core_set <= chance(rate_same_set) ? 0 : $urandom % 4;
      end
      if (snp_lookup_ready || !snp_lookup_valid) snp_lookup_valid <= chance(rate_snoop);
      snp_arrive <= chance(rate_snoop / 2);
      snp_arrive_set <= chance(rate_same_set) ? 0 : $urandom % 4;
      snp_lookup_more <= chance(rate_queue > 0 ? rate_queue : rate_snoop / 4);
      snp_lookup_s2_rand <= chance(rate_snoop / 2);
      snp_waiting <= chance(rate_snoop);
      for (int slot = 0; slot < SnpSlots; slot++) begin
        snp_set_valid[slot] <= chance(rate_snoop / 3);
        snp_set_held[slot] <= chance(50);
        snp_set[slot] <= chance(rate_same_set) ? 0 : $urandom % 4;
      end
      if (snp_data_taken_q || !snp_data_valid) begin
        snp_data_valid <= chance(rate_snp_data);
        snp_data_set   <= chance(rate_same_set) ? 0 : $urandom % 4;
        snp_data_way   <= $urandom;
      end
      if (fill_ready || !fill_valid) begin
        fill_valid <= chance(rate_fill);
        fill_with_data <= chance(80);
        fill_way <= $urandom;
      end
      if (evict_taken_q || !evict_valid) begin
        evict_valid <= chance(rate_evict);
        evict_set   <= chance(rate_same_set) ? 0 : $urandom % 4;
        evict_way   <= $urandom;
      end
      if (own_ready || !own_valid) begin
        own_valid <= chance(rate_own);
        own_set   <= chance(rate_same_set) ? 0 : $urandom % 4;
      end
      if (sweep_ready || !sweep_valid) begin
        sweep_valid <= chance(rate_sweep);
        sweep_set   <= chance(rate_same_set) ? 0 : $urandom % 4;
      end
      if (pf_ready || !pf_valid) begin
        pf_valid <= chance(rate_pf);
        pf_set   <= chance(rate_same_set) ? 0 : $urandom % 4;
      end
      if (write_go || !write_valid) begin
        write_valid <= chance(rate_write);
        write_way   <= $urandom;
        write_word  <= $urandom;
      end
      if (drain_go || !drain_valid) begin
        drain_valid <= chance(rate_drain);
        drain_full  <= chance(50);
        drain_set   <= $urandom % 4;
        drain_way   <= $urandom;
        drain_word  <= $urandom;
      end
      drain_forced <= chance(rate_forced);
      if (scrub_go || !scrub_valid) begin
        scrub_valid <= chance(rate_scrub);
        scrub_set   <= $urandom % 4;
        scrub_way   <= $urandom;
        scrub_word  <= $urandom;
      end
      room <= chance(80);
      // The queue behind the arbiter ends a run of low room within four
      // cycles, as it does in the pipeline.
      if (room_low_run < 3 && chance(rate_room_low)) begin
        core_room <= 1'b0;
        room_low_run <= room_low_run + 1;
      end else begin
        core_room <= 1'b1;
        room_low_run <= 0;
      end
      evict_hold_rand <= chance(rate_hold);
      own_hold_rand <= chance(rate_hold);
      sweep_hold_rand <= chance(rate_hold);
      s1_remove <= chance(rate_remove);
      s2_remove <= chance(rate_remove);
      s1_remove_set <= $urandom % 4;
      s2_remove_set <= $urandom % 4;
      for (int slot = 0; slot < Locks; slot++) begin
        lock_valid_rand[slot] <= chance(rate_lock);
        lock_any_way_rand[slot] <= chance(30);
        lock_set_rand[slot] <= chance(rate_same_set) ? 0 : $urandom % 4;
        lock_way[slot] <= $urandom;
        lock_word[slot] <= $urandom;
      end
    end
  end

  // READ-OUT WAITS
  // Cycles in which a waiting eviction read or snoop data pass is passed
  // over since a requester that outranks it last took the slot, not counting
  // the cycle after that (when the pass may hold an eviction read from S1)
  // or cycles in which a side lock of its own line is held.
  localparam int unsigned EvictWaitBound = 4;
  localparam int unsigned SnpDataWaitBound = 3;

  int evict_waits = 0, evict_waits_max = 0, evict_grants = 0;
  int snp_data_waits = 0, snp_data_waits_max = 0, snp_data_grants = 0;
  logic outranked_q = 1'b0;

  function automatic logic side_locked(set_idx_t set, way_idx_t way);
    for (int slot = 0; slot < Locks; slot++) begin
      if (lock_valid[slot] && !lock_any_way[slot] && lock_set[slot] == set && lock_way[slot] == way)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic outranked;
      outranked = main_op inside {MainSnpLookup, MainSnpData, MainSide, MainFill}
          || (main_op == MainSweep && model_sweep_turn);
      if (evict_ready) evict_grants <= evict_grants + 1;
      if (snp_data_ready) snp_data_grants <= snp_data_grants + 1;
      if (!evict_valid || evict_ready || outranked) begin
        evict_waits = 0;
      end else if (!outranked && !outranked_q && !side_locked(evict_set, evict_way)) begin
        evict_waits++;
      end
      if (!snp_data_valid || snp_data_ready || main_op == MainSnpLookup) begin
        snp_data_waits = 0;
      end else if (main_op != MainSnpLookup && !side_locked(snp_data_set, snp_data_way)) begin
        snp_data_waits++;
      end
      if (evict_waits > evict_waits_max) evict_waits_max = evict_waits;
      if (snp_data_waits > snp_data_waits_max) snp_data_waits_max = snp_data_waits;
      if (loop_mode) begin
        check(evict_waits <= EvictWaitBound, $sformatf("eviction read passed over %0d cycles",
              evict_waits));
        check(snp_data_waits <= SnpDataWaitBound, $sformatf(
              "snoop data pass passed over %0d cycles", snp_data_waits));
      end
      outranked_q <= outranked;
    end
  end

  // MEASUREMENTS
  int core_slots, core_busy_cycles, sweep_wait_max, sweep_age, low_run, low_run_max;
  int snoop_wait, snoop_wait_max;
  int pf_age, pf_wait_max, pf_slots;

  always @(posedge clk) begin
    if (rst_n) begin
      cycles <= cycles + 1;
      if (core_accept) core_slots <= core_slots + 1;
      if (core_valid) core_busy_cycles <= core_busy_cycles + 1;
      sweep_age = (sweep_valid && !sweep_ready) ? sweep_age + 1 : 0;
      if (sweep_age > sweep_wait_max) sweep_wait_max = sweep_age;
      low_run = core_ready ? 0 : low_run + 1;
      if (low_run > low_run_max) low_run_max = low_run;
      snoop_wait = (snp_lookup_valid && !snp_lookup_ready) ? snoop_wait + 1 : 0;
      if (snoop_wait > snoop_wait_max) snoop_wait_max = snoop_wait;
      pf_age = (pf_valid && !pf_ready) ? pf_age + 1 : 0;
      if (pf_age > pf_wait_max) pf_wait_max = pf_age;
      if (pf_ready) pf_slots <= pf_slots + 1;
    end
  end

  task automatic clear_stats();
    core_slots = 0;
    core_busy_cycles = 0;
    sweep_wait_max = 0;
    sweep_age = 0;
    low_run = 0;
    low_run_max = 0;
    snoop_wait = 0;
    snoop_wait_max = 0;
    pf_age = 0;
    pf_wait_max = 0;
    pf_slots = 0;
    room_lows = 0;
    room_over_turn = 0;
    forced_over_aged = 0;
    sweep_late_max = 0;
    pf_late_max = 0;
    evict_waits_max = 0;
    evict_grants = 0;
    snp_data_waits_max = 0;
    snp_data_grants = 0;
  endtask

  task automatic set_rates(int core, int snoop, int snp_data, int fill, int evict, int own,
                           int sweep, int write, int drain, int scrub, int forced, int lock,
                           int remove);
    rate_core = core;
    rate_snoop = snoop;
    rate_snp_data = snp_data;
    rate_fill = fill;
    rate_evict = evict;
    rate_own = own;
    rate_sweep = sweep;
    rate_write = write;
    rate_drain = drain;
    rate_scrub = scrub;
    rate_forced = forced;
    rate_lock = lock;
    rate_remove = remove;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    clear_stats();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Core alone: ready every cycle
    set_rates(100, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    repeat (10) @(posedge clk);
    clear_stats();
    repeat (500) @(posedge clk);
    check(core_slots == 500, $sformatf("core alone got %0d of 500 slots", core_slots));

    // Core with side traffic only: drains ride beside, the core keeps its
    // slots. Write halves at 5% stand for the partial drains of a store mix.
    set_rates(100, 0, 0, 0, 0, 0, 0, 5, 40, 10, 0, 0, 0);
    clear_stats();
    repeat (2000) @(posedge clk);
    $display("core with side traffic: %0d of 2000 slots", core_slots);
    check(core_slots >= 1900, "side traffic must not take 5% of core slots");

    // Snoop flood: core keeps one slot in four, snoops wait at most one cycle
    set_rates(100, 100, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    clear_stats();
    repeat (2000) @(posedge clk);
    $display("snoop flood: core %0d of 2000, longest low run %0d", core_slots, low_run_max);
    check(low_run_max <= 3, "core starved past three cycles");
    check(core_slots >= 480, "core below one slot in four");

    // Sweep under a busy core: aged sweep takes a core slot
    set_rates(100, 0, 0, 0, 0, 0, 100, 0, 0, 0, 0, 0, 0);
    clear_stats();
    repeat (2000) @(posedge clk);
    $display("sweep under core: longest sweep wait %0d", sweep_wait_max);
    check(sweep_wait_max <= 4, "sweep waited past its aging limit");

    // Snoop latency with a busy core: granted within one cycle of arrival
    set_rates(100, 10, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    clear_stats();
    repeat (2000) @(posedge clk);
    $display("sparse snoops: longest snoop wait %0d", snoop_wait_max);
    check(snoop_wait_max <= 1, "snoop lookup waited more than one cycle");

    // A queue of lookups: the core is held off until the last is issued,
    // and still gets its forced slot
    set_rates(100, 100, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    rate_queue = 100;
    clear_stats();
    repeat (2000) @(posedge clk);
    $display("queued lookups: core %0d of 2000, longest low run %0d, longest snoop wait %0d",
             core_slots, low_run_max, snoop_wait_max);
    check(low_run_max == 3, "queued lookups did not hold the core off");
    check(core_slots >= 500, "core below one slot in four behind queued lookups");
    check(snoop_wait_max <= 1, "queued snoop lookup waited more than one cycle");
    rate_queue = 0;

    // Everything at once, with locks, removals, forced drains and lookups
    // held behind a pass on their set
    set_rates(90, 15, 15, 15, 15, 15, 15, 30, 50, 20, 20, 20, 20);
    rate_hold = 20;
    clear_stats();
    repeat (20000) @(posedge clk);
    $display("mixed: core %0d slots, low run %0d, sweep wait %0d", core_slots, low_run_max,
             sweep_wait_max);
    check(low_run_max <= 3, "core starved past three cycles with sweeps");

    // Prefetch under a busy core: free slots first, else an aged candidate
    // takes one core slot in three
    set_rates(100, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    rate_hold = 0;
    rate_pf = 100;
    // Requests left from the mixed phase are served first, and an eviction
    // read among them may take a prefetch's turn
    repeat (20) @(posedge clk);
    clear_stats();
    repeat (2700) @(posedge clk);
    $display("prefetch under core: core %0d of 2700, prefetch %0d, longest prefetch wait %0d",
             core_slots, pf_slots, pf_wait_max);
    check(pf_wait_max <= PrefetchWait, "prefetch waited past its aging limit");
    // The phase may start inside a round
    check(core_slots >= 2700 - 2700 / PrefetchRound - PrefetchRound,
          "prefetch took more than one core slot a round");
    check(pf_slots >= 2700 / PrefetchRound - 10, "aged prefetches not served");

    // Prefetch into idle slots: the core leaves most cycles free
    set_rates(20, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    clear_stats();
    repeat (2000) @(posedge clk);
    $display("prefetch beside a light core: prefetch %0d of 2000, longest wait %0d", pf_slots,
             pf_wait_max);
    check(pf_slots >= 1500, "prefetch left idle slots unused");

    // Sweep and prefetch both aging against a busy core
    set_rates(100, 0, 0, 0, 0, 0, 100, 0, 0, 0, 0, 0, 0);
    clear_stats();
    repeat (2000) @(posedge clk);
    $display("sweep and prefetch under core: core %0d, sweep wait %0d, prefetch wait %0d",
             core_slots, sweep_wait_max, pf_wait_max);
    check(sweep_wait_max <= 4, "sweep waited past its aging limit beside prefetches");
    check(pf_wait_max <= PrefetchWait + 2, "prefetch starved by sweeps");
    // An aged sweep takes at most one core slot in five, a prefetch one in a round
    check(core_slots >= 2000 - 2000 / 5 - 2000 / PrefetchRound - 10,
          "core lost more than its share to sweeps and prefetches");

    // Everything at once with prefetches
    set_rates(90, 15, 15, 15, 15, 15, 15, 30, 50, 20, 20, 20, 20);
    rate_hold = 20;
    rate_pf = 40;
    clear_stats();
    repeat (20000) @(posedge clk);
    $display("mixed with prefetch: core %0d, prefetch %0d, low run %0d, prefetch wait %0d",
             core_slots, pf_slots, low_run_max, pf_wait_max);
    check(low_run_max <= 3, "core starved past three cycles with sweeps and prefetches");
    // A turn lost to a snoop or forced side operation starts another wait,
    // so the bound here is loose and only catches starvation.
    check(pf_wait_max <= 100, "prefetch starved in the mix");

    // Heavy snoops with sweeps and prefetches: snoops take most slots the
    // core does not, so aged turns meet the forced cycle and give way
    set_rates(100, 70, 0, 0, 0, 0, 100, 0, 0, 0, 0, 0, 0);
    rate_hold = 0;
    rate_pf = 100;
    clear_stats();
    repeat (4000) @(posedge clk);
    $display("snoops with aged turns: core %0d of 4000, low run %0d, %0d forced over a turn",
             core_slots, low_run_max, forced_over_aged);
    $display("snoops with aged turns: turns late by %0d (sweep) and %0d (prefetch)",
             sweep_late_max, pf_late_max);
    check(low_run_max <= 3, "core starved past three cycles by aged turns");
    check(core_slots >= 4000 / 4 - 1, "core below one slot in four with aged turns");
    check(forced_over_aged >= 20, "aged turns seldom met the forced cycle");
    check(sweep_late_max == 1, "no sweep turn was deferred");

    // Same with snoops at half rate and holds, so that deferred turns are
    // also taken
    set_rates(100, 50, 10, 10, 10, 10, 60, 10, 10, 10, 10, 10, 10);
    rate_hold = 10;
    rate_pf = 60;
    clear_stats();
    repeat (20000) @(posedge clk);
    $display("half-rate snoops: core %0d of 20000, prefetch %0d, low run %0d, %0d forced over a turn",
             core_slots, pf_slots, low_run_max, forced_over_aged);
    $display("half-rate snoops: turns late by %0d (sweep) and %0d (prefetch)", sweep_late_max,
             pf_late_max);
    check(low_run_max <= 3, "core starved past three cycles in the half-rate mix");
    check(core_slots >= 20000 / 4, "core below one slot in four in the half-rate mix");
    check(forced_over_aged >= 100, "aged turns seldom met the forced cycle in the half-rate mix");
    check(pf_late_max >= 2, "no prefetch turn was deferred past a sweep's");

    // Write-half room: ready falls for room alone, also where three low
    // cycles would force it high, and the rest of the order is kept
    set_rates(100, 30, 10, 10, 10, 10, 10, 30, 30, 10, 10, 10, 10);
    rate_hold = 10;
    rate_pf = 20;
    rate_room_low = 40;
    clear_stats();
    repeat (10000) @(posedge clk);
    $display("room low: %0d cycles lowered for room alone, %0d over a forced turn", room_lows,
             room_over_turn);
    check(room_lows >= 100, "ready seldom lowered for room alone");
    check(room_over_turn >= 10, "room low never met a forced turn");
    rate_room_low = 0;

    // Eviction read beside a core that sends only AMOs and SCs to its set,
    // an ownership lookup and a sweep that ask for its set in every cycle,
    // and prefetches of the set. Each forced core slot brings an AMO that
    // replays, and a lower pass would take the next slot on the set.
    loop_mode = 1'b1;
    set_rates(100, 0, 0, 0, 100, 100, 100, 0, 0, 0, 0, 0, 0);
    rate_hold = 0;
    rate_pf = 50;
    rate_core_rmw = 100;
    rate_same_set = 100;
    repeat (20) @(posedge clk);
    clear_stats();
    repeat (4000) @(posedge clk);
    $display("eviction reads beside AMOs of their set: %0d reads, longest wait %0d, core %0d of 4000",
             evict_grants, evict_waits_max, core_slots);
    check(evict_grants >= 4000 / 8, "eviction reads locked out by AMOs and lower passes");
    check(core_slots >= 4000 / 4 - 1, "core below one slot in four beside eviction reads");

    // Snoop data passes beside AMOs to other lines of their set and side
    // locks of other ways
    set_rates(100, 0, 100, 0, 0, 30, 0, 0, 0, 0, 0, 40, 0);
    rate_pf = 0;
    rate_same_set = 100;
    repeat (20) @(posedge clk);
    clear_stats();
    repeat (4000) @(posedge clk);
    $display("snoop data beside AMOs of their set: %0d passes, longest wait %0d, core %0d of 4000",
             snp_data_grants, snp_data_waits_max, core_slots);
    check(snp_data_grants >= 4000 / 8, "snoop data passes locked out by AMOs of their set");

    // Everything at once through the loop, a third of it on one set
    set_rates(90, 15, 15, 15, 15, 15, 15, 30, 50, 20, 20, 20, 20);
    rate_pf = 30;
    rate_core_rmw = 30;
    rate_same_set = 35;
    repeat (20) @(posedge clk);
    clear_stats();
    repeat (20000) @(posedge clk);
    $display("mixed through the loop: core %0d, eviction wait %0d, snoop data wait %0d, low run %0d",
             core_slots, evict_waits_max, snp_data_waits_max, low_run_max);
    check(low_run_max <= 3, "core starved past three cycles through the loop");
    loop_mode = 1'b0;

    if (errors == 0) $display("PASS tb_pipe_arb");
    else $fatal(1, "FAIL tb_pipe_arb: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "FAIL tb_pipe_arb: watchdog");
  end

endmodule
