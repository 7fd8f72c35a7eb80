// The six credited L2 links and their activity handshake.
module mkl1_coh_links
  import mkl1_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // L2 ports
    output logic    l1_active_o,
    input  logic    l2_active_i,
    output logic    l2_req_valid_o,
    output l2_req_t l2_req_o,
    input  logic    l2_req_credit_i,
    input  logic    l2_rsp_valid_i,
    input  l2_rsp_t l2_rsp_i,
    output logic    l2_rsp_credit_o,
    input  logic    l2_dat_valid_i,
    input  l2_dat_t l2_dat_i,
    output logic    l2_dat_credit_o,
    input  logic    l2_snp_valid_i,
    input  l2_snp_t l2_snp_i,
    output logic    l2_snp_credit_o,
    output logic    l1_rsp_valid_o,
    output l1_rsp_t l1_rsp_o,
    input  logic    l1_rsp_credit_i,
    output logic    l1_dat_valid_o,
    output l1_dat_t l1_dat_o,
    input  logic    l1_dat_credit_i,

    output logic link_up_o,

    // Senders
    input  logic    req_send_valid_i,
    input  l2_req_t req_send_i,
    output logic    req_send_ready_o,
    input  logic    rsp_send_valid_i,
    input  l1_rsp_t rsp_send_i,
    output logic    rsp_send_ready_o,
    input  logic    dat_send_valid_i,
    input  l1_dat_t dat_send_i,
    output logic    dat_send_ready_o,

    // Receivers
    output logic                         rsp_in_valid_o,
    output l2_rsp_t                      rsp_in_o,
    input  logic    [CreditCntWidth-1:0] rsp_in_free_i,
    output logic                         dat_in_valid_o,
    output l2_dat_t                      dat_in_o,
    input  logic    [CreditCntWidth-1:0] dat_in_free_i,
    output logic                         snp_in_valid_o,
    output l2_snp_t                      snp_in_o,
    input  logic    [CreditCntWidth-1:0] snp_in_free_i
);

  `include "mkl1_assert.svh"

  logic l1_active_q;
  logic link_up_q;
  logic both_active;

  // ACTIVITY HANDSHAKE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_active_q <= 1'b0;
      link_up_q   <= 1'b0;
    end else begin
      l1_active_q <= 1'b1;
      link_up_q   <= l1_active_q && l2_active_i;
    end
  end

  assign l1_active_o = l1_active_q;
  assign link_up_o   = link_up_q;

  // The home may return a credit in the first cycle that both sides are
  // active, so the senders count from then on and send a cycle later.
  assign both_active = l1_active_q && l2_active_i;

  // SENDERS
  mkl1_link_tx #(
      .payload_t(l2_req_t)
  ) u_req_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (both_active),
      .link_up_i   (link_up_q),
      .credit_i    (l2_req_credit_i),
      .send_valid_i(req_send_valid_i),
      .send_i      (req_send_i),
      .send_ready_o(req_send_ready_o),
      .valid_o     (l2_req_valid_o),
      .payload_o   (l2_req_o)
  );

  mkl1_link_tx #(
      .payload_t(l1_rsp_t)
  ) u_rsp_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (both_active),
      .link_up_i   (link_up_q),
      .credit_i    (l1_rsp_credit_i),
      .send_valid_i(rsp_send_valid_i),
      .send_i      (rsp_send_i),
      .send_ready_o(rsp_send_ready_o),
      .valid_o     (l1_rsp_valid_o),
      .payload_o   (l1_rsp_o)
  );

  mkl1_link_tx #(
      .payload_t(l1_dat_t)
  ) u_dat_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (both_active),
      .link_up_i   (link_up_q),
      .credit_i    (l1_dat_credit_i),
      .send_valid_i(dat_send_valid_i),
      .send_i      (dat_send_i),
      .send_ready_o(dat_send_ready_o),
      .valid_o     (l1_dat_valid_o),
      .payload_o   (l1_dat_o)
  );

  // RECEIVERS
  mkl1_link_rx #(
      .Capacity(L2RspCredits)
  ) u_rsp_rx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up_q),
      .valid_i  (l2_rsp_valid_i),
      .free_i   (rsp_in_free_i),
      .take_o   (rsp_in_valid_o),
      .credit_o (l2_rsp_credit_o)
  );

  mkl1_link_rx #(
      .Capacity(L2DatCredits)
  ) u_dat_rx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up_q),
      .valid_i  (l2_dat_valid_i),
      .free_i   (dat_in_free_i),
      .take_o   (dat_in_valid_o),
      .credit_o (l2_dat_credit_o)
  );

  mkl1_link_rx #(
      .Capacity(L2SnpCredits)
  ) u_snp_rx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up_q),
      .valid_i  (l2_snp_valid_i),
      .free_i   (snp_in_free_i),
      .take_o   (snp_in_valid_o),
      .credit_o (l2_snp_credit_o)
  );

  assign rsp_in_o = l2_rsp_i;
  assign dat_in_o = l2_dat_i;
  assign snp_in_o = l2_snp_i;

  // CHECKS
  `MKL1_ASSERT(UpOnlyWhenActive, link_up_q |-> l1_active_q)
  `MKL1_ASSERT_KNOWN(RspInKnown, l2_rsp_valid_i)
  `MKL1_ASSERT_KNOWN(DatInKnown, l2_dat_valid_i)
  `MKL1_ASSERT_KNOWN(SnpInKnown, l2_snp_valid_i)
  `MKL1_ASSERT_KNOWN(ActiveInKnown, l2_active_i)

endmodule
