// Flop FIFO with a registered head, for the small queues of the block.
module mkl1_fifo #(
    parameter  type         entry_t    = logic,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   push_i,
    input  entry_t push_data_i,
    input  logic   pop_i,
    output entry_t head_o,

    output logic                  empty_o,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o
);

  entry_t entry_q[Depth];
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      for (int k = 0; k < Depth; k++) begin
        entry_q[k] <= '0;
      end
    end else begin
      if (push_i) begin
        entry_q[tail_q] <= push_data_i;
        tail_q <= next_ptr(tail_q);
      end
      if (pop_i) begin
        head_q <= next_ptr(head_q);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign head_o  = entry_q[head_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (32'(count_q) == Depth);
  assign count_o = count_q;

  // CHECKS
  `include "mkl1_assert.svh"
  `MKL1_ASSERT(fifo_no_push_full, !(push_i && full_o && !pop_i))
  `MKL1_ASSERT(fifo_no_pop_empty, !(pop_i && empty_o))
  `MKL1_ASSERT(fifo_count_range, 32'(count_q) <= Depth)
  `MKL1_ASSERT(fifo_pointers_agree, (head_q == tail_q) == (count_q == '0 || 32'(count_q) == Depth))

endmodule
