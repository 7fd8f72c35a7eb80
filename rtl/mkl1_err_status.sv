// Error log, error counts, way retirement requests and performance counters.
`include "mkl1_assert.svh"

module mkl1_err_status
  import mkl1_pkg::*;
#(
  parameter int unsigned NumThreads = DefThreads,
  parameter int unsigned NumWays = DefWays,
  parameter bit EnableSecded = 1'b1,
  parameter bit EnableCounters = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic err_valid_i,
  input err_report_t err_i,

  input logic [4:0] err_w1c_i,
  input logic [4:0] err_irq_enable_i,
  input logic [15:0] retire_threshold_i,
  output logic [4:0] err_status_o,
  output logic err_log_valid_o,
  output err_report_t err_log_o,
  output logic [31:0] err_count_o[NumErrKinds],
  output logic [31:0] err_way_count_o[MaxWays],
  output logic irq_o,

  output logic retire_valid_o,
  output way_idx_t retire_way_o,
  input logic retire_ready_i,
  input logic retire_done_i,

  input logic counter_enable_i,
  input logic counter_clear_i,
  input perf_events_t events_i,
  output logic [31:0] counter_o[NumCounters]
);

  localparam int unsigned StatusCorrected = 0;
  localparam int unsigned StatusUncorrectable = 1;
  localparam int unsigned StatusTagParity = 2;
  localparam int unsigned StatusPoisonIn = 3;
  localparam int unsigned StatusRetired = 4;

  if (EnableSecded) begin : gen_errors
    // -------------------------------------------------------------------------
    // REPORT REGISTER
    // -------------------------------------------------------------------------
    // The pipeline decides its error late in S2, so every report is taken
    // into a register first and acted on in the next cycle.
    logic report_valid_q;
    err_report_t report_q;
    err_report_t report_d;

    // A tag error names no word and has no syndrome
    always_comb begin
      report_d = err_i;
      if (err_i.kind inside {ErrTagParity, ErrTagParityDirty}) begin
        report_d.word = '0;
        report_d.syndrome = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        report_valid_q <= 1'b0;
        report_q <= '0;
      end else begin
        report_valid_q <= err_valid_i && err_i.kind != ErrNone;
        if (err_valid_i) begin
          report_q <= report_d;
        end
      end
    end

    // -------------------------------------------------------------------------
    // STATUS AND FIRST-ERROR LOG
    // -------------------------------------------------------------------------
    logic [4:0] status_q;
    logic [4:0] status_set;
    logic log_valid_q;
    err_report_t log_q;
    logic irq_q;

    always_comb begin
      status_set = '0;
      if (report_valid_q) begin
        unique case (report_q.kind)
          ErrDataCorrected: status_set[StatusCorrected] = 1'b1;
          ErrDataUncorrectable, ErrTagParityDirty: status_set[StatusUncorrectable] = 1'b1;
          ErrTagParity: status_set[StatusTagParity] = 1'b1;
          ErrPoisonIn: status_set[StatusPoisonIn] = 1'b1;
          default: ;
        endcase
      end
      status_set[StatusRetired] = retire_done_i;
    end

    // A set and a clear of one bit in the same cycle keep it set, so no
    // error is lost to a software clear.
    // A one written to any status bit frees the log
    logic log_clear;

    assign log_clear = err_w1c_i != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q <= '0;
        log_valid_q <= 1'b0;
        log_q <= '0;
        irq_q <= 1'b0;
      end else begin
        status_q <= (status_q & ~err_w1c_i) | status_set;
        if (report_valid_q && (!log_valid_q || log_clear)) begin
          log_valid_q <= 1'b1;
          log_q <= report_q;
        end else if (log_clear) begin
          log_valid_q <= 1'b0;
        end
        irq_q <= |(status_q & err_irq_enable_i);
      end
    end

    assign err_status_o = status_q;
    assign err_log_valid_o = log_valid_q;
    assign err_log_o = log_q;
    assign irq_o = irq_q;

    // -------------------------------------------------------------------------
    // COUNTS BY KIND AND BY WAY
    // -------------------------------------------------------------------------
    logic [31:0] kind_count_q[NumErrKinds];
    logic [31:0] way_count_q[MaxWays];
    logic way_counted;

    assign way_counted = report_valid_q && report_q.kind != ErrPoisonIn;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int k = 0; k < NumErrKinds; k++) begin
          kind_count_q[k] <= '0;
        end
        for (int w = 0; w < MaxWays; w++) begin
          way_count_q[w] <= '0;
        end
      end else if (report_valid_q) begin
        if (kind_count_q[report_q.kind] != '1) begin
          kind_count_q[report_q.kind] <= kind_count_q[report_q.kind] + 32'd1;
        end
        if (way_counted && way_count_q[report_q.way] != '1) begin
          way_count_q[report_q.way] <= way_count_q[report_q.way] + 32'd1;
        end
      end
    end

    assign err_count_o = kind_count_q;
    assign err_way_count_o = way_count_q;

    // -------------------------------------------------------------------------
    // WAY RETIREMENT
    // -------------------------------------------------------------------------
    // Only the error that brings a way's count to the threshold retires it,
    // so a way that counts on past it, or a threshold lowered below a count
    // already reached, starts nothing. Each due way waits until the
    // reconfiguration controller takes its request, which may refuse it.
    logic [31:0] retire_before;
    way_mask_t reaches;
    way_mask_t due_q;
    way_mask_t due_d;
    logic pending_q;
    way_idx_t pending_way_q;
    way_idx_t next_way;
    logic next_any;

    assign retire_before = 32'(retire_threshold_i) - 32'd1;

    always_comb begin
      reaches = '0;
      for (int w = 0; w < NumWays; w++) begin
        reaches[w] = way_counted && report_q.way == way_idx_t'(w) && retire_threshold_i != '0
                     && way_count_q[w] == retire_before;
      end

      next_any = 1'b0;
      next_way = '0;
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (due_q[w]) begin
          next_any = 1'b1;
          next_way = way_idx_t'(w);
        end
      end

      due_d = due_q | reaches;
      if (!pending_q && next_any) begin
        due_d[next_way] = reaches[next_way];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_q <= '0;
        pending_q <= 1'b0;
        pending_way_q <= '0;
      end else begin
        due_q <= due_d;
        if (pending_q && retire_ready_i) begin
          pending_q <= 1'b0;
        end else if (!pending_q && next_any) begin
          pending_q <= 1'b1;
          pending_way_q <= next_way;
        end
      end
    end

    assign retire_valid_o = pending_q;
    assign retire_way_o = pending_way_q;

    `MKL1_ASSERT(retire_way_in_range, retire_valid_o |-> (32'(retire_way_o) < NumWays))
    `MKL1_ASSERT(report_way_in_range, report_valid_q |-> (32'(report_q.way) < NumWays))
    `MKL1_ASSERT(retire_valid_held, retire_valid_o && !retire_ready_i |=> retire_valid_o
                                    && $stable(retire_way_o))
  end else begin : gen_no_errors
    assign err_status_o = '0;
    assign err_log_valid_o = 1'b0;
    assign err_log_o = '0;
    assign irq_o = 1'b0;
    assign retire_valid_o = 1'b0;
    assign retire_way_o = '0;
    for (genvar k = 0; k < NumErrKinds; k++) begin : gen_kind
      assign err_count_o[k] = '0;
    end
    for (genvar w = 0; w < MaxWays; w++) begin : gen_way
      assign err_way_count_o[w] = '0;
    end

    logic unused_errors;
    assign unused_errors = ^{err_valid_i, err_i, err_w1c_i, err_irq_enable_i,
                             retire_threshold_i, retire_ready_i, retire_done_i};
  end

  if (EnableCounters) begin : gen_counters
    // -------------------------------------------------------------------------
    // PERFORMANCE COUNTERS
    // -------------------------------------------------------------------------
    // Counter n: kinds 0 to 5 (access, hit, miss, park, wake, replay) of thread
    // t at n = 8 * kind + t, then the global events from 48 on.
    logic [NumCounters-1:0] bump;
    logic [NumCounters-1:0] bump_q;
    logic [31:0] count_q[NumCounters];
    // Counter 63 adds the ways that a word read enabled, not one
    localparam int unsigned WaysReadCounter = PerThreadEventKinds * MaxThreads + 15;
    way_count_t ways_read_q;

    always_comb begin
      bump = '0;
      for (int t = 0; t < NumThreads; t++) begin
        bump[0*MaxThreads+t] = events_i.access[t];
        bump[1*MaxThreads+t] = events_i.hit[t];
        bump[2*MaxThreads+t] = events_i.miss[t];
        bump[3*MaxThreads+t] = events_i.park[t];
        bump[4*MaxThreads+t] = events_i.wake[t];
        bump[5*MaxThreads+t] = events_i.replay[t];
      end
      bump[PerThreadEventKinds*MaxThreads+0] = events_i.snoop;
      bump[PerThreadEventKinds*MaxThreads+1] = events_i.snoop_data;
      bump[PerThreadEventKinds*MaxThreads+2] = events_i.fill;
      bump[PerThreadEventKinds*MaxThreads+3] = events_i.writeback;
      bump[PerThreadEventKinds*MaxThreads+4] = events_i.mshr_merge;
      bump[PerThreadEventKinds*MaxThreads+5] = events_i.mshr_full;
      bump[PerThreadEventKinds*MaxThreads+6] = events_i.prefetch_drop;
      bump[PerThreadEventKinds*MaxThreads+7] = events_i.hold_expiry;
      bump[PerThreadEventKinds*MaxThreads+8] = events_i.error;
      bump[PerThreadEventKinds*MaxThreads+9] = events_i.pf.pass;
      bump[PerThreadEventKinds*MaxThreads+10] = events_i.pf.sent;
      bump[PerThreadEventKinds*MaxThreads+11] = events_i.pf.drop;
      bump[PerThreadEventKinds*MaxThreads+12] = events_i.pf.useful;
      bump[PerThreadEventKinds*MaxThreads+13] = events_i.pf.late;
      bump[PerThreadEventKinds*MaxThreads+14] = events_i.word_read;
      bump[PerThreadEventKinds*MaxThreads+15] = events_i.ways_read != '0;
    end

    // Events come late in their cycle, so they are registered before the
    // adds. The enable and the clear apply in the cycle of the event, as if
    // it were counted at once.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bump_q <= '0;
        ways_read_q <= '0;
      end else begin
        bump_q <= (counter_enable_i && !counter_clear_i) ? bump : '0;
        ways_read_q <= (counter_enable_i && !counter_clear_i) ? events_i.ways_read : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int n = 0; n < NumCounters; n++) begin
          count_q[n] <= '0;
        end
      end else if (counter_clear_i) begin
        for (int n = 0; n < NumCounters; n++) begin
          count_q[n] <= '0;
        end
      end else begin
        for (int n = 0; n < NumCounters; n++) begin
          if (n == WaysReadCounter) begin
            count_q[n] <= count_q[n] + 32'(ways_read_q);
          end else if (bump_q[n]) begin
            count_q[n] <= count_q[n] + 32'd1;
          end
        end
      end
    end

    assign counter_o = count_q;
  end else begin : gen_no_counters
    for (genvar n = 0; n < NumCounters; n++) begin : gen_zero
      assign counter_o[n] = '0;
    end

    logic unused_counters;
    assign unused_counters = ^{counter_enable_i, counter_clear_i, events_i};
  end

  `MKL1_ASSERT_KNOWN(irq_known, irq_o)
  // A MainPrefetch pass is counted as exactly one of sent and dropped
  `MKL1_ASSERT(pf_pass_sent_or_drop, events_i.pf.pass |-> events_i.pf.sent ^ events_i.pf.drop)
  `MKL1_ASSERT(pf_outcome_needs_pass, events_i.pf.sent || events_i.pf.drop |-> events_i.pf.pass)
  // Ways are read only by a word read, and at most every way of the build
  `MKL1_ASSERT(ways_read_needs_word_read, events_i.ways_read != '0 |-> events_i.word_read)
  `MKL1_ASSERT(ways_read_in_range, events_i.ways_read <= way_count_t'(NumWays))

endmodule
