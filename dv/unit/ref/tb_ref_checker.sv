// Hand-made traces against the reference checker: reads that break the order rules must be refused, legal ones taken.
module tb_ref_checker;
  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;
  import mkl1_ref_pkg::*;

  localparam word_t ValueA = 64'ha5a5_a5a5_a5a5_a5a5;
  localparam word_t ValueB = 64'h5a5a_5a5a_5a5a_5a5a;
  localparam word_t ValueC = 64'h3c3c_3c3c_3c3c_3c3c;
  localparam word_t Garbage = 64'hdead_beef_dead_beef;
  localparam paddr_t Word = 48'h0000_4000_0040;
  localparam paddr_t OtherWord = 48'h0000_4000_1080;  // word 0 of a line in another set

  // the home's memory at the end of a trace: the word holds final, the rest their initial values
  class final_state extends mkl1_tb_state;
    word_t final_value;

    virtual function word_t home_word(paddr_t addr);
      return addr == Word ? final_value : initial_word(addr);
    endfunction

    virtual function bit peer_word(paddr_t addr, output word_t value);
      value = '0;
      return 1'b0;
    endfunction

    virtual function void l1_lines(ref line_addr_t lines[$]);
      lines.delete();
    endfunction

    virtual function void touched_lines(ref line_addr_t lines[$]);
      lines.delete();
    endfunction
  endclass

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
                               byte_mask_t mask = '1, bit error = 1'b0, paddr_t at = Word);
    mkl1_core_op op = new(thread, kind, at, SizeDouble, data);
    op.id = next_id++;
    op.mask = mask;
    op.accept_cycle = cycle;
    op.result = result;
    op.error = error;
    model.accepted(op, cycle);
    model.outcome(op, OutComplete, cycle + 3);
  endfunction

  // beat 0 of the word's line on a data link, the other words at their initial values
  function automatic void beat(link_e link, word_t value, bit poisoned, longint unsigned cycle, paddr_t at = Word);
    mkl1_link_msg msg = new();
    beat_data_t data;
    for (int i = 0; i < WordsPerBeat; i++) data[i*64+:64] = i == 0 ? value : initial_word(at + paddr_t'(8 * i));
    msg.link = link;
    msg.cycle = cycle;
    msg.line = at[PaddrWidth-1:LineOffsetWidth];
    msg.l2_dat = '0;
    msg.l1_dat = '0;
    if (link == LinkL2Dat) begin
      msg.l2_dat.grant = MesiS;
      msg.l2_dat.poison = beat_poison_t'(poisoned);
      msg.l2_dat.data = data;
    end else begin
      msg.l1_dat.op = L1DatWrite;
      msg.l1_dat.line = msg.line;
      msg.l1_dat.poison = beat_poison_t'(poisoned);
      msg.l1_dat.data = data;
    end
    model.link_message(msg);
  endfunction

  // a request of this cache for the word's line
  function automatic void request(l2_req_op_e kind, longint unsigned cycle);
    mkl1_link_msg msg = new();
    msg.link = LinkReq;
    msg.cycle = cycle;
    msg.line = Word[PaddrWidth-1:LineOffsetWidth];
    msg.req = '0;
    msg.req.op = kind;
    msg.req.line = msg.line;
    model.link_message(msg);
  endfunction

  function automatic void peer_write(word_t data, byte_mask_t mask, word_t result, longint unsigned cycle);
    mkl1_peer_op op = new(PeerWrite, Word, data, mask);
    op.cycle = cycle;
    op.result = result;
    model.peer_access(op);
  endfunction

  // a 32-bit AMO on one half of the word, accepted at cycle
  function automatic void amo_word(int unsigned thread, int unsigned half, amo_e amo, logic [31:0] operand,
                                   word_t result, bit sign_extend, longint unsigned cycle);
    mkl1_core_op op = new(thread, OpAmo, Word + paddr_t'(4 * half), SizeWord, word_t'(operand) << (32 * half),
                          sign_extend, amo);
    op.id = next_id++;
    op.accept_cycle = cycle;
    op.result = result;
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

    // Thread 0 stores A, then loads A while thread 1's visible A may also
    // give it, then stores B. Its next load may not return A: its own A and
    // thread 1's are both older than its B.
    fresh();
    core(0, OpStore, ValueA, '0, 10);
    core(1, OpStore, ValueA, '0, 11);
    core(1, OpFence, '0, '0, 12);
    core(0, OpLoad, '0, ValueA, 20);
    core(0, OpStore, ValueB, '0, 30);
    core(0, OpLoad, '0, ValueA, 40);
    expect_errors("own_store_order", 1'b1);

    // Thread 0 stores A and then loads thread 1's visible B, so its A left
    // the store buffer first and B is newer. Thread 2 may not read A later.
    fresh();
    core(0, OpStore, ValueA, '0, 10);
    core(1, OpStore, ValueB, '0, 11);
    core(1, OpFence, '0, '0, 12);
    core(0, OpLoad, '0, ValueB, 20);
    core(2, OpLoad, '0, ValueA, 30);
    expect_errors("own_store_drained", 1'b1);

    // The same, with thread 2 reading B.
    fresh();
    core(0, OpStore, ValueA, '0, 10);
    core(1, OpStore, ValueB, '0, 11);
    core(1, OpFence, '0, '0, 12);
    core(0, OpLoad, '0, ValueB, 20);
    core(2, OpLoad, '0, ValueB, 30);
    expect_errors("own_store_drained_newer", 1'b0);

    // Thread 1 stores A, B, A. A read of A may have either A, but both are
    // at or after the first, which was therefore visible. A later read of
    // the initial value is stale.
    fresh();
    core(1, OpStore, ValueA, '0, 10);
    core(1, OpStore, ValueB, '0, 11);
    core(1, OpStore, ValueA, '0, 12);
    core(0, OpLoad, '0, ValueA, 20);
    core(2, OpLoad, '0, initial_word(Word), 30);
    expect_errors("ambiguous_lower_bound", 1'b1);

    // The same, with the later read of the last A.
    fresh();
    core(1, OpStore, ValueA, '0, 10);
    core(1, OpStore, ValueB, '0, 11);
    core(1, OpStore, ValueA, '0, 12);
    core(0, OpLoad, '0, ValueA, 20);
    core(2, OpLoad, '0, ValueA, 30);
    expect_errors("ambiguous_then_same", 1'b0);

    // Thread 1 stores A twice over the word and thread 2 B on the low half.
    // A read of A high and B low puts thread 1's first A before B, whichever
    // A it had. A read of the initial high half with B low then has no point.
    fresh();
    core(1, OpStore, ValueA, '0, 10);
    core(1, OpStore, ValueA, '0, 11);
    core(2, OpStore, ValueB, '0, 12, 8'h0f);
    core(0, OpLoad, '0, {ValueA[63:32], ValueB[31:0]}, 20);
    core(5, OpLoad, '0, {initial_word(Word) [63:32], ValueB[31:0]}, 21);
    expect_errors("ambiguous_point", 1'b1);

    // A fill carries poison, the peer writes the whole word, and a clean fill
    // brings the peer's value, which a load returns.
    fresh();
    beat(LinkL2Dat, Garbage, 1'b1, 10);
    peer_write(ValueC, '1, ValueC, 20);
    beat(LinkL2Dat, ValueC, 1'b0, 30);
    core(0, OpLoad, '0, ValueC, 40);
    expect_errors("poison_then_peer_write", 1'b0);

    // The same, with the load completing with the error flag.
    fresh();
    beat(LinkL2Dat, Garbage, 1'b1, 10);
    peer_write(ValueC, '1, ValueC, 20);
    beat(LinkL2Dat, ValueC, 1'b0, 30);
    core(0, OpLoad, '0, '0, 40, '1, 1'b1);
    expect_errors("poison_after_peer_write", 1'b1);

    // The peer writes half the word, so the next fill still carries poison
    // and a load completes with the error flag.
    fresh();
    beat(LinkL2Dat, Garbage, 1'b1, 10);
    peer_write(ValueC, 8'h0f, {Garbage[63:32], ValueC[31:0]}, 20);
    beat(LinkL2Dat, Garbage, 1'b1, 30);
    core(0, OpLoad, '0, '0, 40, '1, 1'b1);
    expect_errors("poison_after_peer_half", 1'b0);

    // Write-back data carries poison for a word that no poison reached.
    fresh();
    beat(LinkL2Dat, initial_word(Word), 1'b0, 10);
    beat(LinkL1Dat, Garbage, 1'b1, 20);
    expect_errors("poison_from_nowhere", 1'b1);

    // Thread 0 holds a reservation on Word when its LR of another line
    // reads a double-bit error. That LR sets no reservation and keeps the
    // one on Word, so the SC to Word may succeed.
    fresh();
    core(0, OpLr, '0, initial_word(Word), 10);
    beat(LinkL2Dat, Garbage, 1'b1, 20, OtherWord);
    core(0, OpLr, '0, '0, 30, '1, 1'b1, OtherWord);
    core(0, OpSc, ValueA, '0, 40);
    expect_errors("lr_error_keeps_reservation", 1'b0);

    // An LR of the other line that completes takes the reservation there,
    // so the same SC may not succeed.
    fresh();
    core(0, OpLr, '0, initial_word(Word), 10);
    core(0, OpLr, '0, initial_word(OtherWord), 30, '1, 1'b0, OtherWord);
    core(0, OpSc, ValueA, '0, 40);
    expect_errors("lr_moves_reservation", 1'b1);

    // An LR of the reserved line itself that reads a double-bit error keeps
    // the reservation too, so an SC to a clean word of the line succeeds and
    // may not fail.
    fresh();
    core(0, OpLr, '0, initial_word(Word), 10);
    beat(LinkL2Dat, Garbage, 1'b1, 20);
    core(0, OpLr, '0, '0, 30, '1, 1'b1);
    core(0, OpSc, ValueA, '0, 40, '1, 1'b0, Word + 8);
    expect_errors("lr_error_own_line_keeps_reservation", 1'b0);

    fresh();
    core(0, OpLr, '0, initial_word(Word), 10);
    beat(LinkL2Dat, Garbage, 1'b1, 20);
    core(0, OpLr, '0, '0, 30, '1, 1'b1);
    core(0, OpSc, ValueA, 64'd1, 40, '1, 1'b0, Word + 8);
    expect_errors("lr_error_own_line_sc_fails", 1'b1);

    // A reset restarts the word's history. A partial store of thread 3 then
    // waits in its buffer while the line is filled, written back and filled
    // again with the value the reset left, whose byte 4 the store repeats.
    // The three reads take every byte from that value, none from the store.
    fresh();
    beat(LinkL2Dat, initial_word(Word), 1'b0, 10);
    model.reset(100, 1'b1);
    model.reset(105, 1'b0);
    core(3, OpStore, initial_word(Word) ^ 64'hffff_0000_ff00_00ff, '0, 150, 8'hd9);
    beat(LinkL2Dat, initial_word(Word), 1'b0, 190);
    beat(LinkL1Dat, initial_word(Word), 1'b0, 250);
    beat(LinkL2Dat, initial_word(Word), 1'b0, 320);
    expect_errors("reset_base_behind_buffered_store", 1'b0);

    // Once a FENCE shows the store visible, a load of the old value is stale.
    fresh();
    beat(LinkL2Dat, initial_word(Word), 1'b0, 10);
    model.reset(100, 1'b1);
    model.reset(105, 1'b0);
    core(3, OpStore, initial_word(Word) ^ 64'hffff_0000_ff00_00ff, '0, 150, 8'hd9);
    beat(LinkL2Dat, initial_word(Word), 1'b0, 190);
    beat(LinkL1Dat, initial_word(Word), 1'b0, 250);
    core(3, OpFence, '0, '0, 300);
    core(0, OpLoad, '0, initial_word(Word), 350);
    expect_errors("reset_base_after_visible_store", 1'b1);

    // A run that stores and never reads checks nothing, and fails.
    fresh();
    core(0, OpStore, ValueA, '0, 10);
    core(0, OpFence, '0, '0, 11);
    begin
      final_state memory = new();
      memory.final_value = ValueA;
      model.end_of_test(memory, 100);
    end
    expect_errors("no_read_checked", 1'b1);

    // A run with no memory access at all has nothing to check.
    fresh();
    begin
      final_state memory = new();
      memory.final_value = initial_word(Word);
      model.end_of_test(memory, 100);
    end
    expect_errors("no_memory_access", 1'b0);

    // A 32-bit AMO returns its old value sign-extended from bit 31, whatever
    // sign_extend says.
    for (int sign_extend = 0; sign_extend < 2; sign_extend++) begin
      fresh();
      core(0, OpStore, 64'h1234_5678_fe50_9c5b, '0, 10);
      amo_word(0, 0, AmoSwap, 32'h0000_0001, 64'h0000_0000_fe50_9c5b, sign_extend, 20);
      expect_errors($sformatf("amo_word_zero_extended_%0d", sign_extend), 1'b1);

      fresh();
      core(0, OpStore, 64'h1234_5678_fe50_9c5b, '0, 10);
      amo_word(0, 0, AmoSwap, 32'h0000_0001, 64'hffff_ffff_fe50_9c5b, sign_extend, 20);
      core(0, OpLoad, '0, 64'h1234_5678_0000_0001, 30);
      expect_errors($sformatf("amo_word_sign_extended_%0d", sign_extend), 1'b0);

      fresh();
      core(0, OpStore, 64'h1234_5678_fe50_9c5b, '0, 10);
      amo_word(0, 1, AmoAdd, 32'h0000_0001, 64'hffff_ffff_1234_5678, sign_extend, 20);
      expect_errors($sformatf("amo_word_high_clear_sign_filled_%0d", sign_extend), 1'b1);

      fresh();
      core(0, OpStore, 64'h1234_5678_fe50_9c5b, '0, 10);
      amo_word(0, 1, AmoAdd, 32'h0000_0001, 64'h0000_0000_1234_5678, sign_extend, 20);
      core(0, OpLoad, '0, 64'h1234_5679_fe50_9c5b, 30);
      expect_errors($sformatf("amo_word_high_clear_%0d", sign_extend), 1'b0);
    end

    // An AMO applied twice shows as a value that no order of the writes
    // gives.
    fresh();
    core(0, OpStore, 64'h10, '0, 10);
    core(0, OpAmo, 64'h1, 64'h10, 20);
    core(1, OpLoad, '0, 64'h12, 40);
    expect_errors("amo_applied_twice", 1'b1);

    // The LR of a line of the same set taken just before the SC moves the
    // reservation too.
    fresh();
    core(0, OpLr, '0, initial_word(Word), 10);
    core(0, OpLr, '0, initial_word(Word + 48'h1000), 20, '1, 1'b0, Word + 48'h1000);
    core(0, OpSc, ValueA, '0, 21);
    expect_errors("lr_same_set_moves_reservation", 1'b1);
    // A WriteBack gives the line up: a WriteClean of it before the home
    // grants it again writes back a line this cache no longer holds.
    fresh();
    request(ReqWriteBack, 10);
    request(ReqWriteClean, 30);
    expect_errors("write_back_after_write_back", 1'b1);
    fresh();
    request(ReqWriteClean, 10);
    request(ReqWriteClean, 14);
    request(ReqWriteBack, 20);
    beat(LinkL2Dat, initial_word(Word), 1'b0, 60);
    request(ReqWriteBack, 90);
    expect_errors("write_back_after_new_grant", 1'b0);

    if (mismatches == 0) $display("tb_ref_checker: every case as expected");
    $finish;
  end
endmodule
