// Coherence controller: L2 links, snoop table and the fill and eviction path.
module mkl1_coherence
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets    = DefSets,
    parameter int unsigned NumWays    = DefWays,
    parameter int unsigned NumMshrs   = DefMshrs,
    parameter int unsigned SbDepth    = DefSbDepth,
    parameter int unsigned MqDepth    = DefMqDepth,
    parameter int unsigned NumWbb     = DefWbb
) (
    input logic clk_i,
    input logic rst_ni,

    // L2 links
    output logic    l1_active_o,
    input  logic    l2_active_i,
    output logic    l2_req_valid_o,
    output l2_req_t l2_req_o,
    input  logic    l2_req_credit_i,
    input  logic    l2_rsp_valid_i,
    input  l2_rsp_t l2_rsp_i,
    output logic    l2_rsp_credit_o,
    input  logic    l2_dat_valid_i,
    input  l2_dat_t l2_dat_i,
    output logic    l2_dat_credit_o,
    input  logic    l2_snp_valid_i,
    input  l2_snp_t l2_snp_i,
    output logic    l2_snp_credit_o,
    output logic    l1_rsp_valid_o,
    output l1_rsp_t l1_rsp_o,
    input  logic    l1_rsp_credit_i,
    output logic    l1_dat_valid_o,
    output l1_dat_t l1_dat_o,
    input  logic    l1_dat_credit_i,
    output logic    links_active_o,

    // Pipeline
    output logic         snp_lookup_valid_o,
    output snp_req_t     snp_lookup_o,
    input  logic         snp_lookup_ready_i,
    output logic         snp_data_valid_o,
    output snp_req_t     snp_data_o,
    input  logic         snp_data_ready_i,
    input  logic         snp_result_valid_i,
    input  snp_result_t  snp_result_i,
    input  line_data_t   snp_line_data_i,
    input  line_poison_t snp_line_poison_i,
    output logic         fill_valid_o,
    output fill_req_t    fill_o,
    output line_data_t   fill_data_o,
    output line_poison_t fill_poison_o,
    input  logic         fill_ready_i,
    input  logic         fill_done_valid_i,
    input  fill_done_t   fill_done_i,
    output logic         evict_valid_o,
    output evict_pass_t  evict_o,
    input  logic         evict_ready_i,
    input  logic         evict_done_valid_i,
    input  evict_done_t  evict_done_i,
    input  line_addr_t   wbb_match_line_i,
    output wbb_match_t   wbb_match_o,
    input  logic         line_removed_valid_i,
    input  line_ref_t    line_removed_i,
    output owed_read_t [MaxWbb-1:0] owed_o,
    output logic         clean_ack_valid_o,
    output line_ref_t    clean_ack_o,

    // MSHRs
    input  mshr_info_t [  MaxMshrs-1:0] mshr_info_i,
    input  logic                        req_valid_i,
    input  l2_send_t                    req_i,
    output logic                        req_ready_o,
    input  logic                        evict_req_valid_i,
    input  evict_req_t                  evict_req_i,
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

    // Thread control
    input  hold_entry_t [ HoldEntries-1:0] hold_i,
    output logic        [SnoopEntries-1:0] snp_wait_valid_o,
    output line_addr_t  [SnoopEntries-1:0] snp_wait_line_o,
    output logic        [SnoopEntries-1:0] snp_wait_held_o
);

  `include "mkl1_assert.svh"

  typedef logic [SnoopIdxWidth-1:0] snp_idx_t;

  // ---------------------------------------------------------------------------
  // LINKS
  // ---------------------------------------------------------------------------
  logic link_up;
  logic req_send_valid, req_send_ready;
  l2_req_t req_send;
  logic rsp_send_valid, rsp_send_ready;
  l1_rsp_t rsp_send;
  logic dat_send_valid, dat_send_ready;
  l1_dat_t dat_send;
  logic rsp_in_valid, dat_in_valid, snp_in_valid;
  l2_rsp_t rsp_in;
  l2_dat_t dat_in;
  l2_snp_t snp_in;
  logic [CreditCntWidth-1:0] rsp_in_free, dat_in_free, snp_in_free;

  mkl1_coh_links u_links (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .link_up_o       (link_up),
      .req_send_valid_i(req_send_valid),
      .req_send_i      (req_send),
      .req_send_ready_o(req_send_ready),
      .rsp_send_valid_i(rsp_send_valid),
      .rsp_send_i      (rsp_send),
      .rsp_send_ready_o(rsp_send_ready),
      .dat_send_valid_i(dat_send_valid),
      .dat_send_i      (dat_send),
      .dat_send_ready_o(dat_send_ready),
      .rsp_in_valid_o  (rsp_in_valid),
      .rsp_in_o        (rsp_in),
      .rsp_in_free_i   (rsp_in_free),
      .dat_in_valid_o  (dat_in_valid),
      .dat_in_o        (dat_in),
      .dat_in_free_i   (dat_in_free),
      .snp_in_valid_o  (snp_in_valid),
      .snp_in_o        (snp_in),
      .snp_in_free_i   (snp_in_free)
  );

  assign links_active_o = link_up;

  // ---------------------------------------------------------------------------
  // SNOOP TABLE
  // ---------------------------------------------------------------------------
  wbb_idx_t   wbb_query_idx;
  line_addr_t wbb_query_line;
  logic       wbb_can_give;
  logic       wbb_take_valid;
  logic       wbb_release_valid;
  wbb_idx_t   wbb_release_idx;
  logic srsp_valid, srsp_ready;
  l1_rsp_t      srsp;
  snp_idx_t     sdat_entry;
  logic         sdat_beat;
  logic         sdat_from_wbb;
  wbb_idx_t     sdat_wbb;
  line_addr_t   sdat_line;
  beat_data_t   sdat_data;
  beat_poison_t sdat_poison;
  logic         sdat_done_valid;

  mkl1_snoop_table u_snoop_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .snp_in_valid_i     (snp_in_valid),
      .snp_in_i           (snp_in),
      .snp_in_free_o      (snp_in_free),
      .snp_lookup_valid_o (snp_lookup_valid_o),
      .snp_lookup_o       (snp_lookup_o),
      .snp_lookup_ready_i (snp_lookup_ready_i),
      .snp_data_valid_o   (snp_data_valid_o),
      .snp_data_o         (snp_data_o),
      .snp_data_ready_i   (snp_data_ready_i),
      .snp_result_valid_i (snp_result_valid_i),
      .snp_result_i       (snp_result_i),
      .snp_line_data_i    (snp_line_data_i),
      .snp_line_poison_i  (snp_line_poison_i),
      .fill_done_valid_i  (fill_done_valid_i),
      .fill_done_i        (fill_done_i),
      .hold_i             (hold_i),
      .snp_wait_valid_o   (snp_wait_valid_o),
      .snp_wait_line_o    (snp_wait_line_o),
      .snp_wait_held_o    (snp_wait_held_o),
      .wbb_query_idx_o    (wbb_query_idx),
      .wbb_query_line_o   (wbb_query_line),
      .wbb_can_give_i     (wbb_can_give),
      .wbb_take_valid_o   (wbb_take_valid),
      .wbb_release_valid_o(wbb_release_valid),
      .wbb_release_idx_o  (wbb_release_idx),
      .srsp_valid_o       (srsp_valid),
      .srsp_o             (srsp),
      .srsp_ready_i       (srsp_ready),
      .sdat_entry_i       (sdat_entry),
      .sdat_beat_i        (sdat_beat),
      .sdat_from_wbb_o    (sdat_from_wbb),
      .sdat_wbb_o         (sdat_wbb),
      .sdat_line_o        (sdat_line),
      .sdat_data_o        (sdat_data),
      .sdat_poison_o      (sdat_poison),
      .sdat_done_valid_i  (sdat_done_valid)
  );

  // ---------------------------------------------------------------------------
  // FILL AND EVICTION PATH
  // ---------------------------------------------------------------------------
  logic wreq_valid, wreq_ready;
  l2_req_t wreq;
  logic ack_valid, ack_ready;
  l1_rsp_t      ack;
  wbb_idx_t     wbb_read_idx;
  logic         wbb_read_beat;
  line_addr_t   wbb_read_line;
  beat_data_t   wbb_read_data;
  beat_poison_t wbb_read_poison;
  logic         wdat_done_valid;
  wbb_idx_t     wdat_done_wbb;

  mkl1_fill_evict #(
      .NumThreads(NumThreads),
      .NumSets   (NumSets),
      .NumWays   (NumWays),
      .NumMshrs  (NumMshrs),
      .SbDepth   (SbDepth),
      .MqDepth   (MqDepth),
      .NumWbb    (NumWbb)
  ) u_fill_evict (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .rsp_in_valid_i              (rsp_in_valid),
      .rsp_in_i                    (rsp_in),
      .rsp_in_free_o               (rsp_in_free),
      .dat_in_valid_i              (dat_in_valid),
      .dat_in_i                    (dat_in),
      .dat_in_free_o               (dat_in_free),
      .mshr_info_i                 (mshr_info_i),
      .evict_req_valid_i           (evict_req_valid_i),
      .evict_req_i                 (evict_req_i),
      .evict_req_ready_o           (evict_req_ready_o),
      .evict_req_done_valid_o      (evict_req_done_valid_o),
      .evict_req_done_tag_o        (evict_req_done_tag_o),
      .dat_received_valid_o        (dat_received_valid_o),
      .dat_received_mshr_o         (dat_received_mshr_o),
      .wbb_free_o                  (wbb_free_o),
      .sweep_evict_req_valid_i     (sweep_evict_req_valid_i),
      .sweep_evict_req_i           (sweep_evict_req_i),
      .sweep_evict_req_ready_o     (sweep_evict_req_ready_o),
      .sweep_evict_req_done_valid_o(sweep_evict_req_done_valid_o),
      .sweep_evict_req_done_tag_o  (sweep_evict_req_done_tag_o),
      .fill_valid_o                (fill_valid_o),
      .fill_o                      (fill_o),
      .fill_data_o                 (fill_data_o),
      .fill_poison_o               (fill_poison_o),
      .fill_ready_i                (fill_ready_i),
      .fill_done_valid_i           (fill_done_valid_i),
      .fill_done_i                 (fill_done_i),
      .evict_valid_o               (evict_valid_o),
      .evict_o                     (evict_o),
      .evict_ready_i               (evict_ready_i),
      .evict_done_valid_i          (evict_done_valid_i),
      .evict_done_i                (evict_done_i),
      .wbb_match_line_i            (wbb_match_line_i),
      .wbb_match_o                 (wbb_match_o),
      .line_removed_valid_i        (line_removed_valid_i),
      .line_removed_i              (line_removed_i),
      .owed_o                      (owed_o),
      .clean_ack_valid_o           (clean_ack_valid_o),
      .clean_ack_o                 (clean_ack_o),
      .wreq_valid_o                (wreq_valid),
      .wreq_o                      (wreq),
      .wreq_ready_i                (wreq_ready),
      .ack_valid_o                 (ack_valid),
      .ack_o                       (ack),
      .ack_ready_i                 (ack_ready),
      .wbb_read_idx_i              (wbb_read_idx),
      .wbb_read_beat_i             (wbb_read_beat),
      .wbb_read_line_o             (wbb_read_line),
      .wbb_read_data_o             (wbb_read_data),
      .wbb_read_poison_o           (wbb_read_poison),
      .wdat_done_valid_i           (wdat_done_valid),
      .wdat_done_wbb_i             (wdat_done_wbb),
      .wbb_query_idx_i             (wbb_query_idx),
      .wbb_query_line_i            (wbb_query_line),
      .wbb_can_give_o              (wbb_can_give),
      .wbb_take_valid_i            (wbb_take_valid),
      .wbb_release_valid_i         (wbb_release_valid),
      .wbb_release_idx_i           (wbb_release_idx)
  );

  // ---------------------------------------------------------------------------
  // REQUEST LINK
  // ---------------------------------------------------------------------------
  // Write-backs and MSHR requests take turns
  logic req_turn_wbb_q;
  logic req_pick_wbb;
  logic req_fire;

  assign req_pick_wbb = wreq_valid && (!req_valid_i || req_turn_wbb_q);
  assign req_send_valid = req_valid_i || wreq_valid;
  assign req_fire = req_send_valid && req_send_ready;
  assign req_ready_o = req_send_ready && !req_pick_wbb;
  assign wreq_ready = req_send_ready && req_pick_wbb;

  always_comb begin
    if (req_pick_wbb) begin
      req_send = wreq;
    end else begin
      req_send.op   = req_i.op;
      req_send.line = req_i.line;
      req_send.txn  = req_i.txn;
    end
  end

  // ---------------------------------------------------------------------------
  // RESPONSE LINK
  // ---------------------------------------------------------------------------
  logic rsp_turn_ack_q;
  logic rsp_pick_ack;
  logic rsp_fire;

  assign rsp_pick_ack = ack_valid && (!srsp_valid || rsp_turn_ack_q);
  assign rsp_send_valid = srsp_valid || ack_valid;
  assign rsp_send = rsp_pick_ack ? ack : srsp;
  assign rsp_fire = rsp_send_valid && rsp_send_ready;
  assign srsp_ready = rsp_send_ready && !rsp_pick_ack;
  assign ack_ready = rsp_send_ready && rsp_pick_ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_turn_wbb_q <= 1'b0;
      rsp_turn_ack_q <= 1'b0;
    end else begin
      if (req_fire) req_turn_wbb_q <= !req_pick_wbb;
      if (rsp_fire) rsp_turn_ack_q <= !rsp_pick_ack;
    end
  end

  // ---------------------------------------------------------------------------
  // DATA LINK
  // ---------------------------------------------------------------------------
  // Write-back data and snoop data each leave in the order of their own
  // announcements. A message that has not started yields to snoop data, so a
  // snoop waits at most for the second beat of a write-back under way. After
  // four snoop messages have passed waiting write-back data, the write-back
  // goes next, so a home that returns data credits slowly cannot starve it.
  logic     push_wbb, push_snoop;
  wbb_idx_t push_wbb_idx;
  snp_idx_t push_snoop_entry;
  wbb_idx_t wbb_head;
  snp_idx_t snoop_head;
  logic     wbb_empty, snoop_empty;
  logic     wbb_full, snoop_full;
  logic     [$clog2(MaxWbb + 1)-1:0] wbb_count;
  logic     [$clog2(SnoopEntries + 1)-1:0] snoop_count;
  logic     snoop_owed;
  logic     [$clog2(SnoopEntries + 1)-1:0] passed_q;  // snoop messages ahead of waiting write-back data
  logic     wbb_due;
  logic     pick_snoop;
  logic     current_snoop_q;  // the message under way is snoop data
  logic     beat_q;
  logic     dat_fire;
  logic     dat_last;

  assign push_wbb         = wreq_valid && wreq_ready;
  assign push_snoop       = srsp_valid && srsp_ready && srsp.data_follows;
  assign push_wbb_idx     = wbb_idx_t'(wreq.txn[WbbIdxWidth-1:0]);
  assign push_snoop_entry = snp_idx_t'(srsp.txn[SnoopIdxWidth-1:0]);

  // Announcement order
  mkl1_fifo #(
      .entry_t(wbb_idx_t),
      .Depth  (MaxWbb)
  ) u_wbb_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_wbb),
      .push_data_i (push_wbb_idx),
      .pop_i       (dat_last && !pick_snoop),
      .head_o      (wbb_head),
      .empty_o     (wbb_empty),
      .full_o      (wbb_full),
      .count_o     (wbb_count),
      .slot_valid_o(),
      .slot_o      ()
  );

  mkl1_fifo #(
      .entry_t(snp_idx_t),
      .Depth  (SnoopEntries)
  ) u_snoop_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_snoop),
      .push_data_i (push_snoop_entry),
      .pop_i       (dat_last && pick_snoop),
      .head_o      (snoop_head),
      .empty_o     (snoop_empty),
      .full_o      (snoop_full),
      .count_o     (snoop_count),
      .slot_valid_o(),
      .slot_o      ()
  );

  // Message choice
  // With no snoop data owed before it, the first beat of snoop data may leave
  // in the cycle its SnpResp does; the home takes a cycle's response ahead of
  // its data.
  assign snoop_owed     = !snoop_empty || push_snoop;
  assign wbb_due        = !wbb_empty && 32'(passed_q) == SnoopEntries;
  assign pick_snoop     = beat_q ? current_snoop_q : snoop_owed && !wbb_due;
  assign dat_send_valid = beat_q || snoop_owed || !wbb_empty;
  assign dat_fire       = dat_send_valid && dat_send_ready;
  assign dat_last       = dat_fire && beat_q;

  assign sdat_entry     = snoop_empty ? push_snoop_entry : snoop_head;
  assign sdat_beat      = beat_q;
  assign wbb_read_idx   = pick_snoop ? sdat_wbb : wbb_head;
  assign wbb_read_beat  = beat_q;

  always_comb begin
    dat_send.op   = pick_snoop ? L1DatSnoop : L1DatWrite;
    dat_send.line = pick_snoop ? sdat_line : wbb_read_line;
    dat_send.beat = beat_q;
    if (pick_snoop && !sdat_from_wbb) begin
      dat_send.poison = sdat_poison;
      dat_send.data   = sdat_data;
    end else begin
      dat_send.poison = wbb_read_poison;
      dat_send.data   = wbb_read_data;
    end
  end

  assign sdat_done_valid = dat_last && pick_snoop;
  assign wdat_done_valid = dat_last && !pick_snoop;
  assign wdat_done_wbb   = wbb_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q          <= 1'b0;
      current_snoop_q <= 1'b0;
      passed_q        <= '0;
    end else if (dat_fire) begin
      beat_q          <= !beat_q;
      current_snoop_q <= pick_snoop;
      if (!beat_q && !pick_snoop) begin
        passed_q <= '0;
      end else if (!beat_q && !wbb_empty) begin
        passed_q <= passed_q + 1'b1;
      end
    end
  end

  // Counts serve no logic here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_counts;
  assign unused_counts = ^{wbb_count, snoop_count};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  // Each buffer and snoop entry pushes once and stays busy until its data has left
  `MKL1_ASSERT(DatOrderNoOverflow,
               (!(push_wbb && wbb_full) || wdat_done_valid)
               && (!(push_snoop && snoop_full) || sdat_done_valid))
  `MKL1_ASSERT(MshrTxnClear, req_valid_i |-> !req_i.txn[TxnWbbBit])
  `MKL1_ASSERT(SnoopSourceKnown, dat_send_valid && pick_snoop |-> !$isunknown(sdat_from_wbb))
  `MKL1_ASSERT(SecondBeatQueued, beat_q |-> (current_snoop_q ? !snoop_empty : !wbb_empty))
  `MKL1_ASSERT(PassedOnlyWhileWaiting, passed_q != '0 |-> !wbb_empty)

endmodule
