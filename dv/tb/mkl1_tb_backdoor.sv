// Testbench backdoor into the design's data and tag arrays, for planting bit errors.
package mkl1_tb_backdoor_pkg;

  typedef logic [127:0] entry_t;

  // One RAM of the design, as the behavioural model of the RAM wrapper holds it
  virtual class mkl1_ram_access;
    int unsigned width;
    int unsigned depth;

    pure virtual function entry_t peek(int unsigned addr);
    pure virtual function void poke(int unsigned addr, entry_t value);
  endclass

  // The way prediction's copy of the partial tags, an entry per set and way
  virtual class mkl1_copy_access;
    int unsigned width;  // partial tag and its parity bit on top

    pure virtual function entry_t peek(int unsigned set, int unsigned way);
    pure virtual function void poke(int unsigned set, int unsigned way, entry_t value);
  endclass

  // Data banks by group * 16 + bank, tag RAMs by way
  mkl1_ram_access data_banks[int unsigned];
  mkl1_ram_access tag_rams[int unsigned];
  mkl1_copy_access copy;
  int unsigned groups;
  int unsigned banks;
  bit irq_level;
  event falling_edge;

  // Every access of a test goes after the falling edge, away from the
  // design's reads and writes at the rising one.
  task automatic settle();
    @(falling_edge);
  endtask

  function automatic bit ready();
    return data_banks.num() == groups * banks && tag_rams.num() == banks && banks != 0 && copy != null;
  endfunction

  function automatic entry_t data_peek(int unsigned group, int unsigned bank, int unsigned addr);
    return data_banks[group*16+bank].peek(addr);
  endfunction

  function automatic void data_poke(int unsigned group, int unsigned bank, int unsigned addr, entry_t value);
    data_banks[group*16+bank].poke(addr, value);
  endfunction

  function automatic entry_t tag_peek(int unsigned way, int unsigned set);
    return tag_rams[way].peek(set);
  endfunction

  function automatic void tag_poke(int unsigned way, int unsigned set, entry_t value);
    tag_rams[way].poke(set, value);
  endfunction

  function automatic entry_t copy_peek(int unsigned way, int unsigned set);
    return copy.peek(set, way);
  endfunction

  function automatic void copy_poke(int unsigned way, int unsigned set, entry_t value);
    copy.poke(set, way, value);
  endfunction

endpackage

module mkl1_tb_backdoor #(
  parameter int unsigned NumWays = 8
) (
  input logic clk_i,
  input logic irq_i
);

  import mkl1_tb_backdoor_pkg::*;

  localparam int unsigned Groups = 2;

  // ---------------------------------------------------------------------------
  // DATA BANKS
  // ---------------------------------------------------------------------------
  for (genvar group = 0; group < Groups; group++) begin : g_group
    for (genvar bank = 0; bank < NumWays; bank++) begin : g_bank
      class bank_access extends mkl1_ram_access;
        function new();
          width = $bits(mkl1_tb.dut.u_pipe.u_data.g_group[group].g_bank[bank].u_ram.g_flops.mem_q[0]);
          depth = $size(mkl1_tb.dut.u_pipe.u_data.g_group[group].g_bank[bank].u_ram.g_flops.mem_q);
        endfunction

        virtual function entry_t peek(int unsigned addr);
          return entry_t'(mkl1_tb.dut.u_pipe.u_data.g_group[group].g_bank[bank].u_ram.g_flops.mem_q[addr]);
        endfunction

        virtual function void poke(int unsigned addr, entry_t value);
          mkl1_tb.dut.u_pipe.u_data.g_group[group].g_bank[bank].u_ram.g_flops.mem_q[addr] =
              value[$bits(mkl1_tb.dut.u_pipe.u_data.g_group[group].g_bank[bank].u_ram.g_flops.mem_q[0])-1:0];
        endfunction
      endclass

      initial begin
        bank_access access;
        access = new();
        data_banks[group*16+bank] = access;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TAG RAMS
  // ---------------------------------------------------------------------------
  for (genvar way = 0; way < NumWays; way++) begin : g_way
    class tag_access extends mkl1_ram_access;
      function new();
        width = $bits(mkl1_tb.dut.u_pipe.u_tags.g_way[way].g_used.u_ram.g_flops.mem_q[0]);
        depth = $size(mkl1_tb.dut.u_pipe.u_tags.g_way[way].g_used.u_ram.g_flops.mem_q);
      endfunction

      virtual function entry_t peek(int unsigned addr);
        return entry_t'(mkl1_tb.dut.u_pipe.u_tags.g_way[way].g_used.u_ram.g_flops.mem_q[addr]);
      endfunction

      virtual function void poke(int unsigned addr, entry_t value);
        mkl1_tb.dut.u_pipe.u_tags.g_way[way].g_used.u_ram.g_flops.mem_q[addr] =
            value[$bits(mkl1_tb.dut.u_pipe.u_tags.g_way[way].g_used.u_ram.g_flops.mem_q[0])-1:0];
      endfunction
    endclass

    initial begin
      tag_access access;
      access = new();
      tag_rams[way] = access;
    end
  end

  // ---------------------------------------------------------------------------
  // PARTIAL TAG COPY
  // ---------------------------------------------------------------------------
  class partial_copy_access extends mkl1_copy_access;
    function new();
      width = $bits(mkl1_tb.dut.u_pipe.u_way_predict.entry_q[0][0]);
    endfunction

    virtual function entry_t peek(int unsigned set, int unsigned way);
      return entry_t'(mkl1_tb.dut.u_pipe.u_way_predict.entry_q[set][way]);
    endfunction

    virtual function void poke(int unsigned set, int unsigned way, entry_t value);
      mkl1_tb.dut.u_pipe.u_way_predict.entry_q[set][way] =
          value[$bits(mkl1_tb.dut.u_pipe.u_way_predict.entry_q[0][0])-1:0];
    endfunction
  endclass

  initial begin
    partial_copy_access access;
    access = new();
    copy = access;
  end

  initial begin
    groups = Groups;
    banks = NumWays;
  end

  always @(negedge clk_i) begin
    irq_level = irq_i;
    ->falling_edge;
  end

endmodule
