// Single-port SRAM macro model

module tb_sram_macro #(
    parameter string Name = "",
    parameter int Depth = 256,
    parameter int Width = 64
) (
    input  logic                     A_CLK,
    input  logic                     A_MEN,
    input  logic                     A_WEN,
    input  logic                     A_REN,
    input  logic [$clog2(Depth)-1:0] A_ADDR,
    input  logic [        Width-1:0] A_DIN,
    input  logic                     A_DLY,
    output logic [        Width-1:0] A_DOUT,
    input  logic [        Width-1:0] A_BM,
    input  logic                     A_BIST_CLK,
    input  logic                     A_BIST_EN,
    input  logic                     A_BIST_MEN,
    input  logic                     A_BIST_WEN,
    input  logic                     A_BIST_REN,
    input  logic [$clog2(Depth)-1:0] A_BIST_ADDR,
    input  logic [        Width-1:0] A_BIST_DIN,
    input  logic [        Width-1:0] A_BIST_BM
);

  // The array starts unknown and keeps a mask of the bits written since, so that a read
  // of a bit never written returns X (a random value in a two-state simulator).
  logic [Width-1:0] array[Depth];
  logic [Width-1:0] written[Depth];
  logic [Width-1:0] dout;
  logic [Width-1:0] merged;
  longint unsigned reads = 0;
  longint unsigned writes = 0;
  longint unsigned unwritten_reads = 0;
  int violations = 0;

  assign A_DOUT = dout;

  initial begin
    for (int row = 0; row < Depth; row++) begin
      written[row] = '0;
    end
  end

  // Report a broken access rule
  function automatic void violation(string rule);
    violations++;
    $error("%s: %s", Name, rule);
  endfunction

  // Return X on the bits of a word that were never written
  function automatic logic [Width-1:0] unknown_outside(logic [Width-1:0] word,
                                                       logic [Width-1:0] known);
    logic [Width-1:0] filler;
    filler = 'x;
    return (word & known) | (filler & ~known);
  endfunction

  // Check the pins that the design ties off
  always @(posedge A_CLK) begin
    if (A_BIST_EN !== 1'b0) violation("A_BIST_EN is not 0, and BIST mode is not modelled");
    if (A_DLY !== 1'b1) violation("A_DLY is not tied to 1");
    if ($isunknown(A_MEN)) violation("A_MEN is unknown");
  end

  // Access on the rising edge: read, write, write-through or no operation
  always @(posedge A_CLK) begin
    if (A_MEN === 1'b1 && A_BIST_EN === 1'b0) begin
      if ($isunknown({A_WEN, A_REN})) begin
        violation("A_WEN or A_REN is unknown with A_MEN high");
      end else if ((A_WEN || A_REN) && $isunknown(A_ADDR)) begin
        violation("A_ADDR is unknown on an access");
      end else if (A_WEN && $isunknown(A_BM)) begin
        violation("A_BM is unknown on a write");
      end else begin
        if (A_WEN) begin
          writes++;
          merged = (array[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
          array[A_ADDR]   <= merged;
          written[A_ADDR] <= written[A_ADDR] | A_BM;

          // A write-through returns the written bits and leaves the masked ones undefined
          if (A_REN) dout <= unknown_outside(A_DIN, A_BM);
        end else if (A_REN) begin
          reads++;
          if (written[A_ADDR] != '1) unwritten_reads++;
          dout <= unknown_outside(array[A_ADDR], written[A_ADDR]);
        end
      end
    end
  end

  final begin
    if (reads + writes != 0 || violations != 0) begin
      $display(
          "%s %m: %0d reads (%0d of them from words not fully written), %0d writes, %0d rule violations",
          Name, reads, unwritten_reads, writes, violations);
    end
  end

endmodule
