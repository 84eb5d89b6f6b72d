// Leading-edge search

module mgo_finetime_edge #(
    parameter int MagWidth = 16,
    parameter int PeakHold = 16,
    parameter int MaxDepth = 63
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                mag_valid,
    input  logic [MagWidth-1:0] mag,
    input  logic                start,
    input  logic [         5:0] depth,
    input  logic [         7:0] fraction,
    output logic                done,
    output logic [         5:0] offset
);

  localparam int HistLength = PeakHold + MaxDepth + 1;
  localparam int ScaledWidth = MagWidth + 8;

  logic [HistLength-1:0][MagWidth-1:0] hist_q;
  logic                                limit_valid_q;
  logic [  MagWidth-1:0]               limit_q;
  logic                                flags_valid_q;
  logic [    MaxDepth:1]               flags_q;

  // Keep the latest magnitudes, newest at 0
  always_ff @(posedge clk) begin
    if (mag_valid) begin
      hist_q <= {hist_q[HistLength-2:0], mag};
    end
  end

  // Scale the peak by the edge fraction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_valid_q <= 1'b0;
      flags_valid_q <= 1'b0;
      done          <= 1'b0;
    end else begin
      limit_valid_q <= start;
      flags_valid_q <= limit_valid_q;
      done          <= flags_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      limit_q <= MagWidth'((ScaledWidth'(hist_q[PeakHold]) * ScaledWidth'(fraction)) >> 8);
    end
  end

  // Compare the magnitudes before the peak in parallel
  always_ff @(posedge clk) begin
    if (limit_valid_q) begin
      for (int back = 1; back <= MaxDepth; back++) begin
        flags_q[back] <= (back <= int'(depth)) && (hist_q[PeakHold+back] >= limit_q);
      end
    end
  end

  // Pick the earliest
  always_ff @(posedge clk) begin
    if (flags_valid_q) begin
      offset <= '0;
      for (int back = 1; back <= MaxDepth; back++) begin
        if (flags_q[back]) begin
          offset <= 6'(back);
        end
      end
    end
  end

endmodule
