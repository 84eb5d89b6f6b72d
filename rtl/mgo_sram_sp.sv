// Single-port SRAM wrapper
module mgo_sram_sp #(
    parameter int Depth = 256,
    parameter int Width = 64
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wmask,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  localparam int AddrWidth = $clog2(Depth);
  localparam int Bits = Depth * Width;

  // The 64 x 64 array is exactly 4,096 bits, and its macro is smaller than the flops.
  if (Bits > 4096 || (Depth == 64 && Width == 64)) begin : g_large
`ifdef MGO_IHP_MACROS
    // The read enable is dropped on writes so that the macro output holds the last read.
    `define MGO_SRAM_MACRO(NAME) \
    NAME u_macro ( \
        .A_CLK(clk), \
        .A_MEN(ce), \
        .A_WEN(we), \
        .A_REN(!we), \
        .A_ADDR(addr), \
        .A_DIN(wdata), \
        .A_DLY(1'b1), \
        .A_DOUT(rdata), \
        .A_BM(wmask), \
        .A_BIST_CLK(1'b0), \
        .A_BIST_EN(1'b0), \
        .A_BIST_MEN(1'b0), \
        .A_BIST_WEN(1'b0), \
        .A_BIST_REN(1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN('0), \
        .A_BIST_BM('0) \
    );

    if (Depth == 64 && Width == 64) begin : g_64x64
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
    end else if (Depth == 256 && Width == 32) begin : g_256x32
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
    end else if (Depth == 256 && Width == 48) begin : g_256x48
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
    end else if (Depth == 256 && Width == 64) begin : g_256x64
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
    end else if (Depth == 512 && Width == 32) begin : g_512x32
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
    end else if (Depth == 512 && Width == 64) begin : g_512x64
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
    end else if (Depth == 1024 && Width == 8) begin : g_1024x8
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
    end else if (Depth == 1024 && Width == 16) begin : g_1024x16
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
    end else if (Depth == 1024 && Width == 32) begin : g_1024x32
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
    end else if (Depth == 1024 && Width == 64) begin : g_1024x64
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
    end else if (Depth == 2048 && Width == 64) begin : g_2048x64
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
    end else if (Depth == 4096 && Width == 8) begin : g_4096x8
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
    end else if (Depth == 4096 && Width == 16) begin : g_4096x16
      `MGO_SRAM_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
    end else begin : g_no_macro
      $fatal(1, "mgo_sram_sp: no SG13G2 macro for %0d x %0d", Depth, Width);
    end

    `undef MGO_SRAM_MACRO
`else
    logic [Width-1:0] mem_q[Depth];

    // Write with bit mask
    always_ff @(posedge clk) begin
      if (ce && we) begin
        mem_q[addr] <= (mem_q[addr] & ~wmask) | (wdata & wmask);
      end
    end

    // Read
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= mem_q[addr];
      end
    end
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    // Write with bit mask
    for (genvar row = 0; row < Depth; row++) begin : g_row
      always_ff @(posedge clk) begin
        if (ce && we && addr == AddrWidth'(row)) begin
          mem_q[row] <= (mem_q[row] & ~wmask) | (wdata & wmask);
        end
      end
    end

    // Read
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata <= mem_q[addr];
      end
    end
  end

endmodule
