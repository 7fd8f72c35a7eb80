// Way disable and enable sweeps, cache maintenance and clean or invalidate by address.
`include "mkl1_assert.svh"

module mkl1_reconfig
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays
) (
    input logic clk_i,
    input logic rst_ni,

    // Register commands
    input logic way_cmd_valid_i,
    input way_idx_t way_cmd_way_i,
    input logic way_cmd_disable_i,
    input logic maint_cmd_valid_i,
    input maint_req_t maint_cmd_i,
    input logic maint_cmd_whole_i,

    // Retirement requests from the error unit
    input logic retire_valid_i,
    input way_idx_t retire_way_i,
    output logic retire_ready_o,
    output logic retire_done_o,

    // Status
    output logic way_busy_o,
    output logic way_refused_o,
    output way_mask_t way_enabled_o,
    output way_mask_t way_disabled_o,
    output logic maint_busy_o,
    output way_mask_t alloc_disabled_o,

    // Sweep and maintenance passes
    output logic sweep_valid_o,
    output maint_req_t sweep_o,
    input logic sweep_ready_i,
    input logic maint_result_valid_i,
    input maint_result_t maint_result_i,
    output set_idx_t state_read_set_o,
    input line_state_t [MaxWays-1:0] state_read_i,

    // Write-back buffer requests
    output logic sweep_evict_req_valid_o,
    output evict_req_t sweep_evict_req_o,
    input logic sweep_evict_req_ready_i,
    input logic sweep_evict_req_done_valid_i,
    input logic [MshrIdxWidth:0] sweep_evict_req_done_tag_i,
    output owed_read_t [MaintEvictDepth-1:0] owed_o,  // queued eviction reads
    output logic sweep_hold_o,  // the sweep may still queue a line for a buffer

    // Ways used by the pipeline
    input logic touch_valid_i,
    input set_idx_t touch_set_i,
    input way_idx_t touch_way_i,
    input thread_id_t touch_thread_i,
    output way_idx_t sweep_way_o,
    input logic sweep_way_recent_i,  // the way is the most recent of the state read's set
    input logic sweep_way_near_i,  // the tree protects it at all levels but one

    // Clean and invalidate by address from the core
    input logic cbo_valid_i,
    input thread_id_t cbo_thread_i,
    input maint_req_t cbo_i,
    output thread_mask_t cbo_busy_o,
    output thread_mask_t maint_idle_o
);

  localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam int unsigned PassFifoDepth = 4;
  localparam int unsigned PassCntWidth = $clog2(PassFifoDepth + 1);
  localparam int unsigned EvictFifoDepth = MaintEvictDepth;
  localparam int unsigned EvictCntWidth = $clog2(EvictFifoDepth + 1);
  localparam int unsigned WalkEvictCntWidth = 6;
  localparam int unsigned EarlyDeferLimit = (NumSets >= 16) ? NumSets / 8 : 1;
  localparam int unsigned EarlyCntWidth = $clog2(EarlyDeferLimit + 1);
  // Groups of the second lap: sets in use that no thread hit, then one a thread
  localparam int unsigned LapGroups = MaxThreads + 1;
  localparam way_mask_t BuildWays = way_mask_t'((1 << NumWays) - 1);
  localparam thread_mask_t BuildThreads = thread_mask_t'((1 << NumThreads) - 1);
  // Tags of write-back requests: the top bit marks the walker, else a thread
  localparam int unsigned WalkTagBit = MshrIdxWidth;

  typedef enum logic [1:0] {
    OpIdle = 2'd0,
    OpWaySweep = 2'd1,
    OpMaintOne = 2'd2,
    OpMaintAll = 2'd3
  } op_e;

  typedef struct packed {
    logic from_cbo;
    thread_id_t thread;
    maint_kind_e kind;
  } pass_tag_t;

  // ---------------------------------------------------------------------------
  // WAY MASKS AND COMMANDS
  // ---------------------------------------------------------------------------
  op_e op_q;
  maint_req_t op_req_q;
  way_mask_t off_q;
  way_mask_t gone_q;
  logic op_retire_q;
  logic op_finish;

  logic take_way_cmd;
  logic take_retire;
  logic disable_ok;
  way_idx_t disable_way;
  logic start_disable;
  logic start_maint;

  // A retirement is a disable under the register command's rules, so one that
  // meets a busy controller is refused rather than kept waiting. A register
  // command in the same cycle goes first and the retirement is taken next.
  assign take_retire  = retire_valid_i && !way_cmd_valid_i && !maint_cmd_valid_i;
  assign take_way_cmd = way_cmd_valid_i;
  assign disable_way  = take_way_cmd ? way_cmd_way_i : retire_way_i;

  // The last enabled way stays, and a way already off needs no sweep.
  always_comb begin
    way_mask_t remaining;
    remaining = BuildWays & ~off_q;
    remaining[disable_way] = 1'b0;
    disable_ok = (op_q == OpIdle) && (32'(disable_way) < NumWays) && !off_q[disable_way]
                 && (remaining != '0);
  end

  assign start_disable = ((take_way_cmd && way_cmd_disable_i) || take_retire) && disable_ok;
  assign start_maint = maint_cmd_valid_i && (op_q == OpIdle) && !take_way_cmd;
  assign retire_ready_o = take_retire;
  assign way_refused_o = (take_way_cmd && way_cmd_disable_i && !disable_ok)
                         || (take_way_cmd && !way_cmd_disable_i && op_q == OpWaySweep)
                         || (maint_cmd_valid_i && !start_maint)
                         || (take_retire && !disable_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= OpIdle;
      op_req_q <= '0;
      off_q <= '0;
      gone_q <= '0;
      op_retire_q <= 1'b0;
    end else begin
      if (start_disable) begin
        op_q <= OpWaySweep;
        op_req_q <= '0;
        op_req_q.kind <= MaintInval;
        op_req_q.way <= disable_way;
        off_q[disable_way] <= 1'b1;
        op_retire_q <= take_retire && !take_way_cmd;
      end else if (take_way_cmd && !way_cmd_disable_i && op_q != OpWaySweep) begin
        off_q[way_cmd_way_i]  <= 1'b0;
        gone_q[way_cmd_way_i] <= 1'b0;
      end else if (start_maint) begin
        op_q <= maint_cmd_whole_i ? OpMaintAll : OpMaintOne;
        op_req_q <= maint_cmd_i;
      end else if (op_finish) begin
        if (op_q == OpWaySweep) begin
          gone_q[op_req_q.way] <= 1'b1;
        end
        op_q <= OpIdle;
        op_retire_q <= 1'b0;
      end
    end
  end

  assign retire_done_o = op_finish && (op_q == OpWaySweep) && op_retire_q;
  assign way_busy_o = (op_q == OpWaySweep);
  assign maint_busy_o = (op_q == OpMaintOne) || (op_q == OpMaintAll);
  assign alloc_disabled_o = off_q & BuildWays;
  assign way_enabled_o = ~off_q & BuildWays;
  assign way_disabled_o = gone_q & BuildWays;

  // ---------------------------------------------------------------------------
  // CORE CLEAN AND INVALIDATE SLOTS
  // ---------------------------------------------------------------------------
  thread_mask_t cbo_valid_q;
  thread_mask_t cbo_evict_q;
  maint_req_t cbo_req_q[MaxThreads];
  thread_mask_t cbo_issue;
  thread_mask_t cbo_done;
  thread_mask_t cbo_retry;
  thread_mask_t cbo_evict_set;
  thread_mask_t cbo_evict_clear;
  thread_mask_t cbo_inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbo_valid_q <= '0;
      cbo_evict_q <= '0;
      cbo_inflight_q <= '0;
      for (int t = 0; t < MaxThreads; t++) begin
        cbo_req_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < MaxThreads; t++) begin
        if (cbo_valid_i && cbo_thread_i == thread_id_t'(t) && !cbo_valid_q[t]) begin
          cbo_valid_q[t] <= 1'b1;
          cbo_req_q[t]   <= cbo_i;
        end else if (cbo_done[t]) begin
          cbo_valid_q[t] <= 1'b0;
        end
        if (cbo_issue[t]) begin
          cbo_inflight_q[t] <= 1'b1;
        end else if (cbo_done[t] || cbo_retry[t]) begin
          cbo_inflight_q[t] <= 1'b0;
        end
        if (cbo_evict_set[t]) begin
          cbo_evict_q[t] <= 1'b1;
        end else if (cbo_evict_clear[t]) begin
          cbo_evict_q[t] <= 1'b0;
        end
      end
    end
  end

  assign cbo_busy_o   = (cbo_valid_q | cbo_evict_q) & BuildThreads;
  assign maint_idle_o = ~(cbo_valid_q | cbo_evict_q) & BuildThreads;

  // ---------------------------------------------------------------------------
  // WALKER
  // ---------------------------------------------------------------------------
  // The walker reads the line-state flops a set at a time and issues a pass
  // only for a way that holds a line. A reserved way or a skipped line makes
  // it walk again once the passes and write-backs of this walk have drained.
  logic [SetBits-1:0] walk_set_q;
  way_idx_t walk_way_q;
  logic walk_again_q;
  logic walk_end_q;
  logic walk_active;
  line_state_t walk_state;
  logic walk_wants;
  logic walk_pending;
  logic walk_issue;
  logic walk_step;
  logic walk_last;
  logic walk_drained;
  logic walk_restart;

  // A way sweep passes over every set whose line is near the top of its
  // set's PLRU tree or has been hit since the disable began, and sweeps them
  // in a second lap after the last set, the sets last hit by one thread
  // together. A thread that refetches a swept line waits for a write-back
  // buffer for its victim until the sweep's last grant, so its lines are
  // taken late and together. A set passed over costs the walker two cycles,
  // which delays the disable only while fewer than two lines are queued for
  // buffers, so at most EarlyDeferLimit sets are passed over then, and only
  // for a hit or the most recent way, which are fewer.
  logic [NumSets-1:0] used_q;
  thread_id_t [NumSets-1:0] user_q;  // thread that last hit the set's line
  logic [NumSets-1:0] deferred_q;
  logic [EarlyCntWidth-1:0] early_count_q;
  logic defer_early;
  logic defer_open_q;  // first walk of a disable
  logic lap_q;  // second lap over the deferred sets
  logic walk_defer;
  logic [NumSets-1:0] deferred_rest;
  logic deferred_any;
  logic [SetBits-1:0] deferred_first;

  // A walk again visits only the sets where it found a reserved or evicting
  // line or had a pass skipped, in the same way as the second lap.
  logic [NumSets-1:0] again_q;
  logic again_any;
  logic [SetBits-1:0] again_first;

  assign walk_active = (op_q != OpIdle) && !walk_end_q;
  assign state_read_set_o = set_idx_t'(walk_set_q);
  assign sweep_way_o = op_req_q.way;

  // The state read is registered, which keeps the walker's choice off the
  // pipeline's same-cycle state bypass. A set is used one cycle after it is
  // presented.
  line_state_t [MaxWays-1:0] read_state_q;
  logic read_recent_q;
  logic read_near_q;
  logic [SetBits-1:0] read_set_q;
  logic read_ok_q;
  logic walk_fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= '0;
      read_recent_q <= 1'b0;
      read_near_q <= 1'b0;
      read_set_q <= '0;
      read_ok_q <= 1'b0;
    end else begin
      read_state_q <= state_read_i;
      read_recent_q <= sweep_way_recent_i;
      read_near_q <= sweep_way_near_i;
      read_set_q <= walk_set_q;
      read_ok_q <= walk_active;
    end
  end

  assign walk_fresh = read_ok_q && (read_set_q == walk_set_q);
  assign walk_state = read_state_q[walk_way_q];

  assign walk_defer = walk_active && walk_fresh && walk_wants && (op_q == OpWaySweep)
                      && defer_open_q && !lap_q
                      && (defer_early ? (used_q[walk_set_q] || read_recent_q)
                                        && 32'(early_count_q) < EarlyDeferLimit
                                      : used_q[walk_set_q] || read_near_q);

  // LAP ORDER
  // The lap takes the lowest group that has a set left and in it the lowest
  // set. Group 0 holds the sets passed over as recent that no thread has
  // hit since the command, and group t + 1 the sets last hit by thread t.
  logic [LapGroups-1:0][NumSets-1:0] group_sets;
  logic [NumSets-1:0] lap_pick_sets;

  always_comb begin
    deferred_rest = deferred_q;
    deferred_rest[walk_set_q] = 1'b0;
    if (walk_defer) deferred_rest[walk_set_q] = 1'b1;
    for (int g = 0; g < LapGroups; g++) begin
      for (int s = 0; s < NumSets; s++) begin
        if (g == 0) group_sets[g][s] = deferred_rest[s] && !used_q[s];
        else group_sets[g][s] = deferred_rest[s] && used_q[s] && (32'(user_q[s]) == g - 1);
      end
    end
    lap_pick_sets = '0;
    for (int g = LapGroups - 1; g >= 0; g--) begin
      if (group_sets[g] != '0) lap_pick_sets = group_sets[g];
    end
    deferred_any   = deferred_rest != '0;
    deferred_first = '0;
    for (int s = NumSets - 1; s >= 0; s--) begin
      if (lap_pick_sets[s]) deferred_first = SetBits'(s);
    end
  end

  always_comb begin
    again_any   = again_q != '0;
    again_first = '0;
    for (int s = NumSets - 1; s >= 0; s--) begin
      if (again_q[s]) again_first = SetBits'(s);
    end
  end

  always_comb begin
    walk_wants   = 1'b0;
    walk_pending = walk_state.reserved || walk_state.evicting;
    unique case (op_q)
      OpWaySweep: walk_wants = (walk_state.mesi != MesiI) && !walk_state.evicting;
      OpMaintOne, OpMaintAll: begin
        if (op_req_q.kind == MaintClean) begin
          walk_wants = (walk_state.mesi == MesiM) && !walk_state.clean_pending
                       && !walk_state.evicting;
          walk_pending = 1'b0;
        end else begin
          walk_wants   = (walk_state.mesi != MesiI) && !walk_state.evicting;
          walk_pending = 1'b0;
        end
      end
      default: ;
    endcase
  end

  // A maintenance pass by address or by set and way is issued as it stands.
  logic one_shot;
  assign one_shot = (op_q == OpMaintOne);

  always_comb begin
    walk_last = 1'b0;
    unique case (op_q)
      OpWaySweep: walk_last = lap_q || (32'(walk_set_q) == NumSets - 1);
      OpMaintAll: walk_last = (32'(walk_set_q) == NumSets - 1) && (32'(walk_way_q) == NumWays - 1);
      default: walk_last = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // PASS ISSUE
  // ---------------------------------------------------------------------------
  thread_mask_t cbo_ready;
  thread_id_t cbo_pick;
  logic cbo_any;
  thread_id_t cbo_rr_q;
  logic pass_room;
  logic evict_room;

  assign cbo_ready = cbo_valid_q & ~cbo_inflight_q & ~cbo_evict_q & BuildThreads;

  always_comb begin
    cbo_any  = 1'b0;
    cbo_pick = '0;
    for (int k = 0; k < MaxThreads; k++) begin
      thread_id_t t;
      t = thread_id_t'(32'(cbo_rr_q) + 32'(k));
      if (!cbo_any && cbo_ready[t]) begin
        cbo_any  = 1'b1;
        cbo_pick = t;
      end
    end
  end

  logic issue_cbo;
  logic issue_valid;
  maint_req_t issue_req;
  pass_tag_t issue_tag;
  logic issue_load;

  always_comb begin
    issue_valid = 1'b0;
    issue_req   = '0;
    issue_cbo   = 1'b0;
    issue_tag   = '0;
    if (cbo_any) begin
      issue_valid = 1'b1;
      issue_req = cbo_req_q[cbo_pick];
      issue_req.by_addr = 1'b1;
      issue_cbo = 1'b1;
      issue_tag.from_cbo = 1'b1;
      issue_tag.thread = cbo_pick;
      issue_tag.kind = cbo_req_q[cbo_pick].kind;
    end else if (walk_active && (one_shot || (walk_fresh && walk_wants && !walk_defer))) begin
      issue_valid = 1'b1;
      issue_req   = op_req_q;
      if (!one_shot) begin
        issue_req.by_addr = 1'b0;
        issue_req.set = set_idx_t'(walk_set_q);
        issue_req.way = walk_way_q;
      end
      issue_tag.kind = op_req_q.kind;
    end
  end

  // PASS REGISTER
  // Passes leave from a register, so the thread pick and the walker stay out
  // of the pipeline arbiter's paths. The pass in the register counts as in
  // flight for the room checks.
  logic out_valid_q;
  maint_req_t out_req_q;
  pass_tag_t out_tag_q;
  logic out_free;

  assign out_free   = !out_valid_q || sweep_ready_i;
  assign issue_load = issue_valid && out_free && pass_room && evict_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_req_q   <= '0;
      out_tag_q   <= '0;
    end else if (out_free) begin
      out_valid_q <= issue_load;
      if (issue_load) begin
        out_req_q <= issue_req;
        out_tag_q <= issue_tag;
      end
    end
  end

  assign sweep_valid_o = out_valid_q;
  assign sweep_o = out_req_q;

  assign walk_issue = issue_load && !issue_cbo;
  assign walk_step = walk_active && !issue_cbo
                     && (walk_issue || walk_defer || (!one_shot && walk_fresh && !walk_wants));

  always_comb begin
    cbo_issue = '0;
    if (issue_load && issue_cbo) begin
      cbo_issue[cbo_pick] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PASSES IN FLIGHT
  // ---------------------------------------------------------------------------
  logic pass_push;
  logic pass_pop;
  logic pass_empty;
  logic pass_full;
  logic [PassCntWidth-1:0] pass_count;
  pass_tag_t result_tag;
  logic [PassCntWidth-1:0] walk_passes_q;  // walker passes here or in the register

  assign pass_push = sweep_valid_o && sweep_ready_i;
  assign pass_pop  = maint_result_valid_i;
  assign pass_room = (32'(pass_count) + 32'(out_valid_q) < PassFifoDepth);

  mkl1_fifo #(
      .entry_t(pass_tag_t),
      .Depth  (PassFifoDepth)
  ) u_pass_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (pass_push),
      .push_data_i (out_tag_q),
      .pop_i       (pass_pop),
      .head_o      (result_tag),
      .empty_o     (pass_empty),
      .full_o      (pass_full),
      .count_o     (pass_count),
      .slot_valid_o(),
      .slot_o      ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_passes_q <= '0;
    end else begin
      walk_passes_q <= walk_passes_q + PassCntWidth'(walk_issue)
                       - PassCntWidth'(pass_pop && !result_tag.from_cbo);
    end
  end

  // ---------------------------------------------------------------------------
  // RESULTS
  // ---------------------------------------------------------------------------
  logic evict_push;
  evict_req_t evict_entry;

  always_comb begin
    cbo_done = '0;
    cbo_retry = '0;
    cbo_evict_set = '0;
    evict_push = 1'b0;
    evict_entry = '0;
    if (maint_result_valid_i) begin
      evict_entry.set  = maint_result_i.set;
      evict_entry.way  = maint_result_i.way;
      evict_entry.line = maint_result_i.line;
      evict_entry.keep = (result_tag.kind == MaintClean);
      if (result_tag.from_cbo) begin
        evict_entry.src = EvictMaint;
        evict_entry.tag = (MshrIdxWidth + 1)'(result_tag.thread);
        if (maint_result_i.skipped) begin
          cbo_retry[result_tag.thread] = 1'b1;
        end else begin
          cbo_done[result_tag.thread] = 1'b1;
          if (maint_result_i.need_evict) begin
            evict_push = 1'b1;
            cbo_evict_set[result_tag.thread] = 1'b1;
          end
        end
      end else begin
        evict_entry.src = (op_q == OpWaySweep) ? EvictSweep : EvictMaint;
        evict_entry.tag = (MshrIdxWidth + 1)'(1 << WalkTagBit);
        evict_push = maint_result_i.need_evict;
      end
    end
  end

  always_comb begin
    cbo_evict_clear = '0;
    if (sweep_evict_req_done_valid_i && !sweep_evict_req_done_tag_i[WalkTagBit]) begin
      cbo_evict_clear[sweep_evict_req_done_tag_i[ThreadIdWidth-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbo_rr_q <= '0;
    end else if (cbo_issue != '0) begin
      cbo_rr_q <= cbo_pick + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE-BACK QUEUE
  // ---------------------------------------------------------------------------
  // The queue has room for every pass in flight, so a result never waits.
  logic evict_empty;
  logic evict_full;
  logic [EvictCntWidth-1:0] evict_count;
  logic evict_pop;
  logic [WalkEvictCntWidth-1:0] walk_evicts_q;
  logic [EvictFifoDepth-1:0] evict_slot_valid;
  evict_req_t [EvictFifoDepth-1:0] evict_slot;
  logic walk_evict_done;

  assign evict_room = (32'(evict_count) + 32'(pass_count) + 32'(out_valid_q) < EvictFifoDepth);
  assign defer_early = (32'(evict_count) + 32'(pass_count) + 32'(out_valid_q) < 2);
  assign sweep_evict_req_valid_o = !evict_empty;
  assign evict_pop = sweep_evict_req_valid_o && sweep_evict_req_ready_i;
  assign walk_evict_done = sweep_evict_req_done_valid_i && sweep_evict_req_done_tag_i[WalkTagBit];

  // While a way sweep walks or has lines on their way to the queue, other
  // victims keep off the buffers. A victim that took a buffer in a gap of
  // the sweep would hold it for a whole turn, which the disable cannot spare.
  assign sweep_hold_o = (op_q == OpWaySweep) && (!walk_end_q || walk_passes_q != '0 || !evict_empty);

  mkl1_fifo #(
      .entry_t(evict_req_t),
      .Depth  (EvictFifoDepth)
  ) u_evict_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (evict_push),
      .push_data_i (evict_entry),
      .pop_i       (evict_pop),
      .head_o      (sweep_evict_req_o),
      .empty_o     (evict_empty),
      .full_o      (evict_full),
      .count_o     (evict_count),
      .slot_valid_o(evict_slot_valid),
      .slot_o      (evict_slot)
  );

  // Every queued read is owed on its way, so no miss takes the way before it
  always_comb begin
    for (int slot = 0; slot < EvictFifoDepth; slot++) begin
      owed_o[slot].valid = evict_slot_valid[slot];
      owed_o[slot].set   = evict_slot[slot].set;
      owed_o[slot].way   = evict_slot[slot].way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_evicts_q <= '0;
    end else begin
      walk_evicts_q <= walk_evicts_q
                       + WalkEvictCntWidth'(evict_push && !result_tag.from_cbo)
                       - WalkEvictCntWidth'(walk_evict_done);
    end
  end

  // ---------------------------------------------------------------------------
  // WALK PROGRESS
  // ---------------------------------------------------------------------------
  // An evicted line leaves the way with its eviction read, so only a skipped
  // line needs another walk.
  logic walk_result_again;
  assign walk_result_again = maint_result_valid_i && !result_tag.from_cbo && maint_result_i.skipped;

  logic walk_result_any;
  assign walk_result_any = maint_result_valid_i && !result_tag.from_cbo;
  assign walk_drained = walk_end_q && (walk_passes_q == '0) && !walk_result_any
                        && (walk_evicts_q == '0) && !evict_push;

  // A way sweep walks until a walk finds nothing to do. A maintenance walk runs
  // once, and again only for lines it had to skip.
  assign walk_restart = walk_drained && walk_again_q;
  assign op_finish = walk_drained && !walk_again_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_set_q   <= '0;
      walk_way_q   <= '0;
      walk_again_q <= 1'b0;
      walk_end_q   <= 1'b0;
    end else begin
      if (start_disable) begin
        walk_set_q   <= '0;
        walk_way_q   <= disable_way;
        walk_again_q <= 1'b0;
        walk_end_q   <= 1'b0;
      end else if (start_maint) begin
        walk_set_q   <= maint_cmd_whole_i ? '0 : SetBits'(maint_cmd_i.set);
        walk_way_q   <= maint_cmd_whole_i ? '0 : maint_cmd_i.way;
        walk_again_q <= 1'b0;
        walk_end_q   <= 1'b0;
      end else if (walk_restart) begin
        walk_set_q   <= (op_q == OpWaySweep) ? again_first : '0;
        walk_way_q   <= (op_q == OpWaySweep) ? op_req_q.way : '0;
        walk_again_q <= 1'b0;
        walk_end_q   <= 1'b0;
      end else begin
        if (walk_step) begin
          if (walk_last && op_q == OpWaySweep && deferred_any) begin
            walk_set_q <= deferred_first;
          end else if (walk_last) begin
            walk_end_q <= 1'b1;
          end else if (op_q == OpMaintAll && 32'(walk_way_q) != NumWays - 1) begin
            walk_way_q <= walk_way_q + 1'b1;
          end else begin
            walk_way_q <= (op_q == OpMaintAll) ? '0 : walk_way_q;
            walk_set_q <= walk_set_q + 1'b1;
          end
          if (walk_fresh && walk_pending && op_q == OpWaySweep) begin
            walk_again_q <= 1'b1;
          end
        end
        if (walk_result_again) begin
          walk_again_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      user_q <= '0;
      deferred_q <= '0;
      early_count_q <= '0;
      defer_open_q <= 1'b0;
      lap_q <= 1'b0;
    end else if (start_disable) begin
      used_q <= '0;
      user_q <= '0;
      deferred_q <= '0;
      early_count_q <= '0;
      defer_open_q <= 1'b1;
      lap_q <= 1'b0;
    end else begin
      if (touch_valid_i && op_q == OpWaySweep && touch_way_i == op_req_q.way) begin
        used_q[SetBits'(touch_set_i)] <= 1'b1;
        user_q[SetBits'(touch_set_i)] <= touch_thread_i;
      end
      if (walk_step && op_q == OpWaySweep) begin
        deferred_q <= deferred_rest;
        if (walk_defer && defer_early) begin
          early_count_q <= early_count_q + 1'b1;
        end
        if (walk_last) begin
          lap_q <= deferred_any;
          defer_open_q <= 1'b0;
        end
      end
      if (walk_restart && op_q == OpWaySweep) begin
        deferred_q <= again_q;
        lap_q <= again_any;
        defer_open_q <= 1'b0;
      end else if (walk_restart || op_finish) begin
        lap_q <= 1'b0;
        defer_open_q <= 1'b0;
      end
    end
  end

  // Sets to walk again. A set leaves the mask when the walk reaches it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      again_q <= '0;
    end else if (start_disable || start_maint || walk_restart) begin
      again_q <= '0;
    end else if (op_q == OpWaySweep) begin
      if (walk_step && walk_fresh && walk_pending) begin
        again_q[walk_set_q] <= 1'b1;
      end
      if (walk_result_again) begin
        again_q[SetBits'(maint_result_i.set)] <= 1'b1;
      end
    end
  end

  logic unused_result;
  assign unused_result = ^{maint_result_i.hit, maint_result_i.old_state};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(cbo_slot_free, cbo_valid_i |-> !cbo_valid_q[cbo_thread_i] && !cbo_evict_q[cbo_thread_i])
  `MKL1_ASSERT(result_has_pass, maint_result_valid_i |-> !pass_empty)
  `MKL1_ASSERT(evict_queue_no_overflow, evict_push |-> (!evict_full || evict_pop))
  `MKL1_ASSERT(walk_passes_in_flight, 32'(walk_passes_q) <= 32'(pass_count) + 32'(out_valid_q))
  `MKL1_ASSERT(pass_push_has_room, pass_push |-> !pass_full || pass_pop)
  `MKL1_ASSERT(pass_held_steady, sweep_valid_o && !sweep_ready_i |=> sweep_valid_o && $stable
                                 (sweep_o))
  `MKL1_ASSERT(last_way_stays, (alloc_disabled_o & BuildWays) != BuildWays)
  `MKL1_ASSERT(disabled_way_not_allocated, (gone_q & ~off_q) == '0)
  `MKL1_ASSERT(swept_way_not_allocated, op_q == OpWaySweep |-> off_q[op_req_q.way])
  `MKL1_ASSERT(deferred_swept, walk_end_q && op_q == OpWaySweep |-> deferred_q == '0 && !lap_q)
  `MKL1_ASSERT(defer_within_limit, 32'(early_count_q) <= EarlyDeferLimit)
  `MKL1_ASSERT(again_marked, walk_restart && op_q == OpWaySweep |-> again_any)
  `MKL1_ASSERT(again_only_in_sweep, again_q != '0 |-> op_q == OpWaySweep)
  `MKL1_ASSERT(lap_only_in_sweep, lap_q |-> op_q == OpWaySweep)
  `MKL1_ASSERT(walk_evicts_no_underflow, walk_evict_done |-> (walk_evicts_q != '0 || evict_push))

endmodule
