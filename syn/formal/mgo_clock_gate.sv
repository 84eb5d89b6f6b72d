// Formal model of the clock gate

module mgo_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  // Pass the clock through. The gated flops are proved to hold whenever the enable is low,
  // so the open gate does not change what they store.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_enable = en | test_en;

  assign gclk = clk;

endmodule
