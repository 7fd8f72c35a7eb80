// Unit testbench of the replacement unit against a sequential tree-PLRU walk.
module tb_replace;
  import mkl1_pkg::*;

  parameter int unsigned NumWays = 8;
  parameter int unsigned NumSets = 64;
  parameter bit EnablePartition = 1'b1;

  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  set_idx_t query_set;
  thread_id_t query_thread;
  way_mask_t valid_ways;
  way_mask_t exclude;
  way_idx_t victim;
  logic none;
  logic touch_valid;
  set_idx_t touch_set;
  way_idx_t touch_way;
  way_mask_t part_mask[MaxThreads];
  way_mask_t disabled;
  set_idx_t recent_set;
  way_idx_t recent_way;
  logic recent;
  logic recent_near;

  mkl1_replace #(
      .NumSets(NumSets),
      .NumWays(NumWays),
      .EnablePartition(EnablePartition)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .repl_set_i(query_set),
      .repl_thread_i(query_thread),
      .repl_valid_ways_i(valid_ways),
      .repl_exclude_i(exclude),
      .repl_victim_o(victim),
      .repl_none_o(none),
      .repl_touch_valid_i(touch_valid),
      .repl_touch_set_i(touch_set),
      .repl_touch_way_i(touch_way),
      .recent_set_i(recent_set),
      .recent_way_i(recent_way),
      .recent_o(recent),
      .recent_near_o(recent_near),
      .part_mask_i(part_mask),
      .way_disabled_i(disabled)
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

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // Tree bits per set, heap numbered from 1; a set bit means the upper half
  bit tree[NumSets][2*NumWays];

  function automatic bit any_in(int node, bit [NumWays-1:0] candidates);
    int first;
    int width;
    int depth;
    depth = 0;
    while ((node >> depth) > 1) depth++;
    width = NumWays >> depth;
    first = (node - (1 << depth)) * width;
    for (int w = first; w < first + width; w++) if (candidates[w]) return 1;
    return 0;
  endfunction

  function automatic int reference_victim(int set, int thread, bit [NumWays-1:0] valid,
                                          bit [NumWays-1:0] excluded, output bit no_way);
    bit [NumWays-1:0] enabled;
    bit [NumWays-1:0] allowed;
    bit [NumWays-1:0] candidates;
    int node;
    for (int w = 0; w < int'(NumWays); w++) begin
      enabled[w] = !disabled[w];
      allowed[w] = enabled[w] && (!EnablePartition || part_mask[thread][w]);
    end
    if (allowed == '0) allowed = enabled;
    candidates = allowed & ~excluded;
    no_way = (candidates == '0);
    if (no_way) return -1;
    for (int w = 0; w < int'(NumWays); w++) if (candidates[w] && !valid[w]) return w;
    node = 1;
    while (node < int'(NumWays)) begin
      int preferred;
      preferred = 2 * node + (tree[set][node] ? 1 : 0);
      node = any_in(preferred, candidates) ? preferred : (preferred ^ 1);
    end
    return node - NumWays;
  endfunction

  // The most recent way of a set is the one touched last, and way
  // NumWays-1 after reset, where every tree bit points to the lower half.
  int last_touched[NumSets];

  // A way is near the top for the sweep when the bits on its path point away
  // from it at every level, or at every level but one in a tree of three or
  // more.
  function automatic bit reference_near(int set, int way);
    int node = NumWays + way;
    int levels = 0;
    int protected_levels = 0;
    while (node > 1) begin
      levels++;
      if (tree[set][node>>1] == !(node & 1)) protected_levels++;
      node = node >> 1;
    end
    return protected_levels >= (levels >= 3 ? levels - 1 : levels);
  endfunction

  function automatic void reference_touch(int set, int way);
    int node;
    last_touched[set] = way;
    node = NumWays + way;
    while (node > 1) begin
      tree[set][node>>1] = !(node & 1);
      node = node >> 1;
    end
  endfunction

  function automatic void check_query(string what);
    bit want_none;
    int want;
    want = reference_victim(
        int'(query_set),
        int'(query_thread),
        valid_ways[NumWays-1:0],
        exclude[NumWays-1:0],
        want_none
    );
    expect_eq({what, " none"}, 64'(none), 64'(want_none));
    if (!want_none) expect_eq({what, " victim"}, 64'(victim), 64'(want));
  endfunction

  task automatic idle();
    recent_set = '0;
    recent_way = '0;
    touch_valid = 1'b0;
    touch_set = '0;
    touch_way = '0;
    query_set = '0;
    query_thread = '0;
    valid_ways = '1;
    exclude = '0;
    disabled = '0;
    for (int t = 0; t < int'(MaxThreads); t++) part_mask[t] = '1;
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED
  // ---------------------------------------------------------------------------
  task automatic directed();
    // Touching ways 0 to 7 in order leaves way 0 least recently used
    for (int w = 0; w < int'(NumWays); w++) begin
      touch_valid = 1'b1;
      touch_set   = set_idx_t'(1);
      touch_way   = way_idx_t'(w);
      step();
    end
    touch_valid = 1'b0;
    query_set   = set_idx_t'(1);
    #1;
    expect_eq("oldest way after a sweep of touches", 64'(victim), 0);
    // An invalid way comes first
    valid_ways = way_mask_t'(~(1 << (NumWays - 1)));
    #1;
    expect_eq("invalid way first", 64'(victim), 64'(NumWays - 1));
    // ... unless it is excluded
    exclude = way_mask_t'(1 << (NumWays - 1));
    #1;
    expect_eq("excluded invalid way skipped", 64'(victim), 0);
    valid_ways = '1;
    exclude = '0;
    if (EnablePartition && NumWays == 8) begin
      // Thread 2 may use ways 4 and 5 only
      part_mask[2] = way_mask_t'(8'h30);
      query_thread = thread_id_t'(2);
      #1;
      expect_eq("partition", 64'(victim inside {4, 5}), 1);
      // Both ways disabled: the thread falls back to every enabled way
      disabled = way_mask_t'(8'h30);
      #1;
      expect_eq("empty partition falls back", 64'(none), 0);
      expect_eq("fallback avoids disabled ways", 64'(victim inside {4, 5}), 0);
      disabled = '0;
      exclude  = way_mask_t'(8'h30);
      #1;
      expect_eq("every allowed way excluded", 64'(none), 1);
      exclude = '0;
      part_mask[2] = '1;
    end
    exclude = '1;
    #1;
    expect_eq("everything excluded", 64'(none), 1);
    exclude = '0;
    query_thread = '0;
  endtask

  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    idle();
    rst_n = 1'b0;
    repeat (2) step();
    rst_n = 1'b1;
    for (int s = 0; s < int'(NumSets); s++)
    for (int n = 0; n < int'(2 * NumWays); n++) tree[s][n] = 0;
    for (int s = 0; s < int'(NumSets); s++) last_touched[s] = NumWays - 1;
    for (int w = 0; w < int'(NumWays); w++) begin
      recent_set = set_idx_t'(NumSets - 1);
      recent_way = way_idx_t'(w);
      #1;
      expect_eq("most recent way after reset", 64'(recent), 64'(w == int'(NumWays) - 1));
      expect_eq("near way after reset", 64'(recent_near), 64'(reference_near(int'(NumSets) - 1, w)));
    end
    directed();
    for (int s = 0; s < int'(NumSets); s++)
    for (int n = 0; n < int'(2 * NumWays); n++) tree[s][n] = 0;
    for (int w = 0; w < int'(NumWays); w++) reference_touch(1, w);

    // Random queries and touches over a few sets
    for (int i = 0; i < cycles; i++) begin
      query_set = set_idx_t'($urandom_range(NumSets > 4 ? 3 : NumSets - 1));
      query_thread = thread_id_t'($urandom_range(MaxThreads - 1));
      valid_ways = ($urandom_range(3) == 0) ? way_mask_t'($urandom) : '1;
      exclude = ($urandom_range(1) == 0) ? way_mask_t'($urandom & $urandom) : '0;
      if ($urandom_range(99) < 5) disabled = way_mask_t'($urandom & $urandom & $urandom);
      if ($urandom_range(99) < 5) part_mask[$urandom_range(MaxThreads-1)] = way_mask_t'($urandom);
      touch_valid = ($urandom_range(1) == 1);
      touch_set   = set_idx_t'($urandom_range(NumSets > 4 ? 3 : NumSets - 1));
      touch_way   = way_idx_t'($urandom_range(NumWays - 1));
      recent_set  = set_idx_t'($urandom_range(NumSets > 4 ? 3 : NumSets - 1));
      recent_way  = ($urandom_range(1) == 0) ? way_idx_t'(last_touched[recent_set])
                                             : way_idx_t'($urandom_range(NumWays - 1));
      #1;
      check_query("random");
      expect_eq("most recent way", 64'(recent), 64'(last_touched[recent_set] == int'(recent_way)));
      expect_eq("near way", 64'(recent_near), 64'(reference_near(int'(recent_set), int'(recent_way))));
      if (touch_valid) reference_touch(int'(touch_set), int'(touch_way));
      step();
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
