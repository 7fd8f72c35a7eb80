// Pipeline S2: what the pass ahead changed, applied to the S1 results of the pass in S2.
`include "mkl1_assert.svh"

module mkl1_pipe_s2_hazard
  import mkl1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Passes in S1 and S2, whole records of which a few fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t   s1_op_i,
    input line_addr_t s1_line_i,
    input pipe_op_t   s2_op_i,
    input line_addr_t s2_line_i,
    input s1_result_t s2_result_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // What the S2 pass of this cycle does
    input logic        state_write_valid_i,
    input way_idx_t    state_write_way_i,
    input line_state_t state_write_i,
    input logic        miss_valid_i,
    input logic        miss_upgrade_i,
    input logic        miss_hw_i,
    input way_idx_t    miss_way_i,
    input logic        rsv_write_i,
    input logic        rsv_set_i,
    input logic        sc_live_i,
    input logic        rsv_kept_i,
    input logic        rmw_write_i,

    // Side writes and drain starts of this cycle
    input logic       written_valid_i,
    input set_idx_t   written_set_i,
    input way_idx_t   written_way_i,
    input logic       drain_go_i,
    input thread_id_t drain_thread_i,
    input line_addr_t drain_line_i,

    // S1 results as S2 takes them
    output logic        hit_o,
    output way_idx_t    way_o,
    output line_state_t state_o,
    output line_state_t victim_state_o,
    output miss_match_t miss_match_o,
    output logic        sm_a_o,
    output logic        joined_o,
    output logic        joined_hw_only_o,  // what it joins was made by a MainPrefetch pass alone
    output logic        conflict_o,        // the pass ahead changed what S1 read
    output logic        locked_o,
    output logic        rsv_valid_o,
    output logic        rsv_lost_o
);

  // ---------------------------------------------------------------------------
  // PASS AHEAD
  // ---------------------------------------------------------------------------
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
    logic        hw;
    way_idx_t    upgrade_way;
    logic        rsv_write;
    logic        rsv_set;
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
      prev_q.fill <= s2_op_i.kind == MainFill;
      prev_q.fill_grant <= s2_op_i.fill.grant;
      prev_q.write <= state_write_valid_i;
      prev_q.way <= state_write_way_i;
      prev_q.state <= state_write_i;
      prev_q.miss <= miss_valid_i;
      prev_q.upgrade <= miss_valid_i && miss_upgrade_i;
      prev_q.hw <= miss_valid_i && miss_hw_i;
      prev_q.upgrade_way <= miss_way_i;
      prev_q.rsv_write <= rsv_write_i;
      prev_q.rsv_set <= rsv_set_i;
      prev_q.sc_live <= sc_live_i;
      prev_q.rsv_kept <= rsv_kept_i;
      prev_q.rmw_write <= rmw_write_i;
      prev_q.thread <= s2_op_i.core.thread;
      same_set_q <= s2_op_i.kind != MainNone && s1_op_i.set == s2_op_i.set;
      same_line_q <= s2_op_i.kind != MainNone && s1_line_i == s2_line_i;
      same_word_q <= s2_op_i.kind == MainCore && s1_op_i.set == s2_op_i.set
          && s1_op_i.core.offset[LineOffsetWidth-1:3] == s2_op_i.core.offset[LineOffsetWidth-1:3];
      side_written_q <= written_valid_i;
      side_written_set_q <= written_set_i;
      side_written_way_q <= written_way_i;
      drained_q <= drain_go_i;
      drained_thread_q <= drain_thread_i;
      drained_line_q <= drain_line_i;
    end
  end

  // ---------------------------------------------------------------------------
  // HIT, WAY AND STATE
  // ---------------------------------------------------------------------------
  // A snoop takes the state that the pass before it wrote, and a fill of its
  // line ends the MSHR match unless a waiting store goes on to upgrade it.
  logic prev_touched;
  logic prev_filled_line;
  logic snoop_in_s2;

  assign prev_touched = same_set_q && prev_q.write;
  assign prev_filled_line = same_line_q && prev_q.fill
      && !(s2_result_i.miss.own && prev_q.fill_grant == MesiS);
  assign snoop_in_s2 = s2_op_i.kind inside {MainSnpLookup, MainSnpData};

  // A side write marks an owned line M. S1 read the state without the side
  // write of its cycle, so S2 applies it to the hit way and to the victim, as
  // the state flops do, instead of replaying. A stream of drains or AMO write
  // halves to a way can then never hold off the access behind them.
  logic side_on_set;

  assign side_on_set = side_written_q && side_written_set_q == s2_op_i.set;
  assign victim_state_o = side_on_set && side_written_way_q == s2_result_i.victim ? side_written(
      s2_result_i.victim_state
  ) : s2_result_i.victim_state;

  always_comb begin
    hit_o   = s2_result_i.hit;
    way_o   = s2_result_i.way;
    state_o = s2_result_i.state;
    if (snoop_in_s2) begin
      if (same_line_q && prev_q.fill && prev_q.write
          && (s2_op_i.kind == MainSnpLookup || prev_q.way == s2_op_i.snp.way)) begin
        hit_o   = prev_q.state.mesi != MesiI;
        way_o   = prev_q.way;
        state_o = prev_q.state;
      end else if (prev_touched && s2_result_i.hit && prev_q.way == s2_result_i.way) begin
        hit_o   = prev_q.state.mesi != MesiI;
        state_o = prev_q.state;
      end
    end
    if (hit_o && side_on_set && side_written_way_q == way_o) begin
      state_o = side_written(state_o);
    end
  end

  // ---------------------------------------------------------------------------
  // MISS MATCH AND CONFLICTS
  // ---------------------------------------------------------------------------
  assign miss_match_o = prev_filled_line ? '0 : s2_result_i.miss;
  assign sm_a_o = (s2_result_i.sm_a && !prev_filled_line) || (same_line_q && prev_q.upgrade);

  // The miss one cycle ahead reaches the miss queue only at the end of its S2,
  // after the S1 match of the pass behind. That pass joins it here from the
  // registered record, whichever way the miss ahead reserved.
  logic prev_missed_line;

  assign prev_missed_line = same_line_q && prev_q.miss;
  assign joined_o = (s2_result_i.joined && !prev_filled_line) || prev_missed_line;

  // The miss one cycle ahead on this line is not in the S1 match yet. From a
  // MainPrefetch pass it made an entry of its own. Any other miss there has
  // just joined the entry, which is then no longer prefetch-only.
  assign joined_hw_only_o = prev_missed_line ? prev_q.hw : miss_match_o.hw_only;

  // A core access replays when the pass before it changed its hit way, filled
  // its missing line, or took the way it would reserve. A miss that joins the
  // miss ahead reserves nothing, so the way that miss took is no conflict.
  // A MainPrefetch pass meets the same conflicts and is dropped on them.
  logic core_lookup;

  assign core_lookup = (s2_op_i.kind == MainCore && (memory_op(
      s2_op_i.core.op
  ) || s2_op_i.core.op inside {OpPrefetchR, OpPrefetchW})) || s2_op_i.kind == MainPrefetch;
  assign conflict_o = core_lookup && (
      (prev_touched && s2_result_i.hit && prev_q.way == s2_result_i.way)
      || (same_line_q && prev_q.fill && !s2_result_i.hit)
      || (prev_touched && !s2_result_i.hit && !prev_missed_line
          && prev_q.way == s2_result_i.victim)
      || (same_set_q && prev_q.upgrade && !s2_result_i.hit
          && prev_q.upgrade_way == s2_result_i.victim));

  // An AMO or SC that writes its word in the pass before locks it. One that
  // replays or fails writes nothing, so a run of them never locks itself.
  assign locked_o = s2_result_i.locked || (prev_q.rmw_write && same_word_q);

  // ---------------------------------------------------------------------------
  // RESERVATIONS
  // ---------------------------------------------------------------------------
  // Reservation changes of the pass before, on this line or thread. An LR
  // read its word in S0, so a drain of another thread to its line started in
  // its S1 or S2 cycle came after the read and leaves it no reservation. The
  // AMO or SC pass ahead of it came before it, and one on its word makes it
  // replay on the word lock. An SC right behind an LR of its thread sees the
  // reservation that LR left, whatever it read in S1.
  logic prev_same_thread;
  logic prev_other_drain;
  logic prev_other_write;

  assign prev_same_thread = prev_q.thread == s2_op_i.core.thread;
  assign prev_other_drain = drained_q && drained_line_q == s2_line_i
      && drained_thread_q != s2_op_i.core.thread;
  assign prev_other_write = (prev_q.rsv_write && same_line_q && !prev_same_thread)
      || prev_other_drain;
  assign rsv_lost_o = prev_other_drain;
  assign rsv_valid_o = prev_q.rsv_set && prev_same_thread ? prev_q.rsv_kept && same_line_q
      : s2_result_i.rsv_valid && !prev_other_write && !(prev_q.sc_live && prev_same_thread);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(S2HitWayValid, hit_o |-> state_o.mesi != MesiI)

endmodule
