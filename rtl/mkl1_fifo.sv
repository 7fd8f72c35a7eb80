// Flop FIFO with a registered head, for the small queues of the block.
module mkl1_fifo #(
    parameter  type         entry_t    = logic,
    parameter  int unsigned Depth      = 4,
    parameter  int unsigned PushPorts  = 1,
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Pushes of one cycle enter in port order
    input  logic   [PushPorts-1:0] push_i,
    input  entry_t [PushPorts-1:0] push_data_i,
    input  logic                   pop_i,
    output entry_t                 head_o,

    output logic                  empty_o,
    output logic                  full_o,
    output logic [CountWidth-1:0] count_o,

    // Every slot by its place, for queues whose entries are also looked up
    output logic   [Depth-1:0] slot_valid_o,
    output entry_t [Depth-1:0] slot_o,
    input  logic   [Depth-1:0] rewrite_i = '0,
    input  entry_t [Depth-1:0] rewrite_data_i = '0
);

  localparam int unsigned PushCountWidth = $clog2(PushPorts + 1);

  entry_t [Depth-1:0] entry_q;
  logic [Depth-1:0] valid_q;
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] advance(logic [PtrWidth-1:0] ptr,
                                                  logic [PushCountWidth-1:0] amount);
    int unsigned sum;
    sum = 32'(ptr) + 32'(amount);
    return PtrWidth'((sum >= Depth) ? sum - Depth : sum);
  endfunction

  // PUSH PLACES
  logic [PtrWidth-1:0] push_slot[PushPorts];
  logic [PushCountWidth-1:0] push_total;

  always_comb begin
    push_total = '0;
    for (int unsigned p = 0; p < PushPorts; p++) begin
      push_slot[p] = advance(tail_q, push_total);
      push_total   = push_total + PushCountWidth'(push_i[p]);
    end
  end

  // REGISTERS
  // A push lands after a rewrite of the same slot, which it replaces.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < Depth; k++) begin
        if (rewrite_i[k]) begin
          entry_q[k] <= rewrite_data_i[k];
        end
      end
      if (pop_i) begin
        valid_q[head_q] <= 1'b0;
        head_q <= advance(head_q, PushCountWidth'(1));
      end
      for (int unsigned p = 0; p < PushPorts; p++) begin
        if (push_i[p]) begin
          entry_q[push_slot[p]] <= push_data_i[p];
          valid_q[push_slot[p]] <= 1'b1;
        end
      end
      tail_q  <= advance(tail_q, push_total);
      count_q <= count_q + CountWidth'(push_total) - CountWidth'(pop_i);
    end
  end

  // A one-entry FIFO reads its only slot, because its one-bit pointer could
  // address past the end.
  if (Depth > 1) begin : g_head
    assign head_o = entry_q[head_q];
  end else begin : g_head_single
    assign head_o = entry_q[0];
  end

  assign empty_o      = (count_q == '0);
  assign full_o       = (32'(count_q) == Depth);
  assign count_o      = count_q;
  assign slot_valid_o = valid_q;
  assign slot_o       = entry_q;

  // CHECKS
  `include "mkl1_assert.svh"
  `MKL1_ASSERT(fifo_no_push_full, 32'(count_q) + 32'(push_total) <= Depth + 32'(pop_i))
  `MKL1_ASSERT(fifo_no_pop_empty, !(pop_i && empty_o))
  `MKL1_ASSERT(fifo_count_range, 32'(count_q) <= Depth)
  `MKL1_ASSERT(fifo_pointers_agree, (head_q == tail_q) == (count_q == '0 || 32'(count_q) == Depth))
  `MKL1_ASSERT(fifo_slots_agree, $countones(valid_q) == 32'(count_q))
  `MKL1_ASSERT(fifo_head_valid, empty_o || valid_q[head_q])
  `MKL1_ASSERT(fifo_rewrite_live, (rewrite_i & ~valid_q) == '0)

endmodule
