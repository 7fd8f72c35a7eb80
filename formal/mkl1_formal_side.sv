// Formal harness of the write-half queue: a fixed run to one dirty line and one open miss, then every input free, with the queue cut to two entries.
module mkl1_formal_side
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
  `define MKL1_START 34
`endif
  localparam int unsigned StartCycle = `MKL1_START;
  localparam int unsigned NumMshrs = 2;
  localparam int unsigned HomeCredits = 2;
  localparam int unsigned WriteDepth = 2;
  localparam ppn_t LineA = ppn_t'(1);
  localparam ppn_t LineB = ppn_t'(2);

  typedef logic [CreditCntWidth:0] count_t;

  typedef enum logic [2:0] {
    RunStoreA,
    RunWaitDirty,
    RunLoadB,
    RunWaitRequest,
    RunDone
  } run_e;

  // ---------------------------------------------------------------------------
  // RUN CLOCK
  // ---------------------------------------------------------------------------
  // The proof scripts simulate the first StartCycle cycles and keep the state
  // they end in as the initial state, so these registers start from their
  // declared values only in that simulation.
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
  run_e      run_q;
  logic      run_core_valid;
  core_req_t run_core_req;
  ppn_t      run_core_ppn;
  logic      run_req_credit;
  logic      run_rsp_credit;
  logic      run_dat_valid;
  l2_dat_t   run_dat;

  logic      rst_n;
  logic      core_req_valid;
  core_req_t core_req;
  ppn_t      core_req_ppn;
  logic      l2_active;
  logic      l2_req_credit;
  logic      l2_rsp_valid;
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
  assign l2_rsp_valid   = in_run ? 1'b0 : l2_rsp_valid_i;
  assign l2_dat_valid   = in_run ? run_dat_valid : l2_dat_valid_i;
  assign l2_dat         = in_run ? run_dat : l2_dat_i;
  assign l2_snp_valid   = in_run ? 1'b0 : l2_snp_valid_i;
  assign l1_rsp_credit  = in_run ? run_rsp_credit : l1_rsp_credit_i;
  assign l1_dat_credit  = in_run ? 1'b0 : l1_dat_credit_i;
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
      .l2_rsp_i        (l2_rsp_i),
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

  // Two entries, so that two AMOs back to back can fill the queue
  defparam u_harness.u_top.u_pipe.RmwWriteDepth = WriteDepth;

  // ---------------------------------------------------------------------------
  // HOME DURING THE RUN
  // ---------------------------------------------------------------------------
  // Every request and response credit the rules allow, and CompData M for
  // the store's miss as soon as a data credit is held. The load's miss is
  // left open for the proof.
  mshr_idx_t answer_mshr;
  logic answer_any;

  assign run_req_credit = u_harness.links_active && u_harness.req_given_q < count_t'(HomeCredits);
  assign run_rsp_credit = u_harness.links_active && u_harness.rsp_given_q < count_t'(HomeCredits);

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
    if (u_harness.dat_held_q != '0 && run_q == RunWaitDirty) begin
      if (u_harness.beat_open_q) begin
        run_dat_valid = 1'b1;
        run_dat.txn   = u_harness.beat_txn_q;
        run_dat.grant = u_harness.beat_grant_q;
        run_dat.beat  = 1'b1;
      end else if (answer_any) begin
        run_dat_valid = 1'b1;
        run_dat.txn   = txn_id_t'(answer_mshr);
        run_dat.grant = MesiM;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CORE DURING THE RUN
  // ---------------------------------------------------------------------------
  // Thread 0 stores a whole word to word 0 of line A, and the run waits until
  // the store has drained into the line in M. Thread 1 then loads word 0 of
  // line B, in the same set, and the run ends once its ReadShared has left.
  logic line_a_dirty;
  logic taken;

  assign taken = core_req_valid && u_harness.core_req_ready_o;

  always_comb begin
    line_a_dirty = 1'b0;
    for (int unsigned way = 0; way < 2; way++) begin
      if (u_harness.u_top.u_pipe.u_state.state_q[0][way].mesi == MesiM) line_a_dirty = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      run_q <= RunStoreA;
    end else begin
      unique case (run_q)
        RunStoreA: if (taken) run_q <= RunWaitDirty;
        RunWaitDirty: if (line_a_dirty && u_harness.u_top.sb_empty[0]) run_q <= RunLoadB;
        RunLoadB: if (taken) run_q <= RunWaitRequest;
        RunWaitRequest: if (u_harness.pending_q != '0) run_q <= RunDone;
        default: ;
      endcase
    end
  end

  always_comb begin
    run_core_valid = rst_n && run_q inside {RunStoreA, RunLoadB};
    run_core_ppn = run_q == RunLoadB ? LineB : LineA;
    run_core_req = '0;
    run_core_req.thread = run_q == RunLoadB ? thread_id_t'(1) : thread_id_t'(0);
    run_core_req.op = run_q == RunLoadB ? OpLoad : OpStore;
    run_core_req.size = SizeDouble;
    run_core_req.mask = '1;
    run_core_req.data = 64'h0123_4567_89ab_cdef;
  end

  // ---------------------------------------------------------------------------
  // START STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    if (at_start) begin
      StartRunDone : assert (run_q == RunDone);
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // The same checks run as concurrent assertions in the side unit in every
  // simulation (RmwRoomKept, RmwNoPushFull, RmwMainWriteCounted).
  logic queue_full;
  logic queue_push;
  logic room_kept;
  logic main_counted;

  assign queue_full = u_harness.u_top.u_pipe.u_rmw.queue_full;
  assign queue_push = u_harness.u_top.u_pipe.u_rmw.main_write_valid_i ||
      u_harness.u_top.u_pipe.u_rmw.s2_push;
  assign room_kept = 32'(u_harness.u_top.u_pipe.u_rmw.write_held) <= WriteDepth;
  assign main_counted = !u_harness.u_top.u_pipe.u_rmw.main_write_valid_i ||
      u_harness.u_top.u_pipe.u_rmw.main_rmw_s2_i;

`ifndef MKL1_SIDE_PROPS
  `define MKL1_SIDE_PROPS 1'b1
`endif
`ifndef MKL1_SIDE_REACH
  `define MKL1_SIDE_REACH 1'b0
`endif
  localparam bit SideProps = `MKL1_SIDE_PROPS;
  localparam bit SideReach = `MKL1_SIDE_REACH;

  always_comb begin
    if (rst_n && SideProps) begin
      SideNoPushFull : assert (!(queue_full && queue_push));
      SideRoomKept : assert (room_kept);
      SideMainWriteCounted : assert (main_counted);
    end
  end

  // ---------------------------------------------------------------------------
  // REACH
  // ---------------------------------------------------------------------------
  logic taken_full;

  assign taken_full = 32'(u_harness.u_top.u_pipe.u_rmw.write_taken) == WriteDepth &&
      (u_harness.u_top.u_pipe.u_rmw.main_rmw_s1_i || u_harness.u_top.u_pipe.u_rmw.main_rmw_s2_i);

  always_comb begin
    if (!in_run && SideReach) begin
      SideQueueFull : cover (queue_full);
      SideTakenFullMainWrite : cover (taken_full);
    end
  end

endmodule
