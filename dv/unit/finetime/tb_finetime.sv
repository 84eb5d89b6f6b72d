// Fine timing testbench

module tb_finetime;
  import mgo_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int MaxSamples = 8192;
  localparam int WatchdogCycles = 2_000_000;
  localparam int Amplitude = 2000;
  localparam int SpPeriod = 64;
  localparam int SpPeriods = 16;
  localparam int LtsTaps = 64;
  localparam int PeakHold = 16;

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
  tap_t          [   NumTaps-1:0] cfg_ft_sp_taps;
  tap_t          [   NumTaps-1:0] cfg_ft_lts_taps;
  logic                           derot_ft_sample_valid = 1'b0;
  dsample_t                       derot_ft_sample;
  freq_t                          derot_ft_freq = '0;
  logic          [PowerWidth-1:0] ing_ft_power = '0;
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
  logic                           ft_x_window_valid;
  sample_index_t                  ft_x_window_start;
  logic                           ft_fft_delay_req;
  bin_t                           ft_fft_delay_addr;
  logic                           fft_ft_delay_valid;
  cplx16_t                        fft_ft_delay_data;
  logic                           ft_x_fine_valid;
  freq_t                          ft_x_fine_freq;
  logic          [NoiseWidth-1:0] ft_x_noise;

  mgo_finetime dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_ft                  (cfg_ft),
      .cfg_ft_size             (cfg_ft_size),
      .cfg_ft_sp_taps          (cfg_ft_sp_taps),
      .cfg_ft_lts_taps         (cfg_ft_lts_taps),
      .derot_ft_sample_valid   (derot_ft_sample_valid),
      .derot_ft_sample         (derot_ft_sample),
      .derot_ft_freq           (derot_ft_freq),
      .ing_ft_power            (ing_ft_power),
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
      .ft_x_window_valid       (ft_x_window_valid),
      .ft_x_window_start       (ft_x_window_start),
      .ft_fft_delay_req        (ft_fft_delay_req),
      .ft_fft_delay_addr       (ft_fft_delay_addr),
      .fft_ft_delay_valid      (fft_ft_delay_valid),
      .fft_ft_delay_data       (fft_ft_delay_data),
      .ft_x_fine_valid         (ft_x_fine_valid),
      .ft_x_fine_freq          (ft_x_fine_freq),
      .ft_x_noise              (ft_x_noise)
  );

  // Stream and reference sequences
  real                              sp_re              [  SpPeriod];
  real                              sp_im              [  SpPeriod];
  real                              lts_re             [      NMax];
  real                              lts_im             [      NMax];
  real                              cand_re            [      NMax];
  real                              cand_im            [      NMax];
  cplx16_t                          stream             [MaxSamples];
  real                              tx_re              [MaxSamples];
  real                              tx_im              [MaxSamples];
  int                               stream_len;
  int                               sent;
  int                               strobe_cycle       [MaxSamples];

  // Observed events
  int                               window_count;
  int                               window_sample;
  sample_index_t                    window_start;
  int                               confirm_count;
  int                               confirm_sample;
  int                               peak_count;
  int                               last_peak_sample;
  int                               abort_count;
  cause_e                           abort_cause;
  int                               abort_sample;
  int                               fine_count;
  freq_t                            fine_freq;
  logic          [  NoiseWidth-1:0] fine_noise;
  int                               cand_confirm_count;
  int                               cand_fail_count;
  int                               cand_sample;
  int                               request_count;
  int                               request_errors;
  int                               failures = 0;

  // Capture buffer A, written circularly until the end of LTS1
  cplx16_t                          buffer_a           [      NMax];
  int                               size_n;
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

  // Record unit events against the samples sent so far
  always @(posedge clk) begin
    if (rst_n) begin
      if (ft_x_window_valid) begin
        window_count++;
        window_sample = sent;
        window_start  = ft_x_window_start;
        $display("finetime: window start %0d decided after %0d samples", ft_x_window_start, sent);
      end
      if (ft_seq_confirm) begin
        confirm_count++;
        confirm_sample = sent;
      end
      if (ft_x_sp_peak) begin
        peak_count++;
        last_peak_sample = sent;
      end
      if (ft_seq_abort) begin
        abort_count++;
        abort_cause  = ft_seq_abort_cause;
        abort_sample = sent;
        $display("finetime: abort %s after %0d samples", ft_seq_abort_cause.name(), sent);
      end
      if (ft_x_fine_valid) begin
        fine_count++;
        fine_freq  = ft_x_fine_freq;
        fine_noise = ft_x_noise;
      end
      if (ft_seq_candidate_confirm) begin
        cand_confirm_count++;
        cand_sample = sent;
      end
      if (ft_seq_candidate_fail) begin
        cand_fail_count++;
        cand_sample = sent;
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

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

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

  // Largest sidelobe of the head correlation before and after the peak
  function automatic real head_sidelobe(int n, int guard, int lags, int taps);
    real worst;
    worst = 0.0;
    for (int lag = -lags; lag <= lags; lag++) begin
      real acc_re;
      real acc_im;
      if (lag == 0) continue;
      acc_re = 0.0;
      acc_im = 0.0;
      for (int tap = 0; tap < taps; tap++) begin
        int  position;
        real x_re;
        real x_im;
        position = lag + tap;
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

  // Pick preamble sequences and load the taps
  function automatic void make_sequences(int n, int guard, int lags, int taps);
    real best;
    best = 1.0;
    for (int index = 0; index < taps; index++) begin
      sp_re[index] = qpsk();
      sp_im[index] = qpsk();
      cfg_ft_sp_taps[index].re = 4'(quantize_tap(sp_re[index]));
      cfg_ft_sp_taps[index].im = 4'(quantize_tap(sp_im[index]));
    end
    // Keep the best of a few random LTS draws, stopping early once the sidelobes are low.
    for (int attempt = 0; attempt < 40 && best >= 0.2; attempt++) begin
      real side;
      for (int index = 0; index < n; index++) begin
        cand_re[index] = qpsk();
        cand_im[index] = qpsk();
      end
      side = head_sidelobe(n, guard, lags, taps);
      if (side < best) begin
        best = side;
        for (int index = 0; index < n; index++) begin
          lts_re[index] = cand_re[index];
          lts_im[index] = cand_im[index];
        end
      end
    end
    $display("finetime: LTS head sidelobe %0.3f of the peak within %0d lags", best, lags);
    for (int index = 0; index < taps; index++) begin
      cfg_ft_lts_taps[index].re = 4'(quantize_tap(lts_re[index]));
      cfg_ft_lts_taps[index].im = 4'(quantize_tap(lts_im[index]));
    end
  endfunction

  // Configure one FFT size
  function automatic void configure(fft_size_e size, int depth, int advance, real edge_fraction);
    cfg_ft_size = size;
    size_n = 128 << size;
    cfg_ft.sp_taps = 7'(SpPeriod);
    cfg_ft.lts_taps = 7'(LtsTaps);
    cfg_ft.confirm_periods = 5'd4;
    cfg_ft.edge_fraction = 8'(int'(edge_fraction * 256.0));
    cfg_ft.history_depth = 6'(depth);
    cfg_ft.timing_advance = 6'(advance);
    cfg_ft.search_timeout = 16'(size_n / 4 + size_n + 64);
    if (LtsTaps + PeakHold + depth + advance >= size_n - 16) begin
      $display("FAIL finetime: configuration breaks the timing rule");
      $fatal(1);
    end
  endfunction

  function automatic void set_thresholds();
    // A quarter of the matched full-power correlation, 16 times the noise floor at 64 taps
    cfg_ft.sp_threshold  = 16'(16384);
    cfg_ft.lts_threshold = 16'(16384);
  endfunction

  // Build a packet through a channel: paths (gain, delay), offset in turns per sample, SNR in dB
  function automatic void build_stream(int pre, bit with_sp, bit with_lts, int guard, real gain0,
                                       real gain1, int delay1, real offset, real snr_db, int total,
                                       int second_sp = -1);
    real noise_rms;
    real power;
    int  at;
    for (int index = 0; index < total; index++) begin
      tx_re[index] = 0.0;
      tx_im[index] = 0.0;
    end
    at = pre;
    if (with_sp) begin
      for (int index = 0; index < SpPeriods * SpPeriod; index++) begin
        tx_re[at] = sp_re[index%SpPeriod];
        tx_im[at] = sp_im[index%SpPeriod];
        at++;
      end
    end
    if (with_lts) begin
      for (int index = 0; index < guard + 2 * size_n; index++) begin
        int position;
        position  = (index - guard + 2 * size_n) % size_n;
        tx_re[at] = lts_re[position];
        tx_im[at] = lts_im[position];
        at++;
      end
      while (at < total) begin
        tx_re[at] = qpsk();
        tx_im[at] = qpsk();
        at++;
      end
    end
    if (second_sp >= 0) begin
      for (int index = 0; index < SpPeriods * SpPeriod && second_sp + index < total; index++) begin
        tx_re[second_sp+index] = sp_re[index%SpPeriod];
        tx_im[second_sp+index] = sp_im[index%SpPeriod];
      end
    end
    noise_rms = $sqrt((gain0 * gain0 + gain1 * gain1) / $pow(10.0, snr_db / 10.0) / 2.0);
    if (!with_sp && !with_lts) begin
      noise_rms = $sqrt(0.5);
    end
    power = 0.0;
    for (int index = 0; index < total; index++) begin
      real y_re;
      real y_im;
      real rot_re;
      real rot_im;
      y_re = gain0 * tx_re[index];
      y_im = gain0 * tx_im[index];
      if (index >= delay1) begin
        y_re += gain1 * tx_re[index-delay1];
        y_im += gain1 * tx_im[index-delay1];
      end
      rot_re = y_re * $cos(2.0 * Pi * offset * index) - y_im * $sin(2.0 * Pi * offset * index);
      rot_im = y_re * $sin(2.0 * Pi * offset * index) + y_im * $cos(2.0 * Pi * offset * index);
      rot_re = (rot_re + noise_rms * gauss()) * Amplitude;
      rot_im = (rot_im + noise_rms * gauss()) * Amplitude;
      stream[index].re = 16'(int'($floor(rot_re + 0.5)));
      stream[index].im = 16'(int'($floor(rot_im + 0.5)));
      power += rot_re * rot_re + rot_im * rot_im;
    end
    stream_len   = total;
    ing_ft_power = PowerWidth'(int'(power / total));
  endfunction

  // Clear the event record
  function automatic void clear_events();
    window_count = 0;
    window_start = '0;
    confirm_count = 0;
    peak_count = 0;
    abort_count = 0;
    fine_count = 0;
    cand_confirm_count = 0;
    cand_fail_count = 0;
    request_count = 0;
    request_errors = 0;
    sent = 0;
  endfunction

  // Start the unit and stream the packet at one sample per 8 to 10 cycles
  task automatic send_stream(int candidate_at);
    @(posedge clk);
    #1;
    seq_ft_start <= 1'b1;
    @(posedge clk);
    #1;
    seq_ft_start <= 1'b0;
    for (int index = 0; index < stream_len; index++) begin
      derot_ft_sample_valid <= 1'b1;
      derot_ft_sample.index <= sample_index_t'(index);
      derot_ft_sample.value <= stream[index];
      seq_ft_candidate <= (index == candidate_at);
      strobe_cycle[index] = cycle;
      @(posedge clk);
      #1;
      sent = index + 1;
      derot_ft_sample_valid <= 1'b0;
      seq_ft_candidate <= 1'b0;
      repeat (7 + $urandom_range(0, 2)) @(posedge clk);
      #1;
      if (index % 1000 == 999) begin
        $display("finetime: %0d samples sent", index + 1);
      end
    end
    repeat (200) @(posedge clk);
    #1;
    seq_ft_stop <= 1'b1;
    @(posedge clk);
    #1;
    seq_ft_stop <= 1'b0;
  endtask

  function automatic void check(bit condition, string message);
    if (!condition) begin
      $display("finetime: check failed: %s", message);
      failures++;
    end
  endfunction

  // Model of the fine estimate over the decided window, in double precision
  function automatic void check_fine(real offset, string label);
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
      r1_re = real'(stream[s+k].re);
      r1_im = real'(stream[s+k].im);
      r2_re = real'(stream[s+size_n+k].re);
      r2_im = real'(stream[s+size_n+k].im);
      c_re += r2_re * r1_re + r2_im * r1_im;
      c_im += r2_im * r1_re - r2_re * r1_im;
      p1 += r1_re * r1_re + r1_im * r1_im;
      p2 += r2_re * r2_re + r2_im * r2_im;
    end
    model_freq = $atan2(c_im, c_re) / (2.0 * Pi * size_n) * 4294967296.0;
    model_noise = (p1 + p2 - 2.0 * $sqrt(c_re * c_re + c_im * c_im)) / (2.0 * size_n);
    rtl_freq = real'(fine_freq);
    freq_tolerance = 8.0 * 4096.0 / size_n;
    noise_tolerance = 0.02 * model_noise + (p1 + p2) / (2.0 * size_n) * 3.0e-5 + 2.0;
    $display("finetime: %s fine %0d (model %0.1f, true %0.1f), noise %0d (model %0.1f)", label,
             fine_freq, model_freq, offset * 4294967296.0, fine_noise, model_noise);
    check(fine_count == 1, $sformatf("%s: %0d fine results", label, fine_count));
    check(request_count == size_n && request_errors == 0, $sformatf(
          "%s: %0d delay reads, %0d wrong", label, request_count, request_errors));
    check(absolute(rtl_freq - model_freq) <= freq_tolerance, $sformatf(
          "%s: fine frequency off the model by %0.1f", label, rtl_freq - model_freq));
    check(absolute(real'(fine_noise) - model_noise) <= noise_tolerance, $sformatf(
          "%s: noise off the model by %0.1f", label, real'(fine_noise) - model_noise));
  endfunction

  // One packet of a case
  typedef enum {
    JobTiming,
    JobNotConfirmed,
    JobNoLts,
    JobCandidate,
    JobTrainCandidate
  } job_kind_e;

  typedef struct {
    job_kind_e kind;
    fft_size_e size;
    int        depth;
    int        advance;
    real       offset;
    real       snr_db;
    bit        with_packet;
    bit        rotate;
    int        lts_threshold;
    int        lts_taps;
    string     label;
  } job_t;

  job_t jobs[$];
  int job_lts1;
  int job_second_sp;
  int tap_count;

  function automatic void add_job(job_kind_e kind, fft_size_e size, int depth, int advance,
                                  real offset, real snr_db, bit with_packet, string label,
                                  bit rotate = 1'b1, int lts_threshold = 16384,
                                  int lts_taps = LtsTaps);
    job_t job;
    job.kind = kind;
    job.size = size;
    job.depth = depth;
    job.advance = advance;
    job.offset = offset;
    job.snr_db = snr_db;
    job.with_packet = with_packet;
    job.rotate = rotate;
    job.lts_threshold = lts_threshold;
    job.lts_taps = lts_taps;
    job.label = label;
    jobs.push_back(job);
  endfunction

  // Build the stream of a job and return the sample that carries the candidate pulse
  function automatic int prepare_job(job_t job);
    int guard;
    int pre;
    configure(job.size, job.depth, job.advance, 0.5);
    guard = size_n / 4;
    make_sequences(size_n, guard, job.depth + 8, tap_count);
    set_thresholds();
    cfg_ft.lts_threshold = 16'(job.lts_threshold);
    cfg_ft.lts_taps = 7'(job.lts_taps);
    clear_events();
    case (job.kind)
      JobTiming: begin
        // Two paths, the later one stronger
        pre = 40;
        job_lts1 = pre + SpPeriods * SpPeriod + guard;
        build_stream(pre, 1'b1, 1'b1, guard, 0.8, 1.0, 4, job.offset, job.snr_db,
                     job_lts1 + 3 * size_n);
        return -1;
      end
      JobTrainCandidate: begin
        // A second preamble at the same offset follows the training field
        pre = 40;
        job_lts1 = pre + SpPeriods * SpPeriod + guard;
        job_second_sp = job_lts1 + 2 * size_n + 64;
        build_stream(pre, 1'b1, 1'b1, guard, 0.8, 1.0, 4, job.offset, job.snr_db,
                     job_second_sp + 4 * SpPeriod, job_second_sp);
        return job_second_sp - 20;
      end
      JobNotConfirmed: begin
        build_stream(0, 1'b0, 1'b0, 0, 1.0, 0.0, 0, 0.0, 0.0, 600);
        return -1;
      end
      JobNoLts: begin
        build_stream(40, 1'b1, 1'b0, 0, 1.0, 0.0, 0, 0.0, 20.0, 40 + SpPeriods * SpPeriod + 600);
        return -1;
      end
      default: begin
        // The derotator runs at one offset, the new packet sits at another
        derot_ft_freq = freq_t'(longint'($floor(-0.0011 * 4294967296.0)));
        det_ft_coarse_freq = job.rotate ?
            freq_t'(longint'($floor((job.offset - 0.0011) * 4294967296.0))) : derot_ft_freq;
        // With no offset the preamble comes early, while the current packet still waits for it.
        pre = (job.offset == 0.0) ? 100 : 200;
        build_stream(pre, job.with_packet, 1'b0, 0, 1.0, 0.0, 0, job.offset, job.snr_db,
                     pre + SpPeriods * SpPeriod);
        return 120;
      end
    endcase
  endfunction

  // Judge a job against the channel geometry and the model
  function automatic void evaluate_job(job_t job);
    int timeout;
    case (job.kind)
      JobTiming: begin
        $display("finetime: %s LTS1 first path at %0d, %0d SP peaks", job.label, job_lts1,
                 peak_count);
        check(confirm_count == 1, $sformatf("%s: %0d confirms", job.label, confirm_count));
        check(abort_count == 0, $sformatf("%s: %0d aborts", job.label, abort_count));
        check(window_count == 1, $sformatf("%s: %0d windows", job.label, window_count));
        check(int'(window_start) == job_lts1 - job.advance, $sformatf(
              "%s: window start %0d, expected %0d", job.label, window_start, job_lts1 - job.advance
              ));
        check(window_count == 1 && window_sample <= int'(window_start) + size_n - 1, $sformatf(
              "%s: window decided after %0d samples, deadline %0d",
              job.label,
              window_sample,
              int'(window_start) + size_n - 1
              ));
        check_fine(job.offset, job.label);
      end
      JobTrainCandidate: begin
        $display("finetime: %s window %0d, candidate answered after %0d samples", job.label,
                 window_start, cand_sample);
        check(window_count == 1 && int'(window_start) == job_lts1 - job.advance, $sformatf(
              "%s: window start %0d, expected %0d", job.label, window_start, job_lts1 - job.advance
              ));
        check(cand_confirm_count == 1 && cand_fail_count == 0, $sformatf(
              "%s: candidate not confirmed", job.label));
        check(cand_sample > job_second_sp && cand_sample < job_second_sp + 3 * SpPeriod, $sformatf(
              "%s: candidate answered after %0d samples", job.label, cand_sample));
      end
      JobNotConfirmed: begin
        check(confirm_count == 0 && window_count == 0, "not confirmed: confirm or window on noise");
        check(abort_count == 1 && abort_cause == CauseNotConfirmed, "not confirmed: no abort");
        check(abort_sample >= 4 * SpPeriod && abort_sample <= 4 * SpPeriod + 4, $sformatf(
              "not confirmed: abort after %0d samples, expected %0d", abort_sample, 4 * SpPeriod));
      end
      JobNoLts: begin
        timeout = int'(cfg_ft.search_timeout);
        check(confirm_count == 1, "no LTS: not confirmed");
        check(window_count == 0, "no LTS: window decided");
        check(abort_count == 1 && abort_cause == CauseNoLts, "no LTS: no abort");
        check(
            abort_sample >= last_peak_sample + timeout - 2 &&
              abort_sample <= last_peak_sample + timeout + 4,
            $sformatf(
            "no LTS: abort after %0d samples, last peak at %0d, timeout %0d",
            abort_sample,
            last_peak_sample,
            timeout
            ));
      end
      default: begin
        $display("finetime: %s answered after %0d samples", job.label, cand_sample);
        check(cand_confirm_count + cand_fail_count == 1, $sformatf(
              "%s: %0d candidate answers", job.label, cand_confirm_count + cand_fail_count));
        if (job.with_packet && job.rotate && job.offset == 0.0) begin
          // The current packet confirms on the preamble and keeps it
          check(cand_fail_count == 1, $sformatf(
                "%s: candidate confirmed on the current packet", job.label));
          check(confirm_count == 1, $sformatf("%s: current packet not confirmed", job.label));
        end else if (job.with_packet && job.rotate) begin
          check(cand_confirm_count == 1, $sformatf("%s: candidate failed", job.label));
          check(cand_sample > 200 && cand_sample < 200 + 3 * SpPeriod, $sformatf(
                "%s: candidate answered after %0d samples", job.label, cand_sample));
        end else begin
          check(cand_fail_count == 1, $sformatf(
                "%s: candidate confirmed with no packet at that offset", job.label));
          check(cand_sample >= 120 + 4 * SpPeriod - 4 && cand_sample <= 120 + 4 * SpPeriod + 4,
                $sformatf("%s: candidate failed after %0d samples", job.label, cand_sample));
        end
        derot_ft_freq = '0;
        det_ft_coarse_freq = '0;
      end
    endcase
  endfunction

  initial begin
    string name;
    if (!$value$plusargs("case=%s", name)) begin
      name = "timing128";
    end
    // A run-time tap count keeps the sequence loops rolled.
    tap_count = SpPeriod;
    case (name)
      "timing128": begin
        add_job(JobTiming, Fft128, 8, 8, 0.0, 20.0, 1'b1, "N=128 two-path");
        add_job(JobTiming, Fft128, 12, 4, 0.2 / 128.0, 20.0, 1'b1, "N=128 two-path offset");
        // A low LTS threshold lets the LTS head cross it inside the short preamble.
        add_job(JobTiming, Fft128, 8, 8, 0.0, 20.0, 1'b1, "N=128 low LTS threshold", 1'b1, 3277);
        // With 32 LTS taps the head also fits between two short-preamble peaks.
        add_job(JobTiming, Fft128, 8, 8, 0.0, 20.0, 1'b1, "N=128 M=32 low LTS threshold", 1'b1,
                3277, 32);
      end
      "timing1024": begin
        add_job(JobTiming, Fft1024, 32, 16, 0.0, 20.0, 1'b1, "N=1024 two-path");
        add_job(JobTiming, Fft1024, 16, 24, -0.3 / 1024.0, 20.0, 1'b1, "N=1024 two-path offset");
      end
      "fine": begin
        add_job(JobTiming, Fft128, 8, 8, 0.1 / 128.0, 30.0, 1'b1, "N=128 30 dB +0.1 bin");
        add_job(JobTiming, Fft128, 8, 8, -0.4 / 128.0, 10.0, 1'b1, "N=128 10 dB -0.4 bin");
        add_job(JobTiming, Fft256, 8, 8, 0.3 / 256.0, 20.0, 1'b1, "N=256 20 dB +0.3 bin");
        add_job(JobTiming, Fft1024, 16, 16, 0.45 / 1024.0, 10.0, 1'b1, "N=1024 10 dB +0.45 bin");
      end
      "not_confirmed": add_job(JobNotConfirmed, Fft128, 8, 8, 0.0, 0.0, 1'b0, "not confirmed");
      "no_lts": add_job(JobNoLts, Fft128, 8, 8, 0.0, 20.0, 1'b1, "no LTS");
      "candidate": begin
        add_job(JobCandidate, Fft128, 8, 8, 0.012, 20.0, 1'b1, "candidate +0.012");
        add_job(JobCandidate, Fft128, 8, 8, -0.014, 20.0, 1'b1, "candidate -0.014");
        add_job(JobCandidate, Fft128, 8, 8, 0.003, 3.0, 1'b1, "candidate +0.003 at 3 dB");
        add_job(JobCandidate, Fft128, 8, 8, 0.012, 20.0, 1'b0, "candidate on noise");
        add_job(JobCandidate, Fft128, 8, 8, 0.0, 20.0, 1'b1, "candidate on the current packet");
        add_job(JobTrainCandidate, Fft128, 8, 8, 0.0, 20.0, 1'b1, "candidate after the window");
        add_job(JobCandidate, Fft128, 8, 8, 0.012, 20.0, 1'b1, "candidate +0.012 unrotated", 1'b0);
      end
      default: begin
        $display("FAIL finetime: unknown case %s", name);
        $fatal(1);
      end
    endcase
    cfg_ft = '0;
    cfg_ft_size = Fft128;
    size_n = 128;
    cfg_ft_sp_taps = '0;
    cfg_ft_lts_taps = '0;
    derot_ft_sample = '0;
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
