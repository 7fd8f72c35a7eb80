// Per-thread fill capture: the word a parked load waits for, taken at the fill.
`include "mkl1_assert.svh"

module mkl1_pipe_capture
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads
) (
    input logic clk_i,
    input logic rst_ni,

    // A request parks; only a load's word is captured
    input logic       park_valid_i,
    input thread_id_t park_thread_i,
    input line_addr_t park_line_i,
    input word_idx_t  park_word_i,
    input logic       park_load_i,

    // The thread's next request completed or parked, so its record ends
    input logic       done_valid_i,
    input thread_id_t done_thread_i,

    // Fill pass in S2
    input logic         fill_valid_i,
    input line_addr_t   fill_line_i,
    input line_data_t   fill_data_i,
    input line_poison_t fill_poison_i,

    // A drain of the thread wrote bytes of a word
    input logic       drain_valid_i,
    input thread_id_t drain_thread_i,
    input line_addr_t drain_line_i,
    input word_idx_t  drain_word_i,
    input word_t      drain_data_i,
    input byte_mask_t drain_mask_i,

    // S2 lookup of a re-issued load
    input  thread_id_t query_thread_i,
    input  line_addr_t query_line_i,
    input  word_idx_t  query_word_i,
    output logic       query_parked_o,
    output logic       query_hit_o,
    output word_t      query_data_o,
    output logic       query_poison_o
);

  logic       [MaxThreads-1:0] parked_q;
  logic       [MaxThreads-1:0] load_q;
  line_addr_t [MaxThreads-1:0] line_q;
  word_idx_t  [MaxThreads-1:0] word_q;
  logic       [MaxThreads-1:0] captured_q;
  word_t      [MaxThreads-1:0] data_q;
  logic       [MaxThreads-1:0] poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q   <= '0;
      load_q     <= '0;
      line_q     <= '0;
      word_q     <= '0;
      captured_q <= '0;
      data_q     <= '0;
      poison_q   <= '0;
    end else begin
      for (int unsigned thread = 0; thread < NumThreads; thread++) begin

        // Capture at the fill
        if (fill_valid_i && parked_q[thread] && load_q[thread] && line_q[thread] == fill_line_i) begin
          captured_q[thread] <= 1'b1;
          data_q[thread]     <= fill_data_i[word_q[thread]*WordWidth+:WordWidth];
          poison_q[thread]   <= fill_poison_i[word_q[thread]];
        end

        // Own drains keep the captured word current
        if (drain_valid_i && captured_q[thread] && drain_thread_i == thread_id_t'(thread)
            && line_q[thread] == drain_line_i && word_q[thread] == drain_word_i) begin
          for (int unsigned lane = 0; lane < WordBytes; lane++) begin
            if (drain_mask_i[lane]) data_q[thread][lane*8+:8] <= drain_data_i[lane*8+:8];
          end
        end

        if (done_valid_i && done_thread_i == thread_id_t'(thread)) begin
          parked_q[thread]   <= 1'b0;
          captured_q[thread] <= 1'b0;
        end

        if (park_valid_i && park_thread_i == thread_id_t'(thread)) begin
          parked_q[thread]   <= 1'b1;
          load_q[thread]     <= park_load_i;
          captured_q[thread] <= 1'b0;
          line_q[thread]     <= park_line_i;
          word_q[thread]     <= park_word_i;
        end
      end
    end
  end

  assign query_parked_o = parked_q[query_thread_i];
  assign query_hit_o = captured_q[query_thread_i] && line_q[query_thread_i] == query_line_i
      && word_q[query_thread_i] == query_word_i;
  assign query_data_o = data_q[query_thread_i];
  assign query_poison_o = poison_q[query_thread_i];

  // ASSERTIONS
  `MKL1_ASSERT(CaptureNeedsPark, (captured_q & ~parked_q) == '0)
  `MKL1_ASSERT(CaptureThreadInRange, park_valid_i |-> int'(park_thread_i) < NumThreads)

endmodule
