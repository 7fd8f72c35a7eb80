// Port and link protocol assertions of the cache top, checked from the testbench.
`include "mkl1_assert.svh"

module mkl1_port_sva
  import mkl1_pkg::*;
#(
  parameter int unsigned NumThreads = DefThreads
) (
  input logic clk_i,
  input logic rst_ni,

  input logic core_req_valid_i,
  input logic core_req_ready_o,
  input core_req_t core_req_i,
  input logic core_rsp_valid_o,
  input core_rsp_t core_rsp_o,
  input logic [NumThreads-1:0] core_wake_o,

  input logic l1_active_o,
  input logic l2_active_i,
  input logic l2_req_valid_o,
  input l2_req_t l2_req_o,
  input logic l2_req_credit_i,
  input logic l2_rsp_valid_i,
  input logic l2_rsp_credit_o,
  input logic l2_dat_valid_i,
  input logic l2_dat_credit_o,
  input logic l2_snp_valid_i,
  input logic l2_snp_credit_o,
  input logic l1_rsp_valid_o,
  input l1_rsp_t l1_rsp_o,
  input logic l1_rsp_credit_i,
  input logic l1_dat_valid_o,
  input logic l1_dat_credit_i,

  input logic psel_i,
  input logic penable_i,
  input logic pready_o,
  input logic [31:0] prdata_o,
  input logic pslverr_o,
  input logic irq_o,

  // credits the home gives on the links toward it
  input logic [CreditCntWidth-1:0] req_credit_count_i,
  input logic [CreditCntWidth-1:0] l1_rsp_credit_count_i,
  input logic [CreditCntWidth-1:0] l1_dat_credit_count_i,

  // directory of the home after each update
  input logic dir_event_i,
  input mesi_e dir_l1_i,
  input mesi_e dir_peer_i
);

  logic link_up;
  assign link_up = l1_active_o && l2_active_i;

  // A flop that starts from a random value takes an asynchronous reset only at
  // an edge of the reset. When the block's synchronized reset starts low there
  // is none, and the flops reset at the first clock edge instead, so the checks
  // that run through reset start from the second edge.
  logic past_first_edge = 1'b0;
  always @(posedge clk_i) past_first_edge <= 1'b1;

  // ---------------------------------------------------------------------------
  // KNOWN VALUES
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT_KNOWN(ReadyKnown, core_req_ready_o)
  `MKL1_ASSERT_KNOWN(RspValidKnown, core_rsp_valid_o)
  `MKL1_ASSERT_KNOWN(WakeKnown, core_wake_o)
  `MKL1_ASSERT_KNOWN(ActiveKnown, l1_active_o)
  `MKL1_ASSERT_KNOWN(LinkValidsKnown, {l2_req_valid_o, l1_rsp_valid_o, l1_dat_valid_o})
  `MKL1_ASSERT_KNOWN(LinkCreditsKnown, {l2_rsp_credit_o, l2_dat_credit_o, l2_snp_credit_o})
  `MKL1_ASSERT_KNOWN(PreadyKnown, pready_o)
  `MKL1_ASSERT_KNOWN(IrqKnown, irq_o)
  `MKL1_ASSERT(RspKnown, core_rsp_valid_o |-> !$isunknown(core_rsp_o))
  `MKL1_ASSERT(ReqPayloadKnown, l2_req_valid_o |-> !$isunknown(l2_req_o))
  `MKL1_ASSERT(L1RspPayloadKnown, l1_rsp_valid_o |-> !$isunknown(l1_rsp_o))
  `MKL1_ASSERT(PrdataKnown, psel_i && penable_i && pready_o |-> !$isunknown({prdata_o, pslverr_o}))

  // ---------------------------------------------------------------------------
  // LINK ACTIVITY
  // ---------------------------------------------------------------------------
  // Checked through reset too, because the links must be quiet then.
  ToL2QuietWhenDown :
  assert property (@(posedge clk_i) past_first_edge && (l2_req_valid_o || l1_rsp_valid_o || l1_dat_valid_o) |-> link_up)
  else $error("%m: ToL2QuietWhenDown");
  FromL2QuietWhenDown :
  assert property (@(posedge clk_i) (l2_rsp_valid_i || l2_dat_valid_i || l2_snp_valid_i) |-> link_up)
  else $error("%m: FromL2QuietWhenDown");
  CreditsQuietWhenDown :
  assert property (@(posedge clk_i) past_first_edge &&
    (l2_rsp_credit_o || l2_dat_credit_o || l2_snp_credit_o ||
     l2_req_credit_i || l1_rsp_credit_i || l1_dat_credit_i) |-> link_up)
  else $error("%m: CreditsQuietWhenDown");
  ActiveLowInReset :
  assert property (@(posedge clk_i) past_first_edge && !rst_ni |-> !l1_active_o)
  else $error("%m: ActiveLowInReset");

  // ---------------------------------------------------------------------------
  // LINK CREDITS
  // ---------------------------------------------------------------------------
  // Credits held by the sender of each link, zeroed while the link is down.
  logic [7:0] req_held_q, l1_rsp_held_q, l1_dat_held_q;
  logic [7:0] rsp_held_q, dat_held_q, snp_held_q;

  function automatic logic [7:0] credit_next(logic [7:0] held, logic credit, logic valid, logic up);
    if (!up) return '0;
    return held + 8'(credit) - 8'(valid);
  endfunction

  always_ff @(posedge clk_i) begin
    req_held_q <= credit_next(req_held_q, l2_req_credit_i, l2_req_valid_o, link_up);
    l1_rsp_held_q <= credit_next(l1_rsp_held_q, l1_rsp_credit_i, l1_rsp_valid_o, link_up);
    l1_dat_held_q <= credit_next(l1_dat_held_q, l1_dat_credit_i, l1_dat_valid_o, link_up);
    rsp_held_q <= credit_next(rsp_held_q, l2_rsp_credit_o, l2_rsp_valid_i, link_up);
    dat_held_q <= credit_next(dat_held_q, l2_dat_credit_o, l2_dat_valid_i, link_up);
    snp_held_q <= credit_next(snp_held_q, l2_snp_credit_o, l2_snp_valid_i, link_up);
  end

  `MKL1_ASSERT(ReqHasCredit, l2_req_valid_o |-> req_held_q != 0)
  `MKL1_ASSERT(L1RspHasCredit, l1_rsp_valid_o |-> l1_rsp_held_q != 0)
  `MKL1_ASSERT(L1DatHasCredit, l1_dat_valid_o |-> l1_dat_held_q != 0)
  `MKL1_ASSERT(RspHasCredit, l2_rsp_valid_i |-> rsp_held_q != 0)
  `MKL1_ASSERT(DatHasCredit, l2_dat_valid_i |-> dat_held_q != 0)
  `MKL1_ASSERT(SnpHasCredit, l2_snp_valid_i |-> snp_held_q != 0)
  `MKL1_ASSERT(ReqCreditsBounded, req_held_q <= 8'(req_credit_count_i))
  `MKL1_ASSERT(L1RspCreditsBounded, l1_rsp_held_q <= 8'(l1_rsp_credit_count_i))
  `MKL1_ASSERT(L1DatCreditsBounded, l1_dat_held_q <= 8'(l1_dat_credit_count_i))
  `MKL1_ASSERT(RspCreditsBounded, rsp_held_q <= 8'(L2RspCredits))
  `MKL1_ASSERT(DatCreditsBounded, dat_held_q <= 8'(L2DatCredits))
  `MKL1_ASSERT(SnpCreditsBounded, snp_held_q <= 8'(L2SnpCredits))

  // ---------------------------------------------------------------------------
  // CORE REQUESTS AND OUTCOMES
  // ---------------------------------------------------------------------------
  logic accept;
  assign accept = core_req_valid_i && core_req_ready_o;

  `MKL1_ASSERT(OutcomeAfterThree, accept |-> ##3 core_rsp_valid_o)
  `MKL1_ASSERT(OutcomeThread, accept |-> ##3 core_rsp_o.thread == $past(core_req_i.thread, 3))
  `MKL1_ASSERT(OutcomeOnlyForRequest, core_rsp_valid_o |-> $past(accept, 3))
  `MKL1_ASSERT(OutcomeCode, core_rsp_valid_o |-> core_rsp_o.outcome inside {OutComplete, OutPark, OutReplay})

  // A thread is parked from its park outcome until its wake.
  logic [NumThreads-1:0] parked_q;
  logic [NumThreads-1:0] park_now;

  always_comb begin
    park_now = '0;
    if (core_rsp_valid_o && core_rsp_o.outcome == OutPark && int'(core_rsp_o.thread) < NumThreads)
      park_now[core_rsp_o.thread] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parked_q <= '0;
    else parked_q <= (parked_q | park_now) & ~core_wake_o;
  end

  `MKL1_ASSERT(WakeOnlyParked, (core_wake_o & ~(parked_q | park_now)) == '0)

  // ---------------------------------------------------------------------------
  // HOME DIRECTORY
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(SingleWriterHere, dir_event_i && dir_l1_i inside {MesiE, MesiM} |-> dir_peer_i == MesiI)
  `MKL1_ASSERT(SingleWriterPeer, dir_event_i && dir_peer_i inside {MesiE, MesiM} |-> dir_l1_i == MesiI)

endmodule
