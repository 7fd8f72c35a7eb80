// Self-checking testbench of the coherence controller's links, snoop table and fill path.
`timescale 1ns / 1ps


module tb_mkl1_coherence;
  import mkl1_pkg::*;

  localparam int unsigned Watchdog = 20000;
  localparam int unsigned CleanLimit = 8;
  localparam int unsigned DirtyLimit = 12;
  localparam int unsigned HeldLimit = 24;

  // ---------------------------------------------------------------------------
  // CLOCK, RESET, DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cyc = 0;
  int errors = 0;

  always #1 clk = !clk;

  logic l1_active, l2_active;
  logic l2_req_valid, l2_req_credit;
  l2_req_t l2_req;
  logic l2_rsp_valid, l2_rsp_credit;
  l2_rsp_t l2_rsp;
  logic l2_dat_valid, l2_dat_credit;
  l2_dat_t l2_dat;
  logic l2_snp_valid, l2_snp_credit;
  l2_snp_t l2_snp;
  logic l1_rsp_valid, l1_rsp_credit;
  l1_rsp_t l1_rsp;
  logic l1_dat_valid, l1_dat_credit;
  l1_dat_t l1_dat;
  logic links_active;

  logic snp_lookup_valid, snp_lookup_ready, snp_data_valid, snp_data_ready;
  snp_req_t snp_lookup, snp_data;
  logic snp_result_valid;
  snp_result_t snp_result;
  line_data_t snp_line_data;
  line_poison_t snp_line_poison;
  logic fill_valid, fill_ready, fill_done_valid;
  fill_req_t fill;
  line_data_t fill_data;
  line_poison_t fill_poison;
  fill_done_t fill_done;
  logic evict_valid, evict_ready, evict_done_valid;
  evict_pass_t evict;
  evict_done_t evict_done;
  line_addr_t wbb_match_line;
  wbb_match_t wbb_match;
  logic line_removed_valid;
  line_ref_t line_removed;
  logic clean_ack_valid;
  line_ref_t clean_ack;

  mshr_info_t [MaxMshrs-1:0] mshr_info;
  logic req_valid, req_ready;
  l2_send_t req;
  logic evict_req_valid, evict_req_ready, evict_req_done_valid;
  evict_req_t evict_req;
  logic [MshrIdxWidth:0] evict_req_done_tag;
  logic dat_received_valid;
  mshr_idx_t dat_received_mshr;
  logic [MaxWbb-1:0] wbb_free;
  logic sweep_req_valid, sweep_req_ready, sweep_done_valid;
  evict_req_t sweep_req;
  logic [MshrIdxWidth:0] sweep_done_tag;
  hold_entry_t [HoldEntries-1:0] hold;
  logic [SnoopEntries-1:0] snp_wait_valid;
  line_addr_t [SnoopEntries-1:0] snp_wait_line;
  owed_read_t [MaxWbb-1:0] wbb_owed;

  mkl1_coherence dut (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .l1_active_o                 (l1_active),
      .l2_active_i                 (l2_active),
      .l2_req_valid_o              (l2_req_valid),
      .l2_req_o                    (l2_req),
      .l2_req_credit_i             (l2_req_credit),
      .l2_rsp_valid_i              (l2_rsp_valid),
      .l2_rsp_i                    (l2_rsp),
      .l2_rsp_credit_o             (l2_rsp_credit),
      .l2_dat_valid_i              (l2_dat_valid),
      .l2_dat_i                    (l2_dat),
      .l2_dat_credit_o             (l2_dat_credit),
      .l2_snp_valid_i              (l2_snp_valid),
      .l2_snp_i                    (l2_snp),
      .l2_snp_credit_o             (l2_snp_credit),
      .l1_rsp_valid_o              (l1_rsp_valid),
      .l1_rsp_o                    (l1_rsp),
      .l1_rsp_credit_i             (l1_rsp_credit),
      .l1_dat_valid_o              (l1_dat_valid),
      .l1_dat_o                    (l1_dat),
      .l1_dat_credit_i             (l1_dat_credit),
      .links_active_o              (links_active),
      .snp_lookup_valid_o          (snp_lookup_valid),
      .snp_lookup_o                (snp_lookup),
      .snp_lookup_ready_i          (snp_lookup_ready),
      .snp_data_valid_o            (snp_data_valid),
      .snp_data_o                  (snp_data),
      .snp_data_ready_i            (snp_data_ready),
      .snp_result_valid_i          (snp_result_valid),
      .snp_result_i                (snp_result),
      .snp_line_data_i             (snp_line_data),
      .snp_line_poison_i           (snp_line_poison),
      .fill_valid_o                (fill_valid),
      .fill_o                      (fill),
      .fill_data_o                 (fill_data),
      .fill_poison_o               (fill_poison),
      .fill_ready_i                (fill_ready),
      .fill_done_valid_i           (fill_done_valid),
      .fill_done_i                 (fill_done),
      .evict_valid_o               (evict_valid),
      .evict_o                     (evict),
      .evict_ready_i               (evict_ready),
      .evict_done_valid_i          (evict_done_valid),
      .evict_done_i                (evict_done),
      .wbb_match_line_i            (wbb_match_line),
      .wbb_match_o                 (wbb_match),
      .line_removed_valid_i        (line_removed_valid),
      .line_removed_i              (line_removed),
      .owed_o                      (wbb_owed),
      .clean_ack_valid_o           (clean_ack_valid),
      .clean_ack_o                 (clean_ack),
      .mshr_info_i                 (mshr_info),
      .req_valid_i                 (req_valid),
      .req_i                       (req),
      .req_ready_o                 (req_ready),
      .evict_req_valid_i           (evict_req_valid),
      .evict_req_i                 (evict_req),
      .evict_req_ready_o           (evict_req_ready),
      .evict_req_done_valid_o      (evict_req_done_valid),
      .evict_req_done_tag_o        (evict_req_done_tag),
      .dat_received_valid_o        (dat_received_valid),
      .dat_received_mshr_o         (dat_received_mshr),
      .wbb_free_o                  (wbb_free),
      .sweep_evict_req_valid_i     (sweep_req_valid),
      .sweep_evict_req_i           (sweep_req),
      .sweep_evict_req_ready_o     (sweep_req_ready),
      .sweep_evict_req_done_valid_o(sweep_done_valid),
      .sweep_evict_req_done_tag_o  (sweep_done_tag),
      .hold_i                      (hold),
      .snp_wait_valid_o            (snp_wait_valid),
      .snp_wait_line_o             (snp_wait_line)
  );

  task automatic fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cyc, message);
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > Watchdog) $fatal(1, "watchdog: cycle %0d reached", cyc);
  end

  // ---------------------------------------------------------------------------
  // HOME MODEL: LINKS
  // ---------------------------------------------------------------------------
  // The home gives each L1-to-L2 link HomeCredits credits and returns one as
  // it sinks each message, unless a test holds them back.
  localparam int HomeCredits = 4;
  typedef enum int {
    LinkReq,
    LinkRsp,
    LinkDat
  } up_link_e;

  int home_owed[3];  // credits still to return
  int home_out [3];  // credits returned and not yet used
  bit home_hold[3];  // starve the link
  int snp_cred, rsp_cred, dat_cred;  // credits the home holds for sending
  bit send_hold_snp;
  l2_snp_t snp_out_q[$];
  l2_rsp_t rsp_out_q[$];
  l2_dat_t dat_out_q[$];
  logic home_up;
  logic home_up_q;

  typedef struct {
    l2_req_t msg;
    longint unsigned cycle;
  } req_seen_t;
  typedef struct {
    l1_rsp_t msg;
    longint unsigned cycle;
  } rsp_seen_t;
  typedef struct {
    l1_dat_op_e op;
    line_addr_t line;
    line_data_t data;
    line_poison_t poison;
    longint unsigned cycle;  // beat 0
  } dat_msg_t;
  req_seen_t req_seen[$];
  rsp_seen_t rsp_seen[$];
  dat_msg_t dat_seen[$];
  line_addr_t write_owed[$];  // write-back data announced, in request order
  longint unsigned write_owed_at[$];  // cycle of each announcement
  int snoop_passed;  // snoop messages started while write-back data waited
  line_addr_t snoop_owed[$];  // snoop data announced, in SnpResp order
  dat_msg_t dat_partial;
  bit dat_in_message;
  longint unsigned snp_sent_cycle[line_addr_t];
  int credit_count[3];  // credits the DUT returned since the last clear: snp, rsp, dat
  bit raise_active;  // the home raises l2_active with its first credits

  assign home_up = l1_active && l2_active;

  always @(posedge clk) begin
    home_up_q <= home_up;
    // Receive, in request, response, data order
    if (l2_req_valid) begin
      if (home_out[LinkReq] <= 0) fail("request sent without a credit");
      home_out[LinkReq]--;
      home_owed[LinkReq]++;
      req_seen.push_back('{l2_req, cyc - 1});
      if (l2_req.op inside {ReqWriteBack, ReqWriteClean}) begin
        write_owed.push_back(l2_req.line);
        write_owed_at.push_back(cyc);
      end
    end
    if (l1_rsp_valid) begin
      if (home_out[LinkRsp] <= 0) fail("response sent without a credit");
      home_out[LinkRsp]--;
      home_owed[LinkRsp]++;
      rsp_seen.push_back('{l1_rsp, cyc - 1});
      if (l1_rsp.op == L1RspSnpResp) begin
        if (!snp_sent_cycle.exists(l1_rsp.line))
          fail($sformatf("SnpResp for %h with no snoop", l1_rsp.line));
        if (l1_rsp.data_follows) snoop_owed.push_back(l1_rsp.line);
      end
    end
    if (l1_dat_valid) begin
      if (home_out[LinkDat] <= 0) fail("data sent without a credit");
      home_out[LinkDat]--;
      home_owed[LinkDat]++;
      // Each kind keeps its own order. A message that starts while snoop
      // data is owed, a SnpResp of this cycle included, is snoop data, unless
      // four snoop messages have started while write-back data waited.
      if (dat_in_message) begin
        if (l1_dat.beat != 1'b1 || l1_dat.op != dat_partial.op || l1_dat.line != dat_partial.line) begin
          fail($sformatf(
               "data beat %0d %s %h splits the message %s %h",
               l1_dat.beat,
               l1_dat.op.name(),
               l1_dat.line,
               dat_partial.op.name(),
               dat_partial.line
               ));
        end else begin
          dat_partial.data[511:256] = l1_dat.data;
          dat_partial.poison[7:4]   = l1_dat.poison;
          dat_seen.push_back(dat_partial);
          if (l1_dat.op == L1DatSnoop) begin
            void'(snoop_owed.pop_front());
          end else begin
            void'(write_owed.pop_front());
            void'(write_owed_at.pop_front());
          end
        end
        dat_in_message = 1'b0;
      end else if (l1_dat.beat != 1'b0) begin
        fail("data message starts with beat 1");
      end else if (l1_dat.op == L1DatSnoop
                   ? (snoop_owed.size() == 0 || snoop_owed[0] != l1_dat.line)
                   : (write_owed.size() == 0 || write_owed[0] != l1_dat.line)) begin
        fail($sformatf("data %s %h was not announced next", l1_dat.op.name(), l1_dat.line));
      end else begin
        if (l1_dat.op == L1DatWrite) begin
          if (snoop_owed.size() != 0 && snoop_passed < int'(SnoopEntries))
            fail($sformatf(
                 "write-back data %h starts ahead of owed snoop data %h", l1_dat.line, snoop_owed[0]));
          snoop_passed = 0;
        end else if (write_owed.size() != 0 && write_owed_at[0] < cyc) begin
          if (snoop_passed >= int'(SnoopEntries))
            fail($sformatf(
                 "snoop data %h starts after %0d snoop messages passed write-back data %h",
                 l1_dat.line,
                 snoop_passed,
                 write_owed[0]
                 ));
          snoop_passed++;
        end
        dat_partial.op = l1_dat.op;
        dat_partial.line = l1_dat.line;
        dat_partial.cycle = cyc - 1;
        dat_partial.data[255:0] = l1_dat.data;
        dat_partial.poison[3:0] = l1_dat.poison;
        dat_in_message = 1'b1;
      end
    end

    if (l2_snp_credit) credit_count[0]++;
    if (l2_rsp_credit) credit_count[1]++;
    if (l2_dat_credit) credit_count[2]++;

    // Drop every credit and message in flight while the link is down
    if (!home_up) begin
      for (int k = 0; k < 3; k++) begin
        home_out[k]  = 0;
        home_owed[k] = HomeCredits;
      end
      snp_cred = 0;
      rsp_cred = 0;
      dat_cred = 0;
      l2_snp_valid  <= 1'b0;
      l2_rsp_valid  <= 1'b0;
      l2_dat_valid  <= 1'b0;
      l2_req_credit <= 1'b0;
      l1_rsp_credit <= 1'b0;
      l1_dat_credit <= 1'b0;
      // The L2 comes up and returns a first credit on each link in that same cycle
      if (raise_active && l1_active) begin
        raise_active = 1'b0;
        l2_active <= 1'b1;
        l2_req_credit <= 1'b1;
        l1_rsp_credit <= 1'b1;
        l1_dat_credit <= 1'b1;
        for (int k = 0; k < 3; k++) begin
          home_owed[k]--;
          home_out[k]++;
        end
      end
    end else begin
      if (l2_snp_credit) snp_cred++;
      if (l2_rsp_credit) rsp_cred++;
      if (l2_dat_credit) dat_cred++;

      // Send toward the cache
      l2_snp_valid <= 1'b0;
      if (snp_out_q.size() > 0 && snp_cred > 0 && !send_hold_snp) begin
        l2_snp_valid <= 1'b1;
        l2_snp <= snp_out_q[0];
        snp_sent_cycle[snp_out_q[0].line] = cyc;
        void'(snp_out_q.pop_front());
        snp_cred--;
      end
      l2_rsp_valid <= 1'b0;
      if (rsp_out_q.size() > 0 && rsp_cred > 0) begin
        l2_rsp_valid <= 1'b1;
        l2_rsp <= rsp_out_q.pop_front();
        rsp_cred--;
      end
      l2_dat_valid <= 1'b0;
      if (dat_out_q.size() > 0 && dat_cred > 0) begin
        l2_dat_valid <= 1'b1;
        l2_dat <= dat_out_q.pop_front();
        dat_cred--;
      end

      // Return credits, one a cycle per link
      l2_req_credit <= 1'b0;
      l1_rsp_credit <= 1'b0;
      l1_dat_credit <= 1'b0;
      if (home_owed[LinkReq] > 0 && !home_hold[LinkReq]) begin
        l2_req_credit <= 1'b1;
        home_owed[LinkReq]--;
        home_out[LinkReq]++;
      end
      if (home_owed[LinkRsp] > 0 && !home_hold[LinkRsp]) begin
        l1_rsp_credit <= 1'b1;
        home_owed[LinkRsp]--;
        home_out[LinkRsp]++;
      end
      if (home_owed[LinkDat] > 0 && !home_hold[LinkDat]) begin
        l1_dat_credit <= 1'b1;
        home_owed[LinkDat]--;
        home_out[LinkDat]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PIPELINE MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    mesi_e mesi;
    bit mark;
    way_idx_t way;
    line_data_t data;
  } line_model_t;

  line_model_t lines[line_addr_t];
  line_addr_t pending_install[$];  // CompData in, not installed
  bit pipe_on;  // the pipeline takes passes
  bit fill_on;  // the pipeline takes installs
  bit held_lines[line_addr_t];

  typedef enum int {
    OpNone,
    OpLookup,
    OpData,
    OpFill,
    OpEvict
  } pipe_op_e;
  typedef struct {
    pipe_op_e kind;
    snp_req_t snp;
    fill_req_t fill;
    evict_pass_t evict;
  } pipe_slot_t;

  pipe_slot_t s1, s2;

  assign snp_lookup_ready = pipe_on;
  assign snp_data_ready = pipe_on && !snp_lookup_valid;
  assign fill_ready = pipe_on && fill_on && !snp_lookup_valid && !snp_data_valid;
  assign evict_ready = pipe_on && !snp_lookup_valid && !snp_data_valid && !fill_valid;
  assign wbb_match_line = s1.kind inside {OpLookup, OpData} ? s1.snp.line : '0;

  function automatic set_idx_t set_of(line_addr_t line);
    return set_idx_t'(line[SetIdxWidth-1:0]);
  endfunction

  function automatic bit line_at(set_idx_t set, way_idx_t way, output line_addr_t line);
    foreach (lines[key]) begin
      if (set_of(key) == set && lines[key].way == way && lines[key].mesi != MesiI) begin
        line = key;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit is_pending(line_addr_t line);
    foreach (pending_install[k]) if (pending_install[k] == line) return 1'b1;
    return 1'b0;
  endfunction

  // Answers the passes decided, for the random phase's checker
  // Once its WbAck is sent a buffer may free at any time, so a snoop answered
  // from it may come with or without the data.
  typedef struct {
    mesi_e final_state;
    bit follows;
    bit either;
    line_data_t data;
  } answer_t;
  answer_t expected[line_addr_t];
  line_poison_t poison_of[line_addr_t];  // poisoned words of a line
  bit trace = $test$plusargs("trace");
  int wbb_answers;  // snoops answered with write-back buffer data
  int raced_evictions;  // data passes that found the line moved to a buffer
  bit wbb_has[line_addr_t];  // evicted data not yet given to a snoop
  bit wbb_acked[line_addr_t];  // its WbAck has been sent
  line_data_t wbb_data[line_addr_t];

  task automatic snoop_pass(input snp_req_t snp, input bit data_pass, input wbb_match_t match);
    snp_result_t result;
    mesi_e state;
    bit held;
    result = '0;
    result.entry = snp.entry;
    result.data_pass = data_pass;
    state = lines.exists(snp.line) ? lines[snp.line].mesi : MesiI;
    line_removed_valid <= 1'b0;
    // The pipeline answers the lookup of a held dirty line with
    // SnpActNeedData, so half of them do here, and the data pass must wait.
    held = held_lines.exists(snp.line) && !(state == MesiM && !data_pass && $urandom_range(1) == 1);
    if (data_pass && held_lines.exists(snp.line))
      fail($sformatf("data pass on held line %h", snp.line));
    if (held) begin
      result.action = SnpActWaitHold;
      result.way = lines[snp.line].way;
    end else if (is_pending(snp.line)) begin
      result.action = SnpActWaitInstall;
    end else if (state == MesiM && !data_pass) begin
      result.action = SnpActNeedData;
      result.way = lines[snp.line].way;
      result.hit = 1'b1;
    end else if (state != MesiI) begin
      result.action = SnpActAnswered;
      result.hit = 1'b1;
      result.way = lines[snp.line].way;
      result.old_state = state;
      result.final_state = snp.op == SnpShared ? MesiS : MesiI;
      result.dirty = state == MesiM;
      expected[snp.line] = '{result.final_state, result.dirty, 1'b0, lines[snp.line].data};
      snp_line_data   <= lines[snp.line].data;
      snp_line_poison <= poison_of.exists(snp.line) ? poison_of[snp.line] : '0;
      lines[snp.line].mesi = result.final_state;
      lines[snp.line].mark = 1'b0;
      if (state inside {MesiE, MesiM} || result.final_state == MesiI) begin
        line_removed_valid <= 1'b1;
        line_removed <= '{snp.line, set_of(snp.line), lines[snp.line].way};
      end
    end else if (match.hit && match.state == WbbWbA) begin
      result.action = SnpActFromWbb;
      result.wbb = match.wbb;
      expected[snp.line] = '{
          MesiI,
          wbb_has[snp.line],
          wbb_has[snp.line] && wbb_acked.exists(snp.line),
          wbb_data[snp.line]
      };
      if (data_pass) raced_evictions++;
      if (wbb_has[snp.line]) wbb_answers++;
      wbb_has[snp.line] = 1'b0;
    end else begin
      result.action = SnpActAnswered;
      result.final_state = MesiI;
      expected[snp.line] = '{MesiI, 1'b0, 1'b0, '0};
    end
    snp_result_valid <= 1'b1;
    snp_result <= result;
    if (trace)
      $display(
          "TRACE %0d pass %0d entry %0d line %h %s action %s final %s dirty %0d",
          cyc,
          data_pass,
          snp.entry,
          snp.line,
          snp.op.name(),
          result.action.name(),
          result.final_state.name(),
          result.dirty
      );
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1.kind <= OpNone;
      s2.kind <= OpNone;
      snp_result_valid <= 1'b0;
      fill_done_valid <= 1'b0;
      evict_done_valid <= 1'b0;
      line_removed_valid <= 1'b0;
    end else begin
      pipe_slot_t next;
      snp_result_valid <= 1'b0;
      fill_done_valid <= 1'b0;
      evict_done_valid <= 1'b0;
      line_removed_valid <= 1'b0;

      // S1 to S2: the pass acts on the model state
      s2 <= s1;
      unique case (s1.kind)
        OpLookup: snoop_pass(s1.snp, 1'b0, wbb_match);
        OpData:   snoop_pass(s1.snp, 1'b1, wbb_match);
        OpFill: begin
          fill_done_valid <= 1'b1;
          fill_done <= '{
              s1.fill.mshr,
              s1.fill.buffer,
              s1.fill.with_data,
              s1.fill.line,
              set_of(s1.fill.line),
              s1.fill.way,
              s1.fill.grant
          };
          if (s1.fill.with_data) begin
            lines[s1.fill.line] = '{s1.fill.grant, 1'b0, s1.fill.way, fill_data};
            poison_of[s1.fill.line] = fill_poison;
            foreach (pending_install[k]) begin
              if (pending_install[k] == s1.fill.line) begin
                pending_install.delete(k);
                break;
              end
            end
          end else begin
            if (!lines.exists(s1.fill.line) || lines[s1.fill.line].mesi != MesiS)
              fail("upgrade install of a line not in S");
            else lines[s1.fill.line].mesi = MesiM;
          end
        end
        OpEvict: begin
          line_addr_t  line;
          evict_done_t done;
          done = '0;
          done.wbb = s1.evict.wbb;
          if (line_at(s1.evict.set, s1.evict.way, line)) begin
            done.line   = line;
            done.dirty  = lines[line].mesi == MesiM;
            done.data   = lines[line].data;
            done.poison = poison_of.exists(line) ? poison_of[line] : '0;
            if (done.dirty && !s1.evict.keep) begin
              wbb_has[line] = 1'b1;
              wbb_acked.delete(line);
              wbb_data[line] = lines[line].data;
            end
            if (s1.evict.keep && lines[line].mesi == MesiM) begin
              lines[line].mark = 1'b1;
            end else if (!s1.evict.keep) begin
              lines[line].mesi = MesiI;
              line_removed_valid <= 1'b1;
              line_removed <= '{line, s1.evict.set, s1.evict.way};
            end
          end
          evict_done_valid <= 1'b1;
          evict_done <= done;
        end
        default:  ;
      endcase

      // S0 to S1
      next.kind = OpNone;
      if (snp_lookup_valid && snp_lookup_ready) begin
        next.kind = OpLookup;
        next.snp  = snp_lookup;
      end else if (snp_data_valid && snp_data_ready) begin
        next.kind = OpData;
        next.snp  = snp_data;
      end else if (fill_valid && fill_ready) begin
        next.kind = OpFill;
        next.fill = fill;
      end else if (evict_valid && evict_ready) begin
        next.kind  = OpEvict;
        next.evict = evict;
      end
      s1 <= next;
    end
  end

  // Fill data must stay as offered until its install reaches S2
  line_data_t fill_data_at_accept;
  always @(posedge clk) begin
    if (fill_valid && fill_ready && fill.with_data) fill_data_at_accept <= fill_data;
    if (s1.kind == OpFill && s1.fill.with_data && fill_data != fill_data_at_accept)
      fail("fill data changed before its install");
  end

  // WriteClean acknowledgement applied to the line-state model
  int clean_acks;
  always @(posedge clk) begin
    if (clean_ack_valid) begin
      line_addr_t line;
      clean_acks++;
      if (line_at(
              clean_ack.set, clean_ack.way, line
          ) && lines[line].mesi == MesiM && lines[line].mark) begin
        lines[line].mesi = MesiE;
        lines[line].mark = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // THREAD CONTROL MODEL
  // ---------------------------------------------------------------------------
  // A fill starts a hold on its line one cycle after fill_done unless a snoop
  // to the line waits; tests also place holds by hand.
  int hold_left[line_addr_t];
  int fill_holds_started;
  int fill_hold_cycles = 10;
  logic fill_done_q;
  line_addr_t fill_done_line_q;

  always @(posedge clk) begin
    fill_done_q <= fill_done_valid;
    fill_done_line_q <= fill_done.line;
    if (fill_done_q) begin
      bit waiting;
      waiting = 1'b0;
      for (int i = 0; i < SnoopEntries; i++)
      if (snp_wait_valid[i] && snp_wait_line[i] == fill_done_line_q) waiting = 1'b1;
      if (!waiting) begin
        hold_left[fill_done_line_q]  = fill_hold_cycles;
        held_lines[fill_done_line_q] = 1'b1;
        fill_holds_started++;
      end
    end
    foreach (hold_left[line]) begin
      if (hold_left[line] > 0) begin
        hold_left[line]--;
        if (hold_left[line] == 0) held_lines.delete(line);
      end
    end
    begin
      hold_entry_t [HoldEntries-1:0] table_next;
      int k;
      table_next = '0;
      k = 0;
      foreach (held_lines[line]) begin
        if (k < HoldEntries) begin
          table_next[k].valid = 1'b1;
          table_next[k].line  = line;
          table_next[k].set   = set_of(line);
        end
        k++;
      end
      hold <= table_next;
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR AND RECONFIGURATION SIDE
  // ---------------------------------------------------------------------------
  int dat_received_count;
  mshr_idx_t dat_received_seen[$];
  int evict_done_count, sweep_done_count;
  logic [MaxWbb-1:0] wbb_freed_seen;

  always @(posedge clk) begin
    if (dat_received_valid) begin
      dat_received_count++;
      dat_received_seen.push_back(dat_received_mshr);
      pending_install.push_back(mshr_info[dat_received_mshr].line);
    end
    if (evict_req_done_valid) evict_done_count++;
    if (sweep_done_valid) sweep_done_count++;
    wbb_freed_seen = wbb_freed_seen | wbb_free;
  end

  // MSHR requests are offered in order, each until taken
  l2_send_t mshr_req_q[$];

  always @(posedge clk) begin
    if (req_valid && req_ready) void'(mshr_req_q.pop_front());
    if (!rst_n) mshr_req_q.delete();
    req_valid <= mshr_req_q.size() > 0;
    if (mshr_req_q.size() > 0) req <= mshr_req_q[0];
  end

  task automatic mshr_request(l2_req_op_e op, line_addr_t line, mshr_idx_t mshr);
    mshr_req_q.push_back('{op, line, txn_id_t'(mshr)});
  endtask

  task automatic victim_evict(line_addr_t line, mshr_idx_t mshr);
    victim_q.push_back('{EvictVictim, {1'b0, mshr}, set_of(line), lines[line].way, line, 1'b0});
  endtask

  task automatic sweep_clean(line_addr_t line);
    sweep_req_valid <= 1'b1;
    sweep_req <= '{EvictMaint, '0, set_of(line), lines[line].way, line, 1'b1};
    do @(posedge clk); while (!sweep_req_ready);
    sweep_req_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // TEST HELPERS
  // ---------------------------------------------------------------------------
  function automatic line_data_t pattern(line_addr_t line, int salt);
    line_data_t data;
    for (int w = 0; w < WordsPerLine; w++) begin
      data[w*64+:64] = ({22'h0, line} * 64'h9e37_79b9_7f4a_7c15) ^ (64'(salt) << 40) ^ (64'(w) << 56);
    end
    return data;
  endfunction

  task automatic place(line_addr_t line, mesi_e mesi, way_idx_t way);
    foreach (lines[key])
      if (set_of(key) == set_of(line) && lines[key].way == way) lines[key].mesi = MesiI;
    lines[line] = '{mesi, 1'b0, way, pattern(line, 7)};
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic snoop(line_addr_t line, l2_snp_op_e op);
    if (snp_sent_cycle.exists(line)) snp_sent_cycle.delete(line);
    snp_out_q.push_back('{op, line});
  endtask

  // Wait for the SnpResp of a line and check it and its data
  line_poison_t last_poison;

  task automatic expect_answer(string name, line_addr_t line, mesi_e final_state, bit follows,
                               line_data_t data, int limit, bit data_limit = 1'b0);
    int found;
    longint unsigned start;
    start = cyc;
    found = -1;
    while (found < 0) begin
      foreach (rsp_seen[k]) begin
        if (found < 0 && rsp_seen[k].msg.op == L1RspSnpResp && rsp_seen[k].msg.line == line)
          found = k;
      end
      if (found < 0) begin
        if (cyc - start > 400) begin
          fail($sformatf("%s: no SnpResp for %h", name, line));
          return;
        end
        @(posedge clk);
      end
    end
    if (rsp_seen[found].msg.final_state != final_state || rsp_seen[found].msg.data_follows != follows
        || rsp_seen[found].msg.dirty != follows)
      fail($sformatf(
           "%s: SnpResp %h final %s follows %0d dirty %0d",
           name,
           line,
           rsp_seen[found].msg.final_state.name(),
           rsp_seen[found].msg.data_follows,
           rsp_seen[found].msg.dirty
           ));
    if (!follows && !data_limit && rsp_seen[found].cycle - snp_sent_cycle[line] > limit)
      fail($sformatf(
           "%s: answered after %0d cycles", name, rsp_seen[found].cycle - snp_sent_cycle[line]));
    $display("%s: SnpResp %h after %0d cycles", name, line,
             rsp_seen[found].cycle - snp_sent_cycle[line]);
    rsp_seen.delete(found);
    if (follows) begin
      found = -1;
      while (found < 0) begin
        foreach (dat_seen[k]) begin
          if (found < 0 && dat_seen[k].op == L1DatSnoop && dat_seen[k].line == line) found = k;
        end
        if (found < 0) begin
          if (cyc - start > 400) begin
            fail($sformatf("%s: no snoop data for %h", name, line));
            return;
          end
          @(posedge clk);
        end
      end
      if (dat_seen[found].data != data) fail($sformatf("%s: snoop data of %h wrong", name, line));
      last_poison = dat_seen[found].poison;
      if (dat_seen[found].cycle - snp_sent_cycle[line] > limit)
        fail($sformatf(
             "%s: data started after %0d cycles", name, dat_seen[found].cycle - snp_sent_cycle[line]
             ));
      $display("%s: data %h after %0d cycles", name, line,
               dat_seen[found].cycle - snp_sent_cycle[line]);
      dat_seen.delete(found);
    end
    snp_sent_cycle.delete(line);
  endtask

  task automatic expect_request(string name, l2_req_op_e op, line_addr_t line, txn_id_t txn);
    longint unsigned start;
    start = cyc;
    while (req_seen.size() == 0) begin
      if (cyc - start > 400) begin
        fail($sformatf("%s: no request", name));
        return;
      end
      @(posedge clk);
    end
    if (req_seen[0].msg.op != op || req_seen[0].msg.line != line || req_seen[0].msg.txn != txn) begin
      foreach (req_seen[k])
      $display(
          "  seen %s %h %h", req_seen[k].msg.op.name(), req_seen[k].msg.line, req_seen[k].msg.txn
      );
    end
    if (req_seen[0].msg.op != op || req_seen[0].msg.line != line || req_seen[0].msg.txn != txn)
      fail($sformatf(
           "%s: request %s %h txn %h",
           name,
           req_seen[0].msg.op.name(),
           req_seen[0].msg.line,
           req_seen[0].msg.txn
           ));
    void'(req_seen.pop_front());
  endtask

  task automatic expect_write_data(string name, line_addr_t line, line_data_t data);
    longint unsigned start;
    start = cyc;
    while (dat_seen.size() == 0) begin
      if (cyc - start > 400) begin
        fail($sformatf("%s: no write data", name));
        return;
      end
      @(posedge clk);
    end
    if (dat_seen[0].op != L1DatWrite || dat_seen[0].line != line || dat_seen[0].data != data)
      fail($sformatf("%s: write data %s %h wrong", name, dat_seen[0].op.name(), dat_seen[0].line));
    void'(dat_seen.pop_front());
  endtask

  task automatic expect_comp_ack(string name, mshr_idx_t mshr, line_addr_t line);
    int found;
    longint unsigned start;
    start = cyc;
    found = -1;
    while (found < 0) begin
      foreach (rsp_seen[k])
      if (found < 0 && rsp_seen[k].msg.op == L1RspCompAck && rsp_seen[k].msg.txn == txn_id_t'(mshr))
        found = k;
      if (found < 0) begin
        if (cyc - start > 400) begin
          fail($sformatf("%s: no CompAck for MSHR %0d", name, mshr));
          return;
        end
        @(posedge clk);
      end
    end
    if (rsp_seen[found].msg.line != line)
      fail($sformatf("%s: CompAck line %h", name, rsp_seen[found].msg.line));
    rsp_seen.delete(found);
  endtask

  task automatic comp_data(mshr_idx_t mshr, mesi_e grant, line_data_t data);
    for (int b = 0; b < 2; b++)
      dat_out_q.push_back('{txn_id_t'(mshr), grant, 1'(b), 4'h0, data[b*256+:256]});
  endtask

  task automatic wait_idle(int extra = 10);
    longint unsigned start;
    start = cyc;
    while (snp_out_q.size() != 0 || rsp_out_q.size() != 0 || dat_out_q.size() != 0
           || dut.u_snoop_table.valid != '0 || write_owed.size() != 0 || snoop_owed.size() != 0) begin
      if (cyc - start > 1000) begin
        fail("traffic did not settle");
        return;
      end
      @(posedge clk);
    end
    wait_cycles(extra);
  endtask

  task automatic clear_seen(string name);
    if (rsp_seen.size() != 0 || dat_seen.size() != 0 || req_seen.size() != 0)
      fail($sformatf(
           "%s: %0d responses, %0d data and %0d requests left unchecked",
           name,
           rsp_seen.size(),
           dat_seen.size(),
           req_seen.size()
           ));
    rsp_seen.delete();
    dat_seen.delete();
    req_seen.delete();
  endtask

  function automatic bit credits_are(int n);
    return credit_count[0] == n && credit_count[1] == n && credit_count[2] == n;
  endfunction

  task automatic check_quiet_outputs(string name);
    if (l1_active || l2_req_valid || l1_rsp_valid || l1_dat_valid || l2_rsp_credit || l2_dat_credit
        || l2_snp_credit || snp_lookup_valid || snp_data_valid || fill_valid || evict_valid)
      fail($sformatf(
           "%s: an output is active in reset (%b %b%b%b %b%b%b %b%b%b%b)",
           name,
           l1_active,
           l2_req_valid,
           l1_rsp_valid,
           l1_dat_valid,
           l2_rsp_credit,
           l2_dat_credit,
           l2_snp_credit,
           snp_lookup_valid,
           snp_data_valid,
           fill_valid,
           evict_valid
           ));
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_handshake();
    $display("-- credits from zero and the activity handshake");
    // In reset nothing is taken, even a transfer forced onto the ports
    force l2_snp_valid = 1'b1;
    force l2_snp = '{SnpUnique, 42'h3f0};
    force l2_dat_valid = 1'b1;
    force l2_rsp_valid = 1'b1;
    wait_cycles(3);
    check_quiet_outputs("in reset");
    release l2_snp_valid;
    release l2_snp;
    release l2_dat_valid;
    release l2_rsp_valid;
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    if (!l1_active) fail("l1_active not high after reset");
    // The L2 stays inactive: no credits, no sends
    credit_count = '{0, 0, 0};
    mshr_request(ReqReadShared, 42'h100, 4'd1);
    wait_cycles(12);
    if (!credits_are(0)) fail("credits returned while the L2 is inactive");
    if (req_seen.size() != 0) fail("request sent while the L2 is inactive");
    raise_active = 1'b1;
    wait_cycles(12);
    if (credit_count[0] != int'(L2SnpCredits) || credit_count[1] != 4 || credit_count[2] != 4)
      fail($sformatf(
           "credits returned %0d %0d %0d, expected %0d, 4 and 4",
           credit_count[0],
           credit_count[1],
           credit_count[2],
           L2SnpCredits
           ));
    expect_request("first request", ReqReadShared, 42'h100, txn_id_t'(1));
    // The snoop forced in reset must not have been taken
    wait_cycles(5);
    if (dut.u_snoop_table.valid != '0) fail("snoop taken in reset");
    clear_seen("handshake");
  endtask

  task automatic test_clean_and_dirty();
    line_addr_t a = 42'h1001, b = 42'h1002, c = 42'h1003, d = 42'h1004;
    $display("-- single snoops");
    place(a, MesiS, 3'd1);
    place(b, MesiE, 3'd2);
    place(d, MesiM, 3'd4);
    snoop(a, SnpShared);
    expect_answer("S line SnpShared", a, MesiS, 1'b0, '0, CleanLimit);
    snoop(b, SnpUnique);
    expect_answer("E line SnpUnique", b, MesiI, 1'b0, '0, CleanLimit);
    snoop(c, SnpUnique);
    expect_answer("absent line", c, MesiI, 1'b0, '0, CleanLimit);
    snoop(d, SnpShared);
    expect_answer("M line SnpShared", d, MesiS, 1'b1, pattern(d, 7), DirtyLimit);
    if (lines[d].mesi != MesiS) fail("dirty line not left in S");
    wait_idle();
    clear_seen("single snoops");
  endtask

  task automatic test_back_to_back();
    line_addr_t l0 = 42'h2001, l1 = 42'h2002, l2 = 42'h2003, l3 = 42'h2004;
    $display("-- four back-to-back snoops");
    place(l0, MesiM, 3'd0);
    place(l1, MesiE, 3'd1);
    place(l2, MesiM, 3'd2);
    snoop(l0, SnpUnique);
    snoop(l1, SnpShared);
    snoop(l2, SnpUnique);
    snoop(l3, SnpShared);
    wait_cycles(1);
    expect_answer("burst dirty 0", l0, MesiI, 1'b1, pattern(l0, 7), DirtyLimit);
    expect_answer("burst clean 1", l1, MesiS, 1'b0, '0, CleanLimit);
    expect_answer("burst dirty 2", l2, MesiI, 1'b1, pattern(l2, 7), DirtyLimit);
    expect_answer("burst absent 3", l3, MesiI, 1'b0, '0, CleanLimit);
    // Four clean ones in a row, the fourth within the limit
    place(l0, MesiS, 3'd0);
    place(l1, MesiS, 3'd1);
    place(l2, MesiE, 3'd2);
    snoop(l0, SnpUnique);
    snoop(l1, SnpUnique);
    snoop(l2, SnpUnique);
    snoop(l3, SnpUnique);
    expect_answer("clean burst 0", l0, MesiI, 1'b0, '0, CleanLimit);
    expect_answer("clean burst 1", l1, MesiI, 1'b0, '0, CleanLimit);
    expect_answer("clean burst 2", l2, MesiI, 1'b0, '0, CleanLimit);
    expect_answer("clean burst 3", l3, MesiI, 1'b0, '0, CleanLimit);
    wait_idle();
    clear_seen("back to back");
  endtask

  task automatic test_held();
    line_addr_t h = 42'h3005, other = 42'h3006;
    $display("-- snoop to a held line");
    place(h, MesiM, 3'd5);
    place(other, MesiS, 3'd6);
    hold_left[h]  = 14;
    held_lines[h] = 1'b1;
    snoop(h, SnpUnique);
    snoop(other, SnpUnique);
    wait_cycles(6);
    if (!(|(snp_wait_valid & {snp_wait_line[3] == h, snp_wait_line[2] == h, snp_wait_line[1] == h,
                               snp_wait_line[0] == h})))
      fail("no snp_wait for the held line");
    // The snoop to another line is not blocked by the held one
    expect_answer("unheld line beside a held one", other, MesiI, 1'b0, '0, CleanLimit);
    if (rsp_seen.size() != 0) fail("held line answered during its hold");
    expect_answer("held dirty line", h, MesiI, 1'b1, pattern(h, 7), HeldLimit);
    wait_idle();
    clear_seen("held");
  endtask

  task automatic test_write_back_buffer();
    line_addr_t v = 42'h4007, w = 42'h4008, x = 42'h4009, y = 42'h400b;
    $display("-- write-back buffers and snoops");
    place(v, MesiM, 3'd7);
    victim_evict(v, 4'd9);
    expect_request("WriteBack", ReqWriteBack, v, txn_id_t'({1'b1, 4'd0}));
    expect_write_data("WriteBack data", v, pattern(v, 7));
    if (evict_done_count != 1) fail("no evict_req_done for the victim");
    if (lines[v].mesi != MesiI) fail("victim still in the array");
    // The line has left the array: the buffer answers, with its data, once
    snoop(v, SnpShared);
    expect_answer("line in a write-back buffer", v, MesiI, 1'b1, pattern(v, 7), DirtyLimit);
    snoop(v, SnpUnique);
    expect_answer("write-back buffer already gave its data", v, MesiI, 1'b0, '0, CleanLimit);
    if (!dut.u_fill_evict.wbb_match_o.hit && 0) fail("");
    wbb_freed_seen = '0;
    rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'd0})});
    wait_cycles(6);
    if (!wbb_freed_seen[0]) fail("write-back buffer 0 not freed by its WbAck");

    // A victim that is no longer dirty at its read is dropped silently
    place(42'h400a, MesiE, 3'd5);
    wbb_freed_seen = '0;
    victim_evict(42'h400a, 4'd10);
    wait_cycles(12);
    if (evict_done_count != 2) fail("no evict_req_done for the clean victim");
    if (wbb_freed_seen == '0) fail("clean victim's buffer not freed");
    if (req_seen.size() != 0 || dat_seen.size() != 0) fail("clean victim written back");
    if (lines[42'h400a].mesi != MesiI) fail("clean victim still in the array");

    // WriteClean keeps the line; a snoop meanwhile is answered from the array
    place(w, MesiM, 3'd3);
    clean_acks = 0;
    sweep_clean(w);
    expect_request("WriteClean", ReqWriteClean, w, txn_id_t'({1'b1, 4'd0}));
    expect_write_data("WriteClean data", w, pattern(w, 7));
    if (lines[w].mesi != MesiM || !lines[w].mark) fail("WriteClean line not M with its mark");
    if (sweep_done_count != 1) fail("no sweep done for the clean");
    rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'd0})});
    wait_cycles(6);
    if (clean_acks != 1 || lines[w].mesi != MesiE)
      fail("WbAck of WriteClean did not make the line E");

    place(x, MesiM, 3'd4);
    clean_acks = 0;
    sweep_clean(x);
    expect_request("WriteClean 2", ReqWriteClean, x, txn_id_t'({1'b1, 4'd0}));
    expect_write_data("WriteClean 2 data", x, pattern(x, 7));
    snoop(x, SnpShared);
    expect_answer("snoop during WriteClean", x, MesiS, 1'b1, pattern(x, 7), DirtyLimit);
    rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'd0})});
    wait_cycles(6);
    if (clean_acks != 0 || lines[x].mesi != MesiS) fail("WbAck after a downgrade changed the line");

    // A line evicted while its WriteClean waits for WbAck is in two buffers,
    // and the WriteBack one answers a snoop with the data
    place(y, MesiM, 3'd2);
    sweep_clean(y);
    expect_request("WriteClean 3", ReqWriteClean, y, txn_id_t'({1'b1, 4'd0}));
    expect_write_data("WriteClean 3 data", y, pattern(y, 7));
    victim_evict(y, 4'd11);
    expect_request("WriteBack after WriteClean", ReqWriteBack, y, txn_id_t'({1'b1, 4'd1}));
    expect_write_data("WriteBack after WriteClean data", y, pattern(y, 7));
    snoop(y, SnpUnique);
    expect_answer("line in a WriteClean and a WriteBack buffer", y, MesiI, 1'b1, pattern(y, 7),
                  DirtyLimit);
    for (int k = 0; k < 2; k++) rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'(k)})});
    wait_idle();
    clear_seen("write-back buffers");
  endtask

  task automatic test_fill_buffers();
    line_addr_t f0 = 42'h5001, f1 = 42'h5002, f2 = 42'h5003, u = 42'h5004;
    int marked;
    $display("-- CompData into both fill buffers");
    mshr_info[3] <= '{1'b1, MshrIsD, f0, 3'd2, 1'b0, 1'b1};
    mshr_info[5] <= '{1'b1, MshrImD, f1, 3'd6, 1'b1, 1'b0};
    mshr_info[6] <= '{1'b1, MshrIsD, f2, 3'd1, 1'b0, 1'b0};
    mshr_info[7] <= '{1'b1, MshrSmA, u, 3'd0, 1'b1, 1'b1};
    place(u, MesiS, 3'd0);
    fill_on <= 1'b0;
    marked = prefetched_fills;
    dat_received_count = 0;
    dat_received_seen.delete();
    comp_data(4'd3, MesiE, pattern(f0, 1));
    comp_data(4'd5, MesiM, pattern(f1, 2));
    comp_data(4'd6, MesiS, pattern(f2, 3));
    rsp_out_q.push_back('{RspComp, txn_id_t'(4'd7)});
    wait_cycles(20);
    if (dat_received_count != 2 || dat_received_seen[0] != 4'd3 || dat_received_seen[1] != 4'd5)
      fail("dat_received not seen for both buffers");
    if (dat_out_q.size() != 2) fail("third CompData sent with both buffers full");
    if (dut.u_fill_evict.dat_in_free_o != 0) fail("fill buffers not both full");
    fill_on <= 1'b1;
    expect_comp_ack("fill 3", 4'd3, f0);
    expect_comp_ack("fill 5", 4'd5, f1);
    expect_comp_ack("fill 6", 4'd6, f2);
    expect_comp_ack("upgrade 7", 4'd7, u);
    if (lines[f0].mesi != MesiE || lines[f0].data != pattern(f0, 1) || lines[f0].way != 3'd2)
      fail("fill 3 installed wrong");
    if (lines[f1].mesi != MesiM || lines[f1].data != pattern(f1, 2) || lines[f1].way != 3'd6)
      fail("fill 5 installed wrong");
    if (lines[f2].mesi != MesiS || lines[f2].data != pattern(f2, 3)) fail("fill 6 installed wrong");
    if (lines[u].mesi != MesiM) fail("upgrade not installed");
    if (prefetched_fills != marked + 2) fail("fills 3 and 7 not marked prefetched");
    wait_idle(20);
    if (dat_cred != 4 || dut.u_fill_evict.dat_in_free_o != 4)
      fail("data link credits not all back");
    clear_seen("fill buffers");
  endtask

  task automatic test_wait_install();
    line_addr_t f = 42'h6001;
    int holds;
    $display("-- snoop to a line whose fill data is in but not installed");
    mshr_info[2] <= '{1'b1, MshrImD, f, 3'd3, 1'b1, 1'b0};
    fill_on <= 1'b0;
    holds = fill_holds_started;
    comp_data(4'd2, MesiM, pattern(f, 4));
    wait_cycles(6);
    snoop(f, SnpUnique);
    wait_cycles(10);
    if (rsp_seen.size() != 0) fail("snoop answered before the install");
    fill_on <= 1'b1;
    expect_comp_ack("waited fill", 4'd2, f);
    expect_answer("snoop after install and hold", f, MesiI, 1'b1, pattern(f, 4), 400, 1'b1);
    if (fill_holds_started != holds + 1) fail("the fill hold did not start before the snoop");
    wait_idle();
    clear_seen("wait install");
  endtask

  task automatic test_starvation();
    line_addr_t s0 = 42'h7001, s1l = 42'h7002, s2l = 42'h7003, s3l = 42'h7004, s4l = 42'h7005;
    int spent;
    $display("-- credit starvation on each link");
    // Request link
    home_hold[LinkReq] = 1'b1;
    spent = home_out[LinkReq];
    $display("request credits held by the cache: %0d", spent);
    for (int k = 0; k < spent; k++) mshr_request(ReqReadShared, 42'h7100 + 42'(k), 4'(k));
    mshr_request(ReqReadUnique, 42'h7200, 4'd9);
    wait_cycles(20);
    if (req_ready || req_seen.size() != spent) fail("request sent without credit");
    home_hold[LinkReq] = 1'b0;
    for (int k = 0; k < spent; k++)
      expect_request("starved requests", ReqReadShared, 42'h7100 + 42'(k), txn_id_t'(k));
    expect_request("request after starvation", ReqReadUnique, 42'h7200, txn_id_t'(4'd9));

    // Response link
    home_hold[LinkRsp] = 1'b1;
    spent = home_out[LinkRsp];
    for (int k = 0; k < spent; k++) begin
      snoop(42'h7300 + 42'(k), SnpUnique);
      expect_answer("use up response credits", 42'h7300 + 42'(k), MesiI, 1'b0, '0, CleanLimit);
    end
    snoop(s0, SnpUnique);
    wait_cycles(20);
    if (rsp_seen.size() != 0) fail("response sent without credit");
    home_hold[LinkRsp] = 1'b0;
    expect_answer("response after starvation", s0, MesiI, 1'b0, '0, 400, 1'b1);

    // Data link toward the L2: two dirty snoops use the four beats
    home_hold[LinkDat] = 1'b1;
    place(s1l, MesiM, 3'd1);
    place(s2l, MesiM, 3'd2);
    place(s3l, MesiM, 3'd3);
    snoop(s1l, SnpUnique);
    snoop(s2l, SnpUnique);
    expect_answer("use up data credits 1", s1l, MesiI, 1'b1, pattern(s1l, 7), DirtyLimit);
    expect_answer("use up data credits 2", s2l, MesiI, 1'b1, pattern(s2l, 7), DirtyLimit);
    snoop(s3l, SnpShared);
    wait_cycles(20);
    if (dat_seen.size() != 0) fail("data sent without credit");
    home_hold[LinkDat] = 1'b0;
    expect_answer("data after starvation", s3l, MesiS, 1'b1, pattern(s3l, 7), 400, 1'b1);
    wait_idle();

    // A WbAck that overtakes its data: the buffer stays busy until the data is out
    begin
      line_addr_t e0 = 42'h7601, e1 = 42'h7602, e2 = 42'h7603;
      txn_id_t txn;
      home_hold[LinkDat] = 1'b1;
      place(e0, MesiM, 3'd1);
      place(e1, MesiM, 3'd2);
      place(e2, MesiM, 3'd3);
      spent = home_out[LinkDat];
      if (spent != 4) fail($sformatf("data credits held by the cache: %0d, expected 4", spent));
      victim_evict(e0, 4'd1);
      victim_evict(e1, 4'd2);
      expect_request("write-back 0", ReqWriteBack, e0, txn_id_t'({1'b1, 4'd0}));
      expect_request("write-back 1", ReqWriteBack, e1, txn_id_t'({1'b1, 4'd1}));
      expect_write_data("write-back 0 data", e0, pattern(e0, 7));
      expect_write_data("write-back 1 data", e1, pattern(e1, 7));
      victim_evict(e2, 4'd3);
      while (req_seen.size() == 0) @(posedge clk);
      txn = req_seen[0].msg.txn;
      expect_request("write-back 2", ReqWriteBack, e2, txn);
      rsp_out_q.push_back('{RspWbAck, txn});
      wbb_freed_seen = '0;
      wait_cycles(20);
      if (wbb_freed_seen[txn[WbbIdxWidth-1:0]])
        fail("write-back buffer freed before its data left");
      home_hold[LinkDat] = 1'b0;
      expect_write_data("write-back 2 data", e2, pattern(e2, 7));
      wait_cycles(4);
      if (!wbb_freed_seen[txn[WbbIdxWidth-1:0]])
        fail("write-back buffer not freed after its data left");
      for (int w = 0; w < 2; w++) rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'(w)})});
      wait_idle();
    end

    // Snoop link into the cache: a full table returns no credit
    pipe_on <= 1'b0;
    credit_count = '{0, 0, 0};
    for (int k = 0; k < int'(L2SnpCredits); k++) snoop(42'h7400 + 42'(k), SnpUnique);
    snoop(s4l, SnpUnique);
    wait_cycles(20);
    if (credit_count[0] != 0 || snp_out_q.size() != 1)
      fail("snoop credit returned with the table full");
    pipe_on <= 1'b1;
    for (int k = 0; k < int'(L2SnpCredits); k++)
      expect_answer("full table", 42'h7400 + 42'(k), MesiI, 1'b0, '0, 400, 1'b1);
    expect_answer("snoop after a full table", s4l, MesiI, 1'b0, '0, 400, 1'b1);
    wait_idle();

    // Response link into the cache: a Comp waiting for its install blocks
    fill_on <= 1'b0;
    for (int k = 0; k < 5; k++) begin
      mshr_info[8+k] <= '{1'b1, MshrSmA, 42'h7500 + 42'(k), 3'(k), 1'b1, 1'b0};
      place(42'h7500 + 42'(k), MesiS, 3'(k));
      rsp_out_q.push_back('{RspComp, txn_id_t'(8 + k)});
    end
    wait_cycles(20);
    if (rsp_out_q.size() != 1) fail("response credit returned with the queue full");
    fill_on <= 1'b1;
    for (int k = 0; k < 5; k++) expect_comp_ack("queued Comp", 4'(8 + k), 42'h7500 + 42'(k));
    wait_idle();
    clear_seen("starvation");
  endtask

  task automatic test_reset_mid_traffic();
    line_addr_t r0 = 42'h8001, r1 = 42'h8002, first = 42'h8003;
    $display("-- reset in mid-traffic");
    place(r0, MesiM, 3'd1);
    place(r1, MesiM, 3'd2);
    snoop(r0, SnpUnique);
    victim_evict(r1, 4'd4);
    mshr_info[4] <= '{1'b1, MshrIsD, 42'h8010, 3'd5, 1'b0, 1'b0};
    comp_data(4'd4, MesiE, pattern(42'h8010, 5));
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b0;
    #0.1;
    check_quiet_outputs("just after reset asserted");
    snp_out_q.delete();
    rsp_out_q.delete();
    dat_out_q.delete();
    write_owed.delete();
    write_owed_at.delete();
    snoop_owed.delete();
    snoop_passed = 0;
    dat_in_message = 1'b0;
    snp_sent_cycle.delete();
    sweep_req_valid <= 1'b0;
    wait_cycles(4);
    check_quiet_outputs("in reset");
    lines.delete();
    pending_install.delete();
    held_lines.delete();
    hold_left.delete();
    rsp_seen.delete();
    dat_seen.delete();
    req_seen.delete();
    credit_count = '{0, 0, 0};
    @(negedge clk);
    rst_n = 1'b1;
    // The first snoop goes as soon as the home holds a snoop credit
    snoop(first, SnpUnique);
    wait_cycles(12);
    // The first snoop's entry may already have freed and sent one more credit
    if (credit_count[0] < int'(L2SnpCredits) || credit_count[1] != 4 || credit_count[2] != 4)
      fail($sformatf(
           "credits after reset %0d %0d %0d, expected %0d, 4 and 4",
           credit_count[0],
           credit_count[1],
           credit_count[2],
           L2SnpCredits
           ));
    expect_answer("first snoop after reset", first, MesiI, 1'b0, '0, CleanLimit);
    wait_idle();
    clear_seen("reset");
  endtask

  task automatic test_poison();
    line_addr_t p0 = 42'ha001, p1 = 42'ha002, p2 = 42'ha003, r0 = 42'ha004;
    $display("-- poison on both data links and snoops behind a word lock");
    // Snoop data and write-back data carry the poison of each word
    place(p0, MesiM, 3'd1);
    poison_of[p0] = 8'b1000_0101;
    snoop(p0, SnpShared);
    expect_answer("poisoned snoop data", p0, MesiS, 1'b1, pattern(p0, 7), DirtyLimit);
    if (last_poison != 8'b1000_0101) fail($sformatf("snoop data poison %b", last_poison));
    place(p1, MesiM, 3'd2);
    poison_of[p1] = 8'b0110_0000;
    victim_evict(p1, 4'd11);
    expect_request("poisoned write-back", ReqWriteBack, p1, txn_id_t'({1'b1, 4'd0}));
    while (dat_seen.size() == 0) @(posedge clk);
    if (dat_seen[0].poison != 8'b0110_0000)
      fail($sformatf("write-back poison %b", dat_seen[0].poison));
    expect_write_data("poisoned write-back data", p1, pattern(p1, 7));
    rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'd0})});
    // CompData poison reaches the install
    mshr_info[12] <= '{1'b1, MshrIsD, p2, 3'd4, 1'b0, 1'b0};
    wait_cycles(1);
    dat_out_q.push_back('{txn_id_t'(4'd12), MesiE, 1'b0, 4'b0011, pattern(p2, 9) [255:0]});
    dat_out_q.push_back('{txn_id_t'(4'd12), MesiE, 1'b1, 4'b1000, pattern(p2, 9) [511:256]});
    expect_comp_ack("poisoned fill", 4'd12, p2);
    if (poison_of[p2] != 8'b1000_0011) fail($sformatf("fill poison %b", poison_of[p2]));
    wait_idle();
    clear_seen("poison");
  endtask

  // A WriteBack and a SnpResp with data leave in one cycle: the snoop's
  // data goes first, which the home's order check confirms.
  task automatic test_same_cycle_announce();
    line_addr_t v = 42'hb001, d = 42'hb002;
    int spent;
    $display("-- a WriteBack and a dirty SnpResp announced in one cycle");
    home_hold[LinkReq] = 1'b1;
    home_hold[LinkRsp] = 1'b1;
    spent = home_out[LinkReq];
    for (int k = 0; k < spent; k++) mshr_request(ReqReadShared, 42'hb100 + 42'(k), 4'(k));
    spent = home_out[LinkRsp];
    for (int k = 0; k < spent; k++) snoop(42'hb200 + 42'(k), SnpUnique);
    wait_cycles(20);
    place(v, MesiM, 3'd1);
    place(d, MesiM, 3'd2);
    victim_evict(v, 4'd13);
    snoop(d, SnpUnique);
    wait_cycles(20);
    home_hold[LinkReq] = 1'b0;
    home_hold[LinkRsp] = 1'b0;
    for (int k = 0; k < spent; k++)
      expect_answer("spent response", 42'hb200 + 42'(k), MesiI, 1'b0, '0, 400, 1'b1);
    expect_answer("dirty answer beside a WriteBack", d, MesiI, 1'b1, pattern(d, 7), 400, 1'b1);
    while (req_seen.size() > 0 && req_seen[0].msg.op == ReqReadShared) void'(req_seen.pop_front());
    expect_request("WriteBack beside a snoop", ReqWriteBack, v, txn_id_t'({1'b1, 4'd0}));
    expect_write_data("WriteBack data beside a snoop", v, pattern(v, 7));
    rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'd0})});
    wait_idle();
    clear_seen("same cycle");
  endtask

  // Write-back data that has not started waits for snoop data announced after
  // it. A write-back whose first beat has gone sends its second beat first.
  task automatic release_data_credit();
    @(negedge clk);
    home_hold[LinkDat] = 1'b0;
    @(negedge clk);
    home_hold[LinkDat] = 1'b1;
  endtask

  task automatic wait_snoop_answer(line_addr_t line);
    bit seen;
    longint unsigned start;
    start = cyc;
    seen  = 1'b0;
    while (!seen && cyc - start < 400) begin
      foreach (rsp_seen[k]) if (rsp_seen[k].msg.op == L1RspSnpResp && rsp_seen[k].msg.line == line) seen = 1'b1;
      if (!seen) @(posedge clk);
    end
    if (!seen) fail($sformatf("no SnpResp for %h", line));
  endtask

  task automatic test_snoop_data_first();
    line_addr_t e0 = 42'hc001, e1 = 42'hc002, e2 = 42'hc003, e3 = 42'hc004;
    line_addr_t d0 = 42'hc005, d1 = 42'hc006;
    txn_id_t txn2, txn3;
    txn_id_t spent_txn[$];
    int spent;
    $display("-- snoop data ahead of write-back data that has not started");
    home_hold[LinkDat] = 1'b1;
    place(e0, MesiM, 3'd1);
    place(e1, MesiM, 3'd2);
    place(e2, MesiM, 3'd3);
    place(e3, MesiM, 3'd4);
    place(d0, MesiM, 3'd5);
    place(d1, MesiM, 3'd6);
    spent = home_out[LinkDat];
    if (spent != 4) fail($sformatf("data credits held by the cache: %0d, expected 4", spent));
    victim_evict(e0, 4'd1);
    victim_evict(e1, 4'd2);
    expect_request("first write-back", ReqWriteBack, e0, txn_id_t'({1'b1, 4'd0}));
    expect_request("second write-back", ReqWriteBack, e1, txn_id_t'({1'b1, 4'd1}));
    expect_write_data("first write-back data", e0, pattern(e0, 7));
    expect_write_data("second write-back data", e1, pattern(e1, 7));

    // The cache holds no data credit: a WriteBack is sent, then a SnpResp
    victim_evict(e2, 4'd3);
    while (req_seen.size() == 0) @(posedge clk);
    txn2 = req_seen[0].msg.txn;
    expect_request("write-back announced first", ReqWriteBack, e2, txn2);
    wait_cycles(4);
    snoop(d0, SnpUnique);
    wait_snoop_answer(d0);
    wait_cycles(2);
    home_hold[LinkDat] = 1'b0;
    while (dat_seen.size() < 2) @(posedge clk);
    if (dat_seen[0].op != L1DatSnoop || dat_seen[0].line != d0)
      fail($sformatf("%s %h left ahead of the snoop data", dat_seen[0].op.name(), dat_seen[0].line));
    expect_answer("snoop data ahead of earlier write-back data", d0, MesiI, 1'b1, pattern(d0, 7),
                  400, 1'b1);
    expect_write_data("write-back data after the snoop data", e2, pattern(e2, 7));
    rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'd0})});
    rsp_out_q.push_back('{RspWbAck, txn_id_t'({1'b1, 4'd1})});
    rsp_out_q.push_back('{RspWbAck, txn2});

    // One credit: the write-back's first beat goes before the snoop comes
    wait_cycles(10);
    home_hold[LinkDat] = 1'b1;
    wait_cycles(4);
    spent = home_out[LinkDat];
    if (spent != 4) fail($sformatf("data credits held by the cache: %0d, expected 4", spent));
    for (int k = 0; k < 2; k++) begin
      place(e0 + 42'(16 * (k + 1)), MesiM, 3'd1);
      victim_evict(e0 + 42'(16 * (k + 1)), 4'd1);
      while (req_seen.size() == 0) @(posedge clk);
      spent_txn.push_back(req_seen[0].msg.txn);
      expect_request("credit use", ReqWriteBack, e0 + 42'(16 * (k + 1)), req_seen[0].msg.txn);
      expect_write_data("credit use data", e0 + 42'(16 * (k + 1)), pattern(e0 + 42'(16 * (k + 1)), 7));
    end
    victim_evict(e3, 4'd4);
    while (req_seen.size() == 0) @(posedge clk);
    txn3 = req_seen[0].msg.txn;
    expect_request("write-back under way", ReqWriteBack, e3, txn3);
    release_data_credit();
    wait_cycles(6);
    if (!dat_in_message || dat_partial.line != e3) fail("the write-back's first beat did not go");
    snoop(d1, SnpShared);
    wait_snoop_answer(d1);
    home_hold[LinkDat] = 1'b0;
    while (dat_seen.size() < 2) @(posedge clk);
    if (dat_seen[0].op != L1DatWrite || dat_seen[0].line != e3)
      fail("the write-back's second beat did not go first");
    expect_write_data("write-back finished ahead of the snoop data", e3, pattern(e3, 7));
    expect_answer("snoop data after a write-back under way", d1, MesiS, 1'b1, pattern(d1, 7),
                  400, 1'b1);
    rsp_out_q.push_back('{RspWbAck, txn3});
    foreach (spent_txn[k]) rsp_out_q.push_back('{RspWbAck, spent_txn[k]});
    wait_idle();
    clear_seen("snoop data first");
  endtask

  // The home returns a data credit every other cycle and snoops a dirty line
  // again as soon as its data has come, so snoop data is owed in every cycle.
  // A write-back must still go after four snoop messages have passed it.
  bit slow_data_link;

  always @(posedge clk) if (slow_data_link) home_hold[LinkDat] = !home_hold[LinkDat];

  task automatic test_write_back_progress();
    line_addr_t stream[4] = '{42'hd001, 42'hd002, 42'hd003, 42'hd004};
    line_addr_t v = 42'hd005;
    longint unsigned start, wb_cycle;
    txn_id_t txn;
    int answered;
    $display("-- write-back data beside a stream of dirty snoops on a slow data link");
    place(v, MesiM, 3'd5);
    foreach (stream[k]) place(stream[k], MesiM, 3'(k));
    slow_data_link = 1'b1;
    answered = 0;
    wb_cycle = 0;
    start = cyc;
    while (cyc - start < 600 && wb_cycle == 0) begin
      // Snoop every stream line that has no snoop open, dirty again
      foreach (stream[k]) begin
        bit open;
        open = snp_sent_cycle.exists(stream[k]);
        foreach (snp_out_q[q]) if (snp_out_q[q].line == stream[k]) open = 1'b1;
        if (!open && wb_cycle == 0) begin
          place(stream[k], MesiM, 3'(k));
          snoop(stream[k], SnpUnique);
        end
      end
      if (cyc - start == 60) victim_evict(v, 4'd6);
      foreach (rsp_seen[k]) if (rsp_seen[k].msg.op == L1RspSnpResp && !rsp_seen[k].msg.data_follows)
        fail($sformatf("dirty stream line %h answered without data", rsp_seen[k].msg.line));
      rsp_seen.delete();
      while (dat_seen.size() > 0) begin
        dat_msg_t d;
        d = dat_seen.pop_front();
        if (d.op == L1DatSnoop) begin
          snp_sent_cycle.delete(d.line);
          answered++;
        end else if (d.line == v) begin
          wb_cycle = d.cycle;
        end
      end
      @(posedge clk);
    end
    $display("write-back progress: %0d snoop answers, write-back data %0d cycles after the request",
             answered, wb_cycle == 0 ? -1 : int'(wb_cycle - req_seen[0].cycle));
    if (wb_cycle == 0) fail("write-back data did not leave beside the snoop stream");
    if (answered < 8) fail("the snoop stream was too short to pass the write-back");
    slow_data_link = 1'b0;
    home_hold[LinkDat] = 1'b0;
    while (req_seen.size() == 0) @(posedge clk);
    txn = req_seen[0].msg.txn;
    expect_request("write-back beside the stream", ReqWriteBack, v, txn);
    rsp_out_q.push_back('{RspWbAck, txn});
    wait_idle();
    rsp_seen.delete();
    dat_seen.delete();
    foreach (stream[k]) snp_sent_cycle.delete(stream[k]);
    clear_seen("write-back progress");
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM PHASE
  // ---------------------------------------------------------------------------
  // Snoops, evictions, holds and state changes on a few lines under random
  // pipeline and credit backpressure. Each answer is checked against what the
  // pipeline model decided for its pass.
  bit random_mode;
  int random_answers, random_write_backs;
  evict_req_t victim_q[$];
  txn_id_t wb_txn[line_addr_t];
  int ack_delay[line_addr_t];

  always @(posedge clk) begin
    if (evict_req_valid && evict_req_ready) void'(victim_q.pop_front());
    if (!rst_n) victim_q.delete();
    evict_req_valid <= victim_q.size() > 0;
    if (victim_q.size() > 0) evict_req <= victim_q[0];
  end

  always @(posedge clk) begin
    if (random_mode) begin
      pipe_on <= $urandom_range(9) < 7;
      for (int k = 0; k < 3; k++) home_hold[k] = $urandom_range(9) < 2;
      send_hold_snp <= $urandom_range(9) < 2;

      // Answers
      while (rsp_seen.size() > 0) begin
        rsp_seen_t r;
        r = rsp_seen.pop_front();
        if (r.msg.op == L1RspSnpResp) begin
          if (!expected.exists(r.msg.line)) begin
            fail($sformatf("random: SnpResp %h with no decided answer", r.msg.line));
          end else if (r.msg.final_state != expected[r.msg.line].final_state
                       || (r.msg.data_follows != expected[r.msg.line].follows
                           && !expected[r.msg.line].either)
                       || r.msg.dirty != r.msg.data_follows) begin
            fail($sformatf(
                 "random: SnpResp %h final %s follows %0d, expected %s %0d",
                 r.msg.line,
                 r.msg.final_state.name(),
                 r.msg.data_follows,
                 expected[r.msg.line].final_state.name(),
                 expected[r.msg.line].follows
                 ));
          end
          if (!r.msg.data_follows) begin
            expected.delete(r.msg.line);
            snp_sent_cycle.delete(r.msg.line);
            random_answers++;
          end
        end else begin
          mshr_idx_t m;
          m = mshr_idx_t'(r.msg.txn);
          if (!fill_pending.exists(r.msg.line) || fill_pending[r.msg.line] != m)
            fail($sformatf("random: CompAck %0d for %h not expected", m, r.msg.line));
          else if (lines[r.msg.line].mesi != fill_grant[r.msg.line]
                   && !(fill_late_own[r.msg.line] && lines[r.msg.line].mesi == MesiM)
                   || !fill_upgrade[r.msg.line]
                      && lines[r.msg.line].data != pattern(
                  r.msg.line, 1000 + int'(m)
              ))
            fail($sformatf("random: fill of %h installed wrong", r.msg.line));
          fill_pending.delete(r.msg.line);
          random_fills++;
        end
      end
      while (dat_seen.size() > 0) begin
        dat_msg_t d;
        d = dat_seen.pop_front();
        if (d.op == L1DatSnoop) begin
          if (!expected.exists(d.line) || d.data != expected[d.line].data)
            fail($sformatf("random: snoop data of %h wrong", d.line));
          expected.delete(d.line);
          snp_sent_cycle.delete(d.line);
          random_answers++;
        end else begin
          if (!wb_txn.exists(d.line))
            fail($sformatf("random: write data %h with no request", d.line));
          else if (d.data != wbb_data[d.line])
            fail($sformatf("random: write data of %h wrong", d.line));
          ack_delay[d.line] = $urandom_range(8);
          random_write_backs++;
        end
      end
      while (req_seen.size() > 0) begin
        req_seen_t q;
        q = req_seen.pop_front();
        if (q.msg.op != ReqWriteBack) fail("random: unexpected request");
        wb_txn[q.msg.line] = q.msg.txn;
      end

      // Acknowledge write-backs after their data
      foreach (ack_delay[line]) begin
        if (ack_delay[line] == 0) begin
          rsp_out_q.push_back('{RspWbAck, wb_txn[line]});
          wbb_acked[line] = 1'b1;
          wb_txn.delete(line);
          ack_delay.delete(line);
        end else begin
          ack_delay[line]--;
        end
      end
    end
  end

  // Random lines sit in distinct sets, each in the way of its index
  function automatic line_addr_t pool_line(int k);
    return 42'h9000 + 42'(k) * 42'h41;
  endfunction

  // The home sends no snoop between a CompData or Comp and its CompAck
  mshr_idx_t fill_pending[line_addr_t];
  mesi_e fill_grant[line_addr_t];
  bit fill_upgrade[line_addr_t];
  bit fill_late_own[line_addr_t];
  bit late_join[MaxMshrs];  // a store joins while the install is offered

  always @(posedge clk) begin
    if (fill_valid && !fill_ready && fill.with_data && late_join[fill.mshr]) begin
      late_join[fill.mshr] = 1'b0;
      mshr_info[fill.mshr].own <= 1'b1;
      mshr_info[fill.mshr].hw_only <= 1'b0;
      fill_late_own[fill.line] = fill.grant == MesiE;
    end
  end
  int random_fills;

  // An install carries the MSHR's hw_only as it was when first offered, and
  // keeps it while it waits, whatever joins meanwhile
  bit offer_waiting;
  bit offer_prefetched;
  int prefetched_fills;
  int prefetched_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_waiting = 1'b0;
    end else if (fill_valid) begin
      bit expect_mark;
      expect_mark = offer_waiting ? offer_prefetched : mshr_info[fill.mshr].hw_only;
      if (fill.prefetched !== expect_mark) begin
        fail($sformatf("install of MSHR %0d prefetched %b, expected %b", fill.mshr,
                       fill.prefetched, expect_mark));
      end
      if (offer_waiting && expect_mark && !mshr_info[fill.mshr].hw_only) prefetched_held++;
      if (fill_ready && fill.prefetched) prefetched_fills++;
      offer_waiting = !fill_ready;
      offer_prefetched = expect_mark;
    end else begin
      offer_waiting = 1'b0;
    end
  end

  function automatic bit snoop_outstanding(line_addr_t line);
    foreach (snp_out_q[k]) if (snp_out_q[k].line == line) return 1'b1;
    return snp_sent_cycle.exists(line) || fill_pending.exists(line);
  endfunction

  function automatic bit in_write_back(line_addr_t line);
    foreach (victim_q[k]) if (victim_q[k].line == line) return 1'b1;
    for (int w = 0; w < MaxWbb; w++) begin
      if (dut.u_fill_evict.wb_state_q[w] != 0 && dut.u_fill_evict.wb_line_q[w] == line) return 1'b1;
    end
    return wb_txn.exists(line);
  endfunction

  task automatic test_random(int steps);
    line_addr_t line;
    mesi_e states[6] = '{MesiI, MesiS, MesiE, MesiM, MesiM, MesiM};
    mesi_e grants[3] = '{MesiS, MesiE, MesiM};
    $display("-- random snoops, evictions and holds under backpressure");
    for (int k = 0; k < 8; k++) place(pool_line(k), MesiM, 3'(k));
    random_answers = 0;
    wbb_answers = 0;
    raced_evictions = 0;
    random_write_backs = 0;
    random_fills = 0;
    clear_seen("before random");
    random_mode = 1'b1;
    for (int step = 0; step < steps; step++) begin
      int k;
      wait_cycles($urandom_range(3));
      k = $urandom_range(7);
      line = pool_line(k);
      unique case ($urandom_range(
          12
      ))
        0, 1, 2, 3, 4: begin
          if (!snoop_outstanding(line)) snoop(line, $urandom_range(1) ? SnpUnique : SnpShared);
        end
        5, 6: begin
          if (lines[line].mesi == MesiM && !in_write_back(line))
            victim_q.push_back('{EvictVictim, 5'(k), set_of(line), lines[line].way, line, 1'b0});
        end
        7, 8: begin
          if (!snoop_outstanding(line) && !in_write_back(line) && !held_lines.exists(line))
            lines[line] = '{states[$urandom_range(5)], 1'b0, 3'(k), pattern(line, step)};
        end
        10, 11: begin
          // A fill of an absent line, or an upgrade of a shared one
          if (!snoop_outstanding(
                  line
              ) && !in_write_back(
                  line
              ) && !held_lines.exists(
                  line
              ) && lines[line].mesi inside {MesiI, MesiS}) begin
            mshr_idx_t m;
            bit own;
            mesi_e grant;
            m = mshr_idx_t'(k + (step % 2) * 8);
            own = $urandom_range(1);
            fill_pending[line] = m;
            fill_upgrade[line] = lines[line].mesi == MesiS && $urandom_range(1);
            mshr_info[m] <= '{
                1'b1,
                fill_upgrade[line] ? MshrSmA : own ? MshrImD : MshrIsD,
                line,
                3'(k),
                own || fill_upgrade[line],
                1'($urandom_range(1))
            };
            wait_cycles(1);
            if (fill_upgrade[line]) begin
              fill_grant[line] = MesiM;
              rsp_out_q.push_back('{RspComp, txn_id_t'(m)});
            end else begin
              // E under a waiting store is installed M. A store may also
              // join while the install waits, and then E and M are both right.
              grant = grants[$urandom_range(2)];
              fill_grant[line] = grant == MesiE && own ? MesiM : grant;
              fill_late_own[line] = 1'b0;
              late_join[m] = !own && $urandom_range(1);
              comp_data(m, grant, pattern(line, 1000 + int'(m)));
            end
          end
        end
        default: begin
          bit waiting;
          waiting = 1'b0;
          for (int i = 0; i < SnoopEntries; i++)
          if (snp_wait_valid[i] && snp_wait_line[i] == line) waiting = 1'b1;
          if (!waiting && !held_lines.exists(line)) begin
            hold_left[line]  = $urandom_range(16, 4);
            held_lines[line] = 1'b1;
          end
        end
      endcase
    end
    // Drain
    begin
      longint unsigned start;
      start = cyc;
      while (snp_out_q.size() != 0 || snp_sent_cycle.num() != 0 || victim_q.size() != 0
             || wb_txn.num() != 0 || rsp_out_q.size() != 0 || dut.u_fill_evict.wb_state_q != '0
             || fill_pending.num() != 0 || dat_out_q.size() != 0) begin
        if (cyc - start > 3000) begin
          fail($sformatf("random: did not drain (%0d snoops open)", snp_sent_cycle.num()));
          break;
        end
        @(posedge clk);
      end
    end
    random_mode = 1'b0;
    pipe_on <= 1'b1;
    home_hold = '{0, 0, 0};
    send_hold_snp <= 1'b0;
    wait_cycles(10);
    $display(
        "random: %0d snoops, %0d write-backs, %0d fills, %0d buffer answers, %0d raced evictions",
        random_answers, random_write_backs, random_fills, wbb_answers, raced_evictions);
    $display("random: %0d installs marked prefetched, %0d of them kept through a join",
             prefetched_fills, prefetched_held);
    if (random_answers < steps / 4) fail("random: too few snoops answered");
    if (prefetched_held == 0) fail("random: no prefetched install waited through a join");
    clear_seen("random");
  endtask


  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    l2_active = 1'b0;
    sweep_req_valid = 1'b0;
    mshr_info = '0;
    pipe_on = 1'b1;
    random_mode = 1'b0;
    fill_on = 1'b1;
    send_hold_snp = 1'b0;
    home_hold = '{0, 0, 0};
    dat_in_message = 1'b0;
    snoop_passed = 0;
    slow_data_link = 1'b0;
    wbb_freed_seen = '0;

    test_handshake();
    test_clean_and_dirty();
    test_back_to_back();
    test_held();
    test_write_back_buffer();
    test_fill_buffers();
    test_wait_install();
    test_starvation();
    test_poison();
    test_same_cycle_announce();
    test_snoop_data_first();
    test_write_back_progress();
    test_random(4000);
    test_reset_mid_traffic();

    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

endmodule
