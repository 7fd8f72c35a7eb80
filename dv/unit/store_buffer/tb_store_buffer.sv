// Unit testbench of the store buffer: directed cases, then random traffic against a queue model.
module tb_store_buffer;
  import mkl1_pkg::*;

  parameter int unsigned NumThreads = 8;
  parameter int unsigned SbDepth = 8;
  parameter int unsigned NumSets = 64;

  localparam int unsigned NumWays = 8;
  localparam int unsigned PoolLines = 6;
  localparam int unsigned PoolWords = 4;
  localparam int unsigned ForceAfter = 16;  // forced offer after this many waiting cycles
  localparam int unsigned BackoffCycles = 7;  // quiet cycles after a failed lookup
  localparam int unsigned WatchdogCycles = 400000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  thread_id_t fwd_thread;
  line_addr_t fwd_line;
  word_idx_t fwd_word;
  sb_fwd_t fwd;
  logic write_valid;
  sb_write_t write;
  logic own_set_valid;
  line_ref_t own_set;
  logic own_clear_valid;
  line_ref_t own_clear;
  logic drain_valid;
  sb_drain_t drain;
  logic drain_ready;
  logic done_valid;
  thread_id_t done_thread;
  sb_idx_t done_entry;
  logic abort_valid;
  thread_id_t abort_thread;
  sb_idx_t abort_entry;
  logic own_valid;
  sb_own_t own;
  logic own_ready;
  logic result_valid;
  sb_own_t result;
  logic result_requested;
  mq_count_t [MaxThreads-1:0] mq_free;
  thread_mask_t urgent;
  thread_mask_t full;
  thread_mask_t empty;
  thread_mask_t freed;

  mkl1_store_buffer #(
      .NumThreads(NumThreads),
      .NumSets(NumSets),
      .NumWays(NumWays),
      .SbDepth(SbDepth)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .sb_fwd_thread_i(fwd_thread),
      .sb_fwd_line_i(fwd_line),
      .sb_fwd_word_i(fwd_word),
      .sb_fwd_o(fwd),
      .sb_write_valid_i(write_valid),
      .sb_write_i(write),
      .sb_own_set_valid_i(own_set_valid),
      .sb_own_set_i(own_set),
      .sb_own_clear_valid_i(own_clear_valid),
      .sb_own_clear_i(own_clear),
      .sb_drain_valid_o(drain_valid),
      .sb_drain_o(drain),
      .sb_drain_ready_i(drain_ready),
      .sb_drain_done_valid_i(done_valid),
      .sb_drain_done_thread_i(done_thread),
      .sb_drain_done_entry_i(done_entry),
      .sb_drain_abort_valid_i(abort_valid),
      .sb_drain_abort_thread_i(abort_thread),
      .sb_drain_abort_entry_i(abort_entry),
      .sb_own_valid_o(own_valid),
      .sb_own_o(own),
      .sb_own_ready_i(own_ready),
      .sb_own_result_valid_i(result_valid),
      .sb_own_result_i(result),
      .sb_own_result_requested_i(result_requested),
      .mq_free_i(mq_free),
      .drain_urgent_i(urgent),
      .sb_full_o(full),
      .sb_empty_o(empty),
      .sb_freed_o(freed)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // BOOKKEEPING
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
  end

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  task automatic idle_inputs();
    fwd_thread = '0;
    fwd_line = '0;
    fwd_word = '0;
    write_valid = 1'b0;
    write = '0;
    own_set_valid = 1'b0;
    own_set = '0;
    own_clear_valid = 1'b0;
    own_clear = '0;
    drain_ready = 1'b0;
    done_valid = 1'b0;
    done_thread = '0;
    done_entry = '0;
    abort_valid = 1'b0;
    abort_thread = '0;
    abort_entry = '0;
    own_ready = 1'b0;
    result_valid = 1'b0;
    result = '0;
    result_requested = 1'b0;
    mq_free = {MaxThreads{mq_count_t'(MaxMqDepth)}};
    urgent = '0;
  endtask

  // One clock; inputs change one time unit after the edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    #1;
  endtask

  function automatic set_idx_t set_of(line_addr_t line);
    return set_idx_t'(line) & set_idx_t'(NumSets - 1);
  endfunction

  function automatic sb_write_t make_write(int thread, line_addr_t line, int word, word_t data,
                                           byte_mask_t mask, bit owned, int way, bit requested);
    sb_write_t w;
    w.thread = thread_id_t'(thread);
    w.line = line;
    w.word = word_idx_t'(word);
    w.data = data;
    w.mask = mask;
    w.owned = owned;
    w.way = way_idx_t'(way);
    w.own_requested = requested;
    return w;
  endfunction

  function automatic line_ref_t make_ref(line_addr_t line, int way);
    line_ref_t r;
    r.line = line;
    r.set  = set_of(line);
    r.way  = way_idx_t'(way);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  localparam line_addr_t LineA = 42'h123_4567_8901;
  localparam line_addr_t LineB = 42'h0ab_cdef_0042;

  task automatic directed_coalesce_forward();
    do_reset();
    expect_eq("empty after reset", 64'(empty), 64'((1 << NumThreads) - 1));
    // Two stores of thread 1 to one word, unowned, overlapping in byte 2 and 3
    write_valid = 1'b1;
    write = make_write(1, LineA, 3, 64'h0000_0000_4433_2211, 8'h0f, 0, 0, 0);
    step();
    write = make_write(1, LineA, 3, 64'h0000_9988_7766_0000, 8'h3c, 0, 0, 0);
    step();
    write_valid = 1'b0;
    fwd_thread = thread_id_t'(1);
    fwd_line = LineA;
    fwd_word = word_idx_t'(3);
    #1;
    expect_eq("coalesced mask", 64'(fwd.mask), 64'h3f);
    expect_eq("coalesced data", 64'(fwd.data & 64'h0000_ffff_ffff_ffff), 64'h0000_9988_7766_2211);
    expect_eq("coalesce hit", 64'(fwd.coalesce_hit), 1);
    expect_eq("draining hit", 64'(fwd.draining_hit), 0);
    // Other threads and other words see nothing
    fwd_thread = thread_id_t'(0);
    #1;
    expect_eq("other thread mask", 64'(fwd.mask), 0);
    fwd_thread = thread_id_t'(1);
    fwd_word   = word_idx_t'(2);
    #1;
    expect_eq("other word mask", 64'(fwd.mask), 0);
    expect_eq("one entry, not empty", 64'(empty[1]), 0);
    expect_eq("unowned entry offered for lookup", 64'(own_valid), 1);
    expect_eq("lookup thread", 64'(own.thread), 1);
    expect_eq("lookup line", 64'(own.line), 64'(LineA));
    expect_eq("unowned entry not drained", 64'(drain_valid), 0);
  endtask

  task automatic directed_drain_order();
    sb_idx_t first_entry;
    do_reset();
    // Thread 5 writes three owned words
    write_valid = 1'b1;
    write = make_write(5, LineB, 0, 64'h1111, 8'h03, 1, 6, 0);
    step();
    write = make_write(5, LineB, 7, 64'h2222_0000_0000, 8'h30, 1, 6, 0);
    step();
    write = make_write(5, LineA, 1, 64'h3333, 8'hff, 1, 2, 0);
    step();
    write_valid = 1'b0;
    // The head is copied for the offer only in a cycle without a store of its thread
    expect_eq("no offer copied while the thread stores", 64'(drain_valid), 0);
    step();
    expect_eq("offer valid", 64'(drain_valid), 1);
    expect_eq("first offer word", 64'(drain.word), 0);
    expect_eq("first offer mask", 64'(drain.mask), 64'h03);
    expect_eq("first offer way", 64'(drain.way), 6);
    expect_eq("first offer not forced", 64'(drain.forced), 0);
    // Accept and hold the drain open: the next entry waits its turn
    drain_ready = 1'b1;
    first_entry = drain.entry;
    step();
    drain_ready = 1'b0;
    expect_eq("nothing offered while the head drains", 64'(drain_valid), 0);
    fwd_thread = thread_id_t'(5);
    fwd_line   = LineB;
    fwd_word   = word_idx_t'(0);
    #1;
    expect_eq("draining entry still forwards", 64'(fwd.mask), 64'h03);
    expect_eq("draining hit", 64'(fwd.draining_hit), 1);
    expect_eq("no coalesce into a draining entry", 64'(fwd.coalesce_hit), 0);
    // A store to the draining word gets an entry of its own
    write_valid = 1'b1;
    write = make_write(5, LineB, 0, 64'hab00, 8'h02, 1, 6, 0);
    step();
    write_valid = 1'b0;
    #1;
    expect_eq("newest byte wins", 64'(fwd.data & 64'hffff), 64'hab11);
    expect_eq("coalesce now hits the new entry", 64'(fwd.coalesce_hit), 1);
    done_valid  = 1'b1;
    done_thread = thread_id_t'(5);
    done_entry  = first_entry;
    step();
    done_valid = 1'b0;
    expect_eq("freed pulse", 64'(freed), 64'(1 << 5));
    expect_eq("new head copied for the next cycle", 64'(drain_valid), 0);
    step();
    expect_eq("second offer word", 64'(drain.word), 7);
    expect_eq("second offer data", 64'(drain.data & 64'hffff_0000_0000), 64'h2222_0000_0000);
    drain_ready = 1'b1;
    done_entry  = drain.entry;
    step();
    drain_ready = 1'b0;
    expect_eq("freed is a pulse", 64'(freed), 0);
    done_valid = 1'b1;
    step();
    done_valid = 1'b0;
    step();
    expect_eq("third offer line", 64'(drain.line), 64'(LineA));
    expect_eq("third offer way", 64'(drain.way), 2);
    // A store to that word in the cycle after the accept must not merge into
    // the leaving entry. The pipeline never takes a drain of a word in the
    // cycle that a store of its thread writes it.
    drain_ready = 1'b1;
    done_entry  = drain.entry;
    step();
    drain_ready = 1'b0;
    write_valid = 1'b1;
    write = make_write(5, LineA, 1, 64'h7700, 8'h02, 1, 2, 0);
    step();
    write_valid = 1'b0;
    fwd_line = LineA;
    fwd_word = word_idx_t'(1);
    #1;
    expect_eq("same-cycle store forwards", 64'(fwd.data & 64'hffff), 64'h7733);
    expect_eq("same-cycle store has its own entry", 64'(fwd.coalesce_hit && fwd.draining_hit), 1);
    done_valid = 1'b1;
    step();
    done_valid = 1'b0;
    step();
    expect_eq("fourth offer is the LineB store", 64'(drain.line), 64'(LineB));
    expect_eq("fourth offer mask", 64'(drain.mask), 64'h02);
  endtask

  task automatic directed_ownership();
    sb_idx_t lookup_entry;
    do_reset();
    write_valid = 1'b1;
    write = make_write(3, LineA, 2, 64'h55, 8'h01, 1, 4, 0);
    step();
    write_valid = 1'b0;
    // The offer is picked a cycle ahead
    expect_eq("not offered in the first cycle", 64'(drain_valid), 0);
    step();
    expect_eq("owned entry offered", 64'(drain_valid), 1);
    // Another line in the same set but another way does not touch it
    own_clear_valid = 1'b1;
    own_clear = make_ref(LineA, 5);
    step();
    expect_eq("other way leaves the mark", 64'(drain_valid), 1);
    own_clear = make_ref(LineA, 4);
    step();
    own_clear_valid = 1'b0;
    expect_eq("cleared entry not offered", 64'(drain_valid), 0);
    expect_eq("cleared entry asks for ownership", 64'(own_valid), 1);
    // Lookup fails without a miss: backoff, then offered again
    own_ready = 1'b1;
    lookup_entry = own.entry;
    step();
    own_ready = 1'b0;
    expect_eq("pending lookup not offered again", 64'(own_valid), 0);
    result_valid = 1'b1;
    result.thread = thread_id_t'(3);
    result.entry = lookup_entry;
    result.line = LineA;
    result_requested = 1'b0;
    step();
    result_valid = 1'b0;
    for (int i = 0; i < int'(BackoffCycles); i++) begin
      expect_eq($sformatf("backoff cycle %0d", i), 64'(own_valid), 0);
      step();
    end
    expect_eq("offered again after backoff", 64'(own_valid), 1);
    // A lookup that fails for a full miss queue waits for room
    mq_free[3] = mq_count_t'(MqMinFreeEntries - 1);
    own_ready = 1'b1;
    step();
    own_ready = 1'b0;
    result_valid = 1'b1;
    result_requested = 1'b0;
    step();
    result_valid = 1'b0;
    repeat (3 * BackoffCycles) begin
      expect_eq("no lookup while the miss queue is full", 64'(own_valid), 0);
      step();
    end
    mq_free[3] = mq_count_t'(MqMinFreeEntries);
    step();
    expect_eq("offered again once the miss queue has room", 64'(own_valid), 1);
    // Lookup sends a miss: no further offers until ownership comes
    own_ready = 1'b1;
    step();
    own_ready = 1'b0;
    result_valid = 1'b1;
    result_requested = 1'b1;
    step();
    result_valid = 1'b0;
    repeat (12) begin
      expect_eq("requested entry quiet", 64'(own_valid || drain_valid), 0);
      step();
    end
    own_set_valid = 1'b1;
    own_set = make_ref(LineA, 1);
    step();
    own_set_valid = 1'b0;
    step();
    expect_eq("owned again", 64'(drain_valid), 1);
    expect_eq("new way", 64'(drain.way), 1);
    // The drain is accepted, then the line is lost and the drain aborted
    drain_ready = 1'b1;
    step();
    drain_ready = 1'b0;
    own_clear_valid = 1'b1;
    own_clear = make_ref(LineA, 1);
    step();
    own_clear_valid = 1'b0;
    abort_valid = 1'b1;
    abort_thread = thread_id_t'(3);
    abort_entry = drain.entry;
    step();
    abort_valid = 1'b0;
    expect_eq("aborted entry not offered", 64'(drain_valid), 0);
    expect_eq("aborted entry asks for ownership", 64'(own_valid), 1);
    expect_eq("still holds the store", 64'(empty[3]), 0);
  endtask

  task automatic directed_forced_and_full();
    do_reset();
    write_valid = 1'b1;
    write = make_write(6, LineB, 4, 64'h1, 8'h01, 1, 0, 0);
    step();
    write_valid = 1'b0;
    for (int i = 0; i < int'(ForceAfter); i++) begin
      expect_eq($sformatf("not forced after %0d cycles", i), 64'(drain.forced), 0);
      step();
    end
    expect_eq("forced after waiting", 64'(drain.forced), 1);
    drain_ready = 1'b1;
    done_entry  = drain.entry;
    step();
    drain_ready = 1'b0;
    done_valid  = 1'b1;
    done_thread = thread_id_t'(6);
    step();
    done_valid = 1'b0;
    // Urgent thread: forced at once
    write_valid = 1'b1;
    write = make_write(6, LineB, 5, 64'h1, 8'h01, 1, 0, 0);
    step();
    write_valid = 1'b0;
    expect_eq("fresh entry not forced", 64'(drain.forced), 0);
    urgent = thread_mask_t'(1 << 6);
    #1;
    expect_eq("urgent thread forced", 64'(drain.forced), 1);
    urgent = '0;
    // Fill thread 0 with distinct unowned words
    for (int i = 0; i < int'(SbDepth); i++) begin
      expect_eq("not full yet", 64'(full[0]), 0);
      write_valid = 1'b1;
      write = make_write(0, LineA + line_addr_t'(unsigned'(i) / 2), i % 2, 64'(i), 8'h80, 0, 0, 1);
      step();
    end
    write_valid = 1'b0;
    expect_eq("full", 64'(full[0]), 1);
    expect_eq("only thread 0 full", 64'(full), 1);
    // Coalescing into a full buffer is still allowed
    write_valid = 1'b1;
    write = make_write(0, LineA, 0, 64'h0100, 8'h02, 0, 0, 1);
    step();
    write_valid = 1'b0;
    expect_eq("still full", 64'(full[0]), 1);
    // Ownership of LineA makes its two entries drainable, the forced flag
    // follows the full level.
    own_set_valid = 1'b1;
    own_set = make_ref(LineA, 3);
    step();
    own_set_valid = 1'b0;
    repeat (2) step();
    expect_eq("full thread forced", 64'(drain.forced), 1);
    expect_eq("drain thread", 64'(drain.thread), 0);
    expect_eq("coalesced drain mask", 64'(drain.mask), 64'h82);
    drain_ready = 1'b1;
    done_entry  = drain.entry;
    done_thread = '0;
    step();
    drain_ready = 1'b0;
    done_valid  = 1'b1;
    step();
    done_valid = 1'b0;
    expect_eq("not full after a free", 64'(full[0]), 0);
    expect_eq("freed", 64'(freed), 1);
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM TRAFFIC AND ITS MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    line_addr_t line;
    word_idx_t word;
    logic [7:0] data[WordBytes];
    bit [WordBytes-1:0] mask;
    bit owned;
    way_idx_t way;
    bit requested;
    bit pending;
    bit draining;
    bit fresh;  // allocated in the cycle being modelled
    sb_idx_t lookup_entry;  // entry number the lookup was offered with
  } model_entry_t;

  model_entry_t model[NumThreads][$];
  int unsigned model_wait[NumThreads];
  int unsigned model_backoff[NumThreads];
  int unsigned model_drain_pick;  // thread whose head is offered in this cycle
  bit model_drain_copy;  // its head was copied unchanged in the cycle before
  int unsigned model_own_rr;
  bit [NumThreads-1:0] model_full;
  bit [NumThreads-1:0] model_freed;

  // Ownership of the pool lines as the pipeline would see it
  line_addr_t pool[PoolLines];
  bit world_owned[PoolLines];
  int world_way[PoolLines];
  int fill_at[PoolLines];  // cycle of a scheduled fill, or -1

  // Drains and lookups in flight
  typedef struct {
    bit busy;
    sb_idx_t entry;
    line_addr_t line;
    word_idx_t word;
    logic [7:0] data[WordBytes];
    bit [WordBytes-1:0] mask;
    int way;
    int finish_at;
    bit lost;
  } flight_t;
  flight_t flight[NumThreads];

  typedef struct {
    int thread;
    sb_idx_t entry;
    line_addr_t line;
    int at;
  } lookup_t;
  lookup_t lookups[$];

  // Memory images per thread: program order against drains
  logic [7:0] program_image[NumThreads][PoolLines*PoolWords*WordBytes];
  logic [7:0] drained_image[NumThreads][PoolLines*PoolWords*WordBytes];

  int unsigned stat_coalesce = 0;
  int unsigned stat_drains = 0;
  int unsigned stat_aborts = 0;
  int unsigned stat_forced = 0;
  int unsigned stat_lookups = 0;
  int unsigned stat_full_cycles = 0;

  function automatic int pool_index(line_addr_t line);
    for (int k = 0; k < int'(PoolLines); k++) begin
      if (pool[k] == line) return k;
    end
    return -1;
  endfunction

  function automatic int image_index(line_addr_t line, word_idx_t word, int byte_index);
    return (pool_index(line) * PoolWords + int'(word)) * WordBytes + byte_index;
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < int'(NumThreads); t++) begin
      model[t].delete();
      model_wait[t] = 0;
      model_backoff[t] = 0;
      flight[t].busy = 0;
      for (int i = 0; i < int'(PoolLines * PoolWords * WordBytes); i++) begin
        program_image[t][i] = 8'h00;
        drained_image[t][i] = 8'h00;
      end
    end
    model_drain_pick = 0;
    model_drain_copy = 0;
    model_own_rr = 0;
    model_full = '0;
    model_freed = '0;
    lookups.delete();
    for (int k = 0; k < int'(PoolLines); k++) begin
      world_owned[k] = 0;
      world_way[k] = 0;
      fill_at[k] = -1;
    end
  endfunction

  function automatic bit drainable(int t);
    return model[t].size() > 0 && model[t][0].owned && !model[t][0].draining;
  endfunction

  function automatic bit forced_of(int t);
    return urgent[t] || model_full[t] || model_wait[t] >= ForceAfter;
  endfunction

  function automatic int rr_choice(bit [NumThreads-1:0] request, int pointer);
    for (int k = 0; k < int'(NumThreads); k++) begin
      int t;
      t = (pointer + k) % NumThreads;
      if (request[t]) return t;
    end
    return -1;
  endfunction

  function automatic bit lookup_candidate(int t, int i);
    return !model[t][i].owned && !model[t][i].requested && !model[t][i].pending
        && !model[t][i].draining;
  endfunction

  function automatic int oldest_candidate(int t);
    for (int i = 0; i < model[t].size(); i++) begin
      if (lookup_candidate(t, i)) return i;
    end
    return -1;
  endfunction

  // The youngest entry of the thread that a store to the word may join
  function automatic int coalesce_target(int t, line_addr_t line, word_idx_t word,
                                         bit head_leaving);
    for (int i = model[t].size() - 1; i >= 0; i--) begin
      if (model[t][i].line == line && model[t][i].word == word && !model[t][i].draining
          && !(head_leaving && i == 0)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit way_taken(int k, int way);
    for (int j = 0; j < int'(PoolLines); j++) begin
      if (j != k && world_owned[j] && set_of(
              pool[j]
          ) == set_of(
              pool[k]
          ) && world_way[j] == way) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int free_way(int k);
    int way;
    do way = $urandom_range(NumWays - 1); while (way_taken(k, way));
    return way;
  endfunction

  // Check the forwarding answer against the model
  function automatic void check_forward();
    logic [7:0] want_data[WordBytes];
    bit [WordBytes-1:0] want_mask;
    bit want_coalesce;
    bit want_draining;
    int t;
    t = int'(fwd_thread);
    want_mask = '0;
    want_coalesce = 0;
    want_draining = 0;
    for (int b = 0; b < int'(WordBytes); b++) want_data[b] = 8'h00;
    for (int i = 0; i < model[t].size(); i++) begin
      if (model[t][i].line == fwd_line && model[t][i].word == fwd_word) begin
        if (model[t][i].draining) want_draining = 1;
        else want_coalesce = 1;
        for (int b = 0; b < int'(WordBytes); b++) begin
          if (model[t][i].mask[b]) begin
            want_mask[b] = 1;
            want_data[b] = model[t][i].data[b];
          end
        end
      end
    end
    expect_eq("forward mask", 64'(fwd.mask), 64'(want_mask));
    for (int b = 0; b < int'(WordBytes); b++) begin
      if (want_mask[b])
        expect_eq($sformatf("forward byte %0d", b), 64'(fwd.data[8*b+:8]), 64'(want_data[b]));
    end
    expect_eq("coalesce hit", 64'(fwd.coalesce_hit), 64'(want_coalesce));
    expect_eq("draining hit", 64'(fwd.draining_hit), 64'(want_draining));
  endfunction

  // Check both offers against the model; returns the thread of each or -1
  function automatic void check_offers(output int drain_t, output int own_t, output int own_i);
    bit [NumThreads-1:0] eligible;
    bit [NumThreads-1:0] forced_set;
    bit [NumThreads-1:0] lookup_set;
    for (int t = 0; t < int'(NumThreads); t++) begin
      eligible[t]   = drainable(t);
      forced_set[t] = eligible[t] && forced_of(t);
      lookup_set[t] = model_backoff[t] == 0 && oldest_candidate(t) >= 0;
    end
    // The offered thread was picked in the cycle before, and is offered only
    // if its head can still drain.
    drain_t = (model_drain_copy && eligible[model_drain_pick]) ? int'(model_drain_pick) : -1;
    expect_eq("drain offer valid", 64'(drain_valid), 64'(drain_t >= 0));
    if (drain_t >= 0 && drain_valid) begin
      model_entry_t head;
      head = model[drain_t][0];
      expect_eq("drain thread", 64'(drain.thread), 64'(drain_t));
      expect_eq("drain line", 64'(drain.line), 64'(head.line));
      expect_eq("drain word", 64'(drain.word), 64'(head.word));
      expect_eq("drain way", 64'(drain.way), 64'(head.way));
      expect_eq("drain mask", 64'(drain.mask), 64'(head.mask));
      for (int b = 0; b < int'(WordBytes); b++) begin
        if (head.mask[b]) expect_eq("drain data", 64'(drain.data[8*b+:8]), 64'(head.data[b]));
      end
      if (drain.forced !== forced_of(drain_t)) begin
        $display("forced detail: thread %0d urgent %b full %b wait %0d dut wait %0d", drain_t,
                 urgent[drain_t], model_full[drain_t], model_wait[drain_t], dut.wait_q[drain_t]);
      end
      expect_eq("drain forced", 64'(drain.forced), 64'(forced_of(drain_t)));
    end
    own_t = rr_choice(lookup_set, model_own_rr);
    own_i = (own_t >= 0) ? oldest_candidate(own_t) : -1;
    expect_eq("lookup offer valid", 64'(own_valid), 64'(own_t >= 0));
    if (own_t >= 0 && own_valid) begin
      expect_eq("lookup thread", 64'(own.thread), 64'(own_t));
      expect_eq("lookup line", 64'(own.line), 64'(model[own_t][own_i].line));
    end
  endfunction

  // One random cycle: decide the inputs, check, then advance the model
  task automatic random_cycle(bit quiesce, int store_percent);
    int drain_t;
    int own_t;
    int own_i;
    bit drain_accept;
    bit own_accept;
    bit ownership_busy;
    bit write_line_busy[PoolLines];
    int write_t;
    int write_k;
    int target;
    int result_k;
    lookup_t finished;
    bit have_result;

    idle_inputs();
    for (int k = 0; k < int'(PoolLines); k++) write_line_busy[k] = 0;

    // Registered levels
    for (int t = 0; t < int'(NumThreads); t++) begin
      expect_eq($sformatf("empty %0d", t), 64'(empty[t]), 64'(model[t].size() == 0));
      expect_eq($sformatf("full %0d", t), 64'(full[t]), 64'(model_full[t]));
      expect_eq($sformatf("freed %0d", t), 64'(freed[t]), 64'(model_freed[t]));
      if (model_full[t]) stat_full_cycles++;
    end

    // Urgency comes and goes
    for (int t = 0; t < int'(NumThreads); t++) urgent[t] = ($urandom_range(99) < 10);
    #1;

    check_offers(drain_t, own_t, own_i);
    drain_accept = drain_valid && ($urandom_range(99) < (quiesce ? 80 : 45));
    own_accept = own_valid && ($urandom_range(99) < 60);
    drain_ready = drain_accept;
    own_ready = own_accept;

    // Lookup results, two cycles after acceptance
    have_result = 0;
    if (lookups.size() > 0 && lookups[0].at <= int'(cycle)) begin
      finished = lookups.pop_front();
      have_result = 1;
    end

    // Ownership event: a lookup that finds the line owned, a scheduled
    // fill, or a line taken away. At most one a cycle.
    ownership_busy = 0;
    if (have_result) begin
      result_valid = 1'b1;
      result.thread = thread_id_t'(finished.thread);
      result.entry = finished.entry;
      result.line = finished.line;
      result_k = pool_index(finished.line);
      write_line_busy[result_k] = 1;
      if (world_owned[result_k]) begin
        own_set_valid = 1'b1;
        own_set = make_ref(finished.line, world_way[result_k]);
        ownership_busy = 1;
      end else if ($urandom_range(99) < 60) begin
        result_requested = 1'b1;
        if (fill_at[result_k] < 0) fill_at[result_k] = int'(cycle) + $urandom_range(30, 4);
      end
    end
    if (!ownership_busy) begin
      for (int k = 0; k < int'(PoolLines); k++) begin
        if (fill_at[k] >= 0 && fill_at[k] <= int'(cycle) && world_owned[k]) begin
          fill_at[k] = -1;
        end
        if (!ownership_busy && fill_at[k] >= 0 && fill_at[k] <= int'(cycle)) begin
          world_owned[k] = 1;
          world_way[k] = free_way(k);
          fill_at[k] = -1;
          own_set_valid = 1'b1;
          own_set = make_ref(pool[k], world_way[k]);
          ownership_busy = 1;
          write_line_busy[k] = 1;
        end
      end
    end
    if (!ownership_busy && !quiesce && $urandom_range(99) < 6) begin
      int k;
      k = $urandom_range(PoolLines - 1);
      if (world_owned[k]) begin
        world_owned[k] = 0;
        own_clear_valid = 1'b1;
        own_clear = make_ref(pool[k], world_way[k]);
        ownership_busy = 1;
        write_line_busy[k] = 1;
      end
    end
    if (!ownership_busy && quiesce) begin
      // Bring ownership to every line still waiting
      for (int t = 0; t < int'(NumThreads); t++) begin
        for (int i = 0; i < model[t].size(); i++) begin
          int k;
          k = pool_index(model[t][i].line);
          if (!world_owned[k] && fill_at[k] < 0) fill_at[k] = int'(cycle) + 2;
        end
      end
    end

    // A drain that lost its line in flight is aborted
    if (own_clear_valid) begin
      for (int t = 0; t < int'(NumThreads); t++) begin
        if (flight[t].busy && set_of(
                flight[t].line
            ) == own_clear.set && flight[t].way == int'(own_clear.way)) begin
          flight[t].lost = 1;
        end
      end
    end

    // Drain ends: one done and one abort a cycle at most
    for (int t = 0; t < int'(NumThreads); t++) begin
      if (flight[t].busy && flight[t].finish_at <= int'(cycle)) begin
        bit abort_it;
        abort_it = flight[t].lost || ($urandom_range(99) < 3);
        if (abort_it && !abort_valid) begin
          abort_valid  = 1'b1;
          abort_thread = thread_id_t'(t);
          abort_entry  = flight[t].entry;
        end else if (!abort_it && !done_valid) begin
          done_valid  = 1'b1;
          done_thread = thread_id_t'(t);
          done_entry  = flight[t].entry;
        end
      end
    end

    // Store write
    if (!quiesce && $urandom_range(99) < store_percent) begin
      write_t = $urandom_range(NumThreads - 1);
      write_k = $urandom_range(PoolLines - 1);
      if (!write_line_busy[write_k]) begin
        word_idx_t word;
        word   = word_idx_t'($urandom_range(PoolWords - 1));
        target = coalesce_target(write_t, pool[write_k], word, drain_accept && drain_t == write_t);
        if (drain_accept && drain_t == write_t && model[write_t][0].line == pool[write_k]
            && model[write_t][0].word == word) begin
          // The pipeline holds such a drain back, so no store is sent here
        end else if (target >= 0 || model[write_t].size() < SbDepth) begin
          bit owned_now;
          byte_mask_t mask;
          owned_now = world_owned[write_k];
          do mask = byte_mask_t'($urandom); while (mask == '0);
          write_valid = 1'b1;
          write = make_write(
              write_t,
              pool[write_k],
              int'(word),
              {
                $urandom, $urandom
              },
              mask,
              owned_now,
              world_way[write_k],
              !owned_now && ($urandom_range(
                  1) == 1)
          );
          if (write.own_requested && fill_at[write_k] < 0) begin
            fill_at[write_k] = int'(cycle) + $urandom_range(30, 4);
          end
        end
      end
    end

    // Forwarding query
    fwd_thread = thread_id_t'($urandom_range(NumThreads - 1));
    if ($urandom_range(1) == 1 && model[fwd_thread].size() > 0) begin
      int i;
      i = $urandom_range(model[fwd_thread].size() - 1);
      fwd_line = model[fwd_thread][i].line;
      fwd_word = model[fwd_thread][i].word;
    end else begin
      fwd_line = pool[$urandom_range(PoolLines-1)];
      fwd_word = word_idx_t'($urandom_range(PoolWords - 1));
    end
    #1;
    check_forward();

    model_step(drain_t, drain_accept, own_t, own_i, own_accept);
    step();
  endtask

  // Advance the model by the cycle whose inputs are on the ports
  function automatic void model_step(int drain_t, bit drain_accept, int own_t, int own_i,
                                     bit own_accept);
    int t;
    bit [NumThreads-1:0] was_drainable;
    bit [NumThreads-1:0] was_forced;
    for (int u = 0; u < int'(NumThreads); u++) begin
      was_drainable[u] = drainable(u);
      was_forced[u] = was_drainable[u] && forced_of(u);
    end
    model_freed = '0;
    for (int u = 0; u < int'(NumThreads); u++) begin
      for (int i = 0; i < model[u].size(); i++) model[u][i].fresh = 0;
    end

    // Store write
    if (write_valid) begin
      int target;
      t = int'(write.thread);
      target = coalesce_target(t, write.line, write.word, drain_accept && drain_t == t);
      if (target < 0) begin
        model_entry_t e;
        e.line = write.line;
        e.word = write.word;
        e.mask = '0;
        for (int b = 0; b < int'(WordBytes); b++) e.data[b] = 8'h00;
        e.owned = 0;
        e.way = '0;
        e.requested = 0;
        e.pending = 0;
        e.draining = 0;
        e.fresh = 1;
        e.lookup_entry = '0;
        model[t].push_back(e);
        target = model[t].size() - 1;
      end else begin
        stat_coalesce++;
      end
      for (int b = 0; b < int'(WordBytes); b++) begin
        if (write.mask[b]) begin
          model[t][target].data[b] = write.data[8*b+:8];
          model[t][target].mask[b] = 1;
          program_image[t][image_index(write.line, write.word, b)] = write.data[8*b+:8];
        end
      end
      if (write.owned) begin
        model[t][target].owned = 1;
        model[t][target].way   = write.way;
      end
      for (int i = 0; i < model[t].size(); i++) begin
        if ((i == target || (!model[t][i].fresh && model[t][i].line == write.line))
            && write.own_requested && !model[t][i].owned) begin
          model[t][i].requested = 1;
        end
      end
    end

    // Ownership set and clear on entries that were there before the cycle
    for (int u = 0; u < int'(NumThreads); u++) begin
      for (int i = 0; i < model[u].size(); i++) begin
        if (model[u][i].fresh) continue;
        if (own_set_valid && model[u][i].line == own_set.line) begin
          model[u][i].owned = 1;
          model[u][i].requested = 0;
          model[u][i].way = own_set.way;
        end
        if (own_clear_valid && model[u][i].owned && set_of(
                model[u][i].line
            ) == own_clear.set && model[u][i].way == own_clear.way) begin
          model[u][i].owned = 0;
        end
      end
    end

    // Lookups
    for (int u = 0; u < int'(NumThreads); u++) begin
      if (model_backoff[u] > 0) model_backoff[u]--;
    end
    if (own_accept) begin
      lookup_t l;
      model[own_t][own_i].pending = 1;
      model[own_t][own_i].lookup_entry = own.entry;
      l.thread = own_t;
      l.entry = own.entry;
      l.line = own.line;
      l.at = int'(cycle) + 2;
      lookups.push_back(l);
      stat_lookups++;
    end
    if (result_valid) begin
      t = int'(result.thread);
      for (int i = 0; i < model[t].size(); i++) begin
        if (model[t][i].pending && model[t][i].lookup_entry == result.entry) begin
          model[t][i].pending = 0;
          break;
        end
      end
      if (result_requested) begin
        for (int i = 0; i < model[t].size(); i++) begin
          if (!model[t][i].fresh && model[t][i].line == result.line && !model[t][i].owned) begin
            model[t][i].requested = 1;
          end
        end
      end else if (!(own_set_valid && own_set.line == result.line)) begin
        model_backoff[t] = BackoffCycles;
      end
    end

    // Drains
    if (drain_accept) begin
      model[drain_t][0].draining = 1;
      flight[drain_t].busy = 1;
      flight[drain_t].entry = drain.entry;
      flight[drain_t].line = model[drain_t][0].line;
      flight[drain_t].word = model[drain_t][0].word;
      flight[drain_t].data = model[drain_t][0].data;
      flight[drain_t].mask = model[drain_t][0].mask;
      flight[drain_t].way = int'(model[drain_t][0].way);
      flight[drain_t].finish_at = int'(cycle) + $urandom_range(4, 1);
      flight[drain_t].lost = 0;
      if (drain.forced) stat_forced++;
    end
    if (abort_valid) begin
      t = int'(abort_thread);
      model[t][0].draining = 0;
      flight[t].busy = 0;
      stat_aborts++;
    end
    if (done_valid) begin
      t = int'(done_thread);
      for (int b = 0; b < int'(WordBytes); b++) begin
        if (flight[t].mask[b]) begin
          drained_image[t][image_index(flight[t].line, flight[t].word, b)] = flight[t].data[b];
        end
      end
      void'(model[t].pop_front());
      flight[t].busy = 0;
      model_freed[t] = 1;
      stat_drains++;
    end

    // Waiting counters and round robin pointers
    for (int u = 0; u < int'(NumThreads); u++) begin
      if (!was_drainable[u] || (drain_accept && drain_t == u)) begin
        model_wait[u] = 0;
      end else if (model_wait[u] < ForceAfter) begin
        model_wait[u]++;
      end
    end
    // Next offer: round robin after this cycle's pick, forced heads first
    if (was_drainable != '0) begin
      model_drain_pick = rr_choice((|was_forced) ? was_forced : was_drainable,
                                   (model_drain_pick + 1) % NumThreads);
    end
    model_drain_copy = was_drainable[model_drain_pick] && !own_set_valid
        && !(write_valid && int'(write.thread) == model_drain_pick);
    if (own_t >= 0) model_own_rr = (own_t + 1) % NumThreads;
    for (int u = 0; u < int'(NumThreads); u++) model_full[u] = model[u].size() == SbDepth;
  endfunction

  function automatic void check_images();
    for (int t = 0; t < int'(NumThreads); t++) begin
      for (int i = 0; i < int'(PoolLines * PoolWords * WordBytes); i++) begin
        expect_eq($sformatf("thread %0d memory byte %0d", t, i), 64'(drained_image[t][i]),
                  64'(program_image[t][i]));
      end
    end
  endfunction

  task automatic random_phase(int cycles, int store_percent);
    for (int i = 0; i < cycles; i++) random_cycle(0, store_percent);
  endtask

  task automatic quiesce_phase();
    int waited;
    waited = 0;
    while (1) begin
      bit all_empty;
      all_empty = 1;
      for (int t = 0; t < int'(NumThreads); t++) if (model[t].size() != 0) all_empty = 0;
      if (all_empty) break;
      random_cycle(1, 0);
      waited++;
      if (waited > 20000) $fatal(1, "store buffers did not drain");
    end
    repeat (2) random_cycle(1, 0);
    expect_eq("all empty", 64'(empty), 64'((1 << NumThreads) - 1));
    check_images();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    for (int k = 0; k < int'(PoolLines); k++) begin
      // Lines 0 and 3, 1 and 4, 2 and 5 share a set
      pool[k] = line_addr_t'({36'h5a5 + 36'(k * 7), 6'(k % 3)});
    end

    rst_n = 1'b0;
    idle_inputs();
    // The directed cases name threads and entries of the full build
    if (NumThreads == 8 && SbDepth == 8) begin
      directed_coalesce_forward();
      directed_drain_order();
      directed_ownership();
      directed_forced_and_full();
      $display("directed cases done, %0d checks", checks);
    end

    // Random traffic, light and heavy
    do_reset();
    model_reset();
    random_phase(cycles / 2, 30);
    quiesce_phase();

    // Reset in mid-traffic, then traffic from the first cycle after it
    random_phase(500, 70);
    do_reset();
    model_reset();
    random_phase(cycles / 2, 70);
    quiesce_phase();

    $display(
        "random: %0d drains, %0d aborts, %0d forced, %0d coalesced, %0d lookups, %0d full thread-cycles",
        stat_drains, stat_aborts, stat_forced, stat_coalesce, stat_lookups, stat_full_cycles);
    if (stat_drains == 0 || stat_aborts == 0 || stat_forced == 0 || stat_coalesce == 0
        || stat_lookups == 0 || stat_full_cycles == 0) begin
      fail("random traffic missed a case it is meant to reach");
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
