// Formal harness that drives a fixed run up to a dirty eviction in set 0 and leaves every input free afterwards.
module mkl1_formal_evict
  import mkl1_pkg::*;
(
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

`ifndef MKL1_START
  `define MKL1_START 40
`endif
  localparam int unsigned StartCycle = `MKL1_START;
  localparam int unsigned NumMshrs = 2;
  localparam int unsigned HomeCredits = 2;
  localparam ppn_t LineA = ppn_t'(1);
  localparam ppn_t LineB = ppn_t'(2);
  localparam ppn_t LineC = ppn_t'(3);

  typedef logic [CreditCntWidth:0] count_t;

  typedef enum logic [2:0] {
    RunStoreA,
    RunWaitDirty,
    RunLoadB,
    RunWaitFill,
    RunLoadC,
    RunDone
  } run_e;

  // ---------------------------------------------------------------------------
  // RUN CLOCK
  // ---------------------------------------------------------------------------
  // The proof scripts simulate the first StartCycle cycles and keep the state
  // they end in as the initial state, so these registers start from their
  // declared values only in that simulation. The run also drives the first
  // cycle of the proof, so that the simulation checks the harness rules in
  // the state it hands over.
  logic [7:0] age_q = '0;
  logic in_run;
  logic at_start;

  always_ff @(posedge clk_i) begin
    if (age_q != '1) age_q <= age_q + 1'b1;
  end

  assign in_run   = int'(age_q) <= StartCycle;
  assign at_start = int'(age_q) == StartCycle;

  // ---------------------------------------------------------------------------
  // HARNESS
  // ---------------------------------------------------------------------------
  logic      run_core_valid;
  core_req_t run_core_req;
  ppn_t      run_core_ppn;
  logic      run_req_credit;
  logic      run_rsp_credit;
  logic      run_dat_credit;
  logic      run_rsp_valid;
  l2_rsp_t   run_rsp;
  logic      run_dat_valid;
  l2_dat_t   run_dat;

  logic      rst_n;
  logic      core_req_valid;
  core_req_t core_req;
  ppn_t      core_req_ppn;
  logic      l2_active;
  logic      l2_req_credit;
  logic      l2_rsp_valid;
  l2_rsp_t   l2_rsp;
  logic      l2_dat_valid;
  l2_dat_t   l2_dat;
  logic      l2_snp_valid;
  logic      l1_rsp_credit;
  logic      l1_dat_credit;
  logic      psel;
  logic      penable;

  assign rst_n          = in_run ? age_q != '0 : rst_ni;
  assign core_req_valid = in_run ? run_core_valid : core_req_valid_i;
  assign core_req       = in_run ? run_core_req : core_req_i;
  assign core_req_ppn   = in_run ? run_core_ppn : core_req_ppn_i;
  assign l2_active      = in_run ? age_q != '0 : l2_active_i;
  assign l2_req_credit  = in_run ? run_req_credit : l2_req_credit_i;
  assign l2_rsp_valid   = in_run ? run_rsp_valid : l2_rsp_valid_i;
  assign l2_rsp         = in_run ? run_rsp : l2_rsp_i;
  assign l2_dat_valid   = in_run ? run_dat_valid : l2_dat_valid_i;
  assign l2_dat         = in_run ? run_dat : l2_dat_i;
  assign l2_snp_valid   = in_run ? 1'b0 : l2_snp_valid_i;
  assign l1_rsp_credit  = in_run ? run_rsp_credit : l1_rsp_credit_i;
  assign l1_dat_credit  = in_run ? run_dat_credit : l1_dat_credit_i;
  assign psel           = in_run ? 1'b0 : psel_i;
  assign penable        = in_run ? 1'b0 : penable_i;

  mkl1_formal_top #(
      .NumMshrs   (NumMshrs),
      .HomeCredits(HomeCredits)
  ) u_harness (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .core_req_valid_i(core_req_valid),
      .core_req_i      (core_req),
      .core_req_ppn_i  (core_req_ppn),
      .l2_active_i     (l2_active),
      .l2_req_credit_i (l2_req_credit),
      .l2_rsp_valid_i  (l2_rsp_valid),
      .l2_rsp_i        (l2_rsp),
      .l2_dat_valid_i  (l2_dat_valid),
      .l2_dat_i        (l2_dat),
      .l2_snp_valid_i  (l2_snp_valid),
      .l2_snp_i        (l2_snp_i),
      .l1_rsp_credit_i (l1_rsp_credit),
      .l1_dat_credit_i (l1_dat_credit),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i)
  );

  // ---------------------------------------------------------------------------
  // HOME DURING THE RUN
  // ---------------------------------------------------------------------------
  // Every request and response credit the rules allow, CompData for the
  // lowest pending MSHR as soon as a data credit is held (S for ReadShared, M
  // otherwise), and a WbAck as soon as a response credit is held. No credit
  // is returned on the L1-to-L2 data link, which the run does not use, so
  // that the proof decides when the eviction's data may leave.
  mshr_idx_t answer_mshr;
  logic answer_any;

  assign run_req_credit = u_harness.links_active && u_harness.req_given_q < count_t'(HomeCredits);
  assign run_rsp_credit = u_harness.links_active && u_harness.rsp_given_q < count_t'(HomeCredits);
  assign run_dat_credit = 1'b0;

  always_comb begin
    answer_mshr = '0;
    answer_any  = 1'b0;
    for (int mshr = NumMshrs - 1; mshr >= 0; mshr--) begin
      if (u_harness.pending_q[mshr]) begin
        answer_mshr = mshr_idx_t'(mshr);
        answer_any  = 1'b1;
      end
    end
  end

  always_comb begin
    run_dat_valid = 1'b0;
    run_dat = '0;
    if (u_harness.dat_held_q != '0) begin
      if (u_harness.beat_open_q) begin
        run_dat_valid = 1'b1;
        run_dat.txn   = u_harness.beat_txn_q;
        run_dat.grant = u_harness.beat_grant_q;
        run_dat.beat  = 1'b1;
      end else if (answer_any) begin
        run_dat_valid = 1'b1;
        run_dat.txn   = txn_id_t'(answer_mshr);
        run_dat.grant = u_harness.pending_op_q[answer_mshr] == ReqReadShared ? MesiS : MesiM;
      end
    end
  end

  always_comb begin
    run_rsp_valid = 1'b0;
    run_rsp = '0;
    if (u_harness.rsp_held_q != '0 && u_harness.wb_pending_q[0]) begin
      run_rsp_valid = 1'b1;
      run_rsp.op = RspWbAck;
      run_rsp.txn = txn_id_t'(1) << TxnWbbBit;
    end
  end

  // ---------------------------------------------------------------------------
  // CORE DURING THE RUN
  // ---------------------------------------------------------------------------
  // Thread 0 stores to word 0 of line A. Once line A is dirty, thread 1 loads
  // word 0 of line B, and once that fill is done and thread 1 is awake, word
  // 0 of line C, which evicts line A from set 0.
  run_e run_q;
  logic [3:0] wait_q;
  logic taken;

  assign taken = core_req_valid && u_harness.core_req_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      run_q  <= RunStoreA;
      wait_q <= '0;
    end else begin
      wait_q <= wait_q == '0 ? '0 : wait_q - 1'b1;
      unique case (run_q)
        RunStoreA: if (taken) run_q <= RunWaitDirty;
        RunWaitDirty: if (u_harness.u_top.u_props.array_dirty) run_q <= RunLoadB;
        RunLoadB:
        if (taken) begin
          run_q  <= RunWaitFill;
          wait_q <= 4'd6;
        end
        RunWaitFill:
        if (wait_q == '0 && u_harness.pending_q == '0 && u_harness.acking_q == '0 &&
            u_harness.parked_q == '0) begin
          run_q <= RunLoadC;
        end
        RunLoadC: if (taken) run_q <= RunDone;
        default: ;
      endcase
    end
  end

  always_comb begin
    run_core_valid = 1'b0;
    run_core_req = '0;
    run_core_req.size = SizeDouble;
    run_core_req.mask = '1;
    run_core_req.data = 64'h0123_4567_89ab_cdef;
    run_core_ppn = LineA;
    unique case (run_q)
      RunStoreA: begin
        run_core_valid  = rst_n;
        run_core_req.op = OpStore;
      end
      RunLoadB: begin
        run_core_valid = 1'b1;
        run_core_req.thread = thread_id_t'(1);
        run_core_ppn = LineB;
      end
      RunLoadC: begin
        run_core_valid = 1'b1;
        run_core_req.thread = thread_id_t'(1);
        run_core_ppn = LineC;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // START STATE
  // ---------------------------------------------------------------------------
  // The run must have made line A dirty, watched and still held, with the
  // load of line C taken.
  always_comb begin
    if (at_start) begin
      StartWatched :
      assert (u_harness.u_top.u_props.watch_q && u_harness.u_top.u_props.watch_line_q[0] == 1'b0);
      StartDirty : assert (u_harness.u_top.u_props.dirty_held);
      StartRunDone : assert (run_q == RunDone);
    end
  end

  // ---------------------------------------------------------------------------
  // REACH
  // ---------------------------------------------------------------------------
  logic watched_evicted, buffer_taken, filled, refilled, snooped;

  assign watched_evicted = u_harness.l2_req_valid_o && u_harness.l2_req_o.op == ReqWriteBack &&
      u_harness.u_top.u_props.watch_q &&
      u_harness.l2_req_o.line == u_harness.u_top.u_props.watch_line_q;
  assign buffer_taken = u_harness.u_top.u_coherence.u_snoop_table.wbb_take_valid_o &&
      u_harness.u_top.u_props.watch_q &&
      u_harness.u_top.u_coherence.u_snoop_table.wbb_query_line_o ==
      u_harness.u_top.u_props.watch_line_q;
  assign filled = u_harness.l2_dat_valid_i && u_harness.l2_dat_i.beat;
  assign refilled = u_harness.l2_dat_valid_i && u_harness.l2_dat_i.beat &&
      !u_harness.l2_dat_i.txn[TxnWbbBit] && u_harness.u_top.u_props.watch_q &&
      (|u_harness.u_top.u_props.wbb_owes);
  assign snooped = u_harness.l1_rsp_valid_o && u_harness.l1_rsp_o.op == L1RspSnpResp &&
      u_harness.u_top.u_props.watch_q &&
      u_harness.l1_rsp_o.line == u_harness.u_top.u_props.watch_line_q;

`ifdef MKL1_QUIET_AFTER_START
  // A cover found with fewer free inputs is still a run of the full harness,
  // so the cover task keeps the core and the APB master idle to save time.
  always_comb begin
    if (!in_run) begin
      assume (!core_req_valid_i);
      assume (!psel_i);
    end
  end
`endif

  // The cover tasks take a few of these at a time through MKL1_REACH
`ifndef MKL1_REACH
  `define MKL1_REACH 32'hffffffff
`endif
  localparam logic [31:0] ReachCovers = `MKL1_REACH;

  always_comb begin
    if (!in_run) begin
      if (ReachCovers[9]) EvictWatchedLine : cover (watched_evicted);
      if (ReachCovers[10]) EvictBufferTaken : cover (buffer_taken);
      if (ReachCovers[11]) EvictDataLeft : cover (u_harness.u_top.u_props.dirty_left);
      if (ReachCovers[12]) EvictSnoopAnswer : cover (snooped);
      if (ReachCovers[13]) EvictFill : cover (filled);
      if (ReachCovers[14]) EvictRefill : cover (refilled);
    end
  end

endmodule
