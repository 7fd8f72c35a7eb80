// Pipeline S2: outcome, data and misses of a core request.
`include "mkl1_assert.svh"

module mkl1_pipe_s2_core
  import mkl1_pkg::*;
#(
    parameter bit EnableSecded = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass in S2 and its S1 results
    /* verilator lint_off UNUSEDSIGNAL */
    input core_req_t   core_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        doomed_i,
    input logic        conflict_i,      // the pass before changed what S1 read
    input line_addr_t  line_i,
    input logic        hit_i,
    input way_idx_t    way_i,
    input line_state_t state_i,
    input logic        owned_i,
    input logic        shared_i,
    input logic        evicting_i,
    input way_mask_t   parity_error_i,
    input logic        join_i,
    input logic        rsv_valid_i,
    input byte_mask_t  fwd_mask_i,
    input word_t       fwd_data_i,
    input logic        coalesce_hit_i,
    input logic        locked_i,
    input logic        victim_none_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input code_word_t  word_code_i,     // check bits are already in the syndrome
    /* verilator lint_on UNUSEDSIGNAL */
    input ecc_t        syndrome_i,

    // Fill capture of the thread
    input logic  capture_hit_i,
    input word_t capture_data_i,
    input logic  capture_poison_i,

    // Unit levels
    input thread_mask_t config_stop_i,
    input thread_mask_t sb_full_i,
    input thread_mask_t sb_empty_i,
    input thread_mask_t mq_room_i,
    input thread_mask_t own_room_i,        // room for an ownership request
    input logic         prefetch_ok_i,
    input thread_mask_t mq_demand_free_i,
    input thread_mask_t cbo_busy_i,

    // AMO function
    output amo_e  amo_op_o,
    output size_e amo_size_o,
    output word_t amo_old_o,
    output word_t amo_operand_o,
    input  word_t amo_result_i,

    // Decision
    output byte_mask_t   access_mask_o,
    output outcome_e     outcome_o,
    output park_reason_e reason_o,
    output word_t        rsp_data_o,
    output logic         rsp_error_o,
    output logic         parity_drop_o,
    output logic         state_write_valid_o,
    output line_state_t  state_write_o,
    output logic         sb_write_valid_o,
    output sb_write_t    sb_write_o,
    output logic         miss_go_o,
    output miss_kind_e   miss_kind_o,
    output logic         victim_go_o,
    output logic         upgrade_go_o,
    output logic         repl_touch_valid_o,
    output logic         cbo_valid_o,
    output logic         rmw_write_valid_o,
    output word_t        rmw_write_data_o,
    output logic         rsv_set_valid_o,
    output logic         rsv_write_valid_o,
    output logic         scrub_valid_o,
    output logic         err_valid_o,
    output err_kind_e    err_kind_o
);

  `include "mkl1_ecc.svh"

  // ---------------------------------------------------------------------------
  // WORD DATA
  // ---------------------------------------------------------------------------
  thread_id_t       thread;
  word_idx_t        word;
  logic       [2:0] byte_offset;
  byte_mask_t       access_mask;
  word_t            raw_word;
  word_t            corrected;
  logic             single_error;
  logic             double_error;
  word_t            merged;
  logic             fwd_covers;

  assign thread       = core_i.thread;
  assign word         = core_i.offset[LineOffsetWidth-1:3];
  assign byte_offset  = core_i.offset[2:0];
  assign access_mask  = core_i.op == OpStore ? core_i.mask : size_mask(core_i.size, byte_offset);
  assign raw_word     = word_code_i[WordWidth-1:0];
  assign corrected    = EnableSecded ? ecc_correct(raw_word, syndrome_i) : raw_word;
  assign single_error = EnableSecded && ecc_single(syndrome_i);
  assign double_error = EnableSecded && ecc_double(syndrome_i);
  assign merged       = merge_bytes(corrected, fwd_data_i, fwd_mask_i);
  assign fwd_covers   = (access_mask & ~fwd_mask_i) == '0;

  // ---------------------------------------------------------------------------
  // DECISION
  // ---------------------------------------------------------------------------
  outcome_e     outcome;
  park_reason_e reason;
  word_t        rsp_data;
  logic         rsp_error;
  logic         wants_unique;
  logic         miss_go;
  miss_kind_e   miss_kind;
  logic         victim_go;
  logic         upgrade_go;
  logic         err_valid;
  err_kind_e    err_kind;

  always_comb begin
    outcome             = OutComplete;
    reason              = ParkNone;
    rsp_data            = '0;
    rsp_error           = 1'b0;
    wants_unique        = 1'b0;
    parity_drop_o       = 1'b0;
    state_write_valid_o = 1'b0;
    state_write_o       = state_i;
    sb_write_valid_o    = 1'b0;
    sb_write_o          = '0;
    miss_go             = 1'b0;
    miss_kind           = MissLoad;
    victim_go           = 1'b0;
    upgrade_go          = 1'b0;
    repl_touch_valid_o  = 1'b0;
    cbo_valid_o         = 1'b0;
    rmw_write_valid_o   = 1'b0;
    rmw_write_data_o    = '0;
    rsv_set_valid_o     = 1'b0;
    rsv_write_valid_o   = 1'b0;
    scrub_valid_o       = 1'b0;
    err_valid           = 1'b0;
    err_kind            = ErrNone;

    if (doomed_i) begin
      outcome = OutReplay;
    end else if (config_stop_i[thread]) begin
      outcome = OutPark;
      reason  = ParkConfig;
    end else if (memory_op(
            core_i.op
        ) && core_i.op != OpStore && misaligned(
            core_i.size, byte_offset
        )) begin
      rsp_error = 1'b1;
    end else if (conflict_i && !(core_i.op == OpLoad && capture_hit_i)) begin
      outcome = OutReplay;
    end else if (parity_error_i != '0) begin
      // Drop the line with the bad tag and try again
      outcome       = OutReplay;
      parity_drop_o = 1'b1;
    end else begin
      unique case (core_i.op)
        OpFence: begin
          if (!sb_empty_i[thread]) begin
            outcome = OutPark;
            reason  = ParkSbDrain;
          end else if (cbo_busy_i[thread]) begin
            outcome = OutPark;
            reason  = ParkMaint;
          end
        end

        OpPrefetchR, OpPrefetchW: begin
          wants_unique = core_i.op == OpPrefetchW;
          if (hit_i && !evicting_i) begin
            repl_touch_valid_o = 1'b1;
          end
          if (!evicting_i && mq_room_i[thread] && prefetch_ok_i && !join_i) begin
            if (shared_i && wants_unique) begin
              miss_go    = 1'b1;
              upgrade_go = 1'b1;
            end else if (!hit_i && !victim_none_i) begin
              miss_go   = 1'b1;
              victim_go = 1'b1;
            end
          end
          miss_kind = wants_unique ? MissPrefetchW : MissPrefetchR;
        end

        OpCboClean, OpCboInval: begin
          if (!sb_empty_i[thread]) begin
            outcome = OutPark;
            reason  = ParkSbDrain;
          end else if (cbo_busy_i[thread]) begin
            outcome = OutPark;
            reason  = ParkMaint;
          end else begin
            cbo_valid_o = 1'b1;
          end
        end

        OpStore: begin
          if (core_i.mask == '0) begin
            outcome = OutComplete;
          end else if (sb_full_i[thread] && !coalesce_hit_i) begin
            outcome = OutPark;
            reason  = ParkSbFull;
          end else if (evicting_i) begin
            outcome = OutReplay;
          end else begin
            sb_write_valid_o  = 1'b1;
            sb_write_o.thread = thread;
            sb_write_o.line   = line_i;
            sb_write_o.word   = word;
            sb_write_o.data   = core_i.data;
            sb_write_o.mask   = access_mask;
            sb_write_o.owned  = owned_i;
            sb_write_o.way    = way_i;
            miss_kind         = MissStore;
            if (owned_i) begin
              repl_touch_valid_o  = 1'b1;
              state_write_valid_o = state_i.mesi != MesiM || state_i.clean_pending;
              state_write_o       = make_state(MesiM, 1'b0, 1'b0, 1'b0);
            end else if (own_room_i[thread]) begin
              if (join_i) begin
                miss_go = 1'b1;
              end else if (shared_i) begin
                miss_go    = 1'b1;
                upgrade_go = 1'b1;
              end else if (!victim_none_i) begin
                miss_go   = 1'b1;
                victim_go = 1'b1;
              end
            end
            sb_write_o.own_requested = miss_go;
          end
        end

        OpLoad: begin
          miss_kind = MissLoad;
          if (capture_hit_i) begin
            rsp_data = align_load(
              merge_bytes(
                capture_data_i, fwd_data_i, fwd_mask_i
              ),
              core_i.size,
              byte_offset,
              core_i.sign_extend
            );
            rsp_error = capture_poison_i && !fwd_covers;
          end else if (locked_i) begin
            outcome = OutReplay;
          end else if (hit_i) begin
            repl_touch_valid_o = 1'b1;
            rsp_data = align_load(merged, core_i.size, byte_offset, core_i.sign_extend);
            rsp_error = double_error && !fwd_covers;
          end else begin
            miss_go = 1'b1;
          end
        end

        OpLr: begin
          miss_kind = MissLr;
          if (!sb_empty_i[thread]) begin
            outcome = OutPark;
            reason  = ParkSbDrain;
          end else if (locked_i) begin
            outcome = OutReplay;
          end else if (hit_i) begin
            repl_touch_valid_o = 1'b1;
            rsv_set_valid_o = !double_error;
            rsp_data = align_load(corrected, core_i.size, byte_offset, core_i.sign_extend);
            rsp_error = double_error;
          end else begin
            miss_go = 1'b1;
          end
        end

        OpSc, OpAmo: begin
          miss_kind = core_i.op == OpSc ? MissSc : MissAmo;
          if (!sb_empty_i[thread]) begin
            outcome = OutPark;
            reason  = ParkSbDrain;
          end else if (locked_i || evicting_i) begin
            outcome = OutReplay;
          end else if (core_i.op == OpSc && !rsv_valid_i) begin
            rsp_data = word_t'(1);
          end else if (owned_i) begin
            repl_touch_valid_o = 1'b1;
            if (double_error) begin
              // Poisoned word: no write, the error is reported instead
              rsp_data  = word_t'(core_i.op == OpSc);
              rsp_error = 1'b1;
            end else begin
              rmw_write_valid_o   = 1'b1;
              rsv_write_valid_o   = 1'b1;
              state_write_valid_o = state_i.mesi != MesiM || state_i.clean_pending;
              state_write_o       = make_state(MesiM, 1'b0, 1'b0, 1'b0);
              if (core_i.op == OpSc) begin
                rmw_write_data_o = merge_bytes(corrected, core_i.data, access_mask);
                rsp_data         = '0;
              end else begin
                // A 32-bit AMO returns its old value sign-extended, as AMO*.W
                // writes rd. The sign_extend field belongs to loads and LR.
                rmw_write_data_o =
                    merge_bytes(corrected, amo_result_i << (8 * byte_offset), access_mask);
                rsp_data = align_load(corrected, core_i.size, byte_offset, core_i.size == SizeWord);
              end
            end
          end else if (core_i.op == OpSc && !shared_i) begin
            rsp_data = word_t'(1);
          end else begin
            miss_go = 1'b1;
          end
        end

        default: ;
      endcase

      // Demand misses park on the line, or replay when the thread's
      // demand slot or every allowed way is taken.
      if (miss_go && is_demand_miss(miss_kind)) begin
        if (!mq_demand_free_i[thread]) begin
          miss_go = 1'b0;
          outcome = OutReplay;
        end else if (join_i) begin
          outcome = OutPark;
          reason  = ParkMiss;
        end else if (shared_i) begin
          upgrade_go = 1'b1;
          outcome    = OutPark;
          reason     = ParkMiss;
        end else if (victim_none_i) begin
          miss_go = 1'b0;
          outcome = OutReplay;
        end else begin
          victim_go = 1'b1;
          outcome   = OutPark;
          reason    = ParkMiss;
        end
      end

      // Single-bit errors seen by a word read are scrubbed
      if (reads_word(
              core_i.op
          ) && hit_i && outcome == OutComplete && !capture_hit_i && !locked_i) begin
        scrub_valid_o = single_error;
        if (single_error || double_error) begin
          err_valid = 1'b1;
          err_kind  = double_error ? ErrDataUncorrectable : ErrDataCorrected;
        end
      end
    end
  end

  assign access_mask_o = access_mask;
  assign outcome_o     = outcome;
  assign reason_o      = reason;
  assign rsp_data_o    = rsp_data;
  assign rsp_error_o   = rsp_error;
  assign miss_go_o     = miss_go;
  assign miss_kind_o   = miss_kind;
  assign victim_go_o   = victim_go;
  assign upgrade_go_o  = upgrade_go;
  assign err_valid_o   = err_valid;
  assign err_kind_o    = err_kind;

  // AMO operands at bit 0
  assign amo_op_o      = core_i.amo;
  assign amo_size_o    = core_i.size;
  assign amo_old_o     = align_load(corrected, core_i.size, byte_offset, 1'b0);
  assign amo_operand_o = align_load(core_i.data, core_i.size, byte_offset, 1'b0);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(S2CoreOwnershipOnHit, (owned_i || shared_i) |-> hit_i && !(owned_i && shared_i))
  `MKL1_ASSERT(S2CoreAmoWordSigned,
               core_i.op == OpAmo && core_i.size == SizeWord && outcome == OutComplete && !rsp_error
               |-> rsp_data[WordWidth-1:32] == {(WordWidth - 32){rsp_data[31]}})

endmodule
