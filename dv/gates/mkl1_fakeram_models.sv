// Behavioural models of the platform's SRAM macros for netlist simulation.
module mkl1_fakeram_model #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Words)-1:0] addr_in,
    input  logic [         Bits-1:0] wd_in,
    output logic [         Bits-1:0] rd_out
);

  // Contents and read data start unknown, as in silicon. Read data is
  // unknown after a cycle without a read (no request, or a write), as in the
  // RAM wrapper's own model, so a use of a bank that was not read shows up.
  logic [Bits-1:0] mem_q[Words];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
    rd_out <= (ce_in && !we_in) ? mem_q[addr_in] : {Bits{1'bx}};
  end

endmodule

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  mkl1_fakeram_model #(
      .Words(256),
      .Bits (64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  mkl1_fakeram_model #(
      .Words(256),
      .Bits (32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  mkl1_fakeram_model #(
      .Words(256),
      .Bits (34)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule
