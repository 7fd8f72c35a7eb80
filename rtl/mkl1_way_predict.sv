// Way prediction: partial tag copy and the S0 read mask of a core word read.
`include "mkl1_assert.svh"

module mkl1_way_predict
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets  = DefSets,
    parameter int unsigned NumWays  = DefWays,
    parameter int unsigned NumMshrs = DefMshrs
) (
    input logic clk_i,
    input logic rst_ni,

    // WAY_PREDICT bit 0
    input logic enable_i,

    // Core request in S0, its set from the page offset. The arbiter's choice
    // comes late and gates the mask only at the bank requests.
    input logic         lookup_valid_i,
    input set_idx_t     lookup_set_i,
    input partial_tag_t lookup_tag_i,
    input way_mask_t    valid_ways_i,

    // Ways read whatever their entry holds
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_info_t [MaxMshrs-1:0] mshr_info_i,
    input tag_fix_t                  tag_fix_i,
    input pipe_op_t                  s1_op_i,
    input pipe_op_t                  s2_op_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tag array write
    input logic       wr_valid_i,
    input set_idx_t   wr_set_i,
    input way_idx_t   wr_way_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input line_addr_t wr_line_i,   // page index bits only
    /* verilator lint_on UNUSEDSIGNAL */

    output way_mask_t read_ways_o,

    // Stored tags of a pass in S1, for the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       check_valid_i,
    input set_idx_t                   check_set_i,
    input way_mask_t                  check_ways_i,
    input partial_tag_t [MaxWays-1:0] check_tags_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam way_mask_t BuildWays = way_mask_t'((1 << NumWays) - 1);

  typedef logic [PartialTagBits:0] entry_t;  // parity bit on top

  if (PartialTagBits < 4 || PartialTagBits > PpnWidth) begin : g_bad_width
    $error("PartialTagBits must be 4 to PpnWidth");
  end

  function automatic int unsigned set_index(set_idx_t set);
    return int'(set) & (NumSets - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // COPY
  // ---------------------------------------------------------------------------
  // The copy is reset, so that it is built as flops and not as a memory.
  // Only valid ways are looked at, and a way is valid only after a fill has
  // written its entry, so nothing rests on the reset value.
  logic [MaxWays-1:0][PartialTagBits:0] entry_q[NumSets];

  partial_tag_t wr_tag;

  assign wr_tag = wr_line_i[PageLineWidth+:PartialTagBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        entry_q[set] <= '0;
      end
    end else if (wr_valid_i) begin
      entry_q[set_index(wr_set_i)][wr_way_i] <= {^wr_tag, wr_tag};
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL BIT
  // ---------------------------------------------------------------------------
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b1;
    end else begin
      enable_q <= enable_i;
    end
  end

  // ---------------------------------------------------------------------------
  // FORCED WAYS
  // ---------------------------------------------------------------------------
  way_mask_t forced_ways;

  always_comb begin
    forced_ways = '0;

    // SM_A lines and the pending rewrite
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_info_i[mshr].valid && mshr_info_i[mshr].state == MshrSmA && set_of(
              mshr_info_i[mshr].line, NumSets
          ) == lookup_set_i) begin
        forced_ways[mshr_info_i[mshr].way] = 1'b1;
      end
    end
    if (tag_fix_i.valid && tag_fix_i.set == lookup_set_i) begin
      forced_ways[tag_fix_i.way] = 1'b1;
    end

    // Fills ahead
    if (s1_op_i.kind == MainFill && s1_op_i.set == lookup_set_i) begin
      forced_ways[s1_op_i.fill.way] = 1'b1;
    end
    if (s2_op_i.kind == MainFill && s2_op_i.set == lookup_set_i) begin
      forced_ways[s2_op_i.fill.way] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // LOOKUP
  // ---------------------------------------------------------------------------
  entry_t    [MaxWays-1:0] lookup_entry;
  way_mask_t               match_ways;
  way_mask_t               bad_ways;
  way_mask_t               predicted_ways;

  always_comb begin
    match_ways = '0;
    bad_ways   = '0;
    for (int unsigned way = 0; way < MaxWays; way++) begin
      lookup_entry[way] = entry_q[set_index(lookup_set_i)][way];
    end
    for (int unsigned way = 0; way < NumWays; way++) begin
      match_ways[way] = lookup_entry[way][PartialTagBits-1:0] == lookup_tag_i;
      bad_ways[way]   = ^lookup_entry[way];
    end
    // Entries of invalid ways are never looked at, so unwritten ones stay out
    predicted_ways = valid_ways_i & (match_ways | bad_ways);
  end

  assign read_ways_o = enable_q ? (predicted_ways | forced_ways) & BuildWays : BuildWays;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic                                 check_agree;
  logic [MaxWays-1:0][PartialTagBits:0] check_entry;

  always_comb begin
    check_agree = 1'b1;
    check_entry = entry_q[set_index(check_set_i)];
    // A planted copy error is looked for by its own parity
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (check_ways_i[way] && !(^check_entry[way])
          && check_entry[way][PartialTagBits-1:0] != check_tags_i[way]) begin
        check_agree = 1'b0;
      end
    end
  end

  `MKL1_ASSERT(WayPredictOnlyBuildWays, (read_ways_o & ~BuildWays) == '0)
  `MKL1_ASSERT(WayPredictValidMatchRead,
               lookup_valid_i |-> (valid_ways_i & match_ways & ~read_ways_o) == '0)
  `MKL1_ASSERT(WayPredictOffReadsAll,
               lookup_valid_i && !enable_q |-> (valid_ways_i & BuildWays & ~read_ways_o) == '0)
  `MKL1_ASSERT(WayPredictCopyAgrees, check_valid_i |-> check_agree)

endmodule
