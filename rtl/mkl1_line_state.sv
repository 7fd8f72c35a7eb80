// Line-state flops, read in S1 and by the sweep walk without the writes of the same cycle.
`include "mkl1_assert.svh"

module mkl1_line_state
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline read in S1, without this cycle's S2 and side writes
    input  set_idx_t                  rd_set_i,
    output line_state_t [MaxWays-1:0] rd_state_o,

    // Valid ways for the way prediction in S0, from the flops as they are
    input  set_idx_t  predict_set_i,
    output way_mask_t predict_valid_o,

    // Sweep walk, from the flops as they are
    input  set_idx_t                  sweep_set_i,
    output line_state_t [MaxWays-1:0] sweep_state_o,

    // S2 write
    input logic        wr_valid_i,
    input set_idx_t    wr_set_i,
    input way_idx_t    wr_way_i,
    input line_state_t wr_state_i,

    // A side write makes the line M and clears its clean-pending mark
    input logic     side_write_valid_i,
    input set_idx_t side_write_set_i,
    input way_idx_t side_write_way_i,

    // WbAck of the newest WriteClean: M with the clean-pending mark becomes E
    input logic     clean_ack_valid_i,
    input set_idx_t clean_ack_set_i,
    input way_idx_t clean_ack_way_i
);

  line_state_t [MaxWays-1:0] state_q[NumSets];
  line_state_t [MaxWays-1:0] state_d[NumSets];

  // NEXT STATE
  // The S2 write is applied first. A side write in the same cycle still marks
  // the line written, and a clean acknowledgement only acts on a line that is
  // still M with the mark set. An S2 write that sets the mark is a new clean
  // copy of the line, which the acknowledgement of an older WriteClean must
  // leave alone.
  function automatic line_state_t clean_acked(line_state_t state);
    line_state_t result;
    result = state;
    if (state.mesi == MesiM && state.clean_pending) begin
      result.mesi = MesiE;
      result.clean_pending = 1'b0;
    end
    return result;
  endfunction

  function automatic line_state_t next_state(line_state_t state, set_idx_t set, way_idx_t way);
    line_state_t result;
    logic written;
    result  = state;
    written = wr_valid_i && wr_set_i == set && wr_way_i == way;
    if (written) begin
      result = wr_state_i;
    end
    if (side_write_valid_i && side_write_set_i == set && side_write_way_i == way) begin
      result = side_written(result);
    end
    if (clean_ack_valid_i && clean_ack_set_i == set && clean_ack_way_i == way
        && !(written && wr_state_i.clean_pending)) begin
      result = clean_acked(result);
    end
    return result;
  endfunction

  // The pipeline read sees only the clean acknowledgement. The pass in S2
  // and a side write come from a choice made in this cycle, so S2 applies
  // them to the pass behind from registered copies. An acknowledgement that
  // the flops drop under a new clean copy is still seen here. The pass behind
  // then replays or takes that copy's state in its S2, so no choice rests on
  // it.
  function automatic line_state_t acked(line_state_t state, set_idx_t set, way_idx_t way);
    line_state_t result;
    result = state;
    if (clean_ack_valid_i && clean_ack_set_i == set && clean_ack_way_i == way) begin
      result = clean_acked(result);
    end
    return result;
  endfunction

  always_comb begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned way = 0; way < MaxWays; way++) begin
        if (way < NumWays) begin
          state_d[set][way] = next_state(state_q[set][way], set_idx_t'(set), way_idx_t'(way));
        end else begin
          state_d[set][way] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        state_q[set] <= '0;
      end
    end else begin
      state_q <= state_d;
    end
  end

  // READ PORTS
  always_comb begin
    for (int unsigned way = 0; way < MaxWays; way++) begin
      rd_state_o[way] = '0;
      sweep_state_o[way] = '0;
      predict_valid_o[way] = 1'b0;
      if (way < NumWays) begin
        predict_valid_o[way] = state_q[set_index(predict_set_i)][way].mesi != MesiI;
        rd_state_o[way] = acked(state_q[set_index(rd_set_i)][way], rd_set_i, way_idx_t'(way));
        sweep_state_o[way] = state_q[set_index(sweep_set_i)][way];
      end
    end
  end

  function automatic int unsigned set_index(set_idx_t set);
    return int'(set) & (NumSets - 1);
  endfunction

  // ASSERTIONS
  `MKL1_ASSERT(LineStateWriteInRange,
               wr_valid_i |-> (int'(wr_set_i) < NumSets && int'(wr_way_i) < NumWays))
  `MKL1_ASSERT(
      LineStateReservedInvalid,
      wr_valid_i && wr_state_i.reserved |-> wr_state_i.mesi == MesiI || wr_state_i.evicting)

endmodule
