// Equalizer pipeline register

module mgo_eq_stage #(
    parameter int Width    = 1,
    parameter int Copies   = 4,
    parameter bit KeepData = 0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [Copies-1:0] in_valid,
    input  logic [ Width-1:0] in_data,
    output logic [Copies-1:0] out_valid,
    output logic [ Width-1:0] out_data
);

  localparam int GroupWidth = (Width + Copies - 1) / Copies;

  // Copies of the valid, one per enable group of the next stage. Synthesis would merge identical
  // flops into one that drives every enable, so each copy is kept.
  for (genvar copy = 0; copy < Copies; copy++) begin : g_valid
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid[copy] <= 1'b0;
      end else if (in_valid[copy] || out_valid[copy]) begin
        out_valid[copy] <= in_valid[copy];
      end
    end
  end

  // Data groups, each behind its own enable copy
  for (genvar group = 0; group < Copies; group++) begin : g_data
    localparam int Low = group * GroupWidth;
    localparam int High = (Low + GroupWidth > Width) ? Width - 1 : Low + GroupWidth - 1;

    // A stage that carries copies of a select keeps its flops for the same reason.
    if (Low < Width && KeepData) begin : g_kept
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_data[High:Low] <= '0;
        end else if (in_valid[group]) begin
          out_data[High:Low] <= in_data[High:Low];
        end
      end
    end else if (Low < Width) begin : g_bits
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_data[High:Low] <= '0;
        end else if (in_valid[group]) begin
          out_data[High:Low] <= in_data[High:Low];
        end
      end
    end
  end

endmodule
