// Fine timing testbench

module tb_finetime;
  import mgo_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real TurnScale = 4294967296.0;
  localparam int MaxSamples = 12000;
  localparam int MaxPeriod = 128;
  localparam int WatchdogCycles = 4_000_000;
  localparam int DerotLatency = 25;
  localparam int ResultLatency = 20;
  localparam int PeakHold = 16;
  localparam int ScaleSamples = 16;
  localparam int RefreshSamples = 11;
  localparam int MaxPaths = 257;
  localparam int CopyPeak = 191;
  localparam int FrontConfirm = 79;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL finetime: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Unit ports
  ft_cfg_t                        cfg_ft;
  fft_size_e                      cfg_ft_size;
  logic          [           7:0] cfg_ft_lag;
  logic          [           7:0] cfg_ft_det_window;
  logic          [          11:0] cfg_ft_agc_settle;
  tap_t          [   NumTaps-1:0] cfg_ft_sp_taps;
  tap_t          [   NumTaps-1:0] cfg_ft_lts_taps;
  logic                           ing_ft_sample_valid = 1'b0;
  cplx17_t                        ing_ft_sample;
  logic                           ing_ft_saturated = 1'b0;
  logic                           ing_ft_gain_busy = 1'b0;
  logic                           det_ft_flags_valid = 1'b0;
  det_flags_t                     det_ft_flags = '0;
  logic                           derot_ft_sample_valid = 1'b0;
  dsample_t                       derot_ft_sample;
  freq_t                          derot_ft_freq = '0;
  logic                           seq_ft_start = 1'b0;
  logic                           seq_ft_stop = 1'b0;
  logic                           seq_ft_candidate = 1'b0;
  freq_t                          det_ft_coarse_freq = '0;
  logic                           ft_seq_candidate_confirm;
  logic                           ft_seq_candidate_fail;
  logic                           ft_x_sp_peak;
  logic                           ft_seq_confirm;
  logic                           ft_seq_abort;
  cause_e                         ft_seq_abort_cause;
  logic                           ft_x_coarse_valid;
  freq_t                          ft_x_coarse_freq;
  logic                           ft_x_window_valid;
  sample_index_t                  ft_x_window_start;
  logic                           ft_fft_delay_req;
  bin_t                           ft_fft_delay_addr;
  logic                           fft_ft_delay_valid;
  cplx16_t                        fft_ft_delay_data;
  logic                           ft_x_fine_valid;
  freq_t                          ft_x_fine_freq;
  logic          [NoiseWidth-1:0] ft_x_noise;
  logic                           ft_x_half_scale;

  mgo_finetime dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_ft                  (cfg_ft),
      .cfg_ft_size             (cfg_ft_size),
      .cfg_ft_lag              (cfg_ft_lag),
      .cfg_ft_det_window       (cfg_ft_det_window),
      .cfg_ft_agc_settle       (cfg_ft_agc_settle),
      .cfg_ft_sp_taps          (cfg_ft_sp_taps),
      .cfg_ft_lts_taps         (cfg_ft_lts_taps),
      .ing_ft_sample_valid     (ing_ft_sample_valid),
      .ing_ft_sample           (ing_ft_sample),
      .ing_ft_saturated        (ing_ft_saturated),
      .ing_ft_gain_busy        (ing_ft_gain_busy),
      .det_ft_flags_valid      (det_ft_flags_valid),
      .det_ft_flags            (det_ft_flags),
      .derot_ft_sample_valid   (derot_ft_sample_valid),
      .derot_ft_sample         (derot_ft_sample),
      .derot_ft_freq           (derot_ft_freq),
      .seq_ft_start            (seq_ft_start),
      .seq_ft_stop             (seq_ft_stop),
      .seq_ft_candidate        (seq_ft_candidate),
      .det_ft_coarse_freq      (det_ft_coarse_freq),
      .ft_seq_candidate_confirm(ft_seq_candidate_confirm),
      .ft_seq_candidate_fail   (ft_seq_candidate_fail),
      .ft_x_sp_peak            (ft_x_sp_peak),
      .ft_seq_confirm          (ft_seq_confirm),
      .ft_seq_abort            (ft_seq_abort),
      .ft_seq_abort_cause      (ft_seq_abort_cause),
      .ft_x_coarse_valid       (ft_x_coarse_valid),
      .ft_x_coarse_freq        (ft_x_coarse_freq),
      .ft_x_window_valid       (ft_x_window_valid),
      .ft_x_window_start       (ft_x_window_start),
      .ft_fft_delay_req        (ft_fft_delay_req),
      .ft_fft_delay_addr       (ft_fft_delay_addr),
      .fft_ft_delay_valid      (fft_ft_delay_valid),
      .fft_ft_delay_data       (fft_ft_delay_data),
      .ft_x_fine_valid         (ft_x_fine_valid),
      .ft_x_fine_freq          (ft_x_fine_freq),
      .ft_x_noise              (ft_x_noise),
      .ft_x_half_scale         (ft_x_half_scale)
  );

  // Sequences and streams
  real           sp_re           [MaxPeriod];
  real           sp_im           [MaxPeriod];
  real           lts_re          [NMax];
  real           lts_im          [NMax];
  real           cand_re         [NMax];
  real           cand_im         [NMax];
  real           tx_re           [MaxSamples];
  real           tx_im           [MaxSamples];
  cplx17_t       raw             [MaxSamples];
  bit            railed          [MaxSamples];
  cplx16_t       derotated       [MaxSamples];
  real           applied_freq    [MaxSamples];
  int            raw_cycle       [MaxSamples];
  int            derot_cycle     [MaxSamples];
  real           path_re         [MaxPaths];
  real           path_im         [MaxPaths];
  int            path_count;
  int            path_edge;
  int            stream_len;
  int            raw_sent;
  int            derot_sent;
  int            size_n;
  int            lag;
  int            sp_count;
  int            lts_count;

  // Derotator model: frequency in turns per sample, applied from the sample after a refresh
  bit            follow_refresh;
  real           derot_freq_now;
  real           derot_phase;
  bit            derot_half;
  int            refresh_count;
  int            refresh_errors;
  int            refresh_worst_latency;
  real           refresh_worst_error;
  int            refresh_last_cycle;

  // Coarse sum model: the segments between peaks with their energies, a line of Q waiting segments,
  // the packet sum and the head's coherence and restart test, fed with the observed peaks
  typedef enum {
    ExpectNone,
    ExpectRefresh,
    ExpectRestart
  } expect_e;

  typedef enum {
    VerdictAdd,
    VerdictAside,
    VerdictRestart,
    VerdictKept
  } verdict_e;

  typedef struct {
    real re;
    real im;
    real energy;
    int  count;
    bit  step;
    bit  clip;
  } segment_t;

  segment_t      model_line          [$];
  segment_t      model_sum;
  segment_t      model_head;
  segment_t      model_departed;
  bit            model_departed_valid;
  bit            model_have;
  bit            model_fresh;
  int            model_q;
  expect_e       model_expect;
  real           model_value;
  int            model_seen;
  int            model_refreshes;
  int            model_restarts;
  int            model_close_calls;
  int            model_asides;
  int            model_kept;
  int            model_restarts_after_kept;
  int            model_sp_reach;
  int            verdict_errors;

  // Observed events
  int            window_count;
  int            window_sample;
  sample_index_t window_start;
  int            confirm_count;
  int            peak_count;
  int            peak_index          [$];
  int            best_results        [$];
  int            periodic_refusals;
  int            last_peak_sample;
  int            abort_count;
  cause_e        abort_cause;
  int            abort_sample;
  int            fine_count;
  int            fine_cycle;
  freq_t         fine_freq;
  logic          [NoiseWidth-1:0] fine_noise;
  int            keep_count;
  int            cand_confirm_count;
  int            cand_fail_count;
  int            cand_sample;
  int            request_count;
  int            request_errors;
  int            scale_errors;
  int            failures = 0;

  // Capture buffer A, written circularly until the end of LTS1
  cplx16_t                          buffer_a [NMax];
  logic          [FftReadLatency:1] read_valid_q;
  bin_t          [FftReadLatency:1] read_addr_q;

  always @(posedge clk) begin
    read_valid_q <= {read_valid_q[FftReadLatency-1:1], ft_fft_delay_req};
    read_addr_q  <= {read_addr_q[FftReadLatency-1:1], ft_fft_delay_addr};
    if (derot_ft_sample_valid) begin
      if (window_count == 0 || int'(sample_index_t'(derot_ft_sample.index - window_start)) < size_n) begin
        buffer_a[int'(derot_ft_sample.index)%size_n] <= derot_ft_sample.value;
      end
    end
  end

  assign fft_ft_delay_valid = read_valid_q[FftReadLatency];
  assign fft_ft_delay_data  = buffer_a[read_addr_q[FftReadLatency]];

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) begin
      $display("finetime: check failed: %s", message);
      failures++;
    end
  endfunction

  // Sample whose derotated strobe came a number of cycles before now
  function automatic int sample_at(int strobe);
    for (int index = derot_sent - 1; index >= 0 && index >= derot_sent - 8; index--) begin
      if (derot_cycle[index] == strobe) return index;
    end
    return -1;
  endfunction

  function automatic real wrap(real angle);
    while (angle >= Pi) angle -= 2.0 * Pi;
    while (angle < -Pi) angle += 2.0 * Pi;
    return angle;
  endfunction

  // Products of the raw samples after one peak up to the next, in double precision, with the energy of
  // their samples, whether a gain step holds back the result of any of them, and whether any of them
  // has a sample from k - L to k that the bench clipped
  function automatic segment_t segment_between(int first, int last);
    segment_t segment;
    segment.re = 0.0;
    segment.im = 0.0;
    segment.energy = 0.0;
    segment.count = 0;
    segment.step = 1'b0;
    segment.clip = 1'b0;
    for (int k = first + 1; k <= last; k++) begin
      if (k >= lag) begin
        segment.re += real'(raw[k].re) * real'(raw[k-lag].re) + real'(raw[k].im) * real'(raw[k-lag].im);
        segment.im += real'(raw[k].im) * real'(raw[k-lag].re) - real'(raw[k].re) * real'(raw[k-lag].im);
        segment.energy += (real'(raw[k].re) ** 2 + real'(raw[k].im) ** 2 + real'(raw[k-lag].re) ** 2 +
                           real'(raw[k-lag].im) ** 2) / 2.0;
        segment.count++;
        if (!tested(k, model_sp_reach)) segment.step = 1'b1;
        for (int sample = k - lag; sample <= k; sample++) begin
          if (railed[sample]) segment.clip = 1'b1;
        end
      end
    end
    return segment;
  endfunction

  function automatic real coherence(segment_t segment);
    real kappa;
    if (segment.energy <= 0.0) return 0.0;
    kappa = $sqrt(segment.re ** 2 + segment.im ** 2) / segment.energy;
    return (kappa > 1.0) ? 1.0 : kappa;
  endfunction

  function automatic void model_clear();
    model_line.delete();
    model_sum = '{0.0, 0.0, 0.0, 0, 1'b0, 1'b0};
    model_have = 1'b0;
    model_fresh = 1'b1;
    model_departed_valid = 1'b0;
    model_expect = ExpectNone;
    model_seen = 0;
    model_refreshes = 0;
    model_restarts = 0;
    model_asides = 0;
    model_kept = 0;
    model_restarts_after_kept = 0;
    model_close_calls = 0;
  endfunction

  function automatic void model_restart();
    model_line.delete();
    model_sum = '{0.0, 0.0, 0.0, 0, 1'b0, 1'b0};
    model_have = 1'b0;
    model_fresh = 1'b1;
    model_restarts++;
  endfunction

  function automatic void model_add(segment_t segment);
    model_sum.re += segment.re;
    model_sum.im += segment.im;
    model_sum.energy += segment.energy;
    model_sum.count += segment.count;
    model_sum.step |= segment.step;
    model_sum.clip |= segment.clip;
    model_have = 1'b1;
    model_value = $atan2(model_sum.im, model_sum.re) / (2.0 * Pi * real'(lag)) * TurnScale;
  endfunction

  // Settle what the previous peak left open: a refresh that had to come
  function automatic void model_close();
    if (model_expect == ExpectRefresh && model_seen == 0) begin
      refresh_errors++;
      $display("finetime: no refresh after the peak at %0d", peak_index[peak_index.size()-1]);
    end
    model_expect = ExpectNone;
    model_seen = 0;
  endfunction

  // Decide the head against the sum in double precision. Near a boundary, within the precision that
  // the Fine timing document gives the fixed-point test (8% on the bound, 2% on the half-coherence
  // rule, and the 1/16 floor and spread table of the 5-sigma rule), either outcome is allowed and
  // the unit's verdict is taken. The agreement of two departing heads has the tolerance of the bound.
  function automatic void model_peak(int index);
    segment_t segment;
    real      kappa_s;
    real      kappa_a;
    real      kappa_d;
    real      sigma;
    real      pair_sigma;
    real      delta;
    real      between;
    real      bound;
    real      pair_bound;
    real      ratio;
    real      pair_ratio;
    real      half_ratio;
    real      spread;
    real      spread_ratio;
    bit       aside_may;
    bit       aside_must;
    bit       restart_may;
    bit       restart_must;
    bit       agree_may;
    bit       agree_must;
    bit       guarded;
    bit       clipped;
    bit       departed;
    bit       allowed   [4];
    verdict_e unit;
    verdict_e verdict;
    model_close();

    // Only the move right after a kept head finds the departed one
    departed = model_departed_valid;
    model_departed_valid = 1'b0;
    if (peak_index.size() < 2) begin
      model_fresh = 1'b0;
      return;
    end
    segment = segment_between(peak_index[peak_index.size()-2], index);
    if (model_fresh) begin
      model_fresh = 1'b0;
      return;
    end
    model_line.push_back(segment);
    if (model_line.size() <= model_q) return;
    model_head = model_line.pop_front();
    if (!model_have) begin
      model_add(model_head);
      model_expect = ExpectRefresh;
      return;
    end

    // Coherence rules: below half the sum's, or 5 standard deviations of a segment's coherence and
    // 1/16 below it
    kappa_s = coherence(model_head);
    kappa_a = coherence(model_sum);
    half_ratio = kappa_s / (kappa_a / 2.0);
    spread = 5.0 * $sqrt((1.0 - kappa_a * kappa_a) / (2.0 * real'(model_head.count)));
    if (spread < kappa_a / 16.0) spread = kappa_a / 16.0;
    spread_ratio = (kappa_a - kappa_s) / spread;
    aside_must = half_ratio < 0.95 || spread_ratio > 1.2;
    aside_may = half_ratio < 1.05 || spread_ratio > 0.8;

    // Restart test
    sigma = (kappa_s > 0.0) ? $sqrt(0.5 * ((1.0 / (kappa_s * kappa_s) - 1.0) / real'(model_head.count) +
                                           (1.0 / (kappa_a * kappa_a) - 1.0) / real'(model_sum.count))) :
        1.0e9;
    delta = wrap($atan2(model_head.im, model_head.re) - $atan2(model_sum.im, model_sum.re));
    bound = (7.0 * sigma > 2.0 * Pi / 256.0) ? 7.0 * sigma : 2.0 * Pi / 256.0;
    ratio = absolute(delta) / bound;
    restart_must = ratio > 1.1;
    restart_may = ratio > 0.9;
    guarded = model_head.step || model_sum.step;
    clipped = model_head.clip || model_sum.clip;

    // Agreement with the head kept at the previous move
    pair_ratio = 1.0e9;
    if (departed) begin
      kappa_d = coherence(model_departed);
      pair_sigma = (kappa_s > 0.0 && kappa_d > 0.0) ?
          $sqrt(0.5 * ((1.0 / (kappa_s * kappa_s) - 1.0) / real'(model_head.count) +
                       (1.0 / (kappa_d * kappa_d) - 1.0) / real'(model_departed.count))) : 1.0e9;
      between = wrap($atan2(model_head.im, model_head.re) - $atan2(model_departed.im, model_departed.re));
      pair_bound = (7.0 * pair_sigma > 2.0 * Pi / 256.0) ? 7.0 * pair_sigma : 2.0 * Pi / 256.0;
      pair_ratio = absolute(between) / pair_bound;
    end
    agree_must = departed && pair_ratio < 0.9;
    agree_may = departed && pair_ratio <= 1.1;
    if ($test$plusargs("trace")) begin
      $display("%s", $sformatf({"finetime: test at %0d, delta %0.4f rad, bound %0.4f rad, kappa %0.4f and ",
                                "%0.4f, %0d and %0d products, step %0d, clip %0d, agreement %0.3f of its ",
                                "bound"}, index, delta, bound, kappa_s, kappa_a, model_head.count,
                               model_sum.count, guarded, clipped, departed ? pair_ratio : -1.0));
    end

    // The unit's verdict, registered before this move
    if (!dut.u_freq.u_coarse.verdict_q) begin
      verdict_errors++;
      $display("finetime: no verdict for the head at the peak at %0d", index);
      unit = VerdictAdd;
    end else if (dut.u_freq.u_coarse.test_aside) begin
      unit = VerdictAside;
    end else if (dut.u_freq.u_coarse.test_restart) begin
      unit = VerdictRestart;
    end else if (dut.u_freq.u_coarse.test_kept) begin
      unit = VerdictKept;
    end else begin
      unit = VerdictAdd;
    end

    // Outcomes that one side of each boundary gives; the unit's verdict must be one of them
    // A departing head with a clip flag is kept unless it agrees with a kept head right before it
    allowed[VerdictAside] = aside_may || (restart_may && guarded);
    allowed[VerdictRestart] = restart_may && !guarded && !aside_must && (!clipped || agree_may);
    allowed[VerdictKept] = restart_may && !guarded && !aside_must && clipped && !agree_must;
    allowed[VerdictAdd] = !aside_must && !restart_must;
    if (allowed[unit]) begin
      verdict = unit;
      if (allowed[VerdictAside] + allowed[VerdictRestart] + allowed[VerdictKept] + allowed[VerdictAdd] > 1)
      begin
        $display("finetime: verdict %s at the peak at %0d within the precision of the test", unit.name(),
                 index);
      end
    end else begin
      verdict = allowed[VerdictAside] ? VerdictAside : allowed[VerdictRestart] ? VerdictRestart :
          allowed[VerdictKept] ? VerdictKept : VerdictAdd;
      verdict_errors++;
      $display("%s", $sformatf({"finetime: verdict %s at the peak at %0d, expected %s (delta %0.3f rad, ",
                                "bound %0.3f, kappa %0.3f and %0.3f, step %0d, clip %0d, agreement %0.3f ",
                                "of its bound)"}, unit.name(), index, verdict.name(), delta, bound, kappa_s,
                               kappa_a, guarded, clipped, departed ? pair_ratio : -1.0));
    end

    unique case (verdict)
      VerdictAside: begin
        $display("finetime: head set aside at the peak at %0d (kappa %0.3f and %0.3f)", index, kappa_s,
                 kappa_a);
        model_sum.step |= model_head.step;
        model_sum.clip |= model_head.clip;
        model_asides++;
      end
      VerdictRestart: begin
        $display("finetime: restart expected at the peak at %0d (delta %0.3f rad, bound %0.3f)", index,
                 delta, bound);
        if (departed) model_restarts_after_kept++;
        model_restart();
        model_expect = ExpectRestart;
      end
      VerdictKept: begin
        $display("finetime: departing head kept at the peak at %0d (delta %0.3f rad, bound %0.3f)", index,
                 delta, bound);
        model_add(model_head);
        model_departed = model_head;
        model_departed_valid = 1'b1;
        model_kept++;
        model_expect = ExpectRefresh;
      end
      default: begin
        model_add(model_head);
        model_expect = ExpectRefresh;
      end
    endcase
  endfunction

  // Check a refresh against the model of the last peak
  function automatic real model_refresh(real rtl);
    model_seen++;
    if (model_expect != ExpectRefresh || model_seen > 1) begin
      refresh_errors++;
      $display("finetime: refresh %0.0f after %0d peaks, none expected", rtl, peak_index.size());
      return 0.0;
    end
    model_refreshes++;
    return rtl - model_value;
  endfunction

  // Record unit events against the samples sent so far
  always @(posedge clk) begin
    if (rst_n) begin
      if (ft_x_window_valid) begin
        window_count++;
        window_sample = derot_sent;
        window_start  = ft_x_window_start;
        $display("finetime: window start %0d decided after %0d samples", ft_x_window_start, derot_sent);
      end
      if (ft_seq_confirm) begin
        confirm_count++;
      end
      if (ft_x_sp_peak) begin
        int index;
        peak_count++;
        index = sample_at(cycle - ResultLatency - 1);
        check(index >= 0, "peak pulse not 20 cycles after a strobe");
        peak_index.push_back(index);
        model_peak(index);
        last_peak_sample = derot_sent;
        if ($test$plusargs("trace")) $display("finetime: peak at sample %0d", index);
      end
      if (dut.lts_new_best) begin
        best_results.push_back(int'(dut.res_index));
      end
      if (dut.res_valid && dut.state_q == 3'd2 && dut.lts_hit && dut.eligible &&
          !dut.mask_hold_q && !dut.lts_eligible) begin
        periodic_refusals++;
        if ($test$plusargs("trace")) $display("finetime: LTS crossing at result %0d refused", dut.res_index);
      end
      if ($test$plusargs("trace") && dut.lts_new_best) begin
        $display("finetime: LTS best at result %0d, value %0d", dut.res_index, dut.lts_value);
      end
      if (dut.lts_keep) begin
        keep_count++;
      end
      if ($test$plusargs("trace") && dut.lts_keep) begin
        $display("finetime: LTS kept at result %0d", dut.res_index);
      end
      if ($test$plusargs("trace") && ft_seq_abort) begin
        $display("finetime: abort cause %0d at sample %0d", ft_seq_abort_cause, derot_sent);
      end
      if (ft_x_coarse_valid) begin
        real model;
        real rtl;
        real error;
        int  latency;
        refresh_count++;
        rtl = real'(ft_x_coarse_freq);
        model = rtl - model_refresh(rtl);
        error = absolute(rtl - model);
        latency = cycle - derot_cycle[peak_index[peak_index.size()-1]];
        if (latency > refresh_worst_latency) refresh_worst_latency = latency;
        if (error > refresh_worst_error) refresh_worst_error = error;
        if (error > 16384.0 / real'(lag) + 1100.0) begin
          refresh_errors++;
          $display("finetime: refresh %0d after %0d peaks off the model by %0.1f", ft_x_coarse_freq,
                   peak_index.size(), rtl - model);
        end
        if (follow_refresh) begin
          derot_freq_now = rtl / TurnScale;
          derot_ft_freq = ft_x_coarse_freq;
          refresh_last_cycle = cycle;
        end
      end
      if (ft_seq_abort) begin
        abort_count++;
        abort_cause  = ft_seq_abort_cause;
        abort_sample = derot_sent;
        $display("finetime: abort %s after %0d samples", ft_seq_abort_cause.name(), derot_sent);
      end
      if (ft_x_fine_valid) begin
        fine_count++;
        fine_cycle = cycle;
        fine_freq  = ft_x_fine_freq;
        fine_noise = ft_x_noise;
      end
      if (ft_seq_candidate_confirm) begin
        cand_confirm_count++;
        cand_sample = derot_sent;
      end
      if (ft_seq_candidate_fail) begin
        cand_fail_count++;
        cand_sample = derot_sent;
      end
      if (ft_fft_delay_req) begin
        int expected_index;
        expected_index = int'(window_start) + size_n + request_count;
        if (int'(ft_fft_delay_addr) != (int'(window_start) + request_count) % size_n ||
            int'(derot_ft_sample.index) != expected_index % (1 << SampleIndexWidth)) begin
          request_errors++;
        end
        request_count++;
      end
    end
  end

  // Round half up and saturate a derotated part to 16 bits
  function automatic logic signed [15:0] clamp_part(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) return 16'sh7fff;
    if (rounded < -32768.0) return 16'sh8000;
    return 16'(int'(rounded));
  endfunction

  // Shift s0 from E16 of the first 16 derotated samples
  function automatic int first_shift();
    longint energy;
    int     msb;
    energy = 0;
    for (int index = 0; index < ScaleSamples; index++) begin
      energy += longint'(derotated[index].re) * derotated[index].re +
          longint'(derotated[index].im) * derotated[index].im;
    end
    msb = -1;
    for (int bit_index = 0; bit_index < 40; bit_index++) begin
      if (energy[bit_index]) msb = bit_index;
    end
    return (msb >= 18) ? (msb - 18) / 2 : 0;
  endfunction

  // Check the line shift s0 - h and the scale flag, which a loud packet (s0 >= 2) raises
  task automatic check_scale();
    int expected;
    expected = first_shift() - int'(derot_half);
    if (int'(dut.u_corr.shift_q) != expected || ft_x_half_scale != derot_half) begin
      scale_errors++;
      $display("finetime: scale shift %0d and half scale %0d, expected %0d and %0d", dut.u_corr.shift_q,
               ft_x_half_scale, expected, derot_half);
    end
  endtask

  // Gaussian noise by Box-Muller
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1, 32'h7FFF_FFFE)) + 0.5) / 2147483648.0;
    u2 = real'($urandom_range(0, 32'h7FFF_FFFF)) / 2147483648.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic real qpsk();
    return ($urandom_range(0, 1) == 0) ? 0.70710678 : -0.70710678;
  endfunction

  function automatic int quantize_tap(real value);
    int tap;
    tap = int'($floor(value * 7.0 + 0.5));
    if (tap > 7) tap = 7;
    if (tap < -8) tap = -8;
    return tap;
  endfunction

  // Largest sidelobe of the head correlation near the peak
  function automatic real head_sidelobe(int n, int guard, int lags, int taps);
    real worst;
    worst = 0.0;
    for (int shift = -lags; shift <= lags; shift++) begin
      real acc_re;
      real acc_im;
      if (shift == 0) continue;
      acc_re = 0.0;
      acc_im = 0.0;
      for (int tap = 0; tap < taps; tap++) begin
        int  position;
        real x_re;
        real x_im;
        position = shift + tap;
        x_re = 0.0;
        x_im = 0.0;
        if (position >= -guard && position < 0) begin
          x_re = cand_re[position+n];
          x_im = cand_im[position+n];
        end else if (position >= 0 && position < n) begin
          x_re = cand_re[position];
          x_im = cand_im[position];
        end
        acc_re += x_re * cand_re[tap] + x_im * cand_im[tap];
        acc_im += x_im * cand_re[tap] - x_re * cand_im[tap];
      end
      if ($sqrt(acc_re * acc_re + acc_im * acc_im) / taps > worst) begin
        worst = $sqrt(acc_re * acc_re + acc_im * acc_im) / taps;
      end
    end
    return worst;
  endfunction

  // Pick preamble sequences and load the taps, right-aligned tap i = sequence sample i
  function automatic void make_sequences(int guard, int lags);
    real best;
    best = 1.0;
    for (int index = 0; index < lag; index++) begin
      sp_re[index] = qpsk();
      sp_im[index] = qpsk();
    end
    for (int index = 0; index < NumTaps; index++) begin
      cfg_ft_sp_taps[index].re = 4'(quantize_tap(sp_re[index%lag]));
      cfg_ft_sp_taps[index].im = 4'(quantize_tap(sp_im[index%lag]));
    end
    for (int attempt = 0; attempt < 40 && best >= 0.2; attempt++) begin
      real side;
      for (int index = 0; index < size_n; index++) begin
        cand_re[index] = qpsk();
        cand_im[index] = qpsk();
      end
      side = head_sidelobe(size_n, guard, lags, lts_count);
      if (side < best) begin
        best = side;
        for (int index = 0; index < size_n; index++) begin
          lts_re[index] = cand_re[index];
          lts_im[index] = cand_im[index];
        end
      end
    end
    $display("finetime: LTS head sidelobe %0.3f of the peak within %0d lags", best, lags);
    for (int index = 0; index < NumTaps; index++) begin
      cfg_ft_lts_taps[index].re = 4'(quantize_tap(lts_re[index]));
      cfg_ft_lts_taps[index].im = 4'(quantize_tap(lts_im[index]));
    end
  endfunction

  // Channel of a packet
  typedef enum {
    ChannelTwoPath,
    ChannelThreePath,
    ChannelExponential,
    ChannelLateStrong
  } channel_e;

  // Detector flags that the bench hands with each sample
  typedef enum {
    FlagsNone,
    FlagsPreamble,
    FlagsPeriodic,
    FlagsMarginal,
    FlagsMarked,
    FlagsHead,
    FlagsFront
  } flag_mode_e;

  // One packet of a case
  typedef enum {
    JobTiming,
    JobNotConfirmed,
    JobNoLts,
    JobMissedLts1,
    JobCandidate,
    JobTrainCandidate,
    JobStepCandidate
  } job_kind_e;

  typedef struct {
    job_kind_e kind;
    fft_size_e size;
    int        lag;
    int        periods;
    int        sp_taps;
    int        lts_taps;
    int        guard;
    int        depth;
    int        advance;
    real       offset;
    real       start_error;
    real       snr_db;
    real       first_gain;
    real       late_gain;
    real       amplitude;
    real       raw_limit;
    int        step_at;
    real       step_gain;
    int        false_after;
    int        sp_threshold;
    int        lts_threshold;
    bit        with_packet;
    bit        rotate;
    int        span_log2;
    int        sp_span_log2;
    bit        track;
    channel_e  channel;
    real       decay;
    int        cp;
    int        confirm;
    real       old_offset;
    int        old_cut;
    flag_mode_e flag_mode;
    int        det_window;
    int        busy_from;
    int        busy_to;
    int        settle;
    int        search_timeout;
    int        copy_at;
    real       copy_gain;
    int        late_copy_at;
    real       late_copy_gain;
    int        late_copy_paths;
    int        late_copy_phases;
    bit        expect_late_copy;
    int        second_periods;
    real       excursion;
    int        excursion_at;
    bit        expect_no_lts;
    bit        expect_kept_sum;
    int        expect_restarts;
    int        expect_kept;
    bit        expect_late_restart;
    int        mark_periodic;
    int        mark_aperiodic;
    int        mark_unknown;
    int        head_from;
    int        head_to;
    int        front_end;
    bit        false_add;
    int        data_period;
    int        data_periods;
    bit        expect_refusal;
    int        expect_copy;
    string     label;
  } job_t;

  job_t jobs[$];
  flag_mode_e job_flags;
  int   job_window;
  int   job_busy_from;
  int   job_busy_to;
  int   job_lts1;
  int   job_second_sp;
  int   job_preamble_end;
  int   job_new_start;
  int   job_mark_periodic;
  int   job_mark_aperiodic;
  int   job_mark_unknown;
  int   job_head_from;
  int   job_head_to;
  int   job_front_end;

  function automatic job_t new_job(job_kind_e kind, fft_size_e size, string label);
    job_t job;
    job.kind          = kind;
    job.size          = size;
    job.lag           = 64;
    job.periods       = 16;
    job.sp_taps       = 64;
    job.lts_taps      = 64;
    job.guard         = (128 << size) / 4;
    job.depth         = 8;
    job.advance       = 8;
    job.offset        = 0.0;
    job.start_error   = 0.0;
    job.snr_db        = 20.0;
    job.first_gain    = 0.8;
    job.late_gain     = 1.0;
    job.amplitude     = 2000.0;
    job.raw_limit     = 32767.0;
    job.step_at       = -1;
    job.step_gain     = 1.0;
    job.false_after   = -1;
    job.sp_threshold  = 16384;
    job.lts_threshold = 16384;
    job.with_packet   = 1'b1;
    job.rotate        = 1'b1;
    job.span_log2     = 0;
    job.sp_span_log2  = 0;
    job.track         = 1'b0;
    job.channel       = ChannelTwoPath;
    job.decay         = 0.0;
    job.cp            = (128 << size) / 4;
    job.confirm       = 4;
    job.old_offset    = 0.0;
    job.old_cut       = -1;
    job.flag_mode     = FlagsNone;
    job.det_window    = 32;
    job.busy_from     = -1;
    job.busy_to       = -1;
    job.settle        = 32;
    job.search_timeout = 0;
    job.copy_at       = -1;
    job.copy_gain     = 0.5;
    job.late_copy_at  = -1;
    job.late_copy_gain = 1.0;
    job.late_copy_paths = 1;
    job.late_copy_phases = 0;
    job.expect_late_copy = 1'b0;
    job.second_periods = -1;
    job.excursion     = 0.0;
    job.excursion_at  = -1;
    job.expect_no_lts = 1'b0;
    job.expect_kept_sum = 1'b0;
    job.expect_restarts = -1;
    job.expect_kept   = -1;
    job.expect_late_restart = 1'b0;
    job.mark_periodic = -1;
    job.mark_aperiodic = -1;
    job.mark_unknown  = -1;
    job.head_from     = 0;
    job.head_to       = -1;
    job.front_end     = -1;
    job.false_add     = 1'b0;
    job.data_period   = -1;
    job.data_periods  = 0;
    job.expect_refusal = 1'b0;
    job.expect_copy   = -1;
    job.label         = label;
    return job;
  endfunction

  // Positions a window can start before the kept result: the edge depth, or the span less one
  function automatic int span_back(job_t job);
    return (job.span_log2 == 0) ? job.depth : (1 << job.span_log2) - 1;
  endfunction

  // Configure one job
  function automatic void configure(job_t job);
    cfg_ft_size = job.size;
    size_n = 128 << job.size;
    lag = job.lag;
    cfg_ft_lag = 8'(job.lag);
    sp_count = job.sp_taps;
    lts_count = job.lts_taps;
    cfg_ft.sp_taps = 7'(job.sp_taps);
    cfg_ft.lts_taps = 7'(job.lts_taps);
    cfg_ft.confirm_periods = 5'(job.confirm);
    cfg_ft.edge_fraction = 8'd128;
    cfg_ft.history_depth = 6'(job.depth);
    cfg_ft.timing_advance = 6'(job.advance);
    cfg_ft.search_timeout = 16'(size_n / 2 + size_n + 2 * job.lag);
    // Tracking needs a timeout of at least the short preamble
    if (job.track && job.periods * job.lag > int'(cfg_ft.search_timeout)) begin
      cfg_ft.search_timeout = 16'(job.periods * job.lag);
    end
    if (job.search_timeout > 0) begin
      cfg_ft.search_timeout = 16'(job.search_timeout);
    end
    cfg_ft_det_window = 8'(job.det_window);
    cfg_ft_agc_settle = 12'(job.settle);
    job_flags = job.flag_mode;
    job_window = job.det_window;
    job_mark_periodic = job.mark_periodic;
    job_mark_aperiodic = job.mark_aperiodic;
    job_mark_unknown = job.mark_unknown;
    job_head_from = job.head_from;
    job_head_to = job.head_to;
    job_front_end = job.front_end;
    job_busy_from = job.busy_from;
    job_busy_to = job.busy_to;
    cfg_ft.sp_threshold = 16'(job.sp_threshold);
    cfg_ft.lts_threshold = 16'(job.lts_threshold);
    cfg_ft.lts_span = 3'(job.span_log2);
    cfg_ft.sp_span = 2'(job.sp_span_log2);
    cfg_ft.track = job.track;
    model_q = (job.sp_taps + (1 << job.sp_span_log2) - 2) / job.lag + 1;
    model_sp_reach = job.sp_taps + (1 << job.sp_span_log2) - 1;
    if (job.lts_taps + PeakHold + span_back(job) + job.advance >= size_n - 16) begin
      $display("FAIL finetime: %s breaks the deadline rule", job.label);
      $fatal(1);
    end
  endfunction

  // Draw the channel of a job, one tap per sample delay, and find the first tap within half the
  // magnitude of the strongest
  function automatic void make_channel(job_t job);
    real strongest;
    real energy;
    for (int tap = 0; tap < MaxPaths; tap++) begin
      path_re[tap] = 0.0;
      path_im[tap] = 0.0;
    end
    case (job.channel)
      ChannelThreePath: begin
        path_count = job.cp * 11 / 32 + 1;
        path_re[0] = 0.6;
        path_re[job.cp*5/32] = 1.0;
        path_im[path_count-1] = 0.5;
      end
      ChannelLateStrong: begin
        path_count = job.cp * 3 / 16 + 1;
        path_re[0] = $sqrt(0.3);
        path_re[path_count-1] = 1.0;
      end
      ChannelExponential: begin
        path_count = int'($ceil(job.decay * 5.0)) + 1;
        if (path_count > job.cp + 1) path_count = job.cp + 1;
        energy = 0.0;
        for (int tap = 0; tap < path_count; tap++) begin
          path_re[tap] = gauss() * $sqrt(0.5 * $exp(-real'(tap) / job.decay));
          path_im[tap] = gauss() * $sqrt(0.5 * $exp(-real'(tap) / job.decay));
          energy += path_re[tap] * path_re[tap] + path_im[tap] * path_im[tap];
        end
        for (int tap = 0; tap < path_count; tap++) begin
          path_re[tap] = path_re[tap] * $sqrt(1.64 / energy);
          path_im[tap] = path_im[tap] * $sqrt(1.64 / energy);
        end
      end
      default: begin
        path_count = 5;
        path_re[0] = job.first_gain;
        path_re[4] = job.late_gain;
      end
    endcase
    strongest = 0.0;
    for (int tap = 0; tap < path_count; tap++) begin
      if (path_re[tap] * path_re[tap] + path_im[tap] * path_im[tap] > strongest) begin
        strongest = path_re[tap] * path_re[tap] + path_im[tap] * path_im[tap];
      end
    end
    path_edge = 0;
    for (int tap = path_count - 1; tap >= 0; tap--) begin
      if (path_re[tap] * path_re[tap] + path_im[tap] * path_im[tap] >= 0.25 * strongest) begin
        path_edge = tap;
      end
    end
  endfunction

  // Build a packet through the channel of the job
  // A negative pre starts the stream that many samples into the short preamble, as a trigger does.
  function automatic void build_stream(job_t job, int pre, bit with_sp, bit with_lts, bit lts1_missing,
                                       int total, int second_sp = -1);
    real noise_rms;
    int  at;
    for (int index = 0; index < total; index++) begin
      tx_re[index] = 0.0;
      tx_im[index] = 0.0;
    end
    at = (pre < 0) ? 0 : pre;
    job_new_start = 0;
    if (job.old_cut >= 0) begin
      for (int index = (pre < 0) ? -pre : 0; index < job.periods * lag - job.old_cut; index++) begin
        tx_re[at] = sp_re[index%lag];
        tx_im[at] = sp_im[index%lag];
        at++;
      end
      at += 6;
      job_new_start = at;
      pre = 0;
    end
    if (with_sp) begin
      for (int index = (pre < 0) ? -pre : 0; index < job.periods * lag; index++) begin
        tx_re[at] = sp_re[index%lag];
        tx_im[at] = sp_im[index%lag];

        // Turn one period by the excursion, so that its products and the next period's depart
        if (index / lag == job.excursion_at) begin
          tx_re[at] = sp_re[index%lag] * $cos(job.excursion) - sp_im[index%lag] * $sin(job.excursion);
          tx_im[at] = sp_re[index%lag] * $sin(job.excursion) + sp_im[index%lag] * $cos(job.excursion);
        end

        // Put data in place of whole periods, so that their peaks are missing
        if (job.data_period >= 0 && index / lag >= job.data_period &&
            index / lag < job.data_period + job.data_periods) begin
          tx_re[at] = qpsk();
          tx_im[at] = qpsk();
        end
        at++;
      end
    end
    job_preamble_end = at;
    if (with_lts) begin
      for (int index = 0; index < job.guard + 2 * size_n; index++) begin
        int position;
        position  = (index - job.guard + 2 * size_n) % size_n;
        tx_re[at] = lts_re[position];
        tx_im[at] = lts_im[position];
        if (lts1_missing && index < job.guard + size_n) begin
          tx_re[at] = qpsk();
          tx_im[at] = qpsk();
        end
        at++;
      end
      while (at < total) begin
        tx_re[at] = qpsk();
        tx_im[at] = qpsk();
        at++;
      end
    end
    if (job.copy_at >= 0) begin
      for (int index = 0; index < lts_count; index++) begin
        tx_re[job_preamble_end+job.copy_at+index] = job.copy_gain * lts_re[index];
        tx_im[job_preamble_end+job.copy_at+index] = job.copy_gain * lts_im[index];
      end
    end
    // Add copies of the LTS start on consecutive delays later in LTS1, each turned by a multiple of a
    // quarter turn and 16 samples longer than the taps, so that their sidelobes at those lags are the
    // LTS's own
    if (job.late_copy_at >= 0) begin
      int  sample;
      int  quarter;
      real copy_re;
      real copy_im;
      for (int path = 0; path < job.late_copy_paths; path++) begin
        quarter = (job.late_copy_phases >> (2 * path)) & 3;
        for (int index = 0; index < lts_count + 16; index++) begin
          sample  = job_preamble_end + job.guard + job.late_copy_at + path + index;
          copy_re = (quarter == 0) ? lts_re[index] : (quarter == 1) ? -lts_im[index] :
              (quarter == 2) ? -lts_re[index] : lts_im[index];
          copy_im = (quarter == 0) ? lts_im[index] : (quarter == 1) ? lts_re[index] :
              (quarter == 2) ? -lts_im[index] : -lts_re[index];
          tx_re[sample] += job.late_copy_gain * copy_re;
          tx_im[sample] += job.late_copy_gain * copy_im;
        end
      end
    end
    if (job.false_after >= 0) begin
      for (int index = 0; index < lag; index++) begin
        if (job.false_add) begin
          tx_re[job_preamble_end+job.false_after+index] += sp_re[index];
          tx_im[job_preamble_end+job.false_after+index] += sp_im[index];
        end else begin
          tx_re[job_preamble_end+job.false_after+index] = sp_re[index];
          tx_im[job_preamble_end+job.false_after+index] = sp_im[index];
        end
      end
    end
    if (second_sp >= 0) begin
      int second_len;
      second_len = ((job.second_periods < 0) ? job.periods : job.second_periods) * lag;
      for (int index = 0; index < second_len && second_sp + index < total; index++) begin
        tx_re[second_sp+index] = sp_re[index%lag];
        tx_im[second_sp+index] = sp_im[index%lag];
      end
    end
    make_channel(job);
    noise_rms = $sqrt((job.first_gain * job.first_gain + job.late_gain * job.late_gain) /
                      $pow(10.0, job.snr_db / 10.0) / 2.0);
    if (job.channel != ChannelTwoPath) begin
      noise_rms = $sqrt(1.64 / $pow(10.0, job.snr_db / 10.0) / 2.0);
    end
    if (!with_sp && !with_lts) begin
      noise_rms = $sqrt(0.5);
    end
    for (int index = 0; index < total; index++) begin
      real y_re;
      real y_im;
      real rot_re;
      real rot_im;
      real gain;
      real carrier;
      y_re = job.first_gain * tx_re[index];
      y_im = job.first_gain * tx_im[index];
      if (index >= 4) begin
        y_re += job.late_gain * tx_re[index-4];
        y_im += job.late_gain * tx_im[index-4];
      end
      if (job.channel != ChannelTwoPath) begin
        y_re = 0.0;
        y_im = 0.0;
        for (int tap = 0; tap < path_count && tap <= index; tap++) begin
          y_re += path_re[tap] * tx_re[index-tap] - path_im[tap] * tx_im[index-tap];
          y_im += path_re[tap] * tx_im[index-tap] + path_im[tap] * tx_re[index-tap];
        end
      end
      carrier = (index < job_new_start) ? job.old_offset : job.offset;
      rot_re = y_re * $cos(2.0 * Pi * carrier * index) - y_im * $sin(2.0 * Pi * carrier * index);
      rot_im = y_re * $sin(2.0 * Pi * carrier * index) + y_im * $cos(2.0 * Pi * carrier * index);
      gain = (job.step_at >= 0 && index >= job.step_at) ? job.amplitude * job.step_gain : job.amplitude;
      rot_re = (rot_re + noise_rms * gauss()) * gain;
      rot_im = (rot_im + noise_rms * gauss()) * gain;
      if (rot_re > job.raw_limit) rot_re = job.raw_limit;
      if (rot_re < -job.raw_limit - 1.0) rot_re = -job.raw_limit - 1.0;
      if (rot_im > job.raw_limit) rot_im = job.raw_limit;
      if (rot_im < -job.raw_limit - 1.0) rot_im = -job.raw_limit - 1.0;
      if (rot_re < -65535.0) rot_re = -65535.0;
      if (rot_im < -65535.0) rot_im = -65535.0;
      raw[index].re = 17'(int'($floor(rot_re + 0.5)));
      raw[index].im = 17'(int'($floor(rot_im + 0.5)));

      // Flag a sample with a part at a rail of the bench's input, as the ingress flags its input
      railed[index] = real'(raw[index].re) == job.raw_limit || real'(raw[index].re) == -job.raw_limit - 1.0 ||
          real'(raw[index].im) == job.raw_limit || real'(raw[index].im) == -job.raw_limit - 1.0;
    end
    stream_len = total;
  endfunction

  // |c_lts|^2 of the window that ends at a sample, from the raw samples and the loaded taps
  function automatic real lts_power_at(int last);
    real acc_re;
    real acc_im;
    acc_re = 0.0;
    acc_im = 0.0;
    for (int tap = 0; tap < lts_count; tap++) begin
      real v_re;
      real v_im;
      real t_re;
      real t_im;
      v_re = real'(raw[last-lts_count+1+tap].re);
      v_im = real'(raw[last-lts_count+1+tap].im);
      t_re = real'(cfg_ft_lts_taps[tap].re);
      t_im = real'(cfg_ft_lts_taps[tap].im);
      acc_re += v_re * t_re + v_im * t_im;
      acc_im += v_im * t_re - v_re * t_im;
    end
    return acc_re * acc_re + acc_im * acc_im;
  endfunction

  // Largest span sum whose newest window ends from first to last, and the largest single result
  // of that span and of every span there
  function automatic void span_stats(int first, int last, int span, output real best_sum,
                                     output real best_top, output real top);
    best_sum = 0.0;
    best_top = 0.0;
    top = 0.0;
    for (int newest = first; newest <= last; newest++) begin
      real sum;
      real span_top;
      sum = 0.0;
      span_top = 0.0;
      for (int back = 0; back < span; back++) begin
        real power;
        power = lts_power_at(newest - back);
        sum += power;
        if (power > span_top) span_top = power;
      end
      if (span_top > top) top = span_top;
      if (sum > best_sum) begin
        best_sum = sum;
        best_top = span_top;
      end
    end
  endfunction

  // Check that the late copies meet their case against the LTS1 span, by their own correlation:
  // a sum 1.25 times the LTS1 span's, and a largest result at most 0.8 times its largest, or with
  // the copy expected to win, at least 1.25 times
  function automatic bit late_copy_ready(job_t job);
    int  span;
    int  head;
    int  copy;
    real head_sum;
    real head_top;
    real head_all;
    real copy_sum;
    real copy_top;
    real copy_all;
    bit    ready;
    string verdict;
    span = 1 << job.span_log2;
    head = job_lts1 + lts_count - 1;
    copy = job_lts1 + job.late_copy_at + lts_count - 1;
    span_stats(head, head + 4 + span, span, head_sum, head_top, head_all);
    span_stats(copy, copy + job.late_copy_paths + 4 + span, span, copy_sum, copy_top, copy_all);
    ready = copy_sum >= 1.25 * head_sum &&
        (job.expect_late_copy ? copy_top >= 1.25 * head_top : copy_all <= 0.8 * head_top);
    verdict = ready ? "taken" : "turned again";
    $display("finetime: %s, copy quarter turns %0h: span sum %0.2f, largest result %0.2f (%0.2f over the region) of the LTS1 span's, %s",
             job.label, job.late_copy_phases, copy_sum / head_sum, copy_top / head_top,
             copy_all / head_top, verdict);
    return ready;
  endfunction

  // Clear the event record
  function automatic void clear_events();
    window_count = 0;
    window_start = '0;
    confirm_count = 0;
    peak_count = 0;
    peak_index.delete();
    best_results.delete();
    periodic_refusals = 0;
    abort_count = 0;
    fine_count = 0;
    keep_count = 0;
    cand_confirm_count = 0;
    cand_fail_count = 0;
    request_count = 0;
    request_errors = 0;
    refresh_count = 0;
    refresh_errors = 0;
    verdict_errors = 0;
    refresh_worst_latency = 0;
    refresh_worst_error = 0.0;
    refresh_last_cycle = -1;
    model_clear();
    raw_sent = 0;
    derot_sent = 0;
  endfunction

  // Flags the detector would give a sample: periodic while its window of products lies mostly in the
  // short preamble
  function automatic det_flags_t flags_of(int index);
    det_flags_t flags;
    bit periodic;
    bit hole;
    periodic = (job_flags == FlagsPeriodic) || index < job_preamble_end + job_window / 2;
    flags.full = 1'b1;
    flags.periodic = periodic;
    flags.aperiodic = !periodic;

    // Metric between the two thresholds in the preamble, as at 0 dB, with 12 aperiodic results over the
    // peak three periods before its end
    if (job_flags == FlagsMarginal) begin
      hole = index >= job_preamble_end - 3 * lag - 4 && index < job_preamble_end - 3 * lag + 8;
      flags.periodic = 1'b0;
      flags.aperiodic = !periodic || hole;
    end

    // Between the thresholds after the preamble, with single marked results counted from its end
    if (job_flags == FlagsMarked && !periodic) begin
      flags.aperiodic = index == job_preamble_end + job_mark_aperiodic ||
          index == job_preamble_end + job_mark_unknown;
      flags.periodic = index == job_preamble_end + job_mark_periodic;
      flags.full = index != job_preamble_end + job_mark_unknown;
    end

    // Periodic again on the results of LTS1 positions head_from to head_to, as the LTS1 head through
    // a dispersive channel can be
    if (job_flags == FlagsHead && index >= job_lts1 + lts_count - 1 + job_head_from &&
        index <= job_lts1 + lts_count - 1 + job_head_to) begin
      flags.periodic  = 1'b1;
      flags.aperiodic = 1'b0;
    end
    if (job_flags == FlagsHead && job_mark_aperiodic != -1 && index == job_preamble_end + job_mark_aperiodic) begin
      flags.periodic  = 1'b0;
      flags.aperiodic = 1'b1;
    end

    // Aperiodic before the preamble has filled the detector window, up to front_end
    if (job_flags == FlagsFront && index < job_front_end) begin
      flags.periodic  = 1'b0;
      flags.aperiodic = 1'b1;
    end
    return flags;
  endfunction

  function automatic bit busy_at(int index);
    return job_busy_from >= 0 && index >= job_busy_from && index <= job_busy_to;
  endfunction

  // Start the unit and stream the packet. Raw samples go to the coarse line at one sample per 8 to 10
  // cycles, and each comes out of the derotator model 25 cycles later.
  task automatic send_stream(int candidate_at);
    int next_raw;
    int due[$];
    int flag_due[$];
    int flag_sample[$];
    derot_phase = 0.0;
    derot_half = 1'b0;
    @(posedge clk);
    #1;
    seq_ft_start <= 1'b1;
    @(posedge clk);
    #1;
    seq_ft_start <= 1'b0;
    next_raw = cycle + 2;
    while (raw_sent < stream_len || due.size() != 0) begin
      ing_ft_sample_valid   <= 1'b0;
      derot_ft_sample_valid <= 1'b0;
      seq_ft_candidate      <= 1'b0;
      det_ft_flags_valid    <= 1'b0;
      if (flag_due.size() != 0 && flag_due[0] == cycle) begin
        void'(flag_due.pop_front());
        det_ft_flags_valid <= 1'b1;
        det_ft_flags       <= flags_of(flag_sample.pop_front());
      end
      if (raw_sent < stream_len && cycle >= next_raw) begin
        real rot_re;
        real rot_im;
        real angle;
        if (raw_sent > 0) derot_phase += derot_freq_now;
        angle = -2.0 * Pi * derot_phase;
        applied_freq[raw_sent] = derot_freq_now;
        rot_re = real'(raw[raw_sent].re) * $cos(angle) - real'(raw[raw_sent].im) * $sin(angle);
        rot_im = real'(raw[raw_sent].re) * $sin(angle) + real'(raw[raw_sent].im) * $cos(angle);

        // The scale samples leave at the input scale, and a loud packet at half scale after them
        if (raw_sent == ScaleSamples) derot_half = first_shift() >= 2;
        if (raw_sent >= ScaleSamples && derot_half) begin
          rot_re = rot_re / 2.0;
          rot_im = rot_im / 2.0;
        end
        derotated[raw_sent].re = clamp_part(rot_re);
        derotated[raw_sent].im = clamp_part(rot_im);
        ing_ft_sample_valid <= 1'b1;
        ing_ft_sample       <= raw[raw_sent];
        ing_ft_saturated    <= railed[raw_sent];
        ing_ft_gain_busy    <= busy_at(raw_sent);
        if (job_flags != FlagsNone) begin
          flag_due.push_back(cycle + 15);
          flag_sample.push_back(raw_sent);
        end
        raw_cycle[raw_sent] = cycle;
        due.push_back(cycle + DerotLatency);
        raw_sent++;
        next_raw = cycle + 8 + $urandom_range(0, 2);
      end
      if (due.size() != 0 && due[0] == cycle) begin
        void'(due.pop_front());
        derot_ft_sample_valid <= 1'b1;
        derot_ft_sample.index <= sample_index_t'(derot_sent);
        derot_ft_sample.value <= derotated[derot_sent];
        seq_ft_candidate      <= (derot_sent == candidate_at);
        if (derot_sent == candidate_at && follow_refresh) begin
          det_ft_coarse_freq = derot_ft_freq;
        end
        derot_cycle[derot_sent] = cycle;
        derot_sent++;
        if (derot_sent == ScaleSamples + 1) begin
          check_scale();
        end
        if (derot_sent % 2000 == 0) begin
          $display("finetime: %0d samples sent", derot_sent);
        end
      end
      @(posedge clk);
      #1;
    end
    ing_ft_sample_valid   <= 1'b0;
    derot_ft_sample_valid <= 1'b0;
    seq_ft_candidate      <= 1'b0;
    det_ft_flags_valid    <= 1'b0;
    ing_ft_gain_busy      <= 1'b0;
    ing_ft_saturated      <= 1'b0;
    repeat (200) @(posedge clk);
    #1;
    seq_ft_stop <= 1'b1;
    @(posedge clk);
    #1;
    seq_ft_stop <= 1'b0;
  endtask

  // Model of the fine estimate over the decided window, in double precision
  function automatic void check_fine(string label);
    real c_re;
    real c_im;
    real p1;
    real p2;
    real model_freq;
    real model_noise;
    real rtl_freq;
    real freq_tolerance;
    real noise_tolerance;
    int  s;
    s = int'(window_start);
    c_re = 0.0;
    c_im = 0.0;
    p1 = 0.0;
    p2 = 0.0;
    for (int k = 0; k < size_n; k++) begin
      real r1_re;
      real r1_im;
      real r2_re;
      real r2_im;
      r1_re = real'(derotated[s+k].re);
      r1_im = real'(derotated[s+k].im);
      r2_re = real'(derotated[s+size_n+k].re);
      r2_im = real'(derotated[s+size_n+k].im);
      c_re += r2_re * r1_re + r2_im * r1_im;
      c_im += r2_im * r1_re - r2_re * r1_im;
      p1 += r1_re * r1_re + r1_im * r1_im;
      p2 += r2_re * r2_re + r2_im * r2_im;
    end
    model_freq = $atan2(c_im, c_re) / (2.0 * Pi * size_n) * TurnScale;
    // The noise is reported in LSB^2 of the input, four times the derotated unit at half scale
    model_noise = (p1 + p2 - 2.0 * $sqrt(c_re * c_re + c_im * c_im)) / (2.0 * size_n);
    rtl_freq = real'(fine_freq);
    freq_tolerance = 8.0 * 4096.0 / size_n;
    noise_tolerance = 0.02 * model_noise + (p1 + p2) / (2.0 * size_n) * 3.0e-5 + 2.0;
    if (derot_half) begin
      model_noise = 4.0 * model_noise;
      noise_tolerance = 4.0 * noise_tolerance;
    end
    $display("finetime: %s fine %0d (model %0.1f), noise %0d (model %0.1f), %0d cycles after LTS2",
             label, fine_freq, model_freq, fine_noise, model_noise,
             fine_cycle - derot_cycle[s+2*size_n-1]);
    check(fine_count == 1, $sformatf("%s: %0d fine results", label, fine_count));
    check(request_count == size_n && request_errors == 0, $sformatf(
          "%s: %0d delay reads, %0d wrong", label, request_count, request_errors));
    check(absolute(rtl_freq - model_freq) <= freq_tolerance, $sformatf(
          "%s: fine frequency off the model by %0.1f", label, rtl_freq - model_freq));
    check(absolute(real'(fine_noise) - model_noise) <= noise_tolerance, $sformatf(
          "%s: noise off the model by %0.1f", label, real'(fine_noise) - model_noise));
    check(fine_cycle - derot_cycle[s+2*size_n-1] <= 8 * 9 - DerotLatency, $sformatf(
          "%s: fine result %0d cycles after the last LTS2 sample", label,
          fine_cycle - derot_cycle[s+2*size_n-1]));
    for (int k = s; k < s + 2 * size_n; k++) begin
      if (applied_freq[k] != applied_freq[s]) begin
        check(1'b0, $sformatf("%s: derotator frequency changed inside the training pair at %0d",
                              label, k));
        break;
      end
    end
  endfunction

  // Build the stream of a job and return the sample that carries the candidate pulse
  function automatic int prepare_job(job_t job);
    int pre;
    configure(job);
    make_sequences(job.guard, job.depth + 8);
    clear_events();
    scale_errors = 0;
    follow_refresh = 1'b1;
    derot_freq_now = job.offset + job.start_error;
    derot_ft_freq = freq_t'(longint'($floor(derot_freq_now * TurnScale)));
    pre = -(lag / 2 + 16);
    job_lts1 = pre + job.periods * lag + job.guard;
    case (job.kind)
      JobTiming: begin
        if (job.old_cut >= 0) begin
          // A cut preamble at its own carrier, then the packet on its period
          derot_freq_now = job.old_offset + job.start_error;
          derot_ft_freq = freq_t'(longint'($floor(derot_freq_now * TurnScale)));
          job_lts1 = pre + 2 * job.periods * lag - job.old_cut + 6 + job.guard;
        end
        build_stream(job, pre, 1'b1, 1'b1, 1'b0, job_lts1 + 3 * size_n);

        // Turn the late copies until their correlation meets the case, since their sidelobes
        // against each other follow the drawn sequence
        if (job.late_copy_at >= 0) begin
          bit ready;
          ready = late_copy_ready(job);
          for (int phases = 1; phases < 64 && !ready; phases++) begin
            job.late_copy_phases = phases;
            build_stream(job, pre, 1'b1, 1'b1, 1'b0, job_lts1 + 3 * size_n);
            ready = late_copy_ready(job);
          end
          check(ready, $sformatf("%s: no turn of the copies meets the case", job.label));
        end
        return -1;
      end
      JobMissedLts1: begin
        build_stream(job, pre, 1'b1, 1'b1, 1'b1, job_lts1 + 3 * size_n);
        return -1;
      end
      JobTrainCandidate: begin
        job_second_sp = job_lts1 + 2 * size_n + 64;
        build_stream(job, pre, 1'b1, 1'b1, 1'b0, job_second_sp + 4 * lag, job_second_sp);
        return job_second_sp - 20;
      end
      JobStepCandidate: begin
        // A front packet without a training field searches its LTS throughout, and a second preamble
        // on its carrier starts half a period off its peaks
        job_preamble_end = pre + job.periods * lag;
        job_second_sp = job.with_packet ? job_preamble_end + 96 : -1;
        build_stream(job, pre, 1'b1, 1'b0, 1'b0, job_preamble_end + 96 + 8 * lag, job_second_sp);
        return job_preamble_end + 40;
      end
      JobNotConfirmed: begin
        build_stream(job, 0, 1'b0, 1'b0, 1'b0, 600);
        return -1;
      end
      JobNoLts: begin
        build_stream(job, pre, 1'b1, 1'b0, 1'b0, pre + job.periods * lag + 600);
        return -1;
      end
      default: begin
        // The derotator runs at one offset, the new packet sits at another
        follow_refresh = 1'b0;
        derot_freq_now = -0.0011;
        derot_ft_freq = freq_t'(longint'($floor(-0.0011 * TurnScale)));
        det_ft_coarse_freq = job.rotate ?
            freq_t'(longint'($floor((job.offset - 0.0011) * TurnScale))) : derot_ft_freq;
        pre = (job.offset == 0.0) ? 100 : 200;
        job.offset = job.offset - 0.0011;
        build_stream(job, pre, job.with_packet, 1'b0, 1'b0, pre + job.periods * lag);
        return 120;
      end
    endcase
  endfunction

  // A result is tested when none of the last reach samples is unsettled
  function automatic bit tested(int result, int reach);
    for (int index = result - reach + 1; index <= result; index++) begin
      if (busy_at(index)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Last hidden result: untested while the newest unsettled sample of its window had been busy for
  // fewer than SETTLE + K_sp samples
  function automatic int last_hidden(job_t job);
    int sp_reach;
    int hidden;
    sp_reach = job.sp_taps + (1 << job.sp_span_log2) - 1;
    hidden = -1;
    for (int result = job.busy_from; job.busy_from >= 0 && result < job.busy_to + sp_reach; result++) begin
      int newest;
      newest = (result > job.busy_to) ? job.busy_to : result;
      if (newest - job.busy_from < job.settle + sp_reach) hidden = result;
    end
    return hidden;
  endfunction

  // Result at which the tracked chain closes: a run of ceil(W/2) aperiodic results with known flags,
  // or SEARCH_TIMEOUT results after the confirming one
  function automatic int chain_close(int first_peak);
    int run;
    int timeout;
    run = 0;
    timeout = int'(cfg_ft.search_timeout);
    for (int result = first_peak + 1; result < first_peak + timeout; result++) begin
      if (job_flags != FlagsNone && tested(result, lag + job_window - 1)) begin
        run = flags_of(result).aperiodic ? run + 1 : 0;
        if (run >= (job_window + 1) / 2) return result;
      end
    end
    return first_peak + timeout - 1;
  endfunction

  // Result after which NO_LTS comes, r >= B from the last peak, and with tracking no sooner than
  // after the chain's close
  function automatic int no_lts_after(job_t job);
    int timeout;
    int range;
    int expected;
    timeout = int'(cfg_ft.search_timeout);
    range = lag + size_n - 8 + job.lts_taps - job.sp_taps;
    expected = peak_index[peak_index.size()-1] + ((timeout < range) ? timeout : range);
    if (job.track && expected < chain_close(peak_index[0]) + 1) expected = chain_close(peak_index[0]) + 1;
    return expected;
  endfunction

  // A known aperiodic result has followed the last peak before a result
  function automatic bit aperiodic_seen(int result);
    int last;
    last = -1;
    foreach (peak_index[index]) begin
      if (peak_index[index] < result) last = peak_index[index];
    end
    for (int earlier = last + 1; earlier < result; earlier++) begin
      if (tested(earlier, lag + job_window - 1) && flags_of(earlier).full && flags_of(earlier).aperiodic) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // With tracking, known periodic flags refuse an LTS result until an aperiodic one follows the last peak
  function automatic bit lts_refused(job_t job, int result);
    det_flags_t flags;
    if (!job.track || job_flags == FlagsNone || !tested(result, lag + job_window - 1)) return 1'b0;
    flags = flags_of(result);
    return flags.full && flags.periodic && !aperiodic_seen(result);
  endfunction

  // Check the LTS results that became the best and the later peaks against the aperiodic flags, and
  // report the head results refused
  function automatic void check_refusals(job_t job);
    int close;
    int head;
    int refused;
    string closed;
    if (!job.track || peak_index.size() == 0) return;
    close = chain_close(peak_index[0]);
    foreach (best_results[index]) begin
      check(!lts_refused(job, best_results[index]), $sformatf(
            "%s: LTS result %0d became the best on periodic flags with no aperiodic result after the last peak",
            job.label, best_results[index]));
    end

    // Check that no later peak came while an LTS result was held after an aperiodic result
    for (int index = 1; index < peak_index.size(); index++) begin
      bit held;
      held = 1'b0;
      foreach (best_results[best]) begin
        if (best_results[best] > peak_index[index-1] && best_results[best] < peak_index[index]) held = 1'b1;
      end
      check(!(held && job_flags != FlagsNone && aperiodic_seen(peak_index[index])), $sformatf(
            "%s: peak at %0d with an LTS result held after an aperiodic result", job.label,
            peak_index[index]));
    end
    $display("finetime: %s %0d LTS crossings refused on periodic flags", job.label, periodic_refusals);
    if (job.expect_refusal) begin
      check(periodic_refusals != 0, $sformatf("%s: no LTS crossing refused on periodic flags", job.label));
    end
    if (job.flag_mode == FlagsHead || job.flag_mode == FlagsPeriodic) begin
      head = job_lts1 + lts_count - 1;
      refused = 0;
      for (int result = head; result <= head + 20; result++) refused += lts_refused(job, result);
      closed = (close < peak_index[0] + int'(cfg_ft.search_timeout) - 1) ? "on the run" : "at SEARCH_TIMEOUT";
      $display("finetime: %s chain closes at result %0d %s, LTS1 head result %0d, %0d of positions 0 to +20 refused",
               job.label, close, closed, head, refused);
    end
  endfunction

  // Check the chain rules on the recorded peaks
  function automatic void check_chain(job_t job);
    int sp_reach;
    int close;
    sp_reach = job.sp_taps + (1 << job.sp_span_log2) - 1;
    foreach (peak_index[index]) begin
      check(tested(peak_index[index], sp_reach), $sformatf(
            "%s: peak at %0d across the gain step", job.label, peak_index[index]));
      if (job.busy_from >= 0) begin
        int phase;
        phase = (peak_index[index] - peak_index[0]) % lag;
        check(phase <= 2 || phase >= lag - 2, $sformatf(
              "%s: peak at %0d off the period of %0d", job.label, peak_index[index], peak_index[0]));
      end
    end
    if (job.track && peak_index.size() != 0) begin
      close = chain_close(peak_index[0]);
      $display("finetime: %s chain closes at result %0d, preamble ends at %0d, last peak %0d",
               job.label, close, job_preamble_end, peak_index[peak_index.size()-1]);
      foreach (peak_index[index]) begin
        check(peak_index[index] < close, $sformatf("%s: peak at %0d after the chain closed at %0d",
                                                   job.label, peak_index[index], close));
      end

      // Check that no later peak sits on a result whose known flags are aperiodic
      for (int index = 1; index < peak_index.size(); index++) begin
        if (job_flags != FlagsNone && tested(peak_index[index], lag + job_window - 1)) begin
          check(!flags_of(peak_index[index]).aperiodic, $sformatf(
                "%s: peak at %0d on a result flagged aperiodic", job.label, peak_index[index]));
        end
      end
      // Check that every later peak has a known periodic result among its last L, or no known
      // aperiodic one among its last 2L, counted from the first sample
      for (int index = 1; index < peak_index.size(); index++) begin
        bit periodic_near;
        bit aperiodic_near;
        periodic_near  = 1'b0;
        aperiodic_near = 1'b0;
        for (int result = peak_index[index] - 2 * lag + 1; result <= peak_index[index]; result++) begin
          if (job_flags != FlagsNone && result >= 0 && tested(result, lag + job_window - 1) &&
              flags_of(result).full) begin
            if (flags_of(result).periodic && result > peak_index[index] - lag) periodic_near = 1'b1;
            if (flags_of(result).aperiodic) aperiodic_near = 1'b1;
          end
        end
        check(periodic_near || !aperiodic_near, $sformatf(
              "%s: peak at %0d with no periodic result in its last %0d and an aperiodic one in its last %0d",
              job.label, peak_index[index], lag, 2 * lag));
      end

      // Check the crossing on the period copied into the guard against the flags around it
      if (job.expect_copy >= 0) begin
        bit copy_taken;
        copy_taken = 1'b0;
        foreach (peak_index[index]) begin
          if (peak_index[index] >= job_preamble_end + job.false_after) copy_taken = 1'b1;
        end
        $display("finetime: %s copy in the guard %s", job.label, copy_taken ? "taken" : "refused");
        check(copy_taken == (job.expect_copy == 1), $sformatf(
              "%s: copy in the guard %s, expected %s", job.label, copy_taken ? "taken" : "refused",
              (job.expect_copy == 1) ? "taken" : "refused"));
      end
      if (job_flags == FlagsMarginal || job_flags == FlagsFront) begin
        check(peak_index[peak_index.size()-1] >= job_preamble_end - 3, $sformatf(
              "%s: last peak at %0d, preamble ends at %0d", job.label,
              peak_index[peak_index.size()-1], job_preamble_end));
      end
    end
  endfunction

  // Judge a job against the channel geometry and the models
  function automatic void evaluate_job(job_t job);
    int timeout;
    model_close();
    check(scale_errors == 0, $sformatf("%s: scale shift wrong", job.label));
    check_chain(job);
    check_refusals(job);
    case (job.kind)
      JobTiming: begin
        $display("finetime: %s LTS1 first path at %0d, %0d SP peaks, %0d refreshes (worst %0.0f words, %0d cycles)",
                 job.label, job_lts1, peak_count, refresh_count, refresh_worst_error,
                 refresh_worst_latency);
        check(confirm_count == 1, $sformatf("%s: %0d confirms", job.label, confirm_count));
        if (job.expect_no_lts) begin
          int expected;
          // NO_LTS at the search bound, and 2L + 2 after the last hidden result
          expected = no_lts_after(job);
          if (expected < last_hidden(job) + 2 * lag + 2) expected = last_hidden(job) + 2 * lag + 2;
          $display("finetime: %s NO_LTS after %0d samples, expected at result %0d", job.label,
                   abort_sample, expected);
          check(window_count == 0 && abort_count == 1 && abort_cause == CauseNoLts, $sformatf(
                "%s: %0d windows, %0d aborts", job.label, window_count, abort_count));
          check(abort_sample >= expected + 1 && abort_sample <= expected + 5, $sformatf(
                "%s: NO_LTS after %0d samples, expected at result %0d", job.label, abort_sample,
                expected));
          return;
        end
        check(abort_count == 0, $sformatf("%s: %0d aborts", job.label, abort_count));
        check(window_count == 1, $sformatf("%s: %0d windows", job.label, window_count));
        if (job.span_log2 == 0) begin
          check(int'(window_start) == job_lts1 - job.advance, $sformatf(
                "%s: window start %0d, expected %0d", job.label, window_start,
                job_lts1 - job.advance));
        end else begin
          int first;
          // A later head copy that wins moves the first path to the copy
          first = job.expect_late_copy ? job_lts1 + job.late_copy_at : job_lts1;
          $display("finetime: %s window %0d from the first path, allowed %0d to %0d, %0d LTS keeps",
                   job.label, int'(window_start) - first, -job.cp, path_edge, keep_count);
          check(int'(window_start) >= first - job.cp && int'(window_start) <= first + path_edge,
                $sformatf("%s: window start %0d from the first path, allowed %0d to %0d",
                          job.label, int'(window_start) - first, -job.cp, path_edge));
        end
        check(window_count == 1 && window_sample <= int'(window_start) + size_n - 1, $sformatf(
              "%s: window decided after %0d samples, deadline %0d", job.label, window_sample,
              int'(window_start) + size_n - 1));
        $display("finetime: %s coarse %0.2e turns per sample off the carrier, %0d restarts, %0d set aside",
                 job.label, derot_freq_now - job.offset, model_restarts, model_asides);
        $display("finetime: %s %0d departing heads kept, %0d restarts right after a kept head", job.label,
                 model_kept, model_restarts_after_kept);
        check(model_refreshes >= 1 && refresh_count == model_refreshes && refresh_errors == 0 &&
                  verdict_errors == 0, $sformatf(
              "%s: %0d peaks, %0d refreshes, %0d expected, %0d off the model, %0d verdicts off the model",
              job.label, peak_count, refresh_count, model_refreshes, refresh_errors, verdict_errors));
        if (job.expect_kept_sum) begin
          check(model_restarts == 0 && model_asides >= 1, $sformatf(
                "%s: %0d restarts and %0d set aside after the gain step", job.label, model_restarts,
                model_asides));
        end else if (job.old_cut >= 0) begin
          check(model_restarts >= 1, $sformatf("%s: the second preamble did not restart the sum",
                                               job.label));
        end
        if (job.expect_restarts == 0) begin
          check(model_restarts == 0, $sformatf("%s: %0d restarts on one preamble", job.label,
                                               model_restarts));
        end else if (job.expect_restarts > 0) begin
          check(model_restarts >= job.expect_restarts, $sformatf(
                "%s: %0d restarts, expected at least %0d", job.label, model_restarts, job.expect_restarts));
        end
        if (job.expect_kept >= 0) begin
          check(model_kept >= job.expect_kept, $sformatf(
                "%s: %0d departing heads kept, expected at least %0d", job.label, model_kept, job.expect_kept));
        end
        if (job.expect_late_restart) begin
          check(model_restarts >= 1 && model_restarts_after_kept == model_restarts, $sformatf(
                "%s: %0d restarts, %0d of them right after a kept head", job.label, model_restarts,
                model_restarts_after_kept));
        end
        if (job.copy_at >= 0) begin
          check(keep_count >= 2, $sformatf("%s: %0d LTS keeps, the guard copy was not kept first",
                                           job.label, keep_count));
        end
        if (job.expect_late_copy) begin
          check(keep_count >= 2, $sformatf("%s: %0d LTS keeps, LTS1 was not kept before the copy",
                                           job.label, keep_count));
        end
        check(refresh_worst_latency <= ResultLatency + 1 + 41, $sformatf(
              "%s: refresh %0d cycles after its peak", job.label, refresh_worst_latency));
        if (job.expect_kept_sum) begin
          check(absolute(derot_freq_now - job.old_offset) * size_n < 0.25, $sformatf(
                "%s: coarse left %0.3f bins from the first preamble", job.label,
                (derot_freq_now - job.old_offset) * size_n));
        end else begin
          check(absolute(derot_freq_now - job.offset) * size_n < 0.25, $sformatf(
                "%s: coarse left %0.3f bins", job.label, (derot_freq_now - job.offset) * size_n));
        end
        if (job.false_after >= 0 && job.expect_copy != 1) begin
          foreach (peak_index[index]) begin
            check(peak_index[index] < job_preamble_end + 8, $sformatf(
                  "%s: peak at %0d after the preamble", job.label, peak_index[index]));
          end
        end
        check_fine(job.label);
      end
      JobTrainCandidate: begin
        $display("finetime: %s window %0d, candidate answered after %0d samples", job.label,
                 window_start, cand_sample);
        check(window_count == 1 && int'(window_start) == job_lts1 - job.advance, $sformatf(
              "%s: window start %0d, expected %0d", job.label, window_start, job_lts1 - job.advance));
        if (job.second_periods == 1) begin
          // One period gives one hit per path and no pair, so the candidate fails on its count
          check(cand_confirm_count == 0 && cand_fail_count == 1, $sformatf(
                "%s: candidate confirmed on one period", job.label));
          check(cand_sample >= job_second_sp - 20 + job.confirm * lag - 4 &&
                cand_sample <= job_second_sp - 20 + job.confirm * lag + 4, $sformatf(
                "%s: candidate failed after %0d samples", job.label, cand_sample));
        end else begin
          // The second hit ends the second period
          check(cand_confirm_count == 1 && cand_fail_count == 0, $sformatf(
                "%s: candidate not confirmed", job.label));
          check(cand_sample > job_second_sp + lag + job.sp_taps - 1 &&
                cand_sample < job_second_sp + 3 * lag, $sformatf(
                "%s: candidate answered after %0d samples, second period ends at %0d", job.label,
                cand_sample, job_second_sp + lag + job.sp_taps - 1));
        end
      end
      JobStepCandidate: begin
        int untested;
        // Last result whose window holds a busy sample
        untested = job.busy_to + job.sp_taps - 1;
        $display("finetime: %s answered after %0d samples, last untested result %0d", job.label,
                 cand_sample, untested);
        check(confirm_count == 1 && abort_count == 0, $sformatf(
              "%s: front packet %0d confirms, %0d aborts", job.label, confirm_count, abort_count));
        if (job.with_packet) begin
          check(cand_confirm_count == 1 && cand_fail_count == 0, $sformatf(
                "%s: candidate not confirmed after the step", job.label));
          check(cand_sample > untested + lag && cand_sample <= untested + 2 * lag + 6, $sformatf(
                "%s: candidate answered after %0d samples, expected %0d to %0d", job.label,
                cand_sample, untested + lag + 1, untested + 2 * lag + 6));
        end else begin
          // The fail waits 2L + 1 results after the last untested one
          check(cand_confirm_count == 0 && cand_fail_count == 1, $sformatf(
                "%s: candidate confirmed on noise", job.label));
          check(cand_sample >= untested + 2 * lag + 2 && cand_sample <= untested + 2 * lag + 6,
                $sformatf("%s: candidate failed after %0d samples, expected at result %0d",
                          job.label, cand_sample, untested + 2 * lag + 1));
        end
      end
      JobNotConfirmed: begin
        check(confirm_count == 0 && window_count == 0, "not confirmed: confirm or window on noise");
        check(abort_count == 1 && abort_cause == CauseNotConfirmed, "not confirmed: no abort");
        check(abort_sample >= 4 * lag + ScaleSamples && abort_sample <= 4 * lag + ScaleSamples + 4,
              $sformatf("not confirmed: abort after %0d samples, expected %0d", abort_sample,
                        4 * lag + ScaleSamples));
      end
      JobNoLts: begin
        timeout = int'(cfg_ft.search_timeout);
        check(confirm_count == 1, "no LTS: not confirmed");
        check(window_count == 0, "no LTS: window decided");
        check(abort_count == 1 && abort_cause == CauseNoLts, "no LTS: no abort");
        if (job.track && peak_index.size() != 0) begin
          int expected;
          // After the close, at r >= SEARCH_TIMEOUT or at the end of the LTS range
          expected = no_lts_after(job);
          $display("finetime: %s NO_LTS after %0d samples, expected at result %0d", job.label,
                   abort_sample, expected);
          check(abort_sample >= expected + 1 && abort_sample <= expected + 5, $sformatf(
                "%s: NO_LTS after %0d samples, expected at result %0d", job.label, abort_sample,
                expected));
        end else begin
          check(abort_sample <= last_peak_sample + timeout + 4, $sformatf(
                "no LTS: abort after %0d samples, last peak at %0d, timeout %0d", abort_sample,
                last_peak_sample, timeout));
        end
      end
      JobMissedLts1: begin
        $display("finetime: %s abort after %0d samples, LTS2 at %0d", job.label, abort_sample,
                 job_lts1 + size_n);
        check(window_count == 0, $sformatf("%s: window at %0d from the LTS2 peak", job.label,
                                           window_start));
        check(abort_count == 1 && abort_cause == CauseNoLts, $sformatf("%s: no NO_LTS abort",
                                                                       job.label));
      end
      default: begin
        $display("finetime: %s answered after %0d samples", job.label, cand_sample);
        check(cand_confirm_count + cand_fail_count == 1, $sformatf(
              "%s: %0d candidate answers", job.label, cand_confirm_count + cand_fail_count));
        if (job.with_packet && job.rotate && job.offset == 0.0) begin
          check(cand_fail_count == 1, $sformatf("%s: candidate confirmed on the current packet",
                                                job.label));
          check(confirm_count == 1, $sformatf("%s: current packet not confirmed", job.label));
        end else if (job.with_packet && job.rotate) begin
          // The second hit ends the new preamble's second period
          check(cand_confirm_count == 1, $sformatf("%s: candidate failed", job.label));
          check(cand_sample > 200 + lag + job.sp_taps - 1 && cand_sample < 200 + 3 * lag, $sformatf(
                "%s: candidate answered after %0d samples", job.label, cand_sample));
        end else begin
          check(cand_fail_count == 1, $sformatf(
                "%s: candidate confirmed with no packet at that offset", job.label));
          check(cand_sample >= 120 + 4 * lag - 4 && cand_sample <= 120 + 4 * lag + 4, $sformatf(
                "%s: candidate failed after %0d samples", job.label, cand_sample));
        end
        det_ft_coarse_freq = '0;
      end
    endcase
  endfunction

  // A packet with the dispersive-channel settings of the interface specification at N = 128, CP 32,
  // or with the largest span (W = 64, D = 0) at N = 1,024, CP 256
  function automatic job_t span_job(fft_size_e size, channel_e channel, real decay, real snr_db,
                                    string label);
    job_t job;
    job = new_job(JobTiming, size, label);
    job.channel = channel;
    job.decay = decay;
    job.snr_db = snr_db;
    job.sp_span_log2 = 2;
    job.track = 1'b1;
    job.sp_threshold = 'h0C00;
    if (size == Fft128) begin
      job.lts_taps = 32;
      job.span_log2 = 3;
      job.lts_threshold = 'h11E6;
      job.depth = 8;
      job.advance = 4;
    end else begin
      job.span_log2 = 6;
      job.lts_threshold = 'h05C0;
      job.depth = 0;
      job.advance = 63;
    end
    return job;
  endfunction

  // Add the jobs of a case
  task automatic add_case(string name);
    job_t job;
    int   taps_list   [2] = '{32, 48};
    real  carrier_list[3] = '{0.002, -0.002, 0.0129};
    real  second_list [4] = '{0.008, -0.008, 0.004, -0.011};
    case (name)
      "timing128": begin
        job = new_job(JobTiming, Fft128, "N=128 two-path");
        job.lts_taps = 32;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft128, "N=128 two-path offset");
        job.lts_taps = 32;
        job.depth = 12;
        job.advance = 4;
        job.offset = 0.2 / 128.0;
        job.start_error = 0.0004;
        jobs.push_back(job);
        // A low LTS threshold lets the LTS head cross it inside the short preamble.
        job = new_job(JobTiming, Fft128, "N=128 low LTS threshold");
        job.lts_taps = 32;
        job.lts_threshold = 3277;
        jobs.push_back(job);
      end
      "span128": begin
        jobs.push_back(span_job(Fft128, ChannelTwoPath, 0.0, 20.0, "N=128 span two-path"));
        jobs.push_back(span_job(Fft128, ChannelThreePath, 0.0, 20.0, "N=128 span three-path"));
        jobs.push_back(span_job(Fft128, ChannelLateStrong, 0.0, 20.0, "N=128 span stronger path 6 later"));
        jobs.push_back(span_job(Fft128, ChannelExponential, 4.3244, 10.0, "N=128 span RMS CP/8 10 dB"));
        jobs.push_back(span_job(Fft128, ChannelExponential, 11.8607, 20.0, "N=128 span RMS CP/4"));
        job = span_job(Fft128, ChannelExponential, 11.8607, 10.0, "N=128 span RMS CP/4 10 dB offset");
        job.offset = 0.2 / 128.0;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft128, "N=128 tracking only");
        job.lts_taps = 32;
        job.track = 1'b1;
        jobs.push_back(job);
      end
      "span1024": begin
        jobs.push_back(span_job(Fft1024, ChannelTwoPath, 0.0, 20.0, "N=1024 span two-path"));
        jobs.push_back(span_job(Fft1024, ChannelThreePath, 0.0, 20.0, "N=1024 span three-path"));
        jobs.push_back(span_job(Fft1024, ChannelLateStrong, 0.0, 20.0, "N=1024 span stronger path 48 later"));
        jobs.push_back(span_job(Fft1024, ChannelExponential, 35.0251, 20.0, "N=1024 span RMS CP/8"));
      end
      "span1024_cp4": begin
        jobs.push_back(span_job(Fft1024, ChannelExponential, 101.0753, 20.0, "N=1024 span RMS CP/4"));
      end
      "timing1024": begin
        job = new_job(JobTiming, Fft1024, "N=1024 two-path");
        job.depth = 32;
        job.advance = 16;
        job.start_error = -0.0002;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft1024, "N=1024 two-path offset");
        job.depth = 16;
        job.advance = 24;
        job.offset = -0.3 / 1024.0;
        job.start_error = 0.0003;
        jobs.push_back(job);
      end
      "fine": begin
        job = new_job(JobTiming, Fft128, "N=128 30 dB +0.1 bin");
        job.lts_taps = 32;
        job.offset = 0.1 / 128.0;
        job.snr_db = 30.0;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft128, "N=128 10 dB -0.4 bin");
        job.lts_taps = 32;
        job.offset = -0.4 / 128.0;
        job.snr_db = 10.0;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "N=256 20 dB +0.3 bin");
        job.offset = 0.3 / 256.0;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft1024, "N=1024 10 dB +0.45 bin");
        job.depth = 16;
        job.advance = 16;
        job.offset = 0.45 / 1024.0;
        job.snr_db = 10.0;
        jobs.push_back(job);
      end
      "scale": begin
        // Levels from near the noise floor to near clipping, and gain steps after the scale point
        job = new_job(JobTiming, Fft256, "level 60");
        job.amplitude = 60.0;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "level 9000");
        job.amplitude = 9000.0;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "step -20 dB in the preamble");
        job.amplitude = 12000.0;
        job.step_at = 300;
        job.step_gain = 0.1;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "step +12 dB in the preamble");
        job.amplitude = 500.0;
        job.step_at = 300;
        job.step_gain = 4.0;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "level 30000, raw input beyond 16 bits");
        job.amplitude = 30000.0;
        job.raw_limit = 65535.0;
        jobs.push_back(job);
      end
      "taps": begin
        job = new_job(JobTiming, Fft256, "SP 8 taps, LTS 64");
        job.sp_taps = 8;
        job.sp_threshold = 40000;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "SP 40 taps, LTS 24");
        job.sp_taps = 40;
        job.lts_taps = 24;
        job.lts_threshold = 24000;
        jobs.push_back(job);
        // Eight LTS taps need a high threshold and a guard shorter than the peak hold
        job = new_job(JobTiming, Fft256, "SP 16 taps, LTS 8, one path");
        job.sp_taps = 16;
        job.lts_taps = 8;
        job.depth = 4;
        job.guard = 12;
        job.first_gain = 1.0;
        job.late_gain = 0.0;
        job.sp_threshold = 30000;
        job.lts_threshold = 39000;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft512, "L=32, SP 32, LTS 48");
        job.lag = 32;
        job.periods = 24;
        job.sp_taps = 32;
        job.lts_taps = 48;
        jobs.push_back(job);
      end
      "lag128": begin
        job = new_job(JobTiming, Fft1024, "L=128 with 64 taps");
        job.lag = 128;
        job.periods = 8;
        job.depth = 16;
        job.advance = 8;
        job.offset = 0.2 / 1024.0;
        job.start_error = 0.0002;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft512, "L=128, 64 taps, 3 dB");
        job.lag = 128;
        job.periods = 8;
        job.snr_db = 6.0;
        job.offset = -0.1 / 512.0;
        jobs.push_back(job);
      end
      "guard": begin
        // Shortest guard the refresh rule allows: G = R + D + TA + M_sp - L - 1
        job = new_job(JobTiming, Fft256, "minimum guard");
        job.depth = 8;
        job.advance = 8;
        job.guard = RefreshSamples + 8 + 8 - 1;
        job.start_error = 0.0006;
        jobs.push_back(job);
        // A short-preamble period copied into the guard, half a period off
        job = new_job(JobTiming, Fft256, "late false crossing");
        job.guard = 128;
        job.false_after = 32;
        jobs.push_back(job);
      end
      "coarse_taps": begin
        // More short-preamble taps than the period: windows past the preamble still hold part of it
        foreach (taps_list[taps]) begin
          foreach (carrier_list[carrier]) begin
            job = new_job(JobTiming, Fft256, $sformatf(
                          "L=16, SP %0d taps, %0.4f", taps_list[taps], carrier_list[carrier]));
            job.lag = 16;
            job.periods = 25;
            job.sp_taps = taps_list[taps];
            job.sp_threshold = 8 * 65536 / taps_list[taps];
            job.guard = 64;
            job.depth = 16;
            job.advance = 4;
            job.confirm = 5;
            job.snr_db = 26.0;
            job.offset = carrier_list[carrier];
            job.first_gain = 1.0;
            job.late_gain = 0.0;
            jobs.push_back(job);
          end
        end
        job = new_job(JobTiming, Fft256, "L=32, SP 40 taps, 0.0021");
        job.lag = 32;
        job.periods = 12;
        job.sp_taps = 40;
        job.sp_threshold = 8 * 65536 / 40;
        job.depth = 16;
        job.advance = 4;
        job.confirm = 5;
        job.snr_db = 26.0;
        job.offset = 0.0021;
        job.first_gain = 1.0;
        job.late_gain = 0.0;
        jobs.push_back(job);
      end
      "coarse_second": begin
        // A preamble cut 40 samples before its end, and 6 samples later a packet on its period at
        // another carrier
        foreach (second_list[carrier]) begin
          for (int size = 2; size <= 3; size++) begin
            job = new_job(JobTiming, fft_size_e'(size), $sformatf(
                          "N=%0d second preamble at %0.4f", 128 << size, second_list[carrier]));
            job.lag = 32;
            job.periods = 14;
            job.sp_taps = 32;
            job.sp_threshold = 16384;
            job.snr_db = 24.0;
            job.offset = second_list[carrier];
            job.old_offset = -second_list[carrier] / 4.0;
            job.old_cut = 40;
            job.first_gain = 1.0;
            job.late_gain = 0.0;
            if (size == 3) begin
              job.depth = 16;
              job.advance = 16;
            end
            jobs.push_back(job);
          end
        end
      end
      "coarse_clipped": begin
        // A preamble clipped at the input rails, with and without one period turned by 1 rad, so that
        // its own segments depart: a clipped sum keeps them, a clean one restarts
        for (int variant = 0; variant < 3; variant++) begin
          job = new_job(JobTiming, Fft256, (variant == 0) ? "N=256 clipped preamble at 0.0027" :
                                               (variant == 1) ? "N=256 clipped preamble, one period turned" :
                                               "N=256 clean preamble, one period turned");
          job.lag = 32;
          job.periods = 14;
          job.sp_taps = 32;
          job.sp_threshold = 16384;
          job.snr_db = 24.0;
          job.offset = 0.0027;
          job.first_gain = 1.0;
          job.late_gain = 0.0;
          job.amplitude = (variant == 2) ? 2000.0 : 36000.0;
          job.excursion = (variant == 0) ? 0.0 : 1.0;
          job.excursion_at = (variant == 0) ? -1 : 8;
          job.expect_restarts = (variant == 2) ? 1 : 0;
          job.expect_kept = (variant == 1) ? 2 : -1;
          jobs.push_back(job);
        end

        // A clipped second preamble restarts the sum one period later than a clean one, after its first
        // departing segment was kept
        foreach (second_list[carrier]) begin
          job = new_job(JobTiming, Fft512, $sformatf("N=512 clipped second preamble at %0.4f",
                                                     second_list[carrier]));
          job.lag = 32;
          job.periods = 14;
          job.sp_taps = 32;
          job.sp_threshold = 16384;
          job.snr_db = 24.0;
          job.offset = second_list[carrier];
          job.old_offset = -second_list[carrier] / 4.0;
          job.old_cut = 40;
          job.first_gain = 1.0;
          job.late_gain = 0.0;
          job.amplitude = 36000.0;
          job.expect_late_restart = 1'b1;
          jobs.push_back(job);
        end
      end
      "coarse_second_step": begin
        // A carrier step of 0.003 turns per sample, N = 512, with a gain step busy for 35 samples after the
        // first refreshes: the departing segments of the second preamble are set aside, the sum keeps the first,
        // and the LTS is still found with the residual offset
        job = new_job(JobTiming, Fft512, "N=512 second preamble at 0.0020 after a gain step");
        job.lag = 32;
        job.periods = 14;
        job.sp_taps = 32;
        job.sp_threshold = 16384;
        job.snr_db = 24.0;
        job.offset = 0.002;
        job.old_offset = -0.001;
        job.old_cut = 40;
        job.first_gain = 1.0;
        job.late_gain = 0.0;
        job.busy_from = 200;
        job.busy_to = 234;
        job.expect_kept_sum = 1'b1;
        jobs.push_back(job);
      end
      "coarse_second_two_path": begin
        // The same on the two-path channel, where the level gives a low kappa
        job = new_job(JobTiming, Fft512, "N=512 second preamble at 0.0080, two paths");
        job.lag = 32;
        job.periods = 14;
        job.sp_taps = 32;
        job.sp_threshold = 16384;
        job.snr_db = 24.0;
        job.offset = 0.008;
        job.old_offset = -0.002;
        job.old_cut = 40;
        jobs.push_back(job);
      end
      "chain_end": begin
        // A short-preamble period copied into the guard on the period, after the detector has seen the
        // preamble end
        job = new_job(JobTiming, Fft256, "chain end before a period in the guard");
        job.track = 1'b1;
        job.guard = 192;
        job.false_after = 64;
        job.flag_mode = FlagsPreamble;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "chain end with a 64-sample detector window");
        job.track = 1'b1;
        job.guard = 192;
        job.false_after = 128;
        job.flag_mode = FlagsPreamble;
        job.det_window = 64;
        jobs.push_back(job);
        // Flags neither periodic nor aperiodic keep the chain, and an aperiodic stretch refuses one peak
        job = new_job(JobTiming, Fft256, "chain on marginal flags");
        job.track = 1'b1;
        job.flag_mode = FlagsMarginal;
        jobs.push_back(job);
      end
      "chain_near": begin
        // A period copied into the guard two periods after the preamble and one before LTS1, on flags
        // between the thresholds, with the newest periodic flag L - 1 or L results before its peak
        job = new_job(JobTiming, Fft512, "copy with a periodic flag L - 1 results before it");
        job.track = 1'b1;
        job.guard = 256;
        job.false_after = 128;
        job.flag_mode = FlagsMarked;
        job.search_timeout = 1300;
        job.mark_periodic = CopyPeak - 63;
        job.mark_aperiodic = CopyPeak - 40;
        job.expect_copy = 1;
        jobs.push_back(job);
        job.label = "copy with a periodic flag L results before it";
        job.mark_periodic = CopyPeak - 64;
        job.expect_copy = 0;
        jobs.push_back(job);
      end
      "chain_clear": begin
        // The same copy without a periodic flag near it, taken only while no aperiodic flag lies
        // within 2L of its peak; a flag that is not full counts as neither
        job = new_job(JobTiming, Fft512, "copy with an aperiodic flag 2L results before it");
        job.track = 1'b1;
        job.guard = 256;
        job.false_after = 128;
        job.flag_mode = FlagsMarked;
        job.search_timeout = 1300;
        job.mark_aperiodic = CopyPeak - 128;
        job.expect_copy = 1;
        jobs.push_back(job);
        job.label = "copy with an aperiodic flag 2L - 1 results before it";
        job.mark_aperiodic = CopyPeak - 127;
        job.expect_copy = 0;
        jobs.push_back(job);
        job.label = "copy with an unknown flag near it";
        job.mark_aperiodic = -1;
        job.mark_unknown = CopyPeak - 40;
        job.expect_copy = 1;
        jobs.push_back(job);
      end
      "chain_head": begin
        // The LTS1 head periodic at lag L on LTS positions 0 to +20, as a dispersive channel can make
        // it, after the chain has closed on the aperiodic run
        job = new_job(JobTiming, Fft256, "head periodic after the close, single results");
        job.track = 1'b1;
        job.flag_mode = FlagsHead;
        job.head_from = 0;
        job.head_to = 20;
        jobs.push_back(job);
        job = span_job(Fft128, ChannelTwoPath, 0.0, 20.0, "head periodic after the close, W 8");
        job.flag_mode = FlagsHead;
        job.head_from = 0;
        job.head_to = 20;
        jobs.push_back(job);

        // Periodic from the preamble through the guard and the head keeps the chain open over the
        // head, which is refused, and no LTS result is left in the range
        job = new_job(JobTiming, Fft256, "head periodic with the chain open");
        job.track = 1'b1;
        job.flag_mode = FlagsHead;
        job.head_from = -job.guard - job.lts_taps;
        job.head_to = 20;
        job.search_timeout = 1300;
        job.expect_no_lts = 1'b1;
        jobs.push_back(job);

        // Periodic throughout, the chain closes at SEARCH_TIMEOUT after the preamble and before the
        // head, which is still refused
        job = new_job(JobTiming, Fft256, "head periodic after a close at SEARCH_TIMEOUT");
        job.track = 1'b1;
        job.flag_mode = FlagsPeriodic;
        job.search_timeout = 960;
        job.expect_no_lts = 1'b1;
        jobs.push_back(job);
      end
      "chain_seen": begin
        // Periodic from the preamble through the guard and the head, with one aperiodic result in the
        // guard, fewer than the run that closes the chain, so the head is eligible
        job = new_job(JobTiming, Fft256, "head periodic with the chain open after one aperiodic result");
        job.track = 1'b1;
        job.flag_mode = FlagsHead;
        job.head_from = -job.guard - job.lts_taps;
        job.head_to = 20;
        job.mark_aperiodic = job.guard / 2;
        job.search_timeout = 1300;
        jobs.push_back(job);

        // A period added onto LTS1 on the period two periods after the preamble, on one path, while the
        // head is held and not yet kept, with flags between the thresholds, one aperiodic result after the preamble
        // and a periodic one near the copy
        job = new_job(JobTiming, Fft256, "period on the head with an LTS result held");
        job.track = 1'b1;
        job.guard = 56;
        job.false_after = 64;
        job.false_add = 1'b1;
        job.first_gain = 1.0;
        job.late_gain = 0.0;
        job.flag_mode = FlagsMarked;
        job.mark_aperiodic = 20;
        job.mark_periodic = 100;
        job.search_timeout = 1300;
        job.expect_copy = 0;
        jobs.push_back(job);

        // Two periods of data in the preamble, so that two peaks are missing and LTS crossings on the
        // preamble come into the LTS range on periodic flags. They are refused and the next peak is taken.
        job = new_job(JobTiming, Fft128, "two missing peaks, LTS crossings on the preamble");
        job.lts_taps = 32;
        job.lts_threshold = 3277;
        job.track = 1'b1;
        job.flag_mode = FlagsPreamble;
        job.data_period = 8;
        job.data_periods = 2;
        job.expect_refusal = 1'b1;
        jobs.push_back(job);

        // ceil(W/2) aperiodic results before the confirmation and one fewer after it, so that the
        // chain stays open only if its run starts after the confirmation
        job = new_job(JobTiming, Fft256, "aperiodic run across the confirmation");
        job.track = 1'b1;
        job.flag_mode = FlagsFront;
        job.det_window = 16;
        job.front_end = FrontConfirm + 8;
        jobs.push_back(job);
      end
      "track_no_lts": begin
        // The detector finds the input periodic throughout, so the chain ends with SEARCH_TIMEOUT
        job = new_job(JobNoLts, Fft128, "no LTS, chain to the timeout");
        job.track = 1'b1;
        job.flag_mode = FlagsPeriodic;
        job.search_timeout = 1300;
        jobs.push_back(job);
        job = new_job(JobNoLts, Fft128, "no LTS, chain to the preamble end");
        job.track = 1'b1;
        job.flag_mode = FlagsPreamble;
        job.search_timeout = 1300;
        jobs.push_back(job);
      end
      "gain_step": begin
        // Gain steps of -27 dB before and after the confirmation, busy from two samples before the
        // new gain to the end of the settle time
        job = new_job(JobTiming, Fft256, "-27 dB step before the confirmation");
        job.amplitude = 12000.0;
        job.step_at = 40;
        job.step_gain = 0.0447;
        job.busy_from = 38;
        job.busy_to = 72;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "-27 dB step after the confirmation");
        job.amplitude = 12000.0;
        job.step_at = 300;
        job.step_gain = 0.0447;
        job.busy_from = 298;
        job.busy_to = 332;
        jobs.push_back(job);
        job = new_job(JobTiming, Fft256, "-20 dB step with tracking");
        job.amplitude = 12000.0;
        job.step_at = 500;
        job.step_gain = 0.1;
        job.busy_from = 498;
        job.busy_to = 532;
        job.track = 1'b1;
        job.flag_mode = FlagsPreamble;
        jobs.push_back(job);
        // A front end that holds the step 123 samples: hidden for SETTLE + K_sp, bridged by the chain
        job = new_job(JobTiming, Fft256, "step held 123 samples");
        job.amplitude = 12000.0;
        job.step_at = 300;
        job.step_gain = 0.1;
        job.busy_from = 298;
        job.busy_to = 420;
        jobs.push_back(job);
        // Held 201 samples, the last peak before the step is too far back and the search ends
        job = new_job(JobTiming, Fft256, "step held 201 samples");
        job.amplitude = 12000.0;
        job.step_at = 300;
        job.step_gain = 0.1;
        job.busy_from = 298;
        job.busy_to = 498;
        job.expect_no_lts = 1'b1;
        jobs.push_back(job);
      end
      "span_replace": begin
        // A weaker copy of the LTS head early in the guard is kept first, then LTS1 replaces it
        job = span_job(Fft128, ChannelTwoPath, 0.0, 20.0, "kept guard span replaced by LTS1");
        job.size = Fft256;
        job.guard = 128;
        job.cp = 64;
        job.copy_at = 16;
        job.flag_mode = FlagsPreamble;
        jobs.push_back(job);

        // Copies of the LTS at 0.7 times its amplitude on three delays 96 samples into LTS1, through
        // the same two paths: their span holds about 1.5 times the LTS1 span's sum and half its
        // largest result
        job.copy_at = -1;
        job.late_copy_at = 96;
        job.late_copy_gain = 0.7;
        job.late_copy_paths = 3;
        job.label = "kept LTS1 span kept against a larger sum of weaker results";
        jobs.push_back(job);

        // One copy at 1.2 times the amplitude holds the larger single result and replaces it
        job.late_copy_gain = 1.2;
        job.late_copy_paths = 1;
        job.expect_late_copy = 1'b1;
        job.label = "kept LTS1 span replaced by a stronger copy";
        jobs.push_back(job);
      end
      "not_confirmed": jobs.push_back(new_job(JobNotConfirmed, Fft128, "not confirmed"));
      "no_lts": begin
        jobs.push_back(new_job(JobNoLts, Fft128, "no LTS"));
        job = new_job(JobMissedLts1, Fft256, "missed LTS1");
        jobs.push_back(job);
      end
      "candidate": begin
        job = new_job(JobCandidate, Fft128, "candidate +0.012");
        job.offset = 0.012;
        jobs.push_back(job);
        job = new_job(JobCandidate, Fft128, "candidate -0.014");
        job.offset = -0.014;
        jobs.push_back(job);
        job = new_job(JobCandidate, Fft128, "candidate +0.008 at 3 dB");
        job.offset = 0.008;
        job.snr_db = 3.0;
        jobs.push_back(job);
        job = new_job(JobCandidate, Fft128, "candidate on noise");
        job.offset = 0.012;
        job.with_packet = 1'b0;
        jobs.push_back(job);
        job = new_job(JobCandidate, Fft128, "candidate on the current packet");
        jobs.push_back(job);
        job = new_job(JobTrainCandidate, Fft128, "candidate after the window");
        job.lts_taps = 32;
        jobs.push_back(job);
        job = new_job(JobTrainCandidate, Fft128, "candidate on one period after the window");
        job.lts_taps = 32;
        job.second_periods = 1;
        jobs.push_back(job);
        job = new_job(JobTrainCandidate, Fft128, "candidate on two periods after the window");
        job.lts_taps = 32;
        job.second_periods = 2;
        jobs.push_back(job);
        job = new_job(JobCandidate, Fft128, "candidate +0.012 unrotated");
        job.offset = 0.012;
        job.rotate = 1'b0;
        jobs.push_back(job);
      end
      "candidate_step": begin
        // CONFIRM_PERIODS 3 and a step held busy for 201 samples from 24 results after the pulse, so
        // that the count ends inside the untested stretch
        job = new_job(JobStepCandidate, Fft1024, "candidate across a step");
        job.periods = 6;
        job.confirm = 3;
        job.busy_from = 400;
        job.busy_to = 600;
        jobs.push_back(job);
        job.label = "candidate on noise across a step";
        job.with_packet = 1'b0;
        jobs.push_back(job);
      end
      default: begin
        $display("FAIL finetime: unknown case %s", name);
        $fatal(1);
      end
    endcase
  endtask

  initial begin
    string name;
    if (!$value$plusargs("case=%s", name)) begin
      name = "timing128";
    end
    add_case(name);
    cfg_ft = '0;
    cfg_ft_size = Fft128;
    cfg_ft_lag = 8'd64;
    cfg_ft_det_window = 8'd32;
    cfg_ft_agc_settle = 12'd32;
    size_n = 128;
    lag = 64;
    cfg_ft_sp_taps = '0;
    cfg_ft_lts_taps = '0;
    derot_ft_sample = '0;
    ing_ft_sample = '0;
    read_valid_q = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    $display("finetime: case %s, %0d packets", name, jobs.size());
    foreach (jobs[index]) begin
      int candidate_at;
      candidate_at = prepare_job(jobs[index]);
      send_stream(candidate_at);
      evaluate_job(jobs[index]);
    end
    if (failures != 0) begin
      $display("FAIL finetime: %0d checks failed in case %s", failures, name);
      $fatal(1);
    end
    $display("PASS finetime");
    $finish;
  end

endmodule
