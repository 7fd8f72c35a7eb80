// Formal harness of the stride prefetcher, comparing its ports with a stream table model.
module mkl1_formal_prefetch_unit
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = 2,
    parameter int unsigned NumMshrs = 2,
    parameter int unsigned MqDepth = DefMqDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input thread_mask_t enable_i,
    input distance_t    distance_i,

    input logic      train_valid_i,
    input pf_train_t train_i,

    input logic cand_ready_i,

    input mq_count_t   [MaxThreads-1:0] mq_free_i,
    input mshr_count_t                  mshr_spare_i,

    input logic    giveback_valid_i,
    input pf_req_t giveback_i
);

  `include "mkl1_assert.svh"

  localparam int unsigned Streams = PrefetchStreams;
  localparam int unsigned NumPairs = NumThreads * Streams;
  localparam int unsigned PairBits = $clog2(NumPairs);
  localparam int unsigned CountWidth = $clog2(PrefetchMaxDistance + 1);
  localparam int unsigned MinFreeMshrs = prefetch_min_free(NumMshrs);
  localparam int unsigned PointerWidth = StrideWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ConfidenceWidth-1:0] confidence_t;
  typedef logic signed [PointerWidth-1:0] pointer_t;
  typedef logic [PairBits-1:0] pair_t;

  localparam confidence_t ConfidenceMax = '1;

  typedef struct packed {
    logic        valid;
    ppn_t        page;
    page_line_t  last;
    stride_t     stride;
    confidence_t confidence;
    count_t      count;
    logic        store;
    pointer_t    pointer;     // last + (count + 1) * stride
  } stream_t;

  typedef struct packed {
    logic    stream;
    pf_req_t request;
  } candidate_t;

  // A take whose pass is in S1 or S2, with what has made it stale so far
  typedef struct packed {
    logic       valid;
    thread_id_t thread;
    logic       stream;
    logic       disabled;
    logic       new_stride;
    logic       new_page;
    logic       cancelled;
  } record_t;

  function automatic pointer_t widen(page_line_t line);
    return pointer_t'({2'b00, line});
  endfunction

  function automatic pointer_t widen_stride(stride_t stride);
    return {stride[StrideWidth-1], stride};
  endfunction

  function automatic logic names(record_t record, int unsigned thread, int unsigned stream);
    return record.valid && 32'(record.thread) == thread && 32'(record.stream) == stream;
  endfunction

  function automatic ppn_t page_of(line_addr_t line);
    return line[LineAddrWidth-1:PageLineWidth];
  endfunction

  // ---------------------------------------------------------------------------
  // UNIT
  // ---------------------------------------------------------------------------
  logic         cand_valid_o;
  pf_req_t      cand_o;
  thread_mask_t idle_o;

  mkl1_prefetch #(
      .NumThreads(NumThreads),
      .NumSets   (2),
      .NumWays   (2),
      .NumMshrs  (NumMshrs),
      .MqDepth   (MqDepth)
  ) u_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .distance_i      (distance_i),
      .train_valid_i   (train_valid_i),
      .train_i         (train_i),
      .cand_valid_o    (cand_valid_o),
      .cand_o          (cand_o),
      .cand_ready_i    (cand_ready_i),
      .idle_o          (idle_o),
      .mq_free_i       (mq_free_i),
      .mshr_spare_i    (mshr_spare_i),
      .giveback_valid_i(giveback_valid_i),
      .giveback_i      (giveback_i)
  );

  // ---------------------------------------------------------------------------
  // PORT HISTORY
  // ---------------------------------------------------------------------------
  // Takes as the ports show them, and the training event of the cycle before
  logic port_take;
  logic [2:1] port_take_q;
  pf_req_t [2:1] port_taken_q;
  logic event_valid_q;
  thread_id_t event_thread_q;
  line_addr_t event_line_q;
  logic event_store_q;

  assign port_take = cand_valid_o && cand_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_take_q    <= '0;
      port_taken_q   <= '0;
      event_valid_q  <= 1'b0;
      event_thread_q <= '0;
      event_line_q   <= '0;
      event_store_q  <= 1'b0;
    end else begin
      port_take_q    <= {port_take_q[1], port_take};
      port_taken_q   <= {port_taken_q[1], cand_o};
      event_valid_q  <= train_valid_i;
      event_thread_q <= train_i.thread;
      event_line_q   <= train_i.line;
      event_store_q  <= train_i.store;
    end
  end

  // Room holds from the rooms shown in the cycle before, less the takes of
  // the three cycles before, which are the passes in S0 to S2
  logic [MaxThreads-1:0] port_thread_held_d;
  logic [MaxThreads-1:0] port_thread_held_q;
  logic port_mshr_held_d;
  logic port_mshr_held_q;

  always_comb begin
    int unsigned passes;
    int unsigned thread_passes;
    passes = 32'(port_take) + 32'(port_take_q[1]) + 32'(port_take_q[2]);
    port_mshr_held_d = 32'(mshr_spare_i) < MinFreeMshrs + passes;
    port_thread_held_d = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      thread_passes = 32'(port_take && 32'(cand_o.thread) == t)
          + 32'(port_take_q[1] && 32'(port_taken_q[1].thread) == t)
          + 32'(port_take_q[2] && 32'(port_taken_q[2].thread) == t);
      port_thread_held_d[t] = 32'(mq_free_i[t]) < MqMinFreeEntries + thread_passes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_thread_held_q <= '0;
      port_mshr_held_q   <= 1'b0;
    end else begin
      port_thread_held_q <= port_thread_held_d;
      port_mshr_held_q   <= port_mshr_held_d;
    end
  end

  // ---------------------------------------------------------------------------
  // PORT RULES
  // ---------------------------------------------------------------------------
  // One reset, in the first cycle. A give-back comes only in the S2 cycle of
  // a take and repeats its thread and line.
  logic enable_legal;
  logic distance_legal;
  logic train_legal;
  logic rooms_legal;
  logic giveback_legal;

  always_comb begin
    enable_legal = enable_i[MaxThreads-1:NumThreads] == '0;
    distance_legal = distance_i >= distance_t'(1) && distance_i <= distance_t'(PrefetchMaxDistance);
    train_legal = !train_valid_i || 32'(train_i.thread) < NumThreads;
    rooms_legal = 32'(mshr_spare_i) <= NumMshrs;
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      rooms_legal &= 32'(mq_free_i[t]) <= MqDepth;
    end
    giveback_legal = !giveback_valid_i || (port_take_q[2]
        && giveback_i.thread == port_taken_q[2].thread && giveback_i.line == port_taken_q[2].line);
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (enable_legal);
    assume (distance_legal);
    assume (train_legal);
    assume (rooms_legal);
    assume (giveback_legal);
  end

`ifdef MKL1_UNIT_NARROW
  // A failure found with fewer free inputs is still a run of the full harness
  always_comb begin
    assume (!train_valid_i || train_i.thread == '0);
    assume (train_i.line[LineAddrWidth-1:PageLineWidth+1] == '0);
  end
`endif
`else
  `MKL1_ASSUME(EnableLegal, enable_legal)
  `MKL1_ASSUME(DistanceLegal, distance_legal)
  `MKL1_ASSUME(TrainLegal, train_legal)
  `MKL1_ASSUME(RoomsLegal, rooms_legal)
  `MKL1_ASSUME(GivebackLegal, giveback_legal)
`endif

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // ---------------------------------------------------------------------------
  // The stream table as Marikina-L1D unit interfaces, section Prefetcher,
  // gives it. Its eight-bit pointer holds every value, since a pointer never
  // lies more than one stride outside the page.
  stream_t model_stream_q[MaxThreads][Streams];
  logic [MaxThreads-1:0] model_older_q;
  logic [MaxThreads-1:0] model_full_q;
  candidate_t [MaxThreads-1:0] model_candidate_q;
  pair_t model_fill_pointer_q;
  thread_id_t model_offer_pointer_q;
  record_t model_record1_q;
  record_t model_record2_q;
  logic [MaxThreads-1:0] model_thread_held_q;
  logic model_mshr_held_q;

  // ---------------------------------------------------------------------------
  // MODEL OFFER
  // ---------------------------------------------------------------------------
  logic [MaxThreads-1:0] model_offerable;
  logic model_offer_valid;
  thread_id_t model_offer_thread;
  pf_req_t model_offer;
  logic model_take_stream;
  logic model_take;

  always_comb begin
    model_offerable = model_full_q & ~model_thread_held_q & {MaxThreads{!model_mshr_held_q}};
    model_offer_valid = 1'b0;
    model_offer_thread = '0;
    for (int t = NumThreads - 1; t >= 0; t--) begin
      if (model_offerable[t]) begin
        model_offer_valid  = 1'b1;
        model_offer_thread = thread_id_t'(t);
      end
    end
    for (int t = NumThreads - 1; t >= 0; t--) begin
      if (model_offerable[t] && thread_id_t'(t) >= model_offer_pointer_q) begin
        model_offer_thread = thread_id_t'(t);
      end
    end
    model_offer = model_candidate_q[model_offer_thread].request;
    model_take_stream = model_candidate_q[model_offer_thread].stream;
    model_take = model_offer_valid && cand_ready_i;
  end

  // ---------------------------------------------------------------------------
  // MODEL TRAINING
  // ---------------------------------------------------------------------------
  logic [MaxThreads-1:0] event_on;  // an event of the enabled thread is applied
  logic [MaxThreads-1:0] event_of;  // an event of the thread is registered
  ppn_t event_page;
  page_line_t event_offset;
  logic [MaxThreads-1:0][Streams-1:0] event_hit;
  logic [MaxThreads-1:0][Streams-1:0] new_stride;
  logic [MaxThreads-1:0][Streams-1:0] new_page;
  logic [MaxThreads-1:0][Streams-1:0] renew;
  logic [MaxThreads-1:0][Streams-1:0] match;
  logic [MaxThreads-1:0] event_target;
  stride_t delta[MaxThreads][Streams];

  assign event_page   = page_of(event_line_q);
  assign event_offset = event_line_q[PageLineWidth-1:0];

  always_comb begin
    logic victim;
    event_on = '0;
    event_of = '0;
    event_hit = '0;
    new_stride = '0;
    new_page = '0;
    match = '0;
    event_target = '0;
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        delta[t][s] = '0;
      end
    end

    for (int unsigned t = 0; t < NumThreads; t++) begin
      event_of[t] = event_valid_q && 32'(event_thread_q) == t;
      event_on[t] = event_of[t] && enable_i[t];
      for (int unsigned s = 0; s < Streams; s++) begin
        event_hit[t][s] = model_stream_q[t][s].valid && model_stream_q[t][s].page == event_page;
        delta[t][s] = stride_t'({1'b0, event_offset}) - stride_t'({1'b0, model_stream_q[t][s].last});
      end

      // Entry 0 if empty, then entry 1, else the older one
      if (!model_stream_q[t][0].valid) begin
        victim = 1'b0;
      end else if (!model_stream_q[t][1].valid) begin
        victim = 1'b1;
      end else begin
        victim = model_older_q[t];
      end
      event_target[t] = (event_hit[t] != '0) ? event_hit[t][1] : victim;

      for (int unsigned s = 0; s < Streams; s++) begin
        if (event_on[t] && event_hit[t][s] && delta[t][s] != '0) begin
          match[t][s] = delta[t][s] == model_stream_q[t][s].stride;
          new_stride[t][s] = delta[t][s] != model_stream_q[t][s].stride;
        end
        new_page[t][s] = event_on[t] && event_hit[t] == '0 && victim == 1'(s);
      end
    end
    renew = new_stride | new_page;
  end

  // ---------------------------------------------------------------------------
  // MODEL GIVE-BACK
  // ---------------------------------------------------------------------------
  // The give-back of S2 belongs to the take of two cycles before, and the
  // record names its entry.
  logic giveback_shown;
  thread_id_t giveback_thread;
  logic giveback_stream;
  stream_t giveback_entry;
  logic giveback_disabled;
  logic giveback_new_stride;
  logic giveback_new_page;
  logic giveback_cancelled;
  logic giveback_stale;
  logic giveback_apply;  // lowers its entry's count
  logic giveback_zero;  // not stale, but nothing is left ahead
  logic [MaxThreads-1:0][Streams-1:0] given_back;

  always_comb begin
    giveback_shown = giveback_valid_i && model_record2_q.valid;
    giveback_thread = model_record2_q.thread;
    giveback_stream = model_record2_q.stream;
    giveback_entry = '0;
    given_back = '0;
    giveback_new_stride = model_record2_q.new_stride;
    giveback_new_page = model_record2_q.new_page;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        if (32'(giveback_thread) == t && giveback_stream == 1'(s)) begin
          giveback_entry = model_stream_q[t][s];
          giveback_new_stride |= new_stride[t][s];
          giveback_new_page |= new_page[t][s];
        end
      end
    end
    giveback_disabled = model_record2_q.disabled || !enable_i[giveback_thread];
    giveback_cancelled = model_record2_q.cancelled;
    giveback_stale = giveback_disabled || giveback_new_stride || giveback_new_page
        || giveback_cancelled;
    giveback_apply = giveback_shown && !giveback_stale && giveback_entry.valid
        && giveback_entry.count != '0;
    giveback_zero = giveback_shown && !giveback_stale && !giveback_apply;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        given_back[t][s] = giveback_apply && 32'(giveback_thread) == t && giveback_stream == 1'(s);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MODEL CANDIDATE FILL
  // ---------------------------------------------------------------------------
  logic [NumPairs-1:0] eligible;
  logic fill_any;
  pair_t fill_pair;
  logic [MaxThreads-1:0] s2_pass;

  always_comb begin
    s2_pass = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      s2_pass[t] = model_record2_q.valid && 32'(model_record2_q.thread) == t;
    end

    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        eligible[t*Streams+s] = model_stream_q[t][s].valid
            && model_stream_q[t][s].confidence >= confidence_t'(PrefetchConfident)
            && model_stream_q[t][s].count < count_t'(distance_i)
            && model_stream_q[t][s].pointer >= pointer_t'(0)
            && model_stream_q[t][s].pointer < pointer_t'(1 << PageLineWidth)
            && enable_i[t] && !model_full_q[t] && !event_of[t] && !s2_pass[t];
      end
    end

    // First eligible pair at or after the fill pointer, else the lowest
    fill_any  = 1'b0;
    fill_pair = '0;
    for (int p = NumPairs - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        fill_any  = 1'b1;
        fill_pair = pair_t'(p);
      end
    end
    for (int p = NumPairs - 1; p >= 0; p--) begin
      if (eligible[p] && pair_t'(p) >= model_fill_pointer_q) begin
        fill_pair = pair_t'(p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MODEL NEXT STATE
  // ---------------------------------------------------------------------------
  stream_t model_stream_d[MaxThreads][Streams];
  logic [MaxThreads-1:0] model_older_d;
  logic [MaxThreads-1:0] model_full_d;
  candidate_t [MaxThreads-1:0] model_candidate_d;
  logic [MaxThreads-1:0] taken_here;
  logic [MaxThreads-1:0] spent;
  logic [MaxThreads-1:0] taken_back;  // emptied by a give-back while not taken
  logic [MaxThreads-1:0][Streams-1:0] counted;

  always_comb begin
    count_t base;
    logic waiting;
    logic fill_here;
    logic fill_stream;
    pointer_t stride;

    model_older_d = model_older_q;
    model_full_d = '0;
    model_candidate_d = model_candidate_q;
    taken_here = '0;
    spent = '0;
    taken_back = '0;
    counted = '0;
    for (int unsigned t = 0; t < MaxThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        model_stream_d[t][s] = model_stream_q[t][s];
      end
    end

    for (int unsigned t = 0; t < NumThreads; t++) begin
      taken_here[t] = model_take && 32'(model_offer_thread) == t;

      // Entries
      for (int unsigned s = 0; s < Streams; s++) begin
        counted[t][s] = taken_here[t] && model_take_stream == 1'(s) && !given_back[t][s];
        base = model_stream_q[t][s].count + count_t'(counted[t][s]) - count_t'(given_back[t][s]);
        stride = widen_stride(model_stream_q[t][s].stride);
        if (counted[t][s]) begin
          model_stream_d[t][s].pointer = model_stream_q[t][s].pointer + stride;
        end else if (given_back[t][s]) begin
          model_stream_d[t][s].pointer = model_stream_q[t][s].pointer - stride;
        end
        if (!enable_i[t]) begin
          model_stream_d[t][s].valid = 1'b0;
        end else if (renew[t][s]) begin
          model_stream_d[t][s].valid = 1'b1;
          model_stream_d[t][s].page = event_page;
          model_stream_d[t][s].last = event_offset;
          model_stream_d[t][s].stride = new_stride[t][s] ? delta[t][s] : '0;
          model_stream_d[t][s].confidence = '0;
          model_stream_d[t][s].count = '0;
          model_stream_d[t][s].store = event_store_q;
          model_stream_d[t][s].pointer = widen(event_offset)
              + (new_stride[t][s] ? widen_stride(delta[t][s]) : '0);
        end else if (match[t][s]) begin
          model_stream_d[t][s].last = event_offset;
          model_stream_d[t][s].store = event_store_q;
          if (model_stream_q[t][s].confidence != ConfidenceMax) begin
            model_stream_d[t][s].confidence = model_stream_q[t][s].confidence + confidence_t'(1);
          end
          model_stream_d[t][s].count = (base == '0) ? '0 : base - count_t'(1);

          // A demand on the line asked for next spends it, so the entry
          // asks next for the line one stride past the demand.
          if (base == '0) begin
            model_stream_d[t][s].pointer = widen(event_offset) + stride;
          end
        end else begin
          model_stream_d[t][s].count = base;
        end
      end
      if (event_on[t]) begin
        model_older_d[t] = !event_target[t];
      end

      // Candidate register
      waiting = model_candidate_q[t].stream;
      spent[t] = model_full_q[t] && !taken_here[t] && match[t][waiting]
          && model_stream_q[t][waiting].count == '0;
      taken_back[t] = model_full_q[t] && !taken_here[t] && given_back[t][waiting];
      fill_here = fill_any && 32'(fill_pair) / Streams == t;
      fill_stream = fill_pair[0];
      model_full_d[t] = enable_i[t] && !taken_here[t]
          && ((model_full_q[t] && !renew[t][waiting] && !given_back[t][waiting] && !spent[t])
              || fill_here);
      if (fill_here) begin
        model_candidate_d[t].stream = fill_stream;
        model_candidate_d[t].request.thread = thread_id_t'(t);
        model_candidate_d[t].request.line = {
          model_stream_q[t][fill_stream].page,
          model_stream_q[t][fill_stream].pointer[PageLineWidth-1:0]
        };
        model_candidate_d[t].request.write = model_stream_q[t][fill_stream].store;
      end
    end
  end

  // Take records and room holds
  record_t model_record1_d;
  record_t model_record2_d;
  logic [MaxThreads-1:0] model_thread_held_d;
  logic model_mshr_held_d;

  always_comb begin
    int unsigned passes;
    int unsigned thread_passes;

    model_record1_d = '0;
    model_record1_d.valid = model_take;
    model_record1_d.thread = model_offer_thread;
    model_record1_d.stream = model_take_stream;
    model_record1_d.disabled = !enable_i[model_offer_thread];
    model_record2_d = model_record1_q;
    model_record2_d.disabled |= !enable_i[model_record1_q.thread];
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        if (32'(model_offer_thread) == t && model_take_stream == 1'(s)) begin
          model_record1_d.new_stride = new_stride[t][s];
          model_record1_d.new_page = new_page[t][s];
          model_record1_d.cancelled = given_back[t][s];
        end
        if (32'(model_record1_q.thread) == t && model_record1_q.stream == 1'(s)) begin
          model_record2_d.new_stride |= new_stride[t][s];
          model_record2_d.new_page |= new_page[t][s];
        end
      end
    end

    passes = 32'(model_take) + 32'(model_record1_q.valid) + 32'(model_record2_q.valid);
    model_mshr_held_d = 32'(mshr_spare_i) < MinFreeMshrs + passes;
    model_thread_held_d = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      thread_passes = 32'(taken_here[t])
          + 32'(model_record1_q.valid && 32'(model_record1_q.thread) == t)
          + 32'(model_record2_q.valid && 32'(model_record2_q.thread) == t);
      model_thread_held_d[t] = 32'(mq_free_i[t]) < MqMinFreeEntries + thread_passes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        for (int unsigned s = 0; s < Streams; s++) begin
          model_stream_q[t][s] <= '0;
        end
      end
      model_older_q <= '0;
      model_full_q <= '0;
      model_candidate_q <= '0;
      model_fill_pointer_q <= '0;
      model_offer_pointer_q <= '0;
      model_record1_q <= '0;
      model_record2_q <= '0;
      model_thread_held_q <= '0;
      model_mshr_held_q <= 1'b0;
    end else begin
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        for (int unsigned s = 0; s < Streams; s++) begin
          model_stream_q[t][s] <= model_stream_d[t][s];
        end
      end
      model_older_q <= model_older_d;
      model_full_q <= model_full_d;
      model_candidate_q <= model_candidate_d;
      if (fill_any) begin
        model_fill_pointer_q <= (32'(fill_pair) == NumPairs - 1) ? '0 : fill_pair + pair_t'(1);
      end
      if (model_take) begin
        model_offer_pointer_q <= (32'(model_offer_thread) == NumThreads - 1) ? '0
            : model_offer_thread + thread_id_t'(1);
      end
      model_record1_q <= model_record1_d;
      model_record2_q <= model_record2_d;
      model_thread_held_q <= model_thread_held_d;
      model_mshr_held_q <= model_mshr_held_d;
    end
  end

  // ---------------------------------------------------------------------------
  // GIVEN-BACK LINES
  // ---------------------------------------------------------------------------
  // An applied give-back opens a watch on its line for its entry, unless an
  // event of the thread lands in the same cycle, which may spend the line.
  // The watch closes at the next take of the entry's page, at an event of the
  // thread, or when the thread is disabled.
  logic [MaxThreads-1:0][Streams-1:0] returned_q;
  line_addr_t returned_line_q[MaxThreads][Streams];
  logic [MaxThreads-1:0][Streams-1:0] returned_open;
  logic [MaxThreads-1:0][Streams-1:0] returned_close;
  logic [MaxThreads-1:0][Streams-1:0] returned_retaken;

  always_comb begin
    returned_open = '0;
    returned_close = '0;
    returned_retaken = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        returned_open[t][s] = given_back[t][s] && !event_of[t];
        returned_retaken[t][s] = returned_q[t][s] && port_take && 32'(cand_o.thread) == t
            && page_of(cand_o.line) == page_of(returned_line_q[t][s]);
        returned_close[t][s] = returned_retaken[t][s] || event_of[t] || !enable_i[t];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        for (int unsigned s = 0; s < Streams; s++) begin
          returned_line_q[t][s] <= '0;
        end
      end
    end else begin
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        for (int unsigned s = 0; s < Streams; s++) begin
          if (returned_open[t][s]) begin
            returned_q[t][s] <= 1'b1;
            returned_line_q[t][s] <= giveback_i.line;
          end else if (returned_close[t][s]) begin
            returned_q[t][s] <= 1'b0;
          end
        end
      end
    end
  end

  // Threads that have had a give-back ignored, by reason
  logic [MaxThreads-1:0] seen_disabled_q;
  logic [MaxThreads-1:0] seen_renewed_q;
  logic [MaxThreads-1:0] seen_cancelled_q;
  logic [MaxThreads-1:0] seen_zero_q;
  thread_mask_t giveback_mask;

  assign giveback_mask = giveback_shown ? thread_mask_t'(1) << giveback_thread : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_disabled_q  <= '0;
      seen_renewed_q   <= '0;
      seen_cancelled_q <= '0;
      seen_zero_q      <= '0;
    end else begin
      if (giveback_disabled) seen_disabled_q <= seen_disabled_q | giveback_mask;
      if (giveback_new_stride || giveback_new_page) begin
        seen_renewed_q <= seen_renewed_q | giveback_mask;
      end
      if (giveback_cancelled) seen_cancelled_q <= seen_cancelled_q | giveback_mask;
      if (giveback_zero) seen_zero_q <= seen_zero_q | giveback_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // LEMMAS
  // ---------------------------------------------------------------------------
  // The unit holds the model's state. Only this lemma reads the unit's
  // registers, and the induction needs it, because the properties at the
  // ports do not carry enough of the state to be inductive alone. Fields of
  // an empty entry, register or record take no part.
  logic model_tracks_unit;

  always_comb begin
    stream_t unit_stream;
    logic live;

    model_tracks_unit = 32'(u_unit.fill_pointer_q) == 32'(model_fill_pointer_q)
        && u_unit.offer_pointer_q == model_offer_pointer_q
        && u_unit.mshr_held_q == model_mshr_held_q
        && u_unit.train_select_q == (event_valid_q ? thread_mask_t'(1) << event_thread_q : '0)
        && (!event_valid_q
            || (u_unit.train_line_q == event_line_q && u_unit.train_store_q == event_store_q));

    live = !(model_record1_q.disabled || model_record1_q.new_stride || model_record1_q.new_page
        || model_record1_q.cancelled);
    model_tracks_unit &= u_unit.s1_take_q.valid == model_record1_q.valid
        && (!model_record1_q.valid || (u_unit.s1_take_q.thread == model_record1_q.thread
            && u_unit.s1_take_q.stream == model_record1_q.stream && u_unit.s1_take_q.live == live));
    live = !(model_record2_q.disabled || model_record2_q.new_stride || model_record2_q.new_page
        || model_record2_q.cancelled);
    model_tracks_unit &= u_unit.s2_take_q.valid == model_record2_q.valid
        && (!model_record2_q.valid || (u_unit.s2_take_q.thread == model_record2_q.thread
            && u_unit.s2_take_q.stream == model_record2_q.stream && u_unit.s2_take_q.live == live));

    for (int unsigned t = 0; t < NumThreads; t++) begin
      model_tracks_unit &= u_unit.older_q[t] == model_older_q[t]
          && u_unit.full_q[t] == model_full_q[t]
          && u_unit.thread_held_q[t] == model_thread_held_q[t]
          && (!model_full_q[t] || u_unit.candidate_q[t] == model_candidate_q[t]);
      for (int unsigned s = 0; s < Streams; s++) begin
        unit_stream = u_unit.stream_q[t][s];
        model_tracks_unit &= unit_stream.valid == model_stream_q[t][s].valid
            && (!model_stream_q[t][s].valid || unit_stream == model_stream_q[t][s]);
      end
    end
  end

  // The model keeps its own rules, and the port history its takes. An entry
  // keeps its pointer at last + (count + 1) * stride and its count within the
  // largest distance. A waiting candidate is its entry's next line, in the
  // page and below the largest distance. A thread's entries hold different
  // pages, and a thread whose take is in S1 has an empty register. An open
  // watch names its entry's next line while every take of that entry still in
  // the pipeline met the give-back.
  logic history_consistent;
  logic entries_consistent;
  logic watch_consistent;
  logic model_consistent;

  always_comb begin
    logic waiting;
    logic [15:0] product;

    history_consistent = port_take_q[1] == model_record1_q.valid
        && port_take_q[2] == model_record2_q.valid
        && (!model_record1_q.valid || port_taken_q[1].thread == model_record1_q.thread)
        && (!model_record2_q.valid || port_taken_q[2].thread == model_record2_q.thread)
        && port_mshr_held_q == model_mshr_held_q;
    entries_consistent = 1'b1;
    watch_consistent = 1'b1;

    for (int unsigned t = 0; t < NumThreads; t++) begin
      waiting = model_candidate_q[t].stream;
      history_consistent &= port_thread_held_q[t] == model_thread_held_q[t];
      entries_consistent &= (!model_full_q[t] || (model_stream_q[t][waiting].valid
              && model_stream_q[t][waiting].confidence >= confidence_t'(PrefetchConfident)
              && 32'(model_stream_q[t][waiting].count) < PrefetchMaxDistance
              && model_stream_q[t][waiting].pointer >= pointer_t'(0)
              && model_stream_q[t][waiting].pointer < pointer_t'(1 << PageLineWidth)
              && model_candidate_q[t].request.line == {
                model_stream_q[t][waiting].page,
                model_stream_q[t][waiting].pointer[PageLineWidth-1:0]
              }
              && 32'(model_candidate_q[t].request.thread) == t))
          && !(model_stream_q[t][0].valid && model_stream_q[t][1].valid
               && model_stream_q[t][0].page == model_stream_q[t][1].page)
          && !(model_record1_q.valid && 32'(model_record1_q.thread) == t && model_full_q[t]);

      for (int unsigned s = 0; s < Streams; s++) begin
        product = 16'({1'b0, model_stream_q[t][s].last})
            + (16'(model_stream_q[t][s].count) + 16'(1))
              * 16'(signed'(model_stream_q[t][s].stride));
        entries_consistent &= !model_stream_q[t][s].valid
            || (32'(model_stream_q[t][s].count) <= PrefetchMaxDistance
                && model_stream_q[t][s].pointer == pointer_t'(product)
                && !(model_stream_q[t][s].confidence != '0 && model_stream_q[t][s].stride == '0));
        if (returned_q[t][s]) begin
          watch_consistent &= model_stream_q[t][s].valid
              && model_stream_q[t][s].page == page_of(returned_line_q[t][s])
              && model_stream_q[t][s].pointer == widen(returned_line_q[t][s][PageLineWidth-1:0]);
          watch_consistent &= !(model_full_q[t] && waiting == 1'(s))
              || model_candidate_q[t].request.line == returned_line_q[t][s];
          watch_consistent &= !names(model_record1_q, t, s) || model_record1_q.cancelled;
          watch_consistent &= !names(model_record2_q, t, s) || model_record2_q.cancelled;
        end
      end
    end
    model_consistent = history_consistent && entries_consistent && watch_consistent;
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  logic offer_has_room;
  logic unit_matches;
  logic [MaxThreads-1:0] thread_matches;
  logic returned_kept;
  logic returned_offered;

  always_comb begin
    logic unit_shows;
    logic model_shows;

    offer_has_room = !cand_valid_o
        || (!port_mshr_held_q && !port_thread_held_q[cand_o.thread]);

    unit_matches = cand_valid_o == model_offer_valid
        && (!cand_valid_o || cand_o == model_offer)
        && idle_o[NumThreads-1:0] == ~model_full_q[NumThreads-1:0];

    thread_matches = '1;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      unit_shows = cand_valid_o && 32'(cand_o.thread) == t;
      model_shows = model_offer_valid && 32'(model_offer_thread) == t;
      thread_matches[t] = unit_shows == model_shows && (!unit_shows || cand_o == model_offer)
          && idle_o[t] == !model_full_q[t];
    end

    returned_kept = 1'b1;
    returned_offered = 1'b1;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        if (returned_q[t][s] && cand_valid_o && 32'(cand_o.thread) == t
            && page_of(cand_o.line) == page_of(returned_line_q[t][s])) begin
          returned_kept &= cand_o.line == returned_line_q[t][s];
        end
        if (returned_q[t][s] && model_offer_valid && 32'(model_offer_thread) == t
            && model_offer.line == returned_line_q[t][s]) begin
          returned_offered &= cand_valid_o && cand_o == model_offer;
        end
      end
    end
  end

  logic ignored_disabled_kept;
  logic ignored_renewed_kept;
  logic ignored_cancelled_kept;
  logic ignored_zero_kept;

  assign ignored_disabled_kept  = (seen_disabled_q & ~thread_matches) == '0;
  assign ignored_renewed_kept   = (seen_renewed_q & ~thread_matches) == '0;
  assign ignored_cancelled_kept = (seen_cancelled_q & ~thread_matches) == '0;
  assign ignored_zero_kept      = (seen_zero_q & ~thread_matches) == '0;

  // Cases reached
  logic reach_with_take;
  logic reach_with_match;
  logic reach_thread_held;
  logic reach_mshr_held;

  always_comb begin
    reach_with_take = 1'b0;
    reach_with_match = 1'b0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        reach_with_take |= given_back[t][s] && taken_here[t] && model_take_stream == 1'(s);
        reach_with_match |= given_back[t][s] && match[t][s];
      end
    end
    reach_thread_held = (model_full_q & model_thread_held_q) != '0 && !model_mshr_held_q;
    reach_mshr_held = model_full_q != '0 && model_mshr_held_q;
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
`ifdef FORMAL
`ifndef MKL1_UNIT_PROPS
  `define MKL1_UNIT_PROPS 16'hffff
`endif
`ifndef MKL1_UNIT_REACH
  `define MKL1_UNIT_REACH 16'hffff
`endif
  localparam logic [15:0] Groups = `MKL1_UNIT_PROPS;
  localparam logic [15:0] ReachCovers = `MKL1_UNIT_REACH;

  always_comb begin
    if (rst_ni) begin
      if (Groups[0]) OfferHasRoom : assert (offer_has_room);
      if (Groups[1]) UnitMatchesModel : assert (unit_matches);
      if (Groups[2]) GivebackLineKept : assert (returned_kept);
      if (Groups[3]) GivebackLineOffered : assert (returned_offered);
      if (Groups[4]) DisabledGivebackIgnored : assert (ignored_disabled_kept);
      if (Groups[5]) RenewedGivebackIgnored : assert (ignored_renewed_kept);
      if (Groups[6]) CancelledGivebackIgnored : assert (ignored_cancelled_kept);
      if (Groups[7]) ZeroCountGivebackIgnored : assert (ignored_zero_kept);
      if (Groups[8]) ModelTracksUnit : assert (model_tracks_unit);
      if (Groups[9]) ModelConsistent : assert (model_consistent);

      if (ReachCovers[0]) ReachGivebackApplied : cover (giveback_apply);
      if (ReachCovers[1]) ReachGivebackWithTake : cover (reach_with_take);
      if (ReachCovers[2]) ReachGivebackWithMatch : cover (reach_with_match);
      if (ReachCovers[3]) ReachCandidateTakenBack : cover (taken_back != '0);
      if (ReachCovers[4]) ReachLineTakenAgain : cover (returned_retaken != '0);
      if (ReachCovers[5]) ReachGivebackCountZero : cover (giveback_zero);
      if (ReachCovers[6]) ReachStaleDisabled : cover (giveback_shown && giveback_disabled);
      if (ReachCovers[7]) ReachStaleNewStride : cover (giveback_shown && giveback_new_stride);
      if (ReachCovers[8]) ReachStaleNewPage : cover (giveback_shown && giveback_new_page);
      if (ReachCovers[9]) ReachStaleCancelled : cover (giveback_shown && giveback_cancelled);
      if (ReachCovers[10]) ReachThreadHeld : cover (reach_thread_held);
      if (ReachCovers[11]) ReachMshrHeld : cover (reach_mshr_held);
    end
  end
`else
  `MKL1_ASSERT(OfferHasRoom, offer_has_room)
  `MKL1_ASSERT(UnitMatchesModel, unit_matches)
  `MKL1_ASSERT(GivebackLineKept, returned_kept)
  `MKL1_ASSERT(GivebackLineOffered, returned_offered)
  `MKL1_ASSERT(DisabledGivebackIgnored, ignored_disabled_kept)
  `MKL1_ASSERT(RenewedGivebackIgnored, ignored_renewed_kept)
  `MKL1_ASSERT(CancelledGivebackIgnored, ignored_cancelled_kept)
  `MKL1_ASSERT(ZeroCountGivebackIgnored, ignored_zero_kept)
  `MKL1_ASSERT(ModelTracksUnit, model_tracks_unit)
  `MKL1_ASSERT(ModelConsistent, model_consistent)
  `MKL1_COVER(ReachGivebackApplied, giveback_apply)
  `MKL1_COVER(ReachGivebackWithTake, reach_with_take)
  `MKL1_COVER(ReachGivebackWithMatch, reach_with_match)
  `MKL1_COVER(ReachCandidateTakenBack, taken_back != '0)
  `MKL1_COVER(ReachLineTakenAgain, returned_retaken != '0)
  `MKL1_COVER(ReachGivebackCountZero, giveback_zero)
  `MKL1_COVER(ReachStaleDisabled, giveback_shown && giveback_disabled)
  `MKL1_COVER(ReachStaleNewStride, giveback_shown && giveback_new_stride)
  `MKL1_COVER(ReachStaleNewPage, giveback_shown && giveback_new_page)
  `MKL1_COVER(ReachStaleCancelled, giveback_shown && giveback_cancelled)
  `MKL1_COVER(ReachThreadHeld, reach_thread_held)
  `MKL1_COVER(ReachMshrHeld, reach_mshr_held)
`endif

endmodule
