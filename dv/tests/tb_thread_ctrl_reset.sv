// Thread control across a reset that falls while a wake event is on its inputs.
module tb_thread_ctrl_reset
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = 8
);

  logic clk;
  logic rst_n;
  logic outcome_valid;
  s2_outcome_t outcome;
  thread_mask_t wake;
  thread_mask_t parked;
  thread_mask_t config_stop;
  thread_mask_t urgent;
  logic mshr_wake_valid;
  wake_t mshr_wake;
  thread_mask_t quiesced;
  way_mask_t query_ways;
  hold_entry_t [HoldEntries-1:0] holds;
  logic hold_expired;

  mkl1_thread_ctrl #(
      .NumThreads(NumThreads)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .outcome_valid_i(outcome_valid),
      .outcome_i(outcome),
      .misaligned_i(1'b0),
      .wake_o(wake),
      .thread_parked_o(parked),
      .config_stop_o(config_stop),
      .drain_urgent_o(urgent),
      .mshr_wake_valid_i(mshr_wake_valid),
      .mshr_wake_i(mshr_wake),
      .sb_freed_i('0),
      .sb_empty_i('1),
      .maint_idle_i('1),
      .miss_idle_i('1),
      .pf_idle_i('1),
      .config_park_i('0),
      .quiesced_o(quiesced),
      .hold_query_set_i('0),
      .hold_query_ways_o(query_ways),
      .hold_o(holds),
      .hold_expired_o(hold_expired),
      .snp_wait_valid_i('0),
      .snp_wait_line_i('0)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  bit quiet = 1'b0;  // no wake event since the reset

  always @(posedge clk) begin
    if (quiet && wake != '0) begin
      errors++;
      $error("wake %b without a wake event after the reset", wake);
    end
  end

  // A wake event of the line that every thread waits on is on the inputs
  // when the reset falls and through its one cycle. After the reset no
  // thread is parked and no wake event is pending, so a thread that parks on
  // the same line at once must wait for the next wake event of the line.
  localparam line_addr_t Line = line_addr_t'(42'h123_4567);

  task automatic park(int unsigned thread);
    outcome_valid = 1'b1;
    outcome = '0;
    outcome.thread = thread_id_t'(thread);
    outcome.op = OpLoad;
    outcome.outcome = OutPark;
    outcome.reason = ParkMiss;
    outcome.line = Line;
    @(posedge clk);
    #1 outcome_valid = 1'b0;
  endtask

  initial begin
    rst_n = 1'b1;
    outcome_valid = 1'b0;
    outcome = '0;
    mshr_wake_valid = 1'b0;
    mshr_wake = '0;
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // a reset of one cycle in mid-traffic, with the event on the inputs
    #1 rst_n = 1'b0;
    mshr_wake_valid = 1'b1;
    mshr_wake.threads = '1;
    mshr_wake.line = Line;
    @(posedge clk);
    #1 rst_n = 1'b1;
    mshr_wake_valid = 1'b0;
    mshr_wake = '0;
    quiet = 1'b1;

    for (int unsigned thread = 0; thread < NumThreads; thread++) park(thread);
    repeat (20) @(posedge clk);
    quiet = 1'b0;

    // the next event of the line wakes every parked thread
    #1 mshr_wake_valid = 1'b1;
    mshr_wake.threads = thread_mask_t'((1 << NumThreads) - 1);
    mshr_wake.line = Line;
    @(posedge clk);
    #1 mshr_wake_valid = 1'b0;
    repeat (4) @(posedge clk);
    if (parked != '0) begin
      errors++;
      $error("threads %b still parked after the wake event", parked);
    end

    if (errors == 0) $display("PASS thread control reset");
    else $fatal(1, "FAIL thread control reset: %0d errors", errors);
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
