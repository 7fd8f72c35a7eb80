// Tree-PLRU victim choice with per-thread way masks.
module mkl1_replace
  import mkl1_pkg::*;
// Every unit takes the same count parameters, and this one needs only some.
// verilator lint_off UNUSEDPARAM
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned SbDepth = DefSbDepth,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter int unsigned NumWbb = DefWbb,
    parameter bit EnablePartition = 1'b1
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic rst_ni,

    // S1 victim query
    input  set_idx_t   repl_set_i,
    input  thread_id_t repl_thread_i,
    input  way_mask_t  repl_valid_ways_i,
    input  way_mask_t  repl_exclude_i,
    output way_idx_t   repl_victim_o,
    output logic       repl_none_o,

    // S2 use of a way
    input logic     repl_touch_valid_i,
    input set_idx_t repl_touch_set_i,
    input way_idx_t repl_touch_way_i,

    // Recency of a way in its set, for the way sweep
    input  set_idx_t recent_set_i,
    input  way_idx_t recent_way_i,
    output logic     recent_o,  // the most recent way
    output logic     recent_near_o,  // protected at every level but at most one

    input way_mask_t part_mask_i   [MaxThreads],
    input way_mask_t way_disabled_i
);

  `include "mkl1_assert.svh"

  localparam int unsigned WayBits = (NumWays > 1) ? $clog2(NumWays) : 1;
  localparam int unsigned NodeCount = (NumWays > 1) ? NumWays - 1 : 1;
  localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam way_mask_t WaysPresent = way_mask_t'((1 << NumWays) - 1);

  if ((NumWays & (NumWays - 1)) != 0 || NumWays < 2) begin : gen_ways_check
    $error("tree-PLRU needs a power-of-two way count of at least two");
  end

  // Tree node n (1 is the root, 2n and 2n+1 its children) is bit n-1. A set
  // bit sends the victim search to the upper half of the node's ways.
  typedef logic [NodeCount-1:0] tree_t;
  typedef logic [SetBits-1:0] set_sel_t;

  tree_t tree_q[NumSets];

  // ---------------------------------------------------------------------------
  // ALLOWED WAYS
  // ---------------------------------------------------------------------------
  way_mask_t enabled;
  way_mask_t thread_ways;
  way_mask_t allowed;
  way_mask_t candidates;
  way_mask_t invalid_candidates;

  always_comb begin
    enabled = WaysPresent & ~way_disabled_i;
    thread_ways = EnablePartition ? (part_mask_i[repl_thread_i] & enabled) : enabled;

    // A mask that leaves the thread no enabled way falls back to all of them
    allowed = (thread_ways != '0) ? thread_ways : enabled;
    candidates = allowed & ~repl_exclude_i;
    invalid_candidates = candidates & ~repl_valid_ways_i;
  end

  // ---------------------------------------------------------------------------
  // VICTIM
  // ---------------------------------------------------------------------------
  tree_t tree;
  logic [2*NumWays-1:1] subtree_has;  // node or leaf covers a candidate
  way_mask_t plru_pick;
  way_idx_t plru_way;
  way_idx_t invalid_way;

  assign tree = tree_q[set_sel_t'(repl_set_i)];

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      subtree_has[NumWays+w] = candidates[w];
    end
    for (int n = NumWays - 1; n >= 1; n--) begin
      subtree_has[n] = subtree_has[2*n] || subtree_has[2*n+1];
    end

    // A way wins when every node above it points its way, or the other side
    // holds no candidate. All levels are decided in parallel.
    plru_pick = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      logic on_path;
      int unsigned node;
      on_path = candidates[w];
      node = NumWays + w;
      for (int unsigned level = 0; level < WayBits; level++) begin
        logic upper_child;
        int unsigned parent;
        upper_child = node[0];
        parent = node >> 1;
        on_path = on_path && ((tree[parent-1] == upper_child) || !subtree_has[node^1]);
        node = parent;
      end
      plru_pick[w] = on_path;
    end

    plru_way = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (plru_pick[w]) plru_way |= way_idx_t'(w);
    end
    invalid_way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (invalid_candidates[w]) invalid_way = way_idx_t'(w);
    end
  end

  assign repl_none_o   = (candidates == '0);
  assign repl_victim_o = (invalid_candidates != '0) ? invalid_way : plru_way;

  // RECENT WAY
  // The most recent way alone misses a line in use whose set holds another
  // line in use, since a hit on either moves the root, so a way protected at
  // all levels but one also counts as near.
  localparam int unsigned NearLevels = (WayBits >= 3) ? WayBits - 1 : WayBits;

  always_comb begin
    tree_t recent_tree;
    int unsigned node;
    int unsigned protected_levels;
    recent_tree = tree_q[set_sel_t'(recent_set_i)];
    node = NumWays + 32'(recent_way_i[WayBits-1:0]);
    protected_levels = 0;
    for (int unsigned level = 0; level < WayBits; level++) begin
      if (recent_tree[(node>>1)-1] == !node[0]) protected_levels++;
      node = node >> 1;
    end
    recent_o = protected_levels == WayBits;
    recent_near_o = protected_levels >= NearLevels;
  end

  // ---------------------------------------------------------------------------
  // UPDATE
  // ---------------------------------------------------------------------------
  tree_t touched;

  always_comb begin
    int unsigned node;
    touched = tree_q[set_sel_t'(repl_touch_set_i)];
    node = NumWays + 32'(repl_touch_way_i[WayBits-1:0]);
    for (int unsigned level = 0; level < WayBits; level++) begin
      touched[(node>>1)-1] = !node[0];
      node = node >> 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        tree_q[s] <= '0;
      end
    end else if (repl_touch_valid_i) begin
      tree_q[set_sel_t'(repl_touch_set_i)] <= touched;
    end
  end

  // Upper set, way and thread bits are unused in a small build.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{repl_set_i, repl_touch_set_i, repl_touch_way_i, recent_set_i, recent_way_i, repl_valid_ways_i,
                         repl_exclude_i, way_disabled_i, part_mask_i[0]};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(VictimIsCandidate, !repl_none_o |-> candidates[repl_victim_o])
  `MKL1_ASSERT(OnePlruPick, (candidates != '0) |-> $onehot(plru_pick))
  `MKL1_ASSERT(TouchInRange, repl_touch_valid_i |-> 32'(repl_touch_way_i) < NumWays)
  `MKL1_ASSERT_KNOWN(VictimKnown, {repl_victim_o, repl_none_o})

endmodule
