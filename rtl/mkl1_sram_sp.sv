// Single-port RAM wrapper: one access a cycle, read data in the next cycle.
module mkl1_sram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 72,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef MKL1_SRAM_MACROS
  // Arrays of 4,096 bits or less stay flops
  localparam bit UseMacros = (Depth * Width) > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops

    // BEHAVIOURAL ARRAY
    // Contents are not reset, like the macros. Read data is valid only in the
    // cycle after a read, so a caller must take it then.
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

`ifdef SYNTHESIS
    assign rdata_o = rdata_q;
`else
    // UNREAD CYCLE DATA
    // After a cycle without a read the macros give no defined data, so the
    // model drives X, and a pattern that changes every cycle where X cannot
    // show (two-state runs and Verilator turn an X into a fixed value).
    localparam int unsigned NoiseWords = (Width + 63) / 64;

    logic [     63:0] noise_seed;
    logic [     63:0] cycle_q;
    logic             read_q;
    logic [Width-1:0] noise;

    function automatic logic [Width-1:0] noise_pattern(logic [63:0] seed, logic [63:0] cycle);
      logic [Width-1:0] pattern;
      logic [63:0] mixed;
      pattern = '0;
      for (int unsigned word = 0; word < NoiseWords; word++) begin
        mixed   = seed + cycle * 64'h9e37_79b9_7f4a_7c15 + 64'(word) * 64'hd1b5_4a32_d192_ed03;
        mixed   = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
        mixed   = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
        pattern = Width'({pattern, mixed ^ (mixed >> 31)});
      end
      return pattern;
    endfunction

    // One seed per instance, hashed from its path
    initial begin
      string path;
      path = $sformatf("%m");
      noise_seed = 64'hcbf2_9ce4_8422_2325;
      for (int position = 0; position < path.len(); position++) begin
        noise_seed = (noise_seed ^ 64'(path[position])) * 64'h0000_0100_0000_01b3;
      end
    end

    always_ff @(posedge clk_i) begin
      read_q  <= req_i && !we_i;
      cycle_q <= cycle_q + 64'd1;
    end

    assign noise   = noise_pattern(noise_seed, cycle_q) ^ {Width{1'bx}};
    assign rdata_o = read_q ? rdata_q : noise;
`endif

  end else if (Depth == 256) begin : g_macro_256

    // MACRO COLUMNS
    // Width is built from 64-bit macros, and the remainder takes the
    // narrowest shape that holds it. Unused macro bits are tied low.
    localparam int unsigned Wide = Width / 64;
    localparam int unsigned Rest = Width % 64;
    localparam int unsigned RestShape = (Rest == 0) ? 0 : (Rest <= 32) ? 32 : (Rest <= 34) ? 34 : 64;

    for (genvar column = 0; column < Wide; column++) begin : g_wide
      logic [63:0] column_rdata;
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[column*64+:64]),
          .rd_out (column_rdata)
      );
      assign rdata_o[column*64+:64] = column_rdata;
    end

    if (RestShape == 32) begin : g_rest_32
      logic [31:0] rest_wdata;
      logic [31:0] rest_rdata;
      assign rest_wdata = 32'(wdata_i[Width-1:Wide*64]);
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (rest_wdata),
          .rd_out (rest_rdata)
      );
      assign rdata_o[Width-1:Wide*64] = rest_rdata[Rest-1:0];
    end else if (RestShape == 34) begin : g_rest_34
      logic [33:0] rest_wdata;
      logic [33:0] rest_rdata;
      assign rest_wdata = 34'(wdata_i[Width-1:Wide*64]);
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (rest_wdata),
          .rd_out (rest_rdata)
      );
      assign rdata_o[Width-1:Wide*64] = rest_rdata[Rest-1:0];
    end else if (RestShape == 64) begin : g_rest_64
      logic [63:0] rest_wdata;
      logic [63:0] rest_rdata;
      assign rest_wdata = 64'(wdata_i[Width-1:Wide*64]);
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (rest_wdata),
          .rd_out (rest_rdata)
      );
      assign rdata_o[Width-1:Wide*64] = rest_rdata[Rest-1:0];
    end

  end else begin : g_no_macro
    $error("mkl1_sram_sp: no macro shape for %0d x %0d", Depth, Width);
  end

endmodule
