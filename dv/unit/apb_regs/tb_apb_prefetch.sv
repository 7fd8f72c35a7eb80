// Directed test of the PREFETCH_CTRL register and the BUILD bits through the APB completer.
module tb_apb_prefetch;
  import mkl1_pkg::*;

  parameter bit EnablePrefetch = 1'b1;

  localparam int unsigned NumThreads = 8;
  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth/8-1:0] pstrb;
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
  thread_mask_t pf_enable;
  distance_t pf_distance;
  logic [31:0] err_count[NumErrKinds];
  logic [31:0] err_way_count[MaxWays];
  logic [31:0] counters[NumCounters];

  mkl1_apb_regs #(
      .NumThreads(NumThreads),
      .EnablePrefetch(EnablePrefetch)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(3'd0),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .part_mask_o(),
      .thread_park_o(),
      .way_cmd_valid_o(),
      .way_cmd_way_o(),
      .way_cmd_disable_o(),
      .maint_cmd_valid_o(),
      .maint_cmd_o(),
      .maint_cmd_whole_o(),
      .err_w1c_o(),
      .err_irq_enable_o(),
      .retire_threshold_o(),
      .counter_enable_o(),
      .counter_clear_o(),
      .pf_enable_o(pf_enable),
      .pf_distance_o(pf_distance),
      .links_active_i(1'b1),
      .way_busy_i(1'b0),
      .way_refused_i(1'b0),
      .way_enabled_i('1),
      .way_disabled_i('0),
      .quiesced_i('0),
      .maint_busy_i(1'b0),
      .err_status_i('0),
      .err_log_valid_i(1'b0),
      .err_log_i('0),
      .err_count_i(err_count),
      .err_way_count_i(err_way_count),
      .counter_i(counters)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  function automatic void expect_eq(string what, logic [31:0] got, logic [31:0] want);
    if (got !== want) begin
      errors++;
      $error("cycle %0d: %s: got %0h, expected %0h", cycle, what, got, want);
    end
  endfunction

  // One transfer, setup then access, with no wait states expected
  task automatic transfer(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                          output logic [31:0] read, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    expect_eq("pready", 32'(pready), 32'd1);
    read  = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hf);
    logic [31:0] read;
    logic error;
    transfer(1'b1, addr, data, strobe, read, error);
    expect_eq($sformatf("PSLVERR on a write to %03h", addr), 32'(error), 32'd0);
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] read;
    logic error;
    transfer(1'b0, addr, '0, 4'h0, read, error);
    expect_eq($sformatf("PSLVERR on a read of %s", what), 32'(error), 32'd0);
    expect_eq(what, read, want);
  endtask

  // PREFETCH_CTRL as it should read, and the outputs it should drive
  task automatic expect_prefetch(logic [7:0] enable, int distance, string what);
    expect_reg(RegPrefetchCtrl, EnablePrefetch ? {21'd0, 3'(distance - 1), enable} : 32'd0, what);
    expect_eq({what, ": pf_enable_o"}, 32'(pf_enable), EnablePrefetch ? 32'(enable) : 32'd0);
    expect_eq({what, ": pf_distance_o"}, 32'(pf_distance),
              32'(EnablePrefetch ? distance : PrefetchResetDistance));
  endtask

  initial begin
    for (int k = 0; k < NumErrKinds; k++) err_count[k] = '0;
    for (int w = 0; w < MaxWays; w++) err_way_count[w] = '0;
    for (int n = 0; n < NumCounters; n++) counters[n] = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    expect_reg(RegBuild, {28'd0, EnablePrefetch, 3'b111}, "BUILD");
    expect_prefetch(8'h00, 4, "PREFETCH_CTRL after reset");

    write_reg(RegPrefetchCtrl, 32'hffff_f5a5);
    expect_prefetch(8'ha5, 6, "PREFETCH_CTRL after a full write");

    // Byte 1 alone moves the distance, byte 0 alone the enables
    write_reg(RegPrefetchCtrl, 32'h0000_0700, 4'h2);
    expect_prefetch(8'ha5, 8, "PREFETCH_CTRL after a write of byte 1");
    write_reg(RegPrefetchCtrl, 32'h0000_003c, 4'h1);
    expect_prefetch(8'h3c, 8, "PREFETCH_CTRL after a write of byte 0");
    write_reg(RegPrefetchCtrl, 32'h0000_0000, 4'hc);
    expect_prefetch(8'h3c, 8, "PREFETCH_CTRL after a write of bytes 2 and 3");
    write_reg(RegPrefetchCtrl, 32'h0000_00ff);
    expect_prefetch(8'hff, 1, "PREFETCH_CTRL at distance 1");

    // A reset brings the reset values back
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    expect_prefetch(8'h00, 4, "PREFETCH_CTRL after a second reset");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS tb_apb_prefetch");
    $finish;
  end

endmodule
