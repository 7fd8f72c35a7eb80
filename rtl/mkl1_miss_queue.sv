// Per-thread miss queues in front of the shared MSHR file.
`include "mkl1_assert.svh"

module mkl1_miss_queue
  import mkl1_pkg::*;
#(
    parameter int unsigned NumThreads = DefThreads,
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter int unsigned NumMshrs = DefMshrs,
    parameter int unsigned SbDepth = DefSbDepth,
    parameter int unsigned MqDepth = DefMqDepth,
    parameter int unsigned NumWbb = DefWbb,
    parameter int unsigned PrefetchAge = PrefetchAgeCycles
) (
    input logic clk_i,
    input logic rst_ni,

    // S2 miss events
    input  logic  miss_valid_i,
    input  miss_t miss_i,
    input  logic  arrive_mshr_hit_i,
    output logic  prefetch_ok_o,
    output logic  prefetch_drop_o,

    // S1 match
    input  line_addr_t miss_match_line_i,
    output logic       mq_match_hit_o,
    output logic       mq_match_own_o,
    output logic       mq_match_upgrade_o,
    output way_idx_t   mq_match_way_o,
    output logic       mq_match_hw_only_o,

    // S1 set query: ways held by queued upgrades, never victims
    input  set_idx_t  upgrade_set_i,
    output way_mask_t upgrade_ways_o,

    // Levels for the pipeline and thread control
    output thread_mask_t mq_room_o,
    output thread_mask_t mq_demand_free_o,
    output thread_mask_t miss_idle_o,

    // Prefetch and ownership room, registered
    output mq_count_t   [MaxThreads-1:0] mq_free_o,
    output mshr_count_t                  mshr_spare_o,

    // MSHR allocation
    output logic                   alloc_valid_o,
    output miss_t                  alloc_o,
    output logic                   alloc_own_o,
    input  logic                   alloc_ready_i,
    input  logic  [MshrIdxWidth:0] mshr_free_count_i,

    // Completion
    input  logic                    fill_done_valid_i,
    input  fill_done_t              fill_done_i,
    input  logic                    line_removed_valid_i,
    input  line_ref_t               line_removed_i,
    input  logic       [MaxWbb-1:0] wbb_free_i,
    output logic                    mshr_wake_valid_o,
    output wake_t                   mshr_wake_o
);

  localparam int unsigned NumEntries = NumThreads * MqDepth;
  localparam int unsigned CountWidth = $clog2(NumEntries + 1) + 1;
  localparam int unsigned MinFreeMshrs = prefetch_min_free(NumMshrs);
  localparam int unsigned SpareWidth = CountWidth + 1;  // signed: queued misses may exceed free MSHRs
  localparam set_idx_t SetMask = set_idx_t'(NumSets - 1);
  localparam int unsigned AgeWidth = $clog2(PrefetchAge + 1);

  // ---------------------------------------------------------------------------
  // BUILD CHECKS
  // ---------------------------------------------------------------------------
  if (NumThreads > MaxThreads || NumThreads < 1) begin : g_bad_threads
    $error("NumThreads out of range");
  end
  if (MqDepth > MaxMqDepth || MqDepth < 1) begin : g_bad_depth
    $error("MqDepth out of range");
  end
  if (NumMshrs > MaxMshrs || NumWbb > MaxWbb || NumWays > MaxWays) begin : g_bad_counts
    $error("MSHR, write-back buffer or way count out of range");
  end
  if (NumSets > MaxSets || SbDepth > MaxSbDepth) begin : g_bad_sizes
    $error("set or store buffer count out of range");
  end
  if (PrefetchAge < 1) begin : g_bad_age
    $error("PrefetchAge must be at least one cycle");
  end

  // ---------------------------------------------------------------------------
  // ENTRIES
  // ---------------------------------------------------------------------------
  // A primary entry asks for an MSHR of its own and carries the victim. Every
  // other entry follows the MSHR or primary of its line and is released by
  // line when that line fills.
  typedef logic [AgeWidth-1:0] age_t;

  typedef enum logic [1:0] {
    ClassDemand = 2'd0,
    ClassOwn = 2'd1,
    ClassPrefetch = 2'd2
  } class_e;

  typedef struct packed {
    logic       valid;
    logic       pending;       // primary still waiting for an MSHR
    miss_kind_e kind;
    class_e     alloc_class;   // most urgent request that has joined the primary
    line_addr_t line;
    way_idx_t   way;
    logic       upgrade;
    logic       victim_dirty;
    line_addr_t victim_line;
    logic       wbb_wait;
    wbb_idx_t   wbb;
    logic       own;           // ownership wanted by the primary or a follower
    logic       hw_only;       // made by a hardware prefetch and joined by nothing since
    age_t       age;           // cycles queued, held at PrefetchAge
  } entry_t;

  entry_t [NumEntries-1:0] entry_q;
  entry_t [NumEntries-1:0] entry_d;
  logic [NumThreads-1:0][MqDepth-1:0][MqDepth-1:0] older_q;  // [t][i][j]: i older than j
  logic [NumThreads-1:0][MqDepth-1:0][MqDepth-1:0] older_d;
  logic [NumThreads-1:0] rr_mask_q;
  logic [NumThreads-1:0] rr_mask_d;
  logic [MaxWbb-1:0] wbb_free_q;
  mq_count_t [MaxThreads-1:0] mq_free_q;
  mq_count_t [MaxThreads-1:0] mq_free_d;
  logic signed [SpareWidth-1:0] spare_q;
  logic signed [SpareWidth-1:0] spare_d;
  logic prefetch_ok;
  logic prefetch_grant_ok;
  logic prefetch_drop_q;
  logic wake_valid_q;
  wake_t wake_q;
  wake_t wake_d;

  function automatic logic joins_unique(miss_kind_e kind);
    return kind inside {MissStore, MissAmo, MissSc};
  endfunction

  function automatic logic is_prefetch(miss_kind_e kind);
    return kind inside {MissPrefetchR, MissPrefetchW};
  endfunction

  function automatic class_e class_of(miss_kind_e kind);
    if (is_demand_miss(kind)) return ClassDemand;
    if (kind == MissStore) return ClassOwn;
    return ClassPrefetch;
  endfunction

  // ---------------------------------------------------------------------------
  // ARRIVAL
  // ---------------------------------------------------------------------------
  logic [NumEntries-1:0] line_hit;
  logic [NumEntries-1:0] pending_hit;
  logic arrive_follower;
  logic arrive_prefetch;
  logic arrive_take;
  logic arrive_drop;
  logic [NumThreads-1:0][MqDepth-1:0] free_slot;
  logic [NumEntries-1:0] slot_write;
  entry_t new_entry;

  always_comb begin
    for (int unsigned n = 0; n < NumEntries; n++) begin
      line_hit[n] = entry_q[n].valid && entry_q[n].line == miss_i.line;
      pending_hit[n] = line_hit[n] && entry_q[n].pending;
    end
  end

  assign arrive_follower = arrive_mshr_hit_i || (|pending_hit);
  assign arrive_prefetch = is_prefetch(miss_i.kind);

  // A prefetch that joins a line already on its way needs no entry, and one
  // that finds too few MSHRs is dropped here. S2 reads the same spare count
  // and drops such a prefetch before it reserves a way, so this drop is a
  // guard only.
  assign arrive_take = miss_valid_i && !(arrive_prefetch && (arrive_follower || !prefetch_ok));
  assign arrive_drop = miss_valid_i && arrive_prefetch && !arrive_follower && !prefetch_ok;

  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      logic [MqDepth-1:0] empty;
      for (int unsigned e = 0; e < MqDepth; e++) begin
        empty[e] = !entry_q[t*MqDepth+e].valid;
      end
      free_slot[t] = empty & (~empty + 1'b1);
    end
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned e = 0; e < MqDepth; e++) begin
        slot_write[t*MqDepth+e] = miss_valid_i && miss_i.thread == thread_id_t'(t)
            && free_slot[t][e];
      end
    end
  end

  // Every field but valid and pending is written whether or not the miss
  // joins another, so the line compare reaches only those two bits. A
  // follower's way, victim and wait fields are never read.
  always_comb begin
    new_entry.valid = arrive_take;
    new_entry.pending = !arrive_follower;
    new_entry.kind = miss_i.kind;
    new_entry.alloc_class = class_of(miss_i.kind);
    new_entry.line = miss_i.line;
    new_entry.way = miss_i.way;
    new_entry.upgrade = miss_i.upgrade;
    new_entry.victim_dirty = miss_i.victim_dirty && !miss_i.upgrade;
    new_entry.victim_line = miss_i.victim_line;
    new_entry.wbb_wait = miss_i.wbb_wait && !wbb_free_i[miss_i.wbb] && !wbb_free_q[miss_i.wbb];
    new_entry.wbb = miss_i.wbb;
    new_entry.own = is_unique_miss(miss_i.kind);
    new_entry.hw_only = miss_i.hw;
    new_entry.age = '0;
  end

  // A removal or a joining store in this cycle is applied to a waiting
  // primary here. An entry granted in the same cycle hands the MSHR its state
  // from before them, and the MSHR applies the same events to its new entry,
  // which keeps the late S2 events off the grant path.
  logic   [NumEntries-1:0] upgrade_now;
  logic   [NumEntries-1:0] own_now;
  logic   [NumEntries-1:0] hw_only_now;
  class_e [NumEntries-1:0] class_now;

  // A primary that a store or a demand miss joins is allocated as that
  // request would be, or the joiner could wait behind other threads' misses
  // for good.
  always_comb begin
    for (int unsigned n = 0; n < NumEntries; n++) begin
      upgrade_now[n] = entry_q[n].upgrade && !(line_removed_valid_i && entry_q[n].pending
          && entry_q[n].way == line_removed_i.way
          && (set_idx_t'(entry_q[n].line[SetIdxWidth-1:0]) & SetMask) == line_removed_i.set);
      own_now[n] = entry_q[n].own || (miss_valid_i && pending_hit[n] && joins_unique(miss_i.kind));
      hw_only_now[n] = entry_q[n].hw_only &&
          !(miss_valid_i && line_hit[n] && !is_prefetch(miss_i.kind));
      class_now[n] = entry_q[n].alloc_class;
      if (miss_valid_i && pending_hit[n] && class_of(miss_i.kind) < entry_q[n].alloc_class) begin
        class_now[n] = class_of(miss_i.kind);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALLOCATION SELECT
  // ---------------------------------------------------------------------------
  logic [NumThreads-1:0][MqDepth-1:0] demand_cand;
  logic [NumThreads-1:0][MqDepth-1:0] own_cand;
  logic [NumThreads-1:0][MqDepth-1:0] prefetch_cand;
  logic [NumThreads-1:0][MqDepth-1:0] demand_oldest;
  logic [NumThreads-1:0][MqDepth-1:0] own_oldest;
  logic [NumThreads-1:0][MqDepth-1:0] prefetch_oldest;
  logic [NumThreads-1:0] has_demand;
  logic [NumThreads-1:0] has_own;
  logic [NumThreads-1:0] has_prefetch;
  logic [NumThreads-1:0] thread_req;
  logic [NumThreads-1:0] thread_masked;
  logic [NumThreads-1:0] thread_grant;
  logic [NumEntries-1:0] pick;
  logic [NumEntries-1:0] aged;
  logic alloc_fire;
  logic aged_grant;

  // A prefetch queued for PrefetchAge cycles competes as an ownership request,
  // so demand and ownership traffic of other threads cannot hold its way and
  // entry for good.
  always_comb begin
    for (int unsigned n = 0; n < NumEntries; n++) begin
      aged[n] = entry_q[n].alloc_class == ClassPrefetch && entry_q[n].age == age_t'(PrefetchAge);
    end
  end

  // The oldest entry of every class in every thread is found in parallel
  // with the class and thread choice, which keeps the grant path short.
  always_comb begin
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned e = 0; e < MqDepth; e++) begin
        logic eligible;
        eligible = entry_q[t*MqDepth+e].valid && entry_q[t*MqDepth+e].pending
            && !entry_q[t*MqDepth+e].wbb_wait;
        demand_cand[t][e] = eligible && entry_q[t*MqDepth+e].alloc_class == ClassDemand;
        own_cand[t][e] = eligible && (entry_q[t*MqDepth+e].alloc_class == ClassOwn
            || aged[t*MqDepth+e]);
        prefetch_cand[t][e] = eligible && entry_q[t*MqDepth+e].alloc_class == ClassPrefetch
            && !aged[t*MqDepth+e] && prefetch_grant_ok;
      end
      has_demand[t] = |demand_cand[t];
      has_own[t] = |own_cand[t];
      has_prefetch[t] = |prefetch_cand[t];
    end

    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned e = 0; e < MqDepth; e++) begin
        logic demand_younger;
        logic own_younger;
        logic prefetch_younger;
        demand_younger = 1'b0;
        own_younger = 1'b0;
        prefetch_younger = 1'b0;
        for (int unsigned j = 0; j < MqDepth; j++) begin
          demand_younger |= demand_cand[t][j] && older_q[t][j][e];
          own_younger |= own_cand[t][j] && older_q[t][j][e];
          prefetch_younger |= prefetch_cand[t][j] && older_q[t][j][e];
        end
        demand_oldest[t][e] = demand_cand[t][e] && !demand_younger;
        own_oldest[t][e] = own_cand[t][e] && !own_younger;
        prefetch_oldest[t][e] = prefetch_cand[t][e] && !prefetch_younger;
      end
    end

    // demand before ownership before prefetch
    if (|has_demand) begin
      thread_req = has_demand;
    end else if (|has_own) begin
      thread_req = has_own;
    end else begin
      thread_req = has_prefetch;
    end

    // round robin over threads from the one after the last grant
    thread_masked = thread_req & rr_mask_q;
    if (|thread_masked) begin
      thread_grant = thread_masked & (~thread_masked + 1'b1);
    end else begin
      thread_grant = thread_req & (~thread_req + 1'b1);
    end

    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned e = 0; e < MqDepth; e++) begin
        if (|has_demand) begin
          pick[t*MqDepth+e] = thread_grant[t] && demand_oldest[t][e];
        end else if (|has_own) begin
          pick[t*MqDepth+e] = thread_grant[t] && own_oldest[t][e];
        end else begin
          pick[t*MqDepth+e] = thread_grant[t] && prefetch_oldest[t][e];
        end
      end
    end
  end

  always_comb begin
    logic [$bits(miss_kind_e)-1:0] kind_bits;
    kind_bits = '0;
    alloc_o = '0;
    alloc_own_o = 1'b0;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      if (pick[n]) begin
        kind_bits |= entry_q[n].kind;
        alloc_o.thread |= thread_id_t'(n / MqDepth);
        alloc_o.line |= entry_q[n].line;
        alloc_o.way |= entry_q[n].way;
        alloc_o.upgrade |= entry_q[n].upgrade;
        alloc_o.victim_dirty |= entry_q[n].victim_dirty;
        alloc_o.victim_line |= entry_q[n].victim_line;
        alloc_o.hw |= entry_q[n].hw_only;
        alloc_own_o |= entry_q[n].own;
      end
    end
    alloc_o.kind = miss_kind_e'(kind_bits);
  end

  assign alloc_valid_o = |thread_req;
  assign alloc_fire = alloc_valid_o && alloc_ready_i;
  assign aged_grant = alloc_fire && |(pick & aged);

  assign rr_mask_d = alloc_fire ? ~(thread_grant | (thread_grant - 1'b1)) : rr_mask_q;

  // ---------------------------------------------------------------------------
  // RELEASE ON FILL
  // ---------------------------------------------------------------------------
  // A shared fill releases every follower that needs no ownership, and the
  // MSHR goes on to upgrade for the rest.
  logic [NumEntries-1:0] release_entry;
  logic fill_pending_hit;

  always_comb begin
    fill_pending_hit = 1'b0;
    wake_d = '0;
    wake_d.line = fill_done_i.line;
    wake_d.set = fill_done_i.set;
    wake_d.way = fill_done_i.way;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      release_entry[n] = fill_done_valid_i && entry_q[n].valid && !entry_q[n].pending
          && entry_q[n].line == fill_done_i.line
          && (!is_unique_miss(entry_q[n].kind) || fill_done_i.grant != MesiS);
      fill_pending_hit |= entry_q[n].valid && entry_q[n].pending
          && entry_q[n].line == fill_done_i.line;
      if (release_entry[n] && is_demand_miss(entry_q[n].kind)) begin
        wake_d.threads[n/MqDepth] = 1'b1;
      end
      if (release_entry[n] && (entry_q[n].kind == MissStore)) begin
        wake_d.own_threads[n/MqDepth] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    entry_d = entry_q;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      if (entry_q[n].wbb_wait && wbb_free_i[entry_q[n].wbb]) begin
        entry_d[n].wbb_wait = 1'b0;
      end
      entry_d[n].upgrade = upgrade_now[n];
      entry_d[n].own = own_now[n];
      entry_d[n].alloc_class = class_now[n];
      entry_d[n].hw_only = hw_only_now[n];
      if (entry_q[n].valid && entry_q[n].pending && entry_q[n].age != age_t'(PrefetchAge)) begin
        entry_d[n].age = entry_q[n].age + 1'b1;
      end
      if (pick[n] && alloc_ready_i) begin
        entry_d[n].pending = 1'b0;
      end
      if (release_entry[n]) begin
        entry_d[n] = '0;
      end
      if (slot_write[n]) begin
        entry_d[n] = new_entry;
      end
    end
  end

  // A new entry is younger than every other entry of its thread
  always_comb begin
    older_d = older_q;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      for (int unsigned e = 0; e < MqDepth; e++) begin
        if (slot_write[t*MqDepth+e]) begin
          for (int unsigned j = 0; j < MqDepth; j++) begin
            older_d[t][e][j] = 1'b0;
            older_d[t][j][e] = j != e;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LEVELS
  // ---------------------------------------------------------------------------
  logic [CountWidth-1:0] pending_count;

  always_comb begin
    mq_room_o = '0;
    mq_demand_free_o = '0;
    miss_idle_o = '0;
    pending_count = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      logic [MqIdxWidth+1:0] other_count;
      logic demand_busy;
      logic busy;
      other_count = '0;
      demand_busy = 1'b0;
      busy = 1'b0;
      for (int unsigned e = 0; e < MqDepth; e++) begin
        busy |= entry_q[t*MqDepth+e].valid;
        if (entry_q[t*MqDepth+e].valid) begin
          if (is_demand_miss(entry_q[t*MqDepth+e].kind)) begin
            demand_busy = 1'b1;
          end else begin
            other_count += 1'b1;
          end
        end
      end
      mq_room_o[t] = other_count < (MqIdxWidth + 2)'(MqDepth - 1);
      mq_demand_free_o[t] = !demand_busy;
      miss_idle_o[t] = !busy;
    end
    for (int unsigned n = 0; n < NumEntries; n++) begin
      pending_count += CountWidth'(entry_q[n].valid && entry_q[n].pending);
    end
  end

  // The rooms are registered from the entries at the start of the cycle and
  // the miss arriving in it, so a pass in S2 sees every earlier miss. A grant
  // takes one MSHR and one queued primary and leaves the spare count as it
  // was. Releases and joins show a cycle late, which only holds a prefetch
  // back.
  always_comb begin
    mq_free_d = '0;
    for (int unsigned t = 0; t < NumThreads; t++) begin
      logic [MqIdxWidth+1:0] used;
      used = (MqIdxWidth + 2)'(arrive_take && miss_i.thread == thread_id_t'(t));
      for (int unsigned e = 0; e < MqDepth; e++) begin
        used += (MqIdxWidth + 2)'(entry_q[t*MqDepth+e].valid);
      end
      mq_free_d[t] = mq_count_t'((MqIdxWidth + 2)'(MqDepth) - used);
    end
  end

  assign spare_d = SpareWidth'(mshr_free_count_i) - SpareWidth'(pending_count)
      - SpareWidth'(arrive_take && !arrive_follower);

  // A queued prefetch is counted in spare_q itself, so one more than the
  // spare is what stays free after the other queued misses
  assign prefetch_ok = spare_q >= $signed(SpareWidth'(MinFreeMshrs));
  assign prefetch_grant_ok = spare_q >= $signed(SpareWidth'(MinFreeMshrs - 1));

  // ---------------------------------------------------------------------------
  // S1 MATCH
  // ---------------------------------------------------------------------------
  always_comb begin
    mq_match_hit_o = 1'b0;
    mq_match_own_o = 1'b0;
    mq_match_upgrade_o = 1'b0;
    mq_match_way_o = '0;
    mq_match_hw_only_o = 1'b0;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      if (entry_q[n].valid && entry_q[n].line == miss_match_line_i) begin
        mq_match_hit_o = 1'b1;
        mq_match_own_o |= entry_q[n].own || joins_unique(entry_q[n].kind);
        if (entry_q[n].pending) begin
          mq_match_upgrade_o |= entry_q[n].upgrade;
          mq_match_way_o |= entry_q[n].way;
          mq_match_hw_only_o |= entry_q[n].hw_only;
        end
      end
    end
  end

  // An upgrade keeps its S line's way until it has an MSHR, which then
  // shows it in its own info, so the way must not become a victim meanwhile.
  always_comb begin
    upgrade_ways_o = '0;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      if (entry_q[n].valid && entry_q[n].pending && entry_q[n].upgrade
          && (set_idx_t'(entry_q[n].line[SetIdxWidth-1:0]) & SetMask) == upgrade_set_i) begin
        upgrade_ways_o[entry_q[n].way] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      older_q <= '0;
      rr_mask_q <= '0;
      wbb_free_q <= '0;
      mq_free_q <= '0;
      spare_q <= '0;
      prefetch_drop_q <= 1'b0;
      wake_valid_q <= 1'b0;
      wake_q <= '0;
    end else begin
      entry_q <= entry_d;
      older_q <= older_d;
      rr_mask_q <= rr_mask_d;
      wbb_free_q <= wbb_free_i;
      mq_free_q <= mq_free_d;
      spare_q <= spare_d;
      prefetch_drop_q <= arrive_drop;
      wake_valid_q <= fill_done_valid_i;
      if (fill_done_valid_i) begin
        wake_q <= wake_d;
      end
    end
  end

  assign prefetch_ok_o = prefetch_ok;
  assign mq_free_o = mq_free_q;
  assign mshr_spare_o = spare_q[SpareWidth-1] ? '0 : mshr_count_t'(spare_q);
  assign prefetch_drop_o = prefetch_drop_q;
  assign mshr_wake_valid_o = wake_valid_q;
  assign mshr_wake_o = wake_q;

  // Release goes by line. A removal goes by set and way, because a tag parity
  // drop cannot name the line it drops.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{
    fill_done_i.mshr, fill_done_i.buffer, fill_done_i.with_data, line_removed_i.line
  };
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(MissThreadInRange, miss_valid_i |-> 32'(miss_i.thread) < NumThreads)
  `MKL1_ASSERT(DemandSlotFree, miss_valid_i && is_demand_miss(miss_i.kind
                               ) |-> mq_demand_free_o[miss_i.thread])
  `MKL1_ASSERT(RoomForOther, arrive_take && !is_demand_miss(miss_i.kind
                             ) |-> mq_room_o[miss_i.thread])
  `MKL1_ASSERT(FollowerWasMatched, miss_valid_i && arrive_follower |-> miss_i.merge)
  `MKL1_ASSERT(PrimaryHasWay, miss_valid_i && !arrive_follower && miss_i.merge |-> miss_i.upgrade)
  `MKL1_ASSERT(OnePrimaryPerLine, miss_valid_i |-> $onehot0(pending_hit)
                                  && !(arrive_mshr_hit_i && |pending_hit))
  `MKL1_ASSERT(AllocIsOneEntry, $onehot0(pick))
  `MKL1_ASSERT(AgedAfterDemand, aged_grant |-> !(|has_demand))
  `MKL1_ASSERT(FillHasNoPrimary, fill_done_valid_i |-> !fill_pending_hit)
`ifndef SYNTHESIS
  logic class_fell;
  logic class_below_kind;

  always_comb begin
    class_fell = 1'b0;
    class_below_kind = 1'b0;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      class_fell |= entry_q[n].valid && !slot_write[n]
          && entry_d[n].alloc_class > entry_q[n].alloc_class;
      class_below_kind |= entry_q[n].valid && entry_q[n].alloc_class > class_of(entry_q[n].kind);
    end
  end

  `MKL1_ASSERT(ClassNeverFalls, !class_fell)
  `MKL1_ASSERT(ClassAtLeastKind, !class_below_kind)

  // A waiting primary moves to a more urgent class only when a miss joins it
  logic joined_to_own;
  logic joined_to_demand;

  always_comb begin
    joined_to_own = 1'b0;
    joined_to_demand = 1'b0;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      if (entry_q[n].valid && class_now[n] != entry_q[n].alloc_class) begin
        joined_to_own |= class_now[n] == ClassOwn;
        joined_to_demand |= class_now[n] == ClassDemand;
      end
    end
  end

  `MKL1_ASSERT(ClassRaisedByJoin,
               joined_to_own || joined_to_demand |-> miss_valid_i && |pending_hit)

  // A prefetch held for MSHR room while nothing more urgent waits leaves the
  // MSHRs idle
  logic prefetch_held;

  always_comb begin
    prefetch_held = 1'b0;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      prefetch_held |= entry_q[n].valid && entry_q[n].pending && !entry_q[n].wbb_wait
          && entry_q[n].alloc_class == ClassPrefetch && !aged[n] && !prefetch_grant_ok;
    end
  end

  `MKL1_ASSERT(HeldPrefetchWaits, prefetch_held && !(|has_demand) && !(|has_own) |-> !alloc_valid_o)

  logic hw_only_rose;
  logic hw_only_joined;

  always_comb begin
    hw_only_rose   = 1'b0;
    hw_only_joined = 1'b0;
    for (int unsigned n = 0; n < NumEntries; n++) begin
      hw_only_rose |= slot_write[n] ? entry_d[n].hw_only && !miss_i.hw
          : entry_d[n].hw_only && !entry_q[n].hw_only;
      hw_only_joined |= entry_q[n].valid && entry_q[n].hw_only && (!is_prefetch(
          entry_q[n].kind
      ) || entry_q[n].alloc_class != ClassPrefetch);
    end
  end

  // Hardware prefetch entries
  `MKL1_ASSERT(HwOnlyFromHwMiss, !hw_only_rose)
  `MKL1_ASSERT(HwOnlyUnjoined, !hw_only_joined)
  `MKL1_ASSERT(HwIsPrefetch, miss_valid_i && miss_i.hw |-> is_prefetch(miss_i.kind))
  `MKL1_ASSERT(
      HwHadRoom,
      miss_valid_i && miss_i.hw |-> prefetch_ok && mq_free_q[miss_i.thread] >= mq_count_t'(MqMinFreeEntries))
  `MKL1_ASSERT(
      OwnHadRoom,
      miss_valid_i && miss_i.kind == MissStore |-> mq_free_q[miss_i.thread] >= mq_count_t'(MqMinFreeEntries))
  `MKL1_ASSERT(HwNeverDropped, miss_valid_i && miss_i.hw |-> arrive_take && !arrive_follower)
`endif
  `MKL1_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)
  `MKL1_ASSERT_KNOWN(WakeValidKnown, mshr_wake_valid_o)
  `MKL1_ASSERT_KNOWN(LevelsKnown, {mq_room_o, mq_demand_free_o, miss_idle_o})

endmodule
