// Fine timing and fine frequency

module mgo_finetime
  import mgo_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  ft_cfg_t                        cfg_ft,
    input  fft_size_e                      cfg_ft_size,
    input  tap_t          [   NumTaps-1:0] cfg_ft_sp_taps,
    input  tap_t          [   NumTaps-1:0] cfg_ft_lts_taps,
    input  logic                           derot_ft_sample_valid,
    input  dsample_t                       derot_ft_sample,
    input  freq_t                          derot_ft_freq,
    input  logic          [PowerWidth-1:0] ing_ft_power,
    input  logic                           seq_ft_start,
    input  logic                           seq_ft_stop,
    input  logic                           seq_ft_candidate,
    input  freq_t                          det_ft_coarse_freq,
    output logic                           ft_seq_candidate_confirm,
    output logic                           ft_seq_candidate_fail,
    output logic                           ft_x_sp_peak,
    output logic                           ft_seq_confirm,
    output logic                           ft_seq_abort,
    output cause_e                         ft_seq_abort_cause,
    output logic                           ft_x_window_valid,
    output sample_index_t                  ft_x_window_start,
    output logic                           ft_fft_delay_req,
    output bin_t                           ft_fft_delay_addr,
    input  logic                           fft_ft_delay_valid,
    input  cplx16_t                        fft_ft_delay_data,
    output logic                           ft_x_fine_valid,
    output freq_t                          ft_x_fine_freq,
    output logic          [NoiseWidth-1:0] ft_x_noise
);

  localparam int QWidth = 6;
  localparam int CandTapWidth = 7;
  localparam int MagWidth = 16;
  localparam int ShiftWidth = 4;
  localparam int PeakHold = 16;
  localparam int MatchWidth = 29;
  localparam int ProductWidth = MatchWidth + 16;
  localparam int PowerMsbWidth = $clog2(PowerWidth);
  localparam int ScaledPowerWidth = 8;
  localparam int CountWidth = 16;
  localparam int LenWidth = 7;
  localparam int HoldWidth = $clog2(PeakHold + 1);
  localparam int DeadlineMargin = 6;
  localparam int PeriodSlack = 2;

  typedef enum logic [2:0] {
    FtIdle,
    FtConfirm,
    FtSearch,
    FtWindow,
    FtFine,
    FtDone
  } ft_state_e;

  typedef enum logic [1:0] {
    CandIdle,
    CandRotate,
    CandSearch
  } cand_state_e;

  // Configuration
  logic          [        LenWidth-1:0]                        sp_len;
  logic          [        LenWidth-1:0]                        lts_len;
  logic          [        LenWidth-1:0]                        blank_len;
  logic          [      CountWidth-1:0]                        confirm_limit_q;

  // Power scaling
  logic          [   PowerMsbWidth-1:0]                        power_msb_d;
  logic          [      ShiftWidth-1:0]                        shift_q;
  logic          [ScaledPowerWidth-1:0]                        scaled_power_q;
  logic          [      MatchWidth-1:0]                        sp_match_q;
  logic          [      MatchWidth-1:0]                        lts_match_q;
  logic          [      2*MagWidth-1:0]                        sp_threshold_q;
  logic          [      2*MagWidth-1:0]                        lts_threshold_q;

  // Correlator results
  logic                                                        corr_valid;
  sample_index_t                                               corr_index;
  logic          [      ShiftWidth-1:0]                        corr_shift;
  logic                                                        corr_sp_above;
  logic                                                        corr_cand_above;
  logic                                                        corr_lts_above;
  logic          [        MagWidth-1:0]                        corr_lts_mag;
  logic                                                        corr_sp_strong;
  logic                                                        corr_lts_strong;
  logic          [        MagWidth-1:0]                        corr_sp_mag;
  logic          [                13:0]                        corr_sp_energy;
  logic          [                13:0]                        corr_lts_energy;
  logic          [         NumTaps-1:0][1:0][CandTapWidth-1:0] cand_taps;

  // Main search
  ft_state_e                                                   state_q;
  logic          [      CountWidth-1:0]                        count_q;
  logic          [      CountWidth-1:0]                        count_next;
  logic          [        LenWidth-1:0]                        blank_q;
  logic                                                        sp_peak_d;
  logic                                                        sp_later_ok;
  logic                                                        sp_period_ok;
  logic                                                        lts_strong_q;
  logic                                                        sp_consistent;
  logic          [        MagWidth-1:0]                        sp_ref_q;
  logic          [      ShiftWidth-1:0]                        sp_ref_shift_q;
  logic          [        LenWidth-1:0]                        phase_q;
  logic          [        LenWidth-1:0]                        phase_next;
  logic                                                        best_valid_q;
  logic          [        MagWidth-1:0]                        best_q;
  logic          [      ShiftWidth-1:0]                        best_shift_q;
  logic                                                        lts_larger;
  logic                                                        lts_replaces;
  logic          [      2*MagWidth-1:0]                        lts_new_scaled;
  logic          [      2*MagWidth-1:0]                        lts_best_scaled;
  logic          [       HoldWidth-1:0]                        hold_q;
  logic          [      CountWidth-1:0]                        quiet_len;
  logic                                                        pending_q;
  sample_index_t                                               pending_start_q;
  sample_index_t                                               deadline_q;
  sample_index_t                                               deadline_diff;
  logic                                                        deadline_reached;
  logic          [          Log2NMax:0]                        size_n;
  sample_index_t                                               edge_start_index;
  logic                                                        lts_new_best_d;
  logic                                                        lts_confirm_d;
  logic                                                        edge_start_q;
  logic                                                        edge_done;
  logic          [                 5:0]                        edge_offset;
  sample_index_t                                               peak_index_q;

  // Candidate search
  cand_state_e                                                 cand_state_q;
  logic          [      CountWidth-1:0]                        cand_count_q;
  logic                                                        rotate_done;
  logic                                                        cand_peak_d;

  // Fine frequency
  logic                                                        fine_clear;
  logic                                                        fine_done;

  // Derive tap counts
  assign sp_len = (cfg_ft.sp_taps > LenWidth'(NumTaps)) ? LenWidth'(NumTaps) :
      (cfg_ft.sp_taps == '0) ? LenWidth'(1) : cfg_ft.sp_taps;
  assign lts_len = (cfg_ft.lts_taps > LenWidth'(NumTaps)) ? LenWidth'(NumTaps) :
      (cfg_ft.lts_taps == '0) ? LenWidth'(1) : cfg_ft.lts_taps;
  assign blank_len = (cfg_ft.sp_taps >> 1) == '0 ? LenWidth'(1) : (cfg_ft.sp_taps >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_limit_q <= '0;
    end else if (seq_ft_start || seq_ft_candidate) begin
      confirm_limit_q <= CountWidth'(cfg_ft.confirm_periods) * CountWidth'(cfg_ft.sp_taps);
    end
  end

  // Find the power exponent
  always_comb begin
    power_msb_d = '0;
    for (int bit_index = 0; bit_index < PowerWidth; bit_index++) begin
      if (ing_ft_power[bit_index]) begin
        power_msb_d = PowerMsbWidth'(bit_index);
      end
    end
  end

  // Scale samples to a component RMS of 4 to 5.7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q        <= '0;
      scaled_power_q <= '0;
    end else if (derot_ft_sample_valid) begin
      shift_q <= (power_msb_d >= PowerMsbWidth'(7)) ?
          ShiftWidth'(((power_msb_d - PowerMsbWidth'(1)) >> 1) - PowerMsbWidth'(2)) : '0;
      if ((ing_ft_power >> {shift_q, 1'b0}) > PowerWidth'({ScaledPowerWidth{1'b1}})) begin
        scaled_power_q <= '1;
      end else begin
        scaled_power_q <= ScaledPowerWidth'(ing_ft_power >> {shift_q, 1'b0});
      end
    end
  end

  // Thresholds relative to the correlation of a full-power matched signal
  always_ff @(posedge clk) begin
    if (derot_ft_sample_valid) begin
      sp_match_q <= MatchWidth'(scaled_power_q) * MatchWidth'(sp_len) * MatchWidth'(corr_sp_energy);
      lts_match_q <= MatchWidth'(scaled_power_q) * MatchWidth'(lts_len) *
          MatchWidth'(corr_lts_energy);
    end
  end

  // A zero power means no window has been measured since reset, so nothing may pass. The test looks at
  // the product that feeds each threshold, because the scaled power is one sample ahead of it and reads
  // zero for one sample after a power step down.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_threshold_q  <= '1;
      lts_threshold_q <= '1;
    end else if (derot_ft_sample_valid) begin
      if (sp_match_q == '0) begin
        sp_threshold_q <= '1;
      end else begin
        sp_threshold_q <= (2 * MagWidth)'((ProductWidth'(sp_match_q) *
                                            ProductWidth'(cfg_ft.sp_threshold)) >> 16);
      end
      if (lts_match_q == '0) begin
        lts_threshold_q <= '1;
      end else begin
        lts_threshold_q <= (2 * MagWidth)'((ProductWidth'(lts_match_q) *
                                             ProductWidth'(cfg_ft.lts_threshold)) >> 16);
      end
    end
  end

  // Correlators
  mgo_finetime_corr #(
      .QWidth      (QWidth),
      .CandTapWidth(CandTapWidth),
      .MagWidth    (MagWidth),
      .ShiftWidth  (ShiftWidth)
  ) u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (seq_ft_start),
      .sample_valid   (derot_ft_sample_valid),
      .sample         (derot_ft_sample),
      .shift          (shift_q),
      .sp_len         (sp_len),
      .lts_len        (lts_len),
      .sp_taps        (cfg_ft_sp_taps),
      .lts_taps       (cfg_ft_lts_taps),
      .cand_taps      (cand_taps),
      .sp_threshold   (sp_threshold_q),
      .lts_threshold  (lts_threshold_q),
      .corr_valid     (corr_valid),
      .corr_index     (corr_index),
      .corr_shift     (corr_shift),
      .corr_sp_above  (corr_sp_above),
      .corr_cand_above(corr_cand_above),
      .corr_lts_above (corr_lts_above),
      .corr_lts_mag   (corr_lts_mag),
      .corr_sp_strong (corr_sp_strong),
      .corr_lts_strong(corr_lts_strong),
      .corr_sp_mag    (corr_sp_mag),
      .corr_sp_energy (corr_sp_energy),
      .corr_lts_energy(corr_lts_energy)
  );

  // Short-preamble peak, then blank half a period. After the confirmation a peak must either reach twice
  // the threshold, or fall a whole number of periods (+-2 results) after the previous one with at least
  // half its magnitude (at input scale) while no strong LTS result has been seen since. This rejects a
  // random crossing in the guard, the short-preamble taps meeting a cyclic segment of the LTS next to the
  // LTS peak and a new preamble at a large residual offset, keeps weak peaks under multipath, and lets a
  // first peak on the wrong phase (thresholds from a power measured before a gain step) be followed by the
  // true ones. Once an LTS peak is pending after the quiet period, the preamble is over.
  assign count_next = count_q + CountWidth'(1);
  assign phase_next = (phase_q == sp_len - LenWidth'(1)) ? '0 : phase_q + LenWidth'(1);
  assign sp_period_ok = phase_next <= LenWidth'(PeriodSlack) ||
      phase_next >= sp_len - LenWidth'(PeriodSlack);
  assign sp_consistent = (((2 * MagWidth)'(corr_sp_mag) << corr_shift) << 1) >=
      ((2 * MagWidth)'(sp_ref_q) << sp_ref_shift_q);
  assign sp_later_ok = (corr_sp_strong || (sp_period_ok && sp_consistent && !lts_strong_q)) &&
      !(pending_q && count_next >= quiet_len);
  assign sp_peak_d = corr_valid && corr_sp_above && blank_q == '0 &&
      (state_q == FtConfirm || (state_q == FtSearch && sp_later_ok));

  // Magnitude of the last short-preamble peak
  always_ff @(posedge clk) begin
    if (sp_peak_d) begin
      sp_ref_q       <= corr_sp_mag;
      sp_ref_shift_q <= corr_shift;
    end
  end

  // Period phase and strong LTS results since the last short-preamble peak
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= '0;
      lts_strong_q <= 1'b0;
    end else if (seq_ft_start || sp_peak_d) begin
      phase_q      <= '0;
      lts_strong_q <= 1'b0;
    end else if (corr_valid) begin
      phase_q <= phase_next;
      if (corr_lts_strong && count_next >= CountWidth'(lts_len)) begin
        lts_strong_q <= 1'b1;
      end
    end
  end

  // Running LTS maximum and its hold count
  // Only LTS positions after the last short-preamble period are eligible.
  // Magnitudes are compared at input scale, because the reduction shift can change during the search.
  assign lts_new_scaled = (2 * MagWidth)'(corr_lts_mag) << corr_shift;
  assign lts_best_scaled = (2 * MagWidth)'(best_q) << best_shift_q;
  assign lts_larger = lts_new_scaled > lts_best_scaled;

  // Once a peak is pending, a later result replaces it only when it is half as large again. A sidelobe
  // crossing early in a long guard is still replaced by the LTS1 peak, while a correlation inside LTS1
  // that only matches the spread peak of a multipath channel (N = 128) is not.
  assign lts_replaces = pending_q ? lts_new_scaled > lts_best_scaled + (lts_best_scaled >> 1) :
      lts_larger;
  assign lts_new_best_d = corr_lts_above && count_next >= CountWidth'(lts_len) &&
      (!best_valid_q || lts_replaces);
  assign lts_confirm_d = corr_valid && state_q == FtSearch && !sp_peak_d && !lts_new_best_d &&
      best_valid_q && hold_q == HoldWidth'(PeakHold - 1);

  // An LTS peak is taken only once the short preamble has stayed quiet for a period and a quarter.
  assign quiet_len = CountWidth'(cfg_ft.sp_taps) + CountWidth'(cfg_ft.sp_taps >> 2);

  // A pending window waits for the latest result that still meets its deadline (sample s + N - 2 leaving
  // the derotator), so that a larger LTS peak later in a long guard can replace a sidelobe crossing.
  assign size_n = (Log2NMax + 1)'(128) << cfg_ft_size;
  assign deadline_diff = corr_index - deadline_q;
  assign deadline_reached = !deadline_diff[SampleIndexWidth-1];
  assign edge_start_index = peak_index_q - SampleIndexWidth'(edge_offset) -
      SampleIndexWidth'(cfg_ft.timing_advance);

  // Main search state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= FtIdle;
      count_q            <= '0;
      blank_q            <= '0;
      best_valid_q       <= 1'b0;
      hold_q             <= '0;
      pending_q          <= 1'b0;
      edge_start_q       <= 1'b0;
      ft_x_sp_peak       <= 1'b0;
      ft_seq_confirm     <= 1'b0;
      ft_seq_abort       <= 1'b0;
      ft_seq_abort_cause <= CauseNotConfirmed;
      ft_x_window_valid  <= 1'b0;
    end else begin
      ft_x_sp_peak      <= sp_peak_d;
      ft_seq_confirm    <= sp_peak_d && state_q == FtConfirm;
      ft_seq_abort      <= 1'b0;
      edge_start_q      <= lts_confirm_d;
      ft_x_window_valid <= 1'b0;
      if (seq_ft_start) begin
        state_q      <= FtConfirm;
        count_q      <= '0;
        blank_q      <= '0;
        best_valid_q <= 1'b0;
        hold_q       <= '0;
        pending_q    <= 1'b0;
      end else if (seq_ft_stop) begin
        state_q <= FtIdle;
      end else begin
        if (corr_valid) begin
          if (sp_peak_d) begin
            blank_q <= blank_len;
          end else if (blank_q != '0) begin
            blank_q <= blank_q - LenWidth'(1);
          end
        end
        unique case (state_q)
          FtConfirm: begin
            if (sp_peak_d) begin
              state_q <= FtSearch;
              count_q <= '0;
            end else if (corr_valid) begin
              count_q <= count_next;
              if (count_next >= confirm_limit_q) begin
                state_q            <= FtIdle;
                ft_seq_abort       <= 1'b1;
                ft_seq_abort_cause <= CauseNotConfirmed;
              end
            end
          end
          FtSearch: begin
            if (sp_peak_d) begin
              count_q      <= '0;
              best_valid_q <= 1'b0;
              hold_q       <= '0;
              pending_q    <= 1'b0;
            end else if (corr_valid) begin
              count_q <= count_next;
              if (lts_new_best_d) begin
                best_valid_q <= 1'b1;
                hold_q       <= '0;
                pending_q    <= 1'b0;
              end else if (best_valid_q && hold_q != HoldWidth'(PeakHold)) begin
                hold_q <= hold_q + HoldWidth'(1);
              end
              if (pending_q && !lts_new_best_d && count_next >= quiet_len && deadline_reached) begin
                state_q <= FtWindow;
              end else if (!pending_q && !lts_confirm_d &&
                           count_next >= cfg_ft.search_timeout) begin
                state_q            <= FtIdle;
                ft_seq_abort       <= 1'b1;
                ft_seq_abort_cause <= CauseNoLts;
              end
            end else if (edge_done) begin
              pending_q <= 1'b1;
            end
          end
          FtWindow: begin
            state_q           <= FtFine;
            ft_x_window_valid <= 1'b1;
          end
          FtFine: begin
            if (fine_done) begin
              state_q <= FtDone;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Peak value and position
  always_ff @(posedge clk) begin
    if (corr_valid && state_q == FtSearch && lts_new_best_d) begin
      best_q       <= corr_lts_mag;
      best_shift_q <= corr_shift;
    end
    if (lts_confirm_d) begin
      peak_index_q <= corr_index - SampleIndexWidth'(lts_len - LenWidth'(1)) -
          SampleIndexWidth'(PeakHold);
    end
    if (edge_done) begin
      pending_start_q <= edge_start_index;
      deadline_q      <= edge_start_index + SampleIndexWidth'(size_n) -
          SampleIndexWidth'(DeadlineMargin);
    end
    if (state_q == FtSearch && corr_valid && !sp_peak_d && !lts_new_best_d && pending_q &&
        count_next >= quiet_len && deadline_reached) begin
      ft_x_window_start <= pending_start_q;
    end
  end

  // Leading edge before the peak
  mgo_finetime_edge #(
      .MagWidth(MagWidth),
      .PeakHold(PeakHold),
      .MaxDepth(63)
  ) u_edge (
      .clk      (clk),
      .rst_n    (rst_n),
      .mag_valid(corr_valid),
      .mag      (corr_lts_mag),
      .start    (edge_start_q),
      .depth    (cfg_ft.history_depth),
      .fraction (cfg_ft.edge_fraction),
      .done     (edge_done),
      .offset   (edge_offset)
  );

  // Fine frequency from LTS1 and LTS2
  assign fine_clear = seq_ft_start | seq_ft_stop;

  mgo_finetime_fine u_fine (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (fine_clear),
      .window_valid      (ft_x_window_valid),
      .window_start      (ft_x_window_start),
      .size              (cfg_ft_size),
      .sample_valid      (derot_ft_sample_valid),
      .sample            (derot_ft_sample),
      .ft_fft_delay_req  (ft_fft_delay_req),
      .ft_fft_delay_addr (ft_fft_delay_addr),
      .fft_ft_delay_valid(fft_ft_delay_valid),
      .fft_ft_delay_data (fft_ft_delay_data),
      .done              (fine_done),
      .fine_freq         (ft_x_fine_freq),
      .noise             (ft_x_noise)
  );

  assign ft_x_fine_valid = fine_done;

  // Candidate taps rotated by the offset between the new trigger and the derotator
  mgo_finetime_taprot #(
      .CandTapWidth(CandTapWidth)
  ) u_taprot (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (seq_ft_candidate),
      .delta    (det_ft_coarse_freq - derot_ft_freq),
      .taps     (cfg_ft_sp_taps),
      .done     (rotate_done),
      .cand_taps(cand_taps)
  );

  // A peak that the unrotated correlator also shows, and that the current search would take (blanking
  // aside), belongs to the current packet. A weak off-period crossing of a new preamble at a large offset
  // is not taken by the current search, so it must not block the candidate either.
  assign cand_peak_d = corr_valid && corr_cand_above && cand_state_q == CandSearch &&
      !(corr_sp_above && (state_q == FtConfirm || (state_q == FtSearch && sp_later_ok)));

  // Candidate search state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_state_q             <= CandIdle;
      cand_count_q             <= '0;
      ft_seq_candidate_confirm <= 1'b0;
      ft_seq_candidate_fail    <= 1'b0;
    end else begin
      ft_seq_candidate_confirm <= 1'b0;
      ft_seq_candidate_fail    <= 1'b0;
      if (seq_ft_candidate) begin
        cand_state_q <= CandRotate;
        cand_count_q <= '0;
      end else if (seq_ft_start || seq_ft_stop) begin
        cand_state_q <= CandIdle;
      end else if (cand_state_q != CandIdle) begin
        if (rotate_done && cand_state_q == CandRotate) begin
          cand_state_q <= CandSearch;
        end
        if (corr_valid) begin
          cand_count_q <= cand_count_q + CountWidth'(1);
          if (cand_peak_d) begin
            cand_state_q             <= CandIdle;
            ft_seq_candidate_confirm <= 1'b1;
          end else if (cand_count_q + CountWidth'(1) >= confirm_limit_q) begin
            cand_state_q          <= CandIdle;
            ft_seq_candidate_fail <= 1'b1;
          end
        end
      end
    end
  end

endmodule
