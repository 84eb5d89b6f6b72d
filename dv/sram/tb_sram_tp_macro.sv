// Two-port SRAM macro model

module tb_sram_tp_macro #(
    parameter string Name = "",
    parameter int Depth = 64,
    parameter int Width = 32
) (
    input  logic                     A_CLK,
    input  logic                     A_MEN,
    input  logic                     A_WEN,
    input  logic                     A_REN,
    input  logic [$clog2(Depth)-1:0] A_ADDR,
    input  logic [        Width-1:0] A_DIN,
    input  logic                     A_DLY,
    output logic [        Width-1:0] A_DOUT,
    input  logic                     B_CLK,
    input  logic                     B_MEN,
    input  logic                     B_WEN,
    input  logic                     B_REN,
    input  logic [$clog2(Depth)-1:0] B_ADDR,
    input  logic [        Width-1:0] B_DIN,
    input  logic                     B_DLY,
    output logic [        Width-1:0] B_DOUT
);

  // The array starts unknown and keeps a flag per word written since, so that a read of a word
  // never written returns X (a random value in a two-state simulator). The ports share one clock
  // in this design, so both are sampled on A_CLK and an access of one word by both ports in
  // the same edge, with a write on either, is a violation that leaves X behind.
  logic [Width-1:0] array[Depth];
  logic written[Depth];
  logic [Width-1:0] a_dout;
  logic [Width-1:0] b_dout;
  logic a_access;
  logic b_access;
  logic clash;
  longint unsigned reads = 0;
  longint unsigned writes = 0;
  longint unsigned unwritten_reads = 0;
  int violations = 0;

  assign A_DOUT = a_dout;
  assign B_DOUT = b_dout;

  initial begin
    for (int row = 0; row < Depth; row++) begin
      written[row] = 1'b0;
    end
  end

  // Report a broken access rule
  function automatic void violation(string rule);
    violations++;
    $error("%s: %s", Name, rule);
  endfunction

  // Return a word, or X if it was never written
  function automatic logic [Width-1:0] word_or_unknown(int row);
    logic [Width-1:0] filler;
    filler = 'x;
    return written[row] ? array[row] : filler;
  endfunction

  // Check the pins that the design ties off and the shared clock
  always @(posedge A_CLK) begin
    if (A_DLY !== 1'b1 || B_DLY !== 1'b1) violation("A_DLY or B_DLY is not tied to 1");
    if ($isunknown(A_MEN) || $isunknown(B_MEN)) violation("A_MEN or B_MEN is unknown");
    if (B_CLK !== A_CLK) violation("B_CLK differs from A_CLK, which the model does not cover");
  end

  // Access on the rising edge: read, write, write-through or no operation on each port
  always @(posedge A_CLK) begin
    a_access = A_MEN === 1'b1 && (A_WEN === 1'b1 || A_REN === 1'b1);
    b_access = B_MEN === 1'b1 && (B_WEN === 1'b1 || B_REN === 1'b1);
    clash = 1'b0;
    if (A_MEN === 1'b1 && $isunknown({A_WEN, A_REN})) begin
      violation("A_WEN or A_REN is unknown with A_MEN high");
      a_access = 1'b0;
    end else if (a_access && $isunknown(A_ADDR)) begin
      violation("A_ADDR is unknown on an access");
      a_access = 1'b0;
    end
    if (B_MEN === 1'b1 && $isunknown({B_WEN, B_REN})) begin
      violation("B_WEN or B_REN is unknown with B_MEN high");
      b_access = 1'b0;
    end else if (b_access && $isunknown(B_ADDR)) begin
      violation("B_ADDR is unknown on an access");
      b_access = 1'b0;
    end
    if (a_access && b_access && A_ADDR == B_ADDR && (A_WEN || B_WEN)) begin
      violation("both ports access one word with a write in the same edge");
      clash = 1'b1;
    end

    // Port A
    if (a_access) begin
      if (A_WEN) begin
        writes++;
        array[A_ADDR]   <= clash ? 'x : A_DIN;
        written[A_ADDR] <= 1'b1;
        if (A_REN) a_dout <= clash ? 'x : A_DIN;
      end else begin
        reads++;
        if (!written[A_ADDR]) unwritten_reads++;
        a_dout <= clash ? 'x : word_or_unknown(int'(A_ADDR));
      end
    end

    // Port B
    if (b_access) begin
      if (B_WEN) begin
        writes++;
        array[B_ADDR]   <= clash ? 'x : B_DIN;
        written[B_ADDR] <= 1'b1;
        if (B_REN) b_dout <= clash ? 'x : B_DIN;
      end else begin
        reads++;
        if (!written[B_ADDR]) unwritten_reads++;
        b_dout <= clash ? 'x : word_or_unknown(int'(B_ADDR));
      end
    end
  end

  final begin
    if (reads + writes != 0 || violations != 0) begin
      $display(
          "%s %m: %0d reads (%0d of them from words never written), %0d writes, %0d rule violations",
          Name, reads, unwritten_reads, writes, violations);
    end
  end

endmodule
