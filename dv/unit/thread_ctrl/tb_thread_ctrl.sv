// Unit testbench of thread control: park reasons, wake timing, configuration park and holds.
module tb_thread_ctrl;
  import mkl1_pkg::*;

  localparam int unsigned NumThreads = 8;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned HoldLength = 16;  // cycles a hold is visible at most
  localparam int unsigned SnoopedHoldLength = 9;  // a hold whose line a snoop waits for
  localparam int unsigned TakeLength = 7;  // a younger hold lets its threads' SCs and AMOs pass
  localparam int unsigned WakeWindow = 2;  // wake events this many cycles before a park count

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic outcome_valid;
  s2_outcome_t outcome;
  logic outcome_misaligned;
  thread_mask_t wake;
  thread_mask_t parked;
  thread_mask_t config_stop;
  thread_mask_t urgent;
  logic mshr_wake_valid;
  wake_t mshr_wake;
  thread_mask_t sb_freed;
  thread_mask_t sb_empty;
  thread_mask_t maint_idle;
  thread_mask_t miss_idle;
  thread_mask_t pf_idle;
  thread_mask_t config_park;
  thread_mask_t quiesced;
  set_idx_t query_set;
  way_mask_t query_ways;
  hold_entry_t [HoldEntries-1:0] holds;
  logic hold_expired;
  logic [SnoopEntries-1:0] snp_valid;
  thread_mask_t hold_threads;
  line_addr_t [SnoopEntries-1:0] snp_line;

  mkl1_thread_ctrl #(
      .NumThreads(NumThreads)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .outcome_valid_i(outcome_valid),
      .outcome_i(outcome),
      .misaligned_i(outcome_misaligned),
      .wake_o(wake),
      .thread_parked_o(parked),
      .config_stop_o(config_stop),
      .drain_urgent_o(urgent),
      .mshr_wake_valid_i(mshr_wake_valid),
      .mshr_wake_i(mshr_wake),
      .sb_freed_i(sb_freed),
      .sb_empty_i(sb_empty),
      .maint_idle_i(maint_idle),
      .miss_idle_i(miss_idle),
      .pf_idle_i(pf_idle),
      .config_park_i(config_park),
      .quiesced_o(quiesced),
      .hold_query_set_i(query_set),
      .hold_query_ways_o(query_ways),
      .hold_o(holds),
      .hold_expired_o(hold_expired),
      .hold_threads_o(hold_threads),
      .snp_wait_valid_i(snp_valid),
      .snp_wait_line_i(snp_line)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Pulses last one cycle; levels stay as set
  task automatic clear_pulses();
    outcome_valid = 1'b0;
    outcome = '0;
    outcome_misaligned = 1'b0;
    mshr_wake_valid = 1'b0;
    mshr_wake = '0;
    sb_freed = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    clear_pulses();
    sb_empty = '1;
    maint_idle = '1;
    miss_idle = '1;
    pf_idle = '1;
    config_park = '0;
    query_set = '0;
    snp_valid = '0;
    for (int s = 0; s < int'(SnoopEntries); s++) snp_line[s] = '0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    #1;
  endtask

  function automatic line_addr_t line_of(int tag, int set);
    return line_addr_t'({36'(tag), 6'(set)});
  endfunction

  task automatic drive_outcome(int thread, op_e op, outcome_e kind, park_reason_e reason,
                               line_addr_t line, int way);
    outcome_valid = 1'b1;
    outcome.thread = thread_id_t'(thread);
    outcome.op = op;
    outcome.outcome = kind;
    outcome.reason = reason;
    outcome.line = line;
    outcome.set = set_idx_t'(line);
    outcome.way = way_idx_t'(way);
    outcome.reissue = 1'b0;
  endtask

  task automatic drive_mshr_wake(thread_mask_t threads, line_addr_t line, int way);
    mshr_wake_valid = 1'b1;
    mshr_wake.threads = threads;
    mshr_wake.own_threads = '0;
    mshr_wake.line = line;
    mshr_wake.set = set_idx_t'(line);
    mshr_wake.way = way_idx_t'(way);
  endtask

  function automatic logic [63:0] holds_on(line_addr_t line);
    logic [63:0] count;
    count = 0;
    for (int h = 0; h < int'(HoldEntries); h++) begin
      if (holds[h].valid && holds[h].line == line) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // DIRECTED: PARK AND WAKE
  // ---------------------------------------------------------------------------
  task automatic directed_miss();
    line_addr_t x;
    line_addr_t y;
    x = line_of('h111, 5);
    y = line_of('h222, 5);
    do_reset();
    drive_outcome(2, OpLoad, OutPark, ParkMiss, x, 0);
    #1;
    expect_eq("no wake in the park's S2 cycle", 64'(wake), 0);
    step();
    clear_pulses();
    expect_eq("parked after the outcome", 64'(parked), 64'h04);
    expect_eq("miss is not urgent", 64'(urgent), 0);
    repeat (5) begin
      expect_eq("no wake before the fill", 64'(wake), 0);
      expect_eq("still parked", 64'(parked[2]), 1);
      step();
    end
    drive_mshr_wake(thread_mask_t'(8'h04), y, 1);
    step();
    clear_pulses();
    expect_eq("fill of another line wakes nothing", 64'(wake), 0);
    repeat (FillPassSpacing - 1) step();
    drive_mshr_wake(thread_mask_t'(8'h24), x, 3);
    step();
    clear_pulses();
    expect_eq("fill wakes the parked thread only", 64'(wake), 64'h04);
    expect_eq("fill hold on the line", 64'(holds_on(x)), 1);
    query_set = set_idx_t'(5);
    #1;
    expect_eq("hold query", 64'(query_ways), 64'h08);
    step();
    expect_eq("wake is a pulse", 64'(wake), 0);
    expect_eq("unparked after the wake", 64'(parked), 0);
  endtask

  task automatic directed_immediate_and_in_flight();
    do_reset();
    // Condition already true: the wake comes with the park's response cycle
    drive_outcome(1, OpLr, OutPark, ParkSbDrain, line_of(1, 1), 0);
    step();
    clear_pulses();
    expect_eq("immediate wake", 64'(wake), 64'h02);
    expect_eq("parked mask covers the in-flight requests", 64'(parked), 64'h02);
    step();
    expect_eq("one wake only", 64'(wake), 0);
    expect_eq("parked for a second cycle", 64'(parked), 64'h02);
    step();
    expect_eq("parked for a third cycle", 64'(parked), 64'h02);
    step();
    expect_eq("parked ends", 64'(parked), 0);

    // An entry freed one and two cycles before the park outcome still wakes
    for (int lead = 1; lead <= 3; lead++) begin
      sb_freed = thread_mask_t'(8'h10);
      step();
      clear_pulses();
      repeat (lead - 1) step();
      drive_outcome(4, OpStore, OutPark, ParkSbFull, line_of(2, 2), 0);
      step();
      clear_pulses();
      if (lead <= int'(WakeWindow)) begin
        expect_eq($sformatf("free %0d cycles ahead wakes", lead), 64'(wake), 64'h10);
      end else begin
        expect_eq("free three cycles ahead is too old", 64'(wake), 0);
        expect_eq("full park is urgent", 64'(urgent), 64'h10);
        repeat (4) begin
          expect_eq("still waiting for a free", 64'(wake), 0);
          step();
        end
        sb_freed = thread_mask_t'(8'h10);
        step();
        clear_pulses();
        expect_eq("free wakes", 64'(wake), 64'h10);
      end
      repeat (4) step();
      expect_eq("not urgent after the wake", 64'(urgent), 0);
    end

    // A fill that completes two cycles before the park outcome
    drive_mshr_wake(thread_mask_t'(8'h01), line_of(3, 3), 0);
    step();
    clear_pulses();
    step();
    drive_outcome(0, OpLoad, OutPark, ParkMiss, line_of(3, 3), 0);
    step();
    clear_pulses();
    expect_eq("fill in flight wakes", 64'(wake), 64'h01);
  endtask

  task automatic directed_drain_reasons();
    do_reset();
    // FENCE waits for an empty buffer and idle maintenance
    sb_empty[3]   = 1'b0;
    maint_idle[3] = 1'b0;
    drive_outcome(3, OpFence, OutPark, ParkSbDrain, '0, 0);
    step();
    clear_pulses();
    expect_eq("drain park is urgent", 64'(urgent), 64'h08);
    repeat (3) step();
    sb_empty[3] = 1'b1;
    step();
    expect_eq("fence still waits for maintenance", 64'(wake), 0);
    step();
    maint_idle[3] = 1'b1;
    step();
    expect_eq("fence wakes", 64'(wake), 64'h08);

    // An AMO does not wait for maintenance
    repeat (4) step();
    sb_empty[5]   = 1'b0;
    maint_idle[5] = 1'b0;
    drive_outcome(5, OpAmo, OutPark, ParkSbDrain, line_of(4, 4), 0);
    step();
    clear_pulses();
    expect_eq("amo waits for the buffer", 64'(wake), 0);
    sb_empty[5] = 1'b1;
    step();
    expect_eq("amo wakes on empty", 64'(wake), 64'h20);

    // Maintenance slot busy
    repeat (4) step();
    maint_idle[6] = 1'b0;
    drive_outcome(6, OpCboClean, OutPark, ParkMaint, line_of(5, 5), 0);
    step();
    clear_pulses();
    expect_eq("maint park waits", 64'(wake), 0);
    expect_eq("maint park is not urgent", 64'(urgent), 0);
    maint_idle[5] = 1'b1;
    step();
    expect_eq("other thread's maintenance does not wake", 64'(wake), 0);
    maint_idle[6] = 1'b1;
    step();
    expect_eq("maintenance idle wakes", 64'(wake), 64'h40);
  endtask

  task automatic directed_config();
    do_reset();
    config_park[6] = 1'b1;
    sb_empty[6] = 1'b0;
    step();
    expect_eq("stop shown a cycle after the register", 64'(config_stop), 64'h40);
    step();
    expect_eq("not quiesced with stores left", 64'(quiesced), 0);
    drive_outcome(6, OpLoad, OutPark, ParkConfig, line_of(6, 6), 0);
    step();
    clear_pulses();
    expect_eq("config park does not wake", 64'(wake), 0);
    sb_empty[6] = 1'b1;
    step();
    step();
    expect_eq("quiesced once idle", 64'(quiesced), 64'h40);
    miss_idle[6] = 1'b0;
    step();
    step();
    expect_eq("not quiesced with a miss", 64'(quiesced), 0);
    miss_idle[6] = 1'b1;
    step();
    step();
    expect_eq("quiesced after the miss", 64'(quiesced), 64'h40);
    pf_idle[6] = 1'b0;
    step();
    step();
    expect_eq("not quiesced with a prefetch candidate or pass", 64'(quiesced), 0);
    pf_idle[5] = 1'b0;
    pf_idle[6] = 1'b1;
    repeat (5) step();
    expect_eq("no wake while held", 64'(wake), 0);
    expect_eq("quiesced again", 64'(quiesced), 64'h40);
    pf_idle[5] = 1'b1;
    config_park[6] = 1'b0;
    step();
    expect_eq("release wakes", 64'(wake), 64'h40);
    expect_eq("stop dropped", 64'(config_stop), 0);
    expect_eq("quiesced dropped", 64'(quiesced), 0);

    // An idle thread is quiesced without ever issuing
    config_park[2] = 1'b1;
    step();
    step();
    expect_eq("idle thread quiesced", 64'(quiesced), 64'h04);
    config_park[2] = 1'b0;
    step();
    expect_eq("idle thread not woken", 64'(wake), 0);
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED: HOLDS
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] lr_holds_of(int thread);
    return 64'(holds[FillHoldEntries+thread].valid);
  endfunction

  task automatic directed_holds();
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    line_addr_t d;
    a = line_of('h31, 9);
    b = line_of('h32, 10);
    c = line_of('h33, 11);
    d = line_of('h34, 12);
    do_reset();

    // Timeout: the waiter is not parked and its buffer never drains
    sb_empty[0] = 1'b0;
    drive_mshr_wake(thread_mask_t'(8'h01), a, 2);
    step();
    clear_pulses();
    query_set = set_idx_t'(9);
    for (int i = 0; i < int'(HoldLength); i++) begin
      #1;
      expect_eq($sformatf("held cycle %0d", i), 64'(query_ways), 64'h04);
      expect_eq($sformatf("expiry pulse in cycle %0d", i), 64'(hold_expired),
                64'(i == int'(HoldLength) - 1));
      step();
    end
    #1;
    expect_eq("hold ends after sixteen cycles", 64'(query_ways), 0);

    // A second completion on a held line starts a hold of its own, and each
    // ends at its own limit
    drive_mshr_wake(thread_mask_t'(8'h01), a, 2);
    step();
    clear_pulses();
    repeat (3) step();
    drive_mshr_wake(thread_mask_t'(8'h01), a, 2);
    step();
    clear_pulses();
    expect_eq("two holds on one line", 64'(holds_on(a)), 2);
    repeat (12) step();
    expect_eq("first hold ended", 64'(holds_on(a)), 1);
    repeat (4) step();
    expect_eq("second hold ended", 64'(holds_on(a)), 0);
    sb_empty[0] = 1'b1;

    // Early end: the woken thread completes its access to the line
    drive_outcome(1, OpLoad, OutPark, ParkMiss, b, 0);
    step();
    clear_pulses();
    drive_mshr_wake(thread_mask_t'(8'h02), b, 5);
    step();
    clear_pulses();
    expect_eq("woken", 64'(wake), 64'h02);
    query_set = set_idx_t'(10);
    repeat (3) begin
      #1;
      expect_eq("held while the re-issue is on its way", 64'(query_ways), 64'h20);
      step();
    end
    drive_outcome(1, OpLoad, OutReplay, ParkNone, b, 5);
    step();
    clear_pulses();
    #1;
    expect_eq("a replay does not end the hold", 64'(query_ways), 64'h20);
    drive_outcome(1, OpLoad, OutComplete, ParkNone, b, 5);
    #1;
    expect_eq("held in the completing cycle", 64'(query_ways), 64'h20);
    expect_eq("an early end is no expiry", 64'(hold_expired), 0);
    step();
    clear_pulses();
    #1;
    expect_eq("hold ends after the re-issue", 64'(query_ways), 0);

    // A fill that grants only store ownership holds the line until the thread
    // frees a store buffer entry
    sb_empty[5] = 1'b0;
    drive_mshr_wake('0, c, 1);
    mshr_wake.own_threads = thread_mask_t'(8'h20);
    step();
    clear_pulses();
    expect_eq("ownership fill hold", 64'(holds_on(c)), 1);
    repeat (3) step();
    expect_eq("held until the thread frees an entry", 64'(holds_on(c)), 1);
    sb_freed[5] = 1'b1;
    step();
    clear_pulses();
    expect_eq("freed entry ends the ownership hold", 64'(holds_on(c)), 0);
    drive_mshr_wake('0, c, 1);
    step();
    clear_pulses();
    expect_eq("a fill naming no thread starts no hold", 64'(holds_on(c)), 0);
    sb_empty[5] = 1'b1;
    repeat (FillPassSpacing - 1) step();

    // No hold while a snoop waits on the line
    snp_valid[SnoopEntries-1] = 1'b1;
    snp_line[SnoopEntries-1] = c;
    drive_mshr_wake(thread_mask_t'(8'h01), c, 1);
    step();
    clear_pulses();
    expect_eq("no fill hold under a waiting snoop", 64'(holds_on(c)), 0);
    drive_outcome(3, OpLr, OutComplete, ParkNone, c, 1);
    step();
    clear_pulses();
    expect_eq("no LR hold under a waiting snoop", 64'(holds_on(c)), 0);
    snp_valid[SnoopEntries-1] = 1'b0;
    step();

    // A snoop that comes to an LR hold cuts it to nine cycles
    drive_outcome(3, OpLr, OutComplete, ParkNone, c, 1);
    step();
    clear_pulses();
    snp_valid[SnoopEntries-1] = 1'b1;
    snp_line[SnoopEntries-1] = c;
    expect_eq("LR hold before the snoop", 64'(holds_on(c)), 1);
    repeat (SnoopedHoldLength - 1) begin
      step();
      expect_eq("LR hold under the snoop", 64'(holds_on(c)), 1);
    end
    step();
    expect_eq("LR hold cut by the snoop", 64'(holds_on(c)), 0);
    snp_valid[SnoopEntries-1] = 1'b0;

    // A misaligned LR completes with the error flag and starts no hold
    drive_outcome(2, OpLr, OutComplete, ParkNone, c, 1);
    outcome_misaligned = 1'b1;
    step();
    clear_pulses();
    expect_eq("no hold after a misaligned LR", 64'(holds_on(c)), 0);
    expect_eq("no LR hold of its thread", lr_holds_of(2), 0);
    query_set = set_idx_t'(11);
    #1;
    expect_eq("its set and way are not held", 64'(query_ways), 0);

    // LR hold ends at the thread's SC, not at another thread's
    drive_outcome(3, OpLr, OutComplete, ParkNone, c, 1);
    step();
    clear_pulses();
    expect_eq("LR hold", 64'(holds_on(c)), 1);
    expect_eq("LR hold in the thread's entry", lr_holds_of(3), 1);
    drive_outcome(4, OpSc, OutComplete, ParkNone, c, 1);
    step();
    clear_pulses();
    expect_eq("other SC leaves the hold", 64'(holds_on(c)), 1);
    drive_outcome(3, OpSc, OutComplete, ParkNone, c, 1);
    step();
    clear_pulses();
    expect_eq("own SC ends the hold", 64'(holds_on(c)), 0);

    // A thread's next LR replaces its LR hold
    drive_outcome(3, OpLr, OutComplete, ParkNone, c, 1);
    step();
    clear_pulses();
    drive_outcome(3, OpLr, OutComplete, ParkNone, d, 6);
    step();
    clear_pulses();
    expect_eq("old LR hold gone", 64'(holds_on(c)), 0);
    expect_eq("new LR hold", 64'(holds_on(d)), 1);
    drive_outcome(3, OpLr, OutReplay, ParkNone, c, 1);
    step();
    clear_pulses();
    expect_eq("a replayed LR ends the thread's LR hold", 64'(holds_on(d)), 0);

    // An LR woken by a fill starts its own hold, and its completion releases
    // the fill hold
    drive_outcome(7, OpLr, OutPark, ParkMiss, d, 0);
    step();
    clear_pulses();
    drive_mshr_wake(thread_mask_t'(8'h80), d, 6);
    step();
    clear_pulses();
    repeat (10) step();
    drive_outcome(7, OpLr, OutComplete, ParkNone, d, 6);
    step();
    clear_pulses();
    expect_eq("only the LR hold is left", 64'(holds_on(d)), 1);
    expect_eq("it is thread 7's", lr_holds_of(7), 1);
    query_set = set_idx_t'(12);
    for (int i = 0; i < int'(HoldLength); i++) begin
      #1;
      expect_eq($sformatf("LR hold cycle %0d", i), 64'(query_ways), 64'h40);
      expect_eq($sformatf("LR expiry pulse in cycle %0d", i), 64'(hold_expired),
                64'(i == int'(HoldLength) - 1));
      step();
    end
    #1;
    expect_eq("LR hold times out", 64'(query_ways), 0);
    expect_eq("nothing held", 64'(holds_on(a) + holds_on(b) + holds_on(c) + holds_on(d)), 64'(0));
  endtask

  // The hold after an SC's upgrade lasts until the woken SC completes, at
  // most 16 cycles, or 9 while a snoop waits for its line. An SC taken 6
  // cycles after its wake under a snoop is shown completes while the line is
  // still held.
  task automatic directed_sc_hold();
    line_addr_t x;
    int wake_cycle;
    x = line_of('h51, 20);
    do_reset();
    query_set = set_idx_t'(20);

    for (int late = 0; late < 2; late++) begin
      drive_outcome(2, OpLr, OutComplete, ParkNone, x, 4);
      step();
      clear_pulses();
      drive_outcome(2, OpSc, OutPark, ParkMiss, x, 4);
      step();
      clear_pulses();
      expect_eq("an SC that parks keeps the LR hold", lr_holds_of(2), 1);
      repeat (4) step();
      drive_mshr_wake(thread_mask_t'(8'h04), x, 4);
      step();
      clear_pulses();
      expect_eq("SC woken", 64'(wake), 64'h04);
      wake_cycle = int'(cycle);
      expect_eq("fill hold beside the LR hold", 64'(holds_on(x)), 2);

      // A snoop now waits on the line, and the woken thread's store buffer
      // activity does not end its hold
      snp_valid[0] = 1'b1;
      snp_line[0]  = x;
      sb_freed[2]  = 1'b1;
      step();
      clear_pulses();
      if (late == 0) begin
        // Accepted 6 cycles after the wake, S2 two cycles later, in the
        // hold's last cycle
        while (int'(cycle) < wake_cycle + 8) begin
          #1;
          expect_eq("held until the SC", 64'(query_ways), 64'h10);
          step();
        end
        #1;
        expect_eq("held in the SC's S2 cycle", 64'(query_ways), 64'h10);
        drive_outcome(2, OpSc, OutComplete, ParkNone, x, 4);
        step();
        clear_pulses();
        expect_eq("SC ends both holds", 64'(holds_on(x)), 0);
      end else begin
        // Never re-issued: the hold ends at the snooped limit and no new one
        // starts
        while (int'(cycle) < wake_cycle + int'(SnoopedHoldLength)) begin
          #1;
          expect_eq("held for the snooped limit", 64'(query_ways != 0), 1);
          step();
        end
        expect_eq("fill hold ended at its limit", 64'(holds_on(x)), 0);
        drive_mshr_wake(thread_mask_t'(8'h01), x, 4);
        drive_outcome(5, OpLr, OutComplete, ParkNone, x, 4);
        step();
        clear_pulses();
        expect_eq("no new hold while the snoop waits", 64'(holds_on(x)), 0);
        drive_outcome(2, OpSc, OutComplete, ParkNone, x, 4);
        step();
        clear_pulses();
      end
      snp_valid[0] = 1'b0;
      repeat (4) step();
    end
  endtask

  function automatic logic [63:0] fill_holds_live();
    logic [63:0] count;
    count = 0;
    for (int f = 0; f < int'(FillHoldEntries); f++) count += 64'(holds[f].valid);
    return count;
  endfunction

  // Fill completions as close as the pipeline makes them, whose threads never
  // make progress, fill the table. The next one takes the entry of the first,
  // which ends one cycle before it.
  task automatic directed_fill_table();
    int fills;
    fills = int'(FillHoldEntries) + 2;
    do_reset();
    sb_empty = '0;
    step();
    for (int k = 0; k < fills; k++) begin
      int live;
      live = 0;
      for (int j = 0; j <= k; j++) begin
        if ((k - j) * int'(FillPassSpacing) < int'(HoldLength)) live++;
      end
      drive_mshr_wake(thread_mask_t'(8'h01 << (k % int'(NumThreads))), line_of('h60 + k, k), 0);
      step();
      clear_pulses();
      expect_eq($sformatf("fill holds live after fill %0d", k), fill_holds_live(), 64'(live));
      expect_eq($sformatf("fill %0d holds its line", k), holds_on(line_of('h60 + k, k)), 1);
      if (k == int'(FillHoldEntries) - 1) begin
        expect_eq("table full", fill_holds_live(), 64'(FillHoldEntries));
      end
      if (k < fills - 1) repeat (FillPassSpacing - 1) step();
    end
    for (int t = 0; t < int'(NumThreads); t++) begin
      drive_outcome(t, OpLr, OutComplete, ParkNone, line_of('h70 + t, 30 + t), 0);
      step();
      clear_pulses();
    end
    for (int t = 0; t < int'(NumThreads); t++) begin
      expect_eq($sformatf("LR hold of thread %0d beside the fill holds", t), lr_holds_of(t), 1);
    end
    repeat (HoldLength) step();
    expect_eq("fill holds end at their limit", fill_holds_live(), 0);
    sb_empty = '1;
    step();
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM HOLDS
  // ---------------------------------------------------------------------------
  // A model of the hold rules as specified: fill holds wait for the threads
  // the fill names, LR holds for the thread's SC, and every hold ends after
  // 16 cycles, or 9 while a snoop waits for its line. Fill completions come
  // at least FillPassSpacing cycles apart. The threads named for SC and AMO
  // passes are those of holds younger than TakeLength in the next cycle,
  // none while a hold whose line a snoop waited for is that old.
  // Threads are never parked here, so no fill wakes one.
  typedef struct {
    line_addr_t line;
    thread_mask_t pending;
    int age;
  } hold_model_t;

  hold_model_t fill_model[$];
  bit lr_model_valid[NumThreads];
  line_addr_t lr_model_line[NumThreads];
  int lr_model_age[NumThreads];
  int unsigned stat_fill_holds = 0;
  int unsigned stat_last_entry = 0;  // fills that found one free entry in the model

  task automatic random_holds(int cycles);
    line_addr_t pool[10];
    int last_fill;
    for (int k = 0; k < 10; k++) pool[k] = line_of('h900 + k, k % 6);
    do_reset();
    fill_model.delete();
    for (int t = 0; t < int'(NumThreads); t++) lr_model_valid[t] = 0;
    last_fill = -100;

    for (int i = 0; i < cycles; i++) begin
      int now;
      bit fill_now;
      bit expiry;
      thread_mask_t progress;
      now = int'(cycle);

      // Registered outputs of the last cycle
      begin
        thread_mask_t waited;
        bit any_old;  // a hold whose line a snoop waited for is too old
        any_old = 0;
        waited = '0;
        foreach (fill_model[e]) begin
          bit was;
          was = 0;
          for (int s = 0; s < int'(SnoopEntries); s++)
          if (snp_valid[s] && snp_line[s] == fill_model[e].line) was = 1;
          if (fill_model[e].age >= 1 && fill_model[e].age < int'(TakeLength)) waited |= fill_model[e].pending;
          if (was && fill_model[e].age >= int'(TakeLength)) any_old = 1;
        end
        for (int t = 0; t < int'(NumThreads); t++) begin
          bit was;
          was = 0;
          for (int s = 0; s < int'(SnoopEntries); s++)
          if (snp_valid[s] && snp_line[s] == lr_model_line[t]) was = 1;
          if (lr_model_valid[t] && lr_model_age[t] >= 1 && lr_model_age[t] < int'(TakeLength)) waited[t] = 1'b1;
          if (lr_model_valid[t] && was && lr_model_age[t] >= int'(TakeLength)) any_old = 1;
        end
        if (any_old) waited = '0;
        expect_eq("threads that holds wait for", 64'(hold_threads), 64'(waited));
      end
      for (int k = 0; k < 10; k++) begin
        bit held;
        held = 0;
        foreach (fill_model[e]) if (fill_model[e].line == pool[k]) held = 1;
        for (int t = 0; t < int'(NumThreads); t++) begin
          if (lr_model_valid[t] && lr_model_line[t] == pool[k]) held = 1;
        end
        expect_eq($sformatf("line %0d held", k), 64'(holds_on(pool[k]) != 0), 64'(held));
      end

      // Stimulus
      clear_pulses();
      for (int t = 0; t < int'(NumThreads); t++) begin
        if ($urandom_range(99) < 10) sb_empty[t] = ($urandom_range(99) < 20);
        sb_freed[t] = ($urandom_range(99) < 2);
      end
      for (int s = 0; s < int'(SnoopEntries); s++) begin
        if ($urandom_range(99) < 5) begin
          snp_valid[s] = !snp_valid[s];
          snp_line[s]  = pool[$urandom_range(9)];
        end
      end
      fill_now = now - last_fill >= int'(FillPassSpacing) && $urandom_range(99) < 60;
      if (fill_now) begin
        drive_mshr_wake($urandom_range(99) < 30 ? '0 : thread_mask_t'($urandom_range(255)),
                        pool[$urandom_range(9)], 1);
        mshr_wake.own_threads = $urandom_range(99) < 50 ? '0 : thread_mask_t'($urandom_range(255));
        last_fill = now;
      end
      if ($urandom_range(99) < 50) begin
        int t;
        int pick;
        op_e op;
        outcome_e kind;
        t = $urandom_range(NumThreads - 1);
        pick = $urandom_range(9);
        op = pick < 4 ? OpLr : (pick < 7 ? OpSc : OpLoad);
        kind = $urandom_range(99) < 80 ? OutComplete : OutReplay;
        drive_outcome(t, op, kind, ParkNone, pool[$urandom_range(9)], 1);
        outcome_misaligned = op != OpLoad && $urandom_range(99) < 15;
      end
      #1;

      // Model, for the edge that ends this cycle
      expiry   = 0;
      progress = (sb_freed | sb_empty);
      for (int e = fill_model.size() - 1; e >= 0; e--) begin
        bit fsnooped;
        fsnooped = 0;
        for (int s = 0; s < int'(SnoopEntries); s++)
        if (snp_valid[s] && snp_line[s] == fill_model[e].line) fsnooped = 1;
        if (fill_model[e].age == int'(HoldLength) - 1
            || (fsnooped && fill_model[e].age >= int'(SnoopedHoldLength) - 1)) begin
          expiry = 1;
          fill_model.delete(e);
          continue;
        end
        fill_model[e].pending &= ~progress;
        if (outcome_valid && outcome.outcome == OutComplete && outcome.line == fill_model[e].line)
          fill_model[e].pending[outcome.thread] = 1'b0;
        if (fill_model[e].pending == '0) fill_model.delete(e);
        else fill_model[e].age++;
      end
      for (int t = 0; t < int'(NumThreads); t++) begin
        bit snooped;
        if (!lr_model_valid[t]) continue;
        snooped = 0;
        for (int s = 0; s < int'(SnoopEntries); s++)
        if (snp_valid[s] && snp_line[s] == lr_model_line[t]) snooped = 1;
        if (lr_model_age[t] == int'(HoldLength) - 1
            || (snooped && lr_model_age[t] >= int'(SnoopedHoldLength) - 1)) begin
          expiry = 1;
          lr_model_valid[t] = 0;
        end else if (outcome_valid && int'(outcome.thread) == t
                     && (outcome.op == OpLr || (outcome.op == OpSc && outcome.outcome == OutComplete))) begin
          lr_model_valid[t] = 0;
        end else begin
          lr_model_age[t]++;
        end
      end
      expect_eq("hold expiry", 64'(hold_expired), 64'(expiry));
      if (fill_now) begin
        bit waits;
        waits = 0;
        for (int s = 0; s < int'(SnoopEntries); s++)
        if (snp_valid[s] && snp_line[s] == mshr_wake.line) waits = 1;
        if (!waits && (mshr_wake.threads | mshr_wake.own_threads) != '0) begin
          hold_model_t h;
          if (fill_model.size() >= int'(FillHoldEntries))
            fail("a fill found every entry of the model's table live");
          if (fill_model.size() == int'(FillHoldEntries) - 1) stat_last_entry++;
          h.line = mshr_wake.line;
          h.pending = mshr_wake.threads | mshr_wake.own_threads;
          h.age = 0;
          fill_model.push_back(h);
          stat_fill_holds++;
        end
      end
      if (outcome_valid && outcome.op == OpLr && outcome.outcome == OutComplete
          && !outcome_misaligned) begin
        bit waits;
        waits = 0;
        for (int s = 0; s < int'(SnoopEntries); s++)
        if (snp_valid[s] && snp_line[s] == outcome.line) waits = 1;
        if (!waits) begin
          lr_model_valid[outcome.thread] = 1;
          lr_model_line[outcome.thread]  = outcome.line;
          lr_model_age[outcome.thread]   = 0;
        end
      end
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM PARK AND WAKE
  // ---------------------------------------------------------------------------
  // The model keeps each park's reason and computes the first cycle in which
  // its condition holds. The wake must be shown exactly one cycle later.
  typedef struct {
    bit parked;
    park_reason_e reason;
    bit fence;
    line_addr_t line;
    int park_cycle;
    int free_at;  // earliest cycle of a new park
  } thread_model_t;

  thread_model_t tm[NumThreads];
  bit [NumThreads-1:0] expect_wake;
  int freed_seen[NumThreads];  // last cycle with a free, per thread
  int fill_seen_cycle[NumThreads];  // last cycle with an MSHR completion naming the thread
  line_addr_t fill_seen_line[NumThreads][3];  // lines of completions 0, 1 and 2 cycles back
  bit fill_seen_valid[NumThreads][3];
  int unsigned stat_wakes = 0;

  task automatic random_phase(int cycles);
    line_addr_t pool[4];
    int last_fill;
    last_fill = -100;
    for (int k = 0; k < 4; k++) pool[k] = line_of('h700 + k, k);
    do_reset();
    for (int t = 0; t < int'(NumThreads); t++) begin
      tm[t].parked  = 0;
      tm[t].free_at = 0;
      for (int h = 0; h < 3; h++) fill_seen_valid[t][h] = 0;
    end
    expect_wake = '0;

    for (int i = 0; i < cycles; i++) begin
      int now;
      bit [NumThreads-1:0] cond;
      now = int'(cycle);

      // Registered outputs against last cycle's expectation
      expect_eq("wake", 64'(wake), 64'(expect_wake));

      // Levels
      for (int t = 0; t < int'(NumThreads); t++) begin
        if ($urandom_range(99) < 15) sb_empty[t] = !sb_empty[t];
        if ($urandom_range(99) < 15) maint_idle[t] = !maint_idle[t];
        if ($urandom_range(99) < 5) config_park[t] = !config_park[t];
      end
      clear_pulses();
      for (int t = 0; t < int'(NumThreads); t++) sb_freed[t] = ($urandom_range(99) < 8);
      // Completions keep the pipeline's spacing
      if (now - last_fill >= int'(FillPassSpacing) && $urandom_range(99) < 20) begin
        thread_mask_t threads;
        threads = thread_mask_t'($urandom);
        drive_mshr_wake(threads, pool[$urandom_range(3)], 0);
        last_fill = now;
      end

      // At most one park outcome a cycle, for a thread that is not parked
      if ($urandom_range(99) < 40) begin
        int t;
        t = $urandom_range(NumThreads - 1);
        if (!tm[t].parked && now >= tm[t].free_at) begin
          park_reason_e r;
          op_e op;
          unique case ($urandom_range(
              4
          ))
            0: r = ParkMiss;
            1: r = ParkSbFull;
            2: r = ParkSbDrain;
            3: r = ParkMaint;
            default: r = ParkConfig;
          endcase
          op = (r == ParkSbDrain && $urandom_range(1) == 1) ? OpFence : OpLoad;
          drive_outcome(t, op, OutPark, r, pool[$urandom_range(3)], 0);
          tm[t].parked = 1;
          tm[t].reason = r;
          tm[t].fence = (op == OpFence);
          tm[t].line = outcome.line;
          tm[t].park_cycle = now;
        end
      end

      // Shift the model's record of recent completions and frees
      for (int t = 0; t < int'(NumThreads); t++) begin
        fill_seen_valid[t][2] = fill_seen_valid[t][1];
        fill_seen_line[t][2]  = fill_seen_line[t][1];
        fill_seen_valid[t][1] = fill_seen_valid[t][0];
        fill_seen_line[t][1]  = fill_seen_line[t][0];
        fill_seen_valid[t][0] = mshr_wake_valid && mshr_wake.threads[t];
        fill_seen_line[t][0]  = mshr_wake.line;
        if (sb_freed[t]) freed_seen[t] = now;
      end

      // Conditions as the interface states them
      expect_wake = '0;
      for (int t = 0; t < int'(NumThreads); t++) begin
        cond[t] = 0;
        if (!tm[t].parked) continue;
        unique case (tm[t].reason)
          ParkMiss: begin
            for (int h = 0; h < 3; h++) begin
              // Completions before the park count back to the window
              if (fill_seen_valid[t][h] && fill_seen_line[t][h] == tm[t].line
                  && now - h >= tm[t].park_cycle - int'(WakeWindow)) begin
                cond[t] = 1;
              end
            end
          end
          ParkSbFull: cond[t] = freed_seen[t] >= tm[t].park_cycle - int'(WakeWindow);
          ParkSbDrain: cond[t] = sb_empty[t] && (!tm[t].fence || maint_idle[t]);
          ParkMaint: cond[t] = maint_idle[t];
          default: cond[t] = !config_park[t];
        endcase
        if (cond[t]) begin
          expect_wake[t] = 1;
          tm[t].parked   = 0;
          tm[t].free_at  = now + 2 + $urandom_range(6);
          stat_wakes++;
        end
      end
      step();
    end
    expect_eq("last wake", 64'(wake), 64'(expect_wake));
  endtask

  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    for (int t = 0; t < int'(NumThreads); t++) freed_seen[t] = -100;
    rst_n = 1'b0;
    clear_pulses();
    directed_miss();
    directed_immediate_and_in_flight();
    directed_drain_reasons();
    directed_config();
    directed_holds();
    directed_sc_hold();
    directed_fill_table();
    $display("directed cases done, %0d checks", checks);
    random_holds(cycles / 4);
    $display("random holds: %0d fill holds, %0d of them into the last free entry", stat_fill_holds,
             stat_last_entry);
    if (stat_fill_holds < 100 || stat_last_entry < 3) fail("random hold phase reached too little");
    random_phase(cycles);
    $display("random: %0d wakes", stat_wakes);
    if (stat_wakes < 100) fail("random phase woke too few threads");
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
