// Pipeline S2: state writes, events and the outcome of the pass in S2.
`include "mkl1_assert.svh"

module mkl1_pipe_s2
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter bit EnableSecded = 1'b1,
    parameter bit EnablePrefetch = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Records come whole and S2 reads only the fields that its pass needs.
    // The check bits of the word are already folded into the syndrome.
    /* verilator lint_off UNUSEDSIGNAL */

    // Pass in S2
    input main_op_e    kind_i,
    input core_req_t   core_i,
    input snp_req_t    snp_i,
    input fill_req_t   fill_i,
    input evict_pass_t evict_i,
    input sb_own_t     own_i,
    input maint_req_t  maint_i,
    input pf_req_t     pf_i,
    input set_idx_t    set_i,
    input logic        doomed_i,
    input logic        conflict_i, // the pass before changed what S1 read

    // S1 results
    input line_addr_t                      line_i,
    input logic                            hit_i,
    input way_idx_t                        way_i,
    input line_state_t                     state_i,
    input way_mask_t                       parity_error_i,
    input way_mask_t                       fix_ways_i,        // bad tags read through an SM_A MSHR
    input way_idx_t                        fix_way_i,
    input logic                            fix_known_i,       // rewrite pending or error reported
    input line_addr_t                      bad_line_i,        // stored tag of the way reported
    input logic                            bad_dirty_i,
    input logic                            sm_a_i,
    input way_mask_t                       upgrade_ways_i,    // queued upgrades of the set
    input miss_match_t                     miss_match_i,
    input logic                            join_i,
    input logic                            joined_hw_only_i,
    input wbb_match_t                      wbb_i,
    input way_mask_t                       held_i,
    input logic                            rsv_valid_i,
    input byte_mask_t                      fwd_mask_i,
    input word_t                           fwd_data_i,
    input logic                            coalesce_hit_i,
    input logic                            locked_i,
    input way_mask_t                       locked_ways_i,     // side word locks in the set
    input way_idx_t                        victim_i,
    input logic                            victim_none_i,
    input line_state_t                     victim_state_i,
    input line_addr_t                      victim_line_i,
    input code_word_t                      word_code_i,
    input ecc_t                            syndrome_i,
    input code_word_t   [WordsPerLine-1:0] line_code_i,
    input line_data_t                      fill_data_i,
    input line_poison_t                    fill_poison_i,
    input logic                            prefetched_i,      // prefetched bit of the hit way
    /* verilator lint_on UNUSEDSIGNAL */

    // Unit levels
    input thread_mask_t                  config_stop_i,
    input thread_mask_t                  sb_full_i,
    input thread_mask_t                  sb_empty_i,
    input thread_mask_t                  mq_room_i,
    input logic                          prefetch_ok_i,
    input thread_mask_t                  mq_demand_free_i,
    input thread_mask_t                  cbo_busy_i,
    input mq_count_t    [MaxThreads-1:0] mq_free_i,
    input mshr_count_t                   mshr_spare_i,

    // AMO function
    output amo_e  amo_op_o,
    output size_e amo_size_o,
    output word_t amo_old_o,
    output word_t amo_operand_o,
    input  word_t amo_result_i,

    // Drains, for the fill capture
    input logic       written_valid_i,
    input thread_id_t written_thread_i,
    input line_addr_t written_line_i,
    input word_idx_t  written_word_i,
    input word_t      written_data_i,
    input byte_mask_t written_mask_i,

    // Core outcome
    output logic        core_rsp_valid_o,
    output core_rsp_t   core_rsp_o,
    output logic        outcome_valid_o,
    output s2_outcome_t outcome_o,
    output logic        doom_valid_o,
    output thread_id_t  doom_thread_o,

    // State write
    output logic        state_write_valid_o,
    output set_idx_t    state_write_set_o,
    output way_idx_t    state_write_way_o,
    output line_state_t state_write_o,

    // Events
    output logic          sb_write_valid_o,
    output sb_write_t     sb_write_o,
    output logic          store_fwd_o,
    output byte_mask_t    store_mask_o,
    output logic          sb_own_set_valid_o,
    output line_ref_t     sb_own_set_o,
    output logic          sb_own_clear_valid_o,
    output line_ref_t     sb_own_clear_o,
    output logic          sb_own_result_valid_o,
    output sb_own_t       sb_own_result_o,
    output logic          sb_own_result_requested_o,
    output logic          miss_valid_o,
    output miss_t         miss_o,
    output logic          prefetch_drop_o,
    output logic          fill_done_valid_o,
    output fill_done_t    fill_done_o,
    output logic          evict_done_valid_o,
    output evict_done_t   evict_done_o,
    output logic          snp_result_valid_o,
    output snp_result_t   snp_result_o,
    output line_data_t    snp_line_data_o,
    output line_poison_t  snp_line_poison_o,
    output logic          line_removed_valid_o,
    output line_ref_t     line_removed_o,
    output logic          rsv_set_valid_o,
    output logic          rsv_write_valid_o,
    output logic          repl_touch_valid_o,
    output set_idx_t      repl_touch_set_o,
    output way_idx_t      repl_touch_way_o,
    output thread_id_t    repl_touch_thread_o,
    output logic          maint_result_valid_o,
    output maint_result_t maint_result_o,
    output logic          cbo_valid_o,
    output maint_req_t    cbo_o,

    // Write half of an AMO or SC, and a scrub request
    output logic      rmw_write_valid_o,
    output word_t     rmw_write_data_o,
    output logic      rmw_write_poison_o,
    output logic      scrub_valid_o,
    output way_idx_t  scrub_way_o,
    output word_idx_t scrub_word_o,

    // Tag rewrite of a line under an SM_A MSHR
    output logic tag_fix_valid_o,

    // Stride prefetcher
    output logic       clear_prefetched_o,
    output logic       pf_train_valid_o,
    output pf_train_t  pf_train_o,
    output pf_events_t pf_events_o,
    output logic       pf_giveback_valid_o,
    output pf_req_t    pf_giveback_o,

    output logic        err_valid_o,
    output err_report_t err_o
);

  `include "mkl1_ecc.svh"

  // ---------------------------------------------------------------------------
  // LINE DATA
  // ---------------------------------------------------------------------------
  thread_id_t thread;
  word_idx_t  word;

  assign thread = core_i.thread;
  assign word   = core_i.offset[LineOffsetWidth-1:3];

  line_data_t   line_data;
  line_poison_t line_poison;
  line_poison_t line_single;
  ecc_t         line_syndrome[WordsPerLine];

  always_comb begin
    for (int unsigned index = 0; index < WordsPerLine; index++) begin
      logic [WordWidth-1:0] data;
      data = line_code_i[index][WordWidth-1:0];
      line_syndrome[index] = EnableSecded ?
          ecc_syndrome(data, line_code_i[index][CodeWidth-1:WordWidth]) : '0;
      line_data[index*WordWidth+:WordWidth] = EnableSecded ?
          ecc_correct(data, line_syndrome[index]) : data;
      line_poison[index] = EnableSecded && ecc_double(line_syndrome[index]);
      line_single[index] = EnableSecded && ecc_single(line_syndrome[index]);
    end
  end

  // First word of a line read with an error, and its syndrome
  logic      line_error;
  word_idx_t line_error_word;
  ecc_t      line_error_syndrome;

  always_comb begin
    line_error_word = '0;
    for (int index = WordsPerLine - 1; index >= 0; index--) begin
      if (line_poison[index] || line_single[index]) line_error_word = word_idx_t'(index);
    end
    line_error = (line_poison | line_single) != '0;
    line_error_syndrome = line_syndrome[line_error_word];
  end

  // ---------------------------------------------------------------------------
  // ROOM
  // ---------------------------------------------------------------------------
  // A hardware prefetch and a store's ownership request leave their thread's
  // last entries to its demand miss, and a prefetch of either kind keeps
  // MSHRs spare for the misses already queued.
  thread_mask_t own_room;
  logic         mshr_room;

  always_comb begin
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      own_room[t] = mq_free_i[t] >= mq_count_t'(MqMinFreeEntries);
    end
  end

  assign mshr_room = mshr_spare_i >= mshr_count_t'(prefetch_min_free(NumMshrs));

  // ---------------------------------------------------------------------------
  // FILL CAPTURE
  // ---------------------------------------------------------------------------
  logic     capture_parked;
  logic     capture_hit;
  word_t    capture_data;
  logic     capture_poison;
  logic     park_valid;
  logic     park_load;
  logic     core_live;
  outcome_e outcome;

  assign core_live = kind_i == MainCore && !doomed_i;

  mkl1_pipe_capture #(
      .NumThreads(NumThreads)
  ) u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .park_valid_i  (park_valid),
      .park_thread_i (thread),
      .park_line_i   (line_i),
      .park_word_i   (word),
      .park_load_i   (park_load),
      .done_valid_i  (core_live && outcome != OutReplay),
      .done_thread_i (thread),
      .fill_valid_i  (kind_i == MainFill && fill_i.with_data),
      .fill_line_i   (fill_i.line),
      .fill_data_i   (fill_data_i),
      .fill_poison_i (fill_poison_i),
      .drain_valid_i (written_valid_i),
      .drain_thread_i(written_thread_i),
      .drain_line_i  (written_line_i),
      .drain_word_i  (written_word_i),
      .drain_data_i  (written_data_i),
      .drain_mask_i  (written_mask_i),
      .query_thread_i(thread),
      .query_line_i  (line_i),
      .query_word_i  (word),
      .query_parked_o(capture_parked),
      .query_hit_o   (capture_hit),
      .query_data_o  (capture_data),
      .query_poison_o(capture_poison)
  );

  // ---------------------------------------------------------------------------
  // CORE REQUEST
  // ---------------------------------------------------------------------------
  logic owned;
  logic shared;
  logic evicting;

  assign owned    = hit_i && state_i.mesi inside {MesiE, MesiM};
  assign shared   = hit_i && state_i.mesi == MesiS;
  assign evicting = hit_i && state_i.evicting;

  byte_mask_t   access_mask;
  outcome_e     core_outcome;
  park_reason_e core_reason;
  word_t        core_rsp_data;
  logic         core_rsp_error;
  logic         core_parity_drop;
  logic         core_state_write_valid;
  line_state_t  core_state_write;
  logic         core_sb_write_valid;
  sb_write_t    core_sb_write;
  logic         core_miss_go;
  miss_kind_e   core_miss_kind;
  logic         core_victim_go;
  logic         core_upgrade_go;
  logic         core_repl_touch_valid;
  logic         core_cbo_valid;
  logic         core_rmw_write_valid;
  word_t        core_rmw_write_data;
  logic         core_rsv_set_valid;
  logic         core_rsv_write_valid;
  logic         core_scrub_valid;
  logic         core_err_valid;
  err_kind_e    core_err_kind;

  mkl1_pipe_s2_core #(
      .EnableSecded(EnableSecded)
  ) u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .core_i             (core_i),
      .doomed_i           (doomed_i),
      .conflict_i         (conflict_i),
      .line_i             (line_i),
      .hit_i              (hit_i),
      .way_i              (way_i),
      .state_i            (state_i),
      .owned_i            (owned),
      .shared_i           (shared),
      .evicting_i         (evicting),
      .parity_error_i     (parity_error_i),
      .join_i             (join_i),
      .rsv_valid_i        (rsv_valid_i),
      .fwd_mask_i         (fwd_mask_i),
      .fwd_data_i         (fwd_data_i),
      .coalesce_hit_i     (coalesce_hit_i),
      .locked_i           (locked_i),
      .victim_none_i      (victim_none_i),
      .word_code_i        (word_code_i),
      .syndrome_i         (syndrome_i),
      .capture_hit_i      (capture_hit),
      .capture_data_i     (capture_data),
      .capture_poison_i   (capture_poison),
      .config_stop_i      (config_stop_i),
      .sb_full_i          (sb_full_i),
      .sb_empty_i         (sb_empty_i),
      .mq_room_i          (mq_room_i),
      .own_room_i         (own_room),
      .prefetch_ok_i      (prefetch_ok_i),
      .mq_demand_free_i   (mq_demand_free_i),
      .cbo_busy_i         (cbo_busy_i),
      .amo_op_o           (amo_op_o),
      .amo_size_o         (amo_size_o),
      .amo_old_o          (amo_old_o),
      .amo_operand_o      (amo_operand_o),
      .amo_result_i       (amo_result_i),
      .access_mask_o      (access_mask),
      .outcome_o          (core_outcome),
      .reason_o           (core_reason),
      .rsp_data_o         (core_rsp_data),
      .rsp_error_o        (core_rsp_error),
      .parity_drop_o      (core_parity_drop),
      .state_write_valid_o(core_state_write_valid),
      .state_write_o      (core_state_write),
      .sb_write_valid_o   (core_sb_write_valid),
      .sb_write_o         (core_sb_write),
      .miss_go_o          (core_miss_go),
      .miss_kind_o        (core_miss_kind),
      .victim_go_o        (core_victim_go),
      .upgrade_go_o       (core_upgrade_go),
      .repl_touch_valid_o (core_repl_touch_valid),
      .cbo_valid_o        (core_cbo_valid),
      .rmw_write_valid_o  (core_rmw_write_valid),
      .rmw_write_data_o   (core_rmw_write_data),
      .rsv_set_valid_o    (core_rsv_set_valid),
      .rsv_write_valid_o  (core_rsv_write_valid),
      .scrub_valid_o      (core_scrub_valid),
      .err_valid_o        (core_err_valid),
      .err_kind_o         (core_err_kind)
  );

  // ---------------------------------------------------------------------------
  // HARDWARE PREFETCH
  // ---------------------------------------------------------------------------
  logic       pf_miss_go;
  miss_kind_e pf_miss_kind;
  logic       pf_victim_go;
  logic       pf_upgrade_go;
  logic       pf_giveback;
  logic       demand_hit;
  logic       demand_miss;
  logic       store_unowned;

  // Loads, LRs, AMOs and stores train, and their hits in the arrays count
  // for the prefetched bit. A store that needs ownership is a miss here, and
  // it trains even when its thread lacks the room to ask, since the ports do
  // not show that room.
  assign store_unowned = core_live && core_i.op == OpStore && core_sb_write_valid
      && !core_sb_write.owned;
  assign demand_hit = core_live && core_outcome == OutComplete && core_repl_touch_valid
      && !core_miss_go && core_i.op inside {OpLoad, OpLr, OpAmo, OpStore};
  assign demand_miss = kind_i == MainCore && (core_miss_go || store_unowned)
      && core_i.op inside {OpLoad, OpLr, OpAmo, OpStore};

  if (EnablePrefetch) begin : g_pf
    mkl1_pipe_s2_pf u_pf (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .pass_i            (kind_i == MainPrefetch),
        .thread_i          (pf_i.thread),
        .write_i           (pf_i.write),
        .conflict_i        (conflict_i),
        .hit_i             (hit_i),
        .mesi_i            (state_i.mesi),
        .evicting_i        (evicting),
        .parity_error_i    (parity_error_i),
        .join_i            (join_i),
        .victim_none_i     (victim_none_i),
        .thread_room_i     (own_room),
        .mshr_room_i       (mshr_room),
        .miss_go_o         (pf_miss_go),
        .miss_kind_o       (pf_miss_kind),
        .victim_go_o       (pf_victim_go),
        .upgrade_go_o      (pf_upgrade_go),
        .giveback_o        (pf_giveback),
        .demand_hit_i      (demand_hit),
        .demand_miss_i     (demand_miss),
        .demand_thread_i   (thread),
        .demand_store_i    (core_i.op inside {OpStore, OpAmo}),
        .line_i            (line_i),
        .prefetched_i      (prefetched_i),
        .miss_join_i       (miss_valid_o && join_i),
        .joined_hw_only_i  (joined_hw_only_i),
        .clear_prefetched_o(clear_prefetched_o),
        .train_valid_o     (pf_train_valid_o),
        .train_o           (pf_train_o),
        .events_o          (pf_events_o)
    );

    `MKL1_ASSERT(S2UnownedStoreTrains, store_unowned |-> pf_train_valid_o)
  end else begin : g_no_pf
    assign pf_miss_go         = 1'b0;
    assign pf_miss_kind       = MissPrefetchR;
    assign pf_victim_go       = 1'b0;
    assign pf_upgrade_go      = 1'b0;
    assign pf_giveback        = 1'b0;
    assign clear_prefetched_o = 1'b0;
    assign pf_train_valid_o   = 1'b0;
    assign pf_train_o         = '0;
    assign pf_events_o        = '0;

    logic unused_pf;
    assign unused_pf = ^{joined_hw_only_i, prefetched_i, demand_hit, demand_miss, mshr_room};
  end

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  park_reason_e reason;
  word_t        rsp_data;
  logic         rsp_error;
  way_idx_t     outcome_way;

  // First valid way with a tag parity error
  way_idx_t     parity_way;

  always_comb begin
    parity_way = '0;
    for (int way = int'(NumWays) - 1; way >= 0; way--) begin
      if (parity_error_i[way]) parity_way = way_idx_t'(way);
    end
  end

  // An eviction read of a clean, a sweep or maintenance acts only on the
  // line it was decided for. Its way takes no other line while the read is
  // owed, so a different line here means that its own has gone.
  logic evict_acts;
  logic evict_upgrade;

  assign evict_acts = !evict_i.maint || (hit_i && line_i == evict_i.line);
  assign evict_upgrade = hit_i && (upgrade_ways_i[evict_i.way] || sm_a_i);

  // Tasks of the decision set these, all cleared first
  logic       miss_go;
  miss_kind_e miss_kind;
  logic       victim_go;
  logic       upgrade_go;
  logic       parity_drop;

  always_comb begin
    outcome                   = OutComplete;
    reason                    = ParkNone;
    rsp_data                  = '0;
    rsp_error                 = 1'b0;
    outcome_way               = way_i;
    park_valid                = 1'b0;
    park_load                 = 1'b0;
    parity_drop               = 1'b0;

    state_write_valid_o       = 1'b0;
    state_write_set_o         = set_i;
    state_write_way_o         = way_i;
    state_write_o             = state_i;
    sb_write_valid_o          = 1'b0;
    sb_write_o                = '0;
    sb_own_set_valid_o        = 1'b0;
    sb_own_clear_valid_o      = 1'b0;
    sb_own_clear_o            = '{line: line_i, set: set_i, way: way_i};
    sb_own_result_valid_o     = 1'b0;
    sb_own_result_requested_o = 1'b0;
    miss_go                   = 1'b0;
    miss_kind                 = MissLoad;
    victim_go                 = 1'b0;
    upgrade_go                = 1'b0;
    fill_done_valid_o         = 1'b0;
    evict_done_valid_o        = 1'b0;
    snp_result_valid_o        = 1'b0;
    snp_result_o              = '0;
    line_removed_valid_o      = 1'b0;
    line_removed_o            = '{line: line_i, set: set_i, way: way_i};
    rsv_set_valid_o           = 1'b0;
    rsv_write_valid_o         = 1'b0;
    repl_touch_valid_o        = 1'b0;
    repl_touch_way_o          = way_i;
    maint_result_valid_o      = 1'b0;
    maint_result_o            = '0;
    cbo_valid_o               = 1'b0;
    rmw_write_valid_o         = 1'b0;
    rmw_write_data_o          = '0;
    rmw_write_poison_o        = 1'b0;
    scrub_valid_o             = 1'b0;
    scrub_way_o               = way_i;
    scrub_word_o              = word;
    err_valid_o               = 1'b0;
    err_o                     = '0;
    err_o.set                 = set_i;
    err_o.way                 = way_i;
    err_o.word                = word;
    err_o.syndrome            = syndrome_i;
    err_o.line                = line_i;

    unique case (kind_i)

      // -----------------------------------------------------------------------
      // CORE REQUEST
      // -----------------------------------------------------------------------
      MainCore: begin
        outcome             = core_outcome;
        reason              = core_reason;
        rsp_data            = core_rsp_data;
        rsp_error           = core_rsp_error;
        parity_drop         = core_parity_drop;
        state_write_valid_o = core_state_write_valid;
        state_write_o       = core_state_write;
        sb_write_valid_o    = core_sb_write_valid;
        sb_write_o          = core_sb_write;
        miss_go             = core_miss_go;
        miss_kind           = core_miss_kind;
        victim_go           = core_victim_go;
        upgrade_go          = core_upgrade_go;
        repl_touch_valid_o  = core_repl_touch_valid;
        cbo_valid_o         = core_cbo_valid;
        rmw_write_valid_o   = core_rmw_write_valid;
        rmw_write_data_o    = core_rmw_write_data;
        rsv_set_valid_o     = core_rsv_set_valid;
        rsv_write_valid_o   = core_rsv_write_valid;
        scrub_valid_o       = core_scrub_valid;
        err_valid_o         = core_err_valid;
        err_o.kind          = core_err_kind;
        park_valid          = core_live && outcome == OutPark;
        park_load           = core_i.op == OpLoad;
      end

      // -----------------------------------------------------------------------
      // HARDWARE PREFETCH
      // -----------------------------------------------------------------------
      // A dropped pass changes nothing. One that misses reserves its victim
      // below, or asks for ownership of its S line.
      MainPrefetch: begin
        miss_go    = pf_miss_go;
        miss_kind  = pf_miss_kind;
        victim_go  = pf_victim_go;
        upgrade_go = pf_upgrade_go;
      end

      // -----------------------------------------------------------------------
      // STORE BUFFER OWNERSHIP LOOKUP
      // -----------------------------------------------------------------------
      MainSbOwn: begin
        sb_own_result_valid_o = 1'b1;
        miss_kind = MissStore;
        if (!evicting) begin
          if (owned) begin
            sb_own_set_valid_o  = 1'b1;
            state_write_valid_o = state_i.mesi != MesiM || state_i.clean_pending;
            state_write_o       = make_state(MesiM, 1'b0, 1'b0, 1'b0);
          end else if (own_room[own_i.thread]) begin
            if (join_i) begin
              miss_go = 1'b1;
            end else if (shared) begin
              miss_go    = 1'b1;
              upgrade_go = 1'b1;
            end else if (!victim_none_i) begin
              miss_go   = 1'b1;
              victim_go = 1'b1;
            end
          end
        end
        sb_own_result_requested_o = miss_go;
      end

      // -----------------------------------------------------------------------
      // SNOOP LOOKUP AND DATA
      // -----------------------------------------------------------------------
      MainSnpLookup, MainSnpData: begin
        snp_result_valid_o       = 1'b1;
        snp_result_o.entry       = snp_i.entry;
        snp_result_o.data_pass   = kind_i == MainSnpData;
        snp_result_o.hit         = hit_i;
        snp_result_o.way         = way_i;
        snp_result_o.old_state   = hit_i ? state_i.mesi : MesiI;
        snp_result_o.final_state = MesiI;
        snp_result_o.wbb         = wbb_i.wbb;
        snp_result_o.action      = SnpActAnswered;
        if (!hit_i) begin
          if (wbb_i.hit) begin
            snp_result_o.action = SnpActFromWbb;
          end else if (miss_match_i.mshr_hit && miss_match_i.data_received) begin
            snp_result_o.action = SnpActWaitInstall;
          end
        end else if (held_i[way_i] && kind_i == MainSnpLookup && state_i.mesi != MesiM) begin
          snp_result_o.action      = SnpActWaitHold;
          snp_result_o.final_state = state_i.mesi;
        end else if (kind_i == MainSnpLookup
                     && (state_i.mesi == MesiM || (state_i.mesi == MesiE && locked_ways_i[way_i]))) begin
          // The data pass reads the line and changes its state. A partial
          // drain may hold a word of an E line, and its write makes the line
          // M, so that line also goes to a data pass, which waits for the lock.
          snp_result_o.action      = SnpActNeedData;
          snp_result_o.final_state = state_i.mesi;
          sb_own_clear_valid_o     = 1'b1;
        end else begin
          snp_result_o.final_state = snp_i.op == SnpShared ? MesiS : MesiI;
          snp_result_o.dirty = state_i.mesi == MesiM;
          state_write_valid_o = 1'b1;
          // A line under an upgrade keeps its way for the MSHR, and a victim
          // keeps its way for the miss that chose it.
          state_write_o = make_state(
            snp_result_o.final_state,
            state_i.reserved || (snp_i.op == SnpUnique && sm_a_i),
            state_i.evicting && snp_result_o.final_state != MesiI,
            1'b0
          );
          sb_own_clear_valid_o = state_i.mesi != MesiS || snp_i.op == SnpUnique;
          // Only a line that leaves the array ends reservations on it
          line_removed_valid_o = snp_i.op == SnpUnique;
        end

        // Errors in the words that the data pass sends. A corrected word of a
        // line that stays in the array is scrubbed, the first one only,
        // because one scrub is taken per pass.
        if (kind_i == MainSnpData && hit_i && line_error) begin
          err_valid_o    = 1'b1;
          err_o.kind     = line_poison[line_error_word] ? ErrDataUncorrectable : ErrDataCorrected;
          err_o.word     = line_error_word;
          err_o.syndrome = line_error_syndrome;
          scrub_valid_o  = snp_i.op == SnpShared && line_single[line_error_word];
          scrub_word_o   = line_error_word;
        end

        // A snoop lookup that misses drops a line whose tag fails parity, as
        // a core access does. One that hits leaves it to the next lookup,
        // since the state has one write port.
        parity_drop = kind_i == MainSnpLookup && parity_error_i != '0 && !hit_i;
      end

      // -----------------------------------------------------------------------
      // FILL
      // -----------------------------------------------------------------------
      MainFill: begin
        fill_done_valid_o   = 1'b1;
        state_write_valid_o = 1'b1;
        state_write_way_o   = fill_i.way;
        state_write_o       = make_state(fill_i.grant, 1'b0, 1'b0, 1'b0);
        repl_touch_valid_o  = 1'b1;
        repl_touch_way_o    = fill_i.way;
        sb_own_set_valid_o  = fill_i.grant inside {MesiE, MesiM};
        if (fill_i.with_data && fill_poison_i != '0) begin
          err_valid_o = 1'b1;
          err_o.kind  = ErrPoisonIn;
          err_o.way   = fill_i.way;
          err_o.line  = fill_i.line;
        end
      end

      // -----------------------------------------------------------------------
      // EVICTION READ
      // -----------------------------------------------------------------------
      MainEvict: begin
        evict_done_valid_o  = 1'b1;
        state_write_valid_o = evict_acts && !(evict_i.keep && state_i.mesi != MesiM);
        state_write_way_o   = evict_i.way;
        if (evict_acts && hit_i && line_error) begin
          err_valid_o    = 1'b1;
          err_o.kind     = line_poison[line_error_word] ? ErrDataUncorrectable : ErrDataCorrected;
          err_o.way      = evict_i.way;
          err_o.word     = line_error_word;
          err_o.syndrome = line_error_syndrome;
        end
        // A clean copy of a line that an invalidate has marked since leaves
        // its evicting mark alone. A clean of a line no longer M leaves it.
        if (evict_i.keep) begin
          state_write_o = make_state(MesiM, state_i.reserved, state_i.evicting, 1'b1);
        end else begin
          state_write_o        = make_state(MesiI, state_i.reserved || evict_upgrade, 1'b0, 1'b0);
          line_removed_valid_o = evict_acts && hit_i;
          sb_own_clear_valid_o = evict_acts && hit_i;
        end
      end

      // -----------------------------------------------------------------------
      // SWEEP AND MAINTENANCE
      // -----------------------------------------------------------------------
      MainSweep: begin
        maint_result_valid_o     = 1'b1;
        maint_result_o.hit       = hit_i;
        maint_result_o.set       = set_i;
        maint_result_o.way       = way_i;
        maint_result_o.line      = line_i;
        maint_result_o.old_state = state_i;
        // A sweep by set and way of a bad tag cannot match the upgrade's
        // line, so a queued upgrade is also found by its way.
        if (hit_i) begin
          if (sm_a_i || upgrade_ways_i[way_i] || held_i[way_i] || state_i.reserved
              || state_i.evicting) begin
            maint_result_o.skipped = 1'b1;
          end else if (state_i.mesi == MesiM) begin
            // A clean keeps the line M and unmarked, because the write-back
            // buffer copies it with WriteClean and stores may go on.
            maint_result_o.need_evict = 1'b1;
            state_write_valid_o       = maint_i.kind != MaintClean;
            state_write_o             = make_state(MesiM, 1'b0, 1'b1, 1'b0);
            sb_own_clear_valid_o      = maint_i.kind != MaintClean;
          end else if (maint_i.kind != MaintClean) begin
            state_write_valid_o  = 1'b1;
            state_write_o        = make_state(MesiI, 1'b0, 1'b0, 1'b0);
            line_removed_valid_o = 1'b1;
            sb_own_clear_valid_o = 1'b1;
          end
        end
      end

      default: ;
    endcase

    // TAG PARITY DROP
    // The way of a queued upgrade stays reserved, because the removal turns
    // the upgrade into a ReadUnique that fills this way.
    if (parity_drop) begin
      state_write_valid_o  = 1'b1;
      state_write_way_o    = parity_way;
      state_write_o        = make_state(MesiI, upgrade_ways_i[parity_way], 1'b0, 1'b0);
      line_removed_valid_o = 1'b1;
      line_removed_o.way   = parity_way;
      sb_own_clear_valid_o = 1'b1;
      sb_own_clear_o.way   = parity_way;
      err_valid_o          = 1'b1;
      err_o.kind           = bad_dirty_i ? ErrTagParityDirty : ErrTagParity;
      err_o.way            = parity_way;
    end

    // TAG REWRITE UNDER SM_A
    // The lookup already went through the MSHR's tag, so only the stored
    // entry is put right here. A pass with a report of its own leaves the
    // rewrite to the next lookup of the set, and so does a MainPrefetch
    // pass, which reports nothing.
    tag_fix_valid_o = 1'b0;
    if (fix_ways_i != '0 && parity_error_i == '0 && !fix_known_i && !err_valid_o
        && kind_i != MainPrefetch) begin
      tag_fix_valid_o = 1'b1;
      err_valid_o     = 1'b1;
      err_o.kind      = ErrTagParity;
      err_o.way       = fix_way_i;
    end

    // A tag error names the line by its stored tag, with no word or syndrome
    if (err_o.kind inside {ErrTagParity, ErrTagParityDirty}) begin
      err_o.word     = '0;
      err_o.syndrome = '0;
      err_o.line     = bad_line_i;
    end

    // VICTIM RESERVATION
    // A valid victim leaves now; a dirty one stays M with the evicting mark
    // until its eviction read. Owned marks on it are cleared in this pass.
    if (victim_go) begin
      state_write_valid_o = 1'b1;
      state_write_way_o   = victim_i;
      outcome_way         = victim_i;
      if (victim_state_i.mesi == MesiM) begin
        state_write_o = make_state(MesiM, 1'b1, 1'b1, 1'b0);
      end else begin
        state_write_o = make_state(MesiI, 1'b1, 1'b0, 1'b0);
      end
      if (victim_state_i.mesi != MesiI) begin
        sb_own_clear_valid_o = 1'b1;
        sb_own_clear_o       = '{line: victim_line_i, set: set_i, way: victim_i};
        line_removed_valid_o = victim_state_i.mesi != MesiM;
        line_removed_o       = '{line: victim_line_i, set: set_i, way: victim_i};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EVENT RECORDS
  // ---------------------------------------------------------------------------
  thread_id_t miss_thread;

  always_comb begin
    unique case (kind_i)
      MainSbOwn: miss_thread = own_i.thread;
      MainPrefetch: miss_thread = pf_i.thread;
      default: miss_thread = thread;
    endcase
  end

  always_comb begin
    miss_valid_o        = miss_go;
    miss_o.thread       = miss_thread;
    miss_o.kind         = miss_kind;
    miss_o.line         = line_i;
    miss_o.merge        = join_i;
    miss_o.upgrade      = upgrade_go;
    miss_o.way          = upgrade_go ? way_i : victim_i;
    miss_o.victim_dirty = victim_go && victim_state_i.mesi == MesiM;
    miss_o.victim_line  = victim_line_i;
    miss_o.wbb_wait     = wbb_i.hit;
    miss_o.wbb          = wbb_i.wbb;
    miss_o.hw           = kind_i == MainPrefetch;
  end

  // A core prefetch that needed its line and sent no miss for it
  assign prefetch_drop_o = core_live && core_i.op inside {OpPrefetchR, OpPrefetchW}
      && core_outcome == OutComplete && !join_i && !core_miss_go
      && (!hit_i || evicting || (core_i.op == OpPrefetchW && shared));

  assign pf_giveback_valid_o = pf_giveback;
  assign pf_giveback_o = pf_i;

  assign store_fwd_o = kind_i == MainCore && core_i.op == OpStore && !doomed_i;
  assign store_mask_o = access_mask;

  assign sb_own_set_o = '{
          line: kind_i == MainFill ? fill_i.line : line_i,
          set: set_i,
          way: kind_i == MainFill ? fill_i.way : way_i
      };
  assign sb_own_result_o = own_i;

  assign fill_done_o = '{
          mshr: fill_i.mshr,
          buffer: fill_i.buffer,
          with_data: fill_i.with_data,
          line: fill_i.line,
          set: set_i,
          way: fill_i.way,
          grant: fill_i.grant
      };

  assign evict_done_o = '{
          wbb: evict_i.wbb,
          line: line_i,
          dirty: evict_acts && hit_i && state_i.mesi == MesiM,
          poison: line_poison,
          data: line_data
      };

  assign snp_line_data_o = line_data;
  assign snp_line_poison_o = line_poison;

  assign repl_touch_set_o = set_i;
  assign repl_touch_thread_o = core_i.thread;

  assign cbo_o = '{
          by_addr: 1'b1,
          kind: core_i.op == OpCboClean ? MaintClean : MaintInval,
          line: line_i,
          set: set_i,
          way: way_i
      };

  // ---------------------------------------------------------------------------
  // OUTCOME
  // ---------------------------------------------------------------------------
  assign outcome_valid_o = kind_i == MainCore;
  assign outcome_o.thread = thread;
  assign outcome_o.op = core_i.op;
  assign outcome_o.outcome = outcome;
  assign outcome_o.reason = reason;
  assign outcome_o.line = line_i;
  assign outcome_o.set = set_i;
  assign outcome_o.way = outcome_way;
  assign outcome_o.reissue = core_live && capture_parked;

  assign doom_valid_o = core_live && outcome != OutComplete;
  assign doom_thread_o = thread;

  logic      rsp_valid_q;
  core_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= kind_i == MainCore;
      if (kind_i == MainCore) begin
        rsp_q.thread  <= thread;
        rsp_q.outcome <= outcome;
        rsp_q.data    <= outcome == OutComplete ? rsp_data : '0;
        rsp_q.error   <= outcome == OutComplete && rsp_error;
      end
    end
  end

  assign core_rsp_valid_o = rsp_valid_q;
  assign core_rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(S2MissOnlyFromLookups,
               miss_valid_o |-> kind_i inside {MainCore, MainSbOwn, MainPrefetch})
  `MKL1_ASSERT(S2PrefetchNoOutcome,
               kind_i == MainPrefetch |-> !outcome_valid_o && !doom_valid_o && !park_valid)
  `MKL1_ASSERT(S2PrefetchMissIsHw, miss_valid_o |-> miss_o.hw == (kind_i == MainPrefetch))
  `MKL1_ASSERT(
      S2PrefetchMissRoom,
      miss_valid_o && miss_o.hw |-> own_room[miss_o.thread] && mshr_room && mq_room_i[miss_o.thread])
  `MKL1_ASSERT(S2OwnMissRoom, miss_valid_o && miss_o.kind == MissStore |-> own_room[miss_o.thread])
  `MKL1_ASSERT(
      S2PrefetchMissPrimary,
      miss_valid_o && miss_o.hw |-> !miss_o.merge && miss_o.kind inside {MissPrefetchR, MissPrefetchW})
  `MKL1_ASSERT(
      S2PrefetchDropWritesNothing,
      kind_i == MainPrefetch && !miss_valid_o |-> !state_write_valid_o && !repl_touch_valid_o && !sb_own_clear_valid_o && !line_removed_valid_o && !err_valid_o && !tag_fix_valid_o)
  `MKL1_ASSERT(S2PrefetchOnlyVictimWrite,
               kind_i == MainPrefetch && state_write_valid_o |-> victim_go)
  `MKL1_ASSERT(S2VictimOnlyOnMiss, victim_go |-> miss_go && !join_i)
  `MKL1_ASSERT(S2PrefetchDropSendsNothing,
               prefetch_drop_o |-> !miss_valid_o && !state_write_valid_o)
  `MKL1_ASSERT(
      S2NoWriteWhileDoomed,
      doomed_i |-> !sb_write_valid_o && !miss_valid_o && !rmw_write_valid_o && !state_write_valid_o)
  `MKL1_ASSERT(S2VictimNotReserved,
               victim_go |-> !victim_state_i.reserved && !victim_state_i.evicting)
  `MKL1_ASSERT(S2LrSetsOnlyWhenDone,
               rsv_set_valid_o |-> core_live && core_i.op == OpLr && outcome == OutComplete && !rsp_error)
  `MKL1_ASSERT(S2LrDoneSets,
               core_live && core_i.op == OpLr && outcome == OutComplete && !rsp_error |-> rsv_set_valid_o)

  // A line under a queued upgrade leaves its way reserved for the upgrade
  `MKL1_ASSERT(S2UpgradeWayKept,
               state_write_valid_o && state_write_o.mesi == MesiI && hit_i
               && state_write_way_o == way_i && (upgrade_ways_i[way_i] || sm_a_i)
               && kind_i != MainFill |-> state_write_o.reserved)

endmodule
