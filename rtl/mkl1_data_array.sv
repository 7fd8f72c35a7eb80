// Data array: two word groups of rotated banks, one main and one side access a cycle.
`include "mkl1_assert.svh"

module mkl1_data_array
  import mkl1_pkg::*;
#(
    parameter int unsigned NumSets = DefSets,
    parameter int unsigned NumWays = DefWays,
    parameter bit EnableSecded = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Main access: one word of the ways asked for, or a whole line of one way
    input logic                          main_word_read_i,
    input way_mask_t                     main_word_ways_i,
    input logic                          main_line_read_i,
    input logic                          main_line_write_i,
    input set_idx_t                      main_set_i,
    input way_idx_t                      main_way_i,
    input word_idx_t                     main_word_i,
    input code_word_t [WordsPerLine-1:0] main_line_wdata_i,

    // Side access: one word of one way
    input logic       side_valid_i,
    input logic       side_write_i,
    input set_idx_t   side_set_i,
    input way_idx_t   side_way_i,
    input word_idx_t  side_word_i,
    input code_word_t side_wdata_i,

    // Read data in the cycle after the access
    output code_word_t [     MaxWays-1:0] word_rdata_o,
    output code_word_t [WordsPerLine-1:0] line_rdata_o,
    output code_word_t                    side_rdata_o
);

  // GEOMETRY
  // With fewer than four ways a group still has four banks, so a line pass
  // keeps one word per bank. Bank rows then hold one word per way and set.
  localparam int unsigned Groups = 2;
  localparam int unsigned Rows = WordsPerLine / Groups;
  localparam int unsigned Banks = (NumWays < Rows) ? Rows : NumWays;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned SetBits = (NumSets > 1) ? $clog2(NumSets) : 1;
  localparam int unsigned RowsPerSet = (NumWays < Rows) ? NumWays : Rows;
  localparam int unsigned RowBits = (RowsPerSet > 1) ? $clog2(RowsPerSet) : 1;
  localparam int unsigned BankDepth = NumSets * RowsPerSet;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned DataWidth = EnableSecded ? CodeWidth : WordWidth;

  typedef logic [BankBits-1:0] bank_idx_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  function automatic bank_idx_t bank_of(way_idx_t way, logic [1:0] row);
    return bank_idx_t'(int'(way) + int'(row));
  endfunction

  // Way stored at a bank for a given row, modulo the bank count
  function automatic way_idx_t way_at(bank_idx_t bank, logic [1:0] row);
    return way_idx_t'(bank_idx_t'(int'(bank) - int'(row)));
  endfunction

  // Set bits past the build's count are unused in small builds
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_addr_t bank_addr(set_idx_t set, way_idx_t way, logic [1:0] row);
    logic [RowBits-1:0] slot;
    logic [WayIdxWidth+1:0] way_row;
    way_row = {way, row};
    slot = (NumWays < Rows) ? RowBits'(way_row >> 2) : RowBits'(way_row);
    if (RowsPerSet > 1) begin
      return bank_addr_t'({set[SetBits-1:0], slot});
    end
    return bank_addr_t'(set[SetBits-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BANK REQUESTS
  logic       [Groups-1:0][Banks-1:0] bank_req;
  logic       [Groups-1:0][Banks-1:0] bank_we;
  bank_addr_t [Groups-1:0][Banks-1:0] bank_addr_w;
  code_word_t [Groups-1:0][Banks-1:0] bank_wdata;
  code_word_t [Groups-1:0][Banks-1:0] bank_rdata;
  logic       [Groups-1:0][Banks-1:0] main_use;
  logic       [Groups-1:0][Banks-1:0] main_req;

  logic                               main_group;
  logic       [       1:0]            main_row;
  logic                               side_group;
  logic       [       1:0]            side_row;
  bank_idx_t                          side_bank;

  assign main_group = main_word_i[0];
  assign main_row   = main_word_i[2:1];
  assign side_group = side_word_i[0];
  assign side_row   = side_word_i[2:1];
  assign side_bank  = bank_of(side_way_i, side_row);

  // The side access only takes banks that the main access leaves free, so
  // every bank not in main use carries the side address and data. Only its
  // request and write enable wait for the side choice, which is late.
  bank_addr_t                         side_addr;
  logic       [Groups-1:0][Banks-1:0] side_use;
  logic       [Groups-1:0][Banks-1:0] main_write;

  assign side_addr = bank_addr(side_set_i, side_way_i, side_row);

  always_comb begin
    main_use    = '0;
    main_req    = '0;
    main_write  = '0;
    bank_addr_w = '0;
    bank_wdata  = '0;

    // Word read in one group. Every bank of the group stays in main use for
    // the side placement, which was planned before the page index came, and
    // only the banks of the predicted ways are requested.
    if (main_word_read_i) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (int'(way_at(bank_idx_t'(bank), main_row)) < NumWays) begin
          main_use[main_group][bank] = 1'b1;
          main_req[main_group][bank] = main_word_ways_i[way_at(bank_idx_t'(bank), main_row)];
          bank_addr_w[main_group][bank] =
              bank_addr(main_set_i, way_at(bank_idx_t'(bank), main_row), main_row);
        end
      end
    end

    // Line read or write of one way, four banks in each group
    if (main_line_read_i || main_line_write_i) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        for (int unsigned row = 0; row < Rows; row++) begin
          main_use[group][bank_of(main_way_i, 2'(row))] = 1'b1;
          main_req[group][bank_of(main_way_i, 2'(row))] = 1'b1;
          main_write[group][bank_of(main_way_i, 2'(row))] = main_line_write_i;
          bank_addr_w[group][bank_of(main_way_i, 2'(row))] =
              bank_addr(main_set_i, main_way_i, 2'(row));
          bank_wdata[group][bank_of(main_way_i, 2'(row))] = main_line_wdata_i[row*Groups+group];
        end
      end
    end

    // Side access on a bank that the main access leaves free
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        side_use[group][bank] = side_valid_i && side_group == 1'(group)
            && side_bank == bank_idx_t'(bank);
        if (!main_use[group][bank]) begin
          bank_addr_w[group][bank] = side_addr;
          bank_wdata[group][bank]  = side_wdata_i;
        end
      end
    end
    bank_req = main_req | side_use;
    bank_we  = main_write | (side_write_i ? side_use : '0);
  end

  for (genvar group = 0; group < Groups; group++) begin : g_group
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic [DataWidth-1:0] ram_rdata;

      mkl1_sram_sp #(
          .Depth(BankDepth),
          .Width(DataWidth)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (bank_req[group][bank]),
          .we_i   (bank_we[group][bank]),
          .addr_i (bank_addr_w[group][bank]),
          .wdata_i(bank_wdata[group][bank][DataWidth-1:0]),
          .rdata_o(ram_rdata)
      );

      assign bank_rdata[group][bank] = code_word_t'(ram_rdata);
    end
  end

  // READ DATA ROTATION
  logic            word_group_q;
  logic      [1:0] word_row_q;
  way_idx_t        line_way_q;
  logic            side_group_q;
  bank_idx_t       side_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_group_q <= 1'b0;
      word_row_q   <= '0;
      line_way_q   <= '0;
      side_group_q <= 1'b0;
      side_bank_q  <= '0;
    end else begin
      if (main_word_read_i) begin
        word_group_q <= main_group;
        word_row_q   <= main_row;
      end
      if (main_line_read_i) begin
        line_way_q <= main_way_i;
      end
      if (side_valid_i && !side_write_i) begin
        side_group_q <= side_group;
        side_bank_q  <= side_bank;
      end
    end
  end

  always_comb begin
    word_rdata_o = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      word_rdata_o[way] = bank_rdata[word_group_q][bank_of(way_idx_t'(way), word_row_q)];
    end
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      line_rdata_o[word] = bank_rdata[word%Groups][bank_of(line_way_q, 2'(word/Groups))];
    end
    side_rdata_o = bank_rdata[side_group_q][side_bank_q];
  end

  // ASSERTIONS
  `MKL1_ASSERT(DataOneMainAccess, $onehot0({main_word_read_i, main_line_read_i, main_line_write_i}))
  `MKL1_ASSERT(DataSideBankFree, side_valid_i |-> !main_use[side_group][side_bank])
  `MKL1_ASSERT(DataWaysPowerOfTwo, (NumWays & (NumWays - 1)) == 0)
  `MKL1_ASSERT(DataReqInMainUse, (main_req & ~main_use) == '0)

endmodule
