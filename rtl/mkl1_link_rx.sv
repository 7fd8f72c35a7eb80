// Credit return of one L2 link receiver.
module mkl1_link_rx
  import mkl1_pkg::*;
#(
    parameter int unsigned Capacity = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      link_up_i,
    input  logic                      valid_i,
    input  logic [CreditCntWidth-1:0] free_i,
    output logic                      take_o,
    output logic                      credit_o
);

  `include "mkl1_assert.svh"

  // Credits held by the sender: returned and not yet used
  logic [CreditCntWidth-1:0] granted_d, granted_q;
  logic credit_q;
  logic give;

  assign take_o = link_up_i && valid_i;

  // A credit goes back only for a free slot that the sender does not already
  // own, so slots still busy when the link comes up are credited once freed.
  assign give   = link_up_i && (free_i > granted_q);

  always_comb begin
    granted_d = granted_q;
    if (!link_up_i) begin
      granted_d = '0;
    end else begin
      if (give) granted_d = granted_d + 1'b1;
      if (take_o) granted_d = granted_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
      credit_q  <= 1'b0;
    end else begin
      granted_q <= granted_d;
      credit_q  <= give;
    end
  end

  assign credit_o = credit_q;

  // CHECKS
  `MKL1_ASSERT(TakeOnlyWithCredit, take_o |-> granted_q != '0)
  `MKL1_ASSERT(FreeWithinCapacity, free_i <= CreditCntWidth'(Capacity))
  `MKL1_ASSERT(GrantedWithinFree, granted_q <= free_i)

endmodule
