module mkl1_gates_reset_tb;

  import mkl1_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned WatchCycles = 400;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  logic [DefThreads-1:0] core_wake_o;
  logic core_req_ready_o, core_rsp_valid_o;
  logic l1_active_o, l2_req_valid_o, l2_rsp_credit_o, l2_dat_credit_o, l2_snp_credit_o;
  logic l1_rsp_valid_o, l1_dat_valid_o;
  logic pready_o, pslverr_o, irq_o;
  core_rsp_t core_rsp_o;
  l2_req_t l2_req_o;
  l1_rsp_t l1_rsp_o;
  l1_dat_t l1_dat_o;
  logic [ApbDataWidth-1:0] prdata_o;

  always #5 clk_i = ~clk_i;

  // DESIGN
  // Every input is idle and known. Every flop and macro of the netlist
  // starts unknown.
  mkl1_top_gates dut (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .core_req_valid_i(1'b0),
    .core_req_ready_o(core_req_ready_o),
    .core_req_i('0),
    .core_req_ppn_i('0),
    .core_rsp_valid_o(core_rsp_valid_o),
    .core_rsp_o(core_rsp_o),
    .core_wake_o(core_wake_o),
    .l1_active_o(l1_active_o),
    .l2_active_i(1'b1),
    .l2_req_valid_o(l2_req_valid_o),
    .l2_req_o(l2_req_o),
    .l2_req_credit_i(1'b0),
    .l2_rsp_valid_i(1'b0),
    .l2_rsp_i('0),
    .l2_rsp_credit_o(l2_rsp_credit_o),
    .l2_dat_valid_i(1'b0),
    .l2_dat_i('0),
    .l2_dat_credit_o(l2_dat_credit_o),
    .l2_snp_valid_i(1'b0),
    .l2_snp_i('0),
    .l2_snp_credit_o(l2_snp_credit_o),
    .l1_rsp_valid_o(l1_rsp_valid_o),
    .l1_rsp_o(l1_rsp_o),
    .l1_rsp_credit_i(1'b0),
    .l1_dat_valid_o(l1_dat_valid_o),
    .l1_dat_o(l1_dat_o),
    .l1_dat_credit_i(1'b0),
    .psel_i(1'b0),
    .penable_i(1'b0),
    .pwrite_i(1'b0),
    .paddr_i('0),
    .pwdata_i('0),
    .pstrb_i('0),
    .pprot_i('0),
    .pready_o(pready_o),
    .prdata_o(prdata_o),
    .pslverr_o(pslverr_o),
    .irq_o(irq_o)
  );

  // CONTROL OUTPUTS
  logic [DefThreads+11:0] control;
  assign control = {
    core_req_ready_o,
    core_rsp_valid_o,
    core_wake_o,
    l1_active_o,
    l2_req_valid_o,
    l2_rsp_credit_o,
    l2_dat_credit_o,
    l2_snp_credit_o,
    l1_rsp_valid_o,
    l1_dat_valid_o,
    pready_o,
    pslverr_o,
    irq_o
  };

  localparam string ControlNames = "core_req_ready_o core_rsp_valid_o core_wake_o[7:0] l1_active_o l2_req_valid_o l2_rsp_credit_o l2_dat_credit_o l2_snp_credit_o l1_rsp_valid_o l1_dat_valid_o pready_o pslverr_o irq_o";

  // SEQUENCE
  // Reset is asserted after time zero, so the asynchronous reset sees an
  // edge, and held for a few clocks. From its release on, every control
  // output must be known at every clock edge.
  int unsigned unknown_cycles;
  int unsigned first_unknown;

  initial begin
    unknown_cycles = 0;
    first_unknown = 0;

    // The check means nothing unless the netlist starts unknown.
    #1;
    $display("gates-reset: control outputs before reset %b", control);
    if (!$isunknown(control)) $error("gates-reset: the control outputs are known before any reset");
    rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int unsigned cycle = 1; cycle <= WatchCycles; cycle++) begin
      @(posedge clk_i);
      #1;
      if ($isunknown(control)) begin
        if (unknown_cycles == 0) begin
          first_unknown = cycle;
          $display("gates-reset: cycle %0d after release, control outputs %b (%s)", cycle, control,
                   ControlNames);
        end
        unknown_cycles++;
      end
    end
    $display("gates-reset: %0d of %0d cycles after reset with an unknown control output, first at %0d",
             unknown_cycles, WatchCycles, first_unknown);
    if (unknown_cycles != 0) $error("gates-reset: a control output is unknown after reset");
    else $display("gates-reset: every control output known from the first cycle after reset");
    $finish;
  end

endmodule
