// Fine timing checker

module mgo_finetime_chk
  import mgo_pkg::*;
(
    input logic                                              clk,
    // The reset clears the checker flops and disables the properties, so it is used both ways.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                              derot_ft_sample_valid,
    input logic                                              ing_ft_sample_valid,
    input logic                                              seq_ft_start,
    input logic                                              seq_ft_stop,
    input logic                                              seq_ft_candidate,
    input logic                                              ft_seq_candidate_confirm,
    input logic                                              ft_seq_candidate_fail,
    input logic                                              ft_x_sp_peak,
    input logic                                              ft_seq_confirm,
    input logic                                              ft_seq_abort,
    input cause_e                                            ft_seq_abort_cause,
    input logic                                              ft_x_coarse_valid,
    input logic                                              ft_x_window_valid,
    input logic                                              ft_fft_delay_req,
    input logic                                              ft_x_fine_valid,
    input fft_size_e                                         cfg_ft_size,
    input logic                                              res_valid,
    input logic                                              res_raw_valid,
    input logic                                              coarse_run,
    input logic          [             3:0]                  raw_count,
    input logic                                              raw_have,
    input logic                                              slot_run,
    input logic          [             2:0]                  slot,
    input logic                                              line_shift,
    input logic                                              line_now,
    input logic                                              ft_x_half_scale,
    input logic                                              a_cand,
    input logic                                              b_cand,
    input logic                                              angle_start,
    input logic                                              angle_busy,
    input logic          [             3:0]                  coarse_stages,
    input logic          [             7:0]                  fine_stages,
    input logic          [             5:0]                  corr_stages,
    input logic                                              span_rebase,
    input logic          [FtPowerWidth+2:0]                  span_sp_sum,
    input logic          [FtPowerWidth+2:0]                  span_sp_leave,
    input logic          [ FtSpanWidth-1:0]                  span_lts_sum,
    input logic          [ FtSpanWidth-1:0]                  span_lts_leave,
    input logic                                              track,
    input logic          [             6:0]                  span_fill,
    input logic          [             1:0]                  span_sp_log2,
    input logic          [             2:0]                  span_lts_log2,
    input logic          [             7:0][FtCodeWidth-1:0] span_sp_hist,
    input logic          [            63:0][FtCodeWidth-1:0] span_lts_hist,
    input logic                                              release_now,
    input sample_index_t                                     release_index,
    input sample_index_t                                     release_start,
    input logic                                              coarse_move,
    input logic                                              coarse_fresh,
    input logic                                              coarse_sum_have,
    input logic          [             4:0]                  coarse_line_valid,
    input logic          [             2:0]                  coarse_line_len,
    input logic                                              coarse_test_open,
    input logic                                              coarse_total_clear,
    input logic          [            15:0]                  search_timeout,
    input logic          [             7:0]                  lag,
    input logic signed   [            17:0]                  tap_skew,
    input logic          [      Log2NMax:0]                  size_latched,
    input logic                                              chain_open,
    input logic                                              aperiodic_seen,
    input logic          [             6:0]                  aperiodic_run,
    input logic                                              flags_aperiodic,
    input logic                                              flags_periodic,
    input logic                                              periodic_near,
    input logic          [             7:0]                  near_since,
    input logic          [             8:0]                  clear_since,
    input logic          [             7:0]                  near_len,
    input logic          [             8:0]                  clear_len,
    input logic                                              hidden,
    input logic          [            15:0]                  line_count,
    input logic          [            15:0]                  cand_count,
    input logic                                              cand_search,
    input logic                                              cand_valid,
    input logic                                              cand_above,
    input logic                                              sp_single,
    input logic                                              sp_tested,
    input logic                                              front_confirm,
    input logic          [            15:0]                  confirm_limit,
    input logic                                              lts_new_best,
    input logic                                              best_kept,
    input sample_index_t                                     best_index,
    input sample_index_t                                     window_start,
    input logic                                              raw_pop,
    input logic          [             3:0]                  flag_count,
    input logic          [             3:0]                  gain_count
);

  localparam int SampleSlot = 8;
  localparam int RawDepth = 8;
  localparam int MaxInFlight = 3;
  localparam int LagMax = 128;

  // Every property reads only this cycle and the flops below, which the reset clears. A property
  // that spans cycles would keep an attempt from before a reset alive on the gated clock.
  logic          [       3:0] gap_q;
  logic          [       3:0] raw_gap_q;
  logic                       confirmed_q;
  logic                       window_seen_q;
  logic                       fine_seen_q;
  logic                       cand_active_q;
  logic          [Log2NMax:0] requests_q;
  logic          [       3:0] in_flight_q;
  logic          [       1:0] peaks_q;
  logic                       pulse_q;
  logic                       coarse_valid_q;
  logic                       sp_peak_q;
  logic                       cand_answer_q;
  logic          [Log2NMax:0] size_n;

  // Results since the confirmation and since the last hidden one, and the counts of the last result
  logic          [      16:0] since_confirm_q;
  logic          [      16:0] since_hidden_q;
  logic                       hidden_result_q;
  logic          [      15:0] line_count_q;
  logic          [      15:0] cand_count_q;
  logic                       chain_open_q;
  logic                       flags_aperiodic_q;
  sample_index_t              best_index_q;
  sample_index_t              window_start_q;
  logic          [      17:0] search_bound;
  logic          [       7:0] periodic_age_q;
  logic          [       8:0] aperiodic_age_q;
  logic                       no_result_q;
  logic signed   [      18:0] lts_range;

  assign size_n = (Log2NMax + 1)'(128) << cfg_ft_size;

  // Track the packet since the last start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q          <= 4'(SampleSlot);
      raw_gap_q      <= 4'(SampleSlot);
      confirmed_q    <= 1'b0;
      window_seen_q  <= 1'b0;
      fine_seen_q    <= 1'b0;
      cand_active_q  <= 1'b0;
      requests_q     <= '0;
      in_flight_q    <= '0;
      peaks_q        <= '0;
      pulse_q        <= 1'b0;
      coarse_valid_q <= 1'b0;
      sp_peak_q      <= 1'b0;
      cand_answer_q  <= 1'b0;
    end else begin
      pulse_q        <= ft_seq_confirm || ft_x_window_valid || ft_x_fine_valid || ft_seq_abort;
      coarse_valid_q <= ft_x_coarse_valid;
      sp_peak_q      <= ft_x_sp_peak;
      cand_answer_q  <= ft_seq_candidate_confirm || ft_seq_candidate_fail;
      if (seq_ft_start) begin
        gap_q         <= 4'(SampleSlot);
        raw_gap_q     <= 4'(SampleSlot);
        confirmed_q   <= 1'b0;
        window_seen_q <= 1'b0;
        fine_seen_q   <= 1'b0;
        requests_q    <= '0;
        in_flight_q   <= '0;
        peaks_q       <= '0;
      end else begin
        if (derot_ft_sample_valid) begin
          gap_q <= '0;
        end else if (gap_q != 4'(SampleSlot)) begin
          gap_q <= gap_q + 4'd1;
        end
        if (ing_ft_sample_valid) begin
          raw_gap_q <= '0;
        end else if (raw_gap_q != 4'(SampleSlot)) begin
          raw_gap_q <= raw_gap_q + 4'd1;
        end
        if (ft_seq_confirm) confirmed_q <= 1'b1;
        if (ft_x_window_valid) window_seen_q <= 1'b1;
        if (ft_x_fine_valid) fine_seen_q <= 1'b1;
        if (ft_fft_delay_req) requests_q <= requests_q + 1'b1;
        if (ft_x_sp_peak && peaks_q != 2'd3) peaks_q <= peaks_q + 1'b1;
        in_flight_q <= in_flight_q + 4'(derot_ft_sample_valid) - 4'(res_valid);
      end
      if (seq_ft_candidate) begin
        cand_active_q <= 1'b1;
      end else if (ft_seq_candidate_confirm || ft_seq_candidate_fail || seq_ft_start || seq_ft_stop) begin
        cand_active_q <= 1'b0;
      end
    end
  end

  // The derotator rounds a sample in the cycle before its strobe here, so the scale of every line sample
  // must have been in place one cycle before it arrives
  logic half_scale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_scale_q <= 1'b0;
    end else begin
      half_scale_q <= ft_x_half_scale;
    end
  end

  a_result_copy :
  assert property (@(posedge clk) disable iff (!rst_n) res_raw_valid == res_valid)
  else $error("mgo_finetime_chk: copy of the result strobe differs");

  a_line_scale :
  assert property (@(posedge clk) disable iff (!rst_n)
      derot_ft_sample_valid && line_now |-> ft_x_half_scale == half_scale_q)
  else $error("mgo_finetime_chk: scale changed as a line sample arrived");
  // Results since the confirmation and since the last hidden result, counted here on their own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_confirm_q <= '0;
      since_hidden_q  <= '1;
      hidden_result_q <= 1'b0;
      chain_open_q <= 1'b0;
      flags_aperiodic_q <= 1'b0;
      line_count_q    <= '0;
      cand_count_q    <= '0;
      best_index_q    <= '0;
      window_start_q  <= '0;
    end else begin
      hidden_result_q <= res_valid && hidden;
      chain_open_q <= chain_open;
      flags_aperiodic_q <= flags_aperiodic;
      line_count_q    <= line_count;
      cand_count_q    <= cand_count;
      best_index_q    <= best_index;
      window_start_q  <= window_start;
      if (seq_ft_start) begin
        since_confirm_q <= '0;
        since_hidden_q  <= '1;
      end else begin
        if (ft_seq_confirm) begin
          since_confirm_q <= '0;
        end else if (res_valid && since_confirm_q != '1) begin
          since_confirm_q <= since_confirm_q + 1'b1;
        end
        if (res_valid && hidden) begin
          since_hidden_q <= '0;
        end else if (res_valid && since_hidden_q != '1) begin
          since_hidden_q <= since_hidden_q + 1'b1;
        end
      end
    end
  end

  // Results since the newest known periodic and aperiodic flags, own flags included, saturating at
  // the largest L and 2L
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      periodic_age_q  <= 8'(LagMax);
      aperiodic_age_q <= 9'(2 * LagMax);
      no_result_q     <= 1'b1;
    end else if (seq_ft_start) begin
      periodic_age_q  <= 8'(LagMax);
      aperiodic_age_q <= 9'(2 * LagMax);
      no_result_q     <= 1'b1;
    end else if (res_valid) begin
      periodic_age_q <= flags_periodic ? '0 :
          (periodic_age_q == 8'(LagMax)) ? periodic_age_q : periodic_age_q + 1'b1;
      aperiodic_age_q <= flags_aperiodic ? '0 :
          (aperiodic_age_q == 9'(2 * LagMax)) ? aperiodic_age_q : aperiodic_age_q + 1'b1;
      no_result_q <= 1'b0;
    end
  end

  // NO_LTS comes SEARCH_TIMEOUT - 1 + min(SEARCH_TIMEOUT, L + N - 8 + M_lts - M_sp) results after the
  // confirmation at the latest, or 2L + 2 after the last hidden result
  assign lts_range = 19'(lag) + 19'(size_latched) - 19'sd8 - 19'(tap_skew);
  assign search_bound = 18'(search_timeout) - 18'd1 +
      ((19'(search_timeout) < lts_range) ? 18'(search_timeout) : 18'(lts_range));

  // Stage selects of the shared multipliers
  a_coarse_stages_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(coarse_stages))
  else $error("mgo_finetime_chk: coarse product stages %b not one-hot", coarse_stages);

  a_fine_stages_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fine_stages))
  else $error("mgo_finetime_chk: fine product stages %b not one-hot", fine_stages);

  a_corr_stages_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(corr_stages))
  else $error("mgo_finetime_chk: correlator operand stages %b not one-hot", corr_stages);

  // Input rates and correlator slots
  a_input_rate :
  assert property (@(posedge clk) disable iff (!rst_n) derot_ft_sample_valid |-> gap_q >= 4'(SampleSlot - 1))
  else $error("mgo_finetime_chk: derotated strobes %0d cycles apart", gap_q + 1);

  a_raw_rate :
  assert property (@(posedge clk) disable iff (!rst_n) ing_ft_sample_valid |-> raw_gap_q >= 4'(SampleSlot - 1))
  else $error("mgo_finetime_chk: raw strobes %0d cycles apart", raw_gap_q + 1);

  // The candidate control fetches its partner bit between results, and the miter of the mutant
  // table assumes this spacing
  a_result_rate :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |=> !res_valid [* SampleSlot - 1])
  else $error("mgo_finetime_chk: correlation results closer than %0d cycles", SampleSlot);

  a_slot_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) line_shift |-> !slot_run || slot == 3'd7)
  else $error("mgo_finetime_chk: new line sample while the slots of the previous one run");

  a_one_candidate_array :
  assert property (@(posedge clk) disable iff (!rst_n) !(a_cand && b_cand))
  else $error("mgo_finetime_chk: both arrays assigned to the candidate");

  // One result per sample
  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_flight_q <= 4'(MaxInFlight) && !(res_valid && in_flight_q == '0 && !derot_ft_sample_valid))
  else $error("mgo_finetime_chk: %0d samples without a result", in_flight_q);

  // Raw samples wait for their results
  a_raw_ready :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && coarse_run && !seq_ft_start |-> raw_have)
  else $error("mgo_finetime_chk: result with no raw sample queued");

  a_raw_room :
  assert property (@(posedge clk) disable iff (!rst_n) raw_count < 4'(RawDepth))
  else $error("mgo_finetime_chk: raw queue full");

  // Pulses
  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    pulse_q |-> !(ft_seq_confirm || ft_x_window_valid || ft_x_fine_valid || ft_seq_abort))
  else $error("mgo_finetime_chk: result pulse longer than one cycle");

  a_coarse_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid_q |-> !ft_x_coarse_valid)
  else $error("mgo_finetime_chk: coarse refresh wider than one cycle");

  a_peak_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sp_peak_q |-> !ft_x_sp_peak)
  else $error("mgo_finetime_chk: short-preamble peak wider than one cycle");

  a_cand_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_answer_q |-> !(ft_seq_candidate_confirm || ft_seq_candidate_fail))
  else $error("mgo_finetime_chk: candidate answer wider than one cycle");

  // Order of results within a packet
  a_confirm_once :
  assert property (@(posedge clk) disable iff (!rst_n) ft_seq_confirm |-> !confirmed_q && ft_x_sp_peak)
  else $error("mgo_finetime_chk: second confirm, or confirm without a peak");

  a_peak_before_window :
  assert property (@(posedge clk) disable iff (!rst_n) ft_x_sp_peak |-> !window_seen_q)
  else $error("mgo_finetime_chk: short-preamble peak after the window");

  a_window_once :
  assert property (@(posedge clk) disable iff (!rst_n) ft_x_window_valid |-> confirmed_q && !window_seen_q)
  else $error("mgo_finetime_chk: window without a confirm, or twice");

  a_fine_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) ft_x_fine_valid |-> window_seen_q && !fine_seen_q)
  else $error("mgo_finetime_chk: fine result without a window, or twice");

  a_request_count :
  assert property (@(posedge clk) disable iff (!rst_n) ft_fft_delay_req |-> window_seen_q && requests_q < size_n)
  else $error("mgo_finetime_chk: delay read %0d beyond N", requests_q);

  a_fine_requests :
  assert property (@(posedge clk) disable iff (!rst_n) ft_x_fine_valid |-> requests_q == size_n)
  else $error("mgo_finetime_chk: fine result after %0d delay reads", requests_q);

  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_abort |-> (ft_seq_abort_cause == CauseNotConfirmed && !confirmed_q) ||
      (ft_seq_abort_cause == CauseNoLts && confirmed_q && !window_seen_q))
  else $error("mgo_finetime_chk: abort cause %0d in the wrong phase", ft_seq_abort_cause);

  // Coarse refresh from the second peak on, before the window, one angle at a time
  a_coarse_after_peaks :
  assert property (@(posedge clk) disable iff (!rst_n) ft_x_coarse_valid |-> peaks_q >= 2'd2 && !window_seen_q)
  else $error("mgo_finetime_chk: coarse refresh after %0d peaks", peaks_q);

  // Segment line: waiting segments enter at place Q - 1 and move towards the head without gaps, and
  // the sum holds a segment only once the line is full
  a_coarse_line_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    coarse_line_valid == '0 ||
      coarse_line_valid + (coarse_line_valid & -coarse_line_valid) == (5'd1 << coarse_line_len))
  else
    $error("mgo_finetime_chk: segment line %b with %0d places", coarse_line_valid, coarse_line_len);

  a_coarse_sum_full_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    coarse_sum_have |-> coarse_line_valid == (5'd1 << coarse_line_len) - 5'd1 && !coarse_fresh)
  else $error("mgo_finetime_chk: coarse sum used with the line at %b", coarse_line_valid);

  // A refresh holds a segment, and no segment moves while the test of the head is open
  a_coarse_refresh_sum :
  assert property (@(posedge clk) disable iff (!rst_n) ft_x_coarse_valid |-> coarse_sum_have)
  else $error("mgo_finetime_chk: coarse refresh with an empty sum");

  a_coarse_move_after_test :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_move |-> !coarse_test_open)
  else $error("mgo_finetime_chk: coarse segment moved while a restart test was open");

  a_coarse_restart_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    coarse_total_clear |=> !coarse_sum_have && coarse_line_valid == '0 && coarse_fresh)
  else $error("mgo_finetime_chk: coarse restart left a segment");

  // Each span sum equals the values of the codes in its history since the start
  function automatic logic [FtPowerWidth-1:0] code_value(logic [FtCodeWidth-1:0] code);
    if (code < FtCodeWidth'(1024)) begin
      return FtPowerWidth'(code);
    end
    return FtPowerWidth'({1'b1, code[9:0]}) << (code[FtCodeWidth-1:10] - 1'b1);
  endfunction

  logic [FtPowerWidth+2:0] span_sp_expected;
  logic [ FtSpanWidth-1:0] span_lts_expected;

  always_comb begin
    span_sp_expected  = '0;
    span_lts_expected = '0;
    for (int entry = 0; entry < 8; entry++) begin
      if (entry < (1 << span_sp_log2) && 7'(entry) < span_fill) begin
        span_sp_expected = span_sp_expected + (FtPowerWidth + 3)'(code_value(span_sp_hist[entry]));
      end
    end
    for (int entry = 0; entry < 64; entry++) begin
      if (entry < (1 << span_lts_log2) && 7'(entry) < span_fill) begin
        span_lts_expected = span_lts_expected + FtSpanWidth'(code_value(span_lts_hist[entry]));
      end
    end
  end

  a_span_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_rebase |-> span_sp_sum == span_sp_expected && span_lts_sum == span_lts_expected)
  else
    $error(
        "mgo_finetime_chk: span sums %0d and %0d, history gives %0d and %0d",
        span_sp_sum,
        span_lts_sum,
        span_sp_expected,
        span_lts_expected
    );

  // A span sum always holds the value that leaves it
  a_span_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_rebase |-> span_sp_leave <= span_sp_sum && span_lts_leave <= span_lts_sum)
  else $error("mgo_finetime_chk: span sum below the result that leaves it");

  // With tracking the window is released before its deadline
  a_track_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_now && track |-> 32'(sample_index_t'(release_index - release_start)) < 32'(size_n) - 1)
  else
    $error(
        "mgo_finetime_chk: window released %0d samples after its start",
        sample_index_t'(release_index - release_start)
    );

  // Tracked chain: no peak once the chain has closed or SEARCH_TIMEOUT results after the confirmation
  a_chain_peak_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_x_sp_peak && track && !ft_seq_confirm |-> chain_open_q && since_confirm_q < 17'(search_timeout))
  else
    $error(
        "mgo_finetime_chk: peak %0d results after the confirmation with the chain closed",
        since_confirm_q
    );

  // Tracked chain: no later peak on a result whose known flags are aperiodic
  a_chain_peak_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_x_sp_peak && track && !ft_seq_confirm |-> !flags_aperiodic_q)
  else $error("mgo_finetime_chk: later peak on a result flagged aperiodic");

  // Tracked chain: a later peak has a periodic result among its last L or no aperiodic one among its
  // last 2L
  a_chain_peak_near :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_x_sp_peak && track && !ft_seq_confirm |->
      {1'b0, periodic_age_q} < {1'b0, lag} || aperiodic_age_q >= {lag, 1'b0})
  else
    $error(
        "mgo_finetime_chk: later peak %0d results after a periodic and %0d after an aperiodic flag",
        periodic_age_q,
        aperiodic_age_q
    );

  // Flag counters of the chain stay within their limits and are full at the first result
  a_chain_near_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    near_since <= near_len && clear_since <= clear_len)
  else $error("mgo_finetime_chk: flag counter beyond its limit");

  a_chain_near_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && no_result_q |-> near_since == near_len && clear_since == clear_len)
  else $error("mgo_finetime_chk: flag counters not full at the first result");

  // The registered gate matches the counters and the result's own flags when a result of the open
  // chain arrives. After the window the queues are flushed and results no longer meet their entries.
  a_chain_near_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && track && chain_open && !window_seen_q |->
      periodic_near == (flags_periodic || {1'b0, near_since} + 1'b1 < {1'b0, near_len} ||
                        (!flags_aperiodic && {1'b0, clear_since} + 1'b1 >= {1'b0, clear_len})))
  else $error("mgo_finetime_chk: chain gate stale at a result");

  a_chain_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
    track && confirmed_q && !window_seen_q && since_confirm_q > 17'(search_timeout) |-> !chain_open)
  else $error("mgo_finetime_chk: chain open %0d results after the confirmation", since_confirm_q);

  // Own copy of the aperiodic mark: set by a result with known aperiodic flags, cleared by the start
  // and by every peak, the confirmation included. The value a result's decisions use is taken at
  // the result, together with whether an LTS result is held.
  logic seen_q;
  logic seen_used_q;
  logic held_q;
  logic held_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q      <= 1'b0;
      seen_used_q <= 1'b0;
      held_q      <= 1'b0;
      held_used_q <= 1'b0;
    end else begin
      if (res_valid) begin
        seen_used_q <= seen_q;
        held_used_q <= held_q;
      end
      if (seq_ft_start || ft_x_sp_peak) begin
        seen_q <= 1'b0;
      end else if (res_valid && flags_aperiodic) begin
        seen_q <= 1'b1;
      end
      if (seq_ft_start || ft_x_sp_peak) begin
        held_q <= 1'b0;
      end else if (lts_new_best) begin
        held_q <= 1'b1;
      end
    end
  end

  // Tracked search: known periodic flags refuse a new best LTS result until a known aperiodic result
  // has followed the last peak. The decision is applied one cycle after its result, whose flags are
  // still in place.
  a_seen_lts_periodic :
  assert property (@(posedge clk) disable iff (!rst_n) lts_new_best && track |-> !flags_periodic || seen_used_q)
  else $error("mgo_finetime_chk: new best LTS result on periodic flags before an aperiodic result");

  // Tracked search: no later peak while an LTS result is held after a known aperiodic result
  a_seen_peak_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_x_sp_peak && track && !ft_seq_confirm |-> !(held_used_q && seen_used_q))
  else $error("mgo_finetime_chk: later peak with an LTS result held after an aperiodic result");

  // The block's mark matches the copy at every result
  a_seen_copy :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> aperiodic_seen == seen_q)
  else $error("mgo_finetime_chk: aperiodic mark %b, expected %b", aperiodic_seen, seen_q);

  // The chain's aperiodic run starts after the confirmation
  a_seen_run_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && confirmed_q && !window_seen_q && since_confirm_q == '0 |-> aperiodic_run == '0)
  else
    $error(
        "mgo_finetime_chk: aperiodic run %0d at the first result after the confirmation",
        aperiodic_run
    );

  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_seen_lts_periodic : assert (!(lts_new_best && track) || !flags_periodic || seen_used_q);
      f_seen_peak_held :
      assert (!(ft_x_sp_peak && track && !ft_seq_confirm) || !(held_used_q && seen_used_q));
      f_seen_copy : assert (!res_valid || aperiodic_seen == seen_q);
      f_seen_run_start :
      assert (!(res_valid && confirmed_q && !window_seen_q && since_confirm_q == '0) || aperiodic_run == '0);
    end
  end

  // NO_LTS waits for the close and for 2L + 2 results after a hidden one, and keeps its bound
  a_no_lts_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_abort && ft_seq_abort_cause == CauseNoLts |->
      since_hidden_q >= 17'({lag, 1'b0}) + 17'd2 && !(track && chain_open))
  else
    $error(
        "mgo_finetime_chk: NO_LTS %0d results after a hidden result or with the chain open",
        since_hidden_q
    );

  a_no_lts_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_abort && ft_seq_abort_cause == CauseNoLts && track |->
      since_confirm_q <= 17'(search_bound) || since_hidden_q == 17'({lag, 1'b0}) + 17'd2)
  else
    $error(
        "mgo_finetime_chk: NO_LTS %0d results after the confirmation, bound %0d",
        since_confirm_q,
        search_bound
    );

  // Hidden results advance neither the confirmation count nor the candidate count
  a_hidden_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    hidden_result_q && !seq_ft_start && !seq_ft_candidate |->
      line_count == line_count_q && cand_count == cand_count_q)
  else $error("mgo_finetime_chk: a hidden result advanced a count");

  // Nothing replaces the kept LTS result once the window is released
  a_kept_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_seen_q && !seq_ft_start |->
      !lts_new_best && best_index == best_index_q && window_start == window_start_q)
  else $error("mgo_finetime_chk: kept LTS result or window start changed after the release");

  // The gain and flag queues follow the raw queue, and the flags of a sample arrive before its result
  a_gain_queue :
  assert property (@(posedge clk) disable iff (!rst_n) gain_count == raw_count + 4'(raw_pop) && flag_count <= gain_count)
  else
    $error(
        "mgo_finetime_chk: gain queue %0d, flag queue %0d, raw queue %0d",
        gain_count,
        flag_count,
        raw_count
    );

  a_flags_ready :
  assert property (@(posedge clk) disable iff (!rst_n) raw_pop |-> flag_count != '0)
  else $error("mgo_finetime_chk: result popped before the flags of its sample");

  a_angle_free :
  assert property (@(posedge clk) disable iff (!rst_n) angle_start |-> !angle_busy)
  else $error("mgo_finetime_chk: angle started while busy");

  // Largest code of the newest LTS span in the history, and the same for the span now kept
  logic [FtCodeWidth-1:0] span_lts_top;
  logic [FtCodeWidth-1:0] best_top_q;
  logic                   best_fresh_q;
  logic                   best_swap_q;

  always_comb begin
    span_lts_top = '0;
    for (int entry = 0; entry < 64; entry++) begin
      if (entry < (1 << span_lts_log2) && span_lts_hist[entry] > span_lts_top) begin
        span_lts_top = span_lts_hist[entry];
      end
    end
  end

  // Mark a new best one cycle on, once the history holds its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_fresh_q <= 1'b0;
      best_swap_q  <= 1'b0;
      best_top_q   <= '0;
    end else begin
      best_fresh_q <= lts_new_best;
      best_swap_q  <= lts_new_best && best_kept && span_lts_log2 != '0;
      if (best_fresh_q) begin
        best_top_q <= span_lts_top;
      end
    end
  end

  // A kept span gives way only to a span with a larger single result
  a_span_replace_stronger :
  assert property (@(posedge clk) disable iff (!rst_n) best_swap_q |-> span_lts_top > best_top_q)
  else
    $error(
        "mgo_finetime_chk: kept span with largest code %0d replaced by a span with %0d",
        best_top_q,
        span_lts_top
    );

  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_span_replace_stronger : assert (!best_swap_q || span_lts_top > best_top_q);
    end
  end

  // Candidate history kept here on its own: hits by slot, results since the pulse, results that are
  // not hidden, and results since the last untested one
  logic [LagMax-1:0] cand_hits_q;
  logic [       6:0] cand_slot_q;
  logic [      16:0] cand_results_q;
  logic [      16:0] cand_counted_q;
  logic [      16:0] cand_settled_q;
  logic              cand_confirm_q;
  logic              cand_fail_q;
  logic              cand_result;
  logic              cand_hit;
  logic              cand_pair;
  logic              cand_due;

  assign cand_result = cand_active_q && res_valid && !seq_ft_candidate && !seq_ft_start && !seq_ft_stop;
  assign cand_hit = cand_search && cand_valid && cand_above && !(front_confirm && sp_single);
  assign cand_pair = cand_hit && cand_hits_q[cand_slot_q];
  assign cand_due = !cand_pair && cand_counted_q + 17'(!hidden) >= 17'(confirm_limit) && sp_tested &&
      cand_settled_q >= 17'({lag, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_hits_q    <= '0;
      cand_slot_q    <= '0;
      cand_results_q <= '0;
      cand_counted_q <= '0;
      cand_settled_q <= '1;
      cand_confirm_q <= 1'b0;
      cand_fail_q    <= 1'b0;
    end else begin
      cand_confirm_q <= cand_result && cand_pair;
      cand_fail_q    <= cand_result && cand_due;
      if (seq_ft_candidate) begin
        cand_hits_q    <= '0;
        cand_slot_q    <= '0;
        cand_results_q <= '0;
        cand_counted_q <= '0;
        cand_settled_q <= '1;
      end else if (res_valid && cand_active_q) begin
        cand_hits_q[cand_slot_q] <= cand_hit;
        cand_slot_q <= (8'(cand_slot_q) == lag - 8'd1) ? '0 : cand_slot_q + 7'd1;
        cand_results_q <= cand_results_q + 17'd1;
        cand_counted_q <= cand_counted_q + 17'(!hidden);
        cand_settled_q <= !sp_tested ? '0 : (cand_settled_q == '1) ? cand_settled_q : cand_settled_q + 17'd1;
      end
    end
  end

  // A confirmation follows a hit whose result L results earlier was a hit, never before L + 1 results
  a_candidate_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_candidate_confirm || cand_confirm_q |->
      ft_seq_candidate_confirm && cand_confirm_q && cand_results_q >= 17'(lag) + 17'd1)
  else
    $error(
        "mgo_finetime_chk: candidate confirmation %b, expected %b after %0d results",
        ft_seq_candidate_confirm,
        cand_confirm_q,
        cand_results_q
    );

  // A fail follows CONFIRM_PERIODS x L results that are not hidden and 2L + 1 after an untested one
  a_candidate_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_candidate_fail || cand_fail_q |-> ft_seq_candidate_fail && cand_fail_q)
  else
    $error(
        "mgo_finetime_chk: candidate fail %b, expected %b after %0d counted results, %0d since an untested one",
        ft_seq_candidate_fail,
        cand_fail_q,
        cand_counted_q,
        cand_settled_q
    );

  // Candidate answers
  a_candidate_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_candidate_confirm || ft_seq_candidate_fail |->
      cand_active_q && !(ft_seq_candidate_confirm && ft_seq_candidate_fail))
  else $error("mgo_finetime_chk: candidate answer without a candidate");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ft_seq_confirm,
        ft_seq_abort,
        ft_x_window_valid,
        ft_x_fine_valid,
        ft_x_coarse_valid,
        ft_fft_delay_req,
        ft_x_sp_peak,
        ft_seq_candidate_confirm,
        ft_seq_candidate_fail
      }
  ))
  else $error("mgo_finetime_chk: control output unknown");

endmodule
