// Cover points of the L2 links: credits out with a transfer waiting, and the activity handshake.
`include "mkl1_assert.svh"

module mkl1_cover_coh_links
  import mkl1_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      l1_active_i,
    input logic                      l2_active_i,
    input logic                      link_up_i,
    input logic                      req_send_valid_i,
    input logic                      req_send_ready_i,
    input logic                      rsp_send_valid_i,
    input logic                      rsp_send_ready_i,
    input logic                      dat_send_valid_i,
    input logic                      dat_send_ready_i,
    input logic [CreditCntWidth-1:0] rsp_in_free_i,
    input logic [CreditCntWidth-1:0] dat_in_free_i
);

  // Senders: the link is up and a message waits for a credit
  `MKL1_COVER(ReqCreditsOut, link_up_i && req_send_valid_i && !req_send_ready_i)
  `MKL1_COVER(RspCreditsOut, link_up_i && rsp_send_valid_i && !rsp_send_ready_i)
  `MKL1_COVER(DatCreditsOut, link_up_i && dat_send_valid_i && !dat_send_ready_i)

  // Receivers: no free slot, so the home holds no credit. The snoop link's
  // case is the snoop table's SnoopTableFull.
  `MKL1_COVER(RspInNoCredit, link_up_i && rsp_in_free_i == '0)
  `MKL1_COVER(DatInNoCredit, link_up_i && dat_in_free_i == '0)

  // Activity handshake, each side up first
  `MKL1_COVER(BlockActiveFirst, l1_active_i && !l2_active_i)
  `MKL1_COVER(L2ActiveFirst, l2_active_i && !l1_active_i)
  `MKL1_COVER(LinkUpRequestWaits, $rose(link_up_i) && req_send_valid_i)

endmodule

bind mkl1_coh_links mkl1_cover_coh_links u_cover_coh_links (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .l1_active_i     (l1_active_o),
    .l2_active_i     (l2_active_i),
    .link_up_i       (link_up_o),
    .req_send_valid_i(req_send_valid_i),
    .req_send_ready_i(req_send_ready_o),
    .rsp_send_valid_i(rsp_send_valid_i),
    .rsp_send_ready_i(rsp_send_ready_o),
    .dat_send_valid_i(dat_send_valid_i),
    .dat_send_ready_i(dat_send_ready_o),
    .rsp_in_free_i   (rsp_in_free_i),
    .dat_in_free_i   (dat_in_free_i)
);
