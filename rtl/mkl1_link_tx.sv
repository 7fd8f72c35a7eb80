// Credited sender of one L2 link with a registered output.
module mkl1_link_tx
  import mkl1_pkg::*;
#(
    parameter type payload_t = logic
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     active_i,      // both sides active: credits count
    input  logic     link_up_i,     // sends allowed
    input  logic     credit_i,
    input  logic     send_valid_i,
    input  payload_t send_i,
    output logic     send_ready_o,
    output logic     valid_o,
    output payload_t payload_o
);

  `include "mkl1_assert.svh"

  localparam logic [CreditCntWidth-1:0] CreditMax = '1;

  logic [CreditCntWidth-1:0] credit_d, credit_q;
  logic     valid_q;
  payload_t payload_q;
  logic     fire;

  // CREDITS
  assign send_ready_o = link_up_i && (credit_q != '0);
  assign fire = send_valid_i && send_ready_o;

  always_comb begin
    credit_d = credit_q;
    if (!active_i) begin
      credit_d = '0;
    end else begin
      if (credit_i) credit_d = credit_d + 1'b1;
      if (fire) credit_d = credit_d - 1'b1;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q  <= '0;
      valid_q   <= 1'b0;
      payload_q <= '0;
    end else begin
      credit_q <= credit_d;
      valid_q  <= fire;
      if (fire) payload_q <= send_i;
    end
  end

  assign valid_o   = valid_q;
  assign payload_o = payload_q;

  // CHECKS
  `MKL1_ASSERT(CreditNoOverflow, !(active_i && credit_i && !fire && credit_q == CreditMax))
  `MKL1_ASSERT(CreditZeroWhileDown, !active_i |=> credit_q == '0)
  `MKL1_ASSERT(SendOnlyWithCredit, fire |-> credit_q != '0)

endmodule
