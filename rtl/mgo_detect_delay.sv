// Detector delay line

module mgo_detect_delay #(
    parameter int Depth = 256,
    parameter int BankDepth = 8,
    parameter int Width = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     test_en,
    input  logic                     write_en,
    input  logic [$clog2(Depth)-1:0] write_addr,
    input  logic [        Width-1:0] write_data,
    input  logic [$clog2(Depth)-1:0] read_addr,
    output logic [        Width-1:0] read_data
);

  localparam int AddrWidth = $clog2(Depth);
  localparam int EntryWidth = $clog2(BankDepth);
  localparam int NumBanks = Depth / BankDepth;
  localparam int BankWidth = AddrWidth - EntryWidth;

  logic [Depth-1:0][Width-1:0] entries;

  // One gate per bank, open only in the cycle the bank is written
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic bank_write;
    logic bank_clk;

    assign bank_write = write_en && write_addr[AddrWidth-1:EntryWidth] == BankWidth'(bank);

    mgo_clock_gate u_gate (
        .clk    (clk),
        .en     (bank_write),
        .test_en(test_en),
        .gclk   (bank_clk)
    );

    for (genvar entry = 0; entry < BankDepth; entry++) begin : g_entry
      logic [Width-1:0] entry_q;

      always_ff @(posedge bank_clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q <= '0;
        end else if (bank_write && write_addr[EntryWidth-1:0] == EntryWidth'(entry)) begin
          entry_q <= write_data;
        end
      end

      assign entries[bank*BankDepth+entry] = entry_q;
    end
  end

  assign read_data = entries[read_addr];

  // The array holds no control state, so the reset is unused.
  logic unused_rst_n;
  assign unused_rst_n = rst_n;

endmodule
