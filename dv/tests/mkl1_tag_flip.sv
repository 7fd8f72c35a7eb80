// Tag parity errors on request of a test, written into the behavioural tag RAMs.
module mkl1_tag_flip
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned TagWidth = PpnWidth,
    localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1
) (
    input logic clk_i
);

  // The flip is made between clock edges, so it reads as a bit that changed
  // while the line sat in the array.
  for (genvar way = 0; way < NumWays; way++) begin : g_flip
    int unsigned served = 0;

    always @(negedge clk_i) begin
      if (mkl1_tests_pkg::tag_flip_count != served) begin
        logic [SetBits-1:0] set;
        logic [TagWidth-1:0] tag;
        served = mkl1_tests_pkg::tag_flip_count;
        set = mkl1_tests_pkg::tag_flip_address[LineOffsetWidth+:SetBits];
        tag = mkl1_tests_pkg::tag_flip_address[PaddrWidth-1-:TagWidth];
        if (g_way[way].g_used.u_ram.g_flops.mem_q[set][TagWidth-1:0] == tag) begin
          g_way[way].g_used.u_ram.g_flops.mem_q[set][TagWidth] =
              !g_way[way].g_used.u_ram.g_flops.mem_q[set][TagWidth];
        end
      end
    end
  end

endmodule

bind mkl1_tag_array mkl1_tag_flip #(
    .NumSets (NumSets),
    .NumWays (NumWays),
    .TagWidth(TagWidth)
) u_tag_flip (
    .clk_i(clk_i)
);
