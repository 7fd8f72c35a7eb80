// APB4 completer holding the configuration registers and reading back status.
`include "mkl1_assert.svh"

module mkl1_apb_regs
  import mkl1_pkg::*;
#(
  parameter int unsigned NumThreads = DefThreads,
  parameter int unsigned NumSets = DefSets,
  parameter int unsigned NumWays = DefWays,
  parameter int unsigned NumMshrs = DefMshrs,
  parameter bit EnableSecded = 1'b1,
  parameter bit EnablePartition = 1'b1,
  parameter bit EnableCounters = 1'b1,
  parameter bit EnablePrefetch = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  input logic [ApbAddrWidth-1:0] paddr_i,
  input logic [ApbDataWidth-1:0] pwdata_i,
  input logic [ApbDataWidth/8-1:0] pstrb_i,
  input logic [2:0] pprot_i,
  output logic pready_o,
  output logic [ApbDataWidth-1:0] prdata_o,
  output logic pslverr_o,

  output way_mask_t part_mask_o[MaxThreads],
  output thread_mask_t thread_park_o,
  output logic way_cmd_valid_o,
  output way_idx_t way_cmd_way_o,
  output logic way_cmd_disable_o,
  output logic maint_cmd_valid_o,
  output maint_req_t maint_cmd_o,
  output logic maint_cmd_whole_o,
  output logic [4:0] err_w1c_o,
  output logic [4:0] err_irq_enable_o,
  output logic [15:0] retire_threshold_o,
  output logic counter_enable_o,
  output logic counter_clear_o,
  output thread_mask_t pf_enable_o,
  output distance_t pf_distance_o,
  output logic way_predict_o,

  input logic links_active_i,
  input logic way_busy_i,
  input logic way_refused_i,
  input way_mask_t way_enabled_i,
  input way_mask_t way_disabled_i,
  input thread_mask_t quiesced_i,
  input logic maint_busy_i,
  input logic [4:0] err_status_i,
  input logic err_log_valid_i,
  input err_report_t err_log_i,
  input logic [31:0] err_count_i[NumErrKinds],
  input logic [31:0] err_way_count_i[MaxWays],
  input logic [31:0] counter_i[NumCounters]
);

  localparam int unsigned StrbWidth = ApbDataWidth / 8;
  localparam int unsigned SetBits = $clog2(NumSets);
  localparam logic [ApbAddrWidth-1:0] PartMaskEnd = RegPartMaskBase + ApbAddrWidth'(4 * MaxThreads);
  localparam logic [ApbAddrWidth-1:0] ErrCountEnd = RegErrCountBase + ApbAddrWidth'(4 * NumErrKinds);
  localparam logic [ApbAddrWidth-1:0] ErrWayCountEnd = RegErrWayCountBase + ApbAddrWidth'(4 * MaxWays);
  localparam logic [ApbAddrWidth-1:0] CounterEnd = RegCounterBase + ApbAddrWidth'(4 * NumCounters);
  localparam way_mask_t BuildWays = way_mask_t'((1 << NumWays) - 1);

  // Register selects, decoded in the setup phase
  typedef struct packed {
    logic mapped;
    logic thread_park;
    logic way_cmd;
    logic way_status;
    logic maint_cmd;
    logic maint_addr_lo;
    logic maint_addr_hi;
    logic part_mask;
    logic err_status;
    logic err_irq_enable;
    logic err_retire;
    logic counter_ctrl;
    logic prefetch_ctrl;
    logic way_predict;
  } select_t;

  // ---------------------------------------------------------------------------
  // TRANSFER PHASES
  // ---------------------------------------------------------------------------
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  logic access;
  logic write;
  logic capture;

  assign access = psel_i && penable_i && live_q;
  assign write = access && pwrite_i;

  // The address is held from the setup phase to the end of the access, so the
  // decode and the read mux run in the setup phase and are registered. The
  // access phase then only strobes the selected register. Capture also runs
  // in an access that cannot end yet, the one in the cycle after reset.
  assign capture = psel_i && !access;

  // ---------------------------------------------------------------------------
  // ADDRESS DECODE
  // ---------------------------------------------------------------------------
  logic [ApbAddrWidth-1:0] addr;
  logic in_part_mask;
  logic in_err_count;
  logic in_err_way_count;
  logic in_counter;
  logic [ThreadIdWidth-1:0] part_index;
  select_t select;

  assign addr = {paddr_i[ApbAddrWidth-1:2], 2'b00};
  assign in_part_mask = (addr >= RegPartMaskBase) && (addr < PartMaskEnd);
  assign in_err_count = (addr >= RegErrCountBase) && (addr < ErrCountEnd);
  assign in_err_way_count = (addr >= RegErrWayCountBase) && (addr < ErrWayCountEnd);
  assign in_counter = (addr >= RegCounterBase) && (addr < CounterEnd);
  assign part_index = ThreadIdWidth'((addr - RegPartMaskBase) >> 2);

  always_comb begin
    select = '0;
    unique case (addr)
      RegThreadPark: select.thread_park = 1'b1;
      RegWayCmd: select.way_cmd = 1'b1;
      RegWayStatus: select.way_status = 1'b1;
      RegMaintCmd: select.maint_cmd = 1'b1;
      RegMaintAddrLo: select.maint_addr_lo = 1'b1;
      RegMaintAddrHi: select.maint_addr_hi = 1'b1;
      RegErrStatus: select.err_status = 1'b1;
      RegErrIrqEnable: select.err_irq_enable = 1'b1;
      RegErrRetireThreshold: select.err_retire = 1'b1;
      RegCounterCtrl: select.counter_ctrl = 1'b1;
      RegPrefetchCtrl: select.prefetch_ctrl = 1'b1;
      RegWayPredict: select.way_predict = 1'b1;
      default: select.part_mask = in_part_mask;
    endcase

    unique case (addr)
      RegId, RegVersion, RegBuild, RegGeometry,
      RegStatus, RegWayEnable, RegWayCmd, RegWayStatus,
      RegThreadPark, RegThreadQuiesced, RegMaintCmd,
      RegMaintAddrLo, RegMaintAddrHi, RegMaintStatus, RegPrefetchCtrl, RegWayPredict,
      RegErrStatus, RegErrIrqEnable, RegErrLogInfo,
      RegErrLogAddrLo, RegErrLogAddrHi, RegErrRetireThreshold,
      RegCounterCtrl:
      select.mapped = 1'b1;
      default: select.mapped = in_part_mask || in_err_count || in_err_way_count || in_counter;
    endcase
  end

  select_t select_q;
  logic [ThreadIdWidth-1:0] part_index_q;

  // ---------------------------------------------------------------------------
  // WRITE DATA
  // ---------------------------------------------------------------------------
  logic [ApbDataWidth-1:0] wmask;
  logic [ApbDataWidth-1:0] wdata;

  always_comb begin
    for (int b = 0; b < StrbWidth; b++) begin
      wmask[b*8+:8] = {8{pstrb_i[b]}};
    end
  end

  // A byte whose strobe is low keeps its value, and writes no one to a W1C bit
  assign wdata = pwdata_i & wmask;

  function automatic logic [ApbDataWidth-1:0] merge(logic [ApbDataWidth-1:0] old_value);
    return (old_value & ~wmask) | wdata;
  endfunction

  // ---------------------------------------------------------------------------
  // CONFIGURATION REGISTERS
  // ---------------------------------------------------------------------------
  way_mask_t part_mask_q[MaxThreads];
  thread_mask_t thread_park_q;
  logic [31:0] maint_addr_lo_q;
  logic [15:0] maint_addr_hi_q;
  logic [4:0] err_irq_enable_q;
  logic [15:0] retire_threshold_q;
  logic counter_enable_q;
  thread_mask_t pf_enable_q;
  logic [2:0] pf_distance_q;  // distance less one
  logic way_predict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < MaxThreads; t++) begin
        part_mask_q[t] <= '1;
      end
      thread_park_q <= '0;
      maint_addr_lo_q <= '0;
      maint_addr_hi_q <= '0;
      err_irq_enable_q <= '0;
      retire_threshold_q <= '0;
      counter_enable_q <= 1'b0;
      pf_enable_q <= '0;
      pf_distance_q <= 3'(PrefetchResetDistance - 1);
      way_predict_q <= 1'b1;
    end else if (write) begin
      if (select_q.part_mask && EnablePartition) begin
        part_mask_q[part_index_q] <= way_mask_t'(merge(32'(part_mask_q[part_index_q])));
      end
      if (select_q.thread_park) begin
        thread_park_q <= thread_mask_t'(merge(32'(thread_park_q)));
      end
      if (select_q.maint_addr_lo) begin
        maint_addr_lo_q <= merge(maint_addr_lo_q) & 32'hffff_ffc0;
      end
      if (select_q.maint_addr_hi) begin
        maint_addr_hi_q <= 16'(merge(32'(maint_addr_hi_q)));
      end
      if (select_q.err_irq_enable && EnableSecded) begin
        err_irq_enable_q <= 5'(merge(32'(err_irq_enable_q)));
      end
      if (select_q.err_retire && EnableSecded) begin
        retire_threshold_q <= 16'(merge(32'(retire_threshold_q)));
      end
      if (select_q.counter_ctrl && EnableCounters) begin
        counter_enable_q <= merge(32'(counter_enable_q))[0];
      end
      if (select_q.prefetch_ctrl && EnablePrefetch) begin
        pf_enable_q <= thread_mask_t'(merge(32'(pf_enable_q)));
        pf_distance_q <= merge({21'd0, pf_distance_q, 8'd0})[10:8];
      end
      if (select_q.way_predict) begin
        way_predict_q <= merge(32'(way_predict_q))[0];
      end
    end
  end

  for (genvar t = 0; t < MaxThreads; t++) begin : gen_part_mask
    if (EnablePartition && t < NumThreads) begin : gen_on
      assign part_mask_o[t] = part_mask_q[t] & BuildWays;
    end else begin : gen_off
      assign part_mask_o[t] = BuildWays;
    end
  end

  assign thread_park_o = thread_park_q & thread_mask_t'((1 << NumThreads) - 1);
  assign err_irq_enable_o = EnableSecded ? err_irq_enable_q : '0;
  assign retire_threshold_o = EnableSecded ? retire_threshold_q : '0;
  assign counter_enable_o = EnableCounters && counter_enable_q;
  assign pf_enable_o = EnablePrefetch ? pf_enable_q & thread_mask_t'((1 << NumThreads) - 1) : '0;
  assign pf_distance_o = distance_t'(pf_distance_q) + distance_t'(1);
  assign way_predict_o = way_predict_q;

  // ---------------------------------------------------------------------------
  // COMMAND PULSES
  // ---------------------------------------------------------------------------
  assign way_cmd_valid_o = write && select_q.way_cmd;
  assign way_cmd_way_o = way_idx_t'(wdata[2:0]);
  assign way_cmd_disable_o = wdata[8];

  assign maint_cmd_valid_o = write && select_q.maint_cmd;
  assign maint_cmd_whole_o = wdata[3];

  always_comb begin
    maint_cmd_o = '0;
    maint_cmd_o.by_addr = wdata[2];
    maint_cmd_o.kind = maint_kind_e'(wdata[1:0]);
    maint_cmd_o.line = line_addr_t'({maint_addr_hi_q, maint_addr_lo_q[31:LineOffsetWidth]});
    maint_cmd_o.set = set_idx_t'(wdata[13:8]) & set_idx_t'((1 << SetBits) - 1);
    maint_cmd_o.way = way_idx_t'(wdata[18:16]);
  end

  assign err_w1c_o = (write && select_q.err_status) ? wdata[4:0] : '0;
  assign counter_clear_o = write && select_q.counter_ctrl && wdata[1] && EnableCounters;

  // ---------------------------------------------------------------------------
  // READ BACK
  // ---------------------------------------------------------------------------
  logic way_refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_refused_q <= 1'b0;
    end else if (way_refused_i) begin
      way_refused_q <= 1'b1;
    end else if (write && select_q.way_status && wdata[1]) begin
      way_refused_q <= 1'b0;
    end
  end

  logic [ApbDataWidth-1:0] rdata;
  logic [ApbDataWidth-1:0] table_data;

  // Indexed registers. The counter table is padded to a power of two, so
  // each index selects through a plain mux and no read passes an array end.
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);
  localparam int unsigned CounterSlots = 1 << CounterIndexWidth;

  logic [2:0] err_index;
  logic [2:0] err_way_index;
  logic [CounterIndexWidth-1:0] counter_index;
  logic [31:0] counter_slot[CounterSlots];

  assign err_index = 3'((addr - RegErrCountBase) >> 2);
  assign err_way_index = 3'((addr - RegErrWayCountBase) >> 2);
  assign counter_index = CounterIndexWidth'((addr - RegCounterBase) >> 2);

  for (genvar n = 0; n < CounterSlots; n++) begin : gen_counter_slot
    if (n < NumCounters) begin : gen_used
      assign counter_slot[n] = counter_i[n];
    end else begin : gen_pad
      assign counter_slot[n] = '0;
    end
  end

  always_comb begin
    table_data = '0;
    if (in_part_mask && EnablePartition) begin
      table_data |= 32'(part_mask_o[part_index]);
    end
    if (in_err_count && EnableSecded) begin
      table_data |= err_count_i[err_index];
    end
    if (in_err_way_count && EnableSecded) begin
      table_data |= err_way_count_i[err_way_index];
    end
    if (in_counter && EnableCounters) begin
      table_data |= counter_slot[counter_index];
    end
  end

  always_comb begin
    unique case (addr)
      RegId: rdata = BlockId;
      RegVersion: rdata = BlockVersion;
      RegBuild: rdata = {28'd0, EnablePrefetch, EnableCounters, EnablePartition, EnableSecded};
      RegGeometry: rdata = {8'(SetBits), 8'(NumMshrs), 8'(NumWays), 8'(NumThreads)};
      RegStatus: rdata = {29'd0, maint_busy_i, way_busy_i, links_active_i};
      RegWayEnable: rdata = 32'(way_enabled_i);
      RegWayStatus: rdata = {16'd0, way_disabled_i, 6'd0, way_refused_q, way_busy_i};
      RegThreadPark: rdata = 32'(thread_park_q);
      RegThreadQuiesced: rdata = 32'(quiesced_i);
      RegMaintAddrLo: rdata = maint_addr_lo_q;
      RegMaintAddrHi: rdata = 32'(maint_addr_hi_q);
      RegMaintStatus: rdata = {31'd0, maint_busy_i};
      RegPrefetchCtrl: rdata = EnablePrefetch ? {21'd0, pf_distance_q, pf_enable_q} : '0;
      RegWayPredict: rdata = {31'd0, way_predict_q};
      RegErrStatus: rdata = EnableSecded ? 32'(err_status_i) : '0;
      RegErrIrqEnable: rdata = 32'(err_irq_enable_o);
      RegErrLogInfo: begin
        rdata = '0;
        if (EnableSecded) begin
          rdata = {8'd0, err_log_i.syndrome, err_log_i.word, err_log_i.way, err_log_i.set,
                   err_log_i.kind, err_log_valid_i};
        end
      end
      RegErrLogAddrLo: rdata = EnableSecded ? {err_log_i.line[25:0], 6'd0} : '0;
      RegErrLogAddrHi: rdata = EnableSecded ? 32'(err_log_i.line[LineAddrWidth-1:26]) : '0;
      RegErrRetireThreshold: rdata = 32'(retire_threshold_o);
      RegCounterCtrl: rdata = {31'd0, counter_enable_o};
      default: rdata = table_data;
    endcase
  end

  // ---------------------------------------------------------------------------
  // SETUP-PHASE REGISTERS
  // ---------------------------------------------------------------------------
  // A read returns the register as it stood in the cycle before its access.
  logic [ApbDataWidth-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
      part_index_q <= '0;
      rdata_q <= '0;
    end else if (capture) begin
      select_q <= select;
      part_index_q <= part_index;
      rdata_q <= pwrite_i ? '0 : rdata;
    end
  end

  // No wait states. The completer answers no access until its reset has ended.
  assign pready_o = access;
  assign prdata_o = (access && !pwrite_i) ? rdata_q : '0;
  assign pslverr_o = access && !select_q.mapped;

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0], wdata[31:19], wdata[15:14], wdata[7:5]};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `MKL1_ASSERT(penable_needs_psel, penable_i |-> psel_i)
  `MKL1_ASSERT(setup_before_access, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `MKL1_ASSERT(access_after_setup, (psel_i && penable_i) |-> $past(psel_i))
  `MKL1_ASSERT(access_holds_address, (psel_i && penable_i) |-> $stable({paddr_i, pwrite_i}))
  `MKL1_ASSERT(pslverr_only_when_ready, pslverr_o |-> pready_o)
  `MKL1_ASSERT(pf_distance_in_range, pf_distance_o >= distance_t'(1)
                                     && pf_distance_o <= distance_t'(PrefetchMaxDistance))
  `MKL1_ASSERT(pf_enable_only_present,
               (pf_enable_o & ~thread_mask_t'((1 << NumThreads) - 1)) == '0)

endmodule
