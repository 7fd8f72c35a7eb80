// Random test of the way prediction counters 62 and 63 of the error and status unit.
module tb_err_way_counters;
  import mkl1_pkg::*;

  parameter bit EnableCounters = 1'b1;
  parameter int unsigned NumWays = DefWays;

  localparam int unsigned WordReadCounter = 62;
  localparam int unsigned WaysReadCounter = 63;
  localparam int unsigned WatchdogCycles = 50000;

  logic clk;
  logic rst_n;
  logic counter_enable;
  logic counter_clear;
  perf_events_t events;
  logic [31:0] counters[NumCounters];

  mkl1_err_status #(
      .NumWays(NumWays),
      .EnableCounters(EnableCounters)
  ) dut (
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

  // Expected counts from the events driven and the counter rules: counted
  // while enabled, cleared together, each event shown a cycle later, and
  // counter 63 adding the number of ways rather than one
  longint unsigned expected_reads;
  longint unsigned expected_ways;
  longint unsigned pending_reads;
  longint unsigned pending_ways;
  int unsigned full_reads;
  int unsigned empty_reads;

  function automatic void check_all(string when);
    logic [31:0] want_reads;
    logic [31:0] want_ways;
    want_reads = EnableCounters ? 32'(expected_reads) : 32'd0;
    want_ways = EnableCounters ? 32'(expected_ways) : 32'd0;
    if (counters[WordReadCounter] !== want_reads) begin
      errors++;
      $error("cycle %0d: %s: COUNTER[62] is %0d, expected %0d", cycle, when,
             counters[WordReadCounter], want_reads);
    end
    if (counters[WaysReadCounter] !== want_ways) begin
      errors++;
      $error("cycle %0d: %s: COUNTER[63] is %0d, expected %0d", cycle, when,
             counters[WaysReadCounter], want_ways);
    end
    for (int n = 0; n < WordReadCounter; n++) begin
      if (counters[n] !== 32'd0) begin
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
    expected_reads = 0;
    expected_ways = 0;
    pending_reads = 0;
    pending_ways = 0;
    full_reads = 0;
    empty_reads = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int i = 0; i < 20000; i++) begin
      logic word_read;
      int unsigned ways;
      // A word read reads 0 to NumWays ways, mostly one
      word_read = $urandom_range(3) != 0;
      ways = 0;
      if (word_read) begin
        unique case ($urandom_range(5))
          0: ways = 0;
          1: ways = NumWays;
          2: ways = $urandom_range(NumWays);
          default: ways = 1;
        endcase
      end
      if (word_read && ways == NumWays) full_reads++;
      if (word_read && ways == 0) empty_reads++;
      events.word_read = word_read;
      events.ways_read = way_count_t'(ways);
      if ($urandom_range(199) == 0) counter_enable = !counter_enable;
      if (i == 0) counter_enable = 1'b1;
      counter_clear = $urandom_range(2999) == 0;

      check_all("random events");

      expected_reads += pending_reads;
      expected_ways += pending_ways;
      if (counter_clear) begin
        expected_reads = 0;
        expected_ways = 0;
        pending_reads = 0;
        pending_ways = 0;
      end else begin
        pending_reads = (counter_enable && word_read) ? 1 : 0;
        pending_ways = counter_enable ? ways : 0;
      end
      @(posedge clk);
      #1;
    end

    if (expected_reads == 0 || expected_ways <= expected_reads || full_reads == 0
        || empty_reads == 0) begin
      errors++;
      $error("the stimulus missed a case: reads %0d ways %0d full %0d empty %0d", expected_reads,
             expected_ways, full_reads, empty_reads);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS tb_err_way_counters: reads %0d ways %0d", expected_reads, expected_ways);
    $finish;
  end

endmodule
