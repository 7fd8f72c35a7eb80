// Top-level testbench of the cache: clock, reset, models and port checks.

`ifndef MKL1_TB_THREADS
`define MKL1_TB_THREADS 8
`endif
`ifndef MKL1_TB_SETS
`define MKL1_TB_SETS 64
`endif
`ifndef MKL1_TB_WAYS
`define MKL1_TB_WAYS 8
`endif
`ifndef MKL1_TB_MSHRS
`define MKL1_TB_MSHRS 16
`endif
`ifndef MKL1_TB_SB_DEPTH
`define MKL1_TB_SB_DEPTH 8
`endif
`ifndef MKL1_TB_MQ_DEPTH
`define MKL1_TB_MQ_DEPTH 4
`endif
`ifndef MKL1_TB_WBB
`define MKL1_TB_WBB 4
`endif
`ifdef MKL1_TB_MINIMAL
`define MKL1_TB_OPTIONS 1'b0
`else
`define MKL1_TB_OPTIONS 1'b1
`endif

module mkl1_tb
  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;
  import mkl1_tb_pkg::*;
#(
  parameter int unsigned NumThreads = `MKL1_TB_THREADS,
  parameter int unsigned NumSets = `MKL1_TB_SETS,
  parameter int unsigned NumWays = `MKL1_TB_WAYS,
  parameter int unsigned NumMshrs = `MKL1_TB_MSHRS,
  parameter int unsigned SbDepth = `MKL1_TB_SB_DEPTH,
  parameter int unsigned MqDepth = `MKL1_TB_MQ_DEPTH,
  parameter int unsigned NumWbb = `MKL1_TB_WBB,
  parameter bit EnableSecded = `MKL1_TB_OPTIONS,
  parameter bit EnablePartition = `MKL1_TB_OPTIONS,
  parameter bit EnableCounters = `MKL1_TB_OPTIONS,
  parameter bit EnablePrefetch = `MKL1_TB_OPTIONS
);

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  logic core_req_valid_i = 1'b0;
  logic core_req_ready_o;
  core_req_t core_req_i = '0;
  ppn_t core_req_ppn_i = '0;
  logic core_rsp_valid_o;
  core_rsp_t core_rsp_o;
  logic [NumThreads-1:0] core_wake_o;

  logic l1_active_o;
  logic l2_active_i = 1'b0;
  logic l2_req_valid_o;
  l2_req_t l2_req_o;
  logic l2_req_credit_i = 1'b0;
  logic l2_rsp_valid_i = 1'b0;
  l2_rsp_t l2_rsp_i = '0;
  logic l2_rsp_credit_o;
  logic l2_dat_valid_i = 1'b0;
  l2_dat_t l2_dat_i = '0;
  logic l2_dat_credit_o;
  logic l2_snp_valid_i = 1'b0;
  l2_snp_t l2_snp_i = '0;
  logic l2_snp_credit_o;
  logic l1_rsp_valid_o;
  l1_rsp_t l1_rsp_o;
  logic l1_rsp_credit_i = 1'b0;
  logic l1_dat_valid_o;
  l1_dat_t l1_dat_o;
  logic l1_dat_credit_i = 1'b0;

  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [11:0] paddr_i = '0;
  logic [31:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic pready_o;
  logic [31:0] prdata_o;
  logic pslverr_o;
  logic irq_o;

  logic dir_event = 1'b0;
  mesi_e dir_l1 = MesiI;
  mesi_e dir_peer = MesiI;
  logic [CreditCntWidth-1:0] req_credit_count = '0;
  logic [CreditCntWidth-1:0] l1_rsp_credit_count = '0;
  logic [CreditCntWidth-1:0] l1_dat_credit_count = '0;

  // Reset falls after time zero, so the asynchronous reset sees an edge.
  initial #1 rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  mkl1_top #(
    .NumThreads(NumThreads),
    .NumSets(NumSets),
    .NumWays(NumWays),
    .NumMshrs(NumMshrs),
    .SbDepth(SbDepth),
    .MqDepth(MqDepth),
    .NumWbb(NumWbb),
    .EnableSecded(EnableSecded),
    .EnablePartition(EnablePartition),
    .EnableCounters(EnableCounters),
    .EnablePrefetch(EnablePrefetch)
  ) dut (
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

  mkl1_port_sva #(
    .NumThreads(NumThreads)
  ) port_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .core_req_valid_i(core_req_valid_i),
    .core_req_ready_o(core_req_ready_o),
    .core_req_i(core_req_i),
    .core_rsp_valid_o(core_rsp_valid_o),
    .core_rsp_o(core_rsp_o),
    .core_wake_o(core_wake_o),
    .l1_active_o(l1_active_o),
    .l2_active_i(l2_active_i),
    .l2_req_valid_o(l2_req_valid_o),
    .l2_req_o(l2_req_o),
    .l2_req_credit_i(l2_req_credit_i),
    .l2_rsp_valid_i(l2_rsp_valid_i),
    .l2_rsp_credit_o(l2_rsp_credit_o),
    .l2_dat_valid_i(l2_dat_valid_i),
    .l2_dat_credit_o(l2_dat_credit_o),
    .l2_snp_valid_i(l2_snp_valid_i),
    .l2_snp_credit_o(l2_snp_credit_o),
    .l1_rsp_valid_o(l1_rsp_valid_o),
    .l1_rsp_o(l1_rsp_o),
    .l1_rsp_credit_i(l1_rsp_credit_i),
    .l1_dat_valid_o(l1_dat_valid_o),
    .l1_dat_credit_i(l1_dat_credit_i),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pready_o(pready_o),
    .prdata_o(prdata_o),
    .pslverr_o(pslverr_o),
    .irq_o(irq_o),
    .req_credit_count_i(req_credit_count),
    .l1_rsp_credit_count_i(l1_rsp_credit_count),
    .l1_dat_credit_count_i(l1_dat_credit_count),
    .dir_event_i(dir_event),
    .dir_l1_i(dir_l1),
    .dir_peer_i(dir_peer)
  );

  mkl1_tb_backdoor #(
    .NumWays(NumWays)
  ) backdoor (
    .clk_i(clk_i),
    .irq_i(irq_o)
  );

  // ---------------------------------------------------------------------------
  // PROGRAM SELECTION
  // ---------------------------------------------------------------------------
  mkl1_env env;
  mkl1_tb_config settings;
  mkl1_program test_program;

  initial begin
    string test_name;
    string names;
    int unsigned seed;

    seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_smoke";
    void'($value$plusargs("seed=%d", seed));
    mkl1_tb_log::test_name = test_name;
    mkl1_tb_log::seed = seed;
    void'($urandom(seed));

`ifndef MKL1_TB_NO_TESTS
    mkl1_tests_pkg::register_tests();
