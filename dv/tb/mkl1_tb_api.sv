// Classes through which test programs and the reference checker meet the testbench.
package mkl1_tb_api_pkg;

  import mkl1_pkg::*;

  // ---------------------------------------------------------------------------
  // INITIAL MEMORY
  // ---------------------------------------------------------------------------
  // Every word of the home memory starts at this value after the home's reset.
  function automatic word_t initial_word(paddr_t addr);
    logic [63:0] word_addr;
    word_addr = {16'h0, addr[47:3], 3'b000};
    return word_t'(word_addr * 64'h9e37_79b9_7f4a_7c15) ^ word_t'(64'h0123_4567_89ab_cdef);
  endfunction

  // ---------------------------------------------------------------------------
  // CORE OPERATION
  // ---------------------------------------------------------------------------
  // addr is the full byte address. data and mask sit in the byte lanes of
  // addr[2:0] within the word; result comes back at bit 0.
  class mkl1_core_op;
    int unsigned id;
    int unsigned thread;
    op_e op;
    size_e size;
    bit sign_extend;
    amo_e amo;
    paddr_t addr;
    word_t data;
    byte_mask_t mask;

    longint unsigned issue_cycle;  // first time presented
    longint unsigned accept_cycle;  // latest acceptance
    longint unsigned complete_cycle;
    int unsigned accepts;  // acceptances, replays and parks included
    bit completed;
    word_t result;
    bit error;

    function new(int unsigned thread = 0, op_e op = OpLoad, paddr_t addr = '0,
                 size_e size = SizeDouble, word_t data = '0, bit sign_extend = 1'b0,
                 amo_e amo = AmoSwap);
      this.thread = thread;
      this.op = op;
      this.addr = addr;
      this.size = size;
      this.sign_extend = sign_extend;
      this.amo = amo;
      this.data = data;
      this.mask = size_mask(size, addr[2:0]);
    endfunction

    function string image();
      return $sformatf("op#%0d t%0d %s addr=%012h size=%0d data=%016h mask=%02h", id, thread,
                       op.name(), addr, size, data, mask);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PEER OPERATION
  // ---------------------------------------------------------------------------
  // PeerRead gets a shared copy (ReadShared when absent) and reads one word.
  // PeerWrite gets ownership (ReadUnique unless held in E or M) and writes
  // data under mask into one word. PeerEvict gives the line up (WriteBack
  // when dirty, silent otherwise).
  typedef enum int {
    PeerRead,
    PeerWrite,
    PeerEvict
  } peer_kind_e;

  class mkl1_peer_op;
    peer_kind_e kind;
    paddr_t addr;  // word address, bits [2:0] ignored
    word_t data;
    byte_mask_t mask;
    longint unsigned cycle;  // when the read or write took effect in the peer
    word_t result;  // whole word read, or whole word after the write

    function new(peer_kind_e kind = PeerRead, paddr_t addr = '0, word_t data = '0,
                 byte_mask_t mask = '1);
      this.kind = kind;
      this.addr = addr;
      this.data = data;
      this.mask = mask;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // L2 LINK MESSAGE
  // ---------------------------------------------------------------------------
  // One transfer on one of the six links of this cache. Only the field of
  // the link is meaningful. line is filled in for every link, from the
  // home's transaction table where the payload has no line.
  typedef enum int {
    LinkReq,  // l2_req, L1 to L2
    LinkL2Rsp,  // l2_rsp, L2 to L1
    LinkL2Dat,  // l2_dat, L2 to L1
    LinkSnp,  // l2_snp, L2 to L1
    LinkL1Rsp,  // l1_rsp, L1 to L2
    LinkL1Dat  // l1_dat, L1 to L2
  } link_e;

  class mkl1_link_msg;
    link_e link;
    longint unsigned cycle;
    line_addr_t line;
    l2_req_t req;
    l2_rsp_t l2_rsp;
    l2_dat_t l2_dat;
    l2_snp_t snp;
    l1_rsp_t l1_rsp;
    l1_dat_t l1_dat;

    function bit to_l2();
      return link inside {LinkReq, LinkL1Rsp, LinkL1Dat};
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // RUN SETTINGS
  // ---------------------------------------------------------------------------
  // Defaults, then the program's setup(), then plusargs of the same name.
  class mkl1_tb_config;
    // build, read only
    int unsigned threads = 8;
    int unsigned sets = 64;
    int unsigned ways = 8;
    int unsigned mshrs = 16;
    bit secded = 1'b1;
    bit partition = 1'b1;
    bit counters = 1'b1;
    bit prefetch = 1'b1;
    string test_name;
    int unsigned seed;

    // run
    longint unsigned max_cycles = 200_000;  // +max_cycles, watchdog
    int unsigned issue_pct = 100;  // +issue_pct, chance a ready thread offers its next request
    int unsigned wake_delay = 0;  // +wake_delay, cycles a woken request other than an SC waits to re-issue
    bit reissue_earliest;  // +reissue_earliest, a replayed request is presented again in the cycle after its outcome
    bit present_woken;  // +present_woken, a woken request goes ahead of the round robin until it completes
    longint unsigned reset_cycles[$];  // +reset_at=C1,C2,... mid-traffic resets of this block
    int unsigned reset_length = 5;  // +reset_length
    bit drain_at_end = 1'b1;  // +drain_at_end, home pulls every line back before end_of_test

    // home
    int unsigned l2_latency = 30;  // +l2_latency, request to first response or data
    int unsigned req_credits = 4;  // +req_credits, home credits on the request link
    int unsigned l1_rsp_credits = 4;  // +l1_rsp_credits
    int unsigned l1_dat_credits = 4;  // +l1_dat_credits
    int unsigned stall_pct = 0;  // +stall_pct, chance a credit return is held a cycle
    int unsigned poison_pct = 0;  // +poison_pct, chance a CompData beat word is poisoned
    int unsigned link_gap_pct = 0;  // +link_gap_pct, chance the home skips a send slot
    int unsigned snoop_delay = 0;  // +snoop_delay, cycles the home holds the snoop of a peer request
    bit home_exact;  // +home_exact, a peer request put beside this cache's own snoops it only as the directory asks

    // peer
    int unsigned peer_pct = 0;  // +peer_pct, chance per cycle of a random peer operation
    paddr_t peer_addrs[$];  // lines the random peer picks from, empty: lines seen from this cache

    // stride prefetcher, written to PREFETCH_CTRL after every reset when pf_program is set
    bit pf_program;  // set by +pf_enable
    thread_mask_t pf_enable;  // +pf_enable, threads whose prefetcher is turned on
    int unsigned pf_distance = 4;  // +pf_distance, 1 to 8 strides
  endclass

  // ---------------------------------------------------------------------------
  // APB TRANSFER
  // ---------------------------------------------------------------------------
  // One completed transfer, reported in the cycle of its access phase. data
  // is the write data or the read data.
  class mkl1_apb_rec;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    bit error;
    longint unsigned cycle;
  endclass

  // ---------------------------------------------------------------------------
  // END-OF-TEST STATE
  // ---------------------------------------------------------------------------
  virtual class mkl1_tb_state;
    pure virtual function word_t home_word(paddr_t addr);
    pure virtual function bit peer_word(paddr_t addr, output word_t value);
    pure virtual function void l1_lines(ref line_addr_t lines[$]);  // lines the home lists for this cache
    pure virtual function void touched_lines(ref line_addr_t lines[$]);  // every line either cache asked for
  endclass

  // ---------------------------------------------------------------------------
  // APB ACCESS
  // ---------------------------------------------------------------------------
  virtual class mkl1_apb_access;
    pure virtual task write(logic [11:0] addr, logic [31:0] data, output bit error);
    pure virtual task write_bytes(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe, output bit error);
    pure virtual task read(logic [11:0] addr, output logic [31:0] data, output bit error);
    pure virtual task wait_cycles(int unsigned cycles);
  endclass

  // ---------------------------------------------------------------------------
  // PROGRAM
  // ---------------------------------------------------------------------------
  // next_op is asked for a thread's next new request in program order and
  // may return null for nothing now. The testbench itself re-issues parked
  // and replayed requests, and requests without a complete outcome when a
  // reset hits. The run ends once done() holds, every thread has returned
  // null and no request is open.
  virtual class mkl1_program;
    pure virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);

    virtual function void setup(mkl1_tb_config settings);
    endfunction

    virtual function void completed(mkl1_core_op op);
    endfunction

    // called once a cycle, before the core chooses its next request
    virtual function void cycle_tick(longint unsigned cycle);
    endfunction

    virtual function bit done();
      return 1'b1;
    endfunction

    // polled every cycle while the peer is idle
    virtual function mkl1_peer_op next_peer_op(longint unsigned cycle);
      return null;
    endfunction

    // asked every cycle in which the home could send a read's CompData or an
    // upgrade's Comp; the grant waits while it returns 0
    virtual function bit grant_now(line_addr_t line, l2_req_op_e op, longint unsigned cycle);
      return 1'b1;
    endfunction

    // asked every cycle in which the home could send the WbAck of a
    // WriteBack or WriteClean; the WbAck waits while it returns 0
    virtual function bit wback_now(line_addr_t line, longint unsigned cycle);
      return 1'b1;
    endfunction

    // asked when a read or upgrade of this cache reaches the home while the
    // peer is idle. A peer operation of the same line returned here is
    // ordered ahead of the request, so that the request's answer waits for
    // it, or with behind set just after the request's CompAck. Its snoop goes
    // to this cache as soon as its turn comes, whatever the home's directory
    // holds, unless home_exact is set.
    virtual function mkl1_peer_op peer_at_request(l2_req_t req, longint unsigned cycle, output bit behind);
      behind = 1'b0;
      return null;
    endfunction

    // asked every cycle while the links are up, until it returns 0. The home
    // snoops each line returned here on its own account, SnpShared when
    // shared is set and SnpUnique otherwise, once no other transaction of the
    // line is open and whatever its directory holds.
    virtual function bit next_recall(longint unsigned cycle, output line_addr_t line, output bit shared);
      line = '0;
      shared = 1'b0;
      return 1'b0;
    endfunction

    // asked once a cycle while the links are up. The home snoops every line
    // pushed to lines on its own account (SnpShared where shared is set,
    // SnpUnique otherwise) when its directory holds a copy here, all at once
    // when their lines are free, so that the snoops go out back to back.
    virtual function void home_snoops(longint unsigned cycle, ref line_addr_t lines[$], ref bit shared[$]);
    endfunction

    // started at the first cycle after the first reset
    virtual task run_apb(mkl1_apb_access apb);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // OBSERVER
  // ---------------------------------------------------------------------------
  virtual class mkl1_observer;
    virtual function void start(mkl1_tb_config settings);
    endfunction

    // asserted is 1 when rst_ni falls and 0 when it rises
    virtual function void reset(longint unsigned cycle, bit asserted);
    endfunction

    // home cleared this cache's copy during its reset, dirty data in it is gone
    virtual function void l1_line_dropped(line_addr_t line, mesi_e state, longint unsigned cycle);
    endfunction

    virtual function void accepted(mkl1_core_op op, longint unsigned cycle);
    endfunction

    // result and error of op are set for OutComplete
    virtual function void outcome(mkl1_core_op op, outcome_e outcome, longint unsigned cycle);
    endfunction

    virtual function void wake(int unsigned thread, longint unsigned cycle);
    endfunction

    virtual function void peer_access(mkl1_peer_op op);
    endfunction

    virtual function void link_message(mkl1_link_msg msg);
    endfunction

    virtual function void apb_access(mkl1_apb_rec rec);
    endfunction

    virtual function void end_of_test(mkl1_tb_state state, longint unsigned cycle);
    endfunction

    virtual function int unsigned error_count();
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TEST REGISTRY
  // ---------------------------------------------------------------------------
  virtual class mkl1_program_maker;
    pure virtual function mkl1_program create(string name);
  endclass

  class mkl1_test_registry;
    static mkl1_program_maker makers[string];
    static mkl1_observer observers[$];

    static function void add_test(string name, mkl1_program_maker maker);
      makers[name] = maker;
    endfunction

    static function void add_observer(mkl1_observer observer);
      observers.push_back(observer);
    endfunction

    static function mkl1_program create(string name);
      if (!makers.exists(name)) return null;
      return makers[name].create(name);
    endfunction
  endclass

endpackage

// USAGE
/*
dv/tests/tests.f
  mkl1_ref_pkg.sv
  mkl1_tests_pkg.sv

package mkl1_tests_pkg;
  import mkl1_pkg::*;
  import mkl1_tb_api_pkg::*;

  class loads extends mkl1_program;
    int unsigned left[8];
    function new();
      foreach (left[t]) left[t] = 100;
    endfunction
    virtual function mkl1_core_op next_op(int unsigned thread, longint unsigned cycle);
      if (left[thread] == 0) return null;
      left[thread]--;
      return new(thread, OpLoad, paddr_t'({$urandom_range(63, 0), 6'h0}));
    endfunction
  endclass

  class maker extends mkl1_program_maker;
    virtual function mkl1_program create(string name);
      loads p;
      if (name == "loads") begin
        p = new();
        return p;
      end
      return null;
    endfunction
  endclass

  function automatic void register_tests();
    maker m = new();
    mkl1_test_registry::add_test("loads", m);
    mkl1_test_registry::add_observer(mkl1_ref_pkg::make_checker());
  endfunction
endpackage
*/
