// Directed test of the WAY_PREDICT register through the APB completer.
module tb_apb_way_predict;
  import mkl1_pkg::*;

  parameter bit EnableSecded = 1'b1;
  parameter bit EnablePartition = 1'b1;
  parameter bit EnableCounters = 1'b1;
  parameter bit EnablePrefetch = 1'b1;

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
  logic way_predict;
  logic [31:0] err_count[NumErrKinds];
  logic [31:0] err_way_count[MaxWays];
  logic [31:0] counters[NumCounters];

  mkl1_apb_regs #(
      .EnableSecded(EnableSecded),
      .EnablePartition(EnablePartition),
      .EnableCounters(EnableCounters),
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
      .pf_enable_o(),
      .pf_distance_o(),
      .way_predict_o(way_predict),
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

  // One transfer with no wait states. The output is sampled in the access
  // phase and again in the cycle after it.
  task automatic transfer(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strobe,
                          output logic [31:0] read, output logic error,
                          output logic during_access, output logic after_access);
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
    read = prdata;
    error = pslverr;
    during_access = way_predict;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    after_access = way_predict;
  endtask

  // A write of the register. The output keeps its value through the access
  // phase and takes the new one in the cycle after it.
  task automatic write_predict(logic [31:0] data, logic [3:0] strobe, logic want, string what);
    logic [31:0] read;
    logic error;
    logic previous;
    logic during;
    logic after;
    previous = way_predict;
    transfer(1'b1, RegWayPredict, data, strobe, read, error, during, after);
    expect_eq({what, ": PSLVERR"}, 32'(error), 32'd0);
    expect_eq({what, ": way_predict_o in the access phase"}, 32'(during), 32'(previous));
    expect_eq({what, ": way_predict_o after the access phase"}, 32'(after), 32'(want));
  endtask

  task automatic expect_predict(logic want, string what);
    logic [31:0] read;
    logic error;
    logic during;
    logic after;
    transfer(1'b0, RegWayPredict, '0, 4'h0, read, error, during, after);
    expect_eq({what, ": PSLVERR"}, 32'(error), 32'd0);
    expect_eq({what, ": WAY_PREDICT"}, read, 32'(want));
    expect_eq({what, ": way_predict_o"}, 32'(after), 32'(want));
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

    // Every build has the register, on at reset
    expect_predict(1'b1, "after reset");
    write_predict(32'h0000_0000, 4'hf, 1'b0, "write of 0");
    expect_predict(1'b0, "after a write of 0");

    // Only bit 0 is stored, and other bits read 0
    write_predict(32'hffff_fffe, 4'hf, 1'b0, "write of ones above bit 0");
    expect_predict(1'b0, "after a write of ones above bit 0");
    write_predict(32'hffff_ffff, 4'hf, 1'b1, "write of all ones");
    expect_predict(1'b1, "after a write of all ones");

    // A byte whose strobe is low keeps its value
    write_predict(32'h0000_0000, 4'he, 1'b1, "write of 0 without strobe 0");
    expect_predict(1'b1, "after a write of 0 without strobe 0");
    write_predict(32'h0000_0000, 4'h1, 1'b0, "write of 0 with strobe 0 alone");
    expect_predict(1'b0, "after a write of 0 with strobe 0 alone");

    // The next word is another register, and this one keeps its value
    write_predict(32'h0000_0001, 4'hf, 1'b1, "write of 1");
    expect_predict(1'b1, "after a write of 1");

    // A reset brings the reset value back
    write_predict(32'h0000_0000, 4'hf, 1'b0, "write of 0 before reset");
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    expect_predict(1'b1, "after a second reset");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS tb_apb_way_predict");
    $finish;
  end

endmodule
