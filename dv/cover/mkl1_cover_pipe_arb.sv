// Cover points of the arbiter: side reads held off by a full write-half queue, and the core's ready lowered for its room.
`include "mkl1_assert.svh"

module mkl1_cover_pipe_arb
  import mkl1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic drain_valid_i,
    input logic drain_full_i,
    input logic scrub_valid_i,
    input logic rmw_room_i,
    input logic rmw_core_room_i,
    input logic core_turn_i,
    input logic sweep_aged_i,
    input logic pf_aged_i
);

  `MKL1_COVER(WriteQueueFullDrainWaits, drain_valid_i && !drain_full_i && !rmw_room_i)
  `MKL1_COVER(WriteQueueFullScrubWaits, scrub_valid_i && !rmw_room_i)

  // Ready falls for write-half room alone
  `MKL1_COVER(CoreReadyLowForRoom, !rmw_core_room_i && core_turn_i && !sweep_aged_i && !pf_aged_i)

endmodule

bind mkl1_pipe_arb mkl1_cover_pipe_arb u_cover_pipe_arb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .drain_valid_i  (drain_valid_i),
    .drain_full_i   (drain_full_i),
    .scrub_valid_i  (scrub_valid_i),
    .rmw_room_i     (rmw_room_i),
    .rmw_core_room_i(rmw_core_room_i),
    .core_turn_i    (core_turn),
    .sweep_aged_i   (sweep_aged),
    .pf_aged_i      (pf_aged)
);
