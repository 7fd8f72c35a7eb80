// Random test of the prefetcher counters 57 to 61 of the error and status unit.
module tb_err_prefetch_counters;
  import mkl1_pkg::*;

  localparam int unsigned FirstPrefetchCounter = 57;
  localparam int unsigned PrefetchCounters = 5;  // pass, sent, drop, useful, late
  localparam int unsigned WatchdogCycles = 50000;

  logic clk;
  logic rst_n;
  logic counter_enable;
  logic counter_clear;
  perf_events_t events;
  logic [31:0] counters[NumCounters];

  mkl1_err_status dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .err_valid_i(1'b0),
      .err_i('0),
      .err_w1c_i('0),
      .err_irq_enable_i('0),
      .retire_threshold_i('0),
      .err_status_o(),
      .err_log_valid_o(),
      .err_log_o(),
      .err_count_o(),
      .err_way_count_o(),
      .irq_o(),
      .retire_valid_o(),
      .retire_way_o(),
      .retire_ready_i(1'b0),
      .retire_done_i(1'b0),
      .counter_enable_i(counter_enable),
      .counter_clear_i(counter_clear),
      .events_i(events),
      .counter_o(counters)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  // Expected counts, from the events driven and the counter rules: counted
  // while enabled, cleared together, each event shown a cycle later
  longint unsigned expected[PrefetchCounters];
  longint unsigned pending [PrefetchCounters];

  function automatic void check_all(string when);
    for (int k = 0; k < PrefetchCounters; k++) begin
      if (counters[FirstPrefetchCounter+k] !== 32'(expected[k])) begin
        errors++;
        $error("cycle %0d: %s: COUNTER[%0d] is %0d, expected %0d", cycle, when,
               FirstPrefetchCounter + k, counters[FirstPrefetchCounter+k], expected[k]);
      end
    end
    // Nothing else counts
    for (int n = 0; n < NumCounters; n++) begin
      if ((n < FirstPrefetchCounter || n >= FirstPrefetchCounter + PrefetchCounters)
          && counters[n] !== 32'd0) begin
        errors++;
        $error("cycle %0d: %s: COUNTER[%0d] is %0d, expected 0", cycle, when, n, counters[n]);
      end
    end
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    events = '0;
    counter_enable = 1'b0;
    counter_clear = 1'b0;
    for (int k = 0; k < PrefetchCounters; k++) begin
      expected[k] = 0;
      pending[k]  = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int i = 0; i < 20000; i++) begin
      logic pass;
      logic sent;
      logic useful;
      logic late;
      pass = $urandom_range(2) == 0;
      sent = pass && $urandom_range(1) == 0;
      useful = $urandom_range(3) == 0;
      late = $urandom_range(4) == 0;
      events.pf.pass = pass;
      events.pf.sent = sent;
      events.pf.drop = pass && !sent;
      events.pf.useful = useful;
      events.pf.late = late;
      if ($urandom_range(199) == 0) counter_enable = !counter_enable;
      if (i == 0) counter_enable = 1'b1;
      counter_clear = $urandom_range(2999) == 0;

      // The values seen now include the events counted up to the last cycle
      check_all("random events");

      for (int k = 0; k < PrefetchCounters; k++) expected[k] += pending[k];
      if (counter_clear) begin
        for (int k = 0; k < PrefetchCounters; k++) begin
          expected[k] = 0;
          pending[k]  = 0;
        end
      end else begin
        pending[0] = counter_enable && pass;
        pending[1] = counter_enable && sent;
        pending[2] = counter_enable && pass && !sent;
        pending[3] = counter_enable && useful;
        pending[4] = counter_enable && late;
      end
      @(posedge clk);
      #1;
    end

    if (expected[0] == 0 || expected[4] == 0) begin
      errors++;
      $error("the counters were never seen above zero");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS tb_err_prefetch_counters: pass %0d sent %0d drop %0d useful %0d late %0d",
             expected[0], expected[1], expected[2], expected[3], expected[4]);
    $finish;
  end

endmodule
