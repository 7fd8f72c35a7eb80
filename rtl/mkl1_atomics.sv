// LR reservations and the AMO function.
module mkl1_atomics
  import mkl1_pkg::*;
// Every unit takes the same count parameters, and this one needs only some.
// verilator lint_off UNUSEDPARAM
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned SbDepth = DefSbDepth,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter int unsigned NumWbb = DefWbb
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic rst_ni,

    // S2 reservation events
    input logic       rsv_set_valid_i,
    input thread_id_t rsv_set_thread_i,
    input line_addr_t rsv_set_line_i,
    input logic       rsv_set_lost_i,     // a later write took the LR's reservation at once
    input logic       rsv_write_valid_i,
    input thread_id_t rsv_write_thread_i,
    input line_addr_t rsv_write_line_i,
    input logic       rsv_write_drain_i,  // the write is a store buffer drain
    input logic       rsv_sc_valid_i,
    input thread_id_t rsv_sc_thread_i,
    input logic       line_removed_valid_i,
    input line_ref_t  line_removed_i,

    // S1 query for an SC
    input  thread_id_t rsv_query_thread_i,
    input  line_addr_t rsv_query_line_i,
    output logic       rsv_query_valid_o,

    // AMO function
    input  amo_e  amo_op_i,
    input  size_e amo_size_i,
    input  word_t amo_old_i,
    input  word_t amo_operand_i,
    output word_t amo_result_o
);

  `include "mkl1_assert.svh"

  localparam int unsigned ThreadBits = (NumThreads > 1) ? $clog2(NumThreads) : 1;

  typedef logic [ThreadBits-1:0] thread_sel_t;

  // ---------------------------------------------------------------------------
  // RESERVATIONS
  // ---------------------------------------------------------------------------
  logic [NumThreads-1:0] valid_q;
  logic [NumThreads-1:0] valid_d;
  line_addr_t line_q[NumThreads];

  always_comb begin
    valid_d = valid_q;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      // Line removed, or written by another thread
      if (line_removed_valid_i && (line_q[t] == line_removed_i.line)) begin
        valid_d[t] = 1'b0;
      end
      if (rsv_write_valid_i && (line_q[t] == rsv_write_line_i)
          && (32'(thread_sel_t'(rsv_write_thread_i)) != t)) begin
        valid_d[t] = 1'b0;
      end
      // The thread's SC ends its reservation whatever the line
      if (rsv_sc_valid_i && (32'(thread_sel_t'(rsv_sc_thread_i)) == t)) begin
        valid_d[t] = 1'b0;
      end
      // An LR replaces the thread's reservation, on any line
      if (rsv_set_valid_i && (32'(thread_sel_t'(rsv_set_thread_i)) == t)) begin
        valid_d[t] = !rsv_set_lost_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // The line is written only with the valid bit, so it needs no reset.
  always_ff @(posedge clk_i) begin
    if (rsv_set_valid_i) begin
      line_q[thread_sel_t'(rsv_set_thread_i)] <= rsv_set_line_i;
    end
  end

  assign rsv_query_valid_o = valid_q[thread_sel_t'(rsv_query_thread_i)]
      && (line_q[thread_sel_t'(rsv_query_thread_i)] == rsv_query_line_i);

  // ---------------------------------------------------------------------------
  // AMO FUNCTION
  // ---------------------------------------------------------------------------
  // A 32-bit operation works on operands extended to 64 bits, signed or
  // unsigned as the comparison needs, so that one 64-bit adder and one
  // comparator in parallel serve both sizes.
  logic is_word;
  logic is_signed;
  word_t old_value;
  word_t operand;
  word_t sum;
  logic [WordWidth:0] difference;
  logic less_than;
  word_t result;

  always_comb begin
    is_word   = (amo_size_i == SizeWord);
    is_signed = (amo_op_i == AmoMin) || (amo_op_i == AmoMax);
    if (is_word) begin
      old_value = {{32{is_signed && amo_old_i[31]}}, amo_old_i[31:0]};
      operand   = {{32{is_signed && amo_operand_i[31]}}, amo_operand_i[31:0]};
    end else begin
      old_value = amo_old_i;
      operand   = amo_operand_i;
    end

    sum = old_value + operand;
    difference = {is_signed && old_value[WordWidth-1], old_value}
        - {is_signed && operand[WordWidth-1], operand};
    less_than = difference[WordWidth];

    unique case (amo_op_i)
      AmoSwap: result = operand;
      AmoAdd: result = sum;
      AmoAnd: result = old_value & operand;
      AmoOr: result = old_value | operand;
      AmoXor: result = old_value ^ operand;
      AmoMin, AmoMinu: result = less_than ? old_value : operand;
      AmoMax, AmoMaxu: result = less_than ? operand : old_value;
      default: result = operand;
    endcase

    amo_result_o = is_word ? {{32{result[31]}}, result[31:0]} : result;
  end

  // Removal events name the line itself
  // verilator lint_off UNUSEDSIGNAL
  logic unused_bits;
  assign unused_bits = ^{line_removed_i.set, line_removed_i.way, rsv_write_thread_i, rsv_set_thread_i,
                         rsv_sc_thread_i, rsv_query_thread_i, rsv_write_drain_i};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(SetThreadInRange, rsv_set_valid_i |-> 32'(rsv_set_thread_i) < NumThreads)
  `MKL1_ASSERT(ScThreadInRange, rsv_sc_valid_i |-> 32'(rsv_sc_thread_i) < NumThreads)
  `MKL1_ASSERT_KNOWN(QueryKnown, rsv_query_valid_o)

`ifndef SYNTHESIS
  // Only an SC that holds the reservation on its line writes it. A drain of
  // the SC's own thread may start in the SC's S2, since a misaligned SC does
  // not wait for its store buffer.
  thread_sel_t sc_sel;

  assign sc_sel = thread_sel_t'(rsv_sc_thread_i);

  `MKL1_ASSERT(ScWritesReservedLine,
               rsv_sc_valid_i && rsv_write_valid_i && !rsv_write_drain_i
               |-> rsv_write_thread_i == rsv_sc_thread_i && valid_q[sc_sel]
                   && line_q[sc_sel] == rsv_write_line_i)
`endif

endmodule
