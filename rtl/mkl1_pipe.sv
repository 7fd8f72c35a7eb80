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
    parameter bit EnableSecded = 1'b1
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
    input  logic         prefetch_ok_i,
    input  thread_mask_t                mq_demand_free_i,
    output logic                        miss_valid_o,
    output miss_t                       miss_o,
    input  mshr_info_t   [MaxMshrs-1:0] mshr_info_i,
    output set_idx_t                    upgrade_set_o,
    input  way_mask_t                   upgrade_ways_i,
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

    // Atomics
    output logic       rsv_set_valid_o,
    output thread_id_t rsv_set_thread_o,
    output line_addr_t rsv_set_line_o,
    output logic       rsv_sc_valid_o,
    output thread_id_t rsv_sc_thread_o,
    output logic       rsv_write_valid_o,
    output thread_id_t rsv_write_thread_o,
    output line_addr_t rsv_write_line_o,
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
    output err_report_t err_o
);

  `include "mkl1_ecc.svh"

  // ---------------------------------------------------------------------------
  // GEOMETRY AND HELPERS
  // ---------------------------------------------------------------------------
  localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam int unsigned TagWidth = LineAddrWidth - SetBits;
  localparam int unsigned RmwWriteDepth = 8;
  localparam int unsigned RmwLocks = RmwWriteDepth + 2;
  localparam int unsigned ArbLocks = RmwLocks + 2;

  typedef logic [TagWidth-1:0] tag_t;

  // Set bits past the build's count are unused in small builds
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_idx_t set_of(logic [SetIdxWidth-1:0] line_low);
    return set_idx_t'(line_low[SetBits-1:0]);
  endfunction

  function automatic tag_t tag_of(line_addr_t line);
    logic [SetBits-1:0] unused_set;
    unused_set = line[SetBits-1:0];
    return line[LineAddrWidth-1:SetBits];
  endfunction

  function automatic line_addr_t line_from(tag_t tag, set_idx_t set);
    return {tag, set[SetBits-1:0]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic word_idx_t word_of(logic [LineOffsetWidth-1:3] offset_word);
    return offset_word;
  endfunction

  // ---------------------------------------------------------------------------
  // STAGE RECORDS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    main_op_e    kind;
    core_req_t   core;
    snp_req_t    snp;
    fill_req_t   fill;
    evict_pass_t evict;
    sb_own_t     own;
    maint_req_t  maint;
    set_idx_t    set;
  } op_t;

  // Results of S1, registered into S2
  typedef struct packed {
    line_addr_t  line;
    logic        hit;
    way_idx_t    way;
    line_state_t state;
    way_mask_t   parity_error;
    logic        sm_a;
    miss_match_t miss;
    logic        joined;
    wbb_match_t  wbb;
    way_mask_t   held;
    logic        rsv_valid;
    byte_mask_t  fwd_mask;
    word_t       fwd_data;
    logic        coalesce_hit;
    logic        locked;
    way_idx_t    victim;
    logic        victim_none;
    line_state_t victim_state;
    line_addr_t  victim_line;
    code_word_t  word_code;
    ecc_t        syndrome;
  } s1_result_t;

  // ---------------------------------------------------------------------------
  // ARBITER
  // ---------------------------------------------------------------------------
  main_op_e                 arb_main_op;
  side_op_e                 arb_side_op;
  logic                     arb_side_in_main;
  logic                     core_accept;
  logic                     drain_go;
  // The side operation code already carries these two grants
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     rmw_write_go;
  logic                     scrub_go;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     rmw_write_valid;
  way_idx_t                 rmw_write_way;
  word_idx_t                rmw_write_word;
  logic                     rmw_scrub_valid;
  set_idx_t                 rmw_scrub_set;
  way_idx_t                 rmw_scrub_way;
  word_idx_t                rmw_scrub_word;
  logic                     rmw_room;
  logic      [RmwLocks-1:0] rmw_lock_valid;
  set_idx_t  [RmwLocks-1:0] rmw_lock_set;
  word_idx_t [RmwLocks-1:0] rmw_lock_word;
  logic      [ArbLocks-1:0] lock_valid;
  set_idx_t  [ArbLocks-1:0] lock_set;
  word_idx_t [ArbLocks-1:0] lock_word;

  op_t                      s1_q;
  op_t                      s2_q;
  line_addr_t               s1_line;
  line_addr_t               s2_line;
  logic                     s1_remove;
  logic                     s2_remove;
  logic                     s1_rmw;
  logic                     s2_rmw;

  function automatic logic removes(main_op_e kind);
    return kind inside {MainSnpLookup, MainSnpData, MainEvict, MainSweep};
  endfunction

  assign s1_remove = removes(s1_q.kind);
  assign s2_remove = removes(s2_q.kind);
  assign s1_rmw = s1_q.kind == MainCore && s1_q.core.op inside {OpAmo, OpSc};
  assign s2_rmw = s2_q.kind == MainCore && s2_q.core.op inside {OpAmo, OpSc};

  // AMO and SC passes in S1 and S2 lock their word like a side read half
  always_comb begin
    lock_valid = {s2_rmw, s1_rmw, rmw_lock_valid};
    lock_set = {s2_q.set, s1_q.set, rmw_lock_set};
    lock_word = {
      word_of(s2_q.core.offset[LineOffsetWidth-1:3]),
      word_of(s1_q.core.offset[LineOffsetWidth-1:3]),
      rmw_lock_word
    };
  end

  // A drain claims the reservation port at its start, which an AMO or SC in
  // S2 may already be using. Nor does a drain start on a word that a store of
  // its thread in S1 or S2 will write into the store buffer, so that store
  // never joins an entry that is leaving.
  logic drain_offer_valid;
  logic drain_store_clash;

  assign drain_store_clash = (s1_q.kind == MainCore && s1_q.core.op == OpStore
      && s1_q.core.thread == sb_drain_i.thread && s1_line == sb_drain_i.line
      && word_of(s1_q.core.offset[LineOffsetWidth-1:3]) == sb_drain_i.word)
      || (s2_q.kind == MainCore && s2_q.core.op == OpStore
      && s2_q.core.thread == sb_drain_i.thread && s2_line == sb_drain_i.line
      && word_of(s2_q.core.offset[LineOffsetWidth-1:3]) == sb_drain_i.word);
  assign drain_offer_valid = sb_drain_valid_i && !s2_rmw && !drain_store_clash;

  // MAIN OPERATIONS HELD BEHIND S1
  // Line state is read in S1 without the write of the pass in S2. A snoop
  // corrects its S1 answer in S2 from that registered write, and a core
  // access replays on it. The other lookups are not issued behind a pass on
  // their set, so they always read the state that pass leaves.
  logic s1_busy;
  logic evict_hold;
  logic own_hold;
  logic sweep_hold;

  assign s1_busy = s1_q.kind != MainNone;
  assign evict_hold = s1_busy && evict_i.set == s1_q.set;
  assign own_hold = s1_busy && set_of(sb_own_i.line[SetIdxWidth-1:0]) == s1_q.set;
  assign sweep_hold = s1_busy && (sweep_i.by_addr ? set_of(sweep_i.line[SetIdxWidth-1:0])
                                                  : sweep_i.set) == s1_q.set;

  mkl1_pipe_arb #(
      .NumWays  (NumWays),
      .LockSlots(ArbLocks)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_valid_i      (core_req_valid_i),
      .core_reads_word_i (reads_word(core_req_i.op)),
      .core_group_i      (core_req_i.offset[3]),
      .core_ready_o      (core_req_ready_o),
      .core_accept_o     (core_accept),
      .snp_lookup_valid_i(snp_lookup_valid_i),
      .snp_lookup_ready_o(snp_lookup_ready_o),
      .snp_data_valid_i  (snp_data_valid_i),
      .snp_data_set_i    (set_of(snp_data_i.line[SetIdxWidth-1:0])),
      .snp_data_way_i    (snp_data_i.way),
      .snp_data_ready_o  (snp_data_ready_o),
      .fill_valid_i      (fill_valid_i),
      .fill_with_data_i  (fill_i.with_data),
      .fill_way_i        (fill_i.way),
      .fill_ready_o      (fill_ready_o),
      .evict_valid_i     (evict_valid_i),
      .evict_set_i       (evict_i.set),
      .evict_way_i       (evict_i.way),
      .evict_hold_i      (evict_hold),
      .evict_ready_o     (evict_ready_o),
      .own_valid_i       (sb_own_valid_i),
      .own_hold_i        (own_hold),
      .own_ready_o       (sb_own_ready_o),
      .sweep_valid_i     (sweep_valid_i),
      .sweep_hold_i      (sweep_hold),
      .sweep_ready_o     (sweep_ready_o),
      .rmw_write_valid_i (rmw_write_valid),
      .rmw_write_way_i   (rmw_write_way),
      .rmw_write_word_i  (rmw_write_word),
      .rmw_write_go_o    (rmw_write_go),
      .drain_valid_i     (drain_offer_valid),
      .drain_forced_i    (sb_drain_i.forced),
      .drain_full_i      (sb_drain_i.mask == '1),
      .drain_set_i       (set_of(sb_drain_i.line[SetIdxWidth-1:0])),
      .drain_way_i       (sb_drain_i.way),
      .drain_word_i      (sb_drain_i.word),
      .drain_go_o        (drain_go),
      .scrub_valid_i     (rmw_scrub_valid),
      .scrub_set_i       (rmw_scrub_set),
      .scrub_way_i       (rmw_scrub_way),
      .scrub_word_i      (rmw_scrub_word),
      .scrub_go_o        (scrub_go),
      .rmw_room_i        (rmw_room),
      .s1_remove_valid_i (s1_remove),
      .s1_remove_set_i   (s1_q.set),
      .s2_remove_valid_i (s2_remove),
      .s2_remove_set_i   (s2_q.set),
      .lock_valid_i      (lock_valid),
      .lock_set_i        (lock_set),
      .lock_word_i       (lock_word),
      .main_op_o         (arb_main_op),
      .side_op_o         (arb_side_op),
      .side_in_main_o    (arb_side_in_main)
  );

  assign sb_drain_ready_o = drain_go;

  // ---------------------------------------------------------------------------
  // S0
  // ---------------------------------------------------------------------------
  op_t s0_op;

  always_comb begin
    s0_op = '0;
    s0_op.kind = arb_side_in_main ? MainNone : arb_main_op;
    unique case (arb_main_op)
      MainCore: begin
        s0_op.core = core_req_i;
        s0_op.set  = set_idx_t'(core_req_i.offset[PageOffsetWidth-1:LineOffsetWidth])
                     & set_idx_t'(NumSets - 1);
      end
      MainSnpLookup: begin
        s0_op.snp = snp_lookup_i;
        s0_op.set = set_of(snp_lookup_i.line[SetIdxWidth-1:0]);
      end
      MainSnpData: begin
        s0_op.snp = snp_data_i;
        s0_op.set = set_of(snp_data_i.line[SetIdxWidth-1:0]);
      end
      MainFill: begin
        s0_op.fill = fill_i;
        s0_op.set  = set_of(fill_i.line[SetIdxWidth-1:0]);
      end
      MainEvict: begin
        s0_op.evict = evict_i;
        s0_op.set   = evict_i.set;
      end
      MainSbOwn: begin
        s0_op.own = sb_own_i;
        s0_op.set = set_of(sb_own_i.line[SetIdxWidth-1:0]);
      end
      MainSweep: begin
        s0_op.maint = sweep_i;
        s0_op.set   = sweep_i.by_addr ? set_of(sweep_i.line[SetIdxWidth-1:0]) : sweep_i.set;
      end
      default: ;
    endcase
  end

  // TAG AND DATA ACCESS
  logic                                        tag_read;
  logic                                        tag_write;
  logic       [     MaxWays-1:0][TagWidth-1:0] tag_rdata;
  way_mask_t                                   tag_parity_error;
  code_word_t [WordsPerLine-1:0]               fill_code;
  code_word_t [     MaxWays-1:0]               word_rdata;
  code_word_t [WordsPerLine-1:0]               line_rdata;

  assign tag_read = s0_op.kind inside {MainCore, MainSnpLookup, MainSnpData, MainEvict, MainSbOwn,
                                       MainSweep};
  assign tag_write = s0_op.kind == MainFill && fill_i.with_data;

  // TAG REWRITE UNDER SM_A
  // A tag that fails parity on a line under an SM_A MSHR is rewritten from
  // the MSHR's line in the next cycle whose S0 leaves the tag port free. Until
  // then S1 compares that way against the MSHR's tag, or the pending one.
  typedef struct packed {
    logic       valid;
    set_idx_t   set;
    way_idx_t   way;
    line_addr_t line;
  } tag_fix_t;

  tag_fix_t tag_fix_q;
  logic     tag_fix_write;
  logic     tag_fix_start;
  logic     tag_fix_cancel;

  assign tag_fix_write  = tag_fix_q.valid && !tag_read && !tag_write;
  assign tag_fix_cancel = tag_write && s0_op.set == tag_fix_q.set && fill_i.way == tag_fix_q.way;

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
      .wr_valid_i       (tag_write || tag_fix_write),
      .wr_set_i         (SetBits'(tag_write ? s0_op.set : tag_fix_q.set)),
      .wr_way_i         (tag_write ? fill_i.way : tag_fix_q.way),
      .wr_tag_i         (tag_write ? tag_of(fill_i.line) : tag_of(tag_fix_q.line)),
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
      .main_word_read_i(s0_op.kind == MainCore && reads_word(core_req_i.op)),
      .main_line_read_i(s0_op.kind inside {MainSnpData, MainEvict}),
      .main_line_write_i(tag_write),
      .main_set_i(s0_op.set),
      .main_way_i       (s0_op.kind == MainFill ? fill_i.way :
                         s0_op.kind == MainEvict ? evict_i.way : snp_data_i.way),
      .main_word_i(word_of(core_req_i.offset[LineOffsetWidth-1:3])),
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
  // S1
  // ---------------------------------------------------------------------------
  ppn_t                      s1_ppn_q;
  logic                      s1_doomed_q;
  s1_result_t                s1_res;

  line_state_t [MaxWays-1:0] s1_state;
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

  // Tags as S1 compares them. The MSHR's tag stands in for an SM_A way
  // whether or not the stored one fails parity, because the two are equal
  // while the MSHR waits, and this keeps the parity tree off the select.
  way_mask_t               s1_fix_ways;
  tag_t      [MaxWays-1:0] s1_fix_tag;
  tag_t      [MaxWays-1:0] s1_tag;

  always_comb begin
    s1_fix_ways = '0;
    s1_fix_tag  = '0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_info_i[mshr].valid && mshr_info_i[mshr].state == MshrSmA
          && set_of(mshr_info_i[mshr].line[SetIdxWidth-1:0]) == s1_q.set) begin
        s1_fix_ways[mshr_info_i[mshr].way] = 1'b1;
        s1_fix_tag[mshr_info_i[mshr].way]  = tag_of(mshr_info_i[mshr].line);
      end
    end
    if (tag_fix_q.valid && tag_fix_q.set == s1_q.set) begin
      s1_fix_ways[tag_fix_q.way] = 1'b1;
      s1_fix_tag[tag_fix_q.way]  = tag_of(tag_fix_q.line);
    end
    for (int unsigned way = 0; way < MaxWays; way++) begin
      s1_tag[way] = s1_fix_ways[way] ? s1_fix_tag[way] : tag_rdata[way];
    end
  end

  // Line addressed by the pass
  way_idx_t s1_given_way;

  always_comb begin
    s1_given_way = '0;
    unique case (s1_q.kind)
      MainCore: s1_line = {s1_ppn_q, s1_q.core.offset[PageOffsetWidth-1:LineOffsetWidth]};
      MainSnpLookup, MainSnpData: s1_line = s1_q.snp.line;
      MainFill: s1_line = s1_q.fill.line;
      MainSbOwn: s1_line = s1_q.own.line;
      MainEvict: begin
        s1_given_way = s1_q.evict.way;
        s1_line = line_from(s1_tag[s1_q.evict.way], s1_q.set);
      end
      MainSweep: begin
        s1_given_way = s1_q.maint.way;
        s1_line = s1_q.maint.by_addr ? s1_q.maint.line :
            line_from(s1_tag[s1_q.maint.way], s1_q.set);
      end
      default: s1_line = '0;
    endcase
  end

  // Tag compare against the late page index
  way_mask_t s1_valid_ways;
  way_mask_t s1_hit_ways;
  way_mask_t s1_parity_ways;
  logic      s1_by_way;

  assign s1_by_way = s1_q.kind == MainEvict || (s1_q.kind == MainSweep && !s1_q.maint.by_addr);

  always_comb begin
    s1_valid_ways  = '0;
    s1_hit_ways    = '0;
    s1_parity_ways = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      s1_valid_ways[way] = s1_state[way].mesi != MesiI;
      s1_parity_ways[way] = s1_valid_ways[way] && tag_parity_error[way] && !s1_fix_ways[way];
      s1_hit_ways[way] = s1_valid_ways[way] && (!tag_parity_error[way] || s1_fix_ways[way]) &&
          s1_tag[way] == tag_of(s1_line);
    end
    if (s1_by_way) begin
      s1_hit_ways = '0;
      s1_hit_ways[s1_given_way] = s1_valid_ways[s1_given_way];
      s1_parity_ways = '0;
    end
    if (s1_q.kind == MainSnpData) begin
      s1_hit_ways = s1_hit_ways & (way_mask_t'(1) << s1_q.snp.way);
    end
  end

  way_idx_t s1_hit_way;

  always_comb begin
    s1_hit_way = s1_given_way;
    for (int way = int'(NumWays) - 1; way >= 0; way--) begin
      if (s1_hit_ways[way]) s1_hit_way = way_idx_t'(way);
    end
  end

  // The syndrome of every way is formed beside the tag compare, and the hit
  // ways pick word and syndrome directly.
  ecc_t       [MaxWays-1:0] way_syndrome;
  code_word_t               s1_word_code;
  ecc_t                     s1_syndrome;

  always_comb begin
    s1_word_code = '0;
    s1_syndrome  = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      way_syndrome[way] = EnableSecded ? ecc_syndrome(
          word_rdata[way][WordWidth-1:0], word_rdata[way][CodeWidth-1:WordWidth]) : '0;
      if (s1_hit_ways[way]) begin
        s1_word_code |= word_rdata[way];
        s1_syndrome  |= way_syndrome[way];
      end
    end
    for (int unsigned way = NumWays; way < MaxWays; way++) begin
      way_syndrome[way] = '0;
    end
  end

  // QUERIES
  thread_id_t s1_thread;
  way_mask_t  s1_sm_a_ways;
  way_mask_t  s1_upgrade_ways;
  way_mask_t  s1_reserved_ways;
  way_mask_t  s1_evicting_ways;

  assign s1_thread          = s1_q.kind == MainSbOwn ? s1_q.own.thread : s1_q.core.thread;

  assign miss_match_line_o  = s1_line;
  assign upgrade_set_o      = s1_q.set;
  assign wbb_match_line_o   = s1_line;
  assign hold_query_set_o   = s1_q.set;
  assign sb_fwd_thread_o    = s1_q.core.thread;
  assign sb_fwd_line_o      = s1_line;
  assign sb_fwd_word_o      = word_of(s1_q.core.offset[LineOffsetWidth-1:3]);
  assign rsv_query_thread_o = s1_q.core.thread;
  assign rsv_query_line_o   = s1_line;
  assign repl_set_o         = s1_q.set;
  assign repl_thread_o      = s1_thread;

  always_comb begin
    s1_sm_a_ways     = '0;
    s1_reserved_ways = '0;
    s1_evicting_ways = '0;
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_info_i[mshr].valid && mshr_info_i[mshr].state == MshrSmA && set_of(
              mshr_info_i[mshr].line[SetIdxWidth-1:0]
          ) == s1_q.set) begin
        s1_sm_a_ways[mshr_info_i[mshr].way] = 1'b1;
      end
    end
    // The miss queues show an upgrade's way from the cycle after it leaves
    // S2. A core access in S1 in that very cycle replays if it picks it.
    s1_upgrade_ways = upgrade_ways_i;
    // A shared fill in S2 under a waiting store turns its MSHR into an
    // upgrade of the fill's way. A core access that picks that way replays
    // in S2, as on any way the pass ahead wrote.
    for (int unsigned way = 0; way < NumWays; way++) begin
      s1_reserved_ways[way] = s1_state[way].reserved;
      s1_evicting_ways[way] = s1_state[way].evicting;
    end
  end

  assign repl_valid_ways_o = s1_valid_ways | s1_reserved_ways;
  assign repl_exclude_o = s1_reserved_ways | s1_evicting_ways | hold_query_ways_i | s1_sm_a_ways
                          | s1_upgrade_ways | way_disabled_i;

  // S2 EVENTS SEEN BY S1
  // Queries answer from registers, so the S2 pass of this cycle is folded in
  // here: its miss, its store and its reservation changes.
  logic       s2_miss_valid;
  logic       s2_store_fwd;
  byte_mask_t s2_store_mask;
  logic       s2_rsv_write;
  logic       s2_sc_live;

  // A completed SC ends its thread's reservation at the end of S2
  assign s2_sc_live = outcome_valid_o && outcome_o.op == OpSc && outcome_o.outcome == OutComplete;
  logic       s2_rsv_set;

  // An LR read its word in S0, so a write of another thread to its line in
  // its S1 or S2 cycle came after the read and leaves it no reservation.
  logic       s2_rsv_kept;
  logic       s2_rsv_valid;
  logic       s2_rsv_lost;

  byte_mask_t s1_fwd_mask;
  word_t      s1_fwd_data;
  logic       s1_locked;

  always_comb begin
    s1_fwd_mask = sb_fwd_i.mask;
    s1_fwd_data = sb_fwd_i.data;
    if (s2_store_fwd && s2_q.core.thread == s1_q.core.thread && s2_line == s1_line && word_of(
            s2_q.core.offset[LineOffsetWidth-1:3]
        ) == word_of(
            s1_q.core.offset[LineOffsetWidth-1:3]
        )) begin
      s1_fwd_data = merge_bytes(s1_fwd_data, s2_q.core.data, s2_store_mask);
      s1_fwd_mask = s1_fwd_mask | s2_store_mask;
    end

    s1_locked = 1'b0;
    for (int unsigned slot = 0; slot < RmwLocks; slot++) begin
      s1_locked |= rmw_lock_valid[slot] && rmw_lock_set[slot] == s1_q.set
                   && rmw_lock_word[slot] == word_of(s1_q.core.offset[LineOffsetWidth-1:3]);
    end
  end

  always_comb begin
    s1_res = '0;
    s1_res.line = s1_line;
    s1_res.hit = |s1_hit_ways;
    s1_res.way = s1_hit_way;
    s1_res.state = s1_state[s1_hit_way];
    s1_res.parity_error = s1_parity_ways;
    // An upgrade still in a miss queue, or leaving S2 now, counts as SM_A
    s1_res.sm_a = miss_match_i.hit && miss_match_i.state == MshrSmA;
    s1_res.miss = miss_match_i;
    s1_res.joined = miss_match_i.hit;
    s1_res.wbb = wbb_match_i;
    s1_res.held = hold_query_ways_i;
    // The S2 pass and the drain of this cycle are folded in from their
    // registered records in S2
    s1_res.rsv_valid = rsv_query_valid_i;
    s1_res.fwd_mask = s1_fwd_mask;
    s1_res.fwd_data = s1_fwd_data;
    s1_res.coalesce_hit = sb_fwd_i.coalesce_hit;
    s1_res.locked = s1_locked;
    s1_res.victim = repl_victim_i;
    s1_res.victim_none = repl_none_i;
    s1_res.victim_state = s1_state[repl_victim_i];
    s1_res.victim_line = line_from(s1_tag[repl_victim_i], s1_q.set);
    s1_res.word_code = s1_word_code;
    s1_res.syndrome = s1_syndrome;
  end

  // TAG ERRORS SEEN IN S1
  typedef struct packed {
    way_mask_t  fixed_ways;  // SM_A ways that fail parity
    way_idx_t   fix_way;
    line_addr_t fix_line;
    logic       fix_known;   // a rewrite of that way is already pending
    line_addr_t bad_line;    // stored tag and set of the way reported
    logic       bad_dirty;
  } tag_err_t;

  tag_err_t s1_tag_err;
  tag_err_t s2_tag_err_q;
  way_idx_t s1_bad_way;

  always_comb begin
    s1_tag_err = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      s1_tag_err.fixed_ways[way] = !s1_by_way && s1_valid_ways[way] && tag_parity_error[way]
          && s1_fix_ways[way];
    end
    for (int way = int'(NumWays) - 1; way >= 0; way--) begin
      if (s1_tag_err.fixed_ways[way]) s1_tag_err.fix_way = way_idx_t'(way);
    end
    s1_bad_way = s1_tag_err.fix_way;
    for (int way = int'(NumWays) - 1; way >= 0; way--) begin
      if (s1_parity_ways[way]) s1_bad_way = way_idx_t'(way);
    end
    s1_tag_err.fix_line = line_from(s1_tag[s1_tag_err.fix_way], s1_q.set);
    s1_tag_err.fix_known = tag_fix_q.valid && tag_fix_q.set == s1_q.set
        && tag_fix_q.way == s1_tag_err.fix_way;
    s1_tag_err.bad_line = line_from(tag_rdata[s1_bad_way], s1_q.set);
    s1_tag_err.bad_dirty = s1_state[s1_bad_way].mesi == MesiM;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_tag_err_q <= '0;
      tag_fix_q    <= '0;
    end else begin
      s2_tag_err_q <= s1_tag_err;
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
  s1_result_t                     s2_res_q;
  logic                           s2_doomed_q;
  code_word_t  [WordsPerLine-1:0] s2_line_code_q;

  logic                           main_write_valid;
  word_t                          main_write_data;
  logic                           main_write_poison;
  logic                           scrub_req_valid;
  way_idx_t                       scrub_req_way;
  word_idx_t                      scrub_req_word;
  logic                           s2_err_valid;
  err_report_t                    s2_err;
  logic                           rmw_err_valid;
  err_report_t                    rmw_err;

  // Younger requests of a thread whose request parks or replays in S2
  logic                           doom_valid;
  thread_id_t                     doom_thread;

  // A request taken while its thread waits for a wake, or in the cycle its
  // thread's replay is shown, was issued before the core saw that outcome, so
  // it replays too. The re-issue comes from the cycle after the wake.
  thread_mask_t                   wait_wake_q;
  thread_mask_t                   replay_shown_q;
  logic                           accept_doomed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_wake_q    <= '0;
      replay_shown_q <= '0;
    end else begin
      wait_wake_q    <= wait_wake_q & ~wake_i;
      replay_shown_q <= '0;
      if (outcome_valid_o && outcome_o.outcome == OutPark) begin
        wait_wake_q[outcome_o.thread] <= 1'b1;
      end
      if (outcome_valid_o && outcome_o.outcome == OutReplay) begin
        replay_shown_q[outcome_o.thread] <= 1'b1;
      end
    end
  end

  assign accept_doomed = s0_op.kind == MainCore
                         && (wait_wake_q[s0_op.core.thread] || replay_shown_q[s0_op.core.thread]);

  // PASS IN S2 SEEN FROM THE NEXT ONE
  // What the S2 pass of this cycle changed is registered and applied by the
  // pass behind it in its own S2, rather than bypassed into its S1.
  typedef struct packed {
    logic        fill;
    mesi_e       fill_grant;
    logic        write;
    way_idx_t    way;
    line_state_t state;
    logic        miss;
    logic        upgrade;
    way_idx_t    upgrade_way;
    logic        rsv_write;
    logic        sc_live;
    logic        rsv_kept;
    logic        rmw_write;
    thread_id_t  thread;
  } s2_record_t;

  s2_record_t prev_q;
  logic       same_set_q;  // this S2 pass and the one before share a set
  logic       same_line_q;  // and a line
  logic       same_word_q;  // and the word of a core access
  logic       side_written_q;
  set_idx_t   side_written_set_q;
  way_idx_t   side_written_way_q;
  logic       drained_q;  // a drain started in the cycle before
  thread_id_t drained_thread_q;
  line_addr_t drained_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_q             <= '0;
      same_set_q         <= 1'b0;
      same_line_q        <= 1'b0;
      same_word_q        <= 1'b0;
      side_written_q     <= 1'b0;
      side_written_set_q <= '0;
      side_written_way_q <= '0;
      drained_q          <= 1'b0;
      drained_thread_q   <= '0;
      drained_line_q     <= '0;
    end else begin
      prev_q.fill        <= s2_q.kind == MainFill;
      prev_q.fill_grant  <= s2_q.fill.grant;
      prev_q.write       <= state_write_valid;
      prev_q.way         <= state_write_way;
      prev_q.state       <= state_write;
      prev_q.miss        <= s2_miss_valid;
      prev_q.upgrade     <= s2_miss_valid && miss_o.upgrade;
      prev_q.upgrade_way <= miss_o.way;
      prev_q.rsv_write   <= s2_rsv_write;
      prev_q.sc_live     <= s2_sc_live;
      prev_q.rsv_kept    <= s2_rsv_kept;
      prev_q.rmw_write   <= main_write_valid;
      prev_q.thread      <= s2_q.core.thread;
      same_set_q         <= s2_q.kind != MainNone && s1_q.set == s2_q.set;
      same_line_q        <= s2_q.kind != MainNone && s1_line == s2_line;
      same_word_q        <= s2_q.kind == MainCore && s1_q.set == s2_q.set
          && word_of(s1_q.core.offset[LineOffsetWidth-1:3])
          == word_of(s2_q.core.offset[LineOffsetWidth-1:3]);
      side_written_q     <= written_valid;
      side_written_set_q <= written_set;
      side_written_way_q <= written_way;
      drained_q          <= drain_go;
      drained_thread_q   <= sb_drain_i.thread;
      drained_line_q     <= sb_drain_i.line;
    end
  end

  // A snoop takes the state that the pass before it wrote, and a fill of its
  // line ends the MSHR match unless a waiting store goes on to upgrade it.
  logic        prev_touched;
  logic        prev_filled_line;
  logic        snoop_in_s2;
  logic        s2_hit;
  way_idx_t    s2_way;
  line_state_t s2_state;
  miss_match_t s2_miss_match;
  logic        s2_sm_a;
  logic        s2_joined;
  logic        s2_conflict;
  logic        s2_core_lookup;

  assign prev_touched = same_set_q && prev_q.write;
  assign prev_filled_line = same_line_q && prev_q.fill
      && !(s2_res_q.miss.own && prev_q.fill_grant == MesiS);
  assign snoop_in_s2 = s2_q.kind inside {MainSnpLookup, MainSnpData};

  // A side write marks an owned line M. S1 read the state without the side
  // write of its cycle, so S2 applies it to the hit way and to the victim, as
  // the state flops do, instead of replaying. A stream of drains or AMO write
  // halves to a way can then never hold off the access behind them.
  function automatic line_state_t side_applied(line_state_t state);
    line_state_t result;
    result = state;
    if (state.mesi inside {MesiE, MesiM}) begin
      result.mesi = MesiM;
      result.clean_pending = 1'b0;
    end
    return result;
  endfunction

  logic        side_on_set;
  line_state_t s2_victim_state;

  assign side_on_set = side_written_q && side_written_set_q == s2_q.set;
  assign s2_victim_state = side_on_set && side_written_way_q == s2_res_q.victim
      ? side_applied(s2_res_q.victim_state) : s2_res_q.victim_state;

  always_comb begin
    s2_hit   = s2_res_q.hit;
    s2_way   = s2_res_q.way;
    s2_state = s2_res_q.state;
    if (snoop_in_s2) begin
      if (same_line_q && prev_q.fill && prev_q.write
          && (s2_q.kind == MainSnpLookup || prev_q.way == s2_q.snp.way)) begin
        s2_hit   = prev_q.state.mesi != MesiI;
        s2_way   = prev_q.way;
        s2_state = prev_q.state;
      end else if (prev_touched && s2_res_q.hit && prev_q.way == s2_res_q.way) begin
        s2_hit   = prev_q.state.mesi != MesiI;
        s2_state = prev_q.state;
      end
    end
    if (s2_hit && side_on_set && side_written_way_q == s2_way) begin
      s2_state = side_applied(s2_state);
    end
  end

  assign s2_miss_match = prev_filled_line ? '0 : s2_res_q.miss;
  assign s2_sm_a = (s2_res_q.sm_a && !prev_filled_line) || (same_line_q && prev_q.upgrade);

  // The miss one cycle ahead reaches the miss queue only at the end of its S2,
  // after the S1 match of the pass behind. That pass joins it here from the
  // registered record, whichever way the miss ahead reserved.
  logic prev_missed_line;

  assign prev_missed_line = same_line_q && prev_q.miss;
  assign s2_joined = (s2_res_q.joined && !prev_filled_line) || prev_missed_line;

  // A core access replays when the pass before it changed its hit way, filled
  // its missing line, or took the way it would reserve. A miss that joins the
  // miss ahead reserves nothing, so the way that miss took is no conflict.
  assign s2_core_lookup = s2_q.kind == MainCore
      && (memory_op(s2_q.core.op) || s2_q.core.op inside {OpPrefetchR, OpPrefetchW});
  assign s2_conflict = s2_core_lookup && (
      (prev_touched && s2_res_q.hit && prev_q.way == s2_res_q.way)
      || (same_line_q && prev_q.fill && !s2_res_q.hit)
      || (prev_touched && !s2_res_q.hit && !prev_missed_line && prev_q.way == s2_res_q.victim)
      || (same_set_q && prev_q.upgrade && !s2_res_q.hit && prev_q.upgrade_way == s2_res_q.victim));

  // An AMO or SC that writes its word in the pass before locks it. One that
  // replays or fails writes nothing, so a run of them never locks itself.
  logic s2_locked;

  assign s2_locked = s2_res_q.locked || (prev_q.rmw_write && same_word_q);

  // Reservation changes of the pass before, on this line or thread
  logic prev_same_thread;
  logic prev_other_write;

  assign prev_same_thread = prev_q.thread == s2_q.core.thread;
  assign prev_other_write = (prev_q.rsv_write && same_line_q && !prev_same_thread)
      || (drained_q && drained_line_q == s2_line && drained_thread_q != s2_q.core.thread);
  assign s2_rsv_lost = prev_other_write;
  assign s2_rsv_valid = (s2_res_q.rsv_valid && !prev_other_write
                         && !(prev_q.sc_live && prev_same_thread))
                        || (prev_q.rsv_kept && same_line_q && prev_same_thread);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q           <= '0;
      s1_ppn_q       <= '0;
      s1_doomed_q    <= 1'b0;
      s2_q           <= '0;
      s2_res_q       <= '0;
      s2_doomed_q    <= 1'b0;
      s2_line_code_q <= '0;
    end else begin
      s1_q <= s0_op;
      s1_ppn_q <= core_req_ppn_i;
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

  mkl1_pipe_s2 #(
      .NumThreads  (NumThreads),
      .NumWays     (NumWays),
      .EnableSecded(EnableSecded)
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
      .fix_known_i              (s2_tag_err_q.fix_known || tag_fix_q.valid),
      .bad_line_i               (s2_tag_err_q.bad_line),
      .bad_dirty_i              (s2_tag_err_q.bad_dirty),
      .sm_a_i                   (s2_sm_a),
      .miss_match_i             (s2_miss_match),
      .join_i                   (s2_joined),
      .wbb_i                    (s2_res_q.wbb),
      .held_i                   (s2_res_q.held),
      .rsv_valid_i              (s2_rsv_valid),
      .fwd_mask_i               (s2_res_q.fwd_mask),
      .fwd_data_i               (s2_res_q.fwd_data),
      .coalesce_hit_i           (s2_res_q.coalesce_hit),
      .locked_i                 (s2_locked),
      .victim_i                 (s2_res_q.victim),
      .victim_none_i            (s2_res_q.victim_none),
      .victim_state_i           (s2_victim_state),
      .victim_line_i            (s2_res_q.victim_line),
      .word_code_i              (s2_res_q.word_code),
      .syndrome_i               (s2_res_q.syndrome),
      .line_code_i              (s2_line_code_q),
      .fill_data_i              (fill_data_i),
      .fill_poison_i            (fill_poison_i),
      .config_stop_i            (config_stop_i),
      .sb_full_i                (sb_full_i),
      .sb_empty_i               (sb_empty_i),
      .mq_room_i                (mq_room_i),
      .prefetch_ok_i            (prefetch_ok_i),
      .mq_demand_free_i         (mq_demand_free_i),
      .cbo_busy_i               (cbo_busy_i),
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
      .tag_fix_valid_o          (tag_fix_start),
      .err_valid_o              (s2_err_valid),
      .err_o                    (s2_err)
  );

  assign miss_valid_o       = s2_miss_valid;
  assign s2_line            = s2_res_q.line;
  assign cbo_thread_o       = s2_q.core.thread;
  assign s2_rsv_kept = s2_rsv_set && !s2_rsv_lost
      && !(drain_go && sb_drain_i.line == s2_line && sb_drain_i.thread != s2_q.core.thread);

  assign rsv_set_valid_o    = s2_rsv_kept;
  assign rsv_set_thread_o   = s2_q.core.thread;
  assign rsv_set_line_o     = s2_line;

  // RESERVATION WRITES
  // AMO and SC writes report in their S2, drains when they start.
  assign rsv_sc_valid_o     = s2_sc_live;
  assign rsv_sc_thread_o    = s2_q.core.thread;
  assign rsv_write_valid_o  = s2_rsv_write || drain_go;
  assign rsv_write_thread_o = s2_rsv_write ? s2_q.core.thread : sb_drain_i.thread;
  assign rsv_write_line_o   = s2_rsv_write ? s2_line : sb_drain_i.line;

  // ---------------------------------------------------------------------------
  // SIDE OPERATIONS
  // ---------------------------------------------------------------------------

  mkl1_pipe_rmw #(
      .NumSets     (NumSets),
      .EnableSecded(EnableSecded),
      .WriteDepth  (RmwWriteDepth)
  ) u_rmw (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .side_op_i          (arb_side_op),
      .drain_i            (sb_drain_i),
      .write_valid_o      (rmw_write_valid),
      .write_way_o        (rmw_write_way),
      .write_word_o       (rmw_write_word),
      .scrub_valid_o      (rmw_scrub_valid),
      .scrub_set_o        (rmw_scrub_set),
      .scrub_way_o        (rmw_scrub_way),
      .scrub_word_o       (rmw_scrub_word),
      .room_o             (rmw_room),
      .lock_valid_o       (rmw_lock_valid),
      .lock_set_o         (rmw_lock_set),
      .lock_word_o        (rmw_lock_word),
      .main_write_valid_i (main_write_valid),
      .main_write_set_i   (s2_q.set),
      .main_write_way_i   (s2_res_q.way),
      .main_write_word_i  (word_of(s2_q.core.offset[LineOffsetWidth-1:3])),
      .main_write_data_i  (main_write_data),
      .main_write_poison_i(main_write_poison),
      .main_write_thread_i(s2_q.core.thread),
      .main_write_line_i  (s2_line),
      .removed_valid_i    (line_removed_valid_o),
      .removed_set_i      (line_removed_o.set),
      .removed_way_i      (line_removed_o.way),
      .scrub_req_valid_i  (scrub_req_valid),
      .scrub_req_set_i    (s2_q.set),
      .scrub_req_way_i    (scrub_req_way),
      .scrub_req_word_i   (scrub_req_word),
      .side_valid_o       (side_valid),
      .side_write_o       (side_write),
      .side_set_o         (side_set),
      .side_way_o         (side_way),
      .side_word_o        (side_word),
      .side_wdata_o       (side_wdata),
      .side_rdata_i       (side_rdata),
      .drain_done_valid_o (sb_drain_done_valid_o),
      .drain_done_thread_o(sb_drain_done_thread_o),
      .drain_done_entry_o (sb_drain_done_entry_o),
      .drain_abort_valid_o (sb_drain_abort_valid_o),
      .drain_abort_thread_o(sb_drain_abort_thread_o),
      .drain_abort_entry_o (sb_drain_abort_entry_o),
      .written_valid_o    (written_valid),
      .written_set_o      (written_set),
      .written_way_o      (written_way),
      .written_word_o     (written_word),
      .written_line_o     (written_line),
      .written_thread_o   (written_thread),
      .written_data_o     (written_data),
      .written_mask_o     (written_mask),
      .written_by_drain_o (written_by_drain),
      .err_valid_o        (rmw_err_valid),
      .err_o              (rmw_err)
  );

  // ERROR REPORTS
  // The S2 pass reports first. A side read error in the same cycle is
  // dropped from the log, and the word stays poisoned or gets scrubbed anyway.
  assign err_valid_o = s2_err_valid || rmw_err_valid;
  assign err_o = s2_err_valid ? s2_err : rmw_err;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(PipeCoreAcceptIsMain, core_accept |-> arb_main_op == MainCore)
  // An empty slot reads no tags, so its compare sees the last set read
  `MKL1_ASSERT(PipeOneHitWay, s1_q.kind != MainNone |-> $onehot0(s1_hit_ways))
  `MKL1_ASSERT(PipeRspKnown, !$isunknown(core_rsp_valid_o))
  `MKL1_ASSERT(PipeDrainOwned, drain_go |-> sb_drain_valid_i)

endmodule
