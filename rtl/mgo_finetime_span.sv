// Fine timing span sums

module mgo_finetime_span
  import mgo_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           res_valid,
    input  logic        [             1:0] sp_log2,
    input  logic        [             2:0] lts_log2,
    input  logic                           sp_valid,
    input  logic        [ FtCodeWidth-1:0] sp_code,
    input  logic        [FtPowerWidth-1:0] sp_trunc,
    input  logic        [FtPowerWidth-1:0] sp_limit,
    input  logic                           lts_valid,
    input  logic        [FtPowerWidth-1:0] lts_trunc,
    input  logic        [FtPowerWidth-1:0] lts_limit,
    input  logic        [ FtCodeWidth-1:0] lts_leave_code,
    output logic                           sp_above,
    output logic signed [FtLevelWidth-1:0] sp_level,
    output logic                           lts_above,
    output logic        [ FtSpanWidth-1:0] lts_sum
);

  localparam int SpHistLength = 8;
  localparam int SpSumWidth = FtPowerWidth + 3;
  localparam int MaxFill = 64;
  localparam int FillWidth = $clog2(MaxFill + 1);
  localparam int MantWidth = 10;

  typedef logic [SpSumWidth-1:0] sp_sum_t;
  typedef logic [FtSpanWidth-1:0] lts_sum_t;

  logic     [SpHistLength-1:0][FtCodeWidth-1:0] sp_hist_q;
  logic     [   FillWidth-1:0]                  fill_q;
  logic     [             1:0]                  stage_q;
  sp_sum_t                                      sp_sum_q;
  sp_sum_t                                      sp_base_q;
  sp_sum_t                                      sp_sum_now;
  sp_sum_t                                      sp_limit_span;
  sp_sum_t                                      sp_leave;
  lts_sum_t                                     lts_sum_q;
  lts_sum_t                                     lts_base_q;
  lts_sum_t                                     lts_sum_now;
  lts_sum_t                                     lts_limit_span;
  lts_sum_t                                     lts_leave;
  logic     [ FtCodeWidth-1:0]                  sum_code;
  logic     [ FtCodeWidth-1:0]                  limit_code;
  logic     [ FtCodeWidth-1:0]                  sp_leave_code;
  logic     [   FillWidth-1:0]                  sp_width;
  logic     [   FillWidth-1:0]                  lts_width;
  logic     [             2:0]                  sp_leave_index;

  // Value of a code, the 11 leading bits of the magnitude it stands for
  function automatic logic [FtPowerWidth-1:0] code_value(logic [FtCodeWidth-1:0] code);
    if (code < FtCodeWidth'(1 << MantWidth)) begin
      return FtPowerWidth'(code);
    end
    return FtPowerWidth'({1'b1, code[MantWidth-1:0]}) << (code[FtCodeWidth-1:MantWidth] - 1'b1);
  endfunction

  // Sums of the result in hand, which is the only addition on the result path
  assign sp_sum_now = sp_base_q + SpSumWidth'(sp_trunc);
  assign lts_sum_now = lts_base_q + FtSpanWidth'(lts_trunc);
  assign sp_limit_span = SpSumWidth'(sp_limit) << sp_log2;
  assign lts_limit_span = FtSpanWidth'(lts_limit) << lts_log2;

  assign sp_above = sp_valid && sp_sum_now != '0 && sp_sum_now >= sp_limit_span;
  assign lts_above = lts_valid && lts_sum_now != '0 && lts_sum_now >= lts_limit_span;
  assign lts_sum = lts_sum_now;

  // Level of the short-preamble span against its threshold
  mgo_finetime_code #(
      .ValueWidth(SpSumWidth)
  ) u_sum_code (
      .value(sp_sum_now),
      .code (sum_code)
  );

  mgo_finetime_code #(
      .ValueWidth(SpSumWidth)
  ) u_limit_code (
      .value(sp_limit_span),
      .code (limit_code)
  );

  assign sp_level = sp_valid ? FtLevelWidth'(sum_code) - FtLevelWidth'(limit_code) : '0;

  // Keep the short-preamble codes, newest at 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_hist_q <= '0;
    end else if (res_valid) begin
      sp_hist_q <= {sp_hist_q[SpHistLength-2:0], sp_code};
    end
  end

  // Count the results of the packet, up to the longest span
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (start) begin
      fill_q <= '0;
    end else if (res_valid && fill_q != FillWidth'(MaxFill)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // Form the next bases two cycles after a result, once the edge history has taken it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (start) begin
      stage_q <= '0;
    end else if (res_valid || stage_q != '0) begin
      stage_q <= {stage_q[0], res_valid};
    end
  end

  assign sp_width = FillWidth'(1) << sp_log2;
  assign lts_width = FillWidth'(1) << lts_log2;
  assign sp_leave_index = 3'((4'd1 << sp_log2) - 4'd1);
  assign sp_leave_code = sp_hist_q[sp_leave_index];
  assign sp_leave = fill_q >= sp_width ? SpSumWidth'(code_value(sp_leave_code)) : '0;
  assign lts_leave = fill_q >= lts_width ? FtSpanWidth'(code_value(lts_leave_code)) : '0;

  // The sums hold no result from before the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_sum_q   <= '0;
      sp_base_q  <= '0;
      lts_sum_q  <= '0;
      lts_base_q <= '0;
    end else if (start) begin
      sp_sum_q   <= '0;
      sp_base_q  <= '0;
      lts_sum_q  <= '0;
      lts_base_q <= '0;
    end else begin
      if (res_valid) begin
        sp_sum_q  <= sp_sum_now;
        lts_sum_q <= lts_sum_now;
      end
      if (stage_q[1]) begin
        sp_base_q  <= sp_sum_q - sp_leave;
        lts_base_q <= lts_sum_q - lts_leave;
      end
    end
  end

endmodule
