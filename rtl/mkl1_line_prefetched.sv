// Prefetched bit of every line, written by the fill pass and cleared by its first demand hit.
`include "mkl1_assert.svh"

module mkl1_line_prefetched
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets  = DefSets,
    parameter int unsigned NumWays  = DefWays,
    parameter int unsigned NumMshrs = DefMshrs
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S2: its set, and the way it hit
    input  set_idx_t set_i,
    input  way_idx_t way_i,
    output logic     prefetched_o,

    // Fill pass in S2
    input logic      fill_valid_i,
    input way_idx_t  fill_way_i,
    input mshr_idx_t fill_mshr_i,
    input logic      fill_prefetched_i, // its MSHR was hw_only when the fill was offered

    // First demand hit on the way read above
    input logic clear_valid_i,

    // A miss in S2 that joins an MSHR, and the MSHRs in use
    input logic                      join_valid_i,
    input mshr_idx_t                 join_mshr_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_info_t [MaxMshrs-1:0] mshr_info_i    // only valid is read
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // JOINS SINCE THE OFFER
  // ---------------------------------------------------------------------------
  // A join that reaches S2 after the fill path copied hw_only into its offer
  // is seen only here. Each MSHR keeps a mark from its first join to its
  // fill, which covers that window.
  logic [MaxMshrs-1:0] joined_q;
  logic [MaxMshrs-1:0] joined_d;

  always_comb begin
    joined_d = '0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      joined_d[mshr] = mshr_info_i[mshr].valid
          && (joined_q[mshr] || (join_valid_i && join_mshr_i == mshr_idx_t'(mshr)))
          && !(fill_valid_i && fill_mshr_i == mshr_idx_t'(mshr));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joined_q <= '0;
    end else begin
      joined_q <= joined_d;
    end
  end

  // ---------------------------------------------------------------------------
  // BITS
  // ---------------------------------------------------------------------------
  logic     [MaxWays-1:0] bits_q    [NumSets];
  logic                   write;
  way_idx_t               write_way;
  logic                   write_bit;

  assign write     = fill_valid_i || clear_valid_i;
  assign write_way = fill_valid_i ? fill_way_i : way_i;
  assign write_bit = fill_valid_i && fill_prefetched_i && !joined_q[fill_mshr_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        bits_q[set] <= '0;
      end
    end else if (write) begin
      bits_q[set_index(set_i)][write_way] <= write_bit;
    end
  end

  assign prefetched_o = bits_q[set_index(set_i)][way_i];

  function automatic int unsigned set_index(set_idx_t set);
    return int'(set) & (NumSets - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(PrefetchedOneWriter, !(fill_valid_i && clear_valid_i))
  `MKL1_ASSERT(PrefetchedClearOnSet, clear_valid_i |-> prefetched_o)
  `MKL1_ASSERT(PrefetchedWayInRange, write |-> int'(write_way) < NumWays)
  `MKL1_ASSERT(PrefetchedJoinLive, join_valid_i |-> mshr_info_i[join_mshr_i].valid)

endmodule
