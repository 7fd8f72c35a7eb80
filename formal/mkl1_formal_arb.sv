// Formal harness of the pipeline arbiter, bounding the core's share of main slots.
module mkl1_formal_arb
  import mkl1_pkg::*;
#(
    parameter int unsigned LockSlots = 2,
    parameter bit          AgedTurns = 1'b1  // sweeps and hardware prefetches may ask
) (
    input logic clk_i,
    input logic rst_ni,

    input logic core_reads_word_i,
    input logic core_group_i,

    input logic     snp_lookup_valid_i,
    input logic     snp_data_valid_i,
    input set_idx_t snp_data_set_i,
    input way_idx_t snp_data_way_i,
    input logic     fill_valid_i,
    input logic     fill_with_data_i,
    input way_idx_t fill_way_i,
    input logic     evict_valid_i,
    input set_idx_t evict_set_i,
    input way_idx_t evict_way_i,
    input logic     evict_hold_i,
    input logic     own_valid_i,
    input logic     own_hold_i,
    input logic     sweep_valid_i,
    input logic     sweep_hold_i,
    input logic     pf_valid_i,

    input logic      rmw_write_valid_i,
    input way_idx_t  rmw_write_way_i,
    input word_idx_t rmw_write_word_i,
    input logic      drain_valid_i,
    input logic      drain_forced_i,
    input logic      drain_full_i,
    input set_idx_t  drain_set_i,
    input way_idx_t  drain_way_i,
    input word_idx_t drain_word_i,
    input logic      scrub_valid_i,
    input set_idx_t  scrub_set_i,
    input way_idx_t  scrub_way_i,
    input word_idx_t scrub_word_i,

    input logic rmw_room_i,
    input logic rmw_core_room_i,

    input logic     s1_remove_valid_i,
    input set_idx_t s1_remove_set_i,
    input logic     s2_remove_valid_i,
    input set_idx_t s2_remove_set_i,

    input logic      [LockSlots-1:0] lock_valid_i,
    input set_idx_t  [LockSlots-1:0] lock_set_i,
    input word_idx_t [LockSlots-1:0] lock_word_i
);

  // BOUNDS
  // The core gets one slot in four and waits at most three cycles, with or
  // without aged sweeps and prefetches. A due sweep waits at most one cycle
  // for its turn and a due prefetch at most three.
  localparam int unsigned LowLimit = 3;
  localparam int unsigned Share = 4;
  localparam int unsigned SweepLate = 1;
  localparam int unsigned PrefetchLate = 3;

  // ARBITER
  // The core always has a request, so every slot that ready gives it is used.
  logic     core_ready;
  logic     core_accept;
  logic     snp_lookup_ready;
  logic     snp_data_ready;
  logic     fill_ready;
  logic     evict_ready;
  logic     own_ready;
  logic     sweep_ready;
  logic     pf_ready;
  logic     rmw_write_go;
  logic     drain_go;
  logic     scrub_go;
  main_op_e main_op;
  side_op_e side_op;
  logic     side_in_main;

  mkl1_pipe_arb #(
      .LockSlots     (LockSlots),
      .EnablePrefetch(1'b1)
  ) u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_valid_i      (1'b1),
      .core_reads_word_i (core_reads_word_i),
      .core_group_i      (core_group_i),
      .core_ready_o      (core_ready),
      .core_accept_o     (core_accept),
      .snp_lookup_valid_i(snp_lookup_valid_i),
      .snp_lookup_ready_o(snp_lookup_ready),
      .snp_data_valid_i  (snp_data_valid_i),
      .snp_data_set_i    (snp_data_set_i),
      .snp_data_way_i    (snp_data_way_i),
      .snp_data_ready_o  (snp_data_ready),
      .fill_valid_i      (fill_valid_i),
      .fill_with_data_i  (fill_with_data_i),
      .fill_way_i        (fill_way_i),
      .fill_ready_o      (fill_ready),
      .evict_valid_i     (evict_valid_i),
      .evict_set_i       (evict_set_i),
      .evict_way_i       (evict_way_i),
      .evict_hold_i      (evict_hold_i),
      .evict_ready_o     (evict_ready),
      .own_valid_i       (own_valid_i),
      .own_hold_i        (own_hold_i),
      .own_ready_o       (own_ready),
      .sweep_valid_i     (sweep_valid_i && AgedTurns),
      .sweep_hold_i      (sweep_hold_i),
      .sweep_ready_o     (sweep_ready),
      .pf_valid_i        (pf_valid_i && AgedTurns),
      .pf_ready_o        (pf_ready),
      .rmw_write_valid_i (rmw_write_valid_i),
      .rmw_write_way_i   (rmw_write_way_i),
      .rmw_write_word_i  (rmw_write_word_i),
      .rmw_write_go_o    (rmw_write_go),
      .drain_valid_i     (drain_valid_i),
      .drain_forced_i    (drain_forced_i),
      .drain_full_i      (drain_full_i),
      .drain_set_i       (drain_set_i),
      .drain_way_i       (drain_way_i),
      .drain_word_i      (drain_word_i),
      .drain_go_o        (drain_go),
      .scrub_valid_i     (scrub_valid_i),
      .scrub_set_i       (scrub_set_i),
      .scrub_way_i       (scrub_way_i),
      .scrub_word_i      (scrub_word_i),
      .scrub_go_o        (scrub_go),
      .rmw_room_i        (rmw_room_i),
      .rmw_core_room_i   (rmw_core_room_i),
      .s1_remove_valid_i (s1_remove_valid_i),
      .s1_remove_set_i   (s1_remove_set_i),
      .s2_remove_valid_i (s2_remove_valid_i),
      .s2_remove_set_i   (s2_remove_set_i),
      .lock_valid_i      (lock_valid_i),
      .lock_set_i        (lock_set_i),
      .lock_word_i       (lock_word_i),
      .main_op_o         (main_op),
      .side_op_o         (side_op),
      .side_in_main_o    (side_in_main)
  );

  // CORE SLOTS AT THE PORT
  // Ready in a cycle was decided in the cycle before, with that cycle's
  // write-half room. A cycle decided without room ends both counts, since
  // the room rule may hold the core off for as long as the queue is full.
  logic       room_q;
  logic [3:0] low_run_q;
  logic [3:0] debt_q;  // one for a low cycle, Share - 1 off for a core slot

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q    <= 1'b0;
      low_run_q <= '0;
      debt_q    <= '0;
    end else begin
      room_q <= rmw_core_room_i;
      if (!room_q || core_ready) begin
        low_run_q <= '0;
      end else if (low_run_q != '1) begin
        low_run_q <= low_run_q + 4'd1;
      end
      if (!room_q) begin
        debt_q <= '0;
      end else if (core_ready) begin
        debt_q <= 32'(debt_q) > Share - 1 ? debt_q - 4'(Share - 1) : '0;
      end else if (debt_q != '1) begin
        debt_q <= debt_q + 4'd1;
      end
    end
  end

  // DEFERRED TURNS
  // Cycles in a row in which a sweep or prefetch whose wait has run out is
  // given no turn
  logic       sweep_due;
  logic       sweep_turn;
  logic       pf_due;
  logic       pf_turn;
  logic [2:0] sweep_late_q;
  logic [2:0] pf_late_q;
  logic       sweep_kept_q;  // a due sweep got no turn in the cycle before
  logic       pf_kept_q;

  assign sweep_due  = u_arb.sweep_due;
  assign sweep_turn = u_arb.sweep_turn_d;
  assign pf_due     = u_arb.pf_due;
  assign pf_turn    = u_arb.pf_turn_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_late_q <= '0;
      pf_late_q    <= '0;
      sweep_kept_q <= 1'b0;
      pf_kept_q    <= 1'b0;
    end else begin
      sweep_kept_q <= sweep_due && !sweep_turn;
      pf_kept_q    <= pf_due && !pf_turn;
      if (!sweep_due || sweep_turn) begin
        sweep_late_q <= '0;
      end else if (sweep_late_q != '1) begin
        sweep_late_q <= sweep_late_q + 3'd1;
      end
      if (!pf_due || pf_turn) begin
        pf_late_q <= '0;
      end else if (pf_late_q != '1) begin
        pf_late_q <= pf_late_q + 3'd1;
      end
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(low_run_q) <= LowLimit);
      assert (32'(debt_q) <= LowLimit);
      assert (32'(sweep_late_q) <= SweepLate);
      assert (32'(pf_late_q) <= PrefetchLate);
      // A deferred turn is not lost while its requester still asks
      if (sweep_kept_q && sweep_valid_i && !sweep_ready) assert (sweep_due);
      if (pf_kept_q && pf_valid_i && !pf_ready) assert (pf_due);
      LowRunReached : cover (32'(low_run_q) == LowLimit);
      SweepLateReached : cover (32'(sweep_late_q) == SweepLate);
      PrefetchLateReached : cover (32'(pf_late_q) == PrefetchLate);
    end
  end
`endif

  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{
    core_accept,
    snp_lookup_ready,
    snp_data_ready,
    fill_ready,
    evict_ready,
    own_ready,
    sweep_ready,
    pf_ready,
    rmw_write_go,
    drain_go,
    scrub_go,
    main_op,
    side_op,
    side_in_main
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
