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
    // STATUS AND FIRST-ERROR LOG
    // -------------------------------------------------------------------------
    logic [4:0] status_q;
    logic [4:0] status_set;
    logic log_valid_q;
    err_report_t log_q;
    logic retire_event;

    always_comb begin
      status_set = '0;
      if (err_valid_i) begin
        unique case (err_i.kind)
          ErrDataCorrected: status_set[StatusCorrected] = 1'b1;
          ErrDataUncorrectable, ErrTagParityDirty: status_set[StatusUncorrectable] = 1'b1;
          ErrTagParity: status_set[StatusTagParity] = 1'b1;
          ErrPoisonIn: status_set[StatusPoisonIn] = 1'b1;
          default: ;
        endcase
      end
      status_set[StatusRetired] = retire_event;
    end

    // A set and a clear of one bit in the same cycle keep it set, so no
    // error is lost to a software clear.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q <= '0;
        log_valid_q <= 1'b0;
        log_q <= '0;
      end else begin
        status_q <= (status_q & ~err_w1c_i) | status_set;
        if (err_valid_i && err_i.kind != ErrNone && (!log_valid_q || err_w1c_i != '0)) begin
          log_valid_q <= 1'b1;
          log_q <= err_i;
        end else if (err_w1c_i != '0) begin
          log_valid_q <= 1'b0;
        end
      end
    end

    assign err_status_o = status_q;
    assign err_log_valid_o = log_valid_q;
    assign err_log_o = log_q;
    assign irq_o = |(status_q & err_irq_enable_i);

    // -------------------------------------------------------------------------
    // COUNTS BY KIND AND BY WAY
    // -------------------------------------------------------------------------
    logic [31:0] kind_count_q[NumErrKinds];
    logic [31:0] way_count_q[MaxWays];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int k = 0; k < NumErrKinds; k++) begin
          kind_count_q[k] <= '0;
        end
        for (int w = 0; w < MaxWays; w++) begin
          way_count_q[w] <= '0;
        end
      end else if (err_valid_i && err_i.kind != ErrNone) begin
        if (kind_count_q[err_i.kind] != '1) begin
          kind_count_q[err_i.kind] <= kind_count_q[err_i.kind] + 32'd1;
        end
        if (err_i.kind != ErrPoisonIn && way_count_q[err_i.way] != '1) begin
          way_count_q[err_i.way] <= way_count_q[err_i.way] + 32'd1;
        end
      end
    end

    assign err_count_o = kind_count_q;
    assign err_way_count_o = way_count_q;

    // -------------------------------------------------------------------------
    // WAY RETIREMENT
    // -------------------------------------------------------------------------
    // Each way is asked for once. The request waits until the reconfiguration
    // controller takes it, which it refuses for the last enabled way.
    way_mask_t asked_q;
    way_mask_t due;
    logic pending_q;
    way_idx_t pending_way_q;
    way_idx_t due_way;
    logic due_any;

    always_comb begin
      due = '0;
      for (int w = 0; w < NumWays; w++) begin
        due[w] = (retire_threshold_i != '0) && !asked_q[w]
                 && (way_count_q[w] >= 32'(retire_threshold_i));
      end
      due_any = 1'b0;
      due_way = '0;
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (due[w]) begin
          due_any = 1'b1;
          due_way = way_idx_t'(w);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        asked_q <= '0;
        pending_q <= 1'b0;
        pending_way_q <= '0;
      end else begin
        if (pending_q && retire_ready_i) begin
          pending_q <= 1'b0;
        end else if (!pending_q && due_any) begin
          pending_q <= 1'b1;
          pending_way_q <= due_way;
          asked_q[due_way] <= 1'b1;
        end
      end
    end

    assign retire_valid_o = pending_q;
    assign retire_way_o = pending_way_q;
    assign retire_event = retire_done_i;

    `MKL1_ASSERT(retire_way_in_range, retire_valid_o |-> (32'(retire_way_o) < NumWays))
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
    logic [31:0] count_q[NumCounters];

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
      end else if (counter_enable_i) begin
        for (int n = 0; n < NumCounters; n++) begin
          if (bump[n]) begin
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

endmodule
