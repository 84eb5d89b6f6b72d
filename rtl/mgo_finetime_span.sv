// Fine timing span bases

module mgo_finetime_span
  import mgo_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    res_valid,
    input  logic [             1:0] sp_log2,
    input  logic [             2:0] lts_log2,
    input  logic [ FtCodeWidth-1:0] sp_code,
    input  logic [FtPowerWidth+2:0] sp_sum,
    input  logic [ FtSpanWidth-1:0] lts_sum,
    input  logic [ FtCodeWidth-1:0] lts_leave_code,
    output logic [FtPowerWidth+2:0] sp_base,
    output logic [ FtSpanWidth-1:0] lts_base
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
  logic     [             2:0]                  stage_q;
  sp_sum_t                                      sp_leave_q;
  lts_sum_t                                     lts_leave_q;
  sp_sum_t                                      sp_sum_q;
  sp_sum_t                                      sp_leave;
  lts_sum_t                                     lts_sum_q;
  lts_sum_t                                     lts_leave;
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

  // Read the leaving values two cycles after a result, once the edge history has taken it, and form
  // the next bases in the cycle after. The correlator adds the next result at least five cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (start) begin
      stage_q <= '0;
    end else if (res_valid || stage_q != '0) begin
      stage_q <= {stage_q[1:0], res_valid};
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
      sp_sum_q    <= '0;
      sp_base     <= '0;
      lts_sum_q   <= '0;
      lts_base    <= '0;
      sp_leave_q  <= '0;
      lts_leave_q <= '0;
    end else if (start) begin
      sp_sum_q    <= '0;
      sp_base     <= '0;
      lts_sum_q   <= '0;
      lts_base    <= '0;
      sp_leave_q  <= '0;
      lts_leave_q <= '0;
    end else begin
      if (res_valid) begin
        sp_sum_q  <= sp_sum;
        lts_sum_q <= lts_sum;
      end
      if (stage_q[1]) begin
        sp_leave_q  <= sp_leave;
        lts_leave_q <= lts_leave;
      end
      if (stage_q[2]) begin
        sp_base  <= sp_sum_q - sp_leave_q;
        lts_base <= lts_sum_q - lts_leave_q;
      end
    end
  end

endmodule
