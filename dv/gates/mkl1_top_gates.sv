// Stands in for mkl1_top with the synthesized netlist of the full build.
module mkl1_top
  import mkl1_pkg::*;
#(
  parameter int unsigned NumThreads = DefThreads,
  parameter int unsigned NumSets = DefSets,
  parameter int unsigned NumWays = DefWays,
  parameter int unsigned NumMshrs = DefMshrs,
  parameter int unsigned SbDepth = DefSbDepth,
  parameter int unsigned MqDepth = DefMqDepth,
  parameter int unsigned NumWbb = DefWbb,
  parameter bit EnableSecded = 1'b1,
  parameter bit EnablePartition = 1'b1,
  parameter bit EnableCounters = 1'b1,
  parameter bit EnablePrefetch = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  // Core
  input logic core_req_valid_i,
  output logic core_req_ready_o,
  input core_req_t core_req_i,
  input ppn_t core_req_ppn_i,
  output logic core_rsp_valid_o,
  output core_rsp_t core_rsp_o,
  output logic [NumThreads-1:0] core_wake_o,

  // L2 links
  output logic l1_active_o,
  input logic l2_active_i,
  output logic l2_req_valid_o,
  output l2_req_t l2_req_o,
  input logic l2_req_credit_i,
  input logic l2_rsp_valid_i,
  input l2_rsp_t l2_rsp_i,
  output logic l2_rsp_credit_o,
  input logic l2_dat_valid_i,
  input l2_dat_t l2_dat_i,
  output logic l2_dat_credit_o,
  input logic l2_snp_valid_i,
  input l2_snp_t l2_snp_i,
  output logic l2_snp_credit_o,
  output logic l1_rsp_valid_o,
  output l1_rsp_t l1_rsp_o,
  input logic l1_rsp_credit_i,
  output logic l1_dat_valid_o,
  output l1_dat_t l1_dat_o,
  input logic l1_dat_credit_i,

  // APB4
  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  input logic [ApbAddrWidth-1:0] paddr_i,
  input logic [ApbDataWidth-1:0] pwdata_i,
  input logic [ApbDataWidth/8-1:0] pstrb_i,
  input logic [2:0] pprot_i,
  output logic pready_o,
  output logic [ApbDataWidth-1:0] prdata_o,
  output logic pslverr_o,

  output logic irq_o
);

  // The netlist is the full build at the default sizes only.
  initial begin
    if (NumThreads != DefThreads || NumSets != DefSets || NumWays != DefWays || NumMshrs != DefMshrs ||
        SbDepth != DefSbDepth || MqDepth != DefMqDepth || NumWbb != DefWbb || !EnableSecded ||
        !EnablePartition || !EnableCounters || !EnablePrefetch)
      $fatal(1, "mkl1_top: the netlist holds the full build only");
  end

  mkl1_top_gates u_gates (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .core_req_valid_i(core_req_valid_i),
    .core_req_ready_o(core_req_ready_o),
    .core_req_i(core_req_i),
    .core_req_ppn_i(core_req_ppn_i),
    .core_rsp_valid_o(core_rsp_valid_o),
    .core_rsp_o(core_rsp_o),
    .core_wake_o(core_wake_o),
    .l1_active_o(l1_active_o),
    .l2_active_i(l2_active_i),
    .l2_req_valid_o(l2_req_valid_o),
    .l2_req_o(l2_req_o),
    .l2_req_credit_i(l2_req_credit_i),
    .l2_rsp_valid_i(l2_rsp_valid_i),
    .l2_rsp_i(l2_rsp_i),
    .l2_rsp_credit_o(l2_rsp_credit_o),
    .l2_dat_valid_i(l2_dat_valid_i),
    .l2_dat_i(l2_dat_i),
    .l2_dat_credit_o(l2_dat_credit_o),
    .l2_snp_valid_i(l2_snp_valid_i),
    .l2_snp_i(l2_snp_i),
    .l2_snp_credit_o(l2_snp_credit_o),
    .l1_rsp_valid_o(l1_rsp_valid_o),
    .l1_rsp_o(l1_rsp_o),
    .l1_rsp_credit_i(l1_rsp_credit_i),
    .l1_dat_valid_o(l1_dat_valid_o),
    .l1_dat_o(l1_dat_o),
    .l1_dat_credit_i(l1_dat_credit_i),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .paddr_i(paddr_i),
    .pwdata_i(pwdata_i),
    .pstrb_i(pstrb_i),
    .pprot_i(pprot_i),
    .pready_o(pready_o),
    .prdata_o(prdata_o),
    .pslverr_o(pslverr_o),
    .irq_o(irq_o)
  );

endmodule
