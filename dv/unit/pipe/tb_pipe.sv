// Self-checking testbench of the access pipeline with behavioural neighbours.
module tb_pipe;
  import mkl1_pkg::*;

  localparam int unsigned Threads = 8;
  localparam int unsigned Sets = 64;
  localparam int unsigned Ways = 8;
  localparam int unsigned Watchdog = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic core_req_valid = 1'b0;
  core_req_t core_req = '0;
  ppn_t core_ppn = '0;
  logic core_ready, core_rsp_valid, outcome_valid;
  core_rsp_t core_rsp;
  s2_outcome_t outcome;
  set_idx_t hold_set;
  thread_id_t fwd_thread;
  line_addr_t fwd_line;
  word_idx_t fwd_word;
  sb_fwd_t fwd;
  logic sb_write_valid, own_set_valid, own_clear_valid;
  sb_write_t sb_write;
  line_ref_t own_set, own_clear;
  logic drain_valid = 1'b0;
  sb_drain_t drain = '0;
  logic drain_ready, drain_done_valid, drain_abort_valid;
  thread_id_t drain_done_thread, drain_abort_thread;
  sb_idx_t drain_done_entry, drain_abort_entry;
  logic own_ready, own_result_valid, own_result_requested;
  sb_own_t own_result;
  line_addr_t miss_line, wbb_line;
  logic miss_valid;
  miss_t miss;
  logic fill_valid = 1'b0;
  fill_req_t fill = '0;
  line_data_t fill_data = '0;
  line_poison_t fill_poison = '0;
  logic fill_ready, fill_done_valid, evict_ready, evict_done_valid;
  fill_done_t  fill_done;
  evict_done_t evict_done;
  logic snp_lookup_ready, snp_data_ready, snp_result_valid, line_removed_valid;
  snp_result_t snp_result;
  line_data_t snp_line;
  line_poison_t snp_poison;
  line_ref_t line_removed;
  logic rsv_set_valid, rsv_set_lost, rsv_sc_valid, rsv_write_valid;
  thread_id_t rsv_set_thread, rsv_sc_thread, rsv_write_thread, rsv_query_thread;
  line_addr_t rsv_set_line, rsv_write_line, rsv_query_line;
  amo_e  amo_op;
  size_e amo_size;
  word_t amo_old, amo_operand;
  set_idx_t repl_set, touch_set;
  thread_id_t repl_thread;
  way_mask_t repl_valid_ways, repl_exclude;
  way_idx_t repl_victim, touch_way;
  logic repl_none, touch_valid;
  logic sweep_valid = 1'b0;
  maint_req_t sweep = '0;
  logic sweep_ready, maint_result_valid;
  maint_result_t maint_result;
  set_idx_t state_set = '0;
  line_state_t [MaxWays-1:0] state_read;
  logic cbo_valid;
  thread_id_t cbo_thread;
  maint_req_t cbo;
  logic err_valid;
  err_report_t err;
  logic pf_valid = 1'b0;
  pf_req_t pf_req = '0;
  logic pf_ready, pf_train_valid;
  pf_train_t pf_train;
  pf_events_t pf_events;
  thread_mask_t pf_busy;
  mq_count_t [MaxThreads-1:0] mq_free;
  mshr_count_t mshr_spare = mshr_count_t'(DefMshrs);
  logic prefetch_drop;
  logic pf_giveback_valid;
  pf_req_t pf_giveback;
  logic rsv_query_valid;
  logic rsv_query_force = 1'b0;  // an SC sees a reservation whatever the table holds
  logic snp_lookup_valid = 1'b0;
  logic snp_data_valid = 1'b0;
  snp_req_t snp_req = '0;
  mshr_info_t [MaxMshrs-1:0] mshr_info = '0;
  logic evict_valid = 1'b0;
  evict_pass_t evict_pass = '0;
  owed_read_t [OwedReads-1:0] owed_reads = '0;

  // S1 match of the miss queues and MSHRs: one line in flight at a time
  logic match_on = 1'b0;
  line_addr_t match_line = '0;
  miss_match_t match_value = '0;
  miss_match_t miss_match;

  assign miss_match = match_on && miss_line == match_line ? match_value : '0;

  // Queued upgrade: one entry, ended by a removal of its set and way
  logic upgrade_on = 1'b0;
  set_idx_t upgrade_set;
  set_idx_t upgrade_entry_set = '0;
  way_idx_t upgrade_entry_way = '0;
  way_mask_t upgrade_ways;
  line_ref_t last_removed = '0;

  assign upgrade_ways = upgrade_on && upgrade_set == upgrade_entry_set ?
      way_mask_t'(1) << upgrade_entry_way : '0;

  always @(posedge clk) begin
    if (line_removed_valid) begin
      last_removed <= line_removed;
      if (line_removed.set == upgrade_entry_set && line_removed.way == upgrade_entry_way) begin
        upgrade_on <= 1'b0;
      end
    end
  end

  // Way prediction control and counter events
  logic way_predict = 1'b1;
  logic word_read;
  way_count_t ways_read;

  initial begin
    for (int thread = 0; thread < MaxThreads; thread++) begin
      mq_free[thread] = mq_count_t'(DefMqDepth);
    end
  end

  mkl1_pipe #(
      .NumThreads  (Threads),
      .NumSets     (Sets),
      .NumWays     (Ways),
      .EnableSecded(1'b1)
  ) dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .core_req_valid_i         (core_req_valid),
      .core_req_i               (core_req),
      .core_req_ppn_i           (core_ppn),
      .core_req_ready_o         (core_ready),
      .core_rsp_valid_o         (core_rsp_valid),
      .core_rsp_o               (core_rsp),
      .outcome_valid_o          (outcome_valid),
      .outcome_o                (outcome),
      .config_stop_i            ('0),
      .wake_i                   ('1),
      .hold_query_set_o         (hold_set),
      .hold_query_ways_i        ('0),
      .sb_fwd_thread_o          (fwd_thread),
      .sb_fwd_line_o            (fwd_line),
      .sb_fwd_word_o            (fwd_word),
      .sb_fwd_i                 (fwd),
      .sb_full_i                ('0),
      .sb_empty_i               ('1),
      .sb_write_valid_o         (sb_write_valid),
      .sb_write_o               (sb_write),
      .sb_own_set_valid_o       (own_set_valid),
      .sb_own_set_o             (own_set),
      .sb_own_clear_valid_o     (own_clear_valid),
      .sb_own_clear_o           (own_clear),
      .sb_drain_valid_i         (drain_valid),
      .sb_drain_i               (drain),
      .sb_drain_ready_o         (drain_ready),
      .sb_drain_done_valid_o    (drain_done_valid),
      .sb_drain_done_thread_o   (drain_done_thread),
      .sb_drain_done_entry_o    (drain_done_entry),
      .sb_drain_abort_valid_o   (drain_abort_valid),
      .sb_drain_abort_thread_o  (drain_abort_thread),
      .sb_drain_abort_entry_o   (drain_abort_entry),
      .sb_own_valid_i           (1'b0),
      .sb_own_i                 ('0),
      .sb_own_ready_o           (own_ready),
      .sb_own_result_valid_o    (own_result_valid),
      .sb_own_result_o          (own_result),
      .sb_own_result_requested_o(own_result_requested),
      .miss_match_line_o        (miss_line),
      .miss_match_i             (miss_match),
      .mq_room_i                ('1),
      .prefetch_ok_i            (1'b1),
      .mq_demand_free_i         ('1),
      .miss_valid_o             (miss_valid),
      .miss_o                   (miss),
      .prefetch_drop_o          (prefetch_drop),
      .mshr_info_i              (mshr_info),
      .upgrade_set_o            (upgrade_set),
      .upgrade_ways_i           (upgrade_ways),
      .owed_reads_i             (owed_reads),
      .wbb_match_line_o         (wbb_line),
      .wbb_match_i              ('0),
      .fill_valid_i             (fill_valid),
      .fill_i                   (fill),
      .fill_data_i              (fill_data),
      .fill_poison_i            (fill_poison),
      .fill_ready_o             (fill_ready),
      .fill_done_valid_o        (fill_done_valid),
      .fill_done_o              (fill_done),
      .evict_valid_i            (evict_valid),
      .evict_i                  (evict_pass),
      .evict_ready_o            (evict_ready),
      .evict_done_valid_o       (evict_done_valid),
      .evict_done_o             (evict_done),
      .clean_ack_valid_i        (1'b0),
      .clean_ack_i              ('0),
      .snp_lookup_valid_i       (snp_lookup_valid),
      .snp_lookup_i             (snp_req),
      .snp_lookup_ready_o       (snp_lookup_ready),
      .snp_data_valid_i         (snp_data_valid),
      .snp_data_i               (snp_req),
      .snp_data_ready_o         (snp_data_ready),
      .snp_arrive_i             (1'b0),
      .snp_arrive_line_i        ('0),
      .snp_wait_valid_i         (SnoopEntries'(snp_lookup_valid)),
      .snp_wait_line_i          ({SnoopEntries{snp_req.line}}),
      .snp_wait_held_i          ('0),
      .hold_threads_i           ('0),
      .snp_result_valid_o       (snp_result_valid),
      .snp_result_o             (snp_result),
      .snp_line_data_o          (snp_line),
      .snp_line_poison_o        (snp_poison),
      .line_removed_valid_o     (line_removed_valid),
      .line_removed_o           (line_removed),
      .rsv_set_valid_o          (rsv_set_valid),
      .rsv_set_thread_o         (rsv_set_thread),
      .rsv_set_line_o           (rsv_set_line),
      .rsv_set_lost_o           (rsv_set_lost),
      .rsv_sc_valid_o           (rsv_sc_valid),
      .rsv_sc_thread_o          (rsv_sc_thread),
      .rsv_write_valid_o        (rsv_write_valid),
      .rsv_write_thread_o       (rsv_write_thread),
      .rsv_write_line_o         (rsv_write_line),
      .rsv_query_thread_o       (rsv_query_thread),
      .rsv_query_line_o         (rsv_query_line),
      .rsv_query_valid_i        (rsv_query_valid),
      .amo_op_o                 (amo_op),
      .amo_size_o               (amo_size),
      .amo_old_o                (amo_old),
      .amo_operand_o            (amo_operand),
      .amo_result_i             (amo_operand),
      .repl_set_o               (repl_set),
      .repl_thread_o            (repl_thread),
      .repl_valid_ways_o        (repl_valid_ways),
      .repl_exclude_o           (repl_exclude),
      .repl_victim_i            (repl_victim),
      .repl_none_i              (repl_none),
      .repl_touch_valid_o       (touch_valid),
      .repl_touch_set_o         (touch_set),
      .repl_touch_way_o         (touch_way),
      .sweep_valid_i            (sweep_valid),
      .sweep_i                  (sweep),
      .sweep_ready_o            (sweep_ready),
      .maint_result_valid_o     (maint_result_valid),
      .maint_result_o           (maint_result),
      .state_read_set_i         (state_set),
      .state_read_o             (state_read),
      .way_disabled_i           ('0),
      .cbo_valid_o              (cbo_valid),
      .cbo_thread_o             (cbo_thread),
      .cbo_o                    (cbo),
      .cbo_busy_i               ('0),
      .err_valid_o              (err_valid),
      .err_o                    (err),
      .pf_valid_i               (pf_valid),
      .pf_i                     (pf_req),
      .pf_ready_o               (pf_ready),
      .pf_train_valid_o         (pf_train_valid),
      .pf_train_o               (pf_train),
      .pf_events_o              (pf_events),
      .pf_busy_o                (pf_busy),
      .mq_free_i                (mq_free),
      .mshr_spare_i             (mshr_spare),
      .pf_giveback_valid_o      (pf_giveback_valid),
      .pf_giveback_o            (pf_giveback),
      .way_predict_i            (way_predict),
      .word_read_o              (word_read),
      .ways_read_o              (ways_read)
  );

  // ---------------------------------------------------------------------------
  // NEIGHBOURS
  // ---------------------------------------------------------------------------
  // Replacement: the first free way, else the first way not excluded
  always_comb begin
    repl_victim = '0;
    repl_none   = 1'b1;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!repl_exclude[way]) begin
        repl_victim = way_idx_t'(way);
        repl_none   = 1'b0;
      end
    end
    for (int way = Ways - 1; way >= 0; way--) begin
      if (!repl_valid_ways[way] && !repl_exclude[way]) repl_victim = way_idx_t'(way);
    end
  end

  // Store buffer: one word entry per thread, with the forwarding answer
  logic       [Threads-1:0] sb_valid = '0;
  line_addr_t [Threads-1:0] sb_line;
  word_idx_t  [Threads-1:0] sb_word;
  word_t      [Threads-1:0] sb_data;
  byte_mask_t [Threads-1:0] sb_mask;

  always_comb begin
    fwd = '0;
    if (sb_valid[fwd_thread] && sb_line[fwd_thread] == fwd_line && sb_word[fwd_thread] == fwd_word)
    begin
      fwd.mask = sb_mask[fwd_thread];
      fwd.data = sb_data[fwd_thread];
      fwd.coalesce_hit = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sb_write_valid) begin
      sb_valid[sb_write.thread] <= 1'b1;
      sb_line[sb_write.thread]  <= sb_write.line;
      sb_word[sb_write.thread]  <= sb_write.word;
      sb_data[sb_write.thread]  <= sb_write.data;
      sb_mask[sb_write.thread]  <= sb_write.mask;
    end
    if (drain_done_valid) sb_valid[drain_done_thread] <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MEMORY AND CHECKS
  // ---------------------------------------------------------------------------
  word_t memory[line_addr_t][8];
  int errors = 0;

  task automatic check(logic ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic word_t expect_load(word_t word, size_e size, int offset, logic sign);
    word_t value;
    int bytes;
    bytes = 1 << size;
    value = 0;
    for (int index = 0; index < bytes; index++) value[index*8+:8] = word[(offset+index)*8+:8];
    if (sign && value[bytes*8-1] && bytes < 8) begin
      for (int index = bytes * 8; index < 64; index++) value[index] = 1'b1;
    end
    return value;
  endfunction

  function automatic paddr_t addr_of(line_addr_t line, int word, int offset);
    return {line, 6'(word * 8 + offset)};
  endfunction

  // Offer one fill pass and wait until it has left S2. A fill without data is
  // the Comp of an upgrade.
  task automatic fill_pass(line_addr_t line, way_idx_t way, mesi_e grant, logic with_data,
                           logic prefetched, mshr_idx_t mshr);
    if (with_data) begin
      for (int word = 0; word < 8; word++) begin
        memory[line][word] = {$urandom, $urandom};
        fill_data[word*64+:64] = memory[line][word];
      end
    end
    fill = '0;
    fill.mshr = mshr;
    fill.line = line;
    fill.way = way;
    fill.grant = grant;
    fill.with_data = with_data;
    fill.prefetched = prefetched;
    @(negedge clk);
    fill_valid = 1'b1;
    #1;
    while (!fill_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    fill_valid = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // Install a line through the fill port
  task automatic install(line_addr_t line, way_idx_t way, mesi_e grant, logic prefetched = 1'b0);
    fill_pass(line, way, grant, 1'b1, prefetched, '0);
  endtask

  // One snoop lookup or data pass of a line
  task automatic snoop_pass(logic data_pass, l2_snp_op_e op, line_addr_t line, way_idx_t way);
    snp_req = '{entry: '0, op: op, line: line, way: way};
    @(negedge clk);
    if (data_pass) snp_data_valid = 1'b1;
    else snp_lookup_valid = 1'b1;
    #1;
    while (!(data_pass ? snp_data_ready : snp_lookup_ready)) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    snp_lookup_valid = 1'b0;
    snp_data_valid = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // Issue one request, wait for its acceptance, and return the response
  // sampled exactly three cycles later. Inputs change and outputs are read at
  // the falling edge, so nothing races the rising edge.
  task automatic access (thread_id_t thread, op_e op, paddr_t addr, size_e size, logic sign,
                         word_t data, output core_rsp_t rsp, output logic on_time);
    @(negedge clk);
    core_req = '0;
    core_req.thread = thread;
    core_req.op = op;
    core_req.size = size;
    core_req.sign_extend = sign;
    core_req.offset = addr[11:0];
    core_req.data = data << (8 * addr[2:0]);
    core_req.mask = size_mask(size, addr[2:0]);
    core_ppn = addr[47:12];
    core_req_valid = 1'b1;
    while (!core_ready) @(negedge clk);
    @(negedge clk);
    core_req_valid = 1'b0;
    repeat (2) @(negedge clk);
    on_time = core_rsp_valid;
    rsp = core_rsp;
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_load_hits();
    line_addr_t line;
    core_rsp_t rsp;
    logic on_time;
    line = {30'h1234, 6'd0, 6'd5};
    install(line, 3'd2, MesiE);
    for (int trial = 0; trial < 40; trial++) begin
      int word, offset;
      size_e size;
      logic  sign;
      size   = size_e'($urandom % 4);
      word   = $urandom % 8;
      offset = ($urandom % 8) & ~((1 << size) - 1);
      sign   = $urandom;
      access (3'($urandom), OpLoad, addr_of(line, word, offset), size, sign, '0, rsp, on_time);
      check(on_time, "load response not at t+3");
      check(rsp.outcome == OutComplete && !rsp.error, "load hit did not complete");
      check(
          rsp.data == expect_load(memory[line][word], size, offset, sign), $sformatf(
          "load data %h, expected %h", rsp.data, expect_load(memory[line][word], size, offset, sign)
          ));
    end
  endtask

  task automatic test_misaligned();
    core_rsp_t rsp;
    logic on_time;
    line_addr_t line;
    line = {30'h1234, 6'd0, 6'd5};
    access (3'd1, OpLoad, addr_of(line, 2, 3), SizeWord, 1'b0, '0, rsp, on_time);
    check(on_time && rsp.outcome == OutComplete && rsp.error, "misaligned load without error");
    // A store takes its bytes from the mask, so it is never misaligned
    access (3'd1, OpStore, addr_of(line, 2, 1), SizeHalf, 1'b0, 64'h55, rsp, on_time);
    check(on_time && rsp.outcome == OutComplete && !rsp.error, "store at an odd lane failed");
    check(sb_valid[1] && sb_mask[1] == 8'h06, "store at an odd lane not written with its mask");
  endtask

  task automatic test_store_and_forward();
    core_rsp_t rsp;
    logic on_time;
    line_addr_t line;
    word_t expected;
    line = {30'h0777, 6'd0, 6'd9};
    install(line, 3'd4, MesiE);
    state_set = 6'd9;
    #1;
    check(state_read[4].mesi == MesiE, "line not installed in E");

    // Store to the E line: owned entry and a silent upgrade to M
    access (3'd5, OpStore, addr_of(line, 6, 2), SizeHalf, 1'b0, 64'hbeef, rsp, on_time);
    check(on_time && rsp.outcome == OutComplete && !rsp.error, "store did not complete");
    #1;
    check(state_read[4].mesi == MesiM, "E did not become M on the store");
    check(sb_valid[5] && sb_data[5][31:16] == 16'hbeef && sb_mask[5] == 8'h0c,
          "store buffer entry not written");

    // Same thread sees its store, another thread does not
    expected = memory[line][6];
    expected[31:16] = 16'hbeef;
    access (3'd5, OpLoad, addr_of(line, 6, 0), SizeDouble, 1'b0, '0, rsp, on_time);
    check(on_time && rsp.data == expected, $sformatf(
          "forwarded load %h, expected %h", rsp.data, expected));
    access (3'd6, OpLoad, addr_of(line, 6, 0), SizeDouble, 1'b0, '0, rsp, on_time);
    check(on_time && rsp.data == memory[line][6], "another thread saw a buffered store");
  endtask

  // Store then load of the same thread in back-to-back cycles: the load meets
  // the store in S2 and must see its bytes.
  task automatic test_back_to_back_forward();
    line_addr_t line;
    word_t expected;
    core_rsp_t rsp;
    logic on_time;
    line = {30'h0abc, 6'd0, 6'd17};
    install(line, 3'd1, MesiM);
    @(negedge clk);
    core_req = '0;
    core_req.thread = 3'd2;
    core_req.op = OpStore;
    core_req.size = SizeByte;
    core_req.offset = addr_of(line, 3, 5) & 12'hfff;
    core_req.data = 64'h5a << 40;
    core_req.mask = 8'h20;
    core_ppn = addr_of(line, 3, 5) >> 12;
    core_req_valid = 1'b1;
    while (!core_ready) @(negedge clk);
    @(negedge clk);
    core_req.op = OpLoad;
    core_req.size = SizeDouble;
    core_req.offset = addr_of(line, 3, 0) & 12'hfff;
    check(core_ready, "core ready dropped on a hit stream");
    while (!core_ready) @(negedge clk);
    @(negedge clk);
    core_req_valid = 1'b0;
    repeat (2) @(negedge clk);
    expected = memory[line][3];
    expected[47:40] = 8'h5a;
    check(core_rsp_valid && core_rsp.thread == 3'd2 && core_rsp.data == expected, $sformatf(
          "back-to-back forward %h, expected %h", core_rsp.data, expected));
  endtask

  // A full-word drain writes the array, and other threads then see it
  task automatic test_drain();
    line_addr_t line;
    core_rsp_t rsp;
    logic on_time;
    line = {30'h0777, 6'd0, 6'd9};
    access (3'd5, OpStore, addr_of(line, 1, 0), SizeDouble, 1'b0, 64'h0123_4567_89ab_cdef, rsp,
            on_time);
    @(negedge clk);
    drain = '0;
    drain.thread = 3'd5;
    drain.line = line;
    drain.word = 3'd1;
    drain.way = 3'd4;
    drain.data = 64'h0123_4567_89ab_cdef;
    drain.mask = 8'hff;
    drain_valid = 1'b1;
    #1;
    while (!drain_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    drain_valid = 1'b0;
    memory[line][1] = 64'h0123_4567_89ab_cdef;
    repeat (2) @(posedge clk);
    access (3'd0, OpLoad, addr_of(line, 1, 0), SizeDouble, 1'b0, '0, rsp, on_time);
    check(on_time && rsp.data == memory[line][1], $sformatf("drained word %h", rsp.data));
  endtask


  // A partial drain is a side read, merge and side write of the word
  task automatic test_partial_drain();
    line_addr_t line;
    core_rsp_t rsp;
    logic on_time;
    line = {30'h0777, 6'd0, 6'd9};
    @(negedge clk);
    drain = '0;
    drain.thread = 3'd5;
    drain.line = line;
    drain.word = 3'd7;
    drain.way = 3'd4;
    drain.data = 64'h00aa_0000_0000_0000;
    drain.mask = 8'h40;
    drain_valid = 1'b1;
    #1;
    while (!drain_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    drain_valid = 1'b0;
    memory[line][7][55:48] = 8'haa;
    repeat (6) @(negedge clk);
    access (3'd1, OpLoad, addr_of(line, 7, 0), SizeDouble, 1'b0, '0, rsp, on_time);
    check(on_time && rsp.data == memory[line][7], $sformatf(
          "partial drain gave %h, expected %h", rsp.data, memory[line][7]));
  endtask

  // AMO on an owned line returns the old value and writes the new one. The
  // AMO function here is a swap: the neighbour returns the operand.
  task automatic test_amo_and_sc();
    line_addr_t line;
    core_rsp_t rsp;
    logic on_time;
    word_t old_word;
    line = {30'h0777, 6'd0, 6'd9};
    old_word = memory[line][4];
    access (3'd2, OpAmo, addr_of(line, 4, 4), SizeWord, 1'b1, 64'h1357_9bdf, rsp, on_time);
    check(on_time && rsp.outcome == OutComplete && !rsp.error, "AMO did not complete");
    check(rsp.data == expect_load(old_word, SizeWord, 4, 1'b1), $sformatf(
          "AMO old value %h", rsp.data));
    memory[line][4][63:32] = 32'h1357_9bdf;
    access (3'd3, OpLoad, addr_of(line, 4, 0), SizeDouble, 1'b0, '0, rsp, on_time);
    check(on_time && rsp.outcome == OutComplete && rsp.data == memory[line][4], $sformatf(
          "load after AMO %h, expected %h", rsp.data, memory[line][4]));

    // SC with no reservation fails and leaves the word alone
    access (3'd2, OpSc, addr_of(line, 5, 0), SizeDouble, 1'b0, 64'hdead, rsp, on_time);
    check(on_time && rsp.outcome == OutComplete && rsp.data == 64'd1, "SC without reservation");
    access (3'd3, OpLoad, addr_of(line, 5, 0), SizeDouble, 1'b0, '0, rsp, on_time);
    check(on_time && rsp.data == memory[line][5], "failed SC wrote the word");
  endtask

  // A load miss parks and reserves an invalid way for its fill
  task automatic test_miss();
    line_addr_t line;
    core_rsp_t rsp;
    logic on_time;
    logic seen;
    line = {30'h0999, 6'd0, 6'd33};
    seen = 1'b0;
    fork
      access (3'd3, OpLoad, addr_of(line, 0, 0), SizeDouble, 1'b0, '0, rsp, on_time);
      begin
        repeat (6) begin
          @(negedge clk);
          if (miss_valid) begin
            seen = 1'b1;
            check(miss.line == line && miss.kind == MissLoad && !miss.merge, "miss record wrong");
          end
        end
      end
    join
    check(on_time && rsp.outcome == OutPark, "load miss did not park");
    check(seen, "no miss event");
    state_set = 6'd33;
    #1;
    check(state_read[0].reserved && state_read[0].mesi == MesiI, "victim way not reserved");
  endtask

  // ---------------------------------------------------------------------------
  // HARDWARE PREFETCH
  // ---------------------------------------------------------------------------
  // Offer one candidate, and record what its pass does from its S0 to three
  // cycles after it.
  typedef struct {
    logic miss;
    miss_t record;
    logic sent;
    logic drop;
    logic outcome;
    logic busy;
    logic giveback;
    pf_req_t given;
    logic touch;
    logic error;
    logic conflict;
    way_mask_t reserved;  // reserved ways of the line's set before the pass
  } pf_seen_t;

  task automatic watch_pass(thread_id_t thread, inout pf_seen_t seen);
    seen.busy = pf_busy[thread];
    @(negedge clk);
    pf_valid = 1'b0;
    seen.busy &= pf_busy[thread];
    @(negedge clk);
    seen.busy &= pf_busy[thread];
    repeat (3) begin
      if (miss_valid && miss.hw) begin
        seen.miss   = 1'b1;
        seen.record = miss;
      end
      seen.sent |= pf_events.sent;
      seen.drop |= pf_events.drop;
      if (pf_events.pass) seen.conflict = dut.u_s2.conflict_i;
      if (pf_giveback_valid) begin
        seen.giveback = 1'b1;
        seen.given = pf_giveback;
      end
      seen.outcome |= outcome_valid || core_rsp_valid;
      seen.touch |= touch_valid;
      seen.error |= err_valid;
      @(negedge clk);
    end
  endtask

  task automatic hw_prefetch(thread_id_t thread, line_addr_t line, logic write,
                             output pf_seen_t seen);
    seen = '{default: 0};
    @(negedge clk);
    reserved_ways(line, seen.reserved);
    pf_req   = '{thread: thread, line: line, write: write};
    pf_valid = 1'b1;
    #1;
    while (!pf_ready) begin
      @(negedge clk);
      #1;
    end
    watch_pass(thread, seen);
  endtask

  task automatic reserved_ways(line_addr_t line, output way_mask_t ways);
    state_set = line[5:0];
    #1;
    ways = '0;
    for (int way = 0; way < Ways; way++) ways[way] = state_read[way].reserved;
  endtask

  // A pass dropped for any reason but room leaves no trace: no miss, no
  // give-back, no reserved way, no PLRU touch, no error and no core outcome.
  task automatic check_quiet_drop(pf_seen_t seen, line_addr_t line, string what);
    way_mask_t after;
    check(seen.drop && !seen.sent && !seen.miss, {what, ": pass not dropped"});
    check(!seen.giveback, {what, ": line given back"});
    check(!seen.touch, {what, ": replacement touched"});
    check(!seen.error, {what, ": error reported"});
    check(!seen.outcome, {what, ": core outcome"});
    reserved_ways(line, after);
    check(after == seen.reserved, {what, ": way reserved"});
  endtask

  task automatic test_hw_prefetch();
    line_addr_t absent, present;
    pf_seen_t seen;
    present = {30'h1234, 6'd0, 6'd5};
    absent  = {30'h0555, 6'd0, 6'd41};

    // A miss reserves its victim and sends a hardware miss
    hw_prefetch(3'd4, absent, 1'b0, seen);
    check(seen.busy, "pass not shown busy from S0 to S2");
    check(seen.miss && seen.sent && !seen.drop, "prefetch of an absent line sent no miss");
    check(
        seen.record.kind == MissPrefetchR && seen.record.thread == 3'd4
          && seen.record.line == absent && !seen.record.merge,
        "prefetch miss record wrong");
    check(!seen.outcome, "prefetch pass made a core outcome");
    state_set = 6'd41;
    #1;
    check(state_read[seen.record.way].reserved, "prefetch victim not reserved");

    // A line present in a state that serves the stream drops the pass
    hw_prefetch(3'd4, present, 1'b0, seen);
    check(!seen.miss && seen.drop && !seen.sent, "prefetch of a present line not dropped");
    check(!seen.outcome, "dropped prefetch made a core outcome");

    // Too few free miss queue entries for the thread drops it and gives the
    // line back to its stream
    mq_free[2] = mq_count_t'(MqMinFreeEntries - 1);
    hw_prefetch(3'd2, {30'h0556, 6'd0, 6'd42}, 1'b0, seen);
    check(!seen.miss && seen.drop, "prefetch sent without room");
    check(
        seen.giveback && seen.given.thread == 3'd2 && seen.given.line == {30'h0556, 6'd0, 6'd42}
          && !seen.given.write,
        "prefetch dropped for room not given back");
    state_set = 6'd42;
    #1;
    check(state_read[0].mesi == MesiI && !state_read[0].reserved,
          "dropped prefetch reserved a way");
    mq_free[2] = mq_count_t'(DefMqDepth);

    // A store stream upgrades a line in S
    install({30'h0557, 6'd0, 6'd43}, 3'd3, MesiS);
    hw_prefetch(3'd1, {30'h0557, 6'd0, 6'd43}, 1'b1, seen);
    check(
        seen.miss && seen.record.kind == MissPrefetchW && seen.record.upgrade
          && seen.record.way == 3'd3,
        "store stream did not upgrade its S line");
  endtask

  // Every drop reason of a MainPrefetch pass, and the give-back of a pass
  // that had everything but room
  task automatic test_hw_prefetch_drops();
    line_addr_t shared_line, owned_line, flight_line, parity_line, filled_line;
    pf_seen_t seen;
    core_rsp_t rsp;
    logic on_time;
    shared_line = {30'h0600, 6'd0, 6'd44};
    owned_line  = {30'h0601, 6'd0, 6'd44};
    flight_line = {30'h0602, 6'd0, 6'd47};
    parity_line = {30'h0603, 6'd0, 6'd44};
    filled_line = {30'h0604, 6'd0, 6'd46};

    // Present: any valid state for a load stream, E or M for a store stream
    install(shared_line, 3'd0, MesiS);
    install(owned_line, 3'd1, MesiE);
    hw_prefetch(3'd0, shared_line, 1'b0, seen);
    check_quiet_drop(seen, shared_line, "load stream on an S line");
    hw_prefetch(3'd0, owned_line, 1'b1, seen);
    check_quiet_drop(seen, owned_line, "store stream on an E line");
    install({30'h0605, 6'd0, 6'd44}, 3'd2, MesiM);
    hw_prefetch(3'd0, {30'h0605, 6'd0, 6'd44}, 1'b1, seen);
    check_quiet_drop(seen, {30'h0605, 6'd0, 6'd44}, "store stream on an M line");

    // A present line gives nothing back even when room is short too
    mq_free[0] = '0;
    mshr_spare = '0;
    hw_prefetch(3'd0, shared_line, 1'b0, seen);
    check_quiet_drop(seen, shared_line, "present line without room");
    mq_free[0] = mq_count_t'(DefMqDepth);
    mshr_spare = mshr_count_t'(DefMshrs);

    // A line that already has a miss in flight
    match_line = flight_line;
    match_value = '0;
    match_value.hit = 1'b1;
    match_value.mshr_hit = 1'b1;
    match_value.mshr = mshr_idx_t'(3);
    match_value.state = MshrIsD;
    match_on = 1'b1;
    mq_free[1] = '0;
    hw_prefetch(3'd1, flight_line, 1'b0, seen);
    check_quiet_drop(seen, flight_line, "line in an MSHR");
    mq_free[1] = mq_count_t'(DefMqDepth);
    match_value.mshr_hit = 1'b0;
    hw_prefetch(3'd1, flight_line, 1'b1, seen);
    check_quiet_drop(seen, flight_line, "line in a miss queue entry");
    match_on = 1'b0;

    // A tag parity error in the set drops the pass without a report
    dut.u_tags.g_way[1].g_used.u_ram.g_flops.mem_q[44][0] ^= 1'b1;
    hw_prefetch(3'd2, parity_line, 1'b0, seen);
    check_quiet_drop(seen, parity_line, "tag parity error");
    dut.u_tags.g_way[1].g_used.u_ram.g_flops.mem_q[44][0] ^= 1'b1;
    hw_prefetch(3'd2, parity_line, 1'b0, seen);
    check(seen.sent && seen.miss, "prefetch not sent once the tag was mended");

    // No free victim: eight parked misses hold every way of set 45
    for (int thread = 0; thread < Threads; thread++) begin
      access (thread_id_t'(thread), OpLoad, addr_of({30'h0700 + 30'(thread), 6'd0, 6'd45}, 0, 0),
              SizeDouble, 1'b0, '0, rsp, on_time);
      check(on_time && rsp.outcome == OutPark, "miss filling set 45 did not park");
    end
    state_set = 6'd45;
    #1;
    for (int way = 0; way < Ways; way++) begin
      check(state_read[way].reserved, "set 45 not fully reserved");
    end
    mshr_spare = '0;
    hw_prefetch(3'd3, {30'h0708, 6'd0, 6'd45}, 1'b0, seen);
    check_quiet_drop(seen, {30'h0708, 6'd0, 6'd45}, "no victim without room");
    mshr_spare = mshr_count_t'(DefMshrs);
    hw_prefetch(3'd3, {30'h0708, 6'd0, 6'd45}, 1'b0, seen);
    check_quiet_drop(seen, {30'h0708, 6'd0, 6'd45}, "no victim");

    // An evicting line, left in S by a SnpShared: a load stream finds it
    // present, and a store stream must not upgrade it
    for (int way = 0; way < Ways; way++) begin
      install({30'h0710 + 30'(way), 6'd0, 6'd57}, way_idx_t'(way), way == 0 ? MesiM : MesiE);
    end
    access (3'd0, OpLoad, addr_of({30'h0718, 6'd0, 6'd57}, 0, 0), SizeDouble, 1'b0, '0, rsp,
            on_time);
    check(on_time && rsp.outcome == OutPark, "miss that evicts way 0 did not park");
    snoop_pass(1'b0, SnpShared, {30'h0710, 6'd0, 6'd57}, '0);
    snoop_pass(1'b1, SnpShared, {30'h0710, 6'd0, 6'd57}, '0);
    state_set = 6'd57;
    #1;
    check(state_read[0].mesi == MesiS && state_read[0].evicting,
          "dirty victim not left evicting in S by the snoop");
    hw_prefetch(3'd1, {30'h0710, 6'd0, 6'd57}, 1'b1, seen);
    check_quiet_drop(seen, {30'h0710, 6'd0, 6'd57}, "store stream on an evicting S line");
    hw_prefetch(3'd1, {30'h0710, 6'd0, 6'd57}, 1'b0, seen);
    check_quiet_drop(seen, {30'h0710, 6'd0, 6'd57}, "load stream on an evicting S line");

    // The fill of its line one pass ahead: the pass read the line as absent
    // and meets the conflict in S2
    for (int word = 0; word < 8; word++) begin
      memory[filled_line][word] = {$urandom, $urandom};
      fill_data[word*64+:64] = memory[filled_line][word];
    end
    fill = '0;
    fill.line = filled_line;
    fill.way = 3'd2;
    fill.grant = MesiE;
    fill.with_data = 1'b1;
    seen = '{default: 0};
    @(negedge clk);
    reserved_ways(filled_line, seen.reserved);
    fill_valid = 1'b1;
    pf_req = '{thread: 3'd5, line: filled_line, write: 1'b0};
    pf_valid = 1'b1;
    #1;
    check(fill_ready && !pf_ready, "fill did not go ahead of the prefetch");
    @(negedge clk);
    fill_valid = 1'b0;
    #1;
    check(pf_ready, "prefetch did not follow the fill");
    watch_pass(3'd5, seen);
    check(seen.conflict, "prefetch one pass behind its line's fill met no conflict");
    check_quiet_drop(seen, filled_line, "fill one pass ahead");

    // MSHR room: the pass needs prefetch_min_free spare MSHRs, and one
    // short of them gives its line back
    mshr_spare = mshr_count_t'(prefetch_min_free(DefMshrs) - 1);
    hw_prefetch(3'd6, {30'h0606, 6'd0, 6'd48}, 1'b1, seen);
    check(seen.drop && !seen.miss && !seen.touch, "prefetch sent without MSHR room");
    check(
        seen.giveback && seen.given.thread == 3'd6 && seen.given.line == {30'h0606, 6'd0, 6'd48}
          && seen.given.write,
        "prefetch short of MSHRs not given back");
    mshr_spare = mshr_count_t'(prefetch_min_free(DefMshrs));
    mq_free[6] = mq_count_t'(MqMinFreeEntries);
    hw_prefetch(3'd6, {30'h0606, 6'd0, 6'd48}, 1'b1, seen);
    check(seen.sent && seen.miss && !seen.giveback, "prefetch at both room limits not sent");
    mq_free[6] = mq_count_t'(DefMqDepth);
    mshr_spare = mshr_count_t'(DefMshrs);

    // An upgrade short of room is given back as well
    mq_free[7] = mq_count_t'(MqMinFreeEntries - 1);
    hw_prefetch(3'd7, shared_line, 1'b1, seen);
    check(seen.drop && !seen.miss && seen.giveback && seen.given.write,
          "upgrade short of thread room not given back");
    mq_free[7] = mq_count_t'(DefMqDepth);
  endtask

  // What a demand access shows the prefetcher: its training event and the
  // useful and late events, from its acceptance to three cycles after S2
  typedef struct {
    logic      trained;
    pf_train_t train;
    logic      useful;
    logic      late;
    logic      miss;
    miss_t     record;
  } demand_seen_t;

  task automatic demand(thread_id_t thread, op_e op, paddr_t addr, word_t data,
                        output core_rsp_t rsp, output demand_seen_t seen);
    logic on_time;
    seen = '{default: 0};
    fork
      access (thread, op, addr, SizeDouble, 1'b0, data, rsp, on_time);
      repeat (6) begin
        @(negedge clk);
        if (pf_train_valid) begin
          seen.trained = 1'b1;
          seen.train   = pf_train;
        end
        seen.useful |= pf_events.useful;
        seen.late |= pf_events.late;
        if (miss_valid) begin
          seen.miss   = 1'b1;
          seen.record = miss;
        end
      end
    join
    check(on_time, $sformatf("%s response not at t+3", op.name()));
  endtask

  task automatic check_trained(demand_seen_t seen, thread_id_t thread, line_addr_t line,
                               logic store, string what);
    check(seen.trained, {what, ": no training event"});
    check(seen.train.thread == thread && seen.train.line == line && seen.train.store == store, {
          what, ": training event record wrong"});
  endtask

  // Loads, LRs, AMOs and stores that miss or join train, as loads or stores.
  // SC, software prefetch, CBO, FENCE and plain hits do not.
  task automatic test_training();
    demand_seen_t seen;
    core_rsp_t rsp;
    line_addr_t line;

    line = {30'h0800, 6'd0, 6'd51};
    demand(3'd0, OpLoad, addr_of(line, 0, 0), '0, rsp, seen);
    check(rsp.outcome == OutPark && seen.miss, "load miss did not park");
    check_trained(seen, 3'd0, line, 1'b0, "load miss");

    line = {30'h0801, 6'd0, 6'd51};
    demand(3'd1, OpStore, addr_of(line, 1, 0), 64'h11, rsp, seen);
    check(rsp.outcome == OutComplete && seen.miss && seen.record.kind == MissStore,
          "store miss sent no ownership request");
    check_trained(seen, 3'd1, line, 1'b1, "store miss");

    line = {30'h0802, 6'd0, 6'd51};
    demand(3'd2, OpAmo, addr_of(line, 2, 0), 64'h22, rsp, seen);
    check(rsp.outcome == OutPark && seen.miss, "AMO miss did not park");
    check_trained(seen, 3'd2, line, 1'b1, "AMO miss");

    line = {30'h0803, 6'd0, 6'd51};
    demand(3'd4, OpLr, addr_of(line, 3, 0), '0, rsp, seen);
    check(rsp.outcome == OutPark && seen.miss, "LR miss did not park");
    check_trained(seen, 3'd4, line, 1'b0, "LR miss");

    // A store that finds its line in S trains as a miss
    line = {30'h0804, 6'd0, 6'd52};
    install(line, 3'd0, MesiS);
    demand(3'd5, OpStore, addr_of(line, 0, 0), 64'h33, rsp, seen);
    check(seen.miss && seen.record.upgrade, "store on an S line did not upgrade");
    check_trained(seen, 3'd5, line, 1'b1, "store upgrade");

    // A load that joins a miss in flight trains, and is late only on a
    // hardware prefetch's miss
    line = {30'h0805, 6'd0, 6'd52};
    mshr_info[4].valid = 1'b1;
    mshr_info[4].line = line;
    mshr_info[4].state = MshrIsD;
    match_line = line;
    match_value = '0;
    match_value.hit = 1'b1;
    match_value.mshr_hit = 1'b1;
    match_value.mshr = mshr_idx_t'(4);
    match_value.state = MshrIsD;
    match_on = 1'b1;
    demand(3'd6, OpLoad, addr_of(line, 0, 0), '0, rsp, seen);
    check(rsp.outcome == OutPark && seen.miss && seen.record.merge, "load did not join");
    check_trained(seen, 3'd6, line, 1'b0, "load join");
    check(!seen.late, "join of a demand miss counted late");
    match_on = 1'b0;
    mshr_info[4] = '0;

    // SC upgrade miss, software prefetch miss, CBO, FENCE and a plain hit
    line = {30'h0806, 6'd0, 6'd52};
    install(line, 3'd2, MesiS);
    rsv_query_force = 1'b1;
    demand(3'd7, OpSc, addr_of(line, 0, 0), 64'h44, rsp, seen);
    rsv_query_force = 1'b0;
    check(seen.miss && seen.record.kind == MissSc, "SC on an S line did not upgrade");
    check(!seen.trained, "SC trained");

    demand(3'd7, OpPrefetchR, addr_of({30'h0807, 6'd0, 6'd53}, 0, 0), '0, rsp, seen);
    check(seen.miss && seen.record.kind == MissPrefetchR && !seen.record.hw,
          "software prefetch sent no miss");
    check(!seen.trained, "software prefetch trained");

    demand(3'd7, OpCboClean, addr_of(line, 0, 0), '0, rsp, seen);
    check(!seen.trained, "CBO trained");
    demand(3'd7, OpFence, '0, '0, rsp, seen);
    check(!seen.trained, "FENCE trained");
    demand(3'd7, OpLoad, addr_of(line, 1, 0), '0, rsp, seen);
    check(rsp.outcome == OutComplete && !seen.trained && !seen.useful,
          "hit on a line no prefetch brought trained");
  endtask

  // A prefetched fill marks its line, and only the first demand hit uses it
  task automatic test_prefetched_bit();
    line_addr_t line;
    demand_seen_t seen;
    core_rsp_t rsp;
    line = {30'h0888, 6'd0, 6'd50};
    install(line, 3'd6, MesiE, 1'b1);
    for (int round = 0; round < 2; round++) begin
      demand(3'd7, OpLoad, addr_of(line, 2, 0), '0, rsp, seen);
      check(rsp.outcome == OutComplete, "load of a prefetched line did not hit");
      check(seen.trained == (round == 0) && seen.useful == (round == 0), $sformatf(
            "demand hit %0d on a prefetched line: trained %0b, useful %0b", round, seen.trained,
            seen.useful));
      if (round == 0) check_trained(seen, 3'd7, line, 1'b0, "first hit");
    end

    // A fill without the mark clears the way's bit
    install({30'h0889, 6'd0, 6'd50}, 3'd7, MesiE, 1'b1);
    line = {30'h088a, 6'd0, 6'd50};
    install(line, 3'd7, MesiE, 1'b0);
    demand(3'd7, OpLoad, addr_of(line, 2, 0), '0, rsp, seen);
    check(rsp.outcome == OutComplete && !seen.useful && !seen.trained,
          "fill without the mark left its way prefetched");

    // A store hit on a prefetched E line uses it
    line = {30'h088b, 6'd0, 6'd56};
    install(line, 3'd6, MesiE, 1'b1);
    demand(3'd3, OpStore, addr_of(line, 4, 0), 64'h55, rsp, seen);
    check(rsp.outcome == OutComplete && !seen.miss, "store on a prefetched E line missed");
    check(seen.useful, "store hit on a prefetched line not useful");
    check_trained(seen, 3'd3, line, 1'b1, "store hit");
  endtask

  // A store that finds a prefetched line in S misses and upgrades it. Its
  // pass trains as a miss but does not use the fill, a hit before the Comp
  // still uses it, and the Comp installs the line without the mark.
  task automatic test_prefetched_upgrade();
    line_addr_t line;
    demand_seen_t seen;
    core_rsp_t rsp;

    line = {30'h0890, 6'd0, 6'd54};
    install(line, 3'd5, MesiS, 1'b1);
    demand(3'd3, OpStore, addr_of(line, 0, 0), 64'h66, rsp, seen);
    check(seen.miss && seen.record.upgrade && seen.record.kind == MissStore,
          "store on a prefetched S line did not upgrade");
    check(!seen.useful, "store upgrade used the prefetched fill");
    check_trained(seen, 3'd3, line, 1'b1, "store upgrade of a prefetched line");
    demand(3'd5, OpLoad, addr_of(line, 1, 0), '0, rsp, seen);
    check(rsp.outcome == OutComplete && rsp.data == memory[line][1],
          "load before the Comp did not hit");
    check(seen.useful, "hit between the upgrade and its Comp not useful");
    check_trained(seen, 3'd5, line, 1'b0, "hit before the Comp");
    fill_pass(line, 3'd5, MesiM, 1'b0, 1'b0, mshr_idx_t'(7));
    state_set = 6'd54;
    #1;
    check(state_read[5].mesi == MesiM, "Comp did not install M");
    demand(3'd6, OpLoad, addr_of(line, 1, 0), '0, rsp, seen);
    check(!seen.useful && !seen.trained, "hit after the Comp used the fill again");

    // With no hit in between, the Comp leaves the line unmarked
    line = {30'h0891, 6'd0, 6'd54};
    install(line, 3'd6, MesiS, 1'b1);
    demand(3'd4, OpStore, addr_of(line, 0, 0), 64'h77, rsp, seen);
    check(seen.miss && seen.record.upgrade && !seen.useful, "second store upgrade wrong");
    fill_pass(line, 3'd6, MesiM, 1'b0, 1'b0, mshr_idx_t'(8));
    demand(3'd6, OpLoad, addr_of(line, 2, 0), '0, rsp, seen);
    check(rsp.outcome == OutComplete && !seen.useful && !seen.trained,
          "Comp of an upgrade installed the prefetched mark");

    // An AMO and an SC upgrade a marked S line the same way, and only the
    // AMO trains
    line = {30'h0892, 6'd0, 6'd54};
    install(line, 3'd7, MesiS, 1'b1);
    demand(3'd1, OpAmo, addr_of(line, 0, 0), 64'h88, rsp, seen);
    check(rsp.outcome == OutPark && seen.miss && seen.record.upgrade && !seen.useful,
          "AMO on a prefetched S line used the fill");
    check_trained(seen, 3'd1, line, 1'b1, "AMO upgrade of a prefetched line");
    line = {30'h0893, 6'd0, 6'd54};
    install(line, 3'd4, MesiS, 1'b1);
    rsv_query_force = 1'b1;
    demand(3'd2, OpSc, addr_of(line, 0, 0), 64'h99, rsp, seen);
    rsv_query_force = 1'b0;
    check(seen.miss && seen.record.upgrade && !seen.useful && !seen.trained,
          "SC on a prefetched S line used the fill or trained");
    demand(3'd5, OpLoad, addr_of(line, 3, 0), '0, rsp, seen);
    check(rsp.outcome == OutComplete && seen.useful, "hit after an SC upgrade not useful");
  endtask

  // A demand access that joins a hardware prefetch's MSHR is late, and the
  // fill that the fill path offered as prefetched leaves the line unmarked
  task automatic test_late_join();
    line_addr_t joined_line, alone_line;
    demand_seen_t seen;
    core_rsp_t rsp;
    joined_line = {30'h0900, 6'd0, 6'd55};
    alone_line  = {30'h0901, 6'd0, 6'd55};
    for (int mshr = 5; mshr <= 6; mshr++) begin
      mshr_info[mshr].valid = 1'b1;
      mshr_info[mshr].state = MshrIsD;
      mshr_info[mshr].hw_only = 1'b1;
    end
    mshr_info[5].line = joined_line;
    mshr_info[6].line = alone_line;

    match_line = joined_line;
    match_value = '0;
    match_value.hit = 1'b1;
    match_value.mshr_hit = 1'b1;
    match_value.mshr = mshr_idx_t'(5);
    match_value.state = MshrIsD;
    match_value.hw_only = 1'b1;
    match_on = 1'b1;
    demand(3'd2, OpLoad, addr_of(joined_line, 0, 0), '0, rsp, seen);
    match_on = 1'b0;
    check(rsp.outcome == OutPark && seen.miss && seen.record.merge, "load did not join");
    check(seen.late, "join of a hardware prefetch's MSHR not late");
    check_trained(seen, 3'd2, joined_line, 1'b0, "late join");

    // Both fills are offered as prefetched; only the unjoined one keeps it
    fill_pass(joined_line, 3'd1, MesiE, 1'b1, 1'b1, mshr_idx_t'(5));
    mshr_info[5] = '0;
    fill_pass(alone_line, 3'd2, MesiE, 1'b1, 1'b1, mshr_idx_t'(6));
    mshr_info[6] = '0;
    demand(3'd3, OpLoad, addr_of(joined_line, 0, 0), '0, rsp, seen);
    check(rsp.outcome == OutComplete && !seen.useful && !seen.trained,
          "fill of a joined MSHR marked its line prefetched");
    demand(3'd3, OpLoad, addr_of(alone_line, 0, 0), '0, rsp, seen);
    check(rsp.outcome == OutComplete && seen.useful, "fill of an unjoined MSHR not marked");
  endtask

  // An LR that completes with the error flag, misaligned or on a word with a
  // double-bit error, sends no reservation event, so the thread's reservation
  // stays as it was, on this line or another. An aligned LR on a good word
  // of the same line sets one, which shows that the events are seen.
  int rsv_sets = 0;
  int rsv_other = 0;
  int removals = 0;
  thread_id_t set_thread;
  line_addr_t set_line;

  always @(posedge clk) begin
    if (rsv_set_valid) begin
      rsv_sets++;
      set_thread = rsv_set_thread;
      set_line = rsv_set_line;
    end
    if (rsv_sc_valid || rsv_write_valid) rsv_other++;
    if (line_removed_valid) removals++;
  end

  task automatic lr_events(thread_id_t thread, paddr_t addr, size_e size, logic expect_error,
                           string what);
    core_rsp_t rsp;
    logic on_time;
    int sets, other, removed;
    sets = rsv_sets;
    other = rsv_other;
    removed = removals;
    access (thread, OpLr, addr, size, 1'b0, '0, rsp, on_time);
    repeat (3) @(negedge clk);
    check(on_time && rsp.outcome == OutComplete && rsp.error == expect_error,
          $sformatf("%s: LR outcome %s, error %0d", what, rsp.outcome.name(), rsp.error));
    check(rsv_other == other && removals == removed,
          $sformatf("%s: LR wrote, ended or removed a reservation", what));
    if (expect_error) begin
      check(rsv_sets == sets, $sformatf("%s: LR with the error flag set a reservation", what));
    end else begin
      check(rsv_sets == sets + 1 && set_thread == thread && set_line == addr[47:6],
            $sformatf("%s: LR set no reservation of its thread and line", what));
    end
  endtask

  task automatic test_lr_error();
    line_addr_t line;
    line = {30'h0a10, 6'd0, 6'd21};
    fill_poison = line_poison_t'(1 << 2);
    install(line, 3'd4, MesiE);
    fill_poison = '0;
    lr_events(3'd5, addr_of(line, 0, 0), SizeDouble, 1'b0, "aligned LR");
    lr_events(3'd5, addr_of(line, 0, 2), SizeWord, 1'b1, "misaligned LR of the reserved line");
    lr_events(3'd5, addr_of(line, 2, 0), SizeDouble, 1'b1, "LR of a poisoned word of the reserved line");
  endtask

  // Generate blocks take constant indices only
  task automatic flip_tag_bit(set_idx_t set, way_idx_t way);
    case (way)
      3'd0: dut.u_tags.g_way[0].g_used.u_ram.g_flops.mem_q[set][0] ^= 1'b1;
      3'd1: dut.u_tags.g_way[1].g_used.u_ram.g_flops.mem_q[set][0] ^= 1'b1;
      3'd2: dut.u_tags.g_way[2].g_used.u_ram.g_flops.mem_q[set][0] ^= 1'b1;
      3'd3: dut.u_tags.g_way[3].g_used.u_ram.g_flops.mem_q[set][0] ^= 1'b1;
      3'd4: dut.u_tags.g_way[4].g_used.u_ram.g_flops.mem_q[set][0] ^= 1'b1;
      3'd5: dut.u_tags.g_way[5].g_used.u_ram.g_flops.mem_q[set][0] ^= 1'b1;
      3'd6: dut.u_tags.g_way[6].g_used.u_ram.g_flops.mem_q[set][0] ^= 1'b1;
      default: dut.u_tags.g_way[7].g_used.u_ram.g_flops.mem_q[set][0] ^= 1'b1;
    endcase
  endtask

  // Queued upgrade of the line in S, seen by S1 as SM_A
  task automatic hold_upgrade(line_addr_t line, set_idx_t set, way_idx_t way);
    upgrade_entry_set = set;
    upgrade_entry_way = way;
    upgrade_on = 1'b1;
    match_line = line;
    match_value = '0;
    match_value.hit = 1'b1;
    match_value.state = MshrSmA;
    match_on = 1'b1;
  endtask

  // A tag parity drop of a queued upgrade's way, by a pass for the upgrade's
  // own line and by a pass for another line of the set. The removal must end
  // the upgrade and leave the way invalid and reserved for its ReadUnique
  // (Marikina-L1D protocol, Decisions), so a miss of another line in the set
  // must not take it even when it is the only invalid way.
  task automatic upgrade_parity_drop(set_idx_t set, way_idx_t way, line_addr_t pass_line,
                                     string what);
    line_addr_t line;
    core_rsp_t rsp;
    logic on_time;
    logic seen;
    way_idx_t victim;
    int removed;
    line = {30'h0b00, 6'd0, set};
    for (int other = 0; other < Ways; other++) begin
      if (other != int'(way)) install({30'h0b10 + 30'(other), 6'd0, set}, way_idx_t'(other), MesiE);
    end
    install(line, way, MesiS);
    hold_upgrade(line, set, way);

    flip_tag_bit(set, way);
    removed = removals;
    access (3'd6, OpLoad, addr_of(pass_line, 0, 0), SizeDouble, 1'b0, '0, rsp, on_time);
    repeat (2) @(negedge clk);
    check(on_time && rsp.outcome == OutReplay, $sformatf("%s: pass not replayed", what));
    check(removals == removed + 1 && last_removed.set == set && last_removed.way == way,
          $sformatf("%s: no removal of set %0d way %0d", what, set, way));
    check(!upgrade_on, $sformatf("%s: upgrade not ended", what));
    state_set = set;
    #1;
    check(state_read[way].mesi == MesiI && state_read[way].reserved,
          $sformatf("%s: way %0d not left invalid and reserved", what, way));
    flip_tag_bit(set, way);
    match_on = 1'b0;

    seen = 1'b0;
    victim = way;
    fork
      access (3'd7, OpLoad, addr_of({30'h0b20, 6'd0, set}, 0, 0), SizeDouble, 1'b0, '0, rsp,
              on_time);
      begin
        repeat (6) begin
          @(negedge clk);
          if (miss_valid) begin
            seen = 1'b1;
            victim = miss.way;
          end
        end
      end
    join
    check(seen && victim != way,
          $sformatf("%s: miss of another line took way %0d of the ReadUnique", what, victim));
  endtask

  // A set and way invalidate of a queued upgrade's way whose tag fails parity
  // reads another line, and must still skip the way and keep the upgrade
  task automatic upgrade_bad_tag_sweep(set_idx_t set, way_idx_t way);
    line_addr_t line;
    logic seen;
    maint_result_t result;
    int removed;
    line = {30'h0b40, 6'd0, set};
    install(line, way, MesiS);
    hold_upgrade(line, set, way);
    flip_tag_bit(set, way);
    removed = removals;
    seen = 1'b0;
    result = '0;
    sweep = '{by_addr: 1'b0, kind: MaintInval, line: '0, set: set, way: way};
    fork
      begin
        @(negedge clk);
        sweep_valid = 1'b1;
        #1;
        while (!sweep_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        sweep_valid = 1'b0;
      end
      begin
        repeat (8) begin
          @(negedge clk);
          if (maint_result_valid && !seen) begin
            seen = 1'b1;
            result = maint_result;
          end
        end
      end
    join
    check(seen && result.skipped, "bad-tag sweep: way of a queued upgrade not skipped");
    check(removals == removed && upgrade_on, "bad-tag sweep: upgrade's line removed");
    state_set = set;
    #1;
    check(state_read[way].mesi == MesiS, "bad-tag sweep: way of a queued upgrade written");
    flip_tag_bit(set, way);
    match_on = 1'b0;
    upgrade_on = 1'b0;
  endtask

  task automatic test_upgrade_parity_drop();
    upgrade_parity_drop(6'd50, 3'd3, {30'h0b00, 6'd0, 6'd50}, "own line");
    upgrade_parity_drop(6'd51, 3'd5, {30'h0b30, 6'd0, 6'd51}, "other line");
    upgrade_bad_tag_sweep(6'd52, 3'd2);
  endtask

  // EVICTION READS OF CLEANS, SWEEPS AND MAINTENANCE
  // One eviction read pass, with the result it gives in S2
  task automatic evict_read(set_idx_t set, way_idx_t way, line_addr_t line, logic keep,
                            output logic seen, output evict_done_t done);
    evict_pass = '{wbb: '0, set: set, way: way, line: line, maint: 1'b1, keep: keep};
    seen = 1'b0;
    done = '0;
    fork
      begin
        @(negedge clk);
        evict_valid = 1'b1;
        #1;
        while (!evict_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        evict_valid = 1'b0;
      end
      begin
        repeat (8) begin
          @(negedge clk);
          if (evict_done_valid && !seen) begin
            seen = 1'b1;
            done = evict_done;
          end
        end
      end
    join
  endtask

  // A read decided for one line finds its line gone, or no longer M under a
  // queued upgrade. It must leave the way as it is and send nothing
  // (Marikina-L1D protocol, Decisions).
  task automatic test_maint_evict_line();
    line_addr_t decided;
    logic seen;
    evict_done_t done;
    int removed;

    // Invalidate read of a line that a snoop has taken
    decided = {30'h0c02, 6'd0, 6'd8};
    install(decided, 3'd4, MesiE);
    snoop_pass(1'b0, SnpUnique, decided, 3'd4);
    removed = removals;
    evict_read(6'd8, 3'd4, decided, 1'b0, seen, done);
    state_set = 6'd8;
    #1;
    check(seen && !done.dirty, "invalidate read of a line gone: data taken for a WriteBack");
    check(state_read[4].mesi == MesiI && !state_read[4].reserved && !state_read[4].evicting,
          "invalidate read of a line gone: way changed");
    check(removals == removed, "invalidate read of a line gone: removed again");

    // Clean read of its line, downgraded by a snoop, under a queued upgrade
    decided = {30'h0c04, 6'd0, 6'd9};
    install(decided, 3'd1, MesiS);
    hold_upgrade(decided, 6'd9, 3'd1);
    removed = removals;
    evict_read(6'd9, 3'd1, decided, 1'b1, seen, done);
    state_set = 6'd9;
    #1;
    check(seen && !done.dirty, "clean read of a line in S: data taken for a WriteClean");
    check(state_read[1].mesi == MesiS, "clean read of a line in S: line not left in S");
    check(removals == removed && upgrade_on, "clean read of a line in S: upgrade lost its line");
    match_on = 1'b0;
    upgrade_on = 1'b0;

    // Clean read of its own line still M
    decided = {30'h0c05, 6'd0, 6'd10};
    install(decided, 3'd6, MesiM);
    evict_read(6'd10, 3'd6, decided, 1'b1, seen, done);
    state_set = 6'd10;
    #1;
    check(seen && done.dirty && done.line == decided, "clean read of its own line: no data");
    check(state_read[6].mesi == MesiM && state_read[6].clean_pending,
          "clean read of its own line: not marked clean-pending");
    for (int word = 0; word < 8; word++) begin
      check(done.data[word*64+:64] == memory[decided][word],
            $sformatf("clean read of its own line: word %0d wrong", word));
    end
  endtask

  // A way with an eviction read owed is no victim, even as the only free way
  task automatic test_owed_victim();
    core_rsp_t rsp;
    logic on_time;
    logic seen;
    way_idx_t victim;
    for (int way = 0; way < Ways; way++) begin
      if (way != 3) install({30'h0d00 + 30'(way), 6'd0, 6'd11}, way_idx_t'(way), MesiE);
    end
    owed_reads[0] = '{valid: 1'b1, set: 6'd11, way: 3'd3};
    seen = 1'b0;
    victim = 3'd3;
    fork
      access (3'd2, OpLoad, addr_of({30'h0d10, 6'd0, 6'd11}, 0, 0), SizeDouble, 1'b0, '0, rsp,
              on_time);
      begin
        repeat (6) begin
          @(negedge clk);
          if (miss_valid && !seen) begin
            seen = 1'b1;
            victim = miss.way;
          end
        end
      end
    join
    check(seen && victim != 3'd3, $sformatf("miss took way %0d with a read owed", victim));
    owed_reads = '0;
  endtask

  // WAY PREDICTION
  // The mask of every word read, seen with its counter event in S1
  way_mask_t  read_mask_seen;
  way_count_t read_count_seen;
  int         word_reads_seen = 0;

  logic       fill_in_s1_seen;
  logic       fill_in_s2_seen;

  always @(posedge clk) begin
    if (word_read) begin
      fill_in_s1_seen <= dut.s2_q.kind == MainFill;
      fill_in_s2_seen <= dut.u_hazard.prev_q.fill;
      read_mask_seen  <= dut.s1_read_ways_q;
      read_count_seen <= ways_read;
      word_reads_seen <= word_reads_seen + 1;
    end
  end

  // One load, its data checked against the reference memory, and the ways
  // read checked against the mask the test expects
  task automatic predicted_load(line_addr_t line, way_mask_t expected, string what);
    core_rsp_t rsp;
    logic on_time;
    int word;
    int reads_before;
    word = $urandom % 8;
    reads_before = word_reads_seen;
    access (3'($urandom), OpLoad, addr_of(line, word, 0), SizeDouble, 1'b0, '0, rsp, on_time);
    check(on_time && rsp.outcome == OutComplete && !rsp.error, {what, ": load did not complete"});
    check(rsp.data == memory[line][word], $sformatf("%s: load data %h, expected %h", what,
                                                    rsp.data, memory[line][word]));
    check(word_reads_seen == reads_before + 1, $sformatf(
          "%s: %0d word read events for one load", what, word_reads_seen - reads_before));
    check(read_mask_seen == expected, $sformatf(
          "%s: ways read %b, expected %b", what, read_mask_seen, expected));
    check(read_count_seen == way_count_t'($countones(expected)), $sformatf(
          "%s: ways_read_o %0d, expected %0d", what, read_count_seen, $countones(expected)));
  endtask

  task automatic flip_copy_bit(set_idx_t set, way_idx_t way, int bit_index);
    dut.u_way_predict.entry_q[set][way][bit_index] ^= 1'b1;
  endtask

  // Lines of one set whose page indexes agree in the partial tag bits or not
  task automatic test_way_predict();
    localparam set_idx_t Set = 6'd60;
    localparam ppn_t Alias = ppn_t'(1) << PartialTagBits;
    line_addr_t lines[4];
    lines[0] = {ppn_t'(36'h0a0011), Set};
    lines[1] = {ppn_t'(36'h0a0022), Set};
    lines[2] = {ppn_t'(36'h0a0011) + Alias, Set};
    lines[3] = {ppn_t'(36'h0a0033), Set};
    for (int way = 0; way < 4; way++) install(lines[way], way_idx_t'(way), MesiE);

    // Exactly the valid ways whose partial tag matches
    predicted_load(lines[0], 8'b0000_0101, "partial tag shared by ways 0 and 2");
    predicted_load(lines[2], 8'b0000_0101, "alias of way 0 in way 2");
    predicted_load(lines[1], 8'b0000_0010, "one matching way");
    predicted_load(lines[3], 8'b0000_1000, "one matching way, the last one filled");

    // A copy entry that fails parity is read by every word read of its set
    flip_copy_bit(Set, 3'd1, 0);
    predicted_load(lines[3], 8'b0000_1010, "bad copy parity in way 1");
    predicted_load(lines[1], 8'b0000_0010, "hit on the way whose copy fails parity");
    flip_copy_bit(Set, 3'd1, 0);
    flip_copy_bit(Set, 3'd1, PartialTagBits);
    predicted_load(lines[3], 8'b0000_1010, "bad copy parity bit in way 1");
    flip_copy_bit(Set, 3'd1, PartialTagBits);
    predicted_load(lines[3], 8'b0000_1000, "copy entry restored");

    // A refill writes the entry again
    flip_copy_bit(Set, 3'd0, 1);
    install(lines[0], 3'd0, MesiE);
    predicted_load(lines[1], 8'b0000_0010, "copy entry rewritten by a fill");

    // With the control bit clear every way of the build is read. The bit is
    // registered in the pipeline, so it applies from the next cycle.
    @(negedge clk);
    way_predict = 1'b0;
    @(negedge clk);
    predicted_load(lines[1], 8'hff, "prediction off");
    predicted_load(lines[2], 8'hff, "prediction off, alias");
    @(negedge clk);
    way_predict = 1'b1;
    @(negedge clk);
    predicted_load(lines[1], 8'b0000_0010, "prediction back on");
  endtask

  // A load offered a few cycles behind the fill of its line, so the fill is
  // in S1 or S2 when the load is in S0. The load completes with the filled
  // data or replays, and the assertions check that its hit way was read.
  task automatic test_way_predict_fill_race();
    localparam set_idx_t Set = 6'd61;
    int completed = 0;
    int behind_s1 = 0;
    int behind_s2 = 0;
    for (int delay = 0; delay < 8; delay++) begin
      line_addr_t line;
      way_idx_t way;
      core_rsp_t rsp;
      logic on_time;
      line = {ppn_t'(36'h0b0000) + ppn_t'(delay), Set};
      way = way_idx_t'(delay);
      // The fill is offered at the first falling edge and the load from the
      // second to the fifth, so the fill always takes its slot first
      fork
        fill_pass(line, way, MesiE, 1'b1, 1'b0, '0);
        begin
          repeat (1 + delay % 4) @(negedge clk);
          access (3'(delay), OpLoad, addr_of(line, delay % 8, 0), SizeDouble, 1'b0, '0, rsp,
                  on_time);
        end
      join
      check(on_time, $sformatf("fill race, delay %0d: no response at t+3", delay));
      if (rsp.outcome == OutComplete) begin
        completed++;
        if (fill_in_s1_seen) behind_s1++;
        if (fill_in_s2_seen) behind_s2++;
        check(!rsp.error && rsp.data == memory[line][delay%8], $sformatf(
              "fill race, delay %0d: load data %h, expected %h", delay, rsp.data,
              memory[line][delay%8]));
      end
      repeat (4) @(posedge clk);
    end
    check(completed > 0 && behind_s2 > 0, $sformatf(
          "fill race: %0d loads completed, %0d of them behind the fill in S2", completed,
          behind_s2));
    $display("fill race: %0d loads completed, %0d behind the fill in S1, %0d in S2", completed,
             behind_s1, behind_s2);
  endtask

  // ---------------------------------------------------------------------------
  // ORDER BEHIND A STOP
  // ---------------------------------------------------------------------------
  // A core model for one thread. It offers the next request of its steps
  // every cycle, up to three in flight, and decides each cycle's request from
  // the outcomes of earlier cycles only, so a request is offered in an
  // outcome's own cycle before the model has seen that outcome. After a park,
  // or a replay that is not a following replay, it goes back to the stopped
  // request and re-issues it in the next cycle, the earliest that the
  // interface allows (the wake input is tied high). Requests taken up to and
  // including the stop's outcome cycle belong to an old epoch and must
  // replay. The rest must complete in steps order, each exactly once.
  typedef struct {
    op_e    op;
    paddr_t addr;
    size_e  size;
    word_t  data;
  } step_t;

  typedef struct {
    int index;
    int epoch;
    int taken;
  } taken_t;

  task automatic run_program(thread_id_t thread, step_t steps[$], int limit, string what,
                             output int done_cycle, output int stops);
    taken_t flight[$];
    int next, epoch, completed, start;
    next = 0;
    epoch = 0;
    completed = 0;
    stops = 0;
    done_cycle = -1;
    start = cycle;
    while (completed < steps.size() && cycle - start < limit) begin
      logic offer;
      @(negedge clk);

      // This cycle's request, from what was seen before this cycle
      offer = next < steps.size() && flight.size() < 3;
      core_req_valid = offer;
      if (offer) begin
        step_t step;
        step = steps[next];
        core_req = '0;
        core_req.thread = thread;
        core_req.op = step.op;
        core_req.size = step.size;
        core_req.offset = step.addr[11:0];
        core_req.data = step.data << (8 * step.addr[2:0]);
        core_req.mask = step.op == OpStore ? size_mask(step.size, step.addr[2:0]) : '0;
        core_ppn = step.addr[47:12];
      end
      #1;
      if (offer && core_ready) begin
        flight.push_back('{index: next, epoch: epoch, taken: cycle});
        next++;
      end

      // This cycle's outcome
      if (core_rsp_valid) begin
        taken_t done;
        check(core_rsp.thread == thread && flight.size() > 0,
              $sformatf("%s: outcome with nothing of thread %0d in flight", what, thread));
        if (flight.size() > 0) begin
          done = flight.pop_front();
          check(done.taken + 3 == cycle, $sformatf("%s: outcome of a request taken at %0d seen at %0d",
                                                  what, done.taken, cycle));
          if (done.epoch != epoch) begin
            check(core_rsp.outcome == OutReplay, $sformatf(
                  "%s: step %0d taken at %0d, before the core saw an older stop, got %s", what,
                  done.index, done.taken, core_rsp.outcome.name()));
          end else if (core_rsp.outcome == OutComplete) begin
            check(done.index == completed, $sformatf(
                  "%s: step %0d completed while step %0d was the oldest open", what, done.index,
                  completed));
            completed++;
            if (completed == steps.size()) done_cycle = cycle;
          end else begin
            stops++;
            epoch++;
            next = done.index;
          end
        end
      end
    end
    @(negedge clk);
    core_req_valid = 1'b0;
    check(completed == steps.size(), $sformatf(
          "%s: %0d of %0d steps completed in %0d cycles, %0d stops", what, completed,
          steps.size(), limit, stops));
    // Let the requests still in flight leave before the next test
    repeat (4) @(negedge clk);
  endtask

  // Two stores to absent lines of one set take the same victim, so the second
  // replays on the first one's reservation. The load and FENCE behind it
  // replay with it, and the store's re-issue, taken in the cycle of the
  // load's following replay, must not replay for that.
  task automatic test_order_behind_replay();
    step_t steps[$];
    int done_cycle, stops;
    install({30'h0c00, 6'd0, 6'd24}, 3'd2, MesiE);
    steps.push_back('{op: OpStore, addr: addr_of({30'h0c10, 6'd0, 6'd10}, 0, 0), size: SizeDouble,
                        data: 64'h1111_2222_3333_4444});
    steps.push_back('{op: OpStore, addr: addr_of({30'h0c11, 6'd0, 6'd10}, 1, 0), size: SizeDouble,
                        data: 64'h5555_6666_7777_8888});
    steps.push_back('{op: OpLoad, addr: addr_of({30'h0c00, 6'd0, 6'd24}, 3, 0), size: SizeDouble,
                        data: '0});
    steps.push_back('{op: OpFence, addr: '0, size: SizeDouble, data: '0});
    run_program(3'd0, steps, 200, "stores behind a victim replay", done_cycle, stops);
    check(stops == 1, $sformatf("stores behind a victim replay: %0d stops, expected 1", stops));
  endtask

  // A store to a line that a miss has made an evicting victim replays for as
  // long as the line stays. The thread re-issues it at the earliest cycle
  // each time, with three requests behind it, and must make progress once a
  // snoop has taken the line.
  task automatic test_order_repeated_replay();
    step_t steps[$];
    core_rsp_t rsp;
    logic on_time;
    line_addr_t victim;
    int done_cycle, stops, snooped;
    victim = {30'h0c20, 6'd0, 6'd11};
    for (int way = 0; way < Ways; way++) begin
      install({30'h0c20 + 30'(way), 6'd0, 6'd11}, way_idx_t'(way), MesiM);
    end
    install({30'h0c30, 6'd0, 6'd25}, 3'd1, MesiE);
    install({30'h0c31, 6'd0, 6'd26}, 3'd1, MesiM);
    access (3'd7, OpLoad, addr_of({30'h0c28, 6'd0, 6'd11}, 0, 0), SizeDouble, 1'b0, '0, rsp,
            on_time);
    check(on_time && rsp.outcome == OutPark, "repeated replay: miss that evicts way 0 did not park");
    state_set = 6'd11;
    #1;
    check(state_read[0].mesi == MesiM && state_read[0].evicting, "repeated replay: no evicting victim");

    steps.push_back('{op: OpStore, addr: addr_of(victim, 2, 0), size: SizeDouble,
                        data: 64'h0abc_def0_1234_5678});
    steps.push_back('{op: OpLoad, addr: addr_of({30'h0c30, 6'd0, 6'd25}, 1, 0), size: SizeDouble,
                        data: '0});
    steps.push_back('{op: OpAmo, addr: addr_of({30'h0c31, 6'd0, 6'd26}, 2, 0), size: SizeDouble,
                        data: 64'h99});
    steps.push_back('{op: OpFence, addr: '0, size: SizeDouble, data: '0});
    steps.push_back('{op: OpLoad, addr: addr_of({30'h0c31, 6'd0, 6'd26}, 2, 0), size: SizeDouble,
                        data: '0});
    snooped = 0;
    fork
      run_program(3'd2, steps, 400, "store to an evicting line", done_cycle, stops);
      begin
        repeat (60) @(negedge clk);
        snooped = cycle;
        snoop_pass(1'b0, SnpUnique, victim, '0);
        snoop_pass(1'b1, SnpUnique, victim, '0);
      end
    join
    check(stops >= 5, $sformatf("repeated replay: the store stopped its thread only %0d times", stops));
    check(done_cycle > snooped && done_cycle - snooped < 60, $sformatf(
          "repeated replay: done at %0d, snoop started at %0d", done_cycle, snooped));
    $display("repeated replay: %0d stops, steps done %0d cycles after the snoop began", stops,
             done_cycle - snooped);
  endtask

  // Eight threads at once, one request a cycle, each held to the rules of
  // run_program. A thread that has just stopped re-issues first, in the next
  // cycle, and otherwise a thread keeps the slot for three cycles in four
  // while it may offer, so its requests often follow each other. The AMOs' word locks
  // and the stores that make an E line M replay the passes behind them, so
  // the threads stop often and re-issue at the earliest cycle.
  step_t mix_steps[Threads][$];

  task automatic run_threads(int limit, string what, output int stops, output int behind_following);
    taken_t flight[Threads][$];
    int next[Threads];
    int epoch[Threads];
    int completed[Threads];
    logic reissue_due[Threads];
    int start, turn, open;
    stops = 0;
    behind_following = 0;
    turn = 0;
    open = 0;
    start = cycle;
    for (int t = 0; t < Threads; t++) begin
      next[t] = 0;
      epoch[t] = 0;
      completed[t] = 0;
      reissue_due[t] = 1'b0;
      if (mix_steps[t].size() > 0) open++;
    end
    while (open > 0 && cycle - start < limit) begin
      int chosen;
      int taken_now;
      @(negedge clk);

      // This cycle's request, from what was seen before this cycle
      chosen = -1;
      for (int t = 0; t < Threads; t++) begin
        if (chosen < 0 && reissue_due[t] && flight[t].size() < 3) chosen = t;
      end
      for (int k = 0; k < Threads; k++) begin
        int t;
        t = (turn + k) % Threads;
        if (chosen < 0 && next[t] < mix_steps[t].size() && flight[t].size() < 3) chosen = t;
      end
      core_req_valid = chosen >= 0;
      if (chosen >= 0) begin
        step_t step;
        step = mix_steps[chosen][next[chosen]];
        core_req = '0;
        core_req.thread = thread_id_t'(chosen);
        core_req.op = step.op;
        core_req.size = step.size;
        core_req.offset = step.addr[11:0];
        core_req.data = step.data << (8 * step.addr[2:0]);
        core_req.mask = step.op == OpStore ? size_mask(step.size, step.addr[2:0]) : '0;
        core_ppn = step.addr[47:12];
      end
      #1;
      taken_now = chosen >= 0 && core_ready ? chosen : -1;
      if (taken_now >= 0) begin
        flight[chosen].push_back('{index: next[chosen], epoch: epoch[chosen], taken: cycle});
        next[chosen]++;
        reissue_due[chosen] = 1'b0;
        turn = $urandom % 4 == 0 ? (chosen + 1) % Threads : chosen;
      end

      // This cycle's outcome
      if (core_rsp_valid) begin
        int t;
        taken_t done;
        t = int'(core_rsp.thread);
        check(flight[t].size() > 0, $sformatf("%s: outcome with nothing of thread %0d in flight",
                                              what, t));
        if (flight[t].size() > 0) begin
          done = flight[t].pop_front();
          check(done.taken + 3 == cycle, $sformatf(
                "%s: thread %0d outcome of a request taken at %0d seen at %0d", what, t, done.taken,
                cycle));
          if (done.epoch != epoch[t]) begin
            check(core_rsp.outcome == OutReplay, $sformatf(
                  "%s: thread %0d step %0d taken at %0d, before the core saw an older stop, got %s",
                  what, t, done.index, done.taken, core_rsp.outcome.name()));
            if (taken_now == t) behind_following++;
          end else if (core_rsp.outcome == OutComplete) begin
            check(done.index == completed[t], $sformatf(
                  "%s: thread %0d step %0d completed while step %0d was the oldest open", what, t,
                  done.index, completed[t]));
            completed[t]++;
            if (completed[t] == mix_steps[t].size()) open--;
          end else begin
            stops++;
            epoch[t]++;
            next[t] = done.index;
            reissue_due[t] = 1'b1;
          end
        end
      end
    end
    @(negedge clk);
    core_req_valid = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      check(completed[t] == mix_steps[t].size(), $sformatf(
            "%s: thread %0d completed %0d of %0d steps in %0d cycles", what, t, completed[t],
            mix_steps[t].size(), limit));
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic test_order_threads();
    line_addr_t lines[4];
    int stops, behind_following;
    lines[0] = {30'h0c60, 6'd0, 6'd14};
    lines[1] = {30'h0c61, 6'd0, 6'd14};
    lines[2] = {30'h0c62, 6'd0, 6'd15};
    lines[3] = {30'h0c63, 6'd0, 6'd15};
    for (int index = 0; index < 4; index++) install(lines[index], way_idx_t'(index), MesiE);
    for (int t = 0; t < Threads; t++) begin
      mix_steps[t].delete();
      for (int step = 0; step < 40; step++) begin
        int pick;
        step_t next_step;
        pick = $urandom % 20;
        next_step.addr = addr_of(lines[$urandom % 4], $urandom % 2, 0);
        next_step.size = SizeDouble;
        next_step.data = {$urandom, $urandom};
        if (pick < 9) next_step.op = OpLoad;
        else if (pick < 15) next_step.op = OpStore;
        else if (pick < 18) next_step.op = OpAmo;
        else next_step.op = OpFence;
        if (next_step.op == OpStore && pick % 2 == 0) begin
          next_step.size = SizeByte;
          next_step.addr[2:0] = 3'($urandom);
        end
        mix_steps[t].push_back(next_step);
      end
    end
    run_threads(3000, "eight threads", stops, behind_following);
    check(stops >= 10 && behind_following >= 1, $sformatf(
          "eight threads: %0d stops and %0d requests taken in the cycle of a following replay of their thread",
          stops, behind_following));
    $display("eight threads: %0d stops, %0d requests taken in the cycle of a following replay of their thread",
             stops, behind_following);
  endtask

  // ---------------------------------------------------------------------------
  // AMO RESULT EXTENSION
  // ---------------------------------------------------------------------------
  // Issue one request until it completes
  task automatic access_done(thread_id_t thread, op_e op, paddr_t addr, size_e size, logic sign,
                             word_t data, output core_rsp_t rsp);
    logic on_time;
    for (int attempt = 0; attempt < 20; attempt++) begin
      access (thread, op, addr, size, sign, data, rsp, on_time);
      check(on_time, "response not at t+3");
      if (rsp.outcome == OutComplete) return;
    end
    check(1'b0, $sformatf("%s at %h did not complete in 20 attempts", op.name(), addr));
  endtask

  // A 32-bit AMO returns the old word sign-extended whatever the request's
  // sign_extend field. Smaller AMOs return it zero-extended, and loads and
  // LR follow the field.
  task automatic test_amo_extension();
    line_addr_t line;
    core_rsp_t rsp;
    line = {30'h0c40, 6'd0, 6'd12};
    install(line, 3'd3, MesiE);
    access_done(3'd4, OpAmo, addr_of(line, 1, 0), SizeDouble, 1'b0, 64'h1234_5678_fe50_9c5b, rsp);
    check(rsp.data == memory[line][1], $sformatf("AMO.D old value %h, expected %h", rsp.data,
                                                 memory[line][1]));
    memory[line][1] = 64'h1234_5678_fe50_9c5b;

    access_done(3'd4, OpAmo, addr_of(line, 1, 0), SizeWord, 1'b0, 64'h0000_0000_7000_0001, rsp);
    check(rsp.data == 64'hffff_ffff_fe50_9c5b, $sformatf(
          "AMO.W at bit 0 with sign_extend clear returned %h", rsp.data));
    memory[line][1][31:0] = 32'h7000_0001;
    access_done(3'd5, OpAmo, addr_of(line, 1, 4), SizeWord, 1'b0, 64'h8000_0000, rsp);
    check(rsp.data == 64'h0000_0000_1234_5678, $sformatf(
          "AMO.W at bit 32 of a positive word returned %h", rsp.data));
    memory[line][1][63:32] = 32'h8000_0000;
    access_done(3'd5, OpAmo, addr_of(line, 1, 4), SizeWord, 1'b0, 64'h1, rsp);
    check(rsp.data == 64'hffff_ffff_8000_0000, $sformatf(
          "AMO.W at bit 32 with sign_extend clear returned %h", rsp.data));
    memory[line][1][63:32] = 32'h1;
    access_done(3'd6, OpAmo, addr_of(line, 1, 0), SizeWord, 1'b1, 64'h2, rsp);
    check(rsp.data == 64'h0000_0000_7000_0001, $sformatf(
          "AMO.W with sign_extend set, positive word, returned %h", rsp.data));
    memory[line][1][31:0] = 32'h2;

    access_done(3'd6, OpAmo, addr_of(line, 2, 0), SizeDouble, 1'b0, 64'h0000_0000_0000_f0f0, rsp);
    memory[line][2] = 64'h0000_0000_0000_f0f0;
    access_done(3'd6, OpAmo, addr_of(line, 2, 0), SizeHalf, 1'b1, 64'h1, rsp);
    check(rsp.data == 64'h0000_0000_0000_f0f0, $sformatf(
          "AMO.H with sign_extend set returned %h, expected the old value zero-extended", rsp.data));
    memory[line][2][15:0] = 16'h1;

    access_done(3'd1, OpLr, addr_of(line, 1, 4), SizeWord, 1'b0, '0, rsp);
    check(rsp.data == 64'h0000_0000_0000_0001, $sformatf("LR.W returned %h", rsp.data));
    access_done(3'd1, OpAmo, addr_of(line, 1, 4), SizeWord, 1'b0, 64'hffff_fff0, rsp);
    memory[line][1][63:32] = 32'hffff_fff0;
    access_done(3'd1, OpLr, addr_of(line, 1, 4), SizeWord, 1'b0, '0, rsp);
    check(rsp.data == 64'h0000_0000_ffff_fff0, $sformatf(
          "LR.W with sign_extend clear returned %h", rsp.data));
    access_done(3'd1, OpLoad, addr_of(line, 1, 4), SizeWord, 1'b1, '0, rsp);
    check(rsp.data == 64'hffff_ffff_ffff_fff0, $sformatf(
          "load with sign_extend set returned %h", rsp.data));
  endtask

  // ---------------------------------------------------------------------------
  // RESERVATIONS OF LR
  // ---------------------------------------------------------------------------
  // A reservation table kept from the pipeline's events by the rules of the
  // interface (Memory ordering). It answers the S1 query of an SC.
  logic       rsv_model_valid[Threads];
  line_addr_t rsv_model_line [Threads];

  initial for (int thread = 0; thread < Threads; thread++) rsv_model_valid[thread] = 1'b0;

  always_comb rsv_query_valid = rsv_query_force || (rsv_model_valid[rsv_query_thread]
      && rsv_model_line[rsv_query_thread] == rsv_query_line);

  always @(posedge clk) begin
    for (int thread = 0; thread < Threads; thread++) begin
      if (line_removed_valid && rsv_model_line[thread] == line_removed.line) begin
        rsv_model_valid[thread] <= 1'b0;
      end
      if (rsv_write_valid && rsv_write_thread != thread_id_t'(thread)
          && rsv_model_line[thread] == rsv_write_line) begin
        rsv_model_valid[thread] <= 1'b0;
      end
      if (rsv_sc_valid && rsv_sc_thread == thread_id_t'(thread)) rsv_model_valid[thread] <= 1'b0;
      if (rsv_set_valid && rsv_set_thread == thread_id_t'(thread)) begin
        rsv_model_valid[thread] <= !rsv_set_lost;
        rsv_model_line[thread]  <= rsv_set_line;
      end
    end
  end

  typedef struct {
    thread_id_t thread;
    op_e        op;
    paddr_t     addr;
    word_t      data;
  } burst_t;

  logic burst_drain_in_s1;

  // Requests offered in back-to-back cycles, each taken as soon as ready is
  // high, with their outcomes in order. The drain, when given, is offered in
  // the cycle after the request at drain_after is taken.
  task automatic burst(burst_t reqs[$], int drain_after, sb_drain_t drain_req,
                       output core_rsp_t rsps[$], output logic drain_in_s1);
    int taken;
    int last_taken;
    taken = 0;
    rsps.delete();
    burst_drain_in_s1 = 1'b0;
    fork
      begin
        while (taken < reqs.size()) begin
          @(negedge clk);
          core_req = '0;
          core_req.thread = reqs[taken].thread;
          core_req.op = reqs[taken].op;
          core_req.size = SizeDouble;
          core_req.offset = reqs[taken].addr[11:0];
          core_req.data = reqs[taken].data;
          core_ppn = reqs[taken].addr[47:12];
          core_req_valid = 1'b1;
          #1;
          if (core_ready) begin
            check(taken == 0 || cycle == last_taken + 1, $sformatf(
                  "burst: request %0d taken at %0d, not right behind the one before", taken, cycle));
            last_taken = cycle;
            if (taken == drain_after) begin
              fork
                begin
                  @(negedge clk);
                  drain = drain_req;
                  drain_valid = 1'b1;
                  #1;
                  burst_drain_in_s1 = drain_ready;
                  @(negedge clk);
                  drain_valid = 1'b0;
                end
              join_none
            end
            taken++;
          end
        end
        @(negedge clk);
        core_req_valid = 1'b0;
      end
      begin
        while (rsps.size() < reqs.size()) begin
          @(negedge clk);
          if (core_rsp_valid) rsps.push_back(core_rsp);
        end
      end
    join
    repeat (4) @(negedge clk);
    drain_in_s1 = burst_drain_in_s1;
  endtask

  task automatic expect_outcomes(core_rsp_t rsps[$], word_t data[$], string what);
    for (int index = 0; index < data.size(); index++) begin
      check(rsps[index].outcome == OutComplete && !rsps[index].error && rsps[index].data == data[index],
            $sformatf("%s: request %0d gave %s, data %0h, expected complete with %0h", what, index,
                      rsps[index].outcome.name(), rsps[index].data, data[index]));
    end
  endtask

  // An LR that completes without the error flag leaves its thread exactly
  // one reservation, on its own line, unless a drain of another thread to
  // that line started after the LR read its word.
  task automatic test_lr_replaces_reservation();
    line_addr_t line_a, line_b;
    burst_t reqs[$];
    core_rsp_t rsps[$];
    logic drain_in_s1;
    sb_drain_t drain_req;
    line_a = {30'h0c50, 6'd0, 6'd13};
    line_b = {30'h0c51, 6'd0, 6'd13};
    install(line_a, 3'd0, MesiE);
    install(line_b, 3'd1, MesiM);
    drain_req = '0;

    // Case B: LR of B and SC to A in back-to-back cycles
    reqs = '{'{3'd6, OpLr, addr_of(line_a, 0, 0), '0}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    reqs = '{'{3'd6, OpLr, addr_of(line_b, 0, 0), '0}, '{3'd6, OpSc, addr_of(line_a, 0, 0), 64'h5}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    expect_outcomes(rsps, '{memory[line_b][0], 64'd1}, "SC to A right behind an LR of B");
    reqs = '{'{3'd6, OpLr, addr_of(line_a, 0, 0), '0}, '{3'd6, OpSc, addr_of(line_a, 1, 0), 64'h6}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    expect_outcomes(rsps, '{memory[line_a][0], 64'd0}, "SC to A right behind an LR of A");
    memory[line_a][1] = 64'h6;

    // Case A: an AMO of another thread to B one pass ahead of the LR of B
    reqs = '{'{3'd6, OpLr, addr_of(line_a, 0, 0), '0}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    reqs = '{'{3'd1, OpAmo, addr_of(line_b, 3, 0), 64'h77}, '{3'd6, OpLr, addr_of(line_b, 0, 0), '0}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    expect_outcomes(rsps, '{memory[line_b][3], memory[line_b][0]}, "AMO of B, then LR of B");
    memory[line_b][3] = 64'h77;
    reqs = '{'{3'd6, OpSc, addr_of(line_a, 0, 0), 64'h8}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    expect_outcomes(rsps, '{64'd1}, "SC to A after an LR of B behind another thread's AMO of B");

    reqs = '{'{3'd6, OpLr, addr_of(line_a, 0, 0), '0}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    reqs = '{'{3'd1, OpAmo, addr_of(line_b, 3, 0), 64'h78}, '{3'd6, OpLr, addr_of(line_b, 0, 0), '0}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    memory[line_b][3] = 64'h78;
    reqs = '{'{3'd6, OpSc, addr_of(line_b, 4, 0), 64'h9}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    expect_outcomes(rsps, '{64'd0}, "SC to B after an LR of B behind another thread's AMO of B");
    memory[line_b][4] = 64'h9;

    // A drain of another thread to B that starts in the S1 cycle of the LR
    // of B came after the LR's read, so the thread is left no reservation
    drain_req.thread = 3'd3;
    drain_req.line = line_b;
    drain_req.word = 3'd5;
    drain_req.way = 3'd1;
    drain_req.data = 64'h0102_0304_0506_0708;
    drain_req.mask = 8'hff;
    for (int sc_line = 0; sc_line < 2; sc_line++) begin
      reqs = '{'{3'd6, OpLr, addr_of(line_a, 0, 0), '0}};
      burst(reqs, -1, drain_req, rsps, drain_in_s1);
      reqs = '{'{3'd6, OpLr, addr_of(line_b, 0, 0), '0}};
      burst(reqs, 0, drain_req, rsps, drain_in_s1);
      check(drain_in_s1, "drain did not start in the S1 cycle of the LR");
      memory[line_b][5] = drain_req.data;
      expect_outcomes(rsps, '{memory[line_b][0]}, "LR of B beside a drain of B");
      reqs = '{'{3'd6, OpSc, addr_of(sc_line == 0 ? line_a : line_b, 6, 0), 64'ha}};
      burst(reqs, -1, drain_req, rsps, drain_in_s1);
      expect_outcomes(rsps, '{64'd1}, $sformatf("SC to %s after an LR of B that lost B to a drain",
                                                sc_line == 0 ? "A" : "B"));
    end

    // The thread's own AMO of the reserved line leaves the reservation
    reqs = '{'{3'd6, OpLr, addr_of(line_b, 0, 0), '0}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    reqs = '{'{3'd6, OpAmo, addr_of(line_b, 7, 0), 64'h33}, '{3'd6, OpSc, addr_of(line_b, 6, 0), 64'hb}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    expect_outcomes(rsps, '{memory[line_b][7], 64'd0}, "SC right behind its thread's AMO of the line");
    memory[line_b][7] = 64'h33;
    memory[line_b][6] = 64'hb;
    reqs = '{'{3'd6, OpLr, addr_of(line_b, 0, 0), '0}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    reqs = '{'{3'd6, OpAmo, addr_of(line_b, 7, 0), 64'h34}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    memory[line_b][7] = 64'h34;
    reqs = '{'{3'd6, OpSc, addr_of(line_b, 6, 0), 64'hc}};
    burst(reqs, -1, drain_req, rsps, drain_in_s1);
    expect_outcomes(rsps, '{64'd0}, "SC after its thread's AMO of the line");
    memory[line_b][6] = 64'hc;

    // Words written by SC and AMO above
    for (int word = 0; word < 8; word++) begin
      reqs = '{'{3'd0, OpLoad, addr_of(line_b, word, 0), '0}};
      burst(reqs, -1, drain_req, rsps, drain_in_s1);
      expect_outcomes(rsps, '{memory[line_b][word]}, $sformatf("load of word %0d of B", word));
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    test_load_hits();
    test_misaligned();
    test_store_and_forward();
    test_back_to_back_forward();
    test_drain();
    test_partial_drain();
    test_amo_and_sc();
    test_miss();
    test_hw_prefetch();
    test_hw_prefetch_drops();
    test_training();
    test_prefetched_bit();
    test_prefetched_upgrade();
    test_late_join();
    test_lr_error();
    test_upgrade_parity_drop();
    test_maint_evict_line();
    test_owed_victim();
    test_way_predict();
    test_way_predict_fill_race();
    test_order_behind_replay();
    test_order_repeated_replay();
    test_order_threads();
    test_amo_extension();
    test_lr_replaces_reservation();
    repeat (5) @(posedge clk);
    if (errors == 0) $display("PASS tb_pipe");
    else $fatal(1, "FAIL tb_pipe: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "FAIL tb_pipe: watchdog");
  end

endmodule
