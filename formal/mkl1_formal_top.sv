// Formal harness of the top: the formal build, one reset, and a core, APB master and home that obey their rules.
module mkl1_formal_top
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = 2,
    parameter int unsigned NumSets = 2,
    parameter int unsigned NumWays = 2,
    parameter int unsigned NumMshrs = 2,
    parameter int unsigned SbDepth = 2,
    parameter int unsigned MqDepth = 2,
    parameter int unsigned NumWbb = 1,
    parameter int unsigned HomeCredits = 2,  // the home's buffer on each L1-to-L2 link
    parameter int unsigned PrefetchAge = PrefetchAgeCycles
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      core_req_valid_i,
    input core_req_t core_req_i,
    input ppn_t      core_req_ppn_i,

    input logic    l2_active_i,
    input logic    l2_req_credit_i,
    input logic    l2_rsp_valid_i,
    input l2_rsp_t l2_rsp_i,
    input logic    l2_dat_valid_i,
    input l2_dat_t l2_dat_i,
    input logic    l2_snp_valid_i,
    input l2_snp_t l2_snp_i,
    input logic    l1_rsp_credit_i,
    input logic    l1_dat_credit_i,

    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic [  ApbAddrWidth-1:0] paddr_i,
    input logic [  ApbDataWidth-1:0] pwdata_i,
    input logic [ApbDataWidth/8-1:0] pstrb_i,
    input logic [               2:0] pprot_i
);

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic                         core_req_ready_o;
  logic                         core_rsp_valid_o;
  core_rsp_t                    core_rsp_o;
  logic      [  NumThreads-1:0] core_wake_o;
  logic                         l1_active_o;
  logic                         l2_req_valid_o;
  l2_req_t                      l2_req_o;
  logic                         l2_rsp_credit_o;
  logic                         l2_dat_credit_o;
  logic                         l2_snp_credit_o;
  logic                         l1_rsp_valid_o;
  l1_rsp_t                      l1_rsp_o;
  logic                         l1_dat_valid_o;
  l1_dat_t                      l1_dat_o;
  logic                         pready_o;
  logic      [ApbDataWidth-1:0] prdata_o;
  logic                         pslverr_o;
  logic                         irq_o;

  mkl1_top #(
      .NumThreads     (NumThreads),
      .NumSets        (NumSets),
      .NumWays        (NumWays),
      .NumMshrs       (NumMshrs),
      .SbDepth        (SbDepth),
      .MqDepth        (MqDepth),
      .NumWbb         (NumWbb),
      .EnableSecded   (1'b0),
      .EnablePartition(1'b0),
      .EnableCounters (1'b0),
      .EnablePrefetch (1'b1),
      .PrefetchAge    (PrefetchAge)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_req_valid_i(core_req_valid_i),
      .core_req_ready_o(core_req_ready_o),
      .core_req_i      (core_req_i),
      .core_req_ppn_i  (core_req_ppn_i),
      .core_rsp_valid_o(core_rsp_valid_o),
      .core_rsp_o      (core_rsp_o),
      .core_wake_o     (core_wake_o),
      .l1_active_o     (l1_active_o),
      .l2_active_i     (l2_active_i),
      .l2_req_valid_o  (l2_req_valid_o),
      .l2_req_o        (l2_req_o),
      .l2_req_credit_i (l2_req_credit_i),
      .l2_rsp_valid_i  (l2_rsp_valid_i),
      .l2_rsp_i        (l2_rsp_i),
      .l2_rsp_credit_o (l2_rsp_credit_o),
      .l2_dat_valid_i  (l2_dat_valid_i),
      .l2_dat_i        (l2_dat_i),
      .l2_dat_credit_o (l2_dat_credit_o),
      .l2_snp_valid_i  (l2_snp_valid_i),
      .l2_snp_i        (l2_snp_i),
      .l2_snp_credit_o (l2_snp_credit_o),
      .l1_rsp_valid_o  (l1_rsp_valid_o),
      .l1_rsp_o        (l1_rsp_o),
      .l1_rsp_credit_i (l1_rsp_credit_i),
      .l1_dat_valid_o  (l1_dat_valid_o),
      .l1_dat_o        (l1_dat_o),
      .l1_dat_credit_i (l1_dat_credit_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o)
  );

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  // One reset, in the first cycle. The L2 side comes up at any time and stays up.
  logic started_q = 1'b0;
  logic l2_up_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    l2_up_q   <= l2_active_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (!l2_up_q || l2_active_i);
  end

  // ---------------------------------------------------------------------------
  // CORE
  // ---------------------------------------------------------------------------
  // Legal fields, and no request from a thread from the cycle after its park
  // outcome up to and including its wake. A request in the park outcome's own
  // cycle is legal and replays.
  logic [NumThreads-1:0] parked_q;
  logic [NumThreads-1:0] parking;

  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      parking[thread] = core_rsp_valid_o && core_rsp_o.outcome == OutPark &&
          core_rsp_o.thread == thread_id_t'(thread);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      parked_q <= '0;
    end else begin
      parked_q <= (parked_q | parking) & ~core_wake_o;
    end
  end

  always_comb begin
    if (core_req_valid_i) begin
      assume (int'(core_req_i.thread) < NumThreads);
      assume (core_req_i.op <= OpCboInval);
      assume (core_req_i.amo <= AmoMaxu);
      assume (!parked_q[core_req_i.thread[$clog2(NumThreads)-1:0]]);
    end
  end

  // ---------------------------------------------------------------------------
  // APB MASTER
  // ---------------------------------------------------------------------------
  // Setup then access, with the address and data held.
  logic                      apb_setup_q;
  logic                      apb_write_q;
  logic [  ApbAddrWidth-1:0] apb_addr_q;
  logic [  ApbDataWidth-1:0] apb_wdata_q;
  logic [ApbDataWidth/8-1:0] apb_strb_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      apb_setup_q <= 1'b0;
    end else begin
      apb_setup_q <= psel_i && !penable_i;
    end
    apb_write_q <= pwrite_i;
    apb_addr_q  <= paddr_i;
    apb_wdata_q <= pwdata_i;
    apb_strb_q  <= pstrb_i;
  end

  always_comb begin
    if (penable_i) begin
      assume (psel_i && apb_setup_q);
      assume (pwrite_i == apb_write_q && paddr_i == apb_addr_q);
      assume (pwdata_i == apb_wdata_q && pstrb_i == apb_strb_q);
    end
    if (apb_setup_q) assume (psel_i && penable_i);
  end

  // ---------------------------------------------------------------------------
  // HOME: CREDITS
  // ---------------------------------------------------------------------------
  // The home returns a credit only while both sides are active and it has room,
  // and sends only on a credit it holds.
  typedef logic [CreditCntWidth:0] count_t;

  logic links_active;
  count_t req_given_q, rsp_given_q, dat_given_q;
  count_t rsp_held_q, dat_held_q, snp_held_q;

  assign links_active = l1_active_o && l2_active_i;

  function automatic count_t step(count_t count, logic up, logic down);
    return count + count_t'(up) - count_t'(down);
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_given_q <= '0;
      rsp_given_q <= '0;
      dat_given_q <= '0;
      rsp_held_q  <= '0;
      dat_held_q  <= '0;
      snp_held_q  <= '0;
    end else begin
      req_given_q <= step(req_given_q, l2_req_credit_i, l2_req_valid_o);
      rsp_given_q <= step(rsp_given_q, l1_rsp_credit_i, l1_rsp_valid_o);
      dat_given_q <= step(dat_given_q, l1_dat_credit_i, l1_dat_valid_o);
      rsp_held_q  <= step(rsp_held_q, l2_rsp_credit_o, l2_rsp_valid_i);
      dat_held_q  <= step(dat_held_q, l2_dat_credit_o, l2_dat_valid_i);
      snp_held_q  <= step(snp_held_q, l2_snp_credit_o, l2_snp_valid_i);
    end
  end

  always_comb begin
    if (l2_req_credit_i) assume (links_active && req_given_q < count_t'(HomeCredits));
    if (l1_rsp_credit_i) assume (links_active && rsp_given_q < count_t'(HomeCredits));
    if (l1_dat_credit_i) assume (links_active && dat_given_q < count_t'(HomeCredits));
    if (l2_rsp_valid_i) assume (rsp_held_q != '0);
    if (l2_dat_valid_i) assume (dat_held_q != '0);
    if (l2_snp_valid_i) assume (snp_held_q != '0);
  end

  // ---------------------------------------------------------------------------
  // HOME: TRANSACTIONS
  // ---------------------------------------------------------------------------
  // Each MSHR request is answered once: ReadShared with CompData S or E,
  // ReadUnique with CompData M, CleanUnique with Comp or CompData M, and the
  // CompAck is awaited. A write-back buffer's request gets one WbAck. Comp
  // answers a CleanUnique only while no SnpUnique has been sent since reset,
  // which keeps the home from granting M without data to a cache that lost
  // its copy. At most one snoop is outstanding, and none goes to a line from
  // its CompData or Comp until the CompAck. The home serves one transaction
  // per line, so no CompData or Comp leaves for a line whose snoop is still
  // unanswered.
  logic [NumMshrs-1:0] pending_q, acking_q;
  l2_req_op_e [NumMshrs-1:0] pending_op_q;
  line_addr_t [NumMshrs-1:0] pending_line_q;
  logic       [  MaxWbb-1:0] wb_pending_q;
  logic                      beat_open_q;
  txn_id_t                   beat_txn_q;
  mesi_e                     beat_grant_q;
  logic                      snoop_open_q;
  line_addr_t                snoop_line_q;
  logic                      snoop_unique_q;

  mshr_idx_t req_mshr, comp_mshr, dat_mshr;
  wbb_idx_t req_wbb, ack_wbb;
  logic comp_valid, wback_valid, ack_valid;
  logic snoop_blocked;

  assign req_mshr = mshr_idx_t'(l2_req_o.txn[MshrIdxWidth-1:0]);
  assign req_wbb = wbb_idx_t'(l2_req_o.txn[WbbIdxWidth-1:0]);
  assign comp_mshr = mshr_idx_t'(l2_rsp_i.txn[MshrIdxWidth-1:0]);
  assign ack_wbb = wbb_idx_t'(l2_rsp_i.txn[WbbIdxWidth-1:0]);
  assign dat_mshr = mshr_idx_t'(l2_dat_i.txn[MshrIdxWidth-1:0]);
  assign comp_valid = l2_rsp_valid_i && l2_rsp_i.op == RspComp;
  assign wback_valid = l2_rsp_valid_i && l2_rsp_i.op == RspWbAck;
  assign ack_valid = l1_rsp_valid_o && l1_rsp_o.op == L1RspCompAck;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      acking_q       <= '0;
      wb_pending_q   <= '0;
      beat_open_q    <= 1'b0;
      snoop_open_q   <= 1'b0;
      snoop_unique_q <= 1'b0;
    end else begin
      if (l2_req_valid_o && !l2_req_o.txn[TxnWbbBit]) begin
        pending_q[req_mshr]      <= 1'b1;
        pending_op_q[req_mshr]   <= l2_req_o.op;
        pending_line_q[req_mshr] <= l2_req_o.line;
      end
      if (l2_req_valid_o && l2_req_o.txn[TxnWbbBit]) wb_pending_q[req_wbb] <= 1'b1;
      if (wback_valid) wb_pending_q[ack_wbb] <= 1'b0;
      if (comp_valid) begin
        pending_q[comp_mshr] <= 1'b0;
        acking_q[comp_mshr]  <= 1'b1;
      end
      if (l2_dat_valid_i) begin
        beat_open_q  <= !l2_dat_i.beat;
        beat_txn_q   <= l2_dat_i.txn;
        beat_grant_q <= l2_dat_i.grant;
        if (l2_dat_i.beat) begin
          pending_q[dat_mshr] <= 1'b0;
          acking_q[dat_mshr]  <= 1'b1;
        end
      end
      if (ack_valid) acking_q[mshr_idx_t'(l1_rsp_o.txn[MshrIdxWidth-1:0])] <= 1'b0;
      if (l2_snp_valid_i) begin
        snoop_open_q <= 1'b1;
        snoop_line_q <= l2_snp_i.line;
        if (l2_snp_i.op == SnpUnique) snoop_unique_q <= 1'b1;
      end
      if (l1_rsp_valid_o && l1_rsp_o.op == L1RspSnpResp) snoop_open_q <= 1'b0;
    end
  end

  always_comb begin
    snoop_blocked = 1'b0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (pending_line_q[mshr] == l2_snp_i.line &&
          (acking_q[mshr] || pending_q[mshr] &&
           (beat_open_q && beat_txn_q == txn_id_t'(mshr) ||
            l2_dat_valid_i && l2_dat_i.txn == txn_id_t'(mshr) ||
            comp_valid && l2_rsp_i.txn == txn_id_t'(mshr)))) begin
        snoop_blocked = 1'b1;
      end
    end
  end

  always_comb begin
    if (comp_valid) begin
      assume (!l2_rsp_i.txn[TxnWbbBit] && int'(comp_mshr) < NumMshrs);
      assume (pending_q[comp_mshr] && pending_op_q[comp_mshr] == ReqCleanUnique);
      assume (!snoop_unique_q);
      assume (!(beat_open_q && beat_txn_q == l2_rsp_i.txn));
      assume (!(l2_dat_valid_i && l2_dat_i.txn == l2_rsp_i.txn));
      assume (!(snoop_open_q && snoop_line_q == pending_line_q[comp_mshr]));
    end
    if (wback_valid) begin
      assume (l2_rsp_i.txn[TxnWbbBit] && int'(ack_wbb) < NumWbb && wb_pending_q[ack_wbb]);
    end
    if (l2_dat_valid_i) begin
      assume (l2_dat_i.beat == beat_open_q);
      assume (!l2_dat_i.txn[TxnWbbBit] && int'(dat_mshr) < NumMshrs && pending_q[dat_mshr]);
      if (beat_open_q) begin
        assume (l2_dat_i.txn == beat_txn_q && l2_dat_i.grant == beat_grant_q);
      end else begin
        assume (!(snoop_open_q && snoop_line_q == pending_line_q[dat_mshr]));
        if (pending_op_q[dat_mshr] == ReqReadShared) begin
          assume (l2_dat_i.grant inside {MesiS, MesiE});
        end else begin
          assume (l2_dat_i.grant == MesiM);
        end
      end
    end
    if (l2_snp_valid_i) begin
      assume (!snoop_open_q && !snoop_blocked);
    end
  end

`ifdef MKL1_NARROW_TRAFFIC
  // ---------------------------------------------------------------------------
  // NARROWER TRAFFIC FOR COVERS
  // ---------------------------------------------------------------------------
  // A cover found with fewer free inputs is still a run of the full harness.
  // The cover tasks keep the APB master idle, bring the L2 side up at once
  // and send only doubleword accesses to word 0 of two lines of set 0.
  always_comb begin
    assume (!psel_i);
    if (started_q) assume (l2_active_i);
    if (core_req_valid_i) begin
      assume (core_req_i.size == SizeDouble && core_req_i.offset == '0);
      assume (core_req_ppn_i == ppn_t'(1) || core_req_ppn_i == ppn_t'(2));
    end
  end
`endif

`ifdef MKL1_ONE_LOADER
  // Only thread 0 loads, and only from line 1
  always_comb begin
    if (core_req_valid_i) begin
      assume (core_req_i.thread == thread_id_t'(0) && core_req_i.op == OpLoad);
      assume (core_req_ppn_i == ppn_t'(1));
    end
  end
`endif

`ifdef MKL1_NO_CORE
  always_comb assume (!core_req_valid_i);
`endif

  // ---------------------------------------------------------------------------
  // REACH
  // ---------------------------------------------------------------------------
  // Traffic that the bounded proofs must be able to reach within their depth.
  // The cover tasks take a few of these at a time through MKL1_REACH, which
  // also selects the checker's own covers (bits 7 and 8).
`ifndef MKL1_REACH
  `define MKL1_REACH 32'hffffffff
`endif
  localparam logic [31:0] ReachCovers = `MKL1_REACH;

  logic two_mshrs;

  assign two_mshrs = u_top.mshr_info[0].valid && u_top.mshr_info[1].valid;

  always_comb begin
    if (rst_ni) begin
      if (ReachCovers[0]) ReachTaken : cover (core_req_valid_i && core_req_ready_o);
      if (ReachCovers[1]) ReachRequest : cover (l2_req_valid_o);
      if (ReachCovers[2]) ReachCompData : cover (l2_dat_valid_i && l2_dat_i.beat);
      if (ReachCovers[3]) ReachCompAck : cover (ack_valid);
      if (ReachCovers[4]) ReachWake : cover (|core_wake_o);
      if (ReachCovers[5]) ReachTwoMshrs : cover (two_mshrs);
      if (ReachCovers[6]) ReachSnoopAnswer : cover (l1_rsp_valid_o && l1_rsp_o.op == L1RspSnpResp);
    end
  end

endmodule
