// Side operations: drains, read-modify-write halves, scrubs and their word locks.
`include "mkl1_assert.svh"

module mkl1_pipe_rmw
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets = DefSets,
    parameter bit EnableSecded = 1'b1,
    parameter int unsigned WriteDepth = 8,
    localparam int unsigned LockCount = WriteDepth + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Arbiter choice and the drain on offer
    input side_op_e  side_op_i,
    // The forced bit is read by the arbiter only
    /* verilator lint_off UNUSEDSIGNAL */
    input sb_drain_t drain_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Head of the write-half queue and the scrub queue, to the arbiter
    output logic      write_valid_o,
    output way_idx_t  write_way_o,
    output word_idx_t write_word_o,
    output logic      scrub_valid_o,
    output set_idx_t  scrub_set_o,
    output way_idx_t  scrub_way_o,
    output word_idx_t scrub_word_o,

    // Write-half room for read halves and for the core's next request
    input  logic core_ready_i,
    input  logic main_rmw_s1_i,
    input  logic main_rmw_s2_i,
    output logic room_o,
    output logic core_room_o,

    // Words read and not yet written back
    output logic      [LockCount-1:0] lock_valid_o,
    output set_idx_t  [LockCount-1:0] lock_set_o,
    output way_idx_t  [LockCount-1:0] lock_way_o,
    output word_idx_t [LockCount-1:0] lock_word_o,

    // Write half of an AMO or SC computed in S2
    input logic       main_write_valid_i,
    input set_idx_t   main_write_set_i,
    input way_idx_t   main_write_way_i,
    input word_idx_t  main_write_word_i,
    input word_t      main_write_data_i,
    input logic       main_write_poison_i,
    input thread_id_t main_write_thread_i,
    input line_addr_t main_write_line_i,

    // A line dropped from its way by the S2 pass of this cycle
    input logic     removed_valid_i,
    input set_idx_t removed_set_i,
    input way_idx_t removed_way_i,

    // Corrected word seen by a load, to be scrubbed
    input logic      scrub_req_valid_i,
    input set_idx_t  scrub_req_set_i,
    input way_idx_t  scrub_req_way_i,
    input word_idx_t scrub_req_word_i,

    // Data array side port
    output logic       side_valid_o,
    output logic       side_write_o,
    output set_idx_t   side_set_o,
    output way_idx_t   side_way_o,
    output word_idx_t  side_word_o,
    output code_word_t side_wdata_o,
    input  code_word_t side_rdata_i,

    // A drain's write was performed, or dropped with its line
    output logic       drain_done_valid_o,
    output thread_id_t drain_done_thread_o,
    output sb_idx_t    drain_done_entry_o,
    output logic       drain_abort_valid_o,
    output thread_id_t drain_abort_thread_o,
    output sb_idx_t    drain_abort_entry_o,

    // Any side write, with the bytes it stored
    output logic       written_valid_o,
    output set_idx_t   written_set_o,
    output way_idx_t   written_way_o,
    output word_idx_t  written_word_o,
    output line_addr_t written_line_o,
    output thread_id_t written_thread_o,
    output word_t      written_data_o,
    output byte_mask_t written_mask_o,
    output logic       written_by_drain_o,

    // Errors found by a side read
    output logic        err_valid_o,
    output err_report_t err_o
);

  `include "mkl1_ecc.svh"

  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned TakenWidth = $clog2(WriteDepth + 6);

  // One entry for a read half beyond the reserve of the core's pass
  if (WriteDepth < 2) begin : g_bad_depth
    $error("WriteDepth must be at least two");
  end

  typedef struct packed {
    logic       drain;
    logic       cancel;  // the line left its way after the read
    thread_id_t thread;
    sb_idx_t    entry;
    line_addr_t line;
    set_idx_t   set;
    way_idx_t   way;
    word_idx_t  word;
    word_t      data;
    byte_mask_t mask;
  } side_rec_t;

  typedef struct packed {
    side_rec_t  rec;
    code_word_t code;
  } write_rec_t;

  // The removal is passed in, so a continuous assignment sees it change
  typedef struct packed {
    logic     valid;
    set_idx_t set;
    way_idx_t way;
  } removal_t;

  removal_t removal;
  assign removal = '{valid: removed_valid_i, set: removed_set_i, way: removed_way_i};

  function automatic logic removed_at(removal_t removed, set_idx_t set, way_idx_t way);
    return removed.valid && removed.set == set && removed.way == way;
  endfunction

  // DRAIN ON OFFER
  side_rec_t drain_rec;

  always_comb begin
    drain_rec.drain  = 1'b1;
    drain_rec.cancel = 1'b0;
    drain_rec.thread = drain_i.thread;
    drain_rec.entry  = drain_i.entry;
    drain_rec.line   = drain_i.line;
    drain_rec.set    = set_of(drain_i.line, NumSets);
    drain_rec.way    = drain_i.way;
    drain_rec.word   = drain_i.word;
    drain_rec.data   = drain_i.data;
    drain_rec.mask   = drain_i.mask;
  end

  // SCRUB QUEUE
  // A word corrected while the queue is full is not queued. The next read of
  // the word finds the error again.
  typedef struct packed {
    set_idx_t  set;
    way_idx_t  way;
    word_idx_t word;
  } scrub_rec_t;

  scrub_rec_t scrub_request;
  scrub_rec_t scrub_head;
  logic       scrub_push;
  logic       scrub_pop;
  logic       scrub_empty;
  logic       scrub_full;
  logic       scrub_count;

  assign scrub_request = '{set: scrub_req_set_i, way: scrub_req_way_i, word: scrub_req_word_i};
  assign scrub_push    = EnableSecded && scrub_req_valid_i && scrub_empty;
  assign scrub_pop     = side_op_i == SideScrubRead;

  mkl1_fifo #(
      .entry_t(scrub_rec_t),
      .Depth  (1)
  ) u_scrub_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (scrub_push),
      .push_data_i (scrub_request),
      .pop_i       (scrub_pop),
      .head_o      (scrub_head),
      .empty_o     (scrub_empty),
      .full_o      (scrub_full),
      .count_o     (scrub_count),
      .slot_valid_o(),
      .slot_o      ()
  );

  assign scrub_valid_o = !scrub_empty;
  assign scrub_set_o   = scrub_head.set;
  assign scrub_way_o   = scrub_head.way;
  assign scrub_word_o  = scrub_head.word;

  // READ HALVES
  // A read half takes its data in side S1 and merges or corrects in side S2.
  logic       s1_valid_q;
  side_rec_t  s1_q;
  logic       s2_valid_q;
  side_rec_t  s2_q;
  code_word_t s2_code_q;
  logic       read_start;
  side_rec_t  read_rec;

  assign read_start = side_op_i inside {SideDrainRead, SideScrubRead};

  always_comb begin
    read_rec = drain_rec;
    read_rec.cancel = removed_at(removal, drain_rec.set, drain_rec.way);
    if (side_op_i == SideScrubRead) begin
      read_rec = '0;
      read_rec.set = scrub_head.set;
      read_rec.way = scrub_head.way;
      read_rec.word = scrub_head.word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
      s2_valid_q <= 1'b0;
      s2_q       <= '0;
      s2_code_q  <= '0;
    end else begin
      s1_valid_q <= read_start;
      if (read_start) begin
        s1_q <= read_rec;
      end
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_q        <= s1_q;
        s2_q.cancel <= s1_q.cancel || removed_at(removal, s1_q.set, s1_q.way);
        s2_code_q   <= side_rdata_i;
      end
    end
  end

  // MERGE
  logic       [EccWidth-1:0] s2_syndrome;
  logic                      s2_single;
  logic                      s2_double;
  word_t                     s2_corrected;
  word_t                     s2_merged;
  logic                      s2_push;
  write_rec_t                s2_write;

  always_comb begin
    s2_syndrome  = '0;
    s2_single    = 1'b0;
    s2_double    = 1'b0;
    s2_corrected = s2_code_q[WordWidth-1:0];
    if (EnableSecded) begin
      s2_syndrome  = ecc_syndrome(s2_code_q[WordWidth-1:0], s2_code_q[CodeWidth-1:WordWidth]);
      s2_single    = ecc_single(s2_syndrome);
      s2_double    = ecc_double(s2_syndrome);
      s2_corrected = ecc_correct(s2_code_q[WordWidth-1:0], s2_syndrome);
    end
    for (int unsigned lane = 0; lane < WordBytes; lane++) begin
      s2_merged[lane*8+:8] = s2_q.mask[lane] ? s2_q.data[lane*8+:8] : s2_corrected[lane*8+:8];
    end

    // A merge over a double-bit error keeps the word poisoned. A scrub only
    // writes back a word it could correct.
    s2_write.rec = s2_q;
    s2_write.rec.cancel = s2_q.cancel || removed_at(removal, s2_q.set, s2_q.way);
    s2_write.rec.data = s2_q.drain ? s2_merged : s2_corrected;
    s2_write.code = encode(s2_write.rec.data, s2_double);
    s2_push = s2_valid_q && (s2_q.drain || s2_single);
  end

  // WRITE HALVES
  write_rec_t main_write;

  always_comb begin
    main_write.rec        = '0;
    main_write.rec.thread = main_write_thread_i;
    main_write.rec.line   = main_write_line_i;
    main_write.rec.set    = main_write_set_i;
    main_write.rec.way    = main_write_way_i;
    main_write.rec.word   = main_write_word_i;
    main_write.rec.data   = main_write_data_i;
    main_write.rec.mask   = '1;
    main_write.code       = encode(main_write_data_i, main_write_poison_i);
  end

  // WRITE-HALF QUEUE
  // The merged read half enters ahead of a main write half of the same
  // cycle. A queued drain whose line leaves its way is cancelled in place.
  write_rec_t [     WriteDepth-1:0] queue_slot;
  logic       [     WriteDepth-1:0] queue_slot_valid;
  logic       [     WriteDepth-1:0] queue_cancel;
  write_rec_t [     WriteDepth-1:0] queue_cancelled;
  write_rec_t                       queue_head;
  logic                             queue_empty;
  logic                             queue_full;
  logic       [WriteCountWidth-1:0] queue_count;
  logic                             write_pop;

  assign write_pop = side_op_i == SideRmwWrite;

  always_comb begin
    for (int unsigned slot = 0; slot < WriteDepth; slot++) begin
      queue_cancel[slot] = queue_slot_valid[slot] && queue_slot[slot].rec.drain &&
          removed_at(removal, queue_slot[slot].rec.set, queue_slot[slot].rec.way);
      queue_cancelled[slot] = queue_slot[slot];
      queue_cancelled[slot].rec.cancel = 1'b1;
    end
  end

  mkl1_fifo #(
      .entry_t  (write_rec_t),
      .Depth    (WriteDepth),
      .PushPorts(2)
  ) u_write_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        ({main_write_valid_i, s2_push}),
      .push_data_i   ({main_write, s2_write}),
      .pop_i         (write_pop),
      .head_o        (queue_head),
      .empty_o       (queue_empty),
      .full_o        (queue_full),
      .count_o       (queue_count),
      .slot_valid_o  (queue_slot_valid),
      .slot_o        (queue_slot),
      .rewrite_i     (queue_cancel),
      .rewrite_data_i(queue_cancelled)
  );

  assign write_valid_o = !queue_empty;
  assign write_way_o   = queue_head.rec.way;
  assign write_word_o  = queue_head.rec.word;

  // ROOM
  // Taken entries: queued, and every push in flight from a read half or an
  // AMO or SC pass in S1 or S2. A core pass in S0 exists only while ready is
  // high, so ready stands for it.
  logic [TakenWidth-1:0] write_taken;
  logic [TakenWidth-1:0] write_held;

  assign write_taken = TakenWidth'(queue_count) + TakenWidth'(s1_valid_q)
      + TakenWidth'(s2_valid_q) + TakenWidth'(main_rmw_s1_i) + TakenWidth'(main_rmw_s2_i);
  assign write_held = write_taken + TakenWidth'(core_ready_i);
  assign core_room_o = write_held <= TakenWidth'(WriteDepth - 1);
  assign room_o = write_held <= TakenWidth'(WriteDepth - 2);

  // LOCKS
  always_comb begin
    lock_valid_o = '0;
    lock_set_o   = '0;
    lock_way_o   = '0;
    lock_word_o  = '0;
    for (int unsigned slot = 0; slot < WriteDepth; slot++) begin
      lock_valid_o[slot] = queue_slot_valid[slot];
      lock_set_o[slot]   = queue_slot[slot].rec.set;
      lock_way_o[slot]   = queue_slot[slot].rec.way;
      lock_word_o[slot]  = queue_slot[slot].rec.word;
    end
    lock_valid_o[WriteDepth]   = s1_valid_q;
    lock_set_o[WriteDepth]     = s1_q.set;
    lock_way_o[WriteDepth]     = s1_q.way;
    lock_word_o[WriteDepth]    = s1_q.word;
    lock_valid_o[WriteDepth+1] = s2_valid_q;
    lock_set_o[WriteDepth+1]   = s2_q.set;
    lock_way_o[WriteDepth+1]   = s2_q.way;
    lock_word_o[WriteDepth+1]  = s2_q.word;
  end

  // DATA ARRAY SIDE PORT
  write_rec_t performed;
  logic       perform;

  always_comb begin
    // A cancelled drain leaves the word alone. Its slot turns into a read.
    side_valid_o = side_op_i != SideNone;
    side_write_o = side_op_i == SideDrainWrite
        || (side_op_i == SideRmwWrite && !queue_head.rec.cancel);
    side_set_o = read_rec.set;
    side_way_o = read_rec.way;
    side_word_o = read_rec.word;
    performed.rec = drain_rec;
    performed.code = encode(drain_i.data, 1'b0);
    if (side_op_i == SideRmwWrite) begin
      performed = queue_head;
    end
    // A cancelled write half still takes the banks the arbiter checked
    if (side_write_o || side_op_i == SideRmwWrite) begin
      side_set_o  = performed.rec.set;
      side_way_o  = performed.rec.way;
      side_word_o = performed.rec.word;
    end
    side_wdata_o = performed.code;
    perform = side_write_o;
  end

  // A drain whose line was dropped by the S2 pass of its own write cycle has
  // written a way that now waits for a fill, which is harmless, but the
  // store must stay in the buffer.
  logic drain_end;
  logic drain_cancel;

  assign drain_end = side_op_i == SideDrainWrite
      || (side_op_i == SideRmwWrite && queue_head.rec.drain);
  assign drain_cancel = performed.rec.cancel || removed_at(
      removal, performed.rec.set, performed.rec.way
  );

  // The done report leaves a cycle after the write. A full-word drain is
  // written in the cycle it is taken, and the store buffer frees an entry
  // only after it has marked it draining.
  logic       drain_done_q;
  logic       drain_abort_q;
  thread_id_t drain_end_thread_q;
  sb_idx_t    drain_end_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_done_q       <= 1'b0;
      drain_abort_q      <= 1'b0;
      drain_end_thread_q <= '0;
      drain_end_entry_q  <= '0;
    end else begin
      drain_done_q  <= drain_end && !drain_cancel;
      drain_abort_q <= drain_end && drain_cancel;
      if (drain_end) begin
        drain_end_thread_q <= performed.rec.thread;
        drain_end_entry_q  <= performed.rec.entry;
      end
    end
  end

  assign drain_done_valid_o   = drain_done_q;
  assign drain_done_thread_o  = drain_end_thread_q;
  assign drain_done_entry_o   = drain_end_entry_q;
  assign drain_abort_valid_o  = drain_abort_q;
  assign drain_abort_thread_o = drain_end_thread_q;
  assign drain_abort_entry_o  = drain_end_entry_q;

  assign written_valid_o      = perform;
  assign written_set_o        = performed.rec.set;
  assign written_way_o        = performed.rec.way;
  assign written_word_o       = performed.rec.word;
  assign written_line_o       = performed.rec.line;
  assign written_thread_o     = performed.rec.thread;
  assign written_data_o       = performed.rec.data;
  assign written_mask_o       = performed.rec.drain ? performed.rec.mask : '1;
  assign written_by_drain_o   = performed.rec.drain;

  // SIDE READ ERRORS
  always_comb begin
    err_valid_o    = s2_valid_q && (s2_single || s2_double) && s2_q.drain;
    err_o.kind     = s2_double ? ErrDataUncorrectable : ErrDataCorrected;
    err_o.set      = s2_q.set;
    err_o.way      = s2_q.way;
    err_o.word     = s2_q.word;
    err_o.syndrome = s2_syndrome;
    err_o.line     = s2_q.line;
  end

  // The queues report their levels through the empty flag and the count
  // verilator lint_off UNUSEDSIGNAL
  logic unused_levels;
  assign unused_levels = ^{scrub_full, scrub_count, queue_full};
  // verilator lint_on UNUSEDSIGNAL

  // ASSERTIONS
  `MKL1_ASSERT(RmwReadNeedsRoom, read_start |-> room_o)
  `MKL1_ASSERT(RmwMainWriteCounted, main_write_valid_i |-> main_rmw_s2_i)
  `MKL1_ASSERT(RmwRoomKept, 32'(write_held) <= WriteDepth)
  `MKL1_ASSERT(RmwNoPushFull, queue_full |-> !main_write_valid_i && !s2_push)

endmodule
