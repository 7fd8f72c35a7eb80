// Shared parameters, types and link formats of the Marikina-L1D data cache.
package mkl1_pkg;

  // ---------------------------------------------------------------------------
  // GEOMETRY
  // ---------------------------------------------------------------------------
  // Type widths are fixed at the full build. A smaller build uses the low
  // values of each field and its own counts from the top-level parameters.
  localparam int unsigned PaddrWidth = 48;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned PpnWidth = PaddrWidth - PageOffsetWidth;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = PaddrWidth - LineOffsetWidth;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerLine = LineBytes / WordBytes;
  localparam int unsigned WordIdxWidth = 3;
  localparam int unsigned LineWidth = LineBytes * 8;
  localparam int unsigned BeatWidth = 256;
  localparam int unsigned BeatsPerLine = LineWidth / BeatWidth;
  localparam int unsigned WordsPerBeat = BeatWidth / WordWidth;
  localparam int unsigned EccWidth = 8;
  localparam int unsigned CodeWidth = WordWidth + EccWidth;

  localparam int unsigned MaxThreads = 8;
  localparam int unsigned MaxSets = 64;
  localparam int unsigned MaxWays = 8;
  localparam int unsigned MaxMshrs = 16;
  localparam int unsigned MaxSbDepth = 8;
  localparam int unsigned MaxMqDepth = 4;
  localparam int unsigned MaxWbb = 4;
  localparam int unsigned ThreadIdWidth = 3;
  localparam int unsigned SetIdxWidth = 6;
  localparam int unsigned WayIdxWidth = 3;
  localparam int unsigned MshrIdxWidth = 4;
  localparam int unsigned SbIdxWidth = 3;
  localparam int unsigned MqIdxWidth = 2;
  localparam int unsigned WbbIdxWidth = 2;
  localparam int unsigned TxnIdWidth = 5;

  // Full-build defaults of the top-level parameters
  localparam int unsigned DefThreads = 8;
  localparam int unsigned DefSets = 64;
  localparam int unsigned DefWays = 8;
  localparam int unsigned DefMshrs = 16;
  localparam int unsigned DefSbDepth = 8;
  localparam int unsigned DefMqDepth = 4;
  localparam int unsigned DefWbb = 4;

  // Snoop table, fill buffers and link credits
  // Two snoop entries, so a dirty snoop finds at most one other snoop's data
  // ahead of it on the data link and still starts its own within 12 cycles.
  localparam int unsigned SnoopEntries = 2;
  localparam int unsigned SnoopIdxWidth = 1;
  localparam int unsigned FillBuffers = 2;
  localparam int unsigned FillBufIdxWidth = 1;
  localparam int unsigned L2RspCredits = 4;
  localparam int unsigned L2DatCredits = FillBuffers * BeatsPerLine;
  localparam int unsigned L2SnpCredits = SnoopEntries;
  localparam int unsigned CreditCntWidth = 5;

  // Hold and side-operation timing
  localparam int unsigned HoldCycles = 16;
  localparam int unsigned SnoopedHoldCycles = 9;  // a hold whose line a snoop waits for
  // A held thread's SC or AMO on a snooped set is taken only while its hold is
  // younger than this, so that it reaches S2 by the hold's last cycle.
  localparam int unsigned SnoopedHoldTakeCycles = SnoopedHoldCycles - 2;
  // One fill install is in the pipeline at a time, and the next one issues
  // only after its S2, so fill passes are at least this many cycles apart.
  localparam int unsigned FillPassSpacing = 3;
  // Fill holds that can be live at once, the starting one included
  localparam int unsigned FillHoldEntries = (HoldCycles + FillPassSpacing) / FillPassSpacing;
  localparam int unsigned HoldEntries = FillHoldEntries + MaxThreads;  // fill holds, then one LR hold per thread
  localparam int unsigned SideForceCycles = 16;
  localparam int unsigned SweepAgeCycles = 4;
  // Prefetch room: MSHRs free after the queued misses, or one in builds of
  // fewer than PrefetchSmallMshrs, and a thread's free miss queue entries
  // for a hardware prefetch or a store's ownership request
  localparam int unsigned PrefetchMinFreeMshrs = 2;
  localparam int unsigned PrefetchSmallMshrs = 8;
  localparam int unsigned MqMinFreeEntries = 2;
  // A queued prefetch then allocates in the ownership class
  localparam int unsigned PrefetchAgeCycles = 64;

  // Stride prefetcher
  localparam int unsigned PrefetchStreams = 2;  // stream entries per thread
  localparam int unsigned PrefetchWaitCycles = 2;  // a waiting candidate then takes a core slot
  localparam int unsigned PrefetchMaxDistance = 8;
  localparam int unsigned PrefetchResetDistance = 4;
  localparam int unsigned PageLineWidth = PageOffsetWidth - LineOffsetWidth;
  localparam int unsigned StrideWidth = PageLineWidth + 1;
  localparam int unsigned ConfidenceWidth = 2;
  localparam int unsigned PrefetchConfident = 2;
  localparam int unsigned DistanceWidth = 4;

  // Way prediction: low page index bits kept per way for the S0 bank enables
  localparam int unsigned PartialTagBits = 16;
  typedef logic [PartialTagBits-1:0] partial_tag_t;
  typedef logic [WayIdxWidth:0] way_count_t;  // 0 to MaxWays

  typedef logic [ThreadIdWidth-1:0] thread_id_t;
  typedef logic [MaxThreads-1:0] thread_mask_t;
  typedef logic [SetIdxWidth-1:0] set_idx_t;
  typedef logic [WayIdxWidth-1:0] way_idx_t;
  typedef logic [MaxWays-1:0] way_mask_t;
  typedef logic [MshrIdxWidth-1:0] mshr_idx_t;
  typedef logic [$clog2(MaxMqDepth + 1)-1:0] mq_count_t;
  typedef logic [$clog2(MaxMshrs + 1)-1:0] mshr_count_t;
  typedef logic [SbIdxWidth-1:0] sb_idx_t;
  typedef logic [WbbIdxWidth-1:0] wbb_idx_t;
  typedef logic [TxnIdWidth-1:0] txn_id_t;
  typedef logic [WordIdxWidth-1:0] word_idx_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [PaddrWidth-1:0] paddr_t;
  typedef logic [PpnWidth-1:0] ppn_t;
  typedef logic [PageOffsetWidth-1:0] page_offset_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [WordBytes-1:0] byte_mask_t;
  typedef logic [LineWidth-1:0] line_data_t;
  typedef logic [WordsPerLine-1:0] line_poison_t;
  typedef logic [BeatWidth-1:0] beat_data_t;
  typedef logic [WordsPerBeat-1:0] beat_poison_t;
  typedef logic [EccWidth-1:0] ecc_t;
  typedef logic [CodeWidth-1:0] code_word_t;
  typedef logic [PageLineWidth-1:0] page_line_t;
  typedef logic signed [StrideWidth-1:0] stride_t;
  typedef logic [DistanceWidth-1:0] distance_t;

  // ---------------------------------------------------------------------------
  // CORE REQUEST AND RESPONSE
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OpLoad = 4'd0,
    OpStore = 4'd1,
    OpLr = 4'd2,
    OpSc = 4'd3,
    OpAmo = 4'd4,
    OpFence = 4'd5,
    OpPrefetchR = 4'd6,
    OpPrefetchW = 4'd7,
    OpCboClean = 4'd8,
    OpCboInval = 4'd9
  } op_e;

  typedef enum logic [3:0] {
    AmoSwap = 4'd0,
    AmoAdd = 4'd1,
    AmoAnd = 4'd2,
    AmoOr = 4'd3,
    AmoXor = 4'd4,
    AmoMin = 4'd5,
    AmoMax = 4'd6,
    AmoMinu = 4'd7,
    AmoMaxu = 4'd8
  } amo_e;

  typedef enum logic [1:0] {
    SizeByte = 2'd0,
    SizeHalf = 2'd1,
    SizeWord = 2'd2,
    SizeDouble = 2'd3
  } size_e;

  // Store, SC and AMO data and the store byte mask are placed in the byte
  // lanes of their address. Load, LR, SC and AMO results come back at bit 0.
  typedef struct packed {
    thread_id_t thread;
    op_e op;
    size_e size;
    logic sign_extend;
    amo_e amo;
    page_offset_t offset;
    word_t data;
    byte_mask_t mask;
  } core_req_t;

  typedef enum logic [1:0] {
    OutComplete = 2'd0,
    OutPark = 2'd1,
    OutReplay = 2'd2
  } outcome_e;

  typedef struct packed {
    thread_id_t thread;
    outcome_e outcome;
    word_t data;
    logic error;
  } core_rsp_t;

  // ---------------------------------------------------------------------------
  // LINE STATE
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MesiI = 2'd0,
    MesiS = 2'd1,
    MesiE = 2'd2,
    MesiM = 2'd3
  } mesi_e;

  // reserved: an invalid way that an outstanding fill will land in
  // evicting: a dirty victim waiting for its eviction read
  // clean_pending: WriteClean in flight and no write since its copy
  typedef struct packed {
    mesi_e mesi;
    logic reserved;
    logic evicting;
    logic clean_pending;
  } line_state_t;

  typedef enum logic [3:0] {
    MshrIdle = 4'd0,
    MshrWaitVictim = 4'd1,
    MshrIsD = 4'd2,
    MshrImD = 4'd3,
    MshrSmA = 4'd4,
    MshrWaitWbb = 4'd5,
    MshrFillPending = 4'd6,
    MshrWaitAck = 4'd7
  } mshr_state_e;

  typedef enum logic [1:0] {
    WbbIdle = 2'd0,
    WbbWbA = 2'd1,
    WbbWcA = 2'd2
  } wbb_state_e;

  // ---------------------------------------------------------------------------
  // L2 LINKS
  // ---------------------------------------------------------------------------
  // Transaction IDs: bit 4 clear names an MSHR, bit 4 set a write-back buffer.
  localparam int unsigned TxnWbbBit = TxnIdWidth - 1;

  typedef enum logic [2:0] {
    ReqReadShared = 3'd0,
    ReqReadUnique = 3'd1,
    ReqCleanUnique = 3'd2,
    ReqWriteBack = 3'd3,
    ReqWriteClean = 3'd4
  } l2_req_op_e;

  typedef struct packed {
    l2_req_op_e op;
    line_addr_t line;
    txn_id_t txn;
  } l2_req_t;

  typedef enum logic [0:0] {
    RspComp = 1'b0,
    RspWbAck = 1'b1
  } l2_rsp_op_e;

  typedef struct packed {
    l2_rsp_op_e op;
    txn_id_t txn;
  } l2_rsp_t;

  // CompData: grant is S, E or M; beat 0 carries words 0 to 3
  typedef struct packed {
    txn_id_t txn;
    mesi_e grant;
    logic beat;
    beat_poison_t poison;
    beat_data_t data;
  } l2_dat_t;

  typedef enum logic [0:0] {
    SnpShared = 1'b0,
    SnpUnique = 1'b1
  } l2_snp_op_e;

  typedef struct packed {
    l2_snp_op_e op;
    line_addr_t line;
  } l2_snp_t;

  typedef enum logic [0:0] {
    L1RspSnpResp = 1'b0,
    L1RspCompAck = 1'b1
  } l1_rsp_op_e;

  // SnpResp: final state I or S, data_follows for two beats on the data
  // link, dirty when the data was newer than the L2's copy
  typedef struct packed {
    l1_rsp_op_e op;
    line_addr_t line;
    txn_id_t txn;
    mesi_e final_state;
    logic data_follows;
    logic dirty;
  } l1_rsp_t;

  typedef enum logic [0:0] {
    L1DatWrite = 1'b0,
    L1DatSnoop = 1'b1
  } l1_dat_op_e;

  typedef struct packed {
    l1_dat_op_e op;
    line_addr_t line;
    logic beat;
    beat_poison_t poison;
    beat_data_t data;
  } l1_dat_t;

  // ---------------------------------------------------------------------------
  // PIPELINE OPERATIONS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    MainNone = 4'd0,
    MainCore = 4'd1,
    MainSnpLookup = 4'd2,
    MainSnpData = 4'd3,
    MainFill = 4'd4,
    MainEvict = 4'd5,
    MainSbOwn = 4'd6,
    MainSweep = 4'd7,
    MainMaint = 4'd8,
    MainSide = 4'd9,
    MainPrefetch = 4'd10
  } main_op_e;

  typedef enum logic [2:0] {
    SideNone = 3'd0,
    SideDrainWrite = 3'd1,
    SideDrainRead = 3'd2,
    SideRmwWrite = 3'd3,
    SideScrubRead = 3'd4
  } side_op_e;

  // Why a thread is parked
  typedef enum logic [2:0] {
    ParkNone = 3'd0,
    ParkMiss = 3'd1,
    ParkSbFull = 3'd2,
    ParkSbDrain = 3'd3,
    ParkMaint = 3'd4,
    ParkConfig = 3'd5
  } park_reason_e;

  // Kinds of miss sent from S2 to the miss queues
  typedef enum logic [2:0] {
    MissLoad = 3'd0,
    MissLr = 3'd1,
    MissAmo = 3'd2,
    MissSc = 3'd3,
    MissStore = 3'd4,
    MissPrefetchR = 3'd5,
    MissPrefetchW = 3'd6
  } miss_kind_e;

  // ---------------------------------------------------------------------------
  // UNIT INTERFACE RECORDS
  // ---------------------------------------------------------------------------
  // S2 to miss queues
  typedef struct packed {
    thread_id_t thread;
    miss_kind_e kind;
    line_addr_t line;
    logic merge;
    logic upgrade;
    way_idx_t way;
    logic victim_dirty;
    line_addr_t victim_line;
    logic wbb_wait;
    wbb_idx_t wbb;
    logic hw;  // from a MainPrefetch pass
  } miss_t;

  // S1 match of the miss queues and MSHRs
  typedef struct packed {
    logic hit;
    logic mshr_hit;
    mshr_idx_t mshr;
    mshr_state_e state;
    logic data_received;
    logic own;
    way_idx_t way;
    logic hw_only;  // made by a MainPrefetch pass and joined by nothing since
  } miss_match_t;

  // Per-MSHR view for the fill path and the coherence controller
  typedef struct packed {
    logic valid;
    mshr_state_e state;
    line_addr_t line;
    way_idx_t way;
    logic own;
    logic hw_only;
  } mshr_info_t;

  // L2 request from an MSHR or a write-back buffer
  typedef struct packed {
    l2_req_op_e op;
    line_addr_t line;
    txn_id_t txn;
  } l2_send_t;

  // S1 match of the write-back buffers
  typedef struct packed {
    logic hit;
    wbb_idx_t wbb;
    wbb_state_e state;
  } wbb_match_t;

  // Eviction or clean request into the write-back buffers
  typedef enum logic [1:0] {
    EvictVictim = 2'd0,
    EvictSweep = 2'd1,
    EvictMaint = 2'd2
  } evict_src_e;

  typedef struct packed {
    evict_src_e src;
    logic [MshrIdxWidth:0] tag;
    set_idx_t set;
    way_idx_t way;
    line_addr_t line;
    logic keep;
  } evict_req_t;

  // Fill or upgrade install request from the fill buffers
  typedef struct packed {
    mshr_idx_t mshr;
    logic [FillBufIdxWidth-1:0] buffer;
    logic with_data;
    line_addr_t line;
    way_idx_t way;
    mesi_e grant;
    logic prefetched;  // MSHR is hw_only when the fill is offered
  } fill_req_t;

  typedef struct packed {
    mshr_idx_t mshr;
    logic [FillBufIdxWidth-1:0] buffer;
    logic with_data;
    line_addr_t line;
    set_idx_t set;
    way_idx_t way;
    mesi_e grant;
  } fill_done_t;

  // Eviction read pass and its result
  typedef struct packed {
    wbb_idx_t wbb;
    set_idx_t set;
    way_idx_t way;
    line_addr_t line;  // line the read was decided for
    logic maint;       // decided by a clean, a sweep or maintenance
    logic keep;
  } evict_pass_t;

  // An eviction read decided and not yet run, in a queue or a buffer
  localparam int unsigned MaintEvictDepth = 4;
  localparam int unsigned OwedReads = MaxWbb + MaintEvictDepth;

  typedef struct packed {
    logic valid;
    set_idx_t set;
    way_idx_t way;
  } owed_read_t;

  typedef struct packed {
    wbb_idx_t wbb;
    line_addr_t line;
    logic dirty;
    line_poison_t poison;
    line_data_t data;
  } evict_done_t;

  // Threads woken by a completed MSHR and the line they wait on
  typedef struct packed {
    thread_mask_t threads;
    thread_mask_t own_threads;  // threads whose store ownership the fill grants
    line_addr_t line;
    set_idx_t set;
    way_idx_t way;
  } wake_t;

  typedef struct packed {
    logic valid;
    line_addr_t line;
    set_idx_t set;
    way_idx_t way;
  } hold_entry_t;

  // Snoop passes from the snoop table
  typedef struct packed {
    logic [SnoopIdxWidth-1:0] entry;
    l2_snp_op_e op;
    line_addr_t line;
    way_idx_t way;
  } snp_req_t;

  // Snoop pass result in S2
  typedef enum logic [2:0] {
    SnpActAnswered = 3'd0,
    SnpActNeedData = 3'd1,
    SnpActWaitHold = 3'd2,
    SnpActWaitInstall = 3'd3,
    SnpActFromWbb = 3'd5
  } snp_action_e;

  typedef struct packed {
    logic [SnoopIdxWidth-1:0] entry;
    logic data_pass;
    snp_action_e action;
    logic hit;
    way_idx_t way;
    mesi_e old_state;
    mesi_e final_state;
    logic dirty;
    wbb_idx_t wbb;
  } snp_result_t;

  // Store buffer entry handed to the pipeline for draining
  typedef struct packed {
    thread_id_t thread;
    sb_idx_t entry;
    line_addr_t line;
    word_idx_t word;
    way_idx_t way;
    word_t data;
    byte_mask_t mask;
    logic forced;
  } sb_drain_t;

  // Store buffer ownership lookup
  typedef struct packed {
    thread_id_t thread;
    sb_idx_t entry;
    line_addr_t line;
  } sb_own_t;

  // Store written into the store buffer by its own S2
  typedef struct packed {
    thread_id_t thread;
    line_addr_t line;
    word_idx_t word;
    word_t data;
    byte_mask_t mask;
    logic owned;
    way_idx_t way;
    logic own_requested;
  } sb_write_t;

  // Same-thread forwarding answer for S1
  typedef struct packed {
    byte_mask_t mask;
    word_t data;
    logic coalesce_hit;
    logic draining_hit;
  } sb_fwd_t;

  // Line-level events broadcast from S2
  typedef struct packed {
    line_addr_t line;
    set_idx_t set;
    way_idx_t way;
  } line_ref_t;

  // Outcome of a core request as decided in S2
  typedef struct packed {
    thread_id_t thread;
    op_e op;
    outcome_e outcome;
    park_reason_e reason;
    line_addr_t line;
    set_idx_t set;
    way_idx_t way;
    logic reissue;
  } s2_outcome_t;

  // Sweep and maintenance passes
  typedef enum logic [1:0] {
    MaintClean = 2'd0,
    MaintInval = 2'd1,
    MaintFlush = 2'd2
  } maint_kind_e;

  typedef struct packed {
    logic by_addr;
    maint_kind_e kind;
    line_addr_t line;
    set_idx_t set;
    way_idx_t way;
  } maint_req_t;

  typedef struct packed {
    logic hit;
    set_idx_t set;
    way_idx_t way;
    line_addr_t line;
    line_state_t old_state;
    logic skipped;
    logic need_evict;
  } maint_result_t;

  // Error reports from the pipeline
  typedef enum logic [2:0] {
    ErrNone = 3'd0,
    ErrDataCorrected = 3'd1,
    ErrDataUncorrectable = 3'd2,
    ErrTagParity = 3'd3,
    ErrTagParityDirty = 3'd4,
    ErrPoisonIn = 3'd5
  } err_kind_e;

  typedef struct packed {
    err_kind_e kind;
    set_idx_t set;
    way_idx_t way;
    word_idx_t word;
    ecc_t syndrome;
    line_addr_t line;
  } err_report_t;

  // Hardware prefetch candidate and its MainPrefetch pass
  typedef struct packed {
    thread_id_t thread;
    line_addr_t line;
    logic write;  // store stream: PREFETCH.W
  } pf_req_t;

  // Training event of a thread's demand access, from S2
  typedef struct packed {
    thread_id_t thread;
    line_addr_t line;
    logic store;  // store or AMO
  } pf_train_t;

  // Prefetcher events of one cycle, from S2
  typedef struct packed {
    logic pass;
    logic sent;
    logic drop;
    logic useful;
    logic late;
  } pf_events_t;

  // Performance events of one cycle
  typedef struct packed {
    thread_mask_t access;
    thread_mask_t hit;
    thread_mask_t miss;
    thread_mask_t park;
    thread_mask_t wake;
    thread_mask_t replay;
    logic snoop;
    logic snoop_data;
    logic fill;
    logic writeback;
    logic mshr_merge;
    logic mshr_full;
    logic prefetch_drop;
    logic hold_expiry;
    logic error;
    pf_events_t pf;
    logic word_read;  // word-reading core request taken
    way_count_t ways_read;
  } perf_events_t;

  localparam int unsigned PerThreadEventKinds = 6;
  localparam int unsigned GlobalEvents = 16;
  localparam int unsigned NumCounters = PerThreadEventKinds * MaxThreads + GlobalEvents;
  localparam int unsigned NumErrKinds = 8;

  // ---------------------------------------------------------------------------
  // APB REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam logic [31:0] BlockId = 32'h4d4b_4c31;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegBuild = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegGeometry = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegWayEnable = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegWayCmd = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegWayStatus = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegThreadPark = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegThreadQuiesced = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegMaintCmd = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegMaintAddrLo = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegMaintAddrHi = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegMaintStatus = 12'h04c;
  localparam logic [ApbAddrWidth-1:0] RegPrefetchCtrl = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegWayPredict = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegPartMaskBase = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegErrIrqEnable = 12'h104;
  localparam logic [ApbAddrWidth-1:0] RegErrLogInfo = 12'h108;
  localparam logic [ApbAddrWidth-1:0] RegErrLogAddrLo = 12'h10c;
  localparam logic [ApbAddrWidth-1:0] RegErrLogAddrHi = 12'h110;
  localparam logic [ApbAddrWidth-1:0] RegErrRetireThreshold = 12'h114;
  localparam logic [ApbAddrWidth-1:0] RegErrCountBase = 12'h120;
  localparam logic [ApbAddrWidth-1:0] RegErrWayCountBase = 12'h140;
  localparam logic [ApbAddrWidth-1:0] RegCounterCtrl = 12'h200;
  localparam logic [ApbAddrWidth-1:0] RegCounterBase = 12'h400;

  // ---------------------------------------------------------------------------
  // PIPELINE RECORDS
  // ---------------------------------------------------------------------------
  // Main pass as S0 selects it, carried through S1 and S2
  typedef struct packed {
    main_op_e    kind;
    core_req_t   core;
    snp_req_t    snp;
    fill_req_t   fill;
    evict_pass_t evict;
    sb_own_t     own;
    maint_req_t  maint;
    pf_req_t     pf;
    set_idx_t    set;
  } pipe_op_t;

  // Results of S1, registered into S2
  typedef struct packed {
    line_addr_t  line;
    logic        hit;
    way_idx_t    way;
    line_state_t state;
    way_mask_t   parity_error;
    logic        sm_a;
    way_mask_t   upgrade_ways;  // ways of queued upgrades in the set
    miss_match_t miss;
    logic        joined;
    wbb_match_t  wbb;
    way_mask_t   held;
    logic        rsv_valid;
    byte_mask_t  fwd_mask;
    word_t       fwd_data;
    logic        coalesce_hit;
    logic        locked;
    way_mask_t   locked_ways;   // ways of the set with a side word lock
    way_idx_t    victim;
    logic        victim_none;
    line_state_t victim_state;
    line_addr_t  victim_line;
    code_word_t  word_code;
    ecc_t        syndrome;
  } s1_result_t;

  // Tag errors seen in S1
  typedef struct packed {
    way_mask_t  fixed_ways;  // SM_A ways that fail parity
    way_mask_t  fresh_ways;  // of those, neither pending nor reported
    way_idx_t   fix_way;
    line_addr_t fix_line;
    mshr_idx_t  fix_mshr;    // MSHR whose line that way holds
    logic       fix_known;   // no fresh way, so nothing to report
    line_addr_t bad_line;    // stored tag and set of the way reported
    logic       bad_dirty;
  } tag_err_t;

  // Tag rewrite pending for a line under an SM_A MSHR
  typedef struct packed {
    logic       valid;
    set_idx_t   set;
    way_idx_t   way;
    line_addr_t line;
  } tag_fix_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // Set of a line. Every build has a power-of-two set count, so the low line
  // bits under the mask are the set.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_idx_t set_of(line_addr_t line, int unsigned num_sets);
    return set_idx_t'(line) & set_idx_t'(num_sets - 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic line_state_t make_state(mesi_e mesi, logic reserved, logic evicting,
                                             logic clean_pending);
    line_state_t state;
    state.mesi = mesi;
    state.reserved = reserved;
    state.evicting = evicting;
    state.clean_pending = clean_pending;
    return state;
  endfunction

  // A side write makes an owned line M and ends its clean-pending mark
  function automatic line_state_t side_written(line_state_t state);
    line_state_t result;
    result = state;
    if (state.mesi inside {MesiE, MesiM}) begin
      result.mesi = MesiM;
      result.clean_pending = 1'b0;
    end
    return result;
  endfunction

  // Main passes that read the tags in S0
  function automatic logic reads_tags(main_op_e kind);
    return kind inside {MainCore, MainSnpLookup, MainSnpData, MainEvict, MainSbOwn, MainSweep,
                        MainPrefetch};
  endfunction

  function automatic byte_mask_t size_mask(size_e size, logic [2:0] offset);
    byte_mask_t mask;
    unique case (size)
      SizeByte: mask = byte_mask_t'(8'h01);
      SizeHalf: mask = byte_mask_t'(8'h03);
      SizeWord: mask = byte_mask_t'(8'h0f);
      default: mask = byte_mask_t'(8'hff);
    endcase
    return byte_mask_t'(mask << offset);
  endfunction

  function automatic logic misaligned(size_e size, logic [2:0] offset);
    unique case (size)
      SizeByte: return 1'b0;
      SizeHalf: return offset[0];
      SizeWord: return |offset[1:0];
      default: return |offset;
    endcase
  endfunction

  function automatic logic is_unique_miss(miss_kind_e kind);
    return kind inside {MissAmo, MissSc, MissStore, MissPrefetchW};
  endfunction

  function automatic logic is_demand_miss(miss_kind_e kind);
    return kind inside {MissLoad, MissLr, MissAmo, MissSc};
  endfunction

  // Operations that read a data word, and every memory access
  function automatic logic reads_word(op_e op);
    return op inside {OpLoad, OpLr, OpSc, OpAmo};
  endfunction

  function automatic logic memory_op(op_e op);
    return op inside {OpLoad, OpStore, OpLr, OpSc, OpAmo};
  endfunction

  // MSHRs a prefetch needs free after the queued misses
  function automatic int unsigned prefetch_min_free(int unsigned num_mshrs);
    return (num_mshrs < PrefetchSmallMshrs) ? 1 : PrefetchMinFreeMshrs;
  endfunction

  // Lane-placed value to bit 0, extended by size
  function automatic word_t align_load(word_t word, size_e size, logic [2:0] offset, logic sign);
    word_t shifted;
    shifted = word >> (8 * offset);
    unique case (size)
      SizeByte: return sign ? word_t'({{56{shifted[7]}}, shifted[7:0]}) : word_t'(shifted[7:0]);
      SizeHalf: return sign ? word_t'({{48{shifted[15]}}, shifted[15:0]}) : word_t'(shifted[15:0]);
      SizeWord: return sign ? word_t'({{32{shifted[31]}}, shifted[31:0]}) : word_t'(shifted[31:0]);
      default: return shifted;
    endcase
  endfunction

  function automatic word_t merge_bytes(word_t base, word_t data, byte_mask_t mask);
    word_t merged;
    for (int unsigned lane = 0; lane < WordBytes; lane++) begin
      merged[lane*8+:8] = mask[lane] ? data[lane*8+:8] : base[lane*8+:8];
    end
    return merged;
  endfunction

endpackage
