// SG13G2 two-port SRAM 64 x 32

module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);

  tb_sram_tp_macro #(
      .Name ("RM_IHPSG13_2P_64x32_c2"),
      .Depth(64),
      .Width(32)
  ) u_model (
      .A_CLK (A_CLK),
      .A_MEN (A_MEN),
      .A_WEN (A_WEN),
      .A_REN (A_REN),
      .A_ADDR(A_ADDR),
      .A_DIN (A_DIN),
      .A_DLY (A_DLY),
      .A_DOUT(A_DOUT),
      .B_CLK (B_CLK),
      .B_MEN (B_MEN),
      .B_WEN (B_WEN),
      .B_REN (B_REN),
      .B_ADDR(B_ADDR),
      .B_DIN (B_DIN),
      .B_DLY (B_DLY),
      .B_DOUT(B_DOUT)
  );

endmodule
