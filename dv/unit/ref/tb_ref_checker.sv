// Hand-made traces against the reference checker: reads that break the order rules must be refused, legal ones taken.
module tb_ref_checker;
  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;
  import mkl1_ref_pkg::*;

  localparam word_t ValueA = 64'ha5a5_a5a5_a5a5_a5a5;
  localparam word_t ValueB = 64'h5a5a_5a5a_5a5a_5a5a;
  localparam paddr_t Word = 48'h0000_4000_0040;

  mkl1_ref_checker model;
  mkl1_tb_config settings;
  int unsigned next_id;
  int unsigned mismatches;

  function automatic void fresh();
    settings = new();
    model = new();
`ifndef MKL1_REF_LOUD
    model.quiet = 1'b1;
`endif
    model.start(settings);
  endfunction

  // a core request accepted at cycle and completed three cycles later
  function automatic void core(int unsigned thread, op_e kind, word_t data, word_t result, longint unsigned cycle,
                               byte_mask_t mask = '1);
    mkl1_core_op op = new(thread, kind, Word, SizeDouble, data);
    op.id = next_id++;
    op.mask = mask;
    op.accept_cycle = cycle;
    op.result = result;
    op.error = 1'b0;
    model.accepted(op, cycle);
    model.outcome(op, OutComplete, cycle + 3);
  endfunction

  function automatic void expect_errors(string name, bit refused);
    int unsigned errors = model.error_count();
    $display("case %s: %0d checker errors, %s expected", name, errors, refused ? "some" : "none");
    if ((errors != 0) != refused) begin
      mismatches++;
      $error("case %s: the checker %s it", name, refused ? "took" : "refused");
    end
  endfunction

  initial begin
    // Thread 1 stores A, B, A, B and thread 0 reads B, A, B, A before any of
    // them is known visible. Each read alone matches two stores, but after
    // B, A, B the last A can only be older than what thread 0 has seen.
    fresh();
    for (int i = 0; i < 4; i++) core(1, OpStore, i % 2 ? ValueB : ValueA, '0, 10 + i);
    core(0, OpLoad, '0, ValueB, 20);
    core(0, OpLoad, '0, ValueA, 30);
    core(0, OpLoad, '0, ValueB, 40);
    core(0, OpLoad, '0, ValueA, 50);
    expect_errors("newer_then_older", 1'b1);

    fresh();
    for (int i = 0; i < 4; i++) core(1, OpStore, i % 2 ? ValueB : ValueA, '0, 10 + i);
    core(0, OpLoad, '0, ValueA, 20);
    core(0, OpLoad, '0, ValueB, 30);
    core(0, OpLoad, '0, ValueA, 40);
    core(0, OpLoad, '0, ValueB, 50);
    expect_errors("four_changes_in_order", 1'b0);

    // Thread 1 stores A, B, A over the whole word. A read whose low half
    // is B and high half A takes its bytes from no single point of the order.
    fresh();
    for (int i = 0; i < 3; i++) core(1, OpStore, i % 2 ? ValueB : ValueA, '0, 10 + i);
    core(0, OpLoad, '0, {ValueA[63:32], ValueB[31:0]}, 20);
    expect_errors("torn_read", 1'b1);

    // The same bytes from one store each are legal.
    fresh();
    for (int i = 0; i < 3; i++) core(1, OpStore, i % 2 ? ValueB : ValueA, '0, 10 + i);
    core(0, OpLoad, '0, ValueB, 20);
    core(0, OpLoad, '0, ValueA, 30);
    expect_errors("whole_reads", 1'b0);

    // A store of B on the low half after A: A high and B low is the word
    // after both.
    fresh();
    core(1, OpStore, ValueA, '0, 10);
    core(1, OpStore, ValueB, '0, 11, 8'h0f);
    core(0, OpLoad, '0, {ValueA[63:32], ValueB[31:0]}, 20);
    expect_errors("partial_store_after", 1'b0);

    // B, then A, then B on the low half: B high with A low needs the high
    // bytes from before the A store and the low bytes from after it.
    fresh();
    core(1, OpStore, ValueB, '0, 10);
    core(1, OpStore, ValueA, '0, 11);
    core(1, OpStore, ValueB, '0, 12, 8'h0f);
    core(0, OpLoad, '0, {ValueB[63:32], ValueA[31:0]}, 20);
    expect_errors("partial_store_torn", 1'b1);

    // A thread's own store reaches its load from the store buffer before it
    // is visible, next to bytes of another thread's visible store.
    fresh();
    core(1, OpStore, ValueA, '0, 10);
    core(1, OpFence, '0, '0, 11);
    core(0, OpStore, ValueB, '0, 20, 8'h01);
    core(0, OpLoad, '0, {ValueA[63:8], ValueB[7:0]}, 30);
    expect_errors("own_store_forwarded", 1'b0);

    if (mismatches == 0) $display("tb_ref_checker: every case as expected");
    $finish;
  end
endmodule
