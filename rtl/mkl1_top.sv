// Marikina-L1D: eight-thread private L1 data cache with MESI coherence to the L2.
`include "mkl1_assert.svh"

module mkl1_top
  import mkl1_pkg::*;
#(
  parameter int unsigned NumThreads = DefThreads,
  parameter int unsigned NumSets = DefSets,
  parameter int unsigned NumWays = DefWays,
  parameter int unsigned NumMshrs = DefMshrs,
  parameter int unsigned SbDepth = DefSbDepth,
  parameter int unsigned MqDepth = DefMqDepth,
  parameter int unsigned NumWbb = DefWbb,
  parameter bit EnableSecded = 1'b1,
  parameter bit EnablePartition = 1'b1,
  parameter bit EnableCounters = 1'b1,
  parameter bit EnablePrefetch = 1'b1,
  parameter int unsigned PrefetchAge = PrefetchAgeCycles  // shortened only by proofs
) (
  input logic clk_i,
  input logic rst_ni,

  // Core
  input logic core_req_valid_i,
  output logic core_req_ready_o,
  input core_req_t core_req_i,
  input ppn_t core_req_ppn_i,
  output logic core_rsp_valid_o,
  output core_rsp_t core_rsp_o,
  output logic [NumThreads-1:0] core_wake_o,

  // L2 links
  output logic l1_active_o,
  input logic l2_active_i,
  output logic l2_req_valid_o,
  output l2_req_t l2_req_o,
  input logic l2_req_credit_i,
  input logic l2_rsp_valid_i,
  input l2_rsp_t l2_rsp_i,
  output logic l2_rsp_credit_o,
  input logic l2_dat_valid_i,
  input l2_dat_t l2_dat_i,
  output logic l2_dat_credit_o,
  input logic l2_snp_valid_i,
  input l2_snp_t l2_snp_i,
  output logic l2_snp_credit_o,
  output logic l1_rsp_valid_o,
  output l1_rsp_t l1_rsp_o,
  input logic l1_rsp_credit_i,
  output logic l1_dat_valid_o,
  output l1_dat_t l1_dat_o,
  input logic l1_dat_credit_i,

  // APB4
  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  input logic [ApbAddrWidth-1:0] paddr_i,
  input logic [ApbDataWidth-1:0] pwdata_i,
  input logic [ApbDataWidth/8-1:0] pstrb_i,
  input logic [2:0] pprot_i,
  output logic pready_o,
  output logic [ApbDataWidth-1:0] prdata_o,
  output logic pslverr_o,

  output logic irq_o
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic rst_n;

  mkl1_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // NETS BETWEEN UNITS
  // ---------------------------------------------------------------------------
  // Pipeline and thread control
  logic outcome_valid;
  s2_outcome_t outcome;
  logic outcome_misaligned;
  thread_mask_t thread_parked;
  thread_mask_t config_stop;
  thread_mask_t wake;
  thread_mask_t drain_urgent;
  thread_mask_t quiesced;
  set_idx_t hold_query_set;
  way_mask_t hold_query_ways;
  hold_entry_t [HoldEntries-1:0] hold_table;
  logic hold_expired;

  // Store buffer
  thread_id_t sb_fwd_thread;
  line_addr_t sb_fwd_line;
  word_idx_t sb_fwd_word;
  sb_fwd_t sb_fwd;
  thread_mask_t sb_full;
  thread_mask_t sb_empty;
  thread_mask_t sb_freed;
  logic sb_write_valid;
  sb_write_t sb_write;
  logic sb_own_set_valid;
  line_ref_t sb_own_set;
  logic sb_own_clear_valid;
  line_ref_t sb_own_clear;
  logic sb_drain_valid;
  sb_drain_t sb_drain;
  logic sb_drain_ready;
  logic sb_drain_done_valid;
  thread_id_t sb_drain_done_thread;
  sb_idx_t sb_drain_done_entry;
  logic sb_drain_abort_valid;
  thread_id_t sb_drain_abort_thread;
  sb_idx_t sb_drain_abort_entry;
  logic sb_own_valid;
  sb_own_t sb_own;
  logic sb_own_ready;
  logic sb_own_result_valid;
  sb_own_t sb_own_result;
  logic sb_own_result_requested;

  // Miss queues and MSHRs
  line_addr_t miss_match_line;
  miss_match_t miss_match;
  thread_mask_t mq_room;
  thread_mask_t mq_demand_free;
  thread_mask_t miss_idle;
  logic miss_valid;
  miss_t miss;
  logic arrive_mshr_hit;
  logic prefetch_ok;
  logic prefetch_drop;
  logic core_prefetch_drop;
  logic mq_match_hit;
  logic mq_match_own;
  logic mq_match_upgrade;
  way_idx_t mq_match_way;
  logic mq_match_hw_only;
  set_idx_t upgrade_set;
  way_mask_t upgrade_ways;
  logic alloc_valid;
  miss_t alloc;
  logic alloc_own;
  logic alloc_ready;
  logic [MshrIdxWidth:0] mshr_free_count;
  mshr_info_t [MaxMshrs-1:0] mshr_info;
  logic mshr_wake_valid;
  wake_t mshr_wake;

  // MSHRs and the fill path
  logic req_valid;
  l2_send_t req;
  logic req_ready;
  logic evict_req_valid;
  evict_req_t evict_req;
  logic evict_req_ready;
  logic evict_req_done_valid;
  logic [MshrIdxWidth:0] evict_req_done_tag;
  logic dat_received_valid;
  mshr_idx_t dat_received_mshr;
  logic [MaxWbb-1:0] wbb_free;

  // Fill path and the pipeline
  line_addr_t wbb_match_line;
  wbb_match_t wbb_match;
  logic fill_valid;
  fill_req_t fill;
  line_data_t fill_data;
  line_poison_t fill_poison;
  logic fill_ready;
  logic fill_done_valid;
  fill_done_t fill_done;
  logic evict_valid;
  evict_pass_t evict;
  logic evict_ready;
  logic evict_done_valid;
  evict_done_t evict_done;
  logic clean_ack_valid;
  line_ref_t clean_ack;

  // Snoops
  logic snp_lookup_valid;
  snp_req_t snp_lookup;
  logic snp_lookup_ready;
  logic snp_data_valid;
  snp_req_t snp_data;
  logic snp_data_ready;
  logic snp_result_valid;
  snp_result_t snp_result;
  line_data_t snp_line_data;
  line_poison_t snp_line_poison;
  logic [SnoopEntries-1:0] snp_wait_valid;
  thread_mask_t hold_threads;
  line_addr_t [SnoopEntries-1:0] snp_wait_line;
  logic [SnoopEntries-1:0] snp_wait_held;
  logic links_active;

  // Line events
  logic line_removed_valid;
  line_ref_t line_removed;
  owed_read_t [MaxWbb-1:0] wbb_owed;
  owed_read_t [MaintEvictDepth-1:0] maint_owed;
  owed_read_t [OwedReads-1:0] owed_reads;

  // Atomics
  logic rsv_set_valid;
  thread_id_t rsv_set_thread;
  line_addr_t rsv_set_line;
  logic rsv_set_lost;
  logic rsv_sc_valid;
  thread_id_t rsv_sc_thread;
  logic rsv_write_valid;
  thread_id_t rsv_write_thread;
  line_addr_t rsv_write_line;
  logic rsv_write_drain;
  thread_id_t rsv_query_thread;
  line_addr_t rsv_query_line;
  logic rsv_query_valid;
  amo_e amo_op;
  size_e amo_size;
  word_t amo_old;
  word_t amo_operand;
  word_t amo_result;

  // Replacement
  set_idx_t repl_set;
  thread_id_t repl_thread;
  way_mask_t repl_valid_ways;
  way_mask_t repl_exclude;
  way_idx_t repl_victim;
  logic repl_none;
  logic repl_touch_valid;
  set_idx_t repl_touch_set;
  way_idx_t repl_touch_way;
  way_idx_t sweep_way;
  logic sweep_way_recent;
  way_mask_t part_mask[MaxThreads];

  // Reconfiguration
  logic sweep_valid;
  maint_req_t sweep;
  logic sweep_ready;
  logic maint_result_valid;
  maint_result_t maint_result;
  set_idx_t state_read_set;
  line_state_t [MaxWays-1:0] state_read;
  way_mask_t alloc_disabled;
  logic cbo_valid;
  thread_id_t cbo_thread;
  maint_req_t cbo;
  thread_mask_t cbo_busy;
  thread_mask_t maint_idle;
  logic sweep_evict_req_valid;
  evict_req_t sweep_evict_req;
  logic sweep_evict_req_ready;
  logic sweep_evict_req_done_valid;
  logic [MshrIdxWidth:0] sweep_evict_req_done_tag;

  // Registers, errors and counters
  thread_mask_t thread_park;
  logic way_cmd_valid;
  way_idx_t way_cmd_way;
  logic way_cmd_disable;
  logic maint_cmd_valid;
  maint_req_t maint_cmd;
  logic maint_cmd_whole;
  logic way_busy;
  logic way_refused;
  way_mask_t way_enabled;
  way_mask_t way_disabled;
  logic maint_busy;
  logic err_valid;
  err_report_t err;
  logic [4:0] err_w1c;
  logic [4:0] err_irq_enable;
  logic [15:0] retire_threshold;
  logic [4:0] err_status;
  logic err_log_valid;
  err_report_t err_log;
  logic [31:0] err_count[NumErrKinds];
  logic [31:0] err_way_count[MaxWays];
  logic retire_valid;
  way_idx_t retire_way;
  logic retire_ready;
  logic retire_done;
  logic counter_enable;
  logic counter_clear;
  perf_events_t events;
  logic [31:0] counter[NumCounters];

  // Stride prefetcher
  thread_mask_t pf_enable;
  distance_t pf_distance;

  // Way prediction
  logic way_predict;
  logic word_read;
  way_count_t ways_read;
  logic pf_valid;
  pf_req_t pf_req;
  logic pf_ready;
  logic pf_train_valid;
  pf_train_t pf_train;
  pf_events_t pf_events;
  thread_mask_t pf_busy;
  thread_mask_t pf_idle;
  mq_count_t [MaxThreads-1:0] mq_free;
  mshr_count_t mshr_spare;
  logic pf_giveback_valid;
  pf_req_t pf_giveback;

  // ---------------------------------------------------------------------------
  // ACCESS PIPELINE
  // ---------------------------------------------------------------------------
  mkl1_pipe #(
    .NumThreads  (NumThreads),
    .NumSets     (NumSets),
    .NumWays     (NumWays),
    .NumMshrs    (NumMshrs),
    .SbDepth     (SbDepth),
    .MqDepth     (MqDepth),
    .NumWbb        (NumWbb),
    .EnableSecded  (EnableSecded),
    .EnablePrefetch(EnablePrefetch)
  ) u_pipe (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_n),
    .core_req_valid_i         (core_req_valid_i),
    .core_req_i               (core_req_i),
    .core_req_ppn_i           (core_req_ppn_i),
    .core_req_ready_o         (core_req_ready_o),
    .core_rsp_valid_o         (core_rsp_valid_o),
    .core_rsp_o               (core_rsp_o),
    .outcome_valid_o          (outcome_valid),
    .outcome_o                (outcome),
    .outcome_misaligned_o     (outcome_misaligned),
    .wake_i                   (wake),
    .config_stop_i            (config_stop),
    .hold_query_set_o         (hold_query_set),
    .hold_query_ways_i        (hold_query_ways),
    .sb_fwd_thread_o          (sb_fwd_thread),
    .sb_fwd_line_o            (sb_fwd_line),
    .sb_fwd_word_o            (sb_fwd_word),
    .sb_fwd_i                 (sb_fwd),
    .sb_full_i                (sb_full),
    .sb_empty_i               (sb_empty),
    .sb_write_valid_o         (sb_write_valid),
    .sb_write_o               (sb_write),
    .sb_own_set_valid_o       (sb_own_set_valid),
    .sb_own_set_o             (sb_own_set),
    .sb_own_clear_valid_o     (sb_own_clear_valid),
    .sb_own_clear_o           (sb_own_clear),
    .sb_drain_valid_i         (sb_drain_valid),
    .sb_drain_i               (sb_drain),
    .sb_drain_ready_o         (sb_drain_ready),
    .sb_drain_done_valid_o    (sb_drain_done_valid),
    .sb_drain_done_thread_o   (sb_drain_done_thread),
    .sb_drain_done_entry_o    (sb_drain_done_entry),
    .sb_drain_abort_valid_o   (sb_drain_abort_valid),
    .sb_drain_abort_thread_o  (sb_drain_abort_thread),
    .sb_drain_abort_entry_o   (sb_drain_abort_entry),
    .sb_own_valid_i           (sb_own_valid),
    .sb_own_i                 (sb_own),
    .sb_own_ready_o           (sb_own_ready),
    .sb_own_result_valid_o    (sb_own_result_valid),
    .sb_own_result_o          (sb_own_result),
    .sb_own_result_requested_o(sb_own_result_requested),
    .miss_match_line_o        (miss_match_line),
    .miss_match_i             (miss_match),
    .mq_room_i                (mq_room),
    .prefetch_ok_i            (prefetch_ok),
    .mq_demand_free_i         (mq_demand_free),
    .miss_valid_o             (miss_valid),
    .miss_o                   (miss),
    .prefetch_drop_o          (core_prefetch_drop),
    .mshr_info_i              (mshr_info),
    .upgrade_set_o            (upgrade_set),
    .upgrade_ways_i           (upgrade_ways),
    .owed_reads_i             (owed_reads),
    .wbb_match_line_o         (wbb_match_line),
    .wbb_match_i              (wbb_match),
    .fill_valid_i             (fill_valid),
    .fill_i                   (fill),
    .fill_data_i              (fill_data),
    .fill_poison_i            (fill_poison),
    .fill_ready_o             (fill_ready),
    .fill_done_valid_o        (fill_done_valid),
    .fill_done_o              (fill_done),
    .evict_valid_i            (evict_valid),
    .evict_i                  (evict),
    .evict_ready_o            (evict_ready),
    .evict_done_valid_o       (evict_done_valid),
    .evict_done_o             (evict_done),
    .clean_ack_valid_i        (clean_ack_valid),
    .clean_ack_i              (clean_ack),
    .snp_lookup_valid_i       (snp_lookup_valid),
    .snp_lookup_i             (snp_lookup),
    .snp_lookup_ready_o       (snp_lookup_ready),
    .snp_data_valid_i         (snp_data_valid),
    .snp_data_i               (snp_data),
    .snp_data_ready_o         (snp_data_ready),
    .snp_arrive_i             (l2_snp_valid_i),
    .snp_arrive_line_i        (l2_snp_i.line),
    .snp_wait_valid_i         (snp_wait_valid),
    .snp_wait_line_i          (snp_wait_line),
    .snp_wait_held_i          (snp_wait_held),
    .hold_threads_i           (hold_threads),
    .snp_result_valid_o       (snp_result_valid),
    .snp_result_o             (snp_result),
    .snp_line_data_o          (snp_line_data),
    .snp_line_poison_o        (snp_line_poison),
    .line_removed_valid_o     (line_removed_valid),
    .line_removed_o           (line_removed),
    .rsv_set_valid_o          (rsv_set_valid),
    .rsv_set_thread_o         (rsv_set_thread),
    .rsv_set_line_o           (rsv_set_line),
    .rsv_set_lost_o           (rsv_set_lost),
    .rsv_sc_valid_o           (rsv_sc_valid),
    .rsv_sc_thread_o          (rsv_sc_thread),
    .rsv_write_valid_o        (rsv_write_valid),
    .rsv_write_thread_o       (rsv_write_thread),
    .rsv_write_line_o         (rsv_write_line),
    .rsv_write_drain_o        (rsv_write_drain),
    .rsv_query_thread_o       (rsv_query_thread),
    .rsv_query_line_o         (rsv_query_line),
    .rsv_query_valid_i        (rsv_query_valid),
    .amo_op_o                 (amo_op),
    .amo_size_o               (amo_size),
    .amo_old_o                (amo_old),
    .amo_operand_o            (amo_operand),
    .amo_result_i             (amo_result),
    .repl_set_o               (repl_set),
    .repl_thread_o            (repl_thread),
    .repl_valid_ways_o        (repl_valid_ways),
    .repl_exclude_o           (repl_exclude),
    .repl_victim_i            (repl_victim),
    .repl_none_i              (repl_none),
    .repl_touch_valid_o       (repl_touch_valid),
    .repl_touch_set_o         (repl_touch_set),
    .repl_touch_way_o         (repl_touch_way),
    .sweep_valid_i            (sweep_valid),
    .sweep_i                  (sweep),
    .sweep_ready_o            (sweep_ready),
    .maint_result_valid_o     (maint_result_valid),
    .maint_result_o           (maint_result),
    .state_read_set_i         (state_read_set),
    .state_read_o             (state_read),
    .way_disabled_i           (alloc_disabled),
    .cbo_valid_o              (cbo_valid),
    .cbo_thread_o             (cbo_thread),
    .cbo_o                    (cbo),
    .cbo_busy_i               (cbo_busy),
    .err_valid_o              (err_valid),
    .err_o                    (err),
    .pf_valid_i               (pf_valid),
    .pf_i                     (pf_req),
    .pf_ready_o               (pf_ready),
    .pf_train_valid_o         (pf_train_valid),
    .pf_train_o               (pf_train),
    .pf_events_o              (pf_events),
    .pf_busy_o                (pf_busy),
    .mq_free_i                (mq_free),
    .mshr_spare_i             (mshr_spare),
    .pf_giveback_valid_o      (pf_giveback_valid),
    .pf_giveback_o            (pf_giveback),
    .way_predict_i            (way_predict),
    .word_read_o              (word_read),
    .ways_read_o              (ways_read)
  );

  // ---------------------------------------------------------------------------
  // THREAD CONTROL
  // ---------------------------------------------------------------------------
  mkl1_thread_ctrl #(
    .NumThreads(NumThreads),
    .NumSets   (NumSets),
    .NumWays   (NumWays),
    .NumMshrs  (NumMshrs),
    .SbDepth   (SbDepth),
    .MqDepth   (MqDepth),
    .NumWbb    (NumWbb)
  ) u_thread_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .outcome_valid_i  (outcome_valid),
    .outcome_i        (outcome),
    .misaligned_i     (outcome_misaligned),
    .wake_o           (wake),
    .thread_parked_o  (thread_parked),
    .drain_urgent_o   (drain_urgent),
    .mshr_wake_valid_i(mshr_wake_valid),
    .mshr_wake_i      (mshr_wake),
    .sb_freed_i       (sb_freed),
    .sb_empty_i       (sb_empty),
    .maint_idle_i     (maint_idle),
    .config_park_i    (thread_park),
    .quiesced_o       (quiesced),
    .config_stop_o    (config_stop),
    .miss_idle_i      (miss_idle),
    .pf_idle_i        (pf_idle),
    .hold_query_set_i (hold_query_set),
    .hold_query_ways_o(hold_query_ways),
    .hold_o           (hold_table),
    .hold_expired_o   (hold_expired),
    .hold_threads_o   (hold_threads),
    .snp_wait_valid_i (snp_wait_valid),
    .snp_wait_line_i  (snp_wait_line)
  );

  assign core_wake_o = wake[NumThreads-1:0];

  // ---------------------------------------------------------------------------
  // STRIDE PREFETCHER
  // ---------------------------------------------------------------------------
  // A thread parked through the registers trains nothing and offers nothing,
  // so it can quiesce. Its passes already in the pipeline still count as busy.
  if (EnablePrefetch) begin : g_prefetch
    thread_mask_t pf_cand_idle;

    mkl1_prefetch #(
      .NumThreads(NumThreads),
      .NumSets   (NumSets),
      .NumWays   (NumWays),
      .NumMshrs  (NumMshrs),
      .SbDepth   (SbDepth),
      .MqDepth   (MqDepth),
      .NumWbb    (NumWbb)
    ) u_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .enable_i        (pf_enable & ~thread_park),
      .distance_i      (pf_distance),
      .train_valid_i   (pf_train_valid),
      .train_i         (pf_train),
      .cand_valid_o    (pf_valid),
      .cand_o          (pf_req),
      .cand_ready_i    (pf_ready),
      .idle_o          (pf_cand_idle),
      .mq_free_i       (mq_free),
      .mshr_spare_i    (mshr_spare),
      .giveback_valid_i(pf_giveback_valid),
      .giveback_i      (pf_giveback)
    );

    assign pf_idle = pf_cand_idle & ~pf_busy;
  end else begin : g_no_prefetch
    assign pf_valid = 1'b0;
    assign pf_req   = '0;
    assign pf_idle  = '1;

    logic unused_prefetch;
    assign unused_prefetch = ^{pf_enable, pf_distance, pf_ready, pf_train_valid, pf_train,
                               pf_busy, mq_free, mshr_spare, pf_giveback_valid, pf_giveback};
  end

  // ---------------------------------------------------------------------------
  // STORE BUFFERS
  // ---------------------------------------------------------------------------
  mkl1_store_buffer #(
    .NumThreads(NumThreads),
    .NumSets   (NumSets),
    .NumWays   (NumWays),
    .NumMshrs  (NumMshrs),
    .SbDepth   (SbDepth),
    .MqDepth   (MqDepth),
    .NumWbb    (NumWbb)
  ) u_store_buffer (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_n),
    .sb_fwd_thread_i          (sb_fwd_thread),
    .sb_fwd_line_i            (sb_fwd_line),
    .sb_fwd_word_i            (sb_fwd_word),
    .sb_fwd_o                 (sb_fwd),
    .sb_write_valid_i         (sb_write_valid),
    .sb_write_i               (sb_write),
    .sb_own_set_valid_i       (sb_own_set_valid),
    .sb_own_set_i             (sb_own_set),
    .sb_own_clear_valid_i     (sb_own_clear_valid),
    .sb_own_clear_i           (sb_own_clear),
    .sb_drain_valid_o         (sb_drain_valid),
    .sb_drain_o               (sb_drain),
    .sb_drain_ready_i         (sb_drain_ready),
    .sb_drain_done_valid_i    (sb_drain_done_valid),
    .sb_drain_done_thread_i   (sb_drain_done_thread),
    .sb_drain_done_entry_i    (sb_drain_done_entry),
    .sb_drain_abort_valid_i   (sb_drain_abort_valid),
    .sb_drain_abort_thread_i  (sb_drain_abort_thread),
    .sb_drain_abort_entry_i   (sb_drain_abort_entry),
    .sb_own_valid_o           (sb_own_valid),
    .sb_own_o                 (sb_own),
    .sb_own_ready_i           (sb_own_ready),
    .sb_own_result_valid_i    (sb_own_result_valid),
    .sb_own_result_i          (sb_own_result),
    .sb_own_result_requested_i(sb_own_result_requested),
    .drain_urgent_i           (drain_urgent),
    .sb_full_o                (sb_full),
    .sb_empty_o               (sb_empty),
    .sb_freed_o               (sb_freed)
  );

  // ---------------------------------------------------------------------------
  // ATOMICS AND REPLACEMENT
  // ---------------------------------------------------------------------------
  mkl1_atomics #(
    .NumThreads(NumThreads)
  ) u_atomics (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .rsv_set_valid_i     (rsv_set_valid),
    .rsv_set_thread_i    (rsv_set_thread),
    .rsv_set_line_i      (rsv_set_line),
    .rsv_set_lost_i      (rsv_set_lost),
    .rsv_sc_valid_i      (rsv_sc_valid),
    .rsv_sc_thread_i     (rsv_sc_thread),
    .rsv_write_valid_i   (rsv_write_valid),
    .rsv_write_thread_i  (rsv_write_thread),
    .rsv_write_line_i    (rsv_write_line),
    .rsv_write_drain_i   (rsv_write_drain),
    .rsv_query_thread_i  (rsv_query_thread),
    .rsv_query_line_i    (rsv_query_line),
    .rsv_query_valid_o   (rsv_query_valid),
    .line_removed_valid_i(line_removed_valid),
    .line_removed_i      (line_removed),
    .amo_op_i            (amo_op),
    .amo_size_i          (amo_size),
    .amo_old_i           (amo_old),
    .amo_operand_i       (amo_operand),
    .amo_result_o        (amo_result)
  );

  mkl1_replace #(
    .NumThreads     (NumThreads),
    .NumSets        (NumSets),
    .NumWays        (NumWays),
    .EnablePartition(EnablePartition)
  ) u_replace (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .repl_set_i        (repl_set),
    .repl_thread_i     (repl_thread),
    .repl_valid_ways_i (repl_valid_ways),
    .repl_exclude_i    (repl_exclude),
    .repl_victim_o     (repl_victim),
    .repl_none_o       (repl_none),
    .repl_touch_valid_i(repl_touch_valid),
    .repl_touch_set_i  (repl_touch_set),
    .repl_touch_way_i  (repl_touch_way),
    .recent_set_i      (state_read_set),
    .recent_way_i      (sweep_way),
    .recent_o          (sweep_way_recent),
    .part_mask_i       (part_mask),
    .way_disabled_i    (alloc_disabled)
  );

  // ---------------------------------------------------------------------------
  // MISS QUEUES AND MSHRS
  // ---------------------------------------------------------------------------
  mkl1_miss_queue #(
    .NumThreads (NumThreads),
    .NumSets    (NumSets),
    .NumWays    (NumWays),
    .NumMshrs   (NumMshrs),
    .SbDepth    (SbDepth),
    .MqDepth    (MqDepth),
    .NumWbb     (NumWbb),
    .PrefetchAge(PrefetchAge)
  ) u_miss_queue (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .miss_valid_i        (miss_valid),
    .miss_i              (miss),
    .arrive_mshr_hit_i   (arrive_mshr_hit),
    .prefetch_ok_o       (prefetch_ok),
    .prefetch_drop_o     (prefetch_drop),
    .miss_match_line_i   (miss_match_line),
    .mq_match_hit_o      (mq_match_hit),
    .mq_match_own_o      (mq_match_own),
    .mq_match_upgrade_o  (mq_match_upgrade),
    .mq_match_way_o      (mq_match_way),
    .mq_match_hw_only_o  (mq_match_hw_only),
    .upgrade_set_i       (upgrade_set),
    .upgrade_ways_o      (upgrade_ways),
    .mq_room_o           (mq_room),
    .mq_demand_free_o    (mq_demand_free),
    .miss_idle_o         (miss_idle),
    .mq_free_o           (mq_free),
    .mshr_spare_o        (mshr_spare),
    .alloc_valid_o       (alloc_valid),
    .alloc_o             (alloc),
    .alloc_own_o         (alloc_own),
    .alloc_ready_i       (alloc_ready),
    .mshr_free_count_i   (mshr_free_count),
    .fill_done_valid_i   (fill_done_valid),
    .fill_done_i         (fill_done),
    .line_removed_valid_i(line_removed_valid),
    .line_removed_i      (line_removed),
    .wbb_free_i          (wbb_free),
    .mshr_wake_valid_o   (mshr_wake_valid),
    .mshr_wake_o         (mshr_wake)
  );

  mkl1_mshr #(
    .NumThreads(NumThreads),
    .NumSets   (NumSets),
    .NumWays   (NumWays),
    .NumMshrs  (NumMshrs),
    .SbDepth   (SbDepth),
    .MqDepth   (MqDepth),
    .NumWbb    (NumWbb)
  ) u_mshr (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .miss_valid_i          (miss_valid),
    .miss_i                (miss),
    .arrive_mshr_hit_o     (arrive_mshr_hit),
    .miss_match_line_i     (miss_match_line),
    .mq_match_hit_i        (mq_match_hit),
    .mq_match_own_i        (mq_match_own),
    .mq_match_upgrade_i    (mq_match_upgrade),
    .mq_match_way_i        (mq_match_way),
    .mq_match_hw_only_i    (mq_match_hw_only),
    .miss_match_o          (miss_match),
    .alloc_valid_i         (alloc_valid),
    .alloc_i               (alloc),
    .alloc_own_i           (alloc_own),
    .alloc_ready_o         (alloc_ready),
    .mshr_free_count_o     (mshr_free_count),
    .mshr_info_o           (mshr_info),
    .req_valid_o           (req_valid),
    .req_o                 (req),
    .req_ready_i           (req_ready),
    .evict_req_valid_o     (evict_req_valid),
    .evict_req_o           (evict_req),
    .evict_req_ready_i     (evict_req_ready),
    .evict_req_done_valid_i(evict_req_done_valid),
    .evict_req_done_tag_i  (evict_req_done_tag),
    .dat_received_valid_i  (dat_received_valid),
    .dat_received_mshr_i   (dat_received_mshr),
    .fill_done_valid_i     (fill_done_valid),
    .fill_done_i           (fill_done),
    .line_removed_valid_i  (line_removed_valid),
    .line_removed_i        (line_removed),
    .owed_reads_i          (owed_reads)
  );

  // ---------------------------------------------------------------------------
  // COHERENCE, LINKS, FILLS AND WRITE-BACKS
  // ---------------------------------------------------------------------------
  mkl1_coherence #(
    .NumThreads(NumThreads),
    .NumSets   (NumSets),
    .NumWays   (NumWays),
    .NumMshrs  (NumMshrs),
    .SbDepth   (SbDepth),
    .MqDepth   (MqDepth),
    .NumWbb    (NumWbb)
  ) u_coherence (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_n),
    .l1_active_o                 (l1_active_o),
    .l2_active_i                 (l2_active_i),
    .l2_req_valid_o              (l2_req_valid_o),
    .l2_req_o                    (l2_req_o),
    .l2_req_credit_i             (l2_req_credit_i),
    .l2_rsp_valid_i              (l2_rsp_valid_i),
    .l2_rsp_i                    (l2_rsp_i),
    .l2_rsp_credit_o             (l2_rsp_credit_o),
    .l2_dat_valid_i              (l2_dat_valid_i),
    .l2_dat_i                    (l2_dat_i),
    .l2_dat_credit_o             (l2_dat_credit_o),
    .l2_snp_valid_i              (l2_snp_valid_i),
    .l2_snp_i                    (l2_snp_i),
    .l2_snp_credit_o             (l2_snp_credit_o),
    .l1_rsp_valid_o              (l1_rsp_valid_o),
    .l1_rsp_o                    (l1_rsp_o),
    .l1_rsp_credit_i             (l1_rsp_credit_i),
    .l1_dat_valid_o              (l1_dat_valid_o),
    .l1_dat_o                    (l1_dat_o),
    .l1_dat_credit_i             (l1_dat_credit_i),
    .links_active_o              (links_active),
    .snp_lookup_valid_o          (snp_lookup_valid),
    .snp_lookup_o                (snp_lookup),
    .snp_lookup_ready_i          (snp_lookup_ready),
    .snp_data_valid_o            (snp_data_valid),
    .snp_data_o                  (snp_data),
    .snp_data_ready_i            (snp_data_ready),
    .snp_result_valid_i          (snp_result_valid),
    .snp_result_i                (snp_result),
    .snp_line_data_i             (snp_line_data),
    .snp_line_poison_i           (snp_line_poison),
    .fill_valid_o                (fill_valid),
    .fill_o                      (fill),
    .fill_data_o                 (fill_data),
    .fill_poison_o               (fill_poison),
    .fill_ready_i                (fill_ready),
    .fill_done_valid_i           (fill_done_valid),
    .fill_done_i                 (fill_done),
    .evict_valid_o               (evict_valid),
    .evict_o                     (evict),
    .evict_ready_i               (evict_ready),
    .evict_done_valid_i          (evict_done_valid),
    .evict_done_i                (evict_done),
    .wbb_match_line_i            (wbb_match_line),
    .wbb_match_o                 (wbb_match),
    .line_removed_valid_i        (line_removed_valid),
    .line_removed_i              (line_removed),
    .owed_o                      (wbb_owed),
    .clean_ack_valid_o           (clean_ack_valid),
    .clean_ack_o                 (clean_ack),
    .mshr_info_i                 (mshr_info),
    .req_valid_i                 (req_valid),
    .req_i                       (req),
    .req_ready_o                 (req_ready),
    .evict_req_valid_i           (evict_req_valid),
    .evict_req_i                 (evict_req),
    .evict_req_ready_o           (evict_req_ready),
    .evict_req_done_valid_o      (evict_req_done_valid),
    .evict_req_done_tag_o        (evict_req_done_tag),
    .dat_received_valid_o        (dat_received_valid),
    .dat_received_mshr_o         (dat_received_mshr),
    .wbb_free_o                  (wbb_free),
    .sweep_evict_req_valid_i     (sweep_evict_req_valid),
    .sweep_evict_req_i           (sweep_evict_req),
    .sweep_evict_req_ready_o     (sweep_evict_req_ready),
    .sweep_evict_req_done_valid_o(sweep_evict_req_done_valid),
    .sweep_evict_req_done_tag_o  (sweep_evict_req_done_tag),
    .hold_i                      (hold_table),
    .snp_wait_valid_o            (snp_wait_valid),
    .snp_wait_line_o             (snp_wait_line),
    .snp_wait_held_o             (snp_wait_held)
  );

  // ---------------------------------------------------------------------------
  // RECONFIGURATION
  // ---------------------------------------------------------------------------
  // Eviction reads owed, queued for a buffer or in one
  assign owed_reads = {maint_owed, wbb_owed};

  mkl1_reconfig #(
    .NumThreads(NumThreads),
    .NumSets   (NumSets),
    .NumWays   (NumWays)
  ) u_reconfig (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_n),
    .way_cmd_valid_i             (way_cmd_valid),
    .way_cmd_way_i               (way_cmd_way),
    .way_cmd_disable_i           (way_cmd_disable),
    .maint_cmd_valid_i           (maint_cmd_valid),
    .maint_cmd_i                 (maint_cmd),
    .maint_cmd_whole_i           (maint_cmd_whole),
    .retire_valid_i              (retire_valid),
    .retire_way_i                (retire_way),
    .retire_ready_o              (retire_ready),
    .retire_done_o               (retire_done),
    .way_busy_o                  (way_busy),
    .way_refused_o               (way_refused),
    .way_enabled_o               (way_enabled),
    .way_disabled_o              (way_disabled),
    .maint_busy_o                (maint_busy),
    .alloc_disabled_o            (alloc_disabled),
    .sweep_valid_o               (sweep_valid),
    .sweep_o                     (sweep),
    .sweep_ready_i               (sweep_ready),
    .maint_result_valid_i        (maint_result_valid),
    .maint_result_i              (maint_result),
    .state_read_set_o            (state_read_set),
    .state_read_i                (state_read),
    .sweep_evict_req_valid_o     (sweep_evict_req_valid),
    .sweep_evict_req_o           (sweep_evict_req),
    .sweep_evict_req_ready_i     (sweep_evict_req_ready),
    .sweep_evict_req_done_valid_i(sweep_evict_req_done_valid),
    .sweep_evict_req_done_tag_i  (sweep_evict_req_done_tag),
    .owed_o                      (maint_owed),
    .touch_valid_i               (repl_touch_valid),
    .touch_set_i                 (repl_touch_set),
    .touch_way_i                 (repl_touch_way),
    .sweep_way_o                 (sweep_way),
    .sweep_way_recent_i          (sweep_way_recent),
    .cbo_valid_i                 (cbo_valid),
    .cbo_thread_i                (cbo_thread),
    .cbo_i                       (cbo),
    .cbo_busy_o                  (cbo_busy),
    .maint_idle_o                (maint_idle)
  );

  // ---------------------------------------------------------------------------
  // ERRORS, COUNTERS AND REGISTERS
  // ---------------------------------------------------------------------------
  always_comb begin
    events = '0;
    if (outcome_valid) begin
      events.access[outcome.thread] = 1'b1;
      unique case (outcome.outcome)
        OutComplete: begin
          if (outcome.op inside {OpLoad, OpStore, OpLr, OpSc, OpAmo}
              && !(miss_valid && miss.thread == outcome.thread)) begin
            events.hit[outcome.thread] = 1'b1;
          end
        end
        OutPark: events.park[outcome.thread] = 1'b1;
        OutReplay: events.replay[outcome.thread] = 1'b1;
        default: ;
      endcase
    end
    // A hardware prefetch is no request of its thread and counts apart
    if (miss_valid && !miss.hw) begin
      events.miss[miss.thread] = 1'b1;
    end
    events.wake = wake;
    events.snoop = l2_snp_valid_i;
    events.snoop_data = l1_rsp_valid_o && l1_rsp_o.op == L1RspSnpResp && l1_rsp_o.data_follows;
    events.fill = fill_done_valid;
    events.writeback = l2_req_valid_o && l2_req_o.op inside {ReqWriteBack, ReqWriteClean};
    events.mshr_merge = miss_valid && miss.merge;
    events.mshr_full = (mshr_free_count == '0);
    events.prefetch_drop = prefetch_drop || core_prefetch_drop;
    events.hold_expiry = hold_expired;
    events.error = err_valid;
    events.pf = pf_events;
    events.word_read = word_read;
    events.ways_read = ways_read;
  end

  mkl1_err_status #(
    .NumThreads    (NumThreads),
    .NumWays       (NumWays),
    .EnableSecded  (EnableSecded),
    .EnableCounters(EnableCounters)
  ) u_err_status (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .err_valid_i       (err_valid),
    .err_i             (err),
    .err_w1c_i         (err_w1c),
    .err_irq_enable_i  (err_irq_enable),
    .retire_threshold_i(retire_threshold),
    .err_status_o      (err_status),
    .err_log_valid_o   (err_log_valid),
    .err_log_o         (err_log),
    .err_count_o       (err_count),
    .err_way_count_o   (err_way_count),
    .irq_o             (irq_o),
    .retire_valid_o    (retire_valid),
    .retire_way_o      (retire_way),
    .retire_ready_i    (retire_ready),
    .retire_done_i     (retire_done),
    .counter_enable_i  (counter_enable),
    .counter_clear_i   (counter_clear),
    .events_i          (events),
    .counter_o         (counter)
  );

  mkl1_apb_regs #(
    .NumThreads     (NumThreads),
    .NumSets        (NumSets),
    .NumWays        (NumWays),
    .NumMshrs       (NumMshrs),
    .EnableSecded   (EnableSecded),
    .EnablePartition(EnablePartition),
    .EnableCounters (EnableCounters),
    .EnablePrefetch (EnablePrefetch)
  ) u_apb_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pwdata_i          (pwdata_i),
    .pstrb_i           (pstrb_i),
    .pprot_i           (pprot_i),
    .pready_o          (pready_o),
    .prdata_o          (prdata_o),
    .pslverr_o         (pslverr_o),
    .part_mask_o       (part_mask),
    .thread_park_o     (thread_park),
    .way_cmd_valid_o   (way_cmd_valid),
    .way_cmd_way_o     (way_cmd_way),
    .way_cmd_disable_o (way_cmd_disable),
    .maint_cmd_valid_o (maint_cmd_valid),
    .maint_cmd_o       (maint_cmd),
    .maint_cmd_whole_o (maint_cmd_whole),
    .err_w1c_o         (err_w1c),
    .err_irq_enable_o  (err_irq_enable),
    .retire_threshold_o(retire_threshold),
    .counter_enable_o  (counter_enable),
    .counter_clear_o   (counter_clear),
    .pf_enable_o       (pf_enable),
    .pf_distance_o     (pf_distance),
    .way_predict_o     (way_predict),
    .links_active_i    (links_active),
    .way_busy_i        (way_busy),
    .way_refused_i     (way_refused),
    .way_enabled_i     (way_enabled),
    .way_disabled_i    (way_disabled),
    .quiesced_i        (quiesced),
    .maint_busy_i      (maint_busy),
    .err_status_i      (err_status),
    .err_log_valid_i   (err_log_valid),
    .err_log_i         (err_log),
    .err_count_i       (err_count),
    .err_way_count_i   (err_way_count),
    .counter_i         (counter)
  );

  logic unused_top;
  assign unused_top = ^{wake, thread_parked};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT_KNOWN(ready_known, core_req_ready_o)
  `MKL1_ASSERT_KNOWN(rsp_valid_known, core_rsp_valid_o)
  `MKL1_ASSERT_KNOWN(link_valid_known, {l2_req_valid_o, l1_rsp_valid_o, l1_dat_valid_o})

endmodule
