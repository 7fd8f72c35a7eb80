// Access pipeline: arbiter, S0 to S2 over the tag, data and line-state arrays.
`include "mkl1_assert.svh"

module mkl1_pipe
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    // Counts of the other units, taken by every unit and unused here
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned SbDepth = DefSbDepth,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter int unsigned NumWbb = DefWbb,
    /* verilator lint_on UNUSEDPARAM */
    parameter bit EnableSecded = 1'b1,
    parameter bit EnablePrefetch = 1'b1,
    parameter int unsigned RmwWriteDepth = 8  // write-half queue, cut only in formal builds
) (
    input logic clk_i,
    input logic rst_ni,

    // Core
    input  logic         core_req_valid_i,
    input  core_req_t    core_req_i,
    input  ppn_t         core_req_ppn_i,
    output logic         core_req_ready_o,
    output logic         core_rsp_valid_o,
    output core_rsp_t    core_rsp_o,
    output logic         outcome_valid_o,
    output s2_outcome_t  outcome_o,
    output logic         outcome_misaligned_o,
    input  thread_mask_t wake_i,
    input  thread_mask_t config_stop_i,

    // Holds
    output set_idx_t  hold_query_set_o,
    input  way_mask_t hold_query_ways_i,

    // Store buffers
    output thread_id_t   sb_fwd_thread_o,
    output line_addr_t   sb_fwd_line_o,
    output word_idx_t    sb_fwd_word_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_fwd_t      sb_fwd_i,                  // draining_hit is for the store buffer itself
    /* verilator lint_on UNUSEDSIGNAL */
    input  thread_mask_t sb_full_i,
    input  thread_mask_t sb_empty_i,
    output logic         sb_write_valid_o,
    output sb_write_t    sb_write_o,
    output logic         sb_own_set_valid_o,
    output line_ref_t    sb_own_set_o,
    output logic         sb_own_clear_valid_o,
    output line_ref_t    sb_own_clear_o,
    input  logic         sb_drain_valid_i,
    input  sb_drain_t    sb_drain_i,
    output logic         sb_drain_ready_o,
    output logic         sb_drain_done_valid_o,
    output thread_id_t   sb_drain_done_thread_o,
    output sb_idx_t      sb_drain_done_entry_o,
    output logic         sb_drain_abort_valid_o,
    output thread_id_t   sb_drain_abort_thread_o,
    output sb_idx_t      sb_drain_abort_entry_o,
    input  logic         sb_own_valid_i,
    input  sb_own_t      sb_own_i,
    output logic         sb_own_ready_o,
    output logic         sb_own_result_valid_o,
    output sb_own_t      sb_own_result_o,
    output logic         sb_own_result_requested_o,

    // Miss queues, MSHRs and write-back buffers
    output line_addr_t                  miss_match_line_o,
    input  miss_match_t                 miss_match_i,
    input  thread_mask_t                mq_room_i,
    input  logic                        prefetch_ok_i,
    input  thread_mask_t                mq_demand_free_i,
    output logic                        miss_valid_o,
    output miss_t                       miss_o,
    output logic                        prefetch_drop_o,
    input  mshr_info_t   [MaxMshrs-1:0] mshr_info_i,
    output set_idx_t                    upgrade_set_o,
    input  way_mask_t                   upgrade_ways_i,
    input  owed_read_t   [OwedReads-1:0] owed_reads_i,
    output line_addr_t                  wbb_match_line_o,
    input  wbb_match_t                  wbb_match_i,

    // Fills and evictions
    input  logic         fill_valid_i,
    input  fill_req_t    fill_i,
    input  line_data_t   fill_data_i,
    input  line_poison_t fill_poison_i,
    output logic         fill_ready_o,
    output logic         fill_done_valid_o,
    output fill_done_t   fill_done_o,
    input  logic         evict_valid_i,
    input  evict_pass_t  evict_i,
    output logic         evict_ready_o,
    output logic         evict_done_valid_o,
    output evict_done_t  evict_done_o,
    input  logic         clean_ack_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_ref_t    clean_ack_i,         // set and way suffice
    /* verilator lint_on UNUSEDSIGNAL */

    // Snoops
    input  logic         snp_lookup_valid_i,
    input  snp_req_t     snp_lookup_i,
    output logic         snp_lookup_ready_o,
    input  logic         snp_data_valid_i,
    input  snp_req_t     snp_data_i,
    output logic         snp_data_ready_o,
    output logic         snp_result_valid_o,
    output snp_result_t  snp_result_o,
    output line_data_t   snp_line_data_o,
    output line_poison_t snp_line_poison_o,
    output logic         line_removed_valid_o,
    output line_ref_t    line_removed_o,

    // Snoops before their data pass, and the threads that holds wait for
    input logic                            snp_arrive_i,
    input line_addr_t                      snp_arrive_line_i,
    input logic         [SnoopEntries-1:0] snp_wait_valid_i,
    input line_addr_t   [SnoopEntries-1:0] snp_wait_line_i,
    input logic         [SnoopEntries-1:0] snp_wait_held_i,
    input thread_mask_t                    hold_threads_i,

    // Atomics
    output logic       rsv_set_valid_o,
    output thread_id_t rsv_set_thread_o,
    output line_addr_t rsv_set_line_o,
    output logic       rsv_set_lost_o,
    output logic       rsv_sc_valid_o,
    output thread_id_t rsv_sc_thread_o,
    output logic       rsv_write_valid_o,
    output thread_id_t rsv_write_thread_o,
    output line_addr_t rsv_write_line_o,
    output logic       rsv_write_drain_o,
    output thread_id_t rsv_query_thread_o,
    output line_addr_t rsv_query_line_o,
    input  logic       rsv_query_valid_i,
    output amo_e       amo_op_o,
    output size_e      amo_size_o,
    output word_t      amo_old_o,
    output word_t      amo_operand_o,
    input  word_t      amo_result_i,

    // Replacement
    output set_idx_t   repl_set_o,
    output thread_id_t repl_thread_o,
    output way_mask_t  repl_valid_ways_o,
    output way_mask_t  repl_exclude_o,
    input  way_idx_t   repl_victim_i,
    input  logic       repl_none_i,
    output logic       repl_touch_valid_o,
    output set_idx_t   repl_touch_set_o,
    output way_idx_t   repl_touch_way_o,

    // Sweeps and maintenance
    input  logic                        sweep_valid_i,
    input  maint_req_t                  sweep_i,
    output logic                        sweep_ready_o,
    output logic                        maint_result_valid_o,
    output maint_result_t               maint_result_o,
    input  set_idx_t                    state_read_set_i,
    output line_state_t   [MaxWays-1:0] state_read_o,
    input  way_mask_t                   way_disabled_i,
    output logic                        cbo_valid_o,
    output thread_id_t                  cbo_thread_o,
    output maint_req_t                  cbo_o,
    input  thread_mask_t                cbo_busy_i,

    // Errors
    output logic        err_valid_o,
    output err_report_t err_o,

    // Stride prefetcher
    input  logic         pf_valid_i,
    input  pf_req_t      pf_i,
    output logic         pf_ready_o,
    output logic         pf_train_valid_o,
    output pf_train_t    pf_train_o,
    output pf_events_t   pf_events_o,
    output thread_mask_t pf_busy_o,

    // Prefetch room and give-back
    input  mq_count_t   [MaxThreads-1:0] mq_free_i,
    input  mshr_count_t                  mshr_spare_i,
    output logic                         pf_giveback_valid_o,
    output pf_req_t                      pf_giveback_o,

    // Way prediction
    input  logic       way_predict_i,
    output logic       word_read_o,
    output way_count_t ways_read_o
);

  `include "mkl1_ecc.svh"

  // ---------------------------------------------------------------------------
  // GEOMETRY
  // ---------------------------------------------------------------------------
  localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam int unsigned TagWidth = LineAddrWidth - SetBits;
  localparam int unsigned RmwLocks = RmwWriteDepth + 2;

  // The set of a line is taken under a mask everywhere
  if ((NumSets & (NumSets - 1)) != 0) begin : g_bad_sets
    $error("NumSets must be a power of two");
  end

  // Set bits past the build's count are unused in small builds
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TagWidth-1:0] tag_of(line_addr_t line);
    logic [SetBits-1:0] unused_set;
    unused_set = line[SetBits-1:0];
    return line[LineAddrWidth-1:SetBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // STAGE RECORDS
  // ---------------------------------------------------------------------------
  pipe_op_t                      s0_op;
  pipe_op_t                      s1_q;
  pipe_op_t                      s2_q;
  line_addr_t                    s1_line;
  line_addr_t                    s2_line;
  ppn_t                          s1_ppn_q;
  logic                          s1_doomed_q;
  s1_result_t                    s1_res;
  s1_result_t                    s2_res_q;
  logic                          s1_sweep_owed;
  logic                          s2_doomed_q;
  code_word_t [WordsPerLine-1:0] s2_line_code_q;
  tag_err_t                      s1_tag_err;
  tag_err_t                      s2_tag_err_q;

  // Side unit
  side_op_e                      arb_side_op;
  logic                          drain_go;
  logic                          rmw_write_valid;
  way_idx_t                      rmw_write_way;
  word_idx_t                     rmw_write_word;
  logic                          rmw_scrub_valid;
  set_idx_t                      rmw_scrub_set;
  way_idx_t                      rmw_scrub_way;
  word_idx_t                     rmw_scrub_word;
  logic                          rmw_room;
  logic                          rmw_core_room;
  logic       [    RmwLocks-1:0] rmw_lock_valid;
  set_idx_t   [    RmwLocks-1:0] rmw_lock_set;
  way_idx_t   [    RmwLocks-1:0] rmw_lock_way;
  word_idx_t  [    RmwLocks-1:0] rmw_lock_word;

  // Core pass in S0 that reads a word of its set, and the ways whose bank it
  // enables (0 without a word read). The formal properties and the cover
  // points read these masks by name.
  logic                          s0_word_read;
  set_idx_t                      s0_core_set;
  way_mask_t                     s0_predict_ways;
  way_mask_t                     s0_read_ways;
  way_mask_t                     s1_read_ways_q;
  way_mask_t                     s2_read_ways_q;

  // Younger requests of a thread whose request parks or replays in S2
  logic                          doom_valid;
  thread_id_t                    doom_thread;
  logic                          accept_doomed;
  logic                          s2_yield;

  // ---------------------------------------------------------------------------
  // S0
  // ---------------------------------------------------------------------------
  mkl1_pipe_s0 #(
      .NumSets       (NumSets),
      .NumWays       (NumWays),
      .RmwLocks      (RmwLocks),
      .EnablePrefetch(EnablePrefetch)
  ) u_s0 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_req_valid_i  (core_req_valid_i),
      .core_req_i        (core_req_i),
      .core_req_ready_o  (core_req_ready_o),
      .snp_lookup_valid_i(snp_lookup_valid_i),
      .snp_lookup_i      (snp_lookup_i),
      .snp_lookup_ready_o(snp_lookup_ready_o),
      .snp_data_valid_i  (snp_data_valid_i),
      .snp_data_i        (snp_data_i),
      .snp_data_ready_o  (snp_data_ready_o),
      .snp_arrive_i      (snp_arrive_i),
      .snp_arrive_line_i (snp_arrive_line_i),
      .snp_wait_valid_i  (snp_wait_valid_i),
      .snp_wait_line_i   (snp_wait_line_i),
      .snp_wait_held_i   (snp_wait_held_i),
      .hold_threads_i    (hold_threads_i),
      .fill_valid_i      (fill_valid_i),
      .fill_i            (fill_i),
      .fill_ready_o      (fill_ready_o),
      .evict_valid_i     (evict_valid_i),
      .evict_i           (evict_i),
      .evict_ready_o     (evict_ready_o),
      .sb_own_valid_i    (sb_own_valid_i),
      .sb_own_i          (sb_own_i),
      .sb_own_ready_o    (sb_own_ready_o),
      .sweep_valid_i     (sweep_valid_i),
      .sweep_i           (sweep_i),
      .sweep_ready_o     (sweep_ready_o),
      .pf_valid_i        (pf_valid_i),
      .pf_i              (pf_i),
      .pf_ready_o        (pf_ready_o),
      .sb_drain_valid_i  (sb_drain_valid_i),
      .sb_drain_i        (sb_drain_i),
      .drain_go_o        (drain_go),
      .rmw_write_valid_i (rmw_write_valid),
      .rmw_write_way_i   (rmw_write_way),
      .rmw_write_word_i  (rmw_write_word),
      .rmw_scrub_valid_i (rmw_scrub_valid),
      .rmw_scrub_set_i   (rmw_scrub_set),
      .rmw_scrub_way_i   (rmw_scrub_way),
      .rmw_scrub_word_i  (rmw_scrub_word),
      .rmw_room_i        (rmw_room),
      .rmw_core_room_i   (rmw_core_room),
      .rmw_lock_valid_i  (rmw_lock_valid),
      .rmw_lock_set_i    (rmw_lock_set),
      .rmw_lock_way_i    (rmw_lock_way),
      .rmw_lock_word_i   (rmw_lock_word),
      .s1_op_i           (s1_q),
      .s1_line_i         (s1_line),
      .s2_op_i           (s2_q),
      .s2_line_i         (s2_line),
      .outcome_valid_i   (outcome_valid_o),
      .outcome_i         (outcome_o),
      .outcome_doomed_i  (s2_doomed_q),
      .wake_i            (wake_i),
      .accept_doomed_o   (accept_doomed),
      .s2_yield_o        (s2_yield),
      .s0_op_o           (s0_op),
      .side_op_o         (arb_side_op)
  );

  assign sb_drain_ready_o = drain_go;
  assign s0_word_read = s0_op.kind == MainCore && reads_word(core_req_i.op);

  // ---------------------------------------------------------------------------
  // TAG AND DATA ARRAYS
  // ---------------------------------------------------------------------------
  logic                                        tag_read;
  logic                                        tag_write;
  logic                                        line_write;
  logic       [     MaxWays-1:0][TagWidth-1:0] tag_rdata;
  way_mask_t                                   tag_parity_error;
  code_word_t [WordsPerLine-1:0]               fill_code;
  code_word_t [     MaxWays-1:0]               word_rdata;
  code_word_t [WordsPerLine-1:0]               line_rdata;

  assign tag_read   = reads_tags(s0_op.kind);
  assign line_write = s0_op.kind == MainFill && fill_i.with_data;

  // A fill without data, the Comp of an upgrade, writes its tag too. The port
  // is free in a fill pass, and this puts right a bad tag under SM_A whose
  // rewrite could not be queued.
  assign tag_write  = s0_op.kind == MainFill;

  // TAG REWRITE UNDER SM_A
  // A tag that fails parity on a line under an SM_A MSHR is rewritten from
  // the MSHR's line in the next cycle whose S0 leaves the tag port free. Until
  // then S1 compares that way against the MSHR's tag, or the pending one.
  tag_fix_t                 tag_fix_q;
  logic                     tag_fix_write;
  logic                     tag_fix_report;
  logic                     tag_fix_start;
  logic                     tag_fix_cancel;
  logic                     tag_fix_known;

  // One rewrite is pending at a time. A bad tag found under another SM_A MSHR
  // meanwhile is reported and marked against its MSHR, so no later lookup
  // reports it again, and the Comp fill of the upgrade writes its tag.
  logic      [MaxMshrs-1:0] tag_seen_q;

  // Way that the pass in S2 may report in this cycle, which S1 passes over
  way_mask_t                tag_s2_ways;

  always_comb begin
    tag_s2_ways = '0;
    if (s2_tag_err_q.fresh_ways[s2_tag_err_q.fix_way] && s2_q.kind != MainPrefetch
        && s2_q.set == s1_q.set) begin
      tag_s2_ways[s2_tag_err_q.fix_way] = 1'b1;
    end
  end

  assign tag_fix_write  = tag_fix_q.valid && !tag_read && !tag_write;
  assign tag_fix_cancel = tag_write && s0_op.set == tag_fix_q.set && fill_i.way == tag_fix_q.way;

  // Tag port write, which the partial tag copy takes too
  logic       tag_wr_valid;
  set_idx_t   tag_wr_set;
  way_idx_t   tag_wr_way;
  line_addr_t tag_wr_line;

  assign tag_wr_valid = tag_write || tag_fix_write;
  assign tag_wr_set   = tag_write ? s0_op.set : tag_fix_q.set;
  assign tag_wr_way   = tag_write ? fill_i.way : tag_fix_q.way;
  assign tag_wr_line  = tag_write ? fill_i.line : tag_fix_q.line;

  always_comb begin
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      fill_code[word] = encode(fill_data_i[word*WordWidth+:WordWidth], fill_poison_i[word]);
    end
  end

  mkl1_tag_array #(
      .NumSets (NumSets),
      .NumWays (NumWays),
      .TagWidth(TagWidth)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_valid_i       (tag_read),
      .rd_set_i         (SetBits'(s0_op.set)),
      .wr_valid_i       (tag_wr_valid),
      .wr_set_i         (SetBits'(tag_wr_set)),
      .wr_way_i         (tag_wr_way),
      .wr_tag_i         (tag_of(tag_wr_line)),
      .rd_tag_o         (tag_rdata),
      .rd_parity_error_o(tag_parity_error)
  );

  logic       side_valid;
  logic       side_write;
  set_idx_t   side_set;
  way_idx_t   side_way;
  word_idx_t  side_word;
  code_word_t side_wdata;
  code_word_t side_rdata;

  mkl1_data_array #(
      .NumSets     (NumSets),
      .NumWays     (NumWays),
      .EnableSecded(EnableSecded)
  ) u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .main_word_read_i(s0_word_read),
      .main_word_ways_i(s0_predict_ways),
      .main_line_read_i(s0_op.kind inside {MainSnpData, MainEvict}),
      .main_line_write_i(line_write),
      .main_set_i(s0_op.set),
      .main_way_i       (s0_op.kind == MainFill ? fill_i.way :
                         s0_op.kind == MainEvict ? evict_i.way : snp_data_i.way),
      .main_word_i(core_req_i.offset[LineOffsetWidth-1:3]),
      .main_line_wdata_i(fill_code),
      .side_valid_i(side_valid),
      .side_write_i(side_write),
      .side_set_i(side_set),
      .side_way_i(side_way),
      .side_word_i(side_word),
      .side_wdata_i(side_wdata),
      .word_rdata_o(word_rdata),
      .line_rdata_o(line_rdata),
      .side_rdata_o(side_rdata)
  );

  // ---------------------------------------------------------------------------
  // LINE STATE
  // ---------------------------------------------------------------------------
  line_state_t [MaxWays-1:0] s1_state;
  way_mask_t                 s0_valid_ways;
  logic                      state_write_valid;
  set_idx_t                  state_write_set;
  way_idx_t                  state_write_way;
  line_state_t               state_write;

  logic                      written_valid;
  set_idx_t                  written_set;
  way_idx_t                  written_way;
  word_idx_t                 written_word;
  line_addr_t                written_line;
  thread_id_t                written_thread;
  word_t                     written_data;
  byte_mask_t                written_mask;
  logic                      written_by_drain;

  mkl1_line_state #(
      .NumSets(NumSets),
      .NumWays(NumWays)
  ) u_state (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rd_set_i          (s1_q.set),
      .rd_state_o        (s1_state),
      .predict_set_i     (s0_core_set),
      .predict_valid_o   (s0_valid_ways),
      .sweep_set_i       (state_read_set_i),
      .sweep_state_o     (state_read_o),
      .wr_valid_i        (state_write_valid),
      .wr_set_i          (state_write_set),
      .wr_way_i          (state_write_way),
      .wr_state_i        (state_write),
      .side_write_valid_i(written_valid),
      .side_write_set_i  (written_set),
      .side_write_way_i  (written_way),
      .clean_ack_valid_i (clean_ack_valid_i),
      .clean_ack_set_i   (clean_ack_i.set),
      .clean_ack_way_i   (clean_ack_i.way)
  );

  // ---------------------------------------------------------------------------
  // WAY PREDICTION
  // ---------------------------------------------------------------------------
  way_count_t                 s1_read_count;
  way_mask_t                  s1_check_ways;
  partial_tag_t [MaxWays-1:0] s1_check_tags;

  // The set of the core request is taken from the port, not from the S0
  // pass, which waits for the arbiter
  assign s0_core_set = set_idx_t'(core_req_i.offset[PageOffsetWidth-1:LineOffsetWidth])
      & set_idx_t'(NumSets - 1);
  assign s0_read_ways = s0_word_read ? s0_predict_ways : '0;

  always_comb begin
    for (int unsigned way = 0; way < MaxWays; way++) begin
      s1_check_ways[way] = s1_state[way].mesi != MesiI && !tag_parity_error[way];
      s1_check_tags[way] = tag_rdata[way][PageLineWidth-SetBits+:PartialTagBits];
    end
  end

  mkl1_way_predict #(
      .NumSets (NumSets),
      .NumWays (NumWays),
      .NumMshrs(NumMshrs)
  ) u_way_predict (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (way_predict_i),
      .lookup_valid_i(s0_word_read),
      .lookup_set_i  (s0_core_set),
      .lookup_tag_i  (core_req_ppn_i[PartialTagBits-1:0]),
      .valid_ways_i  (s0_valid_ways),
      .mshr_info_i   (mshr_info_i),
      .tag_fix_i     (tag_fix_q),
      .s1_op_i       (s1_q),
      .s2_op_i       (s2_q),
      .wr_valid_i    (tag_wr_valid),
      .wr_set_i      (tag_wr_set),
      .wr_way_i      (tag_wr_way),
      .wr_line_i     (tag_wr_line),
      .read_ways_o   (s0_predict_ways),
      .check_valid_i (reads_tags(s1_q.kind)),
      .check_set_i   (s1_q.set),
      .check_ways_i  (s1_check_ways),
      .check_tags_i  (s1_check_tags)
  );

  // Counter events from the registered mask, off the S0 path
  always_comb begin
    s1_read_count = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      s1_read_count += way_count_t'(s1_read_ways_q[way]);
    end
  end

  assign word_read_o = s1_q.kind == MainCore && reads_word(s1_q.core.op);
  assign ways_read_o = s1_read_count;

  // ---------------------------------------------------------------------------
  // S1
  // ---------------------------------------------------------------------------
  // The block-level properties read the hit ways here by name
  /* verilator lint_off UNUSEDSIGNAL */
  way_mask_t  s1_hit_ways;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       s2_store_fwd;
  byte_mask_t s2_store_mask;

  mkl1_pipe_s1 #(
      .NumSets     (NumSets),
      .NumWays     (NumWays),
      .NumMshrs    (NumMshrs),
      .RmwLocks    (RmwLocks),
      .EnableSecded(EnableSecded)
  ) u_s1 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .op_i              (s1_q),
      .ppn_i             (s1_ppn_q),
      .tag_rdata_i       (tag_rdata),
      .tag_parity_error_i(tag_parity_error),
      .state_i           (s1_state),
      .word_rdata_i      (word_rdata),
      .tag_fix_i         (tag_fix_q),
      .tag_seen_i        (tag_seen_q),
      .tag_s2_ways_i     (tag_s2_ways),
      .mshr_info_i       (mshr_info_i),
      .sb_fwd_i          (sb_fwd_i),
      .upgrade_ways_i    (upgrade_ways_i),
      .owed_reads_i      (owed_reads_i),
      .sweep_owed_i      (s1_sweep_owed),
      .sweep_way_i       (s2_res_q.way),
      .hold_query_ways_i (hold_query_ways_i),
      .way_disabled_i    (way_disabled_i),
      .miss_match_i      (miss_match_i),
      .wbb_match_i       (wbb_match_i),
      .rsv_query_valid_i (rsv_query_valid_i),
      .repl_victim_i     (repl_victim_i),
      .repl_none_i       (repl_none_i),
      .rmw_lock_valid_i  (rmw_lock_valid),
      .rmw_lock_set_i    (rmw_lock_set),
      .rmw_lock_way_i    (rmw_lock_way),
      .rmw_lock_word_i   (rmw_lock_word),
      .s2_store_fwd_i    (s2_store_fwd),
      .s2_store_mask_i   (s2_store_mask),
      .s2_core_i         (s2_q.core),
      .s2_line_i         (s2_line),
      .line_o            (s1_line),
      .hit_ways_o        (s1_hit_ways),
      .repl_valid_ways_o (repl_valid_ways_o),
      .repl_exclude_o    (repl_exclude_o),
      .result_o          (s1_res),
      .tag_err_o         (s1_tag_err)
  );

  // Sweep pass in S2 on the set of the pass in S1
  assign s1_sweep_owed = s2_q.kind == MainSweep && s2_res_q.hit && s2_q.set == s1_q.set;

  // Queries of the pass, answered by the units in S1
  assign miss_match_line_o  = s1_line;
  assign upgrade_set_o      = s1_q.set;
  assign wbb_match_line_o   = s1_line;
  assign hold_query_set_o   = s1_q.set;
  assign sb_fwd_thread_o    = s1_q.core.thread;
  assign sb_fwd_line_o      = s1_line;
  assign sb_fwd_word_o      = s1_q.core.offset[LineOffsetWidth-1:3];
  assign rsv_query_thread_o = s1_q.core.thread;
  assign rsv_query_line_o   = s1_line;
  assign repl_set_o         = s1_q.set;

  always_comb begin
    unique case (s1_q.kind)
      MainSbOwn: repl_thread_o = s1_q.own.thread;
      MainPrefetch: repl_thread_o = s1_q.pf.thread;
      default: repl_thread_o = s1_q.core.thread;
    endcase
  end

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q           <= '0;
      s1_ppn_q       <= '0;
      s1_read_ways_q <= '0;
      s2_read_ways_q <= '0;
      s1_doomed_q    <= 1'b0;
      s2_q           <= '0;
      s2_res_q       <= '0;
      s2_doomed_q    <= 1'b0;
      s2_line_code_q <= '0;
    end else begin
      s1_q <= s0_op;
      s1_ppn_q <= core_req_ppn_i;
      s1_read_ways_q <= s0_read_ways;
      s2_read_ways_q <= s1_read_ways_q;
      s1_doomed_q <= (doom_valid && s0_op.kind == MainCore && s0_op.core.thread == doom_thread)
                     || accept_doomed;
      s2_q <= s1_q;
      s2_res_q <= s1_res;
      s2_doomed_q <= s1_doomed_q
                     || (doom_valid && s1_q.kind == MainCore && s1_q.core.thread == doom_thread);
      if (s1_q.kind inside {MainSnpData, MainEvict}) begin
        s2_line_code_q <= line_rdata;
      end
    end
  end

  assign tag_fix_known = s2_tag_err_q.fix_known
      || (tag_fix_q.valid && tag_fix_q.set == s2_q.set && tag_fix_q.way == s2_tag_err_q.fix_way)
      || tag_seen_q[s2_tag_err_q.fix_mshr];
  assign tag_fix_start = tag_fix_report && !tag_fix_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_tag_err_q <= '0;
      tag_fix_q    <= '0;
      tag_seen_q   <= '0;
    end else begin
      s2_tag_err_q <= s1_tag_err;
      for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
        tag_seen_q[mshr] <= tag_seen_q[mshr] && mshr_info_i[mshr].valid
            && mshr_info_i[mshr].state == MshrSmA;
      end
      if (tag_fix_report && tag_fix_q.valid) begin
        tag_seen_q[s2_tag_err_q.fix_mshr] <= 1'b1;
      end
      if (tag_fix_start) begin
        tag_fix_q <= '{
            valid: 1'b1,
            set: s2_q.set,
            way: s2_tag_err_q.fix_way,
            line: s2_tag_err_q.fix_line
        };
      end else if (tag_fix_write || tag_fix_cancel) begin
        tag_fix_q.valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S2
  // ---------------------------------------------------------------------------
  logic        main_write_valid;
  word_t       main_write_data;
  logic        main_write_poison;
  logic        scrub_req_valid;
  way_idx_t    scrub_req_way;
  word_idx_t   scrub_req_word;
  logic        s2_err_valid;
  err_report_t s2_err;
  logic        rmw_err_valid;
  err_report_t rmw_err;

  logic        s2_hit;
  way_idx_t    s2_way;
  line_state_t s2_state;
  line_state_t s2_victim_state;
  miss_match_t s2_miss_match;
  logic        s2_sm_a;
  logic        s2_joined;
  logic        s2_joined_hw_only;
  logic        s2_conflict;
  logic        s2_locked;
  logic        s2_miss_valid;
  logic        s2_rsv_write;
  logic        s2_rsv_set;
  logic        s2_rsv_valid;
  logic        s2_rsv_lost;
  logic        s2_rsv_kept;
  logic        s2_sc_live;
  logic        s2_prefetched;
  logic        s2_clear_prefetched;

  // A completed SC ends its thread's reservation at the end of S2
  assign s2_sc_live = outcome_valid_o && outcome_o.op == OpSc && outcome_o.outcome == OutComplete;

  mkl1_pipe_s2_hazard u_hazard (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s1_op_i            (s1_q),
      .s1_line_i          (s1_line),
      .s2_op_i            (s2_q),
      .s2_line_i          (s2_line),
      .s2_result_i        (s2_res_q),
      .state_write_valid_i(state_write_valid),
      .state_write_way_i  (state_write_way),
      .state_write_i      (state_write),
      .miss_valid_i       (s2_miss_valid),
      .miss_upgrade_i     (miss_o.upgrade),
      .miss_hw_i          (miss_o.hw),
      .miss_way_i         (miss_o.way),
      .rsv_write_i        (s2_rsv_write),
      .rsv_set_i          (s2_rsv_set),
      .sc_live_i          (s2_sc_live),
      .rsv_kept_i         (s2_rsv_kept),
      .rmw_write_i        (main_write_valid),
      .written_valid_i    (written_valid),
      .written_set_i      (written_set),
      .written_way_i      (written_way),
      .drain_go_i         (drain_go),
      .drain_thread_i     (sb_drain_i.thread),
      .drain_line_i       (sb_drain_i.line),
      .hit_o              (s2_hit),
      .way_o              (s2_way),
      .state_o            (s2_state),
      .victim_state_o     (s2_victim_state),
      .miss_match_o       (s2_miss_match),
      .sm_a_o             (s2_sm_a),
      .joined_o           (s2_joined),
      .joined_hw_only_o   (s2_joined_hw_only),
      .conflict_o         (s2_conflict),
      .locked_o           (s2_locked),
      .rsv_valid_o        (s2_rsv_valid),
      .rsv_lost_o         (s2_rsv_lost)
  );

  mkl1_pipe_s2 #(
      .NumThreads    (NumThreads),
      .NumWays       (NumWays),
      .NumMshrs      (NumMshrs),
      .EnableSecded  (EnableSecded),
      .EnablePrefetch(EnablePrefetch)
  ) u_s2 (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .kind_i                   (s2_q.kind),
      .core_i                   (s2_q.core),
      .snp_i                    (s2_q.snp),
      .fill_i                   (s2_q.fill),
      .evict_i                  (s2_q.evict),
      .own_i                    (s2_q.own),
      .maint_i                  (s2_q.maint),
      .pf_i                     (s2_q.pf),
      .set_i                    (s2_q.set),
      .doomed_i                 (s2_doomed_q),
      .conflict_i               (s2_conflict),
      .line_i                   (s2_res_q.line),
      .hit_i                    (s2_hit),
      .way_i                    (s2_way),
      .state_i                  (s2_state),
      .parity_error_i           (s2_res_q.parity_error),
      .fix_ways_i               (s2_tag_err_q.fixed_ways),
      .fix_way_i                (s2_tag_err_q.fix_way),
      .fix_known_i              (tag_fix_known),
      .bad_line_i               (s2_tag_err_q.bad_line),
      .bad_dirty_i              (s2_tag_err_q.bad_dirty),
      .sm_a_i                   (s2_sm_a),
      .upgrade_ways_i           (s2_res_q.upgrade_ways),
      .miss_match_i             (s2_miss_match),
      .join_i                   (s2_joined),
      .joined_hw_only_i         (s2_joined_hw_only),
      .wbb_i                    (s2_res_q.wbb),
      .held_i                   (s2_res_q.held),
      .rsv_valid_i              (s2_rsv_valid),
      .fwd_mask_i               (s2_res_q.fwd_mask),
      .fwd_data_i               (s2_res_q.fwd_data),
      .coalesce_hit_i           (s2_res_q.coalesce_hit),
      .locked_i                 (s2_locked || s2_yield),
      .locked_ways_i            (s2_res_q.locked_ways),
      .victim_i                 (s2_res_q.victim),
      .victim_none_i            (s2_res_q.victim_none),
      .victim_state_i           (s2_victim_state),
      .victim_line_i            (s2_res_q.victim_line),
      .word_code_i              (s2_res_q.word_code),
      .syndrome_i               (s2_res_q.syndrome),
      .line_code_i              (s2_line_code_q),
      .fill_data_i              (fill_data_i),
      .fill_poison_i            (fill_poison_i),
      .prefetched_i             (s2_prefetched),
      .config_stop_i            (config_stop_i),
      .sb_full_i                (sb_full_i),
      .sb_empty_i               (sb_empty_i),
      .mq_room_i                (mq_room_i),
      .prefetch_ok_i            (prefetch_ok_i),
      .mq_demand_free_i         (mq_demand_free_i),
      .cbo_busy_i               (cbo_busy_i),
      .mq_free_i                (mq_free_i),
      .mshr_spare_i             (mshr_spare_i),
      .amo_op_o                 (amo_op_o),
      .amo_size_o               (amo_size_o),
      .amo_old_o                (amo_old_o),
      .amo_operand_o            (amo_operand_o),
      .amo_result_i             (amo_result_i),
      .written_valid_i          (written_valid && written_by_drain),
      .written_thread_i         (written_thread),
      .written_line_i           (written_line),
      .written_word_i           (written_word),
      .written_data_i           (written_data),
      .written_mask_i           (written_mask),
      .core_rsp_valid_o         (core_rsp_valid_o),
      .core_rsp_o               (core_rsp_o),
      .outcome_valid_o          (outcome_valid_o),
      .outcome_o                (outcome_o),
      .doom_valid_o             (doom_valid),
      .doom_thread_o            (doom_thread),
      .state_write_valid_o      (state_write_valid),
      .state_write_set_o        (state_write_set),
      .state_write_way_o        (state_write_way),
      .state_write_o            (state_write),
      .sb_write_valid_o         (sb_write_valid_o),
      .sb_write_o               (sb_write_o),
      .store_fwd_o              (s2_store_fwd),
      .store_mask_o             (s2_store_mask),
      .sb_own_set_valid_o       (sb_own_set_valid_o),
      .sb_own_set_o             (sb_own_set_o),
      .sb_own_clear_valid_o     (sb_own_clear_valid_o),
      .sb_own_clear_o           (sb_own_clear_o),
      .sb_own_result_valid_o    (sb_own_result_valid_o),
      .sb_own_result_o          (sb_own_result_o),
      .sb_own_result_requested_o(sb_own_result_requested_o),
      .miss_valid_o             (s2_miss_valid),
      .miss_o                   (miss_o),
      .fill_done_valid_o        (fill_done_valid_o),
      .fill_done_o              (fill_done_o),
      .evict_done_valid_o       (evict_done_valid_o),
      .evict_done_o             (evict_done_o),
      .snp_result_valid_o       (snp_result_valid_o),
      .snp_result_o             (snp_result_o),
      .snp_line_data_o          (snp_line_data_o),
      .snp_line_poison_o        (snp_line_poison_o),
      .line_removed_valid_o     (line_removed_valid_o),
      .line_removed_o           (line_removed_o),
      .rsv_set_valid_o          (s2_rsv_set),
      .rsv_write_valid_o        (s2_rsv_write),
      .repl_touch_valid_o       (repl_touch_valid_o),
      .repl_touch_set_o         (repl_touch_set_o),
      .repl_touch_way_o         (repl_touch_way_o),
      .maint_result_valid_o     (maint_result_valid_o),
      .maint_result_o           (maint_result_o),
      .cbo_valid_o              (cbo_valid_o),
      .cbo_o                    (cbo_o),
      .rmw_write_valid_o        (main_write_valid),
      .rmw_write_data_o         (main_write_data),
      .rmw_write_poison_o       (main_write_poison),
      .scrub_valid_o            (scrub_req_valid),
      .scrub_way_o              (scrub_req_way),
      .scrub_word_o             (scrub_req_word),
      .prefetch_drop_o          (prefetch_drop_o),
      .tag_fix_valid_o          (tag_fix_report),
      .clear_prefetched_o       (s2_clear_prefetched),
      .pf_train_valid_o         (pf_train_valid_o),
      .pf_train_o               (pf_train_o),
      .pf_events_o              (pf_events_o),
      .pf_giveback_valid_o      (pf_giveback_valid_o),
      .pf_giveback_o            (pf_giveback_o),
      .err_valid_o              (s2_err_valid),
      .err_o                    (s2_err)
  );

  assign miss_valid_o = s2_miss_valid;

  // ---------------------------------------------------------------------------
  // PREFETCHED BITS AND PASSES IN FLIGHT
  // ---------------------------------------------------------------------------
  if (EnablePrefetch) begin : g_prefetched
    mkl1_line_prefetched #(
        .NumSets (NumSets),
        .NumWays (NumWays),
        .NumMshrs(NumMshrs)
    ) u_prefetched (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .set_i            (s2_q.set),
        .way_i            (s2_way),
        .prefetched_o     (s2_prefetched),
        .fill_valid_i     (s2_q.kind == MainFill),
        .fill_way_i       (s2_q.fill.way),
        .fill_mshr_i      (s2_q.fill.mshr),
        .fill_prefetched_i(s2_q.fill.prefetched),
        .clear_valid_i    (s2_clear_prefetched),
        .join_valid_i     (s2_miss_valid && miss_o.merge && s2_miss_match.mshr_hit),
        .join_mshr_i      (s2_miss_match.mshr),
        .mshr_info_i      (mshr_info_i)
    );

    always_comb begin
      pf_busy_o = '0;
      if (pf_valid_i && pf_ready_o) begin
        pf_busy_o[pf_i.thread] = 1'b1;
      end
      if (s1_q.kind == MainPrefetch) begin
        pf_busy_o[s1_q.pf.thread] = 1'b1;
      end
      if (s2_q.kind == MainPrefetch) begin
        pf_busy_o[s2_q.pf.thread] = 1'b1;
      end
    end
  end else begin : g_no_prefetched
    assign s2_prefetched = 1'b0;
    assign pf_busy_o     = '0;

    logic unused_prefetched;
    assign unused_prefetched = s2_clear_prefetched;
  end
  assign s2_line = s2_res_q.line;
  assign cbo_thread_o = s2_q.core.thread;
  assign s2_rsv_kept = s2_rsv_set && !s2_rsv_lost
      && !(drain_go && sb_drain_i.line == s2_line && sb_drain_i.thread != s2_q.core.thread);

  // Misaligned request, for the LR hold
  assign outcome_misaligned_o = misaligned(s2_q.core.size, s2_q.core.offset[2:0]);

  // Every LR that completes without the error flag moves its thread's
  // reservation to its line. A drain of another thread to the line that
  // started after the LR's read leaves the thread no reservation at all.
  assign rsv_set_valid_o = s2_rsv_set;
  assign rsv_set_thread_o = s2_q.core.thread;
  assign rsv_set_line_o = s2_line;
  assign rsv_set_lost_o = !s2_rsv_kept;

  // RESERVATION WRITES
  // AMO and SC writes report in their S2, drains when they start.
  assign rsv_sc_valid_o = s2_sc_live;
  assign rsv_sc_thread_o = s2_q.core.thread;
  assign rsv_write_valid_o = s2_rsv_write || drain_go;
  assign rsv_write_thread_o = s2_rsv_write ? s2_q.core.thread : sb_drain_i.thread;
  assign rsv_write_line_o = s2_rsv_write ? s2_line : sb_drain_i.line;
  assign rsv_write_drain_o = !s2_rsv_write;

  // ---------------------------------------------------------------------------
  // SIDE OPERATIONS
  // ---------------------------------------------------------------------------
  // AMO and SC passes that may push a write half
  logic main_rmw_s1;
  logic main_rmw_s2;

  assign main_rmw_s1 = s1_q.kind == MainCore && s1_q.core.op inside {OpAmo, OpSc};
  assign main_rmw_s2 = s2_q.kind == MainCore && s2_q.core.op inside {OpAmo, OpSc};

  mkl1_pipe_rmw #(
      .NumSets     (NumSets),
      .EnableSecded(EnableSecded),
      .WriteDepth  (RmwWriteDepth)
  ) u_rmw (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .side_op_i           (arb_side_op),
      .drain_i             (sb_drain_i),
      .write_valid_o       (rmw_write_valid),
      .write_way_o         (rmw_write_way),
      .write_word_o        (rmw_write_word),
      .scrub_valid_o       (rmw_scrub_valid),
      .scrub_set_o         (rmw_scrub_set),
      .scrub_way_o         (rmw_scrub_way),
      .scrub_word_o        (rmw_scrub_word),
      .core_ready_i        (core_req_ready_o),
      .main_rmw_s1_i       (main_rmw_s1),
      .main_rmw_s2_i       (main_rmw_s2),
      .room_o              (rmw_room),
      .core_room_o         (rmw_core_room),
      .lock_valid_o        (rmw_lock_valid),
      .lock_set_o          (rmw_lock_set),
      .lock_way_o          (rmw_lock_way),
      .lock_word_o         (rmw_lock_word),
      .main_write_valid_i  (main_write_valid),
      .main_write_set_i    (s2_q.set),
      .main_write_way_i    (s2_res_q.way),
      .main_write_word_i   (s2_q.core.offset[LineOffsetWidth-1:3]),
      .main_write_data_i   (main_write_data),
      .main_write_poison_i (main_write_poison),
      .main_write_thread_i (s2_q.core.thread),
      .main_write_line_i   (s2_line),
      .removed_valid_i     (line_removed_valid_o),
      .removed_set_i       (line_removed_o.set),
      .removed_way_i       (line_removed_o.way),
      .scrub_req_valid_i   (scrub_req_valid),
      .scrub_req_set_i     (s2_q.set),
      .scrub_req_way_i     (scrub_req_way),
      .scrub_req_word_i    (scrub_req_word),
      .side_valid_o        (side_valid),
      .side_write_o        (side_write),
      .side_set_o          (side_set),
      .side_way_o          (side_way),
      .side_word_o         (side_word),
      .side_wdata_o        (side_wdata),
      .side_rdata_i        (side_rdata),
      .drain_done_valid_o  (sb_drain_done_valid_o),
      .drain_done_thread_o (sb_drain_done_thread_o),
      .drain_done_entry_o  (sb_drain_done_entry_o),
      .drain_abort_valid_o (sb_drain_abort_valid_o),
      .drain_abort_thread_o(sb_drain_abort_thread_o),
      .drain_abort_entry_o (sb_drain_abort_entry_o),
      .written_valid_o     (written_valid),
      .written_set_o       (written_set),
      .written_way_o       (written_way),
      .written_word_o      (written_word),
      .written_line_o      (written_line),
      .written_thread_o    (written_thread),
      .written_data_o      (written_data),
      .written_mask_o      (written_mask),
      .written_by_drain_o  (written_by_drain),
      .err_valid_o         (rmw_err_valid),
      .err_o               (rmw_err)
  );

  // ERROR REPORTS
  // The S2 pass reports first. A side read error in the same cycle is
  // dropped from the log, and the word stays poisoned or gets scrubbed anyway.
  assign err_valid_o = s2_err_valid || rmw_err_valid;
  assign err_o = s2_err_valid ? s2_err : rmw_err;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(PipeRspKnown, !$isunknown(core_rsp_valid_o))
  `MKL1_ASSERT(PipePrefetchNoOutcome, s2_q.kind == MainPrefetch |-> !outcome_valid_o)
  `MKL1_ASSERT(PipePrefetchTaken, pf_ready_o |-> pf_valid_i && EnablePrefetch)
  `MKL1_ASSERT(PipePrefetchEvents, pf_events_o.pass == (s2_q.kind == MainPrefetch))

  // Tag errors under SM_A: a lookup that sees one neither pending nor
  // reported makes a report in S2, unless it drops a bad line instead or is
  // a MainPrefetch pass. The way that the pass ahead of it reports in this
  // cycle still looks fresh to S1.
  way_mask_t tag_reported_ways;
  logic      tag_fresh_seen;

  assign tag_reported_ways = tag_fix_report && s2_q.set == s1_q.set
      ? way_mask_t'(1) << s2_tag_err_q.fix_way : '0;
  assign tag_fresh_seen = (s1_tag_err.fresh_ways & ~tag_reported_ways) != '0
      && s1_res.parity_error == '0 && s1_q.kind != MainPrefetch;

  `MKL1_ASSERT(PipeTagErrorReported, tag_fresh_seen |=> s2_err_valid)

  // Way prediction: every word that S1 or S2 uses was read in S0
  logic s1_word_pass;
  logic s2_word_pass;
  logic s2_word_error;

  assign s1_word_pass = s1_q.kind == MainCore && reads_word(s1_q.core.op);
  assign s2_word_pass = s2_q.kind == MainCore && reads_word(s2_q.core.op);
  assign s2_word_error = s2_err_valid && s2_q.kind == MainCore
      && s2_err.kind inside {ErrDataCorrected, ErrDataUncorrectable};

  `MKL1_ASSERT(PipeWordTakenAtPort,
               s0_word_read == (core_req_valid_i && core_req_ready_o && reads_word(core_req_i.op)))
  `MKL1_ASSERT(PipeHitWayRead, s1_word_pass |-> (s1_hit_ways & ~s1_read_ways_q) == '0)
  `MKL1_ASSERT(PipeReadOnlyOnWordPass, !s1_word_pass |-> s1_read_ways_q == '0)
  `MKL1_ASSERT(PipeS2WayRead, s2_word_pass && s2_res_q.hit |-> s2_read_ways_q[s2_res_q.way])
  `MKL1_ASSERT(PipeScrubWayRead,
               scrub_req_valid && s2_q.kind == MainCore |-> s2_read_ways_q[scrub_req_way])
  `MKL1_ASSERT(PipeErrWayRead, s2_word_error |-> s2_read_ways_q[s2_err.way])

`ifndef SYNTHESIS
  // ORDER BEHIND A STOP
  // A core pass that reaches S2 in the three cycles after a live park or
  // replay of its thread in S2 was taken no later than the cycle in which
  // that outcome is shown, so it must replay.
  localparam int unsigned StopWindow = 3;

  logic [1:0] stop_window_q[MaxThreads];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned thread = 0; thread < MaxThreads; thread++) begin
        stop_window_q[thread] <= '0;
      end
    end else begin
      for (int unsigned thread = 0; thread < MaxThreads; thread++) begin
        if (doom_valid && doom_thread == thread_id_t'(thread)) begin
          stop_window_q[thread] <= 2'(StopWindow);
        end else if (stop_window_q[thread] != '0) begin
          stop_window_q[thread] <= stop_window_q[thread] - 2'd1;
        end
      end
    end
  end

  `MKL1_ASSERT(PipeNoneCompleteBehindStop,
               outcome_valid_o && stop_window_q[outcome_o.thread] != '0
               |-> outcome_o.outcome == OutReplay && s2_doomed_q)
`endif

  // No miss reserves a way with an eviction read owed
  way_mask_t s2_owed_ways;

  always_comb begin
    s2_owed_ways = '0;
    for (int unsigned read = 0; read < OwedReads; read++) begin
      if (owed_reads_i[read].valid && owed_reads_i[read].set == s2_q.set) begin
        s2_owed_ways[owed_reads_i[read].way] = 1'b1;
      end
    end
  end

  `MKL1_ASSERT(PipeVictimNotOwed,
               miss_valid_o && !miss_o.merge && !miss_o.upgrade |-> !s2_owed_ways[miss_o.way])

endmodule
