// Formal harness that drives a fixed run to the start state of its scenario and leaves every input free afterwards.
module mkl1_formal_start
  import mkl1_pkg::*;
  import mkl1_formal_pkg::*;
#(
    parameter start_e      Start       = StartEviction,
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
  // SCENARIO
  // ---------------------------------------------------------------------------
  // The proof scripts simulate exactly StartCycle cycles, so a change here
  // needs the same change in their sim step.
  function automatic int unsigned start_cycle(start_e start);
    unique case (start)
      StartStream: return 52;
      StartSide: return 34;
      default: return 31;
    endcase
  endfunction

  function automatic int unsigned run_loads(start_e start);
    unique case (start)
      StartStream: return 4;
      StartSide: return 1;
      default: return 2;
    endcase
  endfunction

  localparam int unsigned StartCycle = start_cycle(Start);
  localparam int unsigned Loads = run_loads(Start);
  localparam int unsigned NumWays = 2;
  localparam int unsigned NumMshrs = 2;
  localparam int unsigned HomeCredits = 2;
  localparam int unsigned FullWriteDepth = 8;  // the pipeline's own default
  localparam int unsigned SideWriteDepth = 2;
  localparam int unsigned WriteDepth = (Start == StartSide) ? SideWriteDepth : FullWriteDepth;
  localparam ppn_t LineA = ppn_t'(1);
  localparam ppn_t LineB = ppn_t'(2);
  localparam ppn_t StreamPage = ppn_t'(1);
  localparam logic [ApbDataWidth-1:0] PrefetchOn = 32'h0000_0701;  // thread 0, distance 8

  typedef logic [CreditCntWidth:0] count_t;

  // ---------------------------------------------------------------------------
  // RUN CLOCK
  // ---------------------------------------------------------------------------
  // The proof scripts keep the state that the simulation of the run ends in
  // as the initial state, so these registers start from their declared values
  // only in that simulation. The run also drives the first cycle of the
  // proof, so that the simulation checks the harness rules in the state it
  // hands over.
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
  logic                           run_core_valid;
  core_req_t                      run_core_req;
  ppn_t                           run_core_ppn;
  logic                           run_req_credit;
  logic                           run_rsp_credit;
  logic                           run_dat_credit;
  logic                           run_rsp_valid;
  l2_rsp_t                        run_rsp;
  logic                           run_dat_valid;
  l2_dat_t                        run_dat;
  logic                           run_psel;
  logic                           run_penable;

  logic                           rst_n;
  logic                           core_req_valid;
  core_req_t                      core_req;
  ppn_t                           core_req_ppn;
  logic                           l2_active;
  logic                           l2_req_credit;
  logic                           l2_rsp_valid;
  l2_rsp_t                        l2_rsp;
  logic                           l2_dat_valid;
  l2_dat_t                        l2_dat;
  logic                           l2_snp_valid;
  logic                           l1_rsp_credit;
  logic                           l1_dat_credit;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic      [  ApbAddrWidth-1:0] paddr;
  logic      [  ApbDataWidth-1:0] pwdata;
  logic      [ApbDataWidth/8-1:0] pstrb;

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
      .HomeCredits(HomeCredits),
      .PrefetchAge(PrefetchAge)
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

  // Two entries in the side scenario, so that two AMOs back to back can fill
  // the queue
  defparam u_harness.u_top.u_pipe.RmwWriteDepth = WriteDepth;

  // ---------------------------------------------------------------------------
  // HOME DURING THE RUN
  // ---------------------------------------------------------------------------
  // Every request and response credit the rules allow, CompData for the
  // lowest pending MSHR as soon as a data credit is held (S for ReadShared, M
  // otherwise), and a WbAck as soon as a response credit is held. Only the
  // stream run returns credits on the L1-to-L2 data link, so that in the
  // eviction the proof decides when the dirty data may leave. The side run
  // answers only the store's miss and leaves the load's ReadShared open.
  run_e run_q;
  mshr_idx_t answer_mshr;
  logic answer_any;
  logic answer_on;

  assign run_req_credit = u_harness.links_active && u_harness.req_given_q < count_t'(HomeCredits);
  assign run_rsp_credit = u_harness.links_active && u_harness.rsp_given_q < count_t'(HomeCredits);
  assign run_dat_credit = Start == StartStream && u_harness.links_active &&
      u_harness.dat_given_q < count_t'(HomeCredits);
  assign answer_on = Start != StartSide || run_q == RunWaitDirty;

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
    if (u_harness.dat_held_q != '0 && answer_on) begin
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
  // CORE AND APB DURING THE RUN
  // ---------------------------------------------------------------------------
  // Eviction: thread 0 stores to word 0 of line A. Once A is dirty, thread 1
  // loads word 0 of line B, and once that fill is done and thread 1 is awake,
  // word 0 of line C, which evicts A from set 0.
  //
  // Stream: PREFETCH_CTRL turns thread 0's prefetcher on at distance 8.
  // Thread 0 then loads word 0 of lines 0 to 3 of one page, each once the
  // miss before has filled and woken it, which makes its stream confident at
  // the fourth. The run ends in the cycle after that, while the fourth load
  // still waits for its data.
  //
  // Side: thread 0 stores a whole word to word 0 of line A, and the run waits
  // until the store has drained into the line in M. Thread 1 then loads word
  // 0 of line B, in the same set, and the run ends once its ReadShared has
  // left.
  logic line_a_dirty;
  logic dirty_seen;
  logic stream_confident;
  logic last_load;
  logic taken;
  logic [1:0] load_q;
  logic [3:0] wait_q;

  assign taken = core_req_valid && u_harness.core_req_ready_o;
  assign last_load = int'(load_q) == Loads - 1;

  always_comb begin
    line_a_dirty = 1'b0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (u_harness.u_top.u_pipe.u_state.state_q[0][way].mesi == MesiM) line_a_dirty = 1'b1;
    end
    if (Start == StartSide) begin
      dirty_seen = line_a_dirty && u_harness.u_top.sb_empty[0];
    end else begin
      dirty_seen = u_harness.u_top.u_props.array_dirty;
    end
  end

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

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      run_q  <= Start == StartStream ? RunEnable : RunStore;
      load_q <= '0;
      wait_q <= '0;
    end else begin
      wait_q <= wait_q == '0 ? '0 : wait_q - 1'b1;
      unique case (run_q)
        RunEnable: if (run_penable) run_q <= RunLoad;
        RunStore: if (taken) run_q <= RunWaitDirty;
        RunWaitDirty: if (dirty_seen) run_q <= RunLoad;
        RunLoad:
        if (taken && !last_load) begin
          run_q  <= RunWaitFill;
          wait_q <= 4'd6;
        end else if (taken) begin
          unique case (Start)
            StartStream: run_q <= RunTrain;
            StartSide: run_q <= RunWaitRequest;
            default: run_q <= RunDone;
          endcase
        end
        RunWaitFill:
        if (wait_q == '0 && u_harness.pending_q == '0 && u_harness.acking_q == '0 &&
            u_harness.parked_q == '0) begin
          run_q  <= RunLoad;
          load_q <= load_q + 1'b1;
        end
        RunWaitRequest: if (u_harness.pending_q != '0) run_q <= RunDone;
        RunTrain: if (stream_confident) run_q <= RunDone;
        default: ;
      endcase
    end
  end

  assign run_psel    = run_q == RunEnable && age_q >= 8'd2;
  assign run_penable = run_q == RunEnable && age_q >= 8'd3;

  always_comb begin
    run_core_valid = rst_n && run_q inside {RunStore, RunLoad};
    run_core_req = '0;
    run_core_req.op = run_q == RunStore ? OpStore : OpLoad;
    run_core_req.size = SizeDouble;
    run_core_req.mask = '1;
    run_core_req.data = 64'h0123_4567_89ab_cdef;
    run_core_ppn = LineA;
    if (run_q == RunLoad && Start == StartStream) begin
      run_core_req.offset = page_offset_t'({load_q, LineOffsetWidth'(0)});
      run_core_ppn = StreamPage;
    end else if (run_q == RunLoad) begin
      run_core_req.thread = thread_id_t'(1);
      run_core_ppn = LineB + ppn_t'(load_q);
    end
  end

  // ---------------------------------------------------------------------------
  // START STATE
  // ---------------------------------------------------------------------------
  // Eviction: line A dirty, watched and still held, with the load of line C
  // taken. Stream: thread 0's prefetcher on and one of its streams confident.
  always_comb begin
    if (at_start) begin
      StartRunDone : assert (run_q == RunDone);
      if (Start == StartEviction) begin
        StartWatched :
        assert (u_harness.u_top.u_props.watch_q && u_harness.u_top.u_props.watch_line_q[0] == 1'b0);
        StartDirty : assert (u_harness.u_top.u_props.dirty_held);
      end
      if (Start == StartStream) begin
        StartEnabled : assert (u_harness.u_top.pf_enable[0]);
        StartConfident : assert (stream_confident);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // NARROWER INPUTS FOR COVERS
  // ---------------------------------------------------------------------------
  // A cover found with fewer free inputs is still a run of the full harness,
  // so the cover tasks may keep the core, the APB master or the snoop link
  // idle after the start to save time.
`ifdef MKL1_QUIET_AFTER_START
  always_comb begin
    if (!in_run) begin
`ifndef MKL1_CORE_AFTER_START
      assume (!core_req_valid_i);
`endif
      assume (!psel_i);
    end
  end
`endif

`ifdef MKL1_NO_SNOOP_AFTER_START
  always_comb begin
    if (!in_run) assume (!l2_snp_valid_i);
  end
`endif

  // ---------------------------------------------------------------------------
  // WRITE-HALF QUEUE
  // ---------------------------------------------------------------------------
  // The same checks run as concurrent assertions in the side unit in every
  // simulation (RmwRoomKept, RmwNoPushFull, RmwMainWriteCounted).
`ifndef MKL1_PROPS
  `define MKL1_PROPS 32'hffffffff
`endif
`ifndef MKL1_REACH
  `define MKL1_REACH 32'hffffffff
`endif
  localparam logic [31:0] Groups = `MKL1_PROPS;
  localparam logic [31:0] ReachCovers = `MKL1_REACH;

  logic queue_full;
  logic queue_push;
  logic room_kept;
  logic main_counted;
  logic taken_full;

  assign queue_full = u_harness.u_top.u_pipe.u_rmw.queue_full;
  assign queue_push = u_harness.u_top.u_pipe.u_rmw.main_write_valid_i ||
      u_harness.u_top.u_pipe.u_rmw.s2_push;
  assign room_kept = 32'(u_harness.u_top.u_pipe.u_rmw.write_held) <= WriteDepth;
  assign main_counted = !u_harness.u_top.u_pipe.u_rmw.main_write_valid_i ||
      u_harness.u_top.u_pipe.u_rmw.main_rmw_s2_i;
  assign taken_full = 32'(u_harness.u_top.u_pipe.u_rmw.write_taken) == WriteDepth &&
      (u_harness.u_top.u_pipe.u_rmw.main_rmw_s1_i || u_harness.u_top.u_pipe.u_rmw.main_rmw_s2_i);

  always_comb begin
    if (rst_n && Groups[25]) begin
      SideNoPushFull : assert (!(queue_full && queue_push));
      SideRoomKept : assert (room_kept);
      SideMainWriteCounted : assert (main_counted);
    end
  end

  // ---------------------------------------------------------------------------
  // REACH
  // ---------------------------------------------------------------------------
  logic watched_evicted, buffer_taken, filled, refilled, snooped;
  logic pf_pass, pf_dropped, pf_miss, pf_given_back;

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

  assign pf_pass = u_harness.u_top.u_pipe.s2_q.kind == MainPrefetch;
  assign pf_dropped = pf_pass && u_harness.u_top.u_pipe.pf_events_o.drop;
  assign pf_miss = u_harness.u_top.u_miss_queue.miss_valid_i &&
      u_harness.u_top.u_miss_queue.miss_i.hw;
  assign pf_given_back = u_harness.u_top.u_pipe.pf_giveback_valid_o;

  always_comb begin
    if (!in_run) begin
      if (ReachCovers[9]) EvictWatchedLine : cover (watched_evicted);
      if (ReachCovers[10]) EvictBufferTaken : cover (buffer_taken);
      if (ReachCovers[11]) EvictDataLeft : cover (u_harness.u_top.u_props.dirty_left);
      if (ReachCovers[12]) EvictSnoopAnswer : cover (snooped);
      if (ReachCovers[13]) EvictFill : cover (filled);
      if (ReachCovers[14]) EvictRefill : cover (refilled);
      if (ReachCovers[16]) PrefetchPass : cover (pf_pass);
      if (ReachCovers[17]) PrefetchDropped : cover (pf_dropped);
      if (ReachCovers[18]) PrefetchMiss : cover (pf_miss);
      if (ReachCovers[19]) PrefetchGivenBack : cover (pf_given_back);
      if (ReachCovers[20]) SideQueueFull : cover (queue_full);
      if (ReachCovers[21]) SideTakenFullMainWrite : cover (taken_full);
    end
  end

endmodule
