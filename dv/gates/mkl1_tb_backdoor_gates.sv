// Takes the place of the testbench backdoor when the top is a netlist.
module mkl1_tb_backdoor #(
  parameter int unsigned NumWays = 8
) (
  input logic clk_i,
  input logic irq_i
);

  import mkl1_tb_backdoor_pkg::*;

  // The netlist has no arrays to reach, so no RAM is registered and ready()
  // stays false. The falling-edge event is kept for tests that wait on it.
  initial begin
    groups = 2;
    banks = NumWays;
  end

  always @(negedge clk_i) begin
    irq_level = irq_i;
    ->falling_edge;
  end

endmodule
