// Tag array: one RAM per way, each entry a tag and its even parity bit.
`include "mkl1_assert.svh"

module mkl1_tag_array
  import mkl1_pkg::*;
#(
    parameter  int unsigned NumSets  = DefSets,
    parameter  int unsigned NumWays  = DefWays,
    parameter  int unsigned TagWidth = PpnWidth,
    localparam int unsigned SetBits  = (NumSets > 1) ? $clog2(NumSets) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Read every way of a set
    input logic               rd_valid_i,
    input logic [SetBits-1:0] rd_set_i,

    // Write one way
    input logic                    wr_valid_i,
    input logic     [ SetBits-1:0] wr_set_i,
    input way_idx_t                wr_way_i,
    input logic     [TagWidth-1:0] wr_tag_i,

    // Cycle after the read
    output logic      [MaxWays-1:0][TagWidth-1:0] rd_tag_o,
    output way_mask_t                             rd_parity_error_o
);

  localparam int unsigned EntryWidth = TagWidth + 1;

  logic [EntryWidth-1:0] wr_entry;

  assign wr_entry = {^wr_tag_i, wr_tag_i};

  for (genvar way = 0; way < MaxWays; way++) begin : g_way
    if (way < NumWays) begin : g_used
      logic                  way_write;
      logic [   SetBits-1:0] way_addr;
      logic [EntryWidth-1:0] way_rdata;

      assign way_write = wr_valid_i && (wr_way_i == way_idx_t'(way));
      assign way_addr  = way_write ? wr_set_i : rd_set_i;

      mkl1_sram_sp #(
          .Depth(NumSets),
          .Width(EntryWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (rd_valid_i || way_write),
          .we_i   (way_write),
          .addr_i (way_addr),
          .wdata_i(wr_entry),
          .rdata_o(way_rdata)
      );

      assign rd_tag_o[way] = way_rdata[TagWidth-1:0];
      assign rd_parity_error_o[way] = ^way_rdata;
    end else begin : g_unused
      assign rd_tag_o[way] = '0;
      assign rd_parity_error_o[way] = 1'b0;
    end
  end

  // ASSERTIONS
  `MKL1_ASSERT(TagReadWriteExclusive, !(rd_valid_i && wr_valid_i))

endmodule
