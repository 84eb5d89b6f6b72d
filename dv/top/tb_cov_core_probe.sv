// Receiver events for functional coverage

module tb_cov_core_probe
  import mgo_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     cfg_x_commit,
    input fft_cfg_t fft_active,
    input logic     pilot_fft_adjust_valid,
    input logic     pilot_fft_adjust_late,
    input logic     ing_cfg_saturated,
    input logic     s_axis_tvalid,
    input logic     s_axis_tready,
    input logic     det_x_coarse_valid,
    input freq_t    det_x_coarse_freq,
    input logic     ft_x_coarse_valid
);

  import "DPI-C" function void mgo_cov_event(
    input string scope,
    input int    kind,
    input int    a,
    input int    b
  );

  // Event kinds, shared with dv/top/coverage.h
  localparam int EvCommit = 5;
  localparam int EvAdjust = 6;
  localparam int EvSaturated = 7;
  localparam int EvDetectorCoarse = 8;
  localparam int EvRefresh = 9;

  logic commit_seen;
  fft_cfg_t fft_before;
  int accepted;

  always @(posedge clk) begin
    if (rst_n) begin
      // Report a commit with the FFT setting before and after it
      if (commit_seen) begin
        mgo_cov_event($sformatf("%m"), EvCommit, int'(fft_before), int'(fft_active));
      end
      commit_seen <= cfg_x_commit;
      if (cfg_x_commit) begin
        fft_before <= fft_active;
      end

      // Report window adjustments and saturated samples
      if (pilot_fft_adjust_valid) begin
        mgo_cov_event($sformatf("%m"), EvAdjust, int'(pilot_fft_adjust_late), 0);
      end
      if (ing_cfg_saturated) begin
        mgo_cov_event($sformatf("%m"), EvSaturated, 0, 0);
      end

      // Report coarse estimates with the input samples accepted before them
      if (det_x_coarse_valid) begin
        mgo_cov_event($sformatf("%m"), EvDetectorCoarse, int'(det_x_coarse_freq), accepted);
      end
      if (ft_x_coarse_valid) begin
        mgo_cov_event($sformatf("%m"), EvRefresh, 0, accepted);
      end
      if (s_axis_tvalid && s_axis_tready) begin
        accepted <= accepted + 1;
      end
    end else begin
      commit_seen <= 1'b0;
      accepted <= 0;
    end
  end

endmodule
