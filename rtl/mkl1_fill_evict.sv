// Fill line buffers, write-back buffers and the paths that feed them.
module mkl1_fill_evict
  import mkl1_pkg::*;
#(
    // Every unit takes the same count parameters, so some go unused here.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets    = DefSets,
    parameter int unsigned NumWays    = DefWays,
    parameter int unsigned NumMshrs   = DefMshrs,
    parameter int unsigned SbDepth    = DefSbDepth,
    parameter int unsigned MqDepth    = DefMqDepth,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NumWbb     = DefWbb
) (
    input logic clk_i,
    input logic rst_ni,

    // Response and data links from the L2
    input  logic                         rsp_in_valid_i,
    input  l2_rsp_t                      rsp_in_i,
    output logic    [CreditCntWidth-1:0] rsp_in_free_o,
    input  logic                         dat_in_valid_i,
    input  l2_dat_t                      dat_in_i,
    output logic    [CreditCntWidth-1:0] dat_in_free_o,

    // MSHRs
    input  mshr_info_t [  MaxMshrs-1:0] mshr_info_i,
    input  logic                        evict_req_valid_i,
    input  evict_req_t                  evict_req_i,
    input  logic                        evict_req_first_i,  // the victim is in the swept way
    input  logic                        sweep_hold_i,  // a way sweep may still queue lines
    output logic                        evict_req_ready_o,
    output logic                        evict_req_done_valid_o,
    output logic       [MshrIdxWidth:0] evict_req_done_tag_o,
    output logic                        dat_received_valid_o,
    output mshr_idx_t                   dat_received_mshr_o,
    output logic       [    MaxWbb-1:0] wbb_free_o,

    // Reconfiguration controller
    input  logic                        sweep_evict_req_valid_i,
    input  evict_req_t                  sweep_evict_req_i,
    output logic                        sweep_evict_req_ready_o,
    output logic                        sweep_evict_req_done_valid_o,
    output logic       [MshrIdxWidth:0] sweep_evict_req_done_tag_o,

    // Pipeline
    output logic         fill_valid_o,
    output fill_req_t    fill_o,
    output line_data_t   fill_data_o,
    output line_poison_t fill_poison_o,
    input  logic         fill_ready_i,
    input  logic         fill_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // set, way and grant are the pipeline's
    input  fill_done_t   fill_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         evict_valid_o,
    output evict_pass_t  evict_o,
    input  logic         evict_ready_i,
    input  logic         evict_done_valid_i,
    input  evict_done_t  evict_done_i,
    input  line_addr_t   wbb_match_line_i,
    output wbb_match_t   wbb_match_o,
    input  logic         line_removed_valid_i,
    input  line_ref_t    line_removed_i,
    output owed_read_t [MaxWbb-1:0] owed_o,  // buffers whose eviction read has not run
    output logic         clean_ack_valid_o,
    output line_ref_t    clean_ack_o,

    // Request and response senders
    output logic    wreq_valid_o,
    output l2_req_t wreq_o,
    input  logic    wreq_ready_i,
    output logic    ack_valid_o,
    output l1_rsp_t ack_o,
    input  logic    ack_ready_i,

    // Write-back data read port, shared by write data and snoop answers
    input  wbb_idx_t     wbb_read_idx_i,
    input  logic         wbb_read_beat_i,
    output line_addr_t   wbb_read_line_o,
    output beat_data_t   wbb_read_data_o,
    output beat_poison_t wbb_read_poison_o,
    input  logic         wdat_done_valid_i,
    input  wbb_idx_t     wdat_done_wbb_i,

    // Snoop answers from a write-back buffer
    input  wbb_idx_t   wbb_query_idx_i,
    input  line_addr_t wbb_query_line_i,
    output logic       wbb_can_give_o,
    input  logic       wbb_take_valid_i,
    input  logic       wbb_release_valid_i,
    input  wbb_idx_t   wbb_release_idx_i
);

  `include "mkl1_assert.svh"

  localparam int unsigned AckDepth = 4;
  localparam int unsigned RspDepth = L2RspCredits;
  localparam int unsigned InstallSources = FillBuffers + 1;

  typedef logic [FillBufIdxWidth-1:0] fill_buf_idx_t;
  typedef logic [MshrIdxWidth:0] evict_tag_t;

  typedef enum logic [1:0] {
    FbFree,
    FbCollect,
    FbReady,
    FbInstall
  } fb_state_e;

  typedef enum logic [2:0] {
    WbFree,
    WbWaitPass,
    WbReading,
    WbLoaded
  } wb_state_e;

  typedef struct packed {
    mshr_idx_t  mshr;
    line_addr_t line;
  } ack_entry_t;

  // ---------------------------------------------------------------------------
  // FILL BUFFERS
  // ---------------------------------------------------------------------------
  fb_state_e [FillBuffers-1:0] fb_state_d, fb_state_q;
  mshr_idx_t [FillBuffers-1:0] fb_mshr_q;
  mesi_e     [FillBuffers-1:0] fb_grant_q;
  logic [FillBuffers-1:0][BeatsPerLine-1:0] fb_beats_d, fb_beats_q;
  line_data_t   [FillBuffers-1:0] fb_data_q;
  line_poison_t [FillBuffers-1:0] fb_poison_q;

  logic beat_hit, beat_alloc;
  fill_buf_idx_t beat_buf;
  mshr_idx_t     beat_mshr;
  logic          beat_completes;
  logic          dat_received_q;
  mshr_idx_t     dat_received_mshr_q;

  assign beat_mshr = mshr_idx_t'(dat_in_i.txn[MshrIdxWidth-1:0]);

  // Find the buffer collecting this transaction, else a free one
  always_comb begin
    beat_hit   = 1'b0;
    beat_alloc = 1'b0;
    beat_buf   = '0;
    for (int b = FillBuffers - 1; b >= 0; b--) begin
      if (fb_state_q[b] == FbFree) begin
        beat_alloc = 1'b1;
        beat_buf   = fill_buf_idx_t'(b);
      end
    end
    for (int b = FillBuffers - 1; b >= 0; b--) begin
      if (fb_state_q[b] == FbCollect && fb_mshr_q[b] == beat_mshr) begin
        beat_hit = 1'b1;
        beat_buf = fill_buf_idx_t'(b);
      end
    end
  end

  always_comb begin
    beat_completes = 1'b0;
    if (dat_in_valid_i && (beat_hit || beat_alloc)) begin
      beat_completes = beat_hit ? &(fb_beats_q[beat_buf] | (BeatsPerLine'(1) << dat_in_i.beat))
                                : 1'b0;
    end
  end

  // Credits of the data link are counted in beats
  always_comb begin
    logic [CreditCntWidth-1:0] stored;
    stored = '0;
    for (int b = 0; b < FillBuffers; b++) begin
      unique case (fb_state_q[b])
        FbFree:    stored = stored;
        FbCollect: stored = stored + CreditCntWidth'($countones(fb_beats_q[b]));
        default:   stored = stored + CreditCntWidth'(BeatsPerLine);
      endcase
    end
    dat_in_free_o = CreditCntWidth'(L2DatCredits) - stored;
  end

  // ---------------------------------------------------------------------------
  // RESPONSE QUEUE
  // ---------------------------------------------------------------------------
  // Only Comp waits here, for its install. A WbAck acts on its buffer in the
  // cycle it arrives, which lets a write-back buffer turn round sooner.
  localparam int unsigned RspCountWidth = $clog2(RspDepth + 1);

  txn_id_t                      rq_head_txn;
  logic                         rq_empty;
  logic                         rq_full;
  logic     [RspCountWidth-1:0] rq_count;
  logic                         rq_push;
  logic                         rq_pop;
  logic                         rq_head_comp;
  logic                         wback_in;
  wbb_idx_t                     wback_wbb;

  assign rq_push       = rsp_in_valid_i && rsp_in_i.op == RspComp;
  assign rq_head_comp  = !rq_empty;
  assign wback_in      = rsp_in_valid_i && rsp_in_i.op == RspWbAck;
  assign wback_wbb     = wbb_idx_t'(rsp_in_i.txn[WbbIdxWidth-1:0]);
  assign rsp_in_free_o = CreditCntWidth'(RspDepth) - CreditCntWidth'(rq_count);

  mkl1_fifo #(
      .entry_t(txn_id_t),
      .Depth  (RspDepth)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (rq_push),
      .push_data_i (rsp_in_i.txn),
      .pop_i       (rq_pop),
      .head_o      (rq_head_txn),
      .empty_o     (rq_empty),
      .full_o      (rq_full),
      .count_o     (rq_count),
      .slot_valid_o(),
      .slot_o      ()
  );

  // ---------------------------------------------------------------------------
  // INSTALL REQUESTS
  // ---------------------------------------------------------------------------
  // One install is in the pipeline at a time, so fill_data_o can follow the
  // buffer in flight until its fill_done.
  logic [InstallSources-1:0] inst_cand;
  logic [InstallSources-1:0] inst_pick;
  logic [InstallSources-1:0] inst_sel_q, inst_sel;
  logic          [InstallSources-1:0] inst_prio_q;
  logic                               inst_presenting_q;
  logic                               install_busy_q;
  fill_buf_idx_t                      inflight_buf_q;
  logic                               inflight_data_q;
  logic                               install_ok;
  logic                               install_fire;
  fill_buf_idx_t                      sel_buf;
  logic                               sel_comp;
  mshr_idx_t                          sel_mshr;
  fill_buf_idx_t                      data_buf;
  logic                               ack_full;
  mesi_e                              presented_grant_q;
  logic                               presented_prefetched_q;

  always_comb begin
    for (int b = 0; b < FillBuffers; b++) inst_cand[b] = fb_state_q[b] == FbReady;
    inst_cand[FillBuffers] = rq_head_comp;
  end

  // Rotating priority: the source after the last one served goes first
  always_comb begin
    logic found;
    logic [1:0] idx;
    inst_pick = '0;
    found     = 1'b0;
    for (int step = 0; step < InstallSources; step++) begin
      for (int s = 0; s < InstallSources; s++) begin
        idx = 2'((s + step) % InstallSources);
        if (inst_prio_q[s] && inst_cand[idx] && !found) begin
          inst_pick[idx] = 1'b1;
          found          = 1'b1;
        end
      end
    end
  end

  assign inst_sel = inst_presenting_q ? inst_sel_q : inst_pick;
  assign install_ok = !install_busy_q && !ack_full;
  assign fill_valid_o = install_ok && (|inst_sel);
  assign install_fire = fill_valid_o && fill_ready_i;

  always_comb begin
    sel_comp = inst_sel[FillBuffers];
    sel_buf  = '0;
    for (int b = 0; b < FillBuffers; b++) begin
      if (inst_sel[b]) sel_buf = fill_buf_idx_t'(b);
    end
    sel_mshr = sel_comp ? mshr_idx_t'(rq_head_txn[MshrIdxWidth-1:0]) : fb_mshr_q[sel_buf];
  end

  always_comb begin
    fill_o.mshr       = sel_mshr;
    fill_o.buffer     = sel_buf;
    fill_o.with_data  = !sel_comp;
    fill_o.line       = mshr_info_i[sel_mshr].line;
    fill_o.way        = mshr_info_i[sel_mshr].way;
    fill_o.grant      = sel_comp ? MesiM : fb_grant_q[sel_buf];
    fill_o.prefetched = mshr_info_i[sel_mshr].hw_only;
    // E under a waiting store installs M, so its entry is owned at once. A
    // store that joins while the install waits for the pipeline changes
    // nothing, as the request must stay steady; its entry is owned in E.
    // The pipeline clears the prefetched mark of such a late join itself.
    if (inst_presenting_q) begin
      fill_o.grant = presented_grant_q;
      fill_o.prefetched = presented_prefetched_q;
    end else if (fill_o.grant == MesiE && mshr_info_i[sel_mshr].own) begin
      fill_o.grant = MesiM;
    end
  end

  assign data_buf      = install_busy_q ? inflight_buf_q : sel_buf;
  assign fill_data_o   = fb_data_q[data_buf];
  assign fill_poison_o = fb_poison_q[data_buf];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_sel_q             <= '0;
      inst_prio_q            <= InstallSources'(1);
      inst_presenting_q      <= 1'b0;
      install_busy_q         <= 1'b0;
      inflight_buf_q         <= '0;
      inflight_data_q        <= 1'b0;
      presented_grant_q      <= MesiI;
      presented_prefetched_q <= 1'b0;
    end else begin
      inst_presenting_q <= fill_valid_o && !fill_ready_i;
      if (fill_valid_o) inst_sel_q <= inst_sel;
      if (fill_valid_o) presented_grant_q <= fill_o.grant;
      if (fill_valid_o) presented_prefetched_q <= fill_o.prefetched;
      if (install_fire) begin
        inst_prio_q     <= {inst_sel[InstallSources-2:0], inst_sel[InstallSources-1]};
        install_busy_q  <= 1'b1;
        inflight_buf_q  <= sel_buf;
        inflight_data_q <= !sel_comp;
      end else if (fill_done_valid_i) begin
        install_busy_q <= 1'b0;
      end
    end
  end

  // Fill buffer state
  always_comb begin
    fb_state_d = fb_state_q;
    fb_beats_d = fb_beats_q;
    if (dat_in_valid_i && (beat_hit || beat_alloc)) begin
      fb_beats_d[beat_buf] = (beat_hit ? fb_beats_q[beat_buf] : '0)
                             | (BeatsPerLine'(1) << dat_in_i.beat);
      fb_state_d[beat_buf] = beat_completes ? FbReady : FbCollect;
    end
    if (install_fire && !sel_comp) fb_state_d[sel_buf] = FbInstall;
    if (fill_done_valid_i && inflight_data_q) begin
      fb_state_d[inflight_buf_q] = FbFree;
      fb_beats_d[inflight_buf_q] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_state_q          <= {FillBuffers{FbFree}};
      fb_beats_q          <= '0;
      fb_mshr_q           <= '0;
      fb_grant_q          <= {FillBuffers{MesiI}};
      dat_received_q      <= 1'b0;
      dat_received_mshr_q <= '0;
    end else begin
      fb_state_q     <= fb_state_d;
      fb_beats_q     <= fb_beats_d;
      dat_received_q <= beat_completes;
      if (beat_completes) dat_received_mshr_q <= beat_mshr;
      if (dat_in_valid_i && (beat_hit || beat_alloc)) begin
        fb_mshr_q[beat_buf]  <= beat_mshr;
        fb_grant_q[beat_buf] <= dat_in_i.grant;
      end
    end
  end

  // Line data needs no reset, its valid bits are in fb_beats_q
  always_ff @(posedge clk_i) begin
    if (dat_in_valid_i && (beat_hit || beat_alloc)) begin
      for (int h = 0; h < BeatsPerLine; h++) begin
        if (dat_in_i.beat == 1'(h)) begin
          fb_data_q[beat_buf][h*BeatWidth+:BeatWidth]         <= dat_in_i.data;
          fb_poison_q[beat_buf][h*WordsPerBeat+:WordsPerBeat] <= dat_in_i.poison;
        end
      end
    end
  end

  assign dat_received_valid_o = dat_received_q;
  assign dat_received_mshr_o  = dat_received_mshr_q;

  // ---------------------------------------------------------------------------
  // COMPACK QUEUE
  // ---------------------------------------------------------------------------
  ack_entry_t                          ack_head;
  logic       [$clog2(AckDepth+1)-1:0] ack_count;
  ack_entry_t                          ack_entry;
  logic                                ack_empty;
  logic                                ack_push;
  logic                                ack_pop;

  assign ack_push       = fill_done_valid_i;
  assign ack_entry.mshr = fill_done_i.mshr;
  assign ack_entry.line = fill_done_i.line;
  assign ack_valid_o    = !ack_empty;
  assign ack_pop        = ack_valid_o && ack_ready_i;

  mkl1_fifo #(
      .entry_t(ack_entry_t),
      .Depth  (AckDepth)
  ) u_ack_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (ack_push),
      .push_data_i (ack_entry),
      .pop_i       (ack_pop),
      .head_o      (ack_head),
      .empty_o     (ack_empty),
      .full_o      (ack_full),
      .count_o     (ack_count),
      .slot_valid_o(),
      .slot_o      ()
  );

  always_comb begin
    ack_o              = '0;
    ack_o.op           = L1RspCompAck;
    ack_o.line         = ack_head.line;
    ack_o.txn          = txn_id_t'(ack_head.mshr);
    ack_o.final_state  = MesiI;
    ack_o.data_follows = 1'b0;
    ack_o.dirty        = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // WRITE-BACK BUFFERS
  // ---------------------------------------------------------------------------
  wb_state_e [MaxWbb-1:0] wb_state_d, wb_state_q;
  logic         [MaxWbb-1:0] wb_keep_q;
  logic         [MaxWbb-1:0] wb_sweep_q;
  evict_tag_t   [MaxWbb-1:0] wb_tag_q;
  set_idx_t     [MaxWbb-1:0] wb_set_q;
  way_idx_t     [MaxWbb-1:0] wb_way_q;
  line_addr_t   [MaxWbb-1:0] wb_line_q;
  line_data_t   [MaxWbb-1:0] wb_data_q;
  line_poison_t [MaxWbb-1:0] wb_poison_q;
  logic [MaxWbb-1:0] wb_req_sent_d, wb_req_sent_q;  // WriteBack or WriteClean sent
  logic [MaxWbb-1:0] wb_dat_sent_d, wb_dat_sent_q;  // both data beats sent
  logic [MaxWbb-1:0] wb_acked_d, wb_acked_q;
  logic [MaxWbb-1:0] wb_given_d, wb_given_q;  // a snoop took the data
  logic [MaxWbb-1:0] wb_pinned_d, wb_pinned_q;  // snoop data still being sent
  logic [MaxWbb-1:0] wb_removed_d, wb_removed_q;  // kept line left its way
  logic [MaxWbb-1:0] wb_superseded_d, wb_superseded_q;  // a later clean read of the line follows
  logic     [MaxWbb-1:0] wb_freed;
  logic     [MaxWbb-1:0] wbb_free_q;
  logic     [MaxWbb-1:0] wb_ending;

  // Buffer grant
  logic                  free_found;
  wbb_idx_t              free_idx;
  logic                  sweep_turn_q;
  logic grant_victim, grant_sweep;
  /* verilator lint_off UNUSEDSIGNAL */  // the source is known from the port
  evict_req_t grant_req;
  /* verilator lint_on UNUSEDSIGNAL */

  // A WriteBack buffer is granted again in the cycle it ends, or already in the
  // cycle its WbAck arrives if its data is out and no snoop reads it. A snoop
  // cannot take it in that cycle, since the home then holds the data. The old
  // line still gets its free pulse. No miss can wait on the new line before
  // that pulse has passed, because the new line leaves the array three cycles
  // after the grant at the earliest.
  logic [MaxWbb-1:0] wb_ack_frees;
  logic [MaxWbb-1:0] wb_grantable;

  always_comb begin
    for (int w = 0; w < MaxWbb; w++) begin
      wb_ack_frees[w] = wback_in && wback_wbb == wbb_idx_t'(w) && wb_state_q[w] == WbLoaded
                        && !wb_keep_q[w] && wb_dat_sent_q[w] && !wb_pinned_q[w];
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int w = MaxWbb - 1; w >= 0; w--) begin
      wb_grantable[w] = w < NumWbb && (wb_state_q[w] == WbFree || (wb_ending[w] && !wb_keep_q[w])
                                       || wb_ack_frees[w]);
      if (wb_grantable[w]) begin
        free_found = 1'b1;
        free_idx   = wbb_idx_t'(w);
      end
    end
  end

  // A way sweep's line goes ahead of a victim for every buffer. The disable
  // then ends after the sweep's own write-backs, and the victims of the lines
  // that the threads refetch meanwhile wait for it. A victim in the swept way
  // goes ahead of the sweep instead, since the disable cannot end before that
  // line has left. Other sources take turns.
  // While the sweep may still queue lines, other victims wait.
  logic victim_first;
  logic victim_held;
  logic sweep_first;
  assign victim_first = evict_req_valid_i && evict_req_first_i;
  assign victim_held = sweep_hold_i && !evict_req_first_i;
  assign sweep_first = sweep_evict_req_valid_i && !victim_first
                       && (sweep_turn_q || sweep_evict_req_i.src == EvictSweep);
  assign evict_req_ready_o = free_found && !sweep_first && !victim_held;
  assign sweep_evict_req_ready_o = free_found
                                   && !(evict_req_valid_i && !sweep_first && !victim_held);
  assign grant_victim = evict_req_valid_i && evict_req_ready_o;
  assign grant_sweep = sweep_evict_req_valid_i && sweep_evict_req_ready_o;
  assign grant_req = grant_sweep ? sweep_evict_req_i : evict_req_i;

  // Eviction read pass, held steady until the pipeline takes it
  logic     ev_cand_found;
  wbb_idx_t ev_cand;
  logic     ev_presenting_q;
  wbb_idx_t ev_sel_q, ev_sel;
  logic ev_fire;

  always_comb begin
    ev_cand_found = 1'b0;
    ev_cand       = '0;
    for (int w = MaxWbb - 1; w >= 0; w--) begin
      if (wb_state_q[w] == WbWaitPass) begin
        ev_cand_found = 1'b1;
        ev_cand       = wbb_idx_t'(w);
      end
    end
  end

  assign ev_sel = ev_presenting_q ? ev_sel_q : ev_cand;
  assign evict_valid_o = ev_presenting_q || ev_cand_found;
  assign ev_fire = evict_valid_o && evict_ready_i;

  always_comb begin
    evict_o.wbb   = ev_sel;
    evict_o.set   = wb_set_q[ev_sel];
    evict_o.way   = wb_way_q[ev_sel];
    evict_o.line  = wb_line_q[ev_sel];
    evict_o.maint = wb_sweep_q[ev_sel];
    evict_o.keep  = wb_keep_q[ev_sel];
  end

  always_comb begin
    for (int w = 0; w < MaxWbb; w++) begin
      owed_o[w].valid = wb_state_q[w] inside {WbWaitPass, WbReading};
      owed_o[w].set   = wb_set_q[w];
      owed_o[w].way   = wb_way_q[w];
    end
  end

  // A later clean read of the line sets its clean-pending mark anew, so the
  // WbAck of an earlier WriteClean must not clean it: a store between the two
  // copies is only in the later one. Reads finish in pipeline order, so a
  // buffer loaded before this read holds the older copy. Set and way suffice,
  // because another line in that way has already marked the older buffer
  // removed. An acknowledgement in the cycle of the later read is dropped by
  // the line-state flops. The newest copy is also sent last, so the home
  // never writes an older copy over it.
  logic [MaxWbb-1:0][MaxWbb-1:0] wb_same_slot;
  logic                          clean_read_done;

  always_comb begin
    for (int w = 0; w < MaxWbb; w++) begin
      for (int v = 0; v < MaxWbb; v++) begin
        wb_same_slot[w][v] = w != v && wb_keep_q[w] && wb_state_q[w] == WbLoaded
                             && wb_set_q[w] == wb_set_q[v] && wb_way_q[w] == wb_way_q[v];
      end
    end
  end

  assign clean_read_done = evict_done_valid_i && evict_done_i.dirty && wb_keep_q[evict_done_i.wbb];

  logic [MaxWbb-1:0] wb_send_waits;

  always_comb begin
    for (int w = 0; w < MaxWbb; w++) begin
      wb_send_waits[w] = 1'b0;
      for (int v = 0; v < MaxWbb; v++) begin
        if (wb_same_slot[v][w] && !wb_req_sent_q[v] && wb_keep_q[w] && !wb_superseded_q[w]) begin
          wb_send_waits[w] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    wb_superseded_d = wb_superseded_q;
    for (int w = 0; w < MaxWbb; w++) begin
      if (clean_read_done && wb_same_slot[w][evict_done_i.wbb]) wb_superseded_d[w] = 1'b1;
      if ((grant_victim || grant_sweep) && free_idx == wbb_idx_t'(w)) wb_superseded_d[w] = 1'b0;
    end
  end

  // Request send. A buffer whose eviction read ends this cycle sends its
  // request at once, so the request leaves the link register as the data
  // lands, and the data link reads the buffer from the next cycle on.
  logic     loaded_found;
  wbb_idx_t loaded_idx;
  logic     read_ends_dirty;
  wbb_idx_t wreq_idx;

  always_comb begin
    loaded_found = 1'b0;
    loaded_idx   = '0;
    for (int w = MaxWbb - 1; w >= 0; w--) begin
      if (wb_state_q[w] == WbLoaded && !wb_req_sent_q[w] && !wb_send_waits[w]) begin
        loaded_found = 1'b1;
        loaded_idx   = wbb_idx_t'(w);
      end
    end
  end

  assign read_ends_dirty = evict_done_valid_i && evict_done_i.dirty;
  assign wreq_idx = loaded_found ? loaded_idx : evict_done_i.wbb;
  assign wreq_valid_o = loaded_found || read_ends_dirty;

  always_comb begin
    wreq_o      = '0;
    wreq_o.op   = wb_keep_q[wreq_idx] ? ReqWriteClean : ReqWriteBack;
    wreq_o.line = wb_line_q[wreq_idx];
    wreq_o.txn  = txn_id_t'({1'b1, (TxnIdWidth - 1)'(wreq_idx)});
  end

  // A kept line that leaves its way or loses M gets no acknowledgement
  always_comb begin
    wb_removed_d = wb_removed_q;
    for (int w = 0; w < MaxWbb; w++) begin
      if ((grant_victim || grant_sweep) && free_idx == wbb_idx_t'(w)) wb_removed_d[w] = 1'b0;
      if (line_removed_valid_i && wb_state_q[w] != WbFree && wb_keep_q[w]
          && wb_line_q[w] == line_removed_i.line && wb_set_q[w] == line_removed_i.set
          && wb_way_q[w] == line_removed_i.way) begin
        wb_removed_d[w] = 1'b1;
      end
    end
  end

  // WriteClean acknowledgement: the line-state flops make the line E if it
  // is still M with its clean-pending mark. It is sent in the cycle the buffer
  // ends, one a cycle, so a removal of the line in the same cycle is seen.
  logic     [MaxWbb-1:0] wb_wants_ack;
  logic                  ca_found;
  wbb_idx_t              ca_idx;

  always_comb begin
    for (int w = 0; w < MaxWbb; w++) begin
      wb_ending[w] = wb_state_q[w] == WbLoaded && wb_acked_q[w] && wb_dat_sent_q[w]
                     && !wb_pinned_q[w];
    end
  end

  always_comb begin
    for (int w = 0; w < MaxWbb; w++) begin
      wb_wants_ack[w] = wb_ending[w] && wb_keep_q[w] && !wb_removed_d[w] && !wb_superseded_q[w];
    end
    ca_found = 1'b0;
    ca_idx   = '0;
    for (int w = MaxWbb - 1; w >= 0; w--) begin
      if (wb_wants_ack[w]) begin
        ca_found = 1'b1;
        ca_idx   = wbb_idx_t'(w);
      end
    end
  end

  assign clean_ack_valid_o = ca_found;

  always_comb begin
    clean_ack_o.line = wb_line_q[ca_idx];
    clean_ack_o.set  = wb_set_q[ca_idx];
    clean_ack_o.way  = wb_way_q[ca_idx];
  end

  // Snoop answers
  // A buffer that ends this cycle has its WbAck, so the home holds the data
  // and the snoop is answered without it.
  assign wbb_can_give_o = wb_state_q[wbb_query_idx_i] == WbLoaded
                          && !wb_keep_q[wbb_query_idx_i]
                          && !wb_given_q[wbb_query_idx_i]
                          && !wb_ending[wbb_query_idx_i]
                          && !wb_ack_frees[wbb_query_idx_i]
                          && wb_line_q[wbb_query_idx_i] == wbb_query_line_i;

  // Buffer state
  always_comb begin
    wb_state_d    = wb_state_q;
    wb_req_sent_d = wb_req_sent_q;
    wb_dat_sent_d = wb_dat_sent_q;
    wb_acked_d    = wb_acked_q;
    wb_given_d    = wb_given_q;
    wb_pinned_d   = wb_pinned_q;
    wb_freed      = '0;

    if (ev_fire) wb_state_d[ev_sel] = WbReading;

    // A line that was no longer dirty at its read needs no write-back
    if (evict_done_valid_i) begin
      if (evict_done_i.dirty) begin
        wb_state_d[evict_done_i.wbb] = WbLoaded;
      end else begin
        wb_state_d[evict_done_i.wbb] = WbFree;
        wb_freed[evict_done_i.wbb]   = 1'b1;
      end
    end

    if (wreq_valid_o && wreq_ready_i) wb_req_sent_d[wreq_idx] = 1'b1;
    if (wdat_done_valid_i) wb_dat_sent_d[wdat_done_wbb_i] = 1'b1;
    if (wback_in) wb_acked_d[wback_wbb] = 1'b1;

    if (wbb_take_valid_i) begin
      wb_given_d[wbb_query_idx_i]  = 1'b1;
      wb_pinned_d[wbb_query_idx_i] = 1'b1;
    end
    if (wbb_release_valid_i) wb_pinned_d[wbb_release_idx_i] = 1'b0;


    // A buffer ends once acknowledged, its data is out and no snoop still
    // reads it, and a WriteBack buffer already as its WbAck arrives. Only one
    // WriteClean a cycle ends, through the acknowledgement.
    for (int w = 0; w < MaxWbb; w++) begin
      if ((wb_ending[w] && (!wb_wants_ack[w] || ca_idx == wbb_idx_t'(w))) || wb_ack_frees[w]) begin
        wb_state_d[w] = WbFree;
        wb_freed[w]   = 1'b1;
      end
    end

    // An ending buffer may be granted in the same cycle, so the grant comes last
    if (grant_victim || grant_sweep) begin
      wb_state_d[free_idx]    = WbWaitPass;
      wb_req_sent_d[free_idx] = 1'b0;
      wb_dat_sent_d[free_idx] = 1'b0;
      wb_acked_d[free_idx]    = 1'b0;
      wb_given_d[free_idx]    = 1'b0;
      wb_pinned_d[free_idx]   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_state_q      <= {MaxWbb{WbFree}};
      wb_req_sent_q   <= '0;
      wb_dat_sent_q   <= '0;
      wb_acked_q      <= '0;
      wb_given_q      <= '0;
      wb_pinned_q     <= '0;
      wb_removed_q    <= '0;
      wb_superseded_q <= '0;
      wb_keep_q       <= '0;
      wb_sweep_q      <= '0;
      wb_tag_q        <= '0;
      wb_set_q        <= '0;
      wb_way_q        <= '0;
      wb_line_q       <= '0;
      wbb_free_q      <= '0;
      sweep_turn_q    <= 1'b0;
      ev_presenting_q <= 1'b0;
      ev_sel_q        <= '0;
    end else begin
      wb_state_q      <= wb_state_d;
      wb_req_sent_q   <= wb_req_sent_d;
      wb_dat_sent_q   <= wb_dat_sent_d;
      wb_acked_q      <= wb_acked_d;
      wb_given_q      <= wb_given_d;
      wb_pinned_q     <= wb_pinned_d;
      wb_removed_q    <= wb_removed_d;
      wb_superseded_q <= wb_superseded_d;
      wbb_free_q      <= wb_freed;
      ev_presenting_q <= evict_valid_o && !evict_ready_i;
      ev_sel_q        <= ev_sel;
      if (grant_victim || grant_sweep) begin
        sweep_turn_q         <= grant_victim;
        wb_keep_q[free_idx]  <= grant_req.keep;
        wb_sweep_q[free_idx] <= grant_sweep;
        wb_tag_q[free_idx]   <= grant_req.tag;
        wb_set_q[free_idx]   <= grant_req.set;
        wb_way_q[free_idx]   <= grant_req.way;
        wb_line_q[free_idx]  <= grant_req.line;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict_done_valid_i && evict_done_i.dirty) begin
      wb_data_q[evict_done_i.wbb]   <= evict_done_i.data;
      wb_poison_q[evict_done_i.wbb] <= evict_done_i.poison;
    end
  end

  assign wbb_free_o = wbb_free_q;

  // Eviction done, to the port that asked
  logic       ev_done_q;
  logic       ev_done_sweep_q;
  evict_tag_t ev_done_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_done_q       <= 1'b0;
      ev_done_sweep_q <= 1'b0;
      ev_done_tag_q   <= '0;
    end else begin
      ev_done_q <= evict_done_valid_i;
      if (evict_done_valid_i) begin
        ev_done_sweep_q <= wb_sweep_q[evict_done_i.wbb];
        ev_done_tag_q   <= wb_tag_q[evict_done_i.wbb];
      end
    end
  end

  assign evict_req_done_valid_o       = ev_done_q && !ev_done_sweep_q;
  assign evict_req_done_tag_o         = ev_done_tag_q;
  assign sweep_evict_req_done_valid_o = ev_done_q && ev_done_sweep_q;
  assign sweep_evict_req_done_tag_o   = ev_done_tag_q;

  // S1 match. A line evicted while its WriteClean waits for WbAck is in two
  // buffers, and the WriteBack one is reported: it holds the newer data and
  // answers snoops.
  always_comb begin
    wbb_match_o = '0;
    for (int w = MaxWbb - 1; w >= 0; w--) begin
      if (wb_state_q[w] != WbFree && wb_line_q[w] == wbb_match_line_i
          && !(wbb_match_o.hit && wbb_match_o.state == WbbWbA && wb_keep_q[w])) begin
        wbb_match_o.hit   = 1'b1;
        wbb_match_o.wbb   = wbb_idx_t'(w);
        wbb_match_o.state = wb_keep_q[w] ? WbbWcA : WbbWbA;
      end
    end
  end

  // Data read port
  assign wbb_read_line_o = wb_line_q[wbb_read_idx_i];
  assign wbb_read_data_o = wbb_read_beat_i ? wb_data_q[wbb_read_idx_i][BeatWidth+:BeatWidth]
                                           : wb_data_q[wbb_read_idx_i][0+:BeatWidth];
  assign wbb_read_poison_o = wbb_read_beat_i
      ? wb_poison_q[wbb_read_idx_i][WordsPerBeat+:WordsPerBeat]
      : wb_poison_q[wbb_read_idx_i][0+:WordsPerBeat];

  // A Comp leaves the queue when its install is taken
  assign rq_pop = install_fire && sel_comp;

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic [MaxWbb-1:0] wb_busy;

  always_comb begin
    for (int w = 0; w < MaxWbb; w++) wb_busy[w] = wb_state_q[w] != WbFree;
  end

  `MKL1_ASSERT(BeatHasBuffer, dat_in_valid_i |-> beat_hit || beat_alloc)
  `MKL1_ASSERT(BeatToMshr, dat_in_valid_i |-> !dat_in_i.txn[TxnWbbBit] && 32'(beat_mshr) < NumMshrs)
  `MKL1_ASSERT(BeatNotTwice, dat_in_valid_i && beat_hit |-> !fb_beats_q[beat_buf][dat_in_i.beat])
  `MKL1_ASSERT(BeatGrantValid, dat_in_valid_i |-> dat_in_i.grant != MesiI)
  `MKL1_ASSERT(RspQueueNoOverflow, rq_push |-> !rq_full)
  `MKL1_ASSERT(CompToMshr, rq_head_comp |-> !rq_head_txn[TxnWbbBit])
  `MKL1_ASSERT(
      WbAckToBuffer,
      wback_in |-> rsp_in_i.txn[TxnWbbBit] && wb_state_q[wback_wbb] == WbLoaded && wb_req_sent_q[wback_wbb] && !wb_acked_q[wback_wbb])
  `MKL1_ASSERT(FillDoneExpected, fill_done_valid_i |-> install_busy_q)
  `MKL1_ASSERT(FillHeldSteady, fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(fill_o))
  `MKL1_ASSERT(EvictHeldSteady, evict_valid_o && !evict_ready_i |=> evict_valid_o && $stable
                                (evict_o))
  `MKL1_ASSERT(EvictDoneExpected, evict_done_valid_i |-> wb_state_q[evict_done_i.wbb] == WbReading)
  `MKL1_ASSERT(
      EvictDoneLine,
      evict_done_valid_i && evict_done_i.dirty |-> evict_done_i.line == wb_line_q[evict_done_i.wbb])
  `MKL1_ASSERT(TakeFromLoaded, wbb_take_valid_i |-> wbb_can_give_o)
  `MKL1_ASSERT(PinnedNotFree, (wb_pinned_q & ~wb_busy) == '0)
  `MKL1_ASSERT(ReleasePinned, wbb_release_valid_i |-> wb_pinned_q[wbb_release_idx_i])
  `MKL1_ASSERT(
      WriteDataAfterRequest,
      wdat_done_valid_i |-> wb_req_sent_q[wdat_done_wbb_i] && !wb_dat_sent_q[wdat_done_wbb_i])
  `MKL1_ASSERT(
      FillDoneMatches,
      fill_done_valid_i |-> fill_done_i.with_data == inflight_data_q && (!inflight_data_q || fill_done_i.buffer == inflight_buf_q))
  `MKL1_ASSERT(AckQueueNoOverflow, ack_push |-> 32'(ack_count) < AckDepth || ack_pop)
  `MKL1_ASSERT(
      GrantEndsWriteBack,
      (grant_victim || grant_sweep) && wb_state_q[free_idx] != WbFree |-> (wb_ending[free_idx] || wb_ack_frees[free_idx]) && !wb_keep_q[free_idx])
  `MKL1_ASSERT(RequestWithData, wreq_valid_o && !loaded_found |-> wb_state_q[wreq_idx] == WbReading)
  `MKL1_ASSERT_ONEHOT0(InstallOneSource, inst_sel)
  `MKL1_ASSERT(SweptVictimFirst, victim_first && free_found |-> grant_victim && !grant_sweep)
  `MKL1_ASSERT(HeldVictimWaits, victim_held |-> !grant_victim)

  // At most one loaded WriteClean of a line may still clean it
  logic [MaxWbb-1:0] wb_current_twice;

  always_comb begin
    for (int w = 0; w < MaxWbb; w++) begin
      wb_current_twice[w] = 1'b0;
      for (int v = 0; v < MaxWbb; v++) begin
        if (wb_same_slot[w][v] && wb_keep_q[v] && wb_state_q[v] == WbLoaded
            && !wb_superseded_q[w] && !wb_superseded_q[v]) begin
          wb_current_twice[w] = 1'b1;
        end
      end
    end
  end

  `MKL1_ASSERT(CleanCopyCurrentOnce, wb_current_twice == '0)

endmodule
