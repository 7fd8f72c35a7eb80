// Per-thread coalescing store buffers with same-thread forwarding and drain offers.
module mkl1_store_buffer
  import mkl1_pkg::*;
// Every unit takes the same count parameters, and this one needs only some.
// verilator lint_off UNUSEDPARAM
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned SbDepth = DefSbDepth,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter int unsigned NumWbb = DefWbb
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic rst_ni,

    // S1 forwarding query
    input  thread_id_t sb_fwd_thread_i,
    input  line_addr_t sb_fwd_line_i,
    input  word_idx_t  sb_fwd_word_i,
    output sb_fwd_t    sb_fwd_o,

    // S2 store write
    input logic      sb_write_valid_i,
    input sb_write_t sb_write_i,

    // S2 ownership events
    input logic      sb_own_set_valid_i,
    input line_ref_t sb_own_set_i,
    input logic      sb_own_clear_valid_i,
    input line_ref_t sb_own_clear_i,

    // Drain offer and its end
    output logic       sb_drain_valid_o,
    output sb_drain_t  sb_drain_o,
    input  logic       sb_drain_ready_i,
    input  logic       sb_drain_done_valid_i,
    input  thread_id_t sb_drain_done_thread_i,
    input  sb_idx_t    sb_drain_done_entry_i,
    input  logic       sb_drain_abort_valid_i,
    input  thread_id_t sb_drain_abort_thread_i,
    input  sb_idx_t    sb_drain_abort_entry_i,

    // Ownership lookup and its result
    output logic    sb_own_valid_o,
    output sb_own_t sb_own_o,
    input  logic    sb_own_ready_i,
    input  logic    sb_own_result_valid_i,
    input  sb_own_t sb_own_result_i,
    input  logic    sb_own_result_requested_i,
    input  mq_count_t [MaxThreads-1:0] mq_free_i,

    input thread_mask_t drain_urgent_i,

    // Levels and free pulses, from registers
    output thread_mask_t sb_full_o,
    output thread_mask_t sb_empty_o,
    output thread_mask_t sb_freed_o
);

  `include "mkl1_assert.svh"

  localparam int unsigned ThreadBits = (NumThreads > 1) ? $clog2(NumThreads) : 1;
  localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam int unsigned SlotBits = (SbDepth > 1) ? $clog2(SbDepth) : 1;
  localparam int unsigned CountWidth = SbIdxWidth + 1;
  localparam int unsigned WaitWidth = $clog2(SideForceCycles + 1);
  localparam int unsigned BackoffWidth = 3;
  // A failed ownership lookup keeps the thread's lookups off the main slot
  // for this many cycles, because a lookup outranks the core request.
  localparam logic [BackoffWidth-1:0] BackoffCycles = '1;

  localparam thread_mask_t ThreadsPresent = thread_mask_t'((1 << NumThreads) - 1);

  typedef logic [ThreadBits-1:0] thread_sel_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [SbDepth-1:0] entry_mask_t;
  typedef logic [CountWidth-1:0] count_t;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  // Control flops
  logic [SbDepth-1:0] valid_q[NumThreads];
  logic [SbDepth-1:0] owned_q[NumThreads];
  logic [SbDepth-1:0] draining_q[NumThreads];
  logic [SbDepth-1:0] requested_q[NumThreads];  // a miss for ownership is outstanding
  logic [SbDepth-1:0] pending_q[NumThreads];  // ownership lookup accepted, no result yet
  logic [SbDepth-1:0] lookup_q[NumThreads];  // unowned and idle, so due for an ownership lookup
  slot_t head_q[NumThreads];
  count_t count_q[NumThreads];
  logic [WaitWidth-1:0] wait_q[NumThreads];
  logic [BackoffWidth-1:0] backoff_q[NumThreads];
  logic [NumThreads-1:0] room_wait_q;  // a lookup failed for a full miss queue
  thread_sel_t own_rr_q;
  thread_mask_t full_q;
  thread_mask_t empty_q;
  thread_mask_t freed_q;

  // Payload flops, meaningful only while the entry is valid
  line_addr_t line_q[NumThreads][SbDepth];
  word_idx_t word_q[NumThreads][SbDepth];
  way_idx_t way_q[NumThreads][SbDepth];
  word_t data_q[NumThreads][SbDepth];
  byte_mask_t mask_q[NumThreads][SbDepth];

  logic [SbDepth-1:0] valid_d[NumThreads];
  logic [SbDepth-1:0] owned_d[NumThreads];
  logic [SbDepth-1:0] draining_d[NumThreads];
  logic [SbDepth-1:0] requested_d[NumThreads];
  logic [SbDepth-1:0] pending_d[NumThreads];
  logic [SbDepth-1:0] lookup_d[NumThreads];
  slot_t head_d[NumThreads];
  count_t count_d[NumThreads];
  logic [WaitWidth-1:0] wait_d[NumThreads];
  logic [BackoffWidth-1:0] backoff_d[NumThreads];
  thread_sel_t own_rr_d;
  thread_mask_t full_d;
  thread_mask_t empty_d;
  thread_mask_t freed_d;

  line_addr_t line_d[NumThreads][SbDepth];
  word_idx_t word_d[NumThreads][SbDepth];
  way_idx_t way_d[NumThreads][SbDepth];
  word_t data_d[NumThreads][SbDepth];
  byte_mask_t mask_d[NumThreads][SbDepth];

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic slot_t next_entry(slot_t entry);
    return (32'(entry) == SbDepth - 1) ? '0 : slot_t'(entry + 1'b1);
  endfunction

  // The first set entry at or after a pointer, in circular order
  function automatic slot_t first_from(entry_mask_t candidates, slot_t pointer);
    entry_mask_t upper;
    slot_t pick_upper;
    slot_t pick_any;
    for (int unsigned e = 0; e < SbDepth; e++) begin
      upper[e] = candidates[e] && (e >= 32'(pointer));
    end
    pick_upper = '0;
    pick_any   = '0;
    for (int e = SbDepth - 1; e >= 0; e--) begin
      if (upper[e]) pick_upper = slot_t'(e);
      if (candidates[e]) pick_any = slot_t'(e);
    end
    return (|upper) ? pick_upper : pick_any;
  endfunction

  // Round robin: the first requester at or after the pointer
  function automatic thread_sel_t rr_pick(logic [NumThreads-1:0] request, thread_sel_t pointer);
    logic [NumThreads-1:0] upper;
    thread_sel_t pick_upper;
    thread_sel_t pick_any;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      upper[t] = request[t] && (t >= 32'(pointer));
    end
    pick_upper = '0;
    pick_any   = '0;
    for (int t = NumThreads - 1; t >= 0; t--) begin
      if (upper[t]) pick_upper = thread_sel_t'(t);
      if (request[t]) pick_any = thread_sel_t'(t);
    end
    return (|upper) ? pick_upper : pick_any;
  endfunction

  function automatic thread_sel_t next_thread(thread_sel_t thread);
    return (32'(thread) == NumThreads - 1) ? '0 : thread_sel_t'(thread + 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // HEAD ENTRIES
  // ---------------------------------------------------------------------------
  // A store joins the one entry of its word that is not draining, and only
  // the head drains. So a word has at most one entry besides the head, and
  // that entry is the younger one, which keeps any age order out of the
  // forwarding lookup and the write target.
  entry_mask_t head_mask[NumThreads];
  thread_sel_t write_thread;

  // Head entry of each thread, read through its own head pointer
  logic head_valid[NumThreads];
  logic head_owned[NumThreads];
  logic head_draining[NumThreads];
  line_addr_t head_line[NumThreads];
  word_idx_t head_word[NumThreads];
  way_idx_t head_way[NumThreads];
  word_t head_data[NumThreads];
  byte_mask_t head_byte_mask[NumThreads];

  assign write_thread = thread_sel_t'(sb_write_i.thread);

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      head_mask[t] = entry_mask_t'(1) << head_q[t];
      head_valid[t] = valid_q[t][head_q[t]];
      head_owned[t] = owned_q[t][head_q[t]];
      head_draining[t] = draining_q[t][head_q[t]];
      head_line[t] = line_q[t][head_q[t]];
      head_word[t] = word_q[t][head_q[t]];
      head_way[t] = way_q[t][head_q[t]];
      head_data[t] = data_q[t][head_q[t]];
      head_byte_mask[t] = mask_q[t][head_q[t]];
    end
  end

  // ---------------------------------------------------------------------------
  // S1 FORWARDING
  // ---------------------------------------------------------------------------
  thread_sel_t fwd_thread;
  entry_mask_t fwd_match;
  entry_mask_t fwd_newer;
  byte_mask_t  fwd_newer_bytes;

  assign fwd_thread = thread_sel_t'(sb_fwd_thread_i);

  // Bytes of the younger entry win over the head's. An entry gives a byte
  // only when no younger entry has it, so one OR over the entries makes the
  // merge.
  always_comb begin
    for (int unsigned e = 0; e < SbDepth; e++) begin
      fwd_match[e] = valid_q[fwd_thread][e]
          && (line_q[fwd_thread][e] == sb_fwd_line_i)
          && (word_q[fwd_thread][e] == sb_fwd_word_i);
    end
    fwd_newer = fwd_match & ~head_mask[fwd_thread];

    sb_fwd_o = '0;
    fwd_newer_bytes = '0;
    for (int unsigned e = 0; e < SbDepth; e++) begin
      if (fwd_newer[e]) fwd_newer_bytes |= mask_q[fwd_thread][e];
    end
    for (int unsigned e = 0; e < SbDepth; e++) begin
      for (int unsigned b = 0; b < WordBytes; b++) begin
        if (fwd_match[e] && mask_q[fwd_thread][e][b] && (fwd_newer[e] || !fwd_newer_bytes[b])) begin
          sb_fwd_o.data[8*b+:8] |= data_q[fwd_thread][e][8*b+:8];
          sb_fwd_o.mask[b] = 1'b1;
        end
      end
    end
    sb_fwd_o.coalesce_hit = |(fwd_match & ~draining_q[fwd_thread]);
    sb_fwd_o.draining_hit = |(fwd_match & draining_q[fwd_thread]);
  end

  // ---------------------------------------------------------------------------
  // DRAIN OFFER
  // ---------------------------------------------------------------------------
  // The head to offer is picked a cycle ahead and its entry copied into the
  // offer register, so the offer leaves from flops and a choice of this
  // cycle never reaches the pipeline's arbiter. A copy that a store or an
  // ownership event may have changed is not offered, and one whose entry
  // left the head or stopped being drainable is dropped when offered.
  logic [NumThreads-1:0] drain_candidate;
  logic [NumThreads-1:0] drain_forced;
  logic [NumThreads-1:0] drain_request;
  thread_sel_t drain_pick_d;
  logic offer_copy_q;
  logic offer_copy_d;
  sb_drain_t offer_q;
  // The forced bit is taken when the copy is offered
  // verilator lint_off UNUSEDSIGNAL
  sb_drain_t offer_d;
  // verilator lint_on UNUSEDSIGNAL
  thread_sel_t drain_thread;
  slot_t drain_entry;
  logic drain_accept;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      drain_candidate[t] = head_valid[t] && head_owned[t] && !head_draining[t];
      drain_forced[t] = drain_urgent_i[t] || full_q[t] || (32'(wait_q[t]) >= SideForceCycles);
    end
    // Forced offers go first so that a waiting FENCE or full buffer is not
    // kept behind side offers that keep missing their bank.
    drain_request = (|(drain_candidate & drain_forced)) ? (drain_candidate & drain_forced)
                                                         : drain_candidate;
  end

  assign drain_thread = thread_sel_t'(offer_q.thread);
  assign drain_entry = slot_t'(offer_q.entry);
  assign drain_accept = sb_drain_valid_o && sb_drain_ready_i;

  // Offers rotate every cycle, so an offer that misses its bank does not
  // block the other threads.
  assign drain_pick_d = (|drain_request) ? rr_pick(
      drain_request, next_thread(drain_thread)
  ) : drain_thread;

  // The late pick selects among the heads only
  always_comb begin
    offer_d = '0;
    offer_d.thread = thread_id_t'(drain_pick_d);
    offer_d.entry = sb_idx_t'(head_q[drain_pick_d]);
    offer_d.line = head_line[drain_pick_d];
    offer_d.word = head_word[drain_pick_d];
    offer_d.way = head_way[drain_pick_d];
    offer_d.data = head_data[drain_pick_d];
    offer_d.mask = head_byte_mask[drain_pick_d];
    offer_copy_d = drain_candidate[drain_pick_d] && !sb_own_set_valid_i
        && !(sb_write_valid_i && write_thread == drain_pick_d);
  end

  always_comb begin
    sb_drain_valid_o = offer_copy_q && head_q[drain_thread] == drain_entry
        && drain_candidate[drain_thread];
    sb_drain_o = offer_q;
    sb_drain_o.forced = drain_forced[drain_thread];
  end

  // ---------------------------------------------------------------------------
  // OWNERSHIP LOOKUP OFFER
  // ---------------------------------------------------------------------------
  slot_t                        own_oldest  [NumThreads];
  line_addr_t                   own_line    [NumThreads];
  logic        [NumThreads-1:0] own_request;
  thread_sel_t                  own_thread;
  slot_t                        own_entry;
  logic                         own_accept;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      own_oldest[t] = first_from(lookup_q[t], head_q[t]);
      own_line[t] = line_q[t][own_oldest[t]];
      own_request[t] = |lookup_q[t] && (backoff_q[t] == '0) && !room_wait_q[t];
    end
  end

  assign own_thread = rr_pick(own_request, own_rr_q);
  assign own_entry  = own_oldest[own_thread];
  assign own_accept = sb_own_valid_o && sb_own_ready_i;

  always_comb begin
    sb_own_valid_o  = |own_request;
    sb_own_o.thread = thread_id_t'(own_thread);
    sb_own_o.entry  = sb_idx_t'(own_entry);
    sb_own_o.line   = own_line[own_thread];
  end

  // ---------------------------------------------------------------------------
  // S2 WRITE TARGET
  // ---------------------------------------------------------------------------
  // A store coalesces into the youngest entry of its word that is not
  // draining. The pipeline never takes a drain of a word that a store of the
  // same thread is writing in the same cycle.
  entry_mask_t write_line_match;
  entry_mask_t write_word_match;
  entry_mask_t write_target;
  logic write_coalesce;
  slot_t write_tail;
  entry_mask_t write_merge;  // entry that takes the store's bytes
  entry_mask_t write_new;  // entry allocated for the store
  thread_sel_t result_thread;
  thread_sel_t done_thread;

  slot_t result_entry;
  slot_t done_entry;
  thread_sel_t abort_thread;
  slot_t abort_entry;

  assign result_thread = thread_sel_t'(sb_own_result_i.thread);
  assign result_entry = slot_t'(sb_own_result_i.entry);
  assign done_thread = thread_sel_t'(sb_drain_done_thread_i);
  assign done_entry = slot_t'(sb_drain_done_entry_i);
  assign abort_thread = thread_sel_t'(sb_drain_abort_thread_i);
  assign abort_entry = slot_t'(sb_drain_abort_entry_i);

  always_comb begin
    for (int unsigned e = 0; e < SbDepth; e++) begin
      write_line_match[e] = valid_q[write_thread][e]
          && (line_q[write_thread][e] == sb_write_i.line);
      write_word_match[e] = write_line_match[e] && (word_q[write_thread][e] == sb_write_i.word)
          && !draining_q[write_thread][e];
    end
    write_target = (|(write_word_match & ~head_mask[write_thread]))
        ? (write_word_match & ~head_mask[write_thread]) : write_word_match;
    write_coalesce = |write_word_match;
    write_tail = slot_t'((32'(head_q[write_thread]) + 32'(count_q[write_thread])) % SbDepth);
    for (int unsigned e = 0; e < SbDepth; e++) begin
      write_merge[e] = write_coalesce ? write_target[e] : (32'(write_tail) == e);
      write_new[e]   = !write_coalesce && (32'(write_tail) == e);
    end
  end

  // ---------------------------------------------------------------------------
  // EVENTS BY THREAD AND ENTRY
  // ---------------------------------------------------------------------------
  // Each event that names a thread or an entry is decoded once, so the next
  // state of every entry is formed from its own enables.
  logic [NumThreads-1:0] write_at;
  logic [NumThreads-1:0] result_at;
  logic [NumThreads-1:0] done_at;
  logic [NumThreads-1:0] own_accept_at;
  logic [NumThreads-1:0] drain_accept_at;
  logic [NumThreads-1:0] abort_at;
  entry_mask_t result_entry_at;
  entry_mask_t done_entry_at;
  entry_mask_t own_entry_at;
  entry_mask_t drain_entry_at;
  entry_mask_t abort_entry_at;
  entry_mask_t result_line_match;
  logic result_backoff;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      write_at[t] = sb_write_valid_i && (32'(write_thread) == t);
      result_at[t] = sb_own_result_valid_i && (32'(result_thread) == t);
      done_at[t] = sb_drain_done_valid_i && (32'(done_thread) == t);
      own_accept_at[t] = own_accept && (32'(own_thread) == t);
      drain_accept_at[t] = drain_accept && (32'(drain_thread) == t);
      abort_at[t] = sb_drain_abort_valid_i && (32'(abort_thread) == t);
    end
    for (int unsigned e = 0; e < SbDepth; e++) begin
      result_entry_at[e] = (32'(result_entry) == e);
      done_entry_at[e] = (32'(done_entry) == e);
      own_entry_at[e] = (32'(own_entry) == e);
      drain_entry_at[e] = (32'(drain_entry) == e);
      abort_entry_at[e] = (32'(abort_entry) == e);
      result_line_match[e] = valid_q[result_thread][e]
          && (line_q[result_thread][e] == sb_own_result_i.line);
    end
    result_backoff = !sb_own_result_requested_i
        && !(sb_own_set_valid_i && (sb_own_set_i.line == sb_own_result_i.line));
  end

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    freed_d = '0;
    full_d  = '0;
    empty_d = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned e = 0; e < SbDepth; e++) begin
        logic allocate;
        logic merge;
        logic merge_owned;
        logic set_hit;
        logic clear_hit;
        logic owned_written;
        logic owned_events;
        logic freed;

        allocate = write_at[t] && write_new[e];
        merge = write_at[t] && write_merge[e];
        merge_owned = merge && sb_write_i.owned;
        set_hit = sb_own_set_valid_i && valid_q[t][e] && (line_q[t][e] == sb_own_set_i.line);
        clear_hit = sb_own_clear_valid_i && valid_q[t][e] && owned_q[t][e]
            && (line_q[t][e][SetBits-1:0] == sb_own_clear_i.set[SetBits-1:0])
            && (way_q[t][e] == sb_own_clear_i.way);
        freed = done_at[t] && done_entry_at[e];

        // Control bits. A clear wins over a set in the same cycle.
        valid_d[t][e] = (allocate || valid_q[t][e]) && !freed;

        owned_written = merge_owned || (owned_q[t][e] && !allocate);
        owned_events = !clear_hit && (set_hit || owned_written);
        owned_d[t][e] = owned_events && !freed;

        // The miss sent by a store brings ownership for every entry of its
        // thread on the line.
        requested_d[t][e] = requested_q[t][e] && !allocate;
        if (write_at[t] && (write_merge[e] || write_line_match[e]) && sb_write_i.own_requested
            && !owned_written) begin
          requested_d[t][e] = 1'b1;
        end
        if (set_hit) requested_d[t][e] = 1'b0;
        if (result_at[t] && sb_own_result_requested_i && result_line_match[e] && !owned_events) begin
          requested_d[t][e] = 1'b1;
        end
        if (freed) requested_d[t][e] = 1'b0;

        pending_d[t][e] = pending_q[t][e] && !allocate;
        if (own_accept_at[t] && own_entry_at[e]) pending_d[t][e] = 1'b1;
        if ((result_at[t] && result_entry_at[e]) || freed) pending_d[t][e] = 1'b0;

        draining_d[t][e] = draining_q[t][e] && !allocate;
        if (drain_accept_at[t] && drain_entry_at[e]) draining_d[t][e] = 1'b1;
        if ((abort_at[t] && abort_entry_at[e]) || freed) draining_d[t][e] = 1'b0;

        // Payload
        line_d[t][e] = allocate ? sb_write_i.line : line_q[t][e];
        word_d[t][e] = allocate ? sb_write_i.word : word_q[t][e];
        if (set_hit) begin
          way_d[t][e] = sb_own_set_i.way;
        end else if (allocate || merge_owned) begin
          way_d[t][e] = sb_write_i.way;
        end else begin
          way_d[t][e] = way_q[t][e];
        end
        for (int unsigned b = 0; b < WordBytes; b++) begin
          logic take;
          take = merge && sb_write_i.mask[b];
          if (take) begin
            data_d[t][e][8*b+:8] = sb_write_i.data[8*b+:8];
          end else if (allocate) begin
            data_d[t][e][8*b+:8] = '0;
          end else begin
            data_d[t][e][8*b+:8] = data_q[t][e][8*b+:8];
          end
          mask_d[t][e][b] = take || (mask_q[t][e][b] && !allocate);
        end
      end

      // Registered on its own, so the ownership lookup offer that the arbiter
      // takes in the same cycle starts from flops.
      lookup_d[t] = valid_d[t] & ~owned_d[t] & ~requested_d[t] & ~pending_d[t] & ~draining_d[t];

      // Pointers, counts and the lookup backoff
      head_d[t]   = done_at[t] ? next_entry(head_q[t]) : head_q[t];
      count_d[t]  = count_q[t] + count_t'(write_at[t] && !write_coalesce) - count_t'(done_at[t]);
      if (result_at[t] && result_backoff) begin
        backoff_d[t] = BackoffCycles;
      end else if (backoff_q[t] != '0) begin
        backoff_d[t] = backoff_q[t] - 1'b1;
      end else begin
        backoff_d[t] = backoff_q[t];
      end
      if (done_at[t]) freed_d[t] = 1'b1;
      full_d[t]  = (32'(count_d[t]) == SbDepth);
      empty_d[t] = (count_d[t] == '0);
    end
  end

  // Waiting time of each thread's drainable head
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      if (!drain_candidate[t] || drain_accept_at[t]) begin
        wait_d[t] = '0;
      end else if (32'(wait_q[t]) < SideForceCycles) begin
        wait_d[t] = wait_q[t] + 1'b1;
      end else begin
        wait_d[t] = wait_q[t];
      end
    end
  end

  assign own_rr_d = sb_own_valid_o ? next_thread(own_thread) : own_rr_q;

  // ROOM WAIT
  // An ownership request needs MqMinFreeEntries free in its thread's miss
  // queue. A lookup that failed without them is not repeated until they are
  // free, so a thread whose misses wait for write-back buffers keeps its
  // lookups off the main slot, which they would take from the core.
  logic [NumThreads-1:0] own_room;
  logic [NumThreads-1:0] room_wait_d;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      own_room[t] = mq_free_i[t] >= mq_count_t'(MqMinFreeEntries);
      if (own_room[t]) room_wait_d[t] = 1'b0;
      else if (result_at[t] && result_backoff) room_wait_d[t] = 1'b1;
      else room_wait_d[t] = room_wait_q[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_wait_q <= '0;
    end else begin
      room_wait_q <= room_wait_d;
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumThreads; t++) begin
        valid_q[t] <= '0;
        owned_q[t] <= '0;
        draining_q[t] <= '0;
        requested_q[t] <= '0;
        pending_q[t] <= '0;
        lookup_q[t] <= '0;
        head_q[t] <= '0;
        count_q[t] <= '0;
        wait_q[t] <= '0;
        backoff_q[t] <= '0;
      end
      offer_copy_q <= 1'b0;
      offer_q <= '0;
      own_rr_q <= '0;
      full_q <= '0;
      empty_q <= ThreadsPresent;
      freed_q <= '0;
    end else begin
      valid_q <= valid_d;
      owned_q <= owned_d;
      draining_q <= draining_d;
      requested_q <= requested_d;
      pending_q <= pending_d;
      lookup_q <= lookup_d;
      head_q <= head_d;
      count_q <= count_d;
      wait_q <= wait_d;
      backoff_q <= backoff_d;
      offer_copy_q <= offer_copy_d;
      offer_q <= offer_d;
      own_rr_q <= own_rr_d;
      full_q <= full_d;
      empty_q <= empty_d;
      freed_q <= freed_d;
    end
  end

  // Payload is not reset: every field is written when its entry is allocated.
  always_ff @(posedge clk_i) begin
    line_q <= line_d;
    word_q <= word_d;
    way_q  <= way_d;
    data_q <= data_d;
    mask_q <= mask_d;
  end

  assign sb_full_o  = full_q;
  assign sb_empty_o = empty_q;
  assign sb_freed_o = freed_q;

  // The clear names its line by set and way, and the set by its line. A
  // small build reads only the low bits of thread and entry numbers.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{sb_own_set_i.set, sb_own_clear_i.line, sb_own_clear_i.set,
                           sb_fwd_thread_i, sb_write_i.thread, sb_drain_done_thread_i,
                           sb_drain_done_entry_i, sb_drain_abort_thread_i, sb_drain_abort_entry_i,
                           sb_own_result_i.thread, sb_own_result_i.entry};
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(WriteHasRoom,
               sb_write_valid_i |-> write_coalesce || (32'(count_q[write_thread]) < SbDepth))
  `MKL1_ASSERT(DoneNotEmpty, sb_drain_done_valid_i |-> count_q[done_thread] != '0)
  `MKL1_ASSERT(
      DoneIsDrainingHead,
      sb_drain_done_valid_i |-> (done_entry == head_q[done_thread]) && draining_q[done_thread][done_entry])
  `MKL1_ASSERT(AbortIsDraining, sb_drain_abort_valid_i |-> draining_q[abort_thread][abort_entry])
  `MKL1_ASSERT(
      DoneAndAbortApart,
      !(sb_drain_done_valid_i && sb_drain_abort_valid_i && (sb_drain_done_thread_i == sb_drain_abort_thread_i)))
  `MKL1_ASSERT(OwnResultIsPending, sb_own_result_valid_i |-> pending_q[result_thread][result_entry])
  `MKL1_ASSERT(OneDrainPerThread, drain_accept |-> !(|draining_q[drain_thread]))
  `MKL1_ASSERT(OneYoungerPerWord, $onehot0(fwd_newer))
  `MKL1_ASSERT(OneWriteTarget, sb_write_valid_i |-> $onehot0(write_target))
  `MKL1_ASSERT(
      NoWriteToLeavingWord,
      sb_write_valid_i && drain_accept && (drain_thread == write_thread) |-> !write_word_match[drain_entry])
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread_checks
    `MKL1_ASSERT(CountInRange, 32'(count_q[t]) <= SbDepth)
    `MKL1_ASSERT(CountMatchesEntries, $countones(valid_q[t]) == 32'(count_q[t]))
    `MKL1_ASSERT(LookupMatchesEntries,
                 lookup_q[t] == (valid_q[t] & ~owned_q[t] & ~requested_q[t] & ~pending_q[t] & ~draining_q[t]))
  end
  `MKL1_ASSERT_KNOWN(DrainValidKnown, sb_drain_valid_o)
  `MKL1_ASSERT_KNOWN(DrainKnown, sb_drain_valid_o ? sb_drain_o : '0)
  `MKL1_ASSERT_KNOWN(OwnKnown, sb_own_valid_o ? sb_own_o : '0)
  `MKL1_ASSERT_KNOWN(LevelsKnown, {sb_full_o, sb_empty_o, sb_freed_o})
  `MKL1_ASSERT(RoomWaitNoLookup, sb_own_valid_o |-> !room_wait_q[own_thread])

endmodule
