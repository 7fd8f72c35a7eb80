// Block-level properties of the cache, bound into mkl1_top for the proofs and the testbench.
`include "mkl1_assert.svh"

module mkl1_props
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1,
    localparam int unsigned TagWidth = LineAddrWidth - SetBits
) (
    input logic clk_i,
    input logic rst_ni,  // internal reset, after the synchronizer

    // Core
    input logic      core_req_valid_i,
    input logic      core_req_ready_i,
    input core_req_t core_req_i,
    input logic      core_rsp_valid_i,
    input core_rsp_t core_rsp_i,

    // Link wires as the L2 side sees them
    input logic l2_req_valid_i,
    input logic l2_req_credit_i,
    input logic l1_rsp_valid_i,
    input logic l1_rsp_credit_i,
    input logic l1_dat_valid_i,
    input logic l1_dat_credit_i,
    input logic l2_rsp_valid_i,
    input logic l2_rsp_credit_i,
    input logic l2_dat_valid_i,
    input logic l2_dat_credit_i,
    input logic l2_snp_valid_i,
    input logic l2_snp_credit_i,

    // Credit counters inside the links
    input logic [CreditCntWidth-1:0] req_credit_i,
    input logic [CreditCntWidth-1:0] l1_rsp_credit_count_i,
    input logic [CreditCntWidth-1:0] l1_dat_credit_count_i,
    input logic [CreditCntWidth-1:0] rsp_granted_i,
    input logic [CreditCntWidth-1:0] dat_granted_i,
    input logic [CreditCntWidth-1:0] snp_granted_i,
    input logic [CreditCntWidth-1:0] rsp_free_i,
    input logic [CreditCntWidth-1:0] dat_free_i,
    input logic [CreditCntWidth-1:0] snp_free_i,

    // Line state and MSHRs
    input line_state_t [ MaxWays-1:0] line_state_i[NumSets],
    input mshr_info_t  [MaxMshrs-1:0] mshr_info_i
);

  // ---------------------------------------------------------------------------
  // CREDITS AS THE L2 SIDE COUNTS THEM
  // ---------------------------------------------------------------------------
  // Outbound links: credits the home has returned and not yet seen used.
  // Inbound links: credits the home holds. Both are zero in reset, as on the
  // home's side.
  typedef logic [CreditCntWidth:0] count_t;

  count_t home_req_q, home_rsp_q, home_dat_q;
  count_t home_held_rsp_q, home_held_dat_q, home_held_snp_q;

  function automatic count_t step(count_t count, logic up, logic down);
    return count + count_t'(up) - count_t'(down);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_req_q      <= '0;
      home_rsp_q      <= '0;
      home_dat_q      <= '0;
      home_held_rsp_q <= '0;
      home_held_dat_q <= '0;
      home_held_snp_q <= '0;
    end else begin
      home_req_q      <= step(home_req_q, l2_req_credit_i, l2_req_valid_i);
      home_rsp_q      <= step(home_rsp_q, l1_rsp_credit_i, l1_rsp_valid_i);
      home_dat_q      <= step(home_dat_q, l1_dat_credit_i, l1_dat_valid_i);
      home_held_rsp_q <= step(home_held_rsp_q, l2_rsp_credit_i, l2_rsp_valid_i);
      home_held_dat_q <= step(home_held_dat_q, l2_dat_credit_i, l2_dat_valid_i);
      home_held_snp_q <= step(home_held_snp_q, l2_snp_credit_i, l2_snp_valid_i);
    end
  end

  // Outbound: the counter and the message on the wire add up to what the home
  // has handed out, so no credit is lost or made up.
  logic req_credits_kept, rsp_credits_kept, dat_credits_kept;
  assign req_credits_kept = count_t'(req_credit_i) + count_t'(l2_req_valid_i) == home_req_q;
  assign rsp_credits_kept = count_t'(l1_rsp_credit_count_i) + count_t'(l1_rsp_valid_i) == home_rsp_q;
  assign dat_credits_kept = count_t'(l1_dat_credit_count_i) + count_t'(l1_dat_valid_i) == home_dat_q;

  // Inbound: the home's credits and the pulse on the wire add up to what the
  // receiver has granted, which stays within its buffer.
  logic rsp_credits_match, dat_credits_match, snp_credits_match;
  logic rsp_within, dat_within, snp_within;
  assign rsp_credits_match = home_held_rsp_q + count_t'(l2_rsp_credit_i) == count_t'(rsp_granted_i);
  assign dat_credits_match = home_held_dat_q + count_t'(l2_dat_credit_i) == count_t'(dat_granted_i);
  assign snp_credits_match = home_held_snp_q + count_t'(l2_snp_credit_i) == count_t'(snp_granted_i);
  assign rsp_within = rsp_granted_i <= rsp_free_i && rsp_free_i <= CreditCntWidth'(L2RspCredits);
  assign dat_within = dat_granted_i <= dat_free_i && dat_free_i <= CreditCntWidth'(L2DatCredits);
  assign snp_within = snp_granted_i <= snp_free_i && snp_free_i <= CreditCntWidth'(L2SnpCredits);

  // ---------------------------------------------------------------------------
  // LINES AND MSHRS
  // ---------------------------------------------------------------------------
  // The tag RAMs are reached upward from the bound instance, because a bind
  // cannot connect a port per generated way. This needs the behavioural RAM
  // model, not the macros.
  logic [TagWidth-1:0] tag_i[NumSets][NumWays];

  for (genvar way = 0; way < NumWays; way++) begin : g_tag
    for (genvar set = 0; set < NumSets; set++) begin : g_set
      assign tag_i[set][way] = u_pipe.u_tags.g_way[way].g_used.u_ram.g_flops.mem_q[set][TagWidth-1:0];
    end
  end

  function automatic logic [TagWidth-1:0] tag_of(line_addr_t line);
    return line[LineAddrWidth-1:SetBits];
  endfunction

  function automatic int unsigned set_of(line_addr_t line);
    return int'(line[SetBits-1:0]) & (NumSets - 1);
  endfunction

  function automatic logic present(int unsigned set, int unsigned way);
    return line_state_i[set][way].mesi != MesiI;
  endfunction

  // Two valid ways of a set never hold one tag
  logic two_ways_valid;

  always_comb begin
    two_ways_valid = 1'b0;
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        for (int unsigned other = way + 1; other < NumWays; other++) begin
          if (present(set, way) && present(set, other) && tag_i[set][way] == tag_i[set][other]) begin
            two_ways_valid = 1'b1;
          end
        end
      end
    end
  end

  // A line under an MSHR is valid in no way but the MSHR's own
  logic pending_elsewhere;

  always_comb begin
    pending_elsewhere = 1'b0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      for (int unsigned way = 0; way < NumWays; way++) begin
        if (mshr_info_i[mshr].valid && way_idx_t'(way) != mshr_info_i[mshr].way &&
            present(set_of(mshr_info_i[mshr].line), way) &&
            tag_i[set_of(mshr_info_i[mshr].line)][way] == tag_of(mshr_info_i[mshr].line)) begin
          pending_elsewhere = 1'b1;
        end
      end
    end
  end

  // No two MSHRs hold one line
  logic mshr_twice;

  always_comb begin
    mshr_twice = 1'b0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      for (int unsigned other = mshr + 1; other < NumMshrs; other++) begin
        if (mshr_info_i[mshr].valid && mshr_info_i[other].valid &&
            mshr_info_i[mshr].line == mshr_info_i[other].line) begin
          mshr_twice = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTCOMES
  // ---------------------------------------------------------------------------
  localparam int unsigned OutcomeDelay = 3;

  logic       [OutcomeDelay-1:0] taken_q;
  thread_id_t [OutcomeDelay-1:0] taken_thread_q;
  logic                          outcome_on_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q        <= '0;
      taken_thread_q <= '0;
    end else begin
      taken_q        <= {taken_q[OutcomeDelay-2:0], core_req_valid_i && core_req_ready_i};
      taken_thread_q <= {taken_thread_q[OutcomeDelay-2:0], core_req_i.thread};
    end
  end

  // A park or replay outcome replays every request of its thread that was
  // taken up to its own cycle
  logic [MaxThreads-1:0][OutcomeDelay-1:0] stopped_q;
  logic [MaxThreads-1:0]                   stopping;
  logic                                    order_kept;

  always_comb begin
    for (int unsigned thread = 0; thread < MaxThreads; thread++) begin
      stopping[thread] = core_rsp_valid_i && core_rsp_i.outcome != OutComplete &&
          core_rsp_i.thread == thread_id_t'(thread);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < MaxThreads; thread++) begin
        stopped_q[thread] <= {stopped_q[thread][OutcomeDelay-2:0], stopping[thread]};
      end
    end
  end

  assign order_kept = !core_rsp_valid_i || core_rsp_i.outcome == OutReplay ||
      stopped_q[core_rsp_i.thread] == '0;

  assign outcome_on_time = core_rsp_valid_i == taken_q[OutcomeDelay-1] &&
      (!core_rsp_valid_i || core_rsp_i.thread == taken_thread_q[OutcomeDelay-1]);

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // The proofs take one group at a time, so a failure in one group does not
  // end the search in the others.
`ifndef MKL1_PROPS
`define MKL1_PROPS 8'hff
`endif
  localparam logic [7:0] Groups = `MKL1_PROPS;

  always_comb begin
    if (rst_ni) begin
      if (Groups[0]) LineOneWay : assert (!two_ways_valid);
      if (Groups[1]) LinePendingOneWay : assert (!pending_elsewhere);
      if (Groups[2]) MshrOneLine : assert (!mshr_twice);
      if (Groups[3]) CreditsOutKept : assert (req_credits_kept && rsp_credits_kept && dat_credits_kept);
      if (Groups[4]) CreditsInKept : assert (rsp_credits_match && dat_credits_match && snp_credits_match);
      if (Groups[5]) CreditsInLimit : assert (rsp_within && dat_within && snp_within);
      if (Groups[6]) OutcomeOnTime : assert (outcome_on_time);
      if (Groups[7]) OutcomeOrder : assert (order_kept);
    end
  end
`else
  `MKL1_ASSERT(LineOneWay, !two_ways_valid)
  `MKL1_ASSERT(LinePendingOneWay, !pending_elsewhere)
  `MKL1_ASSERT(MshrOneLine, !mshr_twice)
  `MKL1_ASSERT(CreditsOutKept, req_credits_kept && rsp_credits_kept && dat_credits_kept)
  `MKL1_ASSERT(CreditsInKept, rsp_credits_match && dat_credits_match && snp_credits_match)
  `MKL1_ASSERT(CreditsInLimit, rsp_within && dat_within && snp_within)
  `MKL1_ASSERT(OutcomeAfterThree,
               core_req_valid_i && core_req_ready_i |->
                   ##OutcomeDelay core_rsp_valid_i &&
                   core_rsp_i.thread == $past(core_req_i.thread, OutcomeDelay))
  `MKL1_ASSERT(OutcomeOnlyWhenTaken,
               core_rsp_valid_i |-> taken_q[OutcomeDelay-1])
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_order
    `MKL1_ASSERT(OutcomeOrder,
                 stopping[thread] |=>
                     (!core_rsp_valid_i || core_rsp_i.thread != thread_id_t'(thread) ||
                      core_rsp_i.outcome == OutReplay) [* OutcomeDelay])
  end
`endif

endmodule
