// Formal harness that drives a fixed run training thread 0's stride stream and leaves every input free afterwards.
module mkl1_formal_prefetch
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
  `define MKL1_START 60
`endif
  localparam int unsigned StartCycle = `MKL1_START;
  localparam int unsigned NumMshrs = 2;
  localparam int unsigned HomeCredits = 2;
  localparam int unsigned TrainLoads = 4;
  localparam ppn_t StreamPage = ppn_t'(1);
  localparam logic [ApbDataWidth-1:0] PrefetchOn = 32'h0000_0701;  // thread 0, distance 8

  typedef logic [CreditCntWidth:0] count_t;

  typedef enum logic [2:0] {
    RunEnable,
    RunLoad,
    RunWaitFill,
    RunTrain,
    RunDone
  } run_e;

  // ---------------------------------------------------------------------------
  // RUN CLOCK
  // ---------------------------------------------------------------------------
  // As in the eviction harness, the proof scripts simulate the first
  // StartCycle cycles and keep the state they end in, so these registers
  // start from their declared values only in that simulation.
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
  logic                      run_core_valid;
  core_req_t                 run_core_req;
  ppn_t                      run_core_ppn;
  logic                      run_req_credit;
  logic                      run_rsp_credit;
  logic                      run_dat_credit;
  logic                      run_rsp_valid;
  l2_rsp_t                   run_rsp;
  logic                      run_dat_valid;
  l2_dat_t                   run_dat;
  logic                      run_psel;
  logic                      run_penable;

  logic                      rst_n;
  logic                      core_req_valid;
  core_req_t                 core_req;
  ppn_t                      core_req_ppn;
  logic                      l2_active;
  logic                      l2_req_credit;
  logic                      l2_rsp_valid;
  l2_rsp_t                   l2_rsp;
  logic                      l2_dat_valid;
  l2_dat_t                   l2_dat;
  logic                      l2_snp_valid;
  logic                      l1_rsp_credit;
  logic                      l1_dat_credit;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [  ApbAddrWidth-1:0] paddr;
  logic [  ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth/8-1:0] pstrb;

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
  assign psel           = in_run ? run_psel : psel_i;
  assign penable        = in_run ? run_penable : penable_i;
  assign pwrite         = in_run ? 1'b1 : pwrite_i;
  assign paddr          = in_run ? RegPrefetchCtrl : paddr_i;
  assign pwdata         = in_run ? PrefetchOn : pwdata_i;
  assign pstrb          = in_run ? '1 : pstrb_i;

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
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot_i)
  );

  // ---------------------------------------------------------------------------
  // HOME DURING THE RUN
  // ---------------------------------------------------------------------------
  // Every credit the rules allow, CompData S for the lowest pending MSHR as
  // soon as a data credit is held, and no snoop.
  mshr_idx_t answer_mshr;
  logic answer_any;

  assign run_req_credit = u_harness.links_active && u_harness.req_given_q < count_t'(HomeCredits);
  assign run_rsp_credit = u_harness.links_active && u_harness.rsp_given_q < count_t'(HomeCredits);
  assign run_dat_credit = u_harness.links_active && u_harness.dat_given_q < count_t'(HomeCredits);
  assign run_rsp_valid = 1'b0;
  assign run_rsp = '0;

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
        run_dat.grant = MesiS;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CORE AND APB DURING THE RUN
  // ---------------------------------------------------------------------------
  // PREFETCH_CTRL turns thread 0's prefetcher on at distance 8. Thread 0 then
  // loads word 0 of lines 0 to 3 of one page, each once the miss before has
  // filled and woken it, which makes its stream confident at the fourth. The
  // run ends in the cycle after that, before the first candidate is offered
  // and while the fourth load still waits for its data.
  logic stream_confident;

  always_comb begin
    stream_confident = 1'b0;
    for (int stream = 0; stream < PrefetchStreams; stream++) begin
      if (u_harness.u_top.g_prefetch.u_prefetch.stream_q[0][stream].valid &&
          int'(u_harness.u_top.g_prefetch.u_prefetch.stream_q[0][stream].confidence) >=
          PrefetchConfident) begin
        stream_confident = 1'b1;
      end
    end
  end


  run_e run_q;
  logic [1:0] load_q;
  logic [3:0] wait_q;
  logic taken;

  assign taken = core_req_valid && u_harness.core_req_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      run_q  <= RunEnable;
      load_q <= '0;
      wait_q <= '0;
    end else begin
      wait_q <= wait_q == '0 ? '0 : wait_q - 1'b1;
      unique case (run_q)
        RunEnable: if (run_penable) run_q <= RunLoad;
        RunLoad:
        if (taken) begin
          run_q  <= int'(load_q) == TrainLoads - 1 ? RunTrain : RunWaitFill;
          wait_q <= 4'd6;
        end
        RunWaitFill:
        if (wait_q == '0 && u_harness.pending_q == '0 && u_harness.acking_q == '0 &&
            u_harness.parked_q == '0) begin
          run_q  <= RunLoad;
          load_q <= load_q + 1'b1;
        end
        RunTrain: if (stream_confident) run_q <= RunDone;
        default: ;
      endcase
    end
  end

  assign run_psel    = run_q == RunEnable && age_q >= 8'd2;
  assign run_penable = run_q == RunEnable && age_q >= 8'd3;

  always_comb begin
    run_core_valid = run_q == RunLoad;
    run_core_req = '0;
    run_core_req.op = OpLoad;
    run_core_req.size = SizeDouble;
    run_core_req.offset = page_offset_t'({load_q, LineOffsetWidth'(0)});
    run_core_req.mask = '1;
    run_core_ppn = StreamPage;
  end

  // ---------------------------------------------------------------------------
  // START STATE
  // ---------------------------------------------------------------------------
  // The run must have ended, with thread 0's prefetcher on and one of its
  // streams confident.
  always_comb begin
    if (at_start) begin
      StartRunDone : assert (run_q == RunDone);
      StartEnabled : assert (u_harness.u_top.pf_enable[0]);
      StartConfident : assert (stream_confident);
    end
  end

  // ---------------------------------------------------------------------------
  // REACH
  // ---------------------------------------------------------------------------
  logic pf_pass, pf_dropped, pf_miss, pf_given_back;

  assign pf_pass = u_harness.u_top.u_pipe.s2_q.kind == MainPrefetch;
  assign pf_dropped = pf_pass && u_harness.u_top.u_pipe.pf_events_o.drop;
  assign pf_miss = u_harness.u_top.u_miss_queue.miss_valid_i &&
      u_harness.u_top.u_miss_queue.miss_i.hw;
  assign pf_given_back = u_harness.u_top.u_pipe.pf_giveback_valid_o;

`ifdef MKL1_QUIET_AFTER_START
  // A cover found with fewer free inputs is still a run of the full harness
  always_comb begin
    if (!in_run) begin
`ifndef MKL1_CORE_AFTER_START
      assume (!core_req_valid_i);
`endif
      assume (!psel_i);
      assume (!l2_snp_valid_i);
    end
  end
`endif

`ifndef MKL1_REACH
  `define MKL1_REACH 32'hffffffff
`endif
  localparam logic [31:0] ReachCovers = `MKL1_REACH;

  always_comb begin
    if (!in_run) begin
      if (ReachCovers[16]) PrefetchPass : cover (pf_pass);
      if (ReachCovers[17]) PrefetchDropped : cover (pf_dropped);
      if (ReachCovers[18]) PrefetchMiss : cover (pf_miss);
      if (ReachCovers[19]) PrefetchGivenBack : cover (pf_given_back);
    end
  end

endmodule
