// Unit testbench of the atomics unit: reservation rules and the AMO function.
module tb_atomics;
  import mkl1_pkg::*;

  localparam int unsigned NumThreads = 8;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  logic set_valid;
  thread_id_t set_thread;
  line_addr_t set_line;
  logic set_lost;
  logic write_valid;
  thread_id_t write_thread;
  line_addr_t write_line;
  logic write_drain;
  logic sc_valid;
  thread_id_t sc_thread;
  logic removed_valid;
  line_ref_t removed;
  thread_id_t query_thread;
  line_addr_t query_line;
  logic query_valid;
  amo_e amo_op;
  size_e amo_size;
  word_t amo_old;
  word_t amo_operand;
  word_t amo_result;

  mkl1_atomics #(
      .NumThreads(NumThreads)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rsv_set_valid_i(set_valid),
      .rsv_set_thread_i(set_thread),
      .rsv_set_line_i(set_line),
      .rsv_set_lost_i(set_lost),
      .rsv_write_valid_i(write_valid),
      .rsv_write_thread_i(write_thread),
      .rsv_write_line_i(write_line),
      .rsv_write_drain_i(write_drain),
      .rsv_sc_valid_i(sc_valid),
      .rsv_sc_thread_i(sc_thread),
      .line_removed_valid_i(removed_valid),
      .line_removed_i(removed),
      .rsv_query_thread_i(query_thread),
      .rsv_query_line_i(query_line),
      .rsv_query_valid_o(query_valid),
      .amo_op_i(amo_op),
      .amo_size_i(amo_size),
      .amo_old_i(amo_old),
      .amo_operand_i(amo_operand),
      .amo_result_o(amo_result)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  function automatic void expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("cycle %0d: %s: got %0h, expected %0h", cycle, what, got, want);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endfunction

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic no_events();
    set_valid = 1'b0;
    set_thread = '0;
    set_line = '0;
    set_lost = 1'b0;
    write_valid = 1'b0;
    write_thread = '0;
    write_line = '0;
    write_drain = 1'b0;
    sc_valid = 1'b0;
    sc_thread = '0;
    removed_valid = 1'b0;
    removed = '0;
  endtask

  // ---------------------------------------------------------------------------
  // AMO REFERENCE
  // ---------------------------------------------------------------------------
  function automatic word_t amo_reference(amo_e op, size_e size, word_t a, word_t b);
    if (size == SizeWord) begin
      logic [31:0] x;
      logic [31:0] y;
      logic [31:0] r;
      x = a[31:0];
      y = b[31:0];
      case (op)
        AmoSwap: r = y;
        AmoAdd:  r = x + y;
        AmoAnd:  r = x & y;
        AmoOr:   r = x | y;
        AmoXor:  r = x ^ y;
        AmoMin:  r = ($signed(x) < $signed(y)) ? x : y;
        AmoMax:  r = ($signed(x) > $signed(y)) ? x : y;
        AmoMinu: r = (x < y) ? x : y;
        default: r = (x > y) ? x : y;
      endcase
      return word_t'($signed(r));
    end
    case (op)
      AmoSwap: return b;
      AmoAdd:  return a + b;
      AmoAnd:  return a & b;
      AmoOr:   return a | b;
      AmoXor:  return a ^ b;
      AmoMin:  return ($signed(a) < $signed(b)) ? a : b;
      AmoMax:  return ($signed(a) > $signed(b)) ? a : b;
      AmoMinu: return (a < b) ? a : b;
      default: return (a > b) ? a : b;
    endcase
  endfunction

  function automatic word_t interesting();
    unique case ($urandom_range(
        9
    ))
      0: return '0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7fff_ffff_ffff_ffff;
      4: return 64'h0000_0000_8000_0000;
      5: return 64'hffff_ffff_7fff_ffff;
      6: return 64'h0000_0000_ffff_ffff;
      7: return 64'(1);
      default: return {$urandom, $urandom};
    endcase
  endfunction

  task automatic amo_checks();
    amo_e ops[9] = '{AmoSwap, AmoAdd, AmoAnd, AmoOr, AmoXor, AmoMin, AmoMax, AmoMinu, AmoMaxu};
    // A few by hand
    amo_op = AmoMin;
    amo_size = SizeWord;
    amo_old = 64'h0000_0000_ffff_fffe;  // -2
    amo_operand = 64'h0000_0000_0000_0003;
    #1;
    expect_eq("word min of -2 and 3", 64'(amo_result), 64'hffff_ffff_ffff_fffe);
    amo_op = AmoMaxu;
    #1;
    expect_eq("word maxu", 64'(amo_result), 64'hffff_ffff_ffff_fffe);
    amo_op = AmoAdd;
    amo_old = 64'h1234_5678_7fff_ffff;
    amo_operand = 64'h0000_0000_0000_0001;
    #1;
    expect_eq("word add wraps and sign-extends", 64'(amo_result), 64'hffff_ffff_8000_0000);
    amo_size = SizeDouble;
    #1;
    expect_eq("double add", 64'(amo_result), 64'h1234_5678_8000_0000);
    amo_op = AmoMax;
    amo_old = 64'h8000_0000_0000_0000;
    amo_operand = 64'h0000_0000_0000_0000;
    #1;
    expect_eq("double max of most negative and zero", 64'(amo_result), 64'h0);
    for (int i = 0; i < 20000; i++) begin
      amo_op = ops[$urandom_range(8)];
      amo_size = ($urandom_range(1) == 1) ? SizeWord : SizeDouble;
      amo_old = interesting();
      amo_operand = ($urandom_range(3) == 0) ? amo_old : interesting();
      #1;
      expect_eq($sformatf("%s %s", amo_op.name(), amo_size.name()), 64'(amo_result),
                64'(amo_reference(amo_op, amo_size, amo_old, amo_operand)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // RESERVATIONS
  // ---------------------------------------------------------------------------
  localparam line_addr_t LineA = 42'h0_1234_5600;
  localparam line_addr_t LineB = 42'h0_1234_5640;

  task automatic query(int thread, line_addr_t line, bit want, string what);
    query_thread = thread_id_t'(thread);
    query_line   = line;
    #1;
    expect_eq(what, 64'(query_valid), 64'(want));
  endtask

  task automatic reservation_directed();
    no_events();
    set_valid  = 1'b1;
    set_thread = thread_id_t'(0);
    set_line   = LineA;
    query(0, LineA, 0, "set shows only in the next cycle");
    step();
    no_events();
    query(0, LineA, 1, "LR sets the reservation");
    query(0, LineB, 0, "other line");
    query(1, LineA, 0, "other thread");
    write_valid  = 1'b1;
    write_thread = thread_id_t'(1);
    write_line   = LineB;
    step();
    no_events();
    query(0, LineA, 1, "write to another line keeps it");
    write_valid  = 1'b1;
    write_thread = thread_id_t'(1);
    write_line   = LineA;
    step();
    no_events();
    query(0, LineA, 0, "another thread's write clears it");

    set_valid  = 1'b1;
    set_thread = thread_id_t'(0);
    set_line   = LineA;
    step();
    set_thread = thread_id_t'(1);
    step();
    no_events();
    query(1, LineA, 1, "second thread reserves the same line");
    removed_valid = 1'b1;
    removed.line  = LineA;
    step();
    no_events();
    query(0, LineA, 0, "removal clears thread 0");
    query(1, LineA, 0, "removal clears thread 1");

    set_valid  = 1'b1;
    set_thread = thread_id_t'(2);
    set_line   = LineA;
    step();
    no_events();
    write_valid  = 1'b1;
    write_thread = thread_id_t'(2);
    write_line   = LineB;
    step();
    no_events();
    query(2, LineA, 1, "own store to another line keeps it");
    write_valid  = 1'b1;
    write_thread = thread_id_t'(2);
    write_line   = LineA;
    step();
    no_events();
    query(2, LineA, 1, "own store or AMO to the line keeps it");
    write_valid  = 1'b1;
    write_thread = thread_id_t'(3);
    write_line   = LineA;
    step();
    no_events();
    query(2, LineA, 0, "then another thread's write clears it");

    set_valid  = 1'b1;
    set_thread = thread_id_t'(3);
    set_line   = LineA;
    step();
    no_events();
    sc_valid  = 1'b1;
    sc_thread = thread_id_t'(4);
    step();
    no_events();
    query(3, LineA, 1, "another thread's SC leaves it");
    sc_valid  = 1'b1;
    sc_thread = thread_id_t'(3);
    step();
    no_events();
    query(3, LineA, 0, "own SC clears it, whatever its line");

    set_valid  = 1'b1;
    set_thread = thread_id_t'(5);
    set_line   = LineA;
    step();
    set_line = LineB;
    step();
    no_events();
    query(5, LineA, 0, "a new LR moves the reservation");
    query(5, LineB, 1, "to the new line");

    // An LR whose reservation a later write took at once still ends the
    // thread's earlier one
    set_valid  = 1'b1;
    set_thread = thread_id_t'(6);
    set_line   = LineA;
    step();
    set_line = LineB;
    set_lost = 1'b1;
    query(6, LineA, 1, "reservation on A before the LR of B lands");
    step();
    no_events();
    query(6, LineA, 0, "an LR of B that lost B ends the reservation on A");
    query(6, LineB, 0, "and holds none on B");
    set_valid  = 1'b1;
    set_thread = thread_id_t'(6);
    set_line   = LineB;
    write_valid  = 1'b1;
    write_thread = thread_id_t'(1);
    write_line   = LineB;
    step();
    no_events();
    query(6, LineB, 1, "a write in the LR's own cycle and not marked lost leaves the LR's reservation");

    // A misaligned SC writes nothing and a drain of its own thread to another
    // line starts in its S2
    set_valid  = 1'b1;
    set_thread = thread_id_t'(3);
    set_line   = LineA;
    step();
    no_events();
    set_valid  = 1'b1;
    set_thread = thread_id_t'(4);
    set_line   = LineB;
    step();
    no_events();
    sc_valid     = 1'b1;
    sc_thread    = thread_id_t'(3);
    write_valid  = 1'b1;
    write_thread = thread_id_t'(3);
    write_line   = LineB;
    write_drain  = 1'b1;
    step();
    no_events();
    query(3, LineA, 0, "the misaligned SC ends its thread's reservation");
    query(4, LineB, 0, "the drain of the SC's thread clears another thread's reservation");

    // The same with the SC's thread holding no reservation at all
    sc_valid     = 1'b1;
    sc_thread    = thread_id_t'(3);
    write_valid  = 1'b1;
    write_thread = thread_id_t'(3);
    write_line   = LineA;
    write_drain  = 1'b1;
    step();
    no_events();
    query(3, LineA, 0, "no reservation after a drain beside a misaligned SC");
  endtask

  task automatic reservation_random(int cycles);
    bit model_valid[NumThreads];
    line_addr_t model_line[NumThreads];
    line_addr_t pool[3];
    pool  = '{LineA, LineB, 42'h3_0000_0000};
    rst_n = 1'b0;
    no_events();
    step();
    rst_n = 1'b1;
    for (int t = 0; t < int'(NumThreads); t++) model_valid[t] = 0;
    for (int i = 0; i < cycles; i++) begin
      for (int t = 0; t < int'(NumThreads); t++) begin
        query_thread = thread_id_t'(t);
        query_line   = pool[$urandom_range(2)];
        #1;
        expect_eq($sformatf("random query %0d", t), 64'(query_valid),
                  64'(model_valid[t] && model_line[t] == query_line));
      end
      no_events();
      if ($urandom_range(99) < 30) begin
        set_valid  = 1'b1;
        set_thread = thread_id_t'($urandom_range(NumThreads - 1));
        set_line   = pool[$urandom_range(2)];
        set_lost   = $urandom_range(99) < 20;
      end
      if ($urandom_range(99) < 20) begin
        write_valid  = 1'b1;
        write_thread = thread_id_t'($urandom_range(NumThreads - 1));
        write_line   = pool[$urandom_range(2)];
        write_drain  = $urandom_range(1);
      end
      if ($urandom_range(99) < 10) begin
        sc_valid  = 1'b1;
        sc_thread = thread_id_t'($urandom_range(NumThreads - 1));
      end
      // The pipeline reports an SC's own write only for an SC that holds its
      // reservation on the line. A drain of the SC's thread may go to any line.
      if (sc_valid && write_valid && !write_drain) begin
        if (model_valid[sc_thread]) begin
          write_thread = sc_thread;
          write_line   = model_line[sc_thread];
        end else begin
          write_drain = 1'b1;
        end
      end
      if ($urandom_range(99) < 10) begin
        removed_valid = 1'b1;
        removed.line  = pool[$urandom_range(2)];
      end
      for (int t = 0; t < int'(NumThreads); t++) begin
        if (removed_valid && model_line[t] == removed.line) model_valid[t] = 0;
        if (write_valid && int'(write_thread) != t && model_line[t] == write_line) model_valid[t] = 0;
        if (sc_valid && int'(sc_thread) == t) model_valid[t] = 0;
        if (set_valid && int'(set_thread) == t) begin
          model_valid[t] = !set_lost;
          model_line[t]  = set_line;
        end
      end
      step();
    end
  endtask

  initial begin
    rst_n = 1'b0;
    no_events();
    query_thread = '0;
    query_line   = '0;
    repeat (2) step();
    rst_n = 1'b1;
    step();
    query(0, '0, 0, "no reservation after reset");
    amo_checks();
    reservation_directed();
    reservation_random(5000);
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
