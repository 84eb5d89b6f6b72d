// Fine timing and fine frequency

module mgo_finetime
  import mgo_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  ft_cfg_t                        cfg_ft,
    input  fft_size_e                      cfg_ft_size,
    input  logic          [           7:0] cfg_ft_lag,
    input  logic          [           7:0] cfg_ft_det_window,
    input  logic          [          11:0] cfg_ft_agc_settle,
    input  tap_t          [   NumTaps-1:0] cfg_ft_sp_taps,
    input  tap_t          [   NumTaps-1:0] cfg_ft_lts_taps,
    input  logic                           ing_ft_sample_valid,
    input  cplx17_t                        ing_ft_sample,
    input  logic                           ing_ft_saturated,
    input  logic                           ing_ft_gain_busy,
    input  logic                           det_ft_flags_valid,
    input  det_flags_t                     det_ft_flags,
    input  logic                           derot_ft_sample_valid,
    input  dsample_t                       derot_ft_sample,
    input  freq_t                          derot_ft_freq,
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
    output logic                           ft_x_coarse_valid,
    output freq_t                          ft_x_coarse_freq,
    output logic                           ft_x_window_valid,
    output sample_index_t                  ft_x_window_start,
    output logic                           ft_fft_delay_req,
    output bin_t                           ft_fft_delay_addr,
    input  logic                           fft_ft_delay_valid,
    input  cplx16_t                        fft_ft_delay_data,
    output logic                           ft_x_fine_valid,
    output freq_t                          ft_x_fine_freq,
    output logic          [NoiseWidth-1:0] ft_x_noise,
    output logic                           ft_x_half_scale
);

  localparam int PeakHold = 16;
  localparam int HoldWidth = $clog2(PeakHold + 1);
  localparam int CountWidth = 16;
  localparam int LagWidth = 8;
  localparam int PeriodSlack = 2;
  localparam int DeadlineMargin = 6;
  localparam int EligibleMargin = 8;
  localparam int MinPoints = 128;
  localparam int LagMin = 16;
  localparam int LagMax = 128;
  localparam int DistWidth = CountWidth + 2;
  localparam int HalfMagnitude = 2048;
  localparam int TrackDrop = 1536;
  localparam int MaxSpanLog2 = 6;
  localparam int MaxEdgeDepth = 63;

  typedef enum logic [2:0] {
    FtIdle,
    FtConfirm,
    FtSearch,
    FtWindow,
    FtFine,
    FtDone
  } ft_state_e;

  typedef logic signed [DistWidth-1:0] dist_t;
  typedef logic signed [FtLevelWidth-1:0] level_t;
  typedef logic [FtSpanWidth-1:0] span_t;

  // Configuration latched at start
  logic          [     LagWidth-1:0] lag_q;
  logic          [     LagWidth-1:0] cand_guard_q;
  logic          [              5:0] advance_q;
  logic          [              3:0] lts_groups_q;
  logic                              start_late_q;
  logic          [       Log2NMax:0] size_n_q;
  logic          [   CountWidth-1:0] confirm_limit_q;
  logic          [   CountWidth-1:0] blank_len_q;
  logic          [   CountWidth-1:0] quiet_len_q;
  logic          [              3:0] sp_groups;
  logic          [              3:0] lts_groups;
  dist_t                             tap_skew_q;
  dist_t                             eligible_end_q;
  logic          [       Log2NMax:0] size_n;
  logic          [              2:0] lts_log2_q;
  logic          [              1:0] sp_log2_q;
  logic                              track_q;
  logic          [              5:0] span_back_q;
  logic          [              2:0] lts_span_log2;

  // Correlator results
  logic                              res_valid;
  logic                              res_raw_valid;
  sample_index_t                     res_index;
  logic                              res_line;
  logic                              sp_valid;
  logic          [ FtPowerWidth-1:0] sp_power;
  logic          [ FtPowerWidth-1:0] sp_limit;
  level_t                            sp_level;
  level_t                            peak_level_q;
  level_t                            peak_max_q;
  logic          [  FtCodeWidth-1:0] sp_code;
  logic          [ FtPowerWidth+2:0] sp_span_base;
  logic          [ FtPowerWidth+2:0] sp_span_sum;
  span_t                             lts_span_base;
  logic          [  FtCodeWidth-1:0] lts_leave_code;
  span_t                             span_lts_sum;
  logic                              sp_hit;
  level_t                            sp_hit_level;
  logic                              lts_hit;
  span_t                             lts_value;
  logic                              level_kept;
  logic                              span_sp_above;
  level_t                            span_sp_level;
  logic                              span_lts_above;
  level_t                            level_floor_q;
  logic                              floor_due_q;
  logic                              track_cross;
  logic                              sp_single;
  logic          [             15:0] cand_threshold;
  logic                              sp_above;
  logic                              sp_strong;
  logic                              lts_valid;
  logic          [ FtPowerWidth-1:0] lts_power;
  logic                              lts_above;
  logic                              lts_strong;
  logic                              cand_valid;
  logic                              cand_above;
  logic                              cand_ready;

  // Search state
  ft_state_e                         state_q;
  logic          [   CountWidth-1:0] line_count_q;
  logic          [   CountWidth-1:0] since_q;
  logic          [   CountWidth-1:0] since_next;
  logic          [     LagWidth-1:0] phase_q;
  logic          [     LagWidth-1:0] phase_next;
  logic                              on_period;
  logic                              quiet;
  logic                              peak_quiet;
  logic          [   CountWidth-1:0] track_since_q;
  logic          [   CountWidth-1:0] track_next;
  logic          [   CountWidth-1:0] track_prev_q;
  logic          [   CountWidth-1:0] track_prev_next;
  logic                              track_new_burst;
  logic                              sp_peak_d;
  dist_t                             lts_dist;
  logic                              eligible;
  logic                              best_valid_q;
  logic                              best_kept_q;
  span_t                             best_power_q;
  sample_index_t                     best_index_q;
  logic          [    HoldWidth-1:0] hold_q;
  logic                              lts_replaces;
  logic                              span_stronger;
  logic                              lts_new_best;
  logic                              lts_keep;
  logic          [              1:0] keep_q;
  logic                              edge_done;
  logic          [              5:0] edge_offset;
  logic          [              5:0] edge_depth;
  logic                              pending_q;
  sample_index_t                     pending_start_q;
  sample_index_t                     deadline_q;
  sample_index_t                     deadline_diff;
  logic                              release_d;
  logic                              no_lts_d;

  // LTS decisions, registered and applied unless the same result was a peak
  logic                              lts_eligible;
  logic                              lts_new_best_d;
  logic                              lts_keep_d;
  logic                              res_search_q;
  logic                              lts_new_best_q;
  logic                              lts_keep_q;
  logic                              release_q;
  logic                              no_lts_q;
  logic                              lts_count;
  logic                              window_release;
  logic                              no_lts;

  // Gain-step masks and the preamble chain
  logic                              raw_push;
  logic                              raw_pop;
  logic                              raw_flush;
  logic                              raw_pop_q;
  logic                              res_late_q;
  logic                              sp_tested_q;
  logic                              lts_tested_q;
  logic                              hidden_q;
  logic                              mask_hold_q;
  logic                              flags_known_q;
  logic                              flags_periodic_q;
  logic                              flags_aperiodic_q;
  logic                              chain_open_q;
  logic                              aperiodic_seen_q;
  logic          [   CountWidth-1:0] chain_age_q;
  logic                              flag_write;
  logic          [              3:0] flag_count_q;
  logic                              chain_gate;
  logic                              periodic_near_q;

  // Strobe-side period phase that assigns the arrays
  logic          [     LagWidth-1:0] strobe_phase_q;
  logic          [     LagWidth-1:0] strobe_phase_d;
  sample_index_t                     strobe_index_q;
  logic                              sp_needed;
  logic                              a_cand;
  logic                              b_cand;

  // Candidate
  logic                              cand_search;
  logic          [   CountWidth-1:0] cand_count;
  logic                              rotate_done;
  tap_t          [      NumTaps-1:0] cand_taps;
  logic          [FtEnergyWidth-1:0] cand_energy;

  // Frequency
  logic                              coarse_run;
  logic          [              3:0] raw_count;

  // Group counts as the correlator forms them
  function automatic logic [3:0] group_count(logic [3:0] groups);
    if (groups == 4'd0) begin
      return 4'd1;
    end else if (groups > 4'd8) begin
      return 4'd8;
    end
    return groups;
  endfunction

  assign sp_groups = group_count(cfg_ft.sp_taps[6:3]);
  assign lts_groups = group_count(cfg_ft.lts_taps[6:3]);
  assign size_n = (Log2NMax + 1)'(MinPoints) << cfg_ft_size;

  assign lts_span_log2 = (cfg_ft.lts_span > 3'(MaxSpanLog2)) ? 3'(MaxSpanLog2) : cfg_ft.lts_span;

  // Latch the period and the lengths derived from it one cycle after the start, through a copy of the
  // start pulse, because no result comes before the sixteenth sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_late_q <= 1'b0;
    end else if (seq_ft_start || start_late_q) begin
      start_late_q <= seq_ft_start && !start_late_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_q           <= LagWidth'(LagMin);
      confirm_limit_q <= '0;
      blank_len_q     <= '0;
      cand_guard_q    <= '0;
      advance_q       <= '0;
      lts_groups_q    <= 4'd1;
      quiet_len_q     <= '0;
      tap_skew_q      <= '0;
      eligible_end_q  <= '0;
      size_n_q        <= '0;
      lts_log2_q      <= '0;
      sp_log2_q       <= '0;
      track_q         <= 1'b0;
      span_back_q     <= '0;
    end else if (start_late_q) begin
      lag_q <= (cfg_ft_lag < LagWidth'(LagMin)) ? LagWidth'(LagMin) :
          (cfg_ft_lag > LagWidth'(LagMax)) ? LagWidth'(LagMax) : cfg_ft_lag;
      confirm_limit_q <= CountWidth'(cfg_ft.confirm_periods) * CountWidth'(cfg_ft_lag);
      blank_len_q <= CountWidth'(cfg_ft_lag >> 1);
      cand_guard_q <= (cfg_ft_lag >> 3) + LagWidth'(PeriodSlack);
      advance_q <= cfg_ft.timing_advance;
      lts_groups_q <= lts_groups;
      quiet_len_q <= CountWidth'(cfg_ft_lag) + CountWidth'(cfg_ft_lag >> 2);
      tap_skew_q <= dist_t'({sp_groups, 3'b000}) - dist_t'({lts_groups, 3'b000});
      eligible_end_q <= dist_t'(cfg_ft_lag) + dist_t'(size_n) - dist_t'(EligibleMargin);
      size_n_q <= size_n;
      lts_log2_q <= lts_span_log2;
      sp_log2_q <= cfg_ft.sp_span;
      track_q <= cfg_ft.track;
      span_back_q <= 6'((7'd1 << lts_span_log2) - 7'd1);
    end
  end

  // Correlators
  mgo_finetime_corr u_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (seq_ft_start),
      .sample_valid  (derot_ft_sample_valid),
      .sample        (derot_ft_sample),
      .a_cand        (a_cand),
      .b_cand        (b_cand),
      .sp_count      (cfg_ft.sp_taps),
      .lts_count     (cfg_ft.lts_taps),
      .sp_threshold  (cfg_ft.sp_threshold),
      .cand_threshold(cand_threshold),
      .lts_threshold (cfg_ft.lts_threshold),
      .sp_taps       (cfg_ft_sp_taps),
      .lts_taps      (cfg_ft_lts_taps),
      .cand_taps     (cand_taps),
      .cand_energy   (cand_energy),
      .cand_load     (rotate_done),
      .cand_ready    (cand_ready),
      .sp_tested     (sp_tested_q),
      .lts_tested    (lts_tested_q),
      .res_valid     (res_valid),
      .res_raw_valid (res_raw_valid),
      .res_index     (res_index),
      .res_line      (res_line),
      .sp_valid      (sp_valid),
      .sp_power      (sp_power),
      .sp_limit      (sp_limit),
      .sp_level      (sp_level),
      .sp_above      (sp_above),
      .sp_strong     (sp_strong),
      .sp_code       (sp_code),
      .lts_valid     (lts_valid),
      .lts_power     (lts_power),
      .lts_above     (lts_above),
      .lts_strong    (lts_strong),
      .cand_valid    (cand_valid),
      .cand_above    (cand_above),
      .sp_span_log2  (sp_log2_q),
      .lts_span_log2 (lts_log2_q),
      .sp_span_base  (sp_span_base),
      .lts_span_base (lts_span_base),
      .sp_span_sum   (sp_span_sum),
      .sp_span_above (span_sp_above),
      .sp_span_level (span_sp_level),
      .lts_span_above(span_lts_above),
      .sp_test_above (sp_hit),
      .sp_test_level (sp_hit_level),
      .lts_span_sum  (span_lts_sum),
      .lts_test_above(lts_hit),
      .lts_test_value(lts_value),
      .half_scale    (ft_x_half_scale)
  );

  // Bases of both span sums
  mgo_finetime_span u_span (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (seq_ft_start),
      .res_valid     (res_valid),
      .sp_log2       (sp_log2_q),
      .lts_log2      (lts_log2_q),
      .sp_code       (sp_code),
      .sp_sum        (sp_span_sum),
      .lts_sum       (span_lts_sum),
      .lts_leave_code(lts_leave_code),
      .sp_base       (sp_span_base),
      .lts_base      (lts_span_base)
  );

  // The candidate and its exception take a single result against W_sp times the threshold
  assign sp_single = (sp_log2_q == '0) ? sp_above :
      sp_valid && sp_power != '0 && {3'b000, sp_power} >= ({3'b000, sp_limit} << sp_log2_q);
  assign cand_threshold = ({2'b00, cfg_ft.sp_threshold} << sp_log2_q) > 18'h0FFFF ? 16'hFFFF :
      16'({2'b00, cfg_ft.sp_threshold} << sp_log2_q);

  // Results since the last short-preamble peak and their phase in the period
  assign since_next = (since_q == '1) ? since_q : since_q + 1'b1;
  assign phase_next = (phase_q == lag_q - 1'b1) ? '0 : phase_q + 1'b1;
  assign on_period = phase_next <= LagWidth'(PeriodSlack) ||
      phase_next >= lag_q - LagWidth'(PeriodSlack);
  assign quiet = since_next >= quiet_len_q;

  // With tracking, quiet counts from the last result above near the period
  assign track_next = (track_since_q == '1) ? track_since_q : track_since_q + 1'b1;
  assign track_prev_next = (track_prev_q == '1) ? track_prev_q : track_prev_q + 1'b1;
  assign track_new_burst = track_next >= blank_len_q;

  // Results above less than L/2 apart form one burst, which never keeps itself from being quiet
  assign peak_quiet = !track_q ? quiet :
      (track_new_burst ? track_next : track_prev_next) >= quiet_len_q;
  // Lowest level a later peak may have, formed after each peak from the registered levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_floor_q <= '0;
    end else if (floor_due_q) begin
      level_floor_q <= track_q ? peak_max_q - level_t'(TrackDrop) :
          peak_level_q - level_t'(HalfMagnitude);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_due_q <= 1'b0;
    end else if (sp_peak_d || floor_due_q) begin
      floor_due_q <= sp_peak_d;
    end
  end

  // Only results above near the period of the last peak, in the window that array A serves around
  // it, keep the preamble alive
  assign track_cross = sp_hit &&
      (phase_next >= lag_q - LagWidth'(PeriodSlack) || phase_next <= cand_guard_q);

  // A later peak lies on the period, reaches half the level of the previous one (two octaves of
  // |c|^2), or with tracking 1.5 octaves of |c|^2 below the largest level, and comes before the
  // preamble has gone quiet behind a kept LTS peak.
  assign level_kept = sp_hit_level >= level_floor_q;
  assign sp_peak_d = res_valid && sp_hit &&
      (state_q == FtConfirm ||
       (state_q == FtSearch && since_next >= blank_len_q && on_period && level_kept &&
        !(best_kept_q && peak_quiet) && chain_gate));

  // With tracking, a later peak needs the open chain, a detector flag that is not aperiodic, and a
  // periodic result near it or no aperiodic one for two periods. The preamble's metric sits at
  // THRESHOLD at 0 dB, so periodic alone would refuse true peaks. A held LTS result refuses the
  // peak once an aperiodic result has followed the last one, because LTS1 content through a
  // dispersive channel can itself cross on the period.
  assign chain_gate = !track_q ||
      (chain_open_q && !(flags_known_q && flags_aperiodic_q) && periodic_near_q &&
       !(best_valid_q && aperiodic_seen_q));

  // Mark a known aperiodic result since the confirmation or the last peak. A result's decisions use
  // the value from before it, which equals the inclusive one because an aperiodic result is neither
  // periodic nor a tracked peak.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aperiodic_seen_q <= 1'b0;
    end else if (seq_ft_start) begin
      aperiodic_seen_q <= 1'b0;
    end else if (res_valid) begin
      aperiodic_seen_q <= !sp_peak_d && (aperiodic_seen_q || (flags_known_q && flags_aperiodic_q));
    end
  end

  // An LTS position counts from the start of the last peak's period
  assign lts_dist = dist_t'(since_next) + tap_skew_q;
  assign eligible = lts_dist >= dist_t'(lag_q) + dist_t'(span_back_q) && lts_dist < eligible_end_q;

  // Periodic flags refuse an LTS result only until an aperiodic result follows the last peak, because
  // the LTS1 head through a dispersive channel can itself be periodic at lag L. A hidden correlation
  // holds the LTS test back for 2L + 2.
  assign lts_eligible = eligible && !mask_hold_q &&
      !(track_q && flags_known_q && flags_periodic_q && !aperiodic_seen_q);

  // A kept peak is replaced only by a result 2.25 times larger in |c|^2. A kept span is replaced by
  // a larger one that also holds a larger single result, because its noise floor would put that
  // ratio out of reach, and a span of LTS1 sidelobes can outgrow the kept paths in sum alone.
  assign lts_replaces = (best_kept_q && lts_log2_q == '0) ?
      ({1'b0, lts_power, 2'b00} > ({3'b000, best_power_q[FtPowerWidth-1:0]} << 3) +
                                  {3'b000, best_power_q[FtPowerWidth-1:0]}) :
      lts_value > best_power_q && (!best_kept_q || span_stronger);
  assign lts_new_best_d = res_valid && state_q == FtSearch && lts_eligible && lts_hit &&
      (!best_valid_q || lts_replaces);
  assign lts_keep_d = res_valid && state_q == FtSearch && !lts_new_best_d && best_valid_q &&
      !best_kept_q && hold_q == HoldWidth'(PeakHold - 1);

  // The window waits for the latest result that meets its deadline
  assign deadline_diff = res_index - deadline_q;
  assign release_d = res_valid && state_q == FtSearch && !lts_new_best_d && pending_q &&
      !deadline_diff[SampleIndexWidth-1] && (quiet || track_q);
  assign no_lts_d = res_valid && state_q == FtSearch && !best_valid_q && !lts_new_best_d &&
      !mask_hold_q && !(track_q && chain_open_q) &&
      (since_next >= cfg_ft.search_timeout || lts_dist >= eligible_end_q);

  // Register the LTS decisions, so that the short-preamble peak of the same result reaches the
  // wide enables of the kept result from a flop only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_search_q   <= 1'b0;
      lts_new_best_q <= 1'b0;
      lts_keep_q     <= 1'b0;
      release_q      <= 1'b0;
      no_lts_q       <= 1'b0;
    end else if (res_valid || res_search_q) begin
      res_search_q   <= res_valid && state_q == FtSearch;
      lts_new_best_q <= lts_new_best_d;
      lts_keep_q     <= lts_keep_d;
      release_q      <= release_d;
      no_lts_q       <= no_lts_d;
    end
  end

  assign lts_new_best = lts_new_best_q && !ft_x_sp_peak;
  assign lts_keep = lts_keep_q && !ft_x_sp_peak;
  assign window_release = release_q && !ft_x_sp_peak;
  assign no_lts = no_lts_q && !ft_x_sp_peak;
  assign lts_count = res_search_q && !ft_x_sp_peak && !lts_new_best_q && !lts_keep_q &&
      best_valid_q && !best_kept_q;

  // Search state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= FtIdle;
      line_count_q       <= '0;
      since_q            <= '0;
      phase_q            <= '0;
      best_valid_q       <= 1'b0;
      best_kept_q        <= 1'b0;
      hold_q             <= '0;
      pending_q          <= 1'b0;
      ft_x_sp_peak       <= 1'b0;
      ft_seq_confirm     <= 1'b0;
      ft_seq_abort       <= 1'b0;
      ft_seq_abort_cause <= CauseNotConfirmed;
      ft_x_window_valid  <= 1'b0;
    end else begin
      ft_x_sp_peak      <= sp_peak_d;
      ft_seq_confirm    <= sp_peak_d && state_q == FtConfirm;
      ft_seq_abort      <= 1'b0;
      ft_x_window_valid <= 1'b0;
      if (seq_ft_start) begin
        state_q      <= FtConfirm;
        line_count_q <= '0;
        since_q      <= '0;
        phase_q      <= '0;
        best_valid_q <= 1'b0;
        best_kept_q  <= 1'b0;
        hold_q       <= '0;
        pending_q    <= 1'b0;
      end else if (seq_ft_stop) begin
        state_q <= FtIdle;
      end else begin
        unique case (state_q)
          FtConfirm: begin
            if (sp_peak_d) begin
              state_q <= FtSearch;
              since_q <= '0;
              phase_q <= '0;
            end else if (res_valid && res_line && !hidden_q) begin
              line_count_q <= line_count_q + 1'b1;
              if (line_count_q + 1'b1 >= confirm_limit_q) begin
                state_q            <= FtIdle;
                ft_seq_abort       <= 1'b1;
                ft_seq_abort_cause <= CauseNotConfirmed;
              end
            end
          end
          FtSearch: begin
            if (edge_done && best_kept_q) begin
              pending_q <= 1'b1;
            end
            if (sp_peak_d) begin
              since_q      <= '0;
              phase_q      <= '0;
              best_valid_q <= 1'b0;
              best_kept_q  <= 1'b0;
              hold_q       <= '0;
              pending_q    <= 1'b0;
            end else if (res_valid) begin
              since_q <= since_next;
              phase_q <= phase_next;
            end

            // Apply the decisions of the previous cycle's result
            if (lts_new_best) begin
              best_valid_q <= 1'b1;
              best_kept_q  <= 1'b0;
              hold_q       <= '0;
              pending_q    <= 1'b0;
            end else if (lts_keep) begin
              best_kept_q <= 1'b1;
            end else if (lts_count) begin
              hold_q <= hold_q + 1'b1;
            end
            if (window_release) begin
              state_q <= FtWindow;
            end else if (no_lts) begin
              state_q            <= FtIdle;
              ft_seq_abort       <= 1'b1;
              ft_seq_abort_cause <= CauseNoLts;
            end
          end
          FtWindow: begin
            state_q           <= FtFine;
            ft_x_window_valid <= 1'b1;
          end
          FtFine: begin
            if (ft_x_fine_valid) begin
              state_q <= FtDone;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Results since the last short-preamble result above
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_since_q <= '0;
      track_prev_q  <= '0;
    end else if (seq_ft_start || (sp_peak_d && state_q == FtConfirm)) begin
      track_since_q <= '0;
      track_prev_q  <= '0;
    end else if (res_valid && state_q == FtSearch) begin
      track_since_q <= track_cross ? '0 : track_next;
      track_prev_q  <= (track_cross && track_new_burst) ? track_next : track_prev_next;
    end
  end

  // Peak values and positions
  // The edge of a span is searched over its own W - 1 positions and the D before them
  assign edge_depth = (lts_log2_q == '0) ? cfg_ft.history_depth :
      (7'(span_back_q) + 7'(cfg_ft.history_depth) > 7'(MaxEdgeDepth)) ? 6'(MaxEdgeDepth) :
      span_back_q + cfg_ft.history_depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_level_q <= '0;
      peak_max_q <= '0;
      best_power_q <= '0;
      best_index_q <= '0;
      pending_start_q <= '0;
      deadline_q <= '0;
      ft_x_window_start <= '0;
    end else begin
      if (sp_peak_d) begin
        peak_level_q <= sp_hit_level;
      end
      if (sp_peak_d && (state_q == FtConfirm || sp_hit_level > peak_max_q)) begin
        peak_max_q <= sp_hit_level;
      end
      if (lts_new_best) begin
        best_power_q <= lts_value;
        best_index_q <= res_index;
      end
      if (edge_done && best_kept_q) begin
        pending_start_q <= best_index_q - SampleIndexWidth'({lts_groups_q, 3'b000}) + 1'b1 -
            SampleIndexWidth'(edge_offset) - SampleIndexWidth'(advance_q);
        deadline_q <= best_index_q - SampleIndexWidth'({lts_groups_q, 3'b000}) + 1'b1 -
            SampleIndexWidth'(edge_offset) - SampleIndexWidth'(advance_q) + SampleIndexWidth'(size_n_q) -
            SampleIndexWidth'(DeadlineMargin);
      end
      if (window_release) begin
        ft_x_window_start <= pending_start_q;
      end
    end
  end

  // Search the edge two cycles after the result that kept the peak, once the history holds it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= '0;
    end else if (lts_keep || keep_q != '0) begin
      keep_q <= {keep_q[0], lts_keep};
    end
  end

  mgo_finetime_edge #(
      .PeakHold(PeakHold),
      .MaxDepth(63)
  ) u_edge (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (res_valid),
      .lts_search   (state_q == FtSearch),
      .power        (lts_power),
      .limit_start  (lts_new_best),
      .peak_power   (lts_power),
      .fraction     (cfg_ft.edge_fraction),
      .search       (keep_q[1]),
      .depth        (edge_depth),
      .span_log2    (lts_log2_q),
      .done         (edge_done),
      .offset       (edge_offset),
      .span_code    (lts_leave_code),
      .span_stronger(span_stronger)
  );

  // Assign the arrays at each strobe. After the confirmation, array A forms the short-preamble
  // correlation around the period of the last peak and the candidate everywhere else. The window
  // reaches L/8 + 2 past the period so that the current preamble's later paths are not taken for
  // a candidate.
  assign strobe_phase_d = (strobe_phase_q == lag_q - 1'b1) ? '0 : strobe_phase_q + 1'b1;
  assign sp_needed = strobe_phase_d <= cand_guard_q ||
      strobe_phase_d >= lag_q - LagWidth'(PeriodSlack);
  assign b_cand = cand_search && state_q == FtConfirm;
  assign a_cand = cand_search && state_q != FtConfirm &&
      !(state_q == FtSearch && sp_needed && (chain_open_q || !track_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_phase_q <= '0;
      strobe_index_q <= '0;
    end else if (sp_peak_d) begin
      strobe_phase_q <= LagWidth'((derot_ft_sample_valid ? derot_ft_sample.index : strobe_index_q) -
                                  res_index);
      if (derot_ft_sample_valid) begin
        strobe_index_q <= derot_ft_sample.index;
      end
    end else if (derot_ft_sample_valid) begin
      strobe_phase_q <= strobe_phase_d;
      strobe_index_q <= derot_ft_sample.index;
    end
  end

  // Candidate: rotate the taps, then search for two hits one period apart
  assign coarse_run = state_q == FtConfirm || state_q == FtSearch;

  mgo_finetime_cand u_cand (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (seq_ft_start),
      .stop         (seq_ft_stop),
      .candidate    (seq_ft_candidate),
      .trigger_freq (det_ft_coarse_freq),
      .derot_freq   (derot_ft_freq),
      .groups       (sp_groups),
      .taps         (cfg_ft_sp_taps),
      .lag          (lag_q),
      .confirm_limit(confirm_limit_q),
      .front_confirm(state_q == FtConfirm),
      .res_valid    (res_valid),
      .sp_tested    (sp_tested_q),
      .hidden       (hidden_q),
      .cand_valid   (cand_valid),
      .cand_above   (cand_above),
      .sp_single    (sp_single),
      .cand_ready   (cand_ready),
      .rotate_done  (rotate_done),
      .cand_taps    (cand_taps),
      .cand_energy  (cand_energy),
      .search       (cand_search),
      .count_q      (cand_count),
      .confirm      (ft_seq_candidate_confirm),
      .fail         (ft_seq_candidate_fail)
  );

  // Coarse refresh, LTS1 delay reads, fine frequency and noise
  mgo_finetime_freq u_freq (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (seq_ft_start),
      .stop              (seq_ft_stop),
      .lag               (cfg_ft_lag),
      .sp_groups         (sp_groups),
      .sp_span           (cfg_ft.sp_span),
      .size              (cfg_ft_size),
      .raw_valid         (ing_ft_sample_valid),
      .raw_sample        (ing_ft_sample),
      .raw_saturated     (ing_ft_saturated),
      .coarse_run        (coarse_run),
      .res_valid         (res_raw_valid),
      .res_peak          (sp_peak_d),
      .res_unsettled     (!sp_tested_q),
      .window_valid      (ft_x_window_valid),
      .window_start      (ft_x_window_start),
      .half_scale        (ft_x_half_scale),
      .sample_valid      (derot_ft_sample_valid),
      .sample            (derot_ft_sample),
      .ft_fft_delay_req  (ft_fft_delay_req),
      .ft_fft_delay_addr (ft_fft_delay_addr),
      .fft_ft_delay_valid(fft_ft_delay_valid),
      .fft_ft_delay_data (fft_ft_delay_data),
      .coarse_valid      (ft_x_coarse_valid),
      .coarse_freq       (ft_x_coarse_freq),
      .fine_valid        (ft_x_fine_valid),
      .fine_freq         (ft_x_fine_freq),
      .noise             (ft_x_noise),
      .raw_count         (raw_count)
  );

  // Follow the raw queue of the frequency unit, one gain and flag entry per raw sample
  assign raw_flush = seq_ft_start || seq_ft_stop || ft_x_window_valid;
  assign raw_push  = ing_ft_sample_valid && coarse_run && !raw_flush;
  assign raw_pop   = res_valid && coarse_run && raw_count != '0 && !raw_flush;

  // Pop the gain and flag entries and count the result one cycle late, off the loaded result strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_pop_q  <= 1'b0;
      res_late_q <= 1'b0;
    end else if (res_valid || res_late_q) begin
      raw_pop_q  <= raw_pop;
      res_late_q <= res_valid;
    end
  end

  mgo_finetime_chain u_chain (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (seq_ft_start),
      .config_due       (start_late_q),
      .lag              (cfg_ft_lag),
      .det_window       (cfg_ft_det_window),
      .settle           (cfg_ft_agc_settle),
      .search_timeout   (cfg_ft.search_timeout),
      .sp_groups        (sp_groups),
      .sp_span_log2     (cfg_ft.sp_span),
      .lts_groups       (lts_groups),
      .lts_span_log2    (lts_span_log2),
      .track            (track_q),
      .raw_push         (raw_push),
      .raw_pop          (raw_pop_q),
      .raw_flush        (raw_flush),
      .raw_count        (raw_count),
      .gain_busy        (ing_ft_gain_busy),
      .flags_valid      (det_ft_flags_valid),
      .flags            (det_ft_flags),
      .res_valid        (res_late_q),
      .confirm          (ft_seq_confirm),
      .sp_tested_q      (sp_tested_q),
      .lts_tested_q     (lts_tested_q),
      .hidden_q         (hidden_q),
      .mask_hold_q      (mask_hold_q),
      .flags_known_q    (flags_known_q),
      .flags_periodic_q (flags_periodic_q),
      .flags_aperiodic_q(flags_aperiodic_q),
      .chain_open_q     (chain_open_q),
      .chain_age_q      (chain_age_q),
      .periodic_near_q  (periodic_near_q),
      .flag_write       (flag_write),
      .flag_count_q     (flag_count_q)
  );

  // Read by the checker
  logic unused_result_bits;
  assign unused_result_bits = ^{
      sp_valid,
      sp_power,
      sp_strong,
      lts_valid,
      lts_strong,
      raw_count,
      sp_limit,
      sp_level,
      lts_above,
      chain_age_q,
      flag_write,
      flag_count_q,
      span_sp_above,
      span_sp_level,
      span_lts_above
  };

endmodule
