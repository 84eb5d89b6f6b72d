// Two-port SRAM wrapper
module mgo_sram_tp #(
    parameter int Depth = 32,
    parameter int Width = 64
) (
    input  logic                     clk,
    input  logic                     a_we,
    input  logic [$clog2(Depth)-1:0] a_addr,
    input  logic [        Width-1:0] a_wdata,
    input  logic                     b_ce,
    input  logic                     b_we,
    input  logic [$clog2(Depth)-1:0] b_addr,
    input  logic [        Width-1:0] b_wdata,
    output logic [        Width-1:0] b_rdata
);

`ifdef MGO_IHP_MACROS
  localparam int MacroDepth = 64;
  localparam int MacroWidth = 32;
  localparam int MacroAddrWidth = $clog2(MacroDepth);

  if (Depth <= MacroDepth && Width % MacroWidth == 0) begin : g_64x32
    logic [MacroAddrWidth-1:0] a_macro_addr;
    logic [MacroAddrWidth-1:0] b_macro_addr;

    assign a_macro_addr = MacroAddrWidth'(a_addr);
    assign b_macro_addr = MacroAddrWidth'(b_addr);

    // Port A writes only. Port B reads, or writes through when b_we is set.
    for (genvar slice = 0; slice < Width / MacroWidth; slice++) begin : g_slice
      /* verilator lint_off PINCONNECTEMPTY */
      RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK (clk),
          .A_MEN (a_we),
          .A_WEN (a_we),
          .A_REN (1'b0),
          .A_ADDR(a_macro_addr),
          .A_DIN (a_wdata[slice*MacroWidth+:MacroWidth]),
          .A_DLY (1'b1),
          .A_DOUT(),
          .B_CLK (clk),
          .B_MEN (b_ce),
          .B_WEN (b_we),
          .B_REN (b_ce),
          .B_ADDR(b_macro_addr),
          .B_DIN (b_wdata[slice*MacroWidth+:MacroWidth]),
          .B_DLY (1'b1),
          .B_DOUT(b_rdata[slice*MacroWidth+:MacroWidth])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end else begin : g_no_macro
    $fatal(1, "mgo_sram_tp: no SG13G2 two-port macro for %0d x %0d", Depth, Width);
  end
`else
  localparam int AddrWidth = $clog2(Depth);

  logic [Width-1:0] mem_q[Depth];

  // Write on either port
  for (genvar row = 0; row < Depth; row++) begin : g_row
    always_ff @(posedge clk) begin
      if (a_we && a_addr == AddrWidth'(row)) begin
        mem_q[row] <= a_wdata;
      end else if (b_ce && b_we && b_addr == AddrWidth'(row)) begin
        mem_q[row] <= b_wdata;
      end
    end
  end

  // Read or write through on port B
  always_ff @(posedge clk) begin
    if (b_ce) begin
      b_rdata <= b_we ? b_wdata : mem_q[b_addr];
    end
  end
`endif

endmodule
