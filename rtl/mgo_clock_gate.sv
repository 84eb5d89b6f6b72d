// Clock gate
module mgo_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef MGO_IHP_CELLS
  sg13g2_lgcp_1 u_cell (
      .GATE(en | test_en),
      .CLK (clk),
      .GCLK(gclk)
  );
`else
  logic en_latched;

  // Latch enable while clock is low
  always_latch begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  assign gclk = clk & en_latched;
`endif

endmodule
