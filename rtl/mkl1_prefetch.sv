// Per-thread stride prefetcher with two stream entries and one candidate register a thread.
module mkl1_prefetch
  import mkl1_pkg::*;
// Every unit takes the same count parameters, and this one needs only two.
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

    // Control from the registers
    input thread_mask_t enable_i,
    input distance_t    distance_i,

    // S2 training event
    input logic      train_valid_i,
    input pf_train_t train_i,

    // Candidate offered to the arbiter
    output logic    cand_valid_o,
    output pf_req_t cand_o,
    input  logic    cand_ready_i,

    output thread_mask_t idle_o,

    // Rooms as the miss queues register them
    input mq_count_t [MaxThreads-1:0] mq_free_i,
    input mshr_count_t mshr_spare_i,

    // Pass dropped for room in its S2
    input logic    giveback_valid_i,
    input pf_req_t giveback_i
);

  `include "mkl1_assert.svh"

  localparam int unsigned Streams = PrefetchStreams;
  localparam int unsigned NumPairs = NumThreads * Streams;
  localparam int unsigned StreamBits = $clog2(Streams);
  localparam int unsigned PairBits = ThreadIdWidth + StreamBits;
  localparam int unsigned CountWidth = $clog2(PrefetchMaxDistance + 1);
  localparam int unsigned PointerWidth = StrideWidth + 1;
  localparam int unsigned MinFreeMshrs = prefetch_min_free(NumMshrs);

  typedef logic [PairBits-1:0] pair_idx_t;
  typedef logic [StreamBits-1:0] stream_idx_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [ConfidenceWidth-1:0] confidence_t;
  typedef logic signed [PointerWidth-1:0] pointer_t;

  // The older bit names one of exactly two entries
  if (Streams != 2) begin : gen_streams_check
    $error("mkl1_prefetch: two stream entries a thread are required");
  end

  typedef struct packed {
    logic        valid;
    ppn_t        page;
    page_line_t  last;
    stride_t     stride;
    confidence_t confidence;
    count_t      count;       // lines taken ahead of last
    logic        store;
    pointer_t    pointer;     // last + (count + 1) * stride, may leave the page
  } stream_t;

  typedef struct packed {
    stream_idx_t stream;
    pf_req_t     request;
  } candidate_t;

  // A take whose pass is in S1 or S2
  typedef struct packed {
    logic        valid;
    logic        live;    // a give-back may still apply
    thread_id_t  thread;
    stream_idx_t stream;
  } take_record_t;

  localparam confidence_t ConfidenceMax = '1;

  stream_t stream_q[MaxThreads][Streams];
  logic [MaxThreads-1:0] older_q;  // stream to replace next
  logic [MaxThreads-1:0] full_q;  // candidate register holds a line
  candidate_t candidate_q[MaxThreads];
  pair_idx_t fill_pointer_q;
  thread_id_t offer_pointer_q;
  take_record_t s1_take_q;
  take_record_t s2_take_q;
  thread_mask_t thread_held_q;  // too little queue room for another pass
  logic mshr_held_q;  // too few spare MSHRs for another pass

  function automatic pointer_t widen(page_line_t line);
    return pointer_t'({2'b00, line});
  endfunction

  // ---------------------------------------------------------------------------
  // TRAINING REGISTER
  // ---------------------------------------------------------------------------
  // The thread is kept one-hot, so its entries are selected without a decode
  // in the cycle the event is applied.
  thread_mask_t train_select_q;
  line_addr_t train_line_q;
  logic train_store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_select_q <= '0;
      train_line_q   <= '0;
      train_store_q  <= 1'b0;
    end else begin
      train_select_q <= train_valid_i ? thread_mask_t'(1) << train_i.thread : '0;
      if (train_valid_i) begin
        train_line_q  <= train_i.line;
        train_store_q <= train_i.store;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OFFER
  // ---------------------------------------------------------------------------
  // A held register keeps its candidate and is passed over.
  logic [MaxThreads-1:0] offerable;
  logic offer_any;
  thread_id_t offer_thread;
  logic take;
  stream_idx_t take_stream;

  assign offerable = full_q & ~thread_held_q & {MaxThreads{!mshr_held_q}};

  always_comb begin
    // Lowest offerable register at or after the pointer, else the lowest
    offer_any = 1'b0;
    offer_thread = '0;
    for (int t = NumThreads - 1; t >= 0; t--) begin
      if (offerable[t]) begin
        offer_any = 1'b1;
        offer_thread = thread_id_t'(t);
      end
    end
    for (int t = NumThreads - 1; t >= 0; t--) begin
      if (offerable[t] && thread_id_t'(t) >= offer_pointer_q) begin
        offer_thread = thread_id_t'(t);
      end
    end
  end

  assign cand_valid_o = offer_any;
  assign cand_o = candidate_q[offer_thread].request;
  assign take = offer_any && cand_ready_i;
  assign take_stream = candidate_q[offer_thread].stream;

  // ---------------------------------------------------------------------------
  // TRAINING
  // ---------------------------------------------------------------------------
  // The registered event is compared with every entry at once, and the
  // entries of its thread form their trained values here. Counts and
  // pointers are settled per entry below, where takes and give-backs meet.
  ppn_t train_page;
  page_line_t train_line;
  logic train_apply;
  stream_t selected[Streams];
  logic older_selected;
  logic [Streams-1:0] train_hit;
  logic train_hit_any;
  stream_idx_t train_victim;
  stream_idx_t train_target;
  stride_t delta[Streams];
  logic [Streams-1:0] delta_same;
  stream_t trained[Streams];
  logic [Streams-1:0] train_renew;  // new stride or new page
  logic [Streams-1:0] train_match;  // delta equal to the stride

  assign train_page  = train_line_q[LineAddrWidth-1:PageLineWidth];
  assign train_line  = train_line_q[PageLineWidth-1:0];
  assign train_apply = |(train_select_q & enable_i);

  always_comb begin
    train_hit = '0;
    older_selected = 1'b0;
    for (int unsigned s = 0; s < Streams; s++) begin
      selected[s] = '0;
      for (int unsigned t = 0; t < NumThreads; t++) begin
        if (train_select_q[t]) begin
          selected[s] = selected[s] | stream_q[t][s];
          train_hit[s] = train_hit[s]
              || (stream_q[t][s].valid && stream_q[t][s].page == train_page);
        end
      end
    end
    for (int unsigned t = 0; t < NumThreads; t++) begin
      older_selected |= train_select_q[t] && older_q[t];
    end
    train_hit_any = |train_hit;

    // An empty entry, else the older one
    if (!selected[0].valid) begin
      train_victim = stream_idx_t'(0);
    end else if (!selected[1].valid) begin
      train_victim = stream_idx_t'(1);
    end else begin
      train_victim = stream_idx_t'(older_selected);
    end
    train_target = train_hit_any ? stream_idx_t'(train_hit[1]) : train_victim;

    for (int unsigned s = 0; s < Streams; s++) begin
      delta[s] = stride_t'($signed({1'b0, train_line}) - $signed({1'b0, selected[s].last}));
      delta_same[s] = delta[s] == selected[s].stride;

      if (train_hit[s]) begin
        train_renew[s] = train_apply && delta[s] != '0 && !delta_same[s];
        train_match[s] = train_apply && delta[s] != '0 && delta_same[s];
      end else begin
        train_renew[s] = train_apply && !train_hit_any && train_victim == stream_idx_t'(s);
        train_match[s] = 1'b0;
      end

      trained[s] = selected[s];
      trained[s].last = train_line;
      trained[s].store = train_store_q;
      if (!train_hit[s]) begin
        trained[s].valid = 1'b1;
        trained[s].page = train_page;
        trained[s].stride = '0;
        trained[s].confidence = '0;
        trained[s].count = '0;
        trained[s].pointer = widen(train_line);
      end else if (!delta_same[s]) begin
        trained[s].stride = delta[s];
        trained[s].confidence = '0;
        trained[s].count = '0;
        trained[s].pointer = widen(train_line) + pointer_t'(delta[s]);
      end else if (selected[s].confidence != ConfidenceMax) begin
        trained[s].confidence = selected[s].confidence + confidence_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GIVE-BACK
  // ---------------------------------------------------------------------------
  // The pass in S2 is the take of two cycles ago, so the record names its
  // entry. The give-back lowers the count only while the record is live, the
  // entry is not renewed in this cycle and its count is above zero. The
  // pass's own thread and line are checked against the record only.
  logic giveback_apply;
  logic unused_giveback;

  assign giveback_apply = giveback_valid_i && s2_take_q.valid && s2_take_q.live
      && enable_i[s2_take_q.thread]
      && !(train_select_q[s2_take_q.thread] && train_renew[s2_take_q.stream])
      && stream_q[s2_take_q.thread][s2_take_q.stream].valid
      && stream_q[s2_take_q.thread][s2_take_q.stream].count != '0;
  assign unused_giveback = ^giveback_i;

  // ---------------------------------------------------------------------------
  // CANDIDATE FILL
  // ---------------------------------------------------------------------------
  // Eligibility reads registers only. An event of the thread held in the
  // training register, or a pass of the thread in S2 that may give its line
  // back, blocks the thread's fill for that cycle.
  logic [NumPairs-1:0] eligible;
  thread_mask_t s2_thread;
  logic fill_any;
  pair_idx_t fill_pair;
  thread_id_t fill_thread;
  stream_idx_t fill_stream;

  always_comb begin
    s2_thread = '0;
    if (s2_take_q.valid) begin
      s2_thread[s2_take_q.thread] = 1'b1;
    end

    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        eligible[t*Streams+s] = stream_q[t][s].valid
            && stream_q[t][s].confidence >= confidence_t'(PrefetchConfident)
            && stream_q[t][s].count < count_t'(distance_i)
            && stream_q[t][s].pointer[PointerWidth-1:PageLineWidth] == '0
            && enable_i[t] && !full_q[t] && !train_select_q[t] && !s2_thread[t];
      end
    end

    fill_any  = 1'b0;
    fill_pair = '0;
    for (int p = NumPairs - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        fill_any  = 1'b1;
        fill_pair = pair_idx_t'(p);
      end
    end
    for (int p = NumPairs - 1; p >= 0; p--) begin
      if (eligible[p] && pair_idx_t'(p) >= fill_pointer_q) begin
        fill_pair = pair_idx_t'(p);
      end
    end
  end

  assign fill_thread = fill_pair[StreamBits+:ThreadIdWidth];
  assign fill_stream = stream_idx_t'(fill_pair);

  // ---------------------------------------------------------------------------
  // STREAM AND CANDIDATE REGISTERS
  // ---------------------------------------------------------------------------
  // Per entry the count moves by the take, the give-back and a stride match
  // together, and the pointer by at most one stride either way.
  logic [MaxThreads-1:0] filled;
  logic [MaxThreads-1:0][Streams-1:0] renewed;  // an applied event renews the entry
  logic [MaxThreads-1:0][Streams-1:0] given_back;  // the give-back lowers the count
  logic [MaxThreads-1:0] spent;  // a demand landed on the waiting candidate's line

  for (genvar t = 0; t < MaxThreads; t++) begin : gen_thread
    if (t < NumThreads) begin : gen_on
      logic take_here;
      logic fill_here;
      logic cancel;
      logic [Streams-1:0] matched;
      logic [Streams-1:0] counted;  // a take that raises the count
      logic [Streams-1:0] step_up;
      logic [Streams-1:0] step_down;
      stream_idx_t waiting;
      stream_t stream_d[Streams];
      count_t base[Streams];
      logic full_d;

      assign take_here = take && offer_thread == thread_id_t'(t);
      assign fill_here = fill_any && fill_thread == thread_id_t'(t);
      assign waiting   = candidate_q[t].stream;

      always_comb begin
        for (int unsigned s = 0; s < Streams; s++) begin
          renewed[t][s] = train_select_q[t] && train_renew[s];
          matched[s] = train_select_q[t] && train_match[s];
          given_back[t][s] = giveback_apply && s2_take_q.thread == thread_id_t'(t)
              && s2_take_q.stream == stream_idx_t'(s);
          counted[s] = take_here && take_stream == stream_idx_t'(s) && !given_back[t][s];

          // n + T - G, never below zero since G needs n above zero
          base[s] = stream_q[t][s].count;
          if (counted[s]) begin
            base[s] = base[s] + count_t'(1);
          end
          if (given_back[t][s]) begin
            base[s] = base[s] - count_t'(1);
          end

          // A match with nothing left ahead moves the pointer past the line
          step_up[s]   = counted[s] || (matched[s] && base[s] == '0 && !given_back[t][s]);
          step_down[s] = given_back[t][s] && !(matched[s] && base[s] == '0);

          stream_d[s]  = stream_q[t][s];
          if (!enable_i[t]) begin
            stream_d[s].valid = 1'b0;
          end else if (renewed[t][s]) begin
            stream_d[s] = trained[s];
          end else begin
            if (matched[s]) begin
              stream_d[s].last = trained[s].last;
              stream_d[s].store = trained[s].store;
              stream_d[s].confidence = trained[s].confidence;
              stream_d[s].count = base[s] == '0 ? '0 : base[s] - count_t'(1);
            end else begin
              stream_d[s].count = base[s];
            end
            if (step_up[s]) begin
              stream_d[s].pointer = stream_q[t][s].pointer + pointer_t'(stream_q[t][s].stride);
            end else if (step_down[s]) begin
              stream_d[s].pointer = stream_q[t][s].pointer - pointer_t'(stream_q[t][s].stride);
            end
          end
        end
      end

      // Renewed, given back, or spent by a demand on its own line
      assign spent[t] = full_q[t] && !take_here && matched[waiting]
          && stream_q[t][waiting].count == '0;
      assign cancel = renewed[t][waiting] || given_back[t][waiting] || spent[t];

      assign full_d = enable_i[t] && !take_here && ((full_q[t] && !cancel) || fill_here);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int unsigned s = 0; s < Streams; s++) begin
            stream_q[t][s] <= '0;
          end
          older_q[t] <= 1'b0;
          full_q[t] <= 1'b0;
          candidate_q[t] <= '0;
        end else begin
          for (int unsigned s = 0; s < Streams; s++) begin
            stream_q[t][s] <= stream_d[s];
          end
          if (train_select_q[t] && enable_i[t]) begin
            older_q[t] <= !train_target[0];
          end
          full_q[t] <= full_d;
          if (fill_here) begin
            candidate_q[t].stream <= fill_stream;
            candidate_q[t].request.thread <= thread_id_t'(t);
            candidate_q[t].request.line <= {
              stream_q[t][fill_stream].page, stream_q[t][fill_stream].pointer[PageLineWidth-1:0]
            };
            candidate_q[t].request.write <= stream_q[t][fill_stream].store;
          end
        end
      end

      assign idle_o[t] = !full_q[t];
      assign filled[t] = full_d && !full_q[t];
    end else begin : gen_off
      for (genvar s = 0; s < Streams; s++) begin : gen_stream
        assign stream_q[t][s] = '0;
      end
      assign older_q[t] = 1'b0;
      assign full_q[t] = 1'b0;
      assign candidate_q[t] = '0;
      assign idle_o[t] = 1'b0;
      assign filled[t] = 1'b0;
      assign renewed[t] = '0;
      assign given_back[t] = '0;
      assign spent[t] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // TAKE RECORD AND ROOM HOLDS
  // ---------------------------------------------------------------------------
  // The takes of this cycle and the two before are the passes in S0 to S2,
  // whose misses the registered rooms do not hold yet. The holds for the next
  // cycle count them against the rooms as shown now.
  take_record_t s1_take_d;
  take_record_t s2_take_d;
  thread_mask_t thread_held_d;
  logic mshr_held_d;

  always_comb begin
    s1_take_d.valid = take;
    s1_take_d.thread = offer_thread;
    s1_take_d.stream = take_stream;
    s1_take_d.live = take && enable_i[offer_thread] && !renewed[offer_thread][take_stream]
        && !given_back[offer_thread][take_stream];

    s2_take_d = s1_take_q;
    s2_take_d.live = s1_take_q.valid && s1_take_q.live && enable_i[s1_take_q.thread]
        && !renewed[s1_take_q.thread][s1_take_q.stream];
  end

  always_comb begin
    int unsigned passes;
    passes = 32'(s1_take_q.valid) + 32'(s2_take_q.valid) + 32'(take);
    mshr_held_d = 32'(mshr_spare_i) < MinFreeMshrs + passes;

    thread_held_d = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      int unsigned thread_passes;
      thread_passes = 32'(s1_take_q.valid && 32'(s1_take_q.thread) == t)
          + 32'(s2_take_q.valid && 32'(s2_take_q.thread) == t)
          + 32'(take && 32'(offer_thread) == t);
      thread_held_d[t] = 32'(mq_free_i[t]) < MqMinFreeEntries + thread_passes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_take_q     <= '0;
      s2_take_q     <= '0;
      thread_held_q <= '0;
      mshr_held_q   <= 1'b0;
    end else begin
      s1_take_q     <= s1_take_d;
      s2_take_q     <= s2_take_d;
      thread_held_q <= thread_held_d;
      mshr_held_q   <= mshr_held_d;
    end
  end

  // ---------------------------------------------------------------------------
  // ROUND ROBIN POINTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_pointer_q  <= '0;
      offer_pointer_q <= '0;
    end else begin
      if (fill_any) begin
        fill_pointer_q <= (32'(fill_pair) == NumPairs - 1) ? '0 : fill_pair + pair_idx_t'(1);
      end
      if (take) begin
        offer_pointer_q <= (32'(offer_thread) == NumThreads - 1) ? '0 : offer_thread + thread_id_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks across a clock edge compare with copies taken here, because
  // the lint simulator misreads $stable and $past inside generate loops.
  distance_t fill_distance_q[MaxThreads][Streams];  // distance at each entry's last fill
  logic [MaxThreads-1:0] kept;
  logic [MaxThreads-1:0] kept_q;
  candidate_t [MaxThreads-1:0] candidate_was_q;
  thread_mask_t disabled_q;
  logic take_q;
  logic fill_q;
  logic offer_kept_q;
  int unsigned offer_next_q;
  int unsigned fill_next_q;
  line_addr_t s1_line_q;  // lines of the recorded takes
  line_addr_t s2_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        for (int unsigned s = 0; s < Streams; s++) begin
          fill_distance_q[t][s] <= '0;
        end
        candidate_was_q[t] <= '0;
      end
      kept_q <= '0;
      disabled_q <= '0;
      take_q <= 1'b0;
      fill_q <= 1'b0;
      offer_kept_q <= 1'b0;
      offer_next_q <= 0;
      fill_next_q <= 0;
      s1_line_q <= '0;
      s2_line_q <= '0;
    end else begin
      if (fill_any) begin
        fill_distance_q[fill_thread][fill_stream] <= distance_i;
      end
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        candidate_was_q[t] <= candidate_q[t];
      end
      kept_q <= kept;
      disabled_q <= ~enable_i & thread_mask_t'((1 << NumThreads) - 1);
      take_q <= take;
      fill_q <= fill_any;
      offer_kept_q <= cand_valid_o && !cand_ready_i && kept == full_q;
      offer_next_q <= (32'(offer_thread) + 1) % NumThreads;
      fill_next_q <= (32'(fill_pair) + 1) % NumPairs;
      s1_line_q <= cand_o.line;
      s2_line_q <= s1_line_q;
    end
  end

  logic [MaxThreads-1:0] page_twice;
  logic [MaxThreads-1:0] candidate_bad;
  logic [MaxThreads-1:0] candidate_moved;
  logic [MaxThreads-1:0] pointer_bad;
  logic [MaxThreads-1:0] count_bad;
  logic [MaxThreads-1:0] stride_bad;
  logic [MaxThreads-1:0] not_kept;
  logic [MaxThreads-1:0] disabled_left;

  always_comb begin
    page_twice = '0;
    candidate_bad = '0;
    candidate_moved = '0;
    pointer_bad = '0;
    count_bad = '0;
    stride_bad = '0;
    kept = '0;
    not_kept = '0;
    disabled_left = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      page_twice[t] = stream_q[t][0].valid && stream_q[t][1].valid
          && stream_q[t][0].page == stream_q[t][1].page;

      // A full register keeps its entry valid, confident and in its page
      candidate_bad[t] = full_q[t]
          && (!stream_q[t][candidate_q[t].stream].valid
              || candidate_q[t].request.line[LineAddrWidth-1:PageLineWidth]
                 != stream_q[t][candidate_q[t].stream].page
              || stream_q[t][candidate_q[t].stream].confidence < confidence_t'(PrefetchConfident)
              || 32'(candidate_q[t].request.thread) != t);

      // A waiting candidate is always its entry's next line, so a give-back
      // or a spend that moves the pointer also takes the candidate back
      candidate_moved[t] = full_q[t]
          && candidate_q[t].request.line[PageLineWidth-1:0]
             != stream_q[t][candidate_q[t].stream].pointer[PageLineWidth-1:0];

      // Full registers that no take, disable or cancel empties
      kept[t] = full_q[t] && !(take && 32'(offer_thread) == t) && enable_i[t]
          && !renewed[t][candidate_q[t].stream] && !given_back[t][candidate_q[t].stream]
          && !spent[t];
      not_kept[t] = kept_q[t] && (!full_q[t] || candidate_q[t] != candidate_was_q[t]);
      disabled_left[t] = disabled_q[t]
          && (full_q[t] || stream_q[t][0].valid || stream_q[t][1].valid);

      for (int unsigned s = 0; s < Streams; s++) begin
        // The running pointer against its product form
        pointer_bad[t] |= stream_q[t][s].valid
            && stream_q[t][s].pointer != pointer_t'(
                32'(stream_q[t][s].last)
                + (32'(stream_q[t][s].count) + 1) * 32'($signed(
            stream_q[t][s].stride
        )));
        // The count stays within the distance its last candidate was filled
        // under, which is the distance unless that was lowered since
        count_bad[t] |= stream_q[t][s].valid
            && stream_q[t][s].count > count_t'(fill_distance_q[t][s]);
        stride_bad[t] |= stream_q[t][s].valid && stream_q[t][s].confidence != '0
            && stream_q[t][s].stride == '0;
      end
    end
  end

  // Inputs
  `MKL1_ASSERT(TrainThreadInRange, train_valid_i |-> 32'(train_i.thread) < NumThreads)
  `MKL1_ASSERT_ONEHOT0(TrainSelectOneHot, train_select_q)
  `MKL1_ASSERT(DistanceInRange,
               distance_i >= distance_t'(1) && distance_i <= distance_t'(PrefetchMaxDistance))
  `MKL1_ASSERT(
      GivebackOfRecordedTake,
      giveback_valid_i |-> s2_take_q.valid && giveback_i.thread == s2_take_q.thread && giveback_i.line == s2_line_q)

  // Offer handshake
  `MKL1_ASSERT_KNOWN(CandValidKnown, cand_valid_o)
  `MKL1_ASSERT_KNOWN(CandKnown, cand_valid_o ? cand_o : '0)
  `MKL1_ASSERT(CandThreadInRange, cand_valid_o |-> 32'(cand_o.thread) < NumThreads)
  `MKL1_ASSERT(CandidateHeld, not_kept == '0)
  `MKL1_ASSERT(OfferHeld, offer_kept_q |-> cand_valid_o || mshr_held_q || |(full_q & thread_held_q))
  `MKL1_ASSERT(OfferPointerMoves, take_q |-> 32'(offer_pointer_q) == offer_next_q)
  `MKL1_ASSERT(OfferHasRoom, cand_valid_o |-> !mshr_held_q && !thread_held_q[cand_o.thread])
  `MKL1_ASSERT(TakesTwoCyclesApart, take && s1_take_q.valid |-> s1_take_q.thread != offer_thread)

  // Candidate fill
  `MKL1_ASSERT_ONEHOT0(OneFillACycle, filled)
  `MKL1_ASSERT(FillIntoEmpty, fill_any |-> !full_q[fill_thread])
  `MKL1_ASSERT(
      FillPointerInPage,
      fill_any |-> stream_q[fill_thread][fill_stream].pointer >= 0 && stream_q[fill_thread][fill_stream].pointer < pointer_t'(1 << PageLineWidth))
  `MKL1_ASSERT(FillBelowDistance,
               fill_any |-> stream_q[fill_thread][fill_stream].count < count_t'(distance_i))
  `MKL1_ASSERT(FillPointerMoves, fill_q |-> 32'(fill_pointer_q) == fill_next_q)

  // Entries and registers
  `MKL1_ASSERT(OneEntryPerPage, page_twice == '0)
  `MKL1_ASSERT(CandidateMatchesEntry, candidate_bad == '0)
  `MKL1_ASSERT(CandidateAtPointer, candidate_moved == '0)
  `MKL1_ASSERT(DisabledEmpty, disabled_left == '0)
  `MKL1_ASSERT(RunningPointer, pointer_bad == '0)
  `MKL1_ASSERT(CountWithinDistance, count_bad == '0)
  `MKL1_ASSERT(ConfidentStrideNonzero, stride_bad == '0)
  `MKL1_ASSERT(TakeOfValidEntry,
               take && enable_i[offer_thread] |-> stream_q[offer_thread][take_stream].valid)
  `MKL1_ASSERT(
      TakeBelowFillDistance,
      take |-> stream_q[offer_thread][take_stream].count < count_t'(fill_distance_q[offer_thread][take_stream]))
  `MKL1_ASSERT(IdleIsEmpty, idle_o == (~full_q & thread_mask_t'((1 << NumThreads) - 1)))
`endif

endmodule