`endif
    mkl1_perf_pkg::register_tests();
    mkl1_snoop_stress_pkg::register_tests();
    mkl1_pf_pkg::register_monitor();

    test_program = mkl1_test_registry::create(test_name);
    if (test_program == null) begin
      foreach (mkl1_test_registry::makers[name]) names = {names, " ", name};
      $fatal(1, "no test named %s; known:%s", test_name, names);
    end

    settings = new();
    settings.threads = NumThreads;
    settings.sets = NumSets;
    settings.ways = NumWays;
    settings.mshrs = NumMshrs;
    settings.secded = EnableSecded;
    settings.partition = EnablePartition;
    settings.counters = EnableCounters;
    settings.prefetch = EnablePrefetch;
    settings.test_name = test_name;
    settings.seed = seed;
    test_program.setup(settings);
    apply_plusargs(settings);
    req_credit_count = CreditCntWidth'(settings.req_credits);
    l1_rsp_credit_count = CreditCntWidth'(settings.l1_rsp_credits);
    l1_dat_credit_count = CreditCntWidth'(settings.l1_dat_credits);

    env = new(settings, test_program);
    env.start();
    $display("test %s seed %0d threads %0d sets %0d ways %0d options %0d latency %0d", test_name,
             seed, NumThreads, NumSets, NumWays, EnableSecded, settings.l2_latency);

    wait (rst_ni === 1'b1);
    @(posedge clk_i);
    // With +pf_enable the program starts once the testbench's own write
    // after the first reset is done, so that its first access is not timed
    // behind it.
    if (settings.pf_program) begin
      @(negedge clk_i);
      while (env.apb.posted_done == 0 || env.apb.posted_open != 0) @(negedge clk_i);
    end
    test_program.run_apb(env.apb);
  end

  // ---------------------------------------------------------------------------
  // CYCLE LOOP
  // ---------------------------------------------------------------------------
  // Outputs are read before the edge updates them, and inputs change after it.
  always @(posedge clk_i) begin
    if (env != null && env.phase != PhaseOver) begin
      env.s_rst_n = rst_ni;
      env.s_ready = core_req_ready_o;
      env.s_rsp_valid = core_rsp_valid_o;
      env.s_rsp = core_rsp_o;
      env.s_wake = thread_mask_t'(core_wake_o);
      env.s_l1_active = l1_active_o;
      env.s_req_valid = l2_req_valid_o;
      env.s_req = l2_req_o;
      env.s_rsp_credit = l2_rsp_credit_o;
      env.s_dat_credit = l2_dat_credit_o;
      env.s_snp_credit = l2_snp_credit_o;
      env.s_l1_rsp_valid = l1_rsp_valid_o;
      env.s_l1_rsp = l1_rsp_o;
      env.s_l1_dat_valid = l1_dat_valid_o;
      env.s_l1_dat = l1_dat_o;
      env.s_pready = pready_o;
      env.s_prdata = prdata_o;
      env.s_pslverr = pslverr_o;
      env.tick();

      rst_ni <= env.rst_n;
      core_req_valid_i <= env.core.drive_valid;
      core_req_i <= env.core.request();
      core_req_ppn_i <= env.core.ppn();
      l2_active_i <= env.home.active_out;
      l2_req_credit_i <= env.home.req_credit;
      l1_rsp_credit_i <= env.home.l1_rsp_credit;
      l1_dat_credit_i <= env.home.l1_dat_credit;
      l2_rsp_valid_i <= env.home.rsp_valid;
      l2_rsp_i <= env.home.rsp_valid ? env.home.rsp_out : '0;
      l2_dat_valid_i <= env.home.dat_valid;
      l2_dat_i <= env.home.dat_valid ? env.home.dat_out : '0;
      l2_snp_valid_i <= env.home.snp_valid;
      l2_snp_i <= env.home.snp_valid ? env.home.snp_out : '0;
      psel_i <= env.apb.psel;
      penable_i <= env.apb.penable;
      pwrite_i <= env.apb.pwrite;
      paddr_i <= env.apb.paddr;
      pwdata_i <= env.apb.pwdata;
      pstrb_i <= env.apb.pstrb;
      dir_event <= env.home.dir_event;
      dir_l1 <= env.home.dir_l1;
      dir_peer <= env.home.dir_peer;

      if (env.phase == PhaseOver) begin
        int unsigned errors;
        errors = env.total_errors();
        env.summary();
        if (errors == 0) begin
          $display("PASS test %s seed %0d cycles %0d", settings.test_name, settings.seed, env.cycle);
          $finish;
        end else begin
          $fatal(1, "FAIL test %s seed %0d: %0d errors", settings.test_name, settings.seed, errors);
        end
      end
    end
  end

endmodule
