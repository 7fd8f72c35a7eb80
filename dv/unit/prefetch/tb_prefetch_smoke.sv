// Smoke testbench of the stride prefetcher against a cycle model of its stream table.
module tb_prefetch_smoke;
  import mkl1_pkg::*;

  parameter int unsigned NumThreads = 8;

  localparam int unsigned Streams = PrefetchStreams;
  localparam int unsigned PageLines = 1 << PageLineWidth;
  localparam int unsigned WatchdogCycles = 400000;

  logic clk;
  logic rst_n;
  thread_mask_t enable;
  distance_t distance;
  logic train_valid;
  pf_train_t train;
  logic cand_valid;
  pf_req_t cand;
  logic cand_ready;
  thread_mask_t idle;
  mq_count_t [MaxThreads-1:0] mq_free;
  mshr_count_t mshr_spare;

  // Rooms stay open and no pass is given back, so no candidate is held
  always_comb begin
    for (int t = 0; t < MaxThreads; t++) mq_free[t] = mq_count_t'(MaxMqDepth);
    mshr_spare = mshr_count_t'(DefMshrs);
  end

  mkl1_prefetch #(
      .NumThreads(NumThreads)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .enable_i(enable),
      .distance_i(distance),
      .train_valid_i(train_valid),
      .train_i(train),
      .cand_valid_o(cand_valid),
      .cand_o(cand),
      .cand_ready_i(cand_ready),
      .idle_o(idle),
      .mq_free_i(mq_free),
      .mshr_spare_i(mshr_spare),
      .giveback_valid_i(1'b0),
      .giveback_i('0)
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

  function automatic void expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("cycle %0d: %s: got %0h, expected %0h", cycle, what, got, want);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Written from the rules of the stream table. The next line of a stream is
  // computed from its product form rather than a running pointer.
  typedef struct {
    bit valid;
    longint page;
    int last;
    int stride;
    int confidence;
    int count;
    bit store;
  } model_stream_t;

  typedef struct {
    bit full;
    int stream;
    line_addr_t line;
    bit write;
  } model_candidate_t;

  typedef enum {
    ActNone,
    ActMatch,
    ActRestride,
    ActReplace
  } action_e;

  model_stream_t streams[MaxThreads][Streams];
  bit older[MaxThreads];
  model_candidate_t candidates[MaxThreads];
  int fill_pointer;
  int offer_pointer;
  bit event_valid;
  pf_train_t event_held;
  int take_thread_q[2];  // threads of the takes one and two cycles ago, -1 for none

  // Counts that show the checks were reached
  int unsigned takes[MaxThreads];
  int unsigned fills;
  int unsigned renew_cancels;
  int unsigned spends;
  int unsigned stride_matches;
  int unsigned match_takes;
  int unsigned disable_drops;

  function automatic void model_reset();
    for (int t = 0; t < MaxThreads; t++) begin
      for (int s = 0; s < Streams; s++) streams[t][s] = '{default: 0};
      older[t] = 1'b0;
      candidates[t] = '{default: 0};
    end
    fill_pointer = 0;
    offer_pointer = 0;
    event_valid = 1'b0;
    event_held = '0;
    take_thread_q = '{-1, -1};
  endfunction

  function automatic int next_line(model_stream_t e);
    return e.last + (e.count + 1) * e.stride;
  endfunction

  function automatic int model_offered();
    for (int i = 0; i < NumThreads; i++) begin
      int t = (offer_pointer + i) % NumThreads;
      if (candidates[t].full) return t;
    end
    return -1;
  endfunction

  function automatic void model_check();
    int t = model_offered();
    expect_eq("cand_valid", 64'(cand_valid), 64'(t >= 0));
    if (t >= 0) begin
      expect_eq("cand thread", 64'(cand.thread), 64'(t));
      expect_eq("cand line", 64'(cand.line), 64'(candidates[t].line));
      expect_eq("cand write", 64'(cand.write), 64'(candidates[t].write));
    end
    for (int i = 0; i < MaxThreads; i++) begin
      expect_eq($sformatf("idle[%0d]", i), 64'(idle[i]),
                64'(i < NumThreads && !candidates[i].full));
    end
  endfunction

  // One clock edge of the model, from the inputs of the cycle
  function automatic void model_step();
    model_stream_t prior[MaxThreads][Streams] = streams;
    model_candidate_t held[MaxThreads] = candidates;
    int take_thread = model_offered();
    bit take = take_thread >= 0 && cand_ready;
    int take_stream = take ? held[take_thread].stream : -1;
    bit apply = event_valid && enable[event_held.thread];
    int event_thread = event_held.thread;
    int target = -1;
    int delta = 0;
    action_e action = ActNone;
    int fill_pair = -1;

    // Event against the entries as they stand
    if (apply) begin
      longint page = longint'(event_held.line >> PageLineWidth);
      int line = int'(event_held.line % PageLines);
      for (int s = Streams - 1; s >= 0; s--) begin
        if (prior[event_thread][s].valid && prior[event_thread][s].page == page) target = s;
      end
      if (target >= 0) begin
        delta = line - prior[event_thread][target].last;
        if (delta == 0) action = ActNone;
        else if (delta == prior[event_thread][target].stride) action = ActMatch;
        else action = ActRestride;
      end else begin
        action = ActReplace;
        if (!prior[event_thread][0].valid) target = 0;
        else if (!prior[event_thread][1].valid) target = 1;
        else target = older[event_thread];
      end
    end

    // Candidate fill from the entries as they stand
    for (int i = 0; i < NumThreads * Streams && fill_pair < 0; i++) begin
      int p = (fill_pointer + i) % (NumThreads * Streams);
      int t = p / Streams;
      int s = p % Streams;
      model_stream_t e = prior[t][s];
      int ahead = next_line(e);
      if (e.valid && e.confidence >= PrefetchConfident && e.count < int'(distance)
          && ahead >= 0 && ahead < PageLines && enable[t] && !held[t].full
          && !(event_valid && int'(event_held.thread) == t) && take_thread_q[1] != t) begin
        fill_pair = p;
      end
    end

    // Entries
    if (apply) begin
      model_stream_t e = streams[event_thread][target];
      bit taken_too = take && take_thread == event_thread && take_stream == target;
      int line = int'(event_held.line % PageLines);
      unique case (action)
        ActMatch: begin
          stride_matches++;
          if (taken_too) match_takes++;
          if (e.confidence < 3) e.confidence++;
          if (!taken_too && e.count > 0) e.count--;
          e.last  = line;
          e.store = event_held.store;
        end
        ActRestride: begin
          e.stride = delta;
          e.confidence = 0;
          e.count = 0;
          e.last = line;
          e.store = event_held.store;
        end
        ActReplace: begin
          e = '{
              valid: 1,
              page: longint'(event_held.line >> PageLineWidth),
              last: line,
              stride: 0,
              confidence: 0,
              count: 0,
              store: event_held.store
          };
        end
        default: ;
      endcase
      streams[event_thread][target] = e;
      older[event_thread] = (target == 0);
    end
    if (take && !(apply && event_thread == take_thread && target == take_stream && action != ActNone)) begin
      streams[take_thread][take_stream].count++;
    end

    // Candidate registers
    if (take) begin
      candidates[take_thread].full = 1'b0;
      takes[take_thread]++;
      offer_pointer = (take_thread + 1) % NumThreads;
    end
    if (apply && action inside {ActRestride, ActReplace} && held[event_thread].full
        && held[event_thread].stream == target && !(take && take_thread == event_thread)) begin
      candidates[event_thread].full = 1'b0;
      renew_cancels++;
    end
    // A stride match on the candidate's own line spends it
    if (apply && action == ActMatch && held[event_thread].full && held[event_thread].stream == target
        && prior[event_thread][target].count == 0 && !(take && take_thread == event_thread)) begin
      candidates[event_thread].full = 1'b0;
      spends++;
    end
    if (fill_pair >= 0) begin
      int t = fill_pair / Streams;
      int s = fill_pair % Streams;
      model_stream_t e = prior[t][s];
      candidates[t] = '{
          full: 1,
          stream: s,
          line: line_addr_t'((e.page << PageLineWidth) + longint'(next_line(e))),
          write: e.store
      };
      fills++;
      fill_pointer = (fill_pair + 1) % (NumThreads * Streams);
    end

    // Disabled threads hold nothing
    for (int t = 0; t < NumThreads; t++) begin
      if (!enable[t]) begin
        if (candidates[t].full) disable_drops++;
        for (int s = 0; s < Streams; s++) streams[t][s].valid = 1'b0;
        candidates[t].full = 1'b0;
      end
    end

    take_thread_q[1] = take_thread_q[0];
    take_thread_q[0] = take ? take_thread : -1;
    event_valid = train_valid;
    event_held  = train;
  endfunction

  // One cycle: inputs set after the edge, outputs checked, model stepped
  task automatic cycle_end();
    #1;
    if (rst_n) begin
      model_check();
      model_step();
    end
    @(posedge clk);
    #1;
  endtask

  task automatic quiet();
    train_valid = 1'b0;
    train = '0;
    cand_ready = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED STREAMS
  // ---------------------------------------------------------------------------
  function automatic line_addr_t line_of(longint page, int line);
    return line_addr_t'((page << PageLineWidth) + longint'(line));
  endfunction

  task automatic train_on(int thread, longint page, int line, bit store);
    train_valid  = 1'b1;
    train.thread = thread_id_t'(thread);
    train.line   = line_of(page, line);
    train.store  = store;
    cycle_end();
    train_valid = 1'b0;
  endtask

  // Four accesses of one stride, then every line offered is taken. The lines
  // expected are the ones the stride reaches within the page, up to the
  // distance, and nothing else is offered.
  task automatic directed_stream(int thread, longint page, int start, int stride, int want_offers,
                                 bit store);
    int offers = 0;
    for (int i = 0; i < 4; i++) train_on(thread, page, start + i * stride, store);
    for (int wait_cycles = 0; wait_cycles < 40; wait_cycles++) begin
      cand_ready = cand_valid;
      if (cand_valid) begin
        expect_eq("directed thread", 64'(cand.thread), 64'(thread));
        expect_eq("directed line", 64'(cand.line), 64'(line_of(
                  page, start + (3 + offers + 1) * stride)));
        expect_eq("directed write", 64'(cand.write), 64'(store));
        offers++;
      end
      cycle_end();
    end
    cand_ready = 1'b0;
    expect_eq($sformatf("offers of thread %0d stride %0d", thread, stride), 64'(offers),
              64'(want_offers));
  endtask

  // The first offer is shown three cycles after the fourth access
  task automatic directed_latency(int thread, longint page);
    int seen = -1;
    for (int i = 0; i < 3; i++) train_on(thread, page, 2 * i, 1'b0);
    train_valid  = 1'b1;
    train.thread = thread_id_t'(thread);
    train.line   = line_of(page, 6);
    train.store  = 1'b0;
    for (int c = 0; c < 6; c++) begin
      if (cand_valid && seen < 0) seen = c;
      cycle_end();
      train_valid = 1'b0;
    end
    expect_eq("cycles from the confirming access to the offer", 64'(seen), 64'(3));
    cand_ready = 1'b1;
    while (cand_valid) cycle_end();
    cand_ready = 1'b0;
  endtask

  task automatic directed();
    enable   = '1;
    distance = distance_t'(4);
    quiet();
    directed_stream(0, 64'h123, 10, 1, 4, 1'b0);
    directed_stream(NumThreads - 1, 64'h456, 50, -2, 4, 1'b1);
    // Stride 5 from line 30: lines 50, 55, 60 lie in the page, 65 does not
    directed_stream(0, 64'h789, 30, 5, 3, 1'b0);
    // Other streams would offer again at the larger distance, so every
    // thread is cleared first
    enable = '0;
    cycle_end();
    enable   = '1;
    distance = distance_t'(8);
    directed_stream(NumThreads / 2, 64'habc, 0, 3, 8, 1'b1);
    distance = distance_t'(4);
    directed_latency(0, 64'h321);
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC
  // ---------------------------------------------------------------------------
  longint cursor_page[MaxThreads];
  int cursor_line[MaxThreads];
  int cursor_stride[MaxThreads];

  function automatic void new_cursor(int t);
    int strides[8] = '{1, 2, -1, 3, -3, 7, 1, -2};
    // A few pages a thread, so streams are replaced and found again
    cursor_page[t]   = 64'h1000 + longint'(t * 4 + $urandom_range(2));
    cursor_line[t]   = $urandom_range(PageLines - 1);
    cursor_stride[t] = strides[$urandom_range(7)];
  endfunction

  task automatic random_traffic(int unsigned length, int unsigned ready_pct,
                                int unsigned train_pct);
    for (int t = 0; t < MaxThreads; t++) new_cursor(t);
    for (int unsigned i = 0; i < length; i++) begin
      int t = $urandom_range(NumThreads - 1);
      int roll = $urandom_range(99);
      train_valid = $urandom_range(99) < train_pct;
      if (roll < 3) begin
        new_cursor(t);
      end else if (roll < 8) begin
        cursor_line[t] = $urandom_range(PageLines - 1);
      end else if (roll < 12) begin
        // a repeat of the last line
      end else begin
        cursor_line[t] += cursor_stride[t];
        if (cursor_line[t] < 0 || cursor_line[t] >= PageLines) new_cursor(t);
      end
      train.thread = thread_id_t'(t);
      train.line   = line_of(cursor_page[t], cursor_line[t]);
      train.store  = (cursor_stride[t] < 0) ^ ($urandom_range(19) == 0);
      cand_ready   = $urandom_range(99) < ready_pct;
      if ($urandom_range(499) == 0) enable[$urandom_range(NumThreads-1)] ^= 1'b1;
      if ($urandom_range(199) == 0) enable = thread_mask_t'((1 << NumThreads) - 1);
      if ($urandom_range(299) == 0) distance = distance_t'($urandom_range(1, PrefetchMaxDistance));
      cycle_end();
    end
    quiet();
  endtask

  // A reset in mid-traffic, and an event in the first cycle after it
  task automatic reset_mid_traffic();
    random_traffic(300, 40, 60);
    #2;
    rst_n = 1'b0;
    model_reset();
    #1;
    expect_eq("no candidate in reset", 64'(cand_valid), 64'(0));
    expect_eq("all idle in reset", 64'(idle), 64'((1 << NumThreads) - 1));
    repeat (2) @(posedge clk);
    #1;
    rst_n  = 1'b1;
    enable = thread_mask_t'((1 << NumThreads) - 1);
    train_on(1 % NumThreads, 64'h222, 1, 1'b0);
    for (int i = 1; i < 4; i++) train_on(1 % NumThreads, 64'h222, 1 + 4 * i, 1'b0);
    repeat (3) cycle_end();
    expect_eq("offer after the reset", 64'(cand_valid), 64'(1));
    expect_eq("line after the reset", 64'(cand.line), 64'(line_of(64'h222, 17)));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    enable = '0;
    distance = distance_t'(PrefetchResetDistance);
    quiet();
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    directed();
    enable = thread_mask_t'((1 << NumThreads) - 1);
    random_traffic(20000, 40, 60);
    random_traffic(10000, 5, 90);
    random_traffic(10000, 90, 30);
    reset_mid_traffic();
    enable = thread_mask_t'((1 << NumThreads) - 1);
    random_traffic(10000, 30, 70);

    $display(
        "checks %0d, fills %0d, stride_matches %0d, match and take %0d, renewals %0d, spends %0d, disable drops %0d",
        checks, fills, stride_matches, match_takes, renew_cancels, spends, disable_drops);
    for (int t = 0; t < NumThreads; t++) begin
      if (takes[t] == 0) begin
        errors++;
        $error("thread %0d never had a candidate taken", t);
      end
    end
    if (match_takes == 0 || renew_cancels == 0 || disable_drops == 0) begin
      errors++;
      $error("a case was never reached");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS tb_prefetch_smoke");
    $finish;
  end

endmodule
