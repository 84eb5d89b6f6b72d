// Pilot tracking testbench

module tb_pilot;
  import mgo_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real Two32 = 4294967296.0;
  localparam int WatchdogCycles = 2000000;
  localparam int FinalLatency = 15;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  int                              cycle = 0;

  pilot_cfg_t                      cfg_pilot;
  fft_size_e                       cfg_pilot_size;
  logic                            eq_pilot_valid;
  cplx16_t                         eq_pilot_c;
  tone_index_t                     eq_pilot_tone;
  logic                            eq_pilot_last;
  logic                            eq_pilot_pass;
  logic        [SymCountWidth-1:0] eq_pilot_symbol;
  pkt_id_t                         eq_pilot_pkt;
  logic                            pilot_eq_result_valid;
  logic                            pilot_eq_again;
  phase_t                          pilot_eq_theta0;
  phase_t                          pilot_eq_theta1;
  logic                            pilot_derot_track_valid;
  pkt_id_t                         pilot_derot_track_pkt;
  freq_t                           pilot_derot_track_freq;
  phase_t                          pilot_derot_track_phase;
  logic                            pilot_fft_adjust_valid;
  pkt_id_t                         pilot_fft_adjust_pkt;
  logic                            pilot_fft_adjust_late;
  logic                            pilot_x_busy;

  // Pilot set of the current symbol
  int                              num_pilots;
  int                              size_n;
  int                              pilot_tone              [NumPilotsMax];
  cplx16_t                         pilot_c                 [NumPilotsMax];
  int                              failures = 0;

  // Loop outputs seen since the last symbol
  int                              track_count;
  int                              adjust_count;
  real                             track_freq;
  real                             track_step;
  int                              adjust_dir;
  pkt_id_t                         loop_pkt;

  // Results and multiplier stalls seen at any time
  int                              result_count;
  bit                              result_again;
  real                             result_theta0;
  real                             result_theta1;
  int                              stall_count;

  always #5 clk = !clk;

  // Gate the unit clock as the receiver core does
  logic unit_clk;

  mgo_clock_gate u_gate (
      .clk    (clk),
      .en     (pilot_x_busy | eq_pilot_valid),
      .test_en(1'b0),
      .gclk   (unit_clk)
  );

  mgo_pilot dut (
      .clk(unit_clk),
      .*
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL pilot: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (pilot_eq_result_valid) begin
      result_count  <= result_count + 1;
      result_again  <= pilot_eq_again;
      result_theta0 <= real'(pilot_eq_theta0) / Two32;
      result_theta1 <= real'(pilot_eq_theta1) / Two32;
    end
    if (dut.loop_mul_want && dut.pilot_valid_q1) begin
      stall_count <= stall_count + 1;
    end
  end

  always @(posedge clk) begin
    if (pilot_derot_track_valid) begin
      track_count <= track_count + 1;
      track_freq  <= real'(pilot_derot_track_freq) / Two32;
      track_step  <= real'(pilot_derot_track_phase) / Two32;
      loop_pkt    <= pilot_derot_track_pkt;
    end
    if (pilot_fft_adjust_valid) begin
      adjust_count <= adjust_count + 1;
      adjust_dir   <= pilot_fft_adjust_late ? 1 : -1;
      if (pilot_fft_adjust_pkt != pilot_derot_track_pkt || !pilot_derot_track_valid) begin
        $display("pilot: adjust without its tracking update");
        failures++;
      end
    end
  end

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Wrap a phase in turns to [-0.5, 0.5)
  function automatic real wrap(real turns);
    return turns - $floor(turns + 0.5);
  endfunction

  function automatic int clamp16(real value);
    int rounded;
    rounded = int'(value);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  // Double-precision model of the estimator and both loops
  real model_drift;
  real model_rate;
  real model_freq;
  real model_step;
  int  model_pending;
  real model_theta0;
  real model_theta1;
  real model_residual;

  task automatic model_reset();
    model_drift   = 0.0;
    model_rate    = 0.0;
    model_freq    = 0.0;
    model_step    = 0.0;
    model_pending = 0;
  endtask

  // Sum of the pilots rotated by -slope * k turns
  function automatic void rotated_sum(real slope, int first, int count, output real re,
                                      output real im);
    re = 0.0;
    im = 0.0;
    for (int index = first; index < first + count; index++) begin
      real angle;
      angle = -2.0 * Pi * slope * real'(pilot_tone[index]);
      re += real'(pilot_c[index].re) * $cos(angle) - real'(pilot_c[index].im) * $sin(angle);
      im += real'(pilot_c[index].re) * $sin(angle) + real'(pilot_c[index].im) * $cos(angle);
    end
  endfunction

  task automatic model_symbol();
    int  half;
    real low_re;
    real low_im;
    real up_re;
    real up_im;
    real all_re;
    real all_im;
    real low_mean;
    real up_mean;
    real error_timing;
    real forecast;
    int  spread;
    half = num_pilots / 2;

    // First pass, predicted slope removed
    rotated_sum(-model_drift / real'(size_n), 0, half, low_re, low_im);
    rotated_sum(-model_drift / real'(size_n), num_pilots - half, half, up_re, up_im);
    low_mean = 0.0;
    up_mean  = 0.0;
    spread   = 0;
    for (int index = 0; index < half; index++) begin
      low_mean += real'(pilot_tone[index]) / real'(half);
      up_mean += real'(pilot_tone[num_pilots-half+index]) / real'(half);
      spread += pilot_tone[num_pilots-half+index] - pilot_tone[index];
    end

    // No halves, or a tone spread below the half count, gives no residual
    model_residual = half > 0 && spread >= half ?
        wrap(($atan2(up_im, up_re) - $atan2(low_im, low_re)) / (2.0 * Pi)) / (up_mean - low_mean) :
        0.0;
    model_theta1 = -model_drift / real'(size_n) + model_residual;

    // Second pass, full slope removed
    rotated_sum(model_theta1, 0, num_pilots, all_re, all_im);
    model_theta0 = $atan2(all_im, all_re) / (2.0 * Pi);

    // Timing branch in samples
    error_timing = -model_residual * real'(size_n);
    model_rate += real'(cfg_pilot.timing_ki) / 2048.0 * error_timing;
    model_drift = model_drift + model_rate + real'(cfg_pilot.timing_kp) / 256.0 * error_timing -
        real'(model_pending);
    forecast = model_drift + model_rate;
    model_pending = forecast > 0.5 ? 1 : (forecast < -0.5 ? -1 : 0);

    // Carrier branch
    model_freq += real'(cfg_pilot.carrier_ki) / 2048.0 * model_theta0 / real'(size_n);
    model_step = real'(cfg_pilot.carrier_kp) / 256.0 * model_theta0;
  endtask

  // Send one pass of pilots, with idle cycles between some of them
  task automatic send_pass(input bit pass, input int symbol, input pkt_id_t pkt, input bit gaps,
                           input int cut = 0);
    for (int index = 0; index < (cut > 0 ? cut : num_pilots); index++) begin
      eq_pilot_valid  <= 1'b1;
      eq_pilot_c      <= pilot_c[index];
      eq_pilot_tone   <= tone_index_t'(pilot_tone[index]);
      eq_pilot_last   <= cut == 0 && index == num_pilots - 1;
      eq_pilot_pass   <= pass;
      eq_pilot_symbol <= SymCountWidth'(symbol);
      eq_pilot_pkt    <= pkt;
      @(posedge clk);
      if (gaps && $urandom_range(0, 3) == 0) begin
        eq_pilot_valid <= 1'b0;
        eq_pilot_c     <= cplx16_t'('x);
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
    eq_pilot_valid <= 1'b0;
    eq_pilot_c     <= cplx16_t'('x);
    eq_pilot_tone  <= tone_index_t'('x);
  endtask

  task automatic wait_result(output bit again, output real theta0, output real theta1,
                             output int latency);
    latency = 0;
    while (!pilot_eq_result_valid) begin
      @(posedge clk);
      latency++;
    end
    again  = pilot_eq_again;
    theta0 = real'(pilot_eq_theta0) / Two32;
    theta1 = real'(pilot_eq_theta1) / Two32;
    @(posedge clk);
  endtask

  // Both passes of one symbol; returns the final estimates
  task automatic run_symbol(input int symbol, input pkt_id_t pkt, output real theta0,
                            output real theta1);
    bit  again;
    real unused0;
    real unused1;
    int  latency0;
    int  latency1;
    int  tracks_before;
    tracks_before = track_count;
    send_pass(1'b0, symbol, pkt, symbol % 3 == 1);
    wait_result(again, unused0, unused1, latency0);
    if (!again) begin
      $display("pilot: symbol %0d first pass did not ask for a second", symbol);
      failures++;
    end
    repeat ($urandom_range(2, 6)) @(posedge clk);
    send_pass(1'b1, symbol, pkt, 1'b0);
    wait_result(again, theta0, theta1, latency1);
    if (again) begin
      $display("pilot: symbol %0d second pass asked for a third", symbol);
      failures++;
    end
    repeat (8) @(posedge clk);
    if (track_count != tracks_before + 1 || loop_pkt != pkt) begin
      $display("pilot: symbol %0d gave %0d tracking updates", symbol, track_count - tracks_before);
      failures++;
    end
    if (symbol == 0 && pkt == 0) begin
      $display("pilot: result %0d and %0d cycles after the last pilot of each pass", latency0,
               latency1);
    end
  endtask

  // Comb of pilots spaced by eight tones
  task automatic set_pilots(input fft_size_e size, input int count);
    size_n = 128 << size;
    num_pilots = count;
    cfg_pilot_size = size;
    cfg_pilot.num_pilots = 8'(count);
    for (int index = 0; index < count; index++) begin
      pilot_tone[index] = -(count * 8) / 2 + 4 + 8 * index;
    end
  endtask

  // Pilots for a given phase, delay and SNR per pilot
  task automatic make_pilots(input real phase, input real delay, input real snr_db,
                             input real amplitude);
    real sigma;
    sigma = amplitude / $sqrt(2.0 * (10.0 ** (snr_db / 10.0)));
    for (int index = 0; index < num_pilots; index++) begin
      real angle;
      angle = 2.0 * Pi * (phase - delay * real'(pilot_tone[index]) / real'(size_n));
      pilot_c[index].re = 16'(clamp16(amplitude * $cos(angle) + sigma * gauss()));
      pilot_c[index].im = 16'(clamp16(amplitude * $sin(angle) + sigma * gauss()));
    end
  endtask

  // Compare one symbol with the model
  task automatic compare(input string name, input int symbol, input real theta0, input real theta1);
    real error0;
    real error_edge;
    real leverage;
    int  half;

    // Three angle LSBs of each half sum, scaled from the half distance to the band edge
    half = num_pilots / 2;
    leverage = 0.0;
    for (int index = 0; index < half; index++) begin
      leverage += real'(pilot_tone[num_pilots-half+index] - pilot_tone[index]) / real'(half);
    end
    leverage = half > 0 ? real'(size_n) / 2.0 / leverage : 0.0;
    error0 = abs_real(wrap(theta0 - model_theta0));
    error_edge = abs_real(theta1 - model_theta1) * real'(size_n) / 2.0;
    if (error0 > 2.0 ** -13 || error_edge > 2.0 ** -12 + 3.0 * 2.0 ** -16 * leverage) begin
      $display("pilot: %s symbol %0d theta0 %f theta1*N/2 %f, model %f %f", name, symbol, theta0,
               theta1 * size_n / 2.0, model_theta0, model_theta1 * size_n / 2.0);
      failures++;
    end
    if (abs_real(
            track_freq - model_freq
        ) * real'(size_n) > 2.0 ** -12 || abs_real(
            wrap(track_step - model_step)
        ) > 2.0 ** -13) begin
      $display("pilot: %s symbol %0d freq*N %f step %f, model %f %f", name, symbol,
               track_freq * size_n, track_step, model_freq * size_n, model_step);
      failures++;
    end
  endtask

  // Pilot plans for the estimator check
  typedef struct {
    fft_size_e size;
    int count;
  } plan_t;

  plan_t sizes[4] = '{'{Fft128, 14}, '{Fft256, 13}, '{Fft1024, 128}, '{Fft512, 2}};

  // Estimates against the model, loops open
  task automatic test_estimator();
    real theta0;
    real theta1;
    bit  again;
    int  latency;
    cfg_pilot.carrier_kp = 0;
    cfg_pilot.carrier_ki = 0;
    cfg_pilot.timing_kp  = 0;
    cfg_pilot.timing_ki  = 0;
    foreach (sizes[i]) begin
      set_pilots(sizes[i].size, sizes[i].count);
      model_reset();
      for (int symbol = 0; symbol < 12; symbol++) begin
        make_pilots(uniform() - 0.5, 0.8 * uniform() - 0.4, 5.0 + 25.0 * uniform(),
                    1000.0 + 6000.0 * uniform());
        model_symbol();
        run_symbol(symbol, 2'(i), theta0, theta1);
        compare("estimator", symbol, theta0, theta1);
      end
      $display("pilot: estimator N = %0d with %0d pilots checked", size_n, num_pilots);
    end

    // A pass cut short by an abort, then symbol 0 of the next packet
    set_pilots(Fft256, 24);
    make_pilots(0.3, 0.2, 30.0, 3000.0);
    send_pass(1'b0, 3, 2'd0, 1'b0, 10);
    repeat (40) @(posedge clk);
    if (pilot_x_busy) begin
      $display("pilot: still busy after a pass was cut short");
      failures++;
    end
    model_reset();
    make_pilots(-0.2, -0.1, 30.0, 3000.0);
    model_symbol();
    run_symbol(0, 2'd1, theta0, theta1);
    compare("restart", 0, theta0, theta1);
    $display("pilot: restart after a pass cut short checked");

    // Reset in the middle of a pass, then a new packet in the first cycle after it
    make_pilots(0.1, 0.3, 30.0, 3000.0);
    send_pass(1'b0, 7, 2'd3, 1'b0, 10);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    model_reset();
    make_pilots(0.4, -0.25, 30.0, 3000.0);
    model_symbol();
    run_symbol(0, 2'd0, theta0, theta1);
    compare("reset", 0, theta0, theta1);
    $display("pilot: reset in the middle of a pass checked");

    // A single pilot has no halves and no residual
    set_pilots(Fft256, 1);
    model_reset();
    for (int symbol = 0; symbol < 3; symbol++) begin
      make_pilots(uniform() - 0.5, 0.0, 30.0, 3000.0);
      model_symbol();
      run_symbol(symbol, 2'd1, theta0, theta1);
      compare("single", symbol, theta0, theta1);
    end
    $display("pilot: a single pilot checked");

    // Pilots clipped to full scale, corners included
    set_pilots(Fft512, 24);
    model_reset();
    for (int symbol = 0; symbol < 4; symbol++) begin
      make_pilots(0.125 + 0.25 * symbol, 0.05 * symbol, 40.0, 60000.0);
      model_symbol();
      run_symbol(symbol, 2'd2, theta0, theta1);
      compare("full scale", symbol, theta0, theta1);
    end
    $display("pilot: pilots at full scale checked");

    // Lists that are not ascending, with a tone spread below the half count and above it
    set_pilots(Fft256, 4);
    for (int list = 0; list < 2; list++) begin
      pilot_tone[0] = list == 0 ? 40 : -10;
      pilot_tone[1] = list == 0 ? 30 : 20;
      pilot_tone[2] = list == 0 ? -20 : -5;
      pilot_tone[3] = list == 0 ? -30 : 30;
      model_reset();
      for (int symbol = 0; symbol < 3; symbol++) begin
        make_pilots(uniform() - 0.5, 0.2 * uniform() - 0.1, 30.0, 3000.0);
        model_symbol();
        run_symbol(symbol, 2'(list + 2), theta0, theta1);
        compare("unordered", symbol, theta0, theta1);
      end
    end
    $display("pilot: pilot lists out of order checked");

    test_back_to_back();

    // Reset during the loop steps of a final result, then a new packet in the first cycle after it
    cfg_pilot.carrier_kp = 8'd64;
    cfg_pilot.carrier_ki = 8'd64;
    cfg_pilot.timing_kp  = 8'd64;
    cfg_pilot.timing_ki  = 8'd64;
    set_pilots(Fft256, 24);
    model_reset();
    make_pilots(0.1, 0.3, 30.0, 3000.0);
    model_symbol();
    send_pass(1'b0, 0, 2'd1, 1'b0);
    wait_result(again, theta0, theta1, latency);
    send_pass(1'b1, 0, 2'd1, 1'b0);
    wait_result(again, theta0, theta1, latency);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    model_reset();
    make_pilots(-0.3, 0.1, 30.0, 3000.0);
    model_symbol();
    run_symbol(0, 2'd2, theta0, theta1);
    compare("loop reset", 0, theta0, theta1);
    $display("pilot: reset during the loop steps checked");
  endtask

  // Each pass starts right after the result before it. The next symbol's first pilot arrives in the
  // cycle of the final result, so it holds the multiplier while the carrier products wait.
  task automatic test_back_to_back();
    int  results;
    int  tracks;
    int  stalls;
    real expect_freq;
    real expect_step;
    real theta0;
    real theta1;
    cfg_pilot.carrier_kp = 8'd64;
    cfg_pilot.carrier_ki = 8'd64;
    cfg_pilot.timing_kp  = 8'd64;
    cfg_pilot.timing_ki  = 8'd64;
    set_pilots(Fft256, 24);
    model_reset();
    stalls = stall_count;
    make_pilots(0.05, 0.2, 30.0, 3000.0);
    model_symbol();
    send_pass(1'b0, 0, 2'd3, 1'b0);
    for (int symbol = 0; symbol < 6; symbol++) begin
      results = result_count;
      while (result_count == results) @(posedge clk);
      send_pass(1'b1, symbol, 2'd3, 1'b0);
      repeat (FinalLatency - 1) @(posedge clk);
      tracks = track_count;
      theta0 = model_theta0;
      theta1 = model_theta1;
      expect_freq = model_freq;
      expect_step = model_step;
      if (symbol < 5) begin
        make_pilots(0.05 + 0.01 * symbol, 0.2, 30.0, 3000.0);
        model_symbol();
        send_pass(1'b0, symbol + 1, 2'd3, 1'b0);
        repeat (8) @(posedge clk);
      end else begin
        repeat (40) @(posedge clk);
      end
      if (result_count != results + 2 || result_again) begin
        $display("pilot: back to back symbol %0d gave %0d results", symbol, result_count - results);
        failures++;
      end
      if (abs_real(
              wrap(result_theta0 - theta0)
          ) > 2.0 ** -13 || abs_real(
              result_theta1 - theta1
          ) * real'(size_n) / 2.0 > 2.0 ** -11) begin
        $display("pilot: back to back symbol %0d theta0 %f theta1 %e, model %f %e", symbol,
                 result_theta0, result_theta1, theta0, theta1);
        failures++;
      end
      if (track_count != tracks + 1 || abs_real(
              track_freq - expect_freq
          ) * real'(size_n) > 2.0 ** -12 || abs_real(
              wrap(track_step - expect_step)
          ) > 2.0 ** -13) begin
        $display("pilot: back to back symbol %0d loop update %0d freq*N %f step %f, model %f %f",
                 symbol, track_count - tracks, track_freq * size_n, track_step,
                 expect_freq * size_n, expect_step);
        failures++;
      end
    end
    if (stall_count == stalls) begin
      $display("pilot: back to back passes never held a carrier product");
      failures++;
    end
    $display("pilot: passes back to back checked, %0d cycles of held carrier products",
             stall_count - stalls);
  endtask

  // Edge phase error at N = 1024, 128 pilots, 10 dB
  task automatic test_accuracy();
    real theta0;
    real theta1;
    real slope_sq = 0.0;
    real edge_sq = 0.0;
    real model_slope_sq = 0.0;
    real ls_slope_sq = 0.0;
    real diff_slope_sq = 0.0;
    int  symbols = 300;
    cfg_pilot.carrier_kp = 0;
    cfg_pilot.carrier_ki = 0;
    cfg_pilot.timing_kp  = 0;
    cfg_pilot.timing_ki  = 0;
    set_pilots(Fft1024, 128);
    model_reset();
    for (int symbol = 0; symbol < symbols; symbol++) begin
      real phase;
      real delay;
      real true_slope;
      real sum_kk;
      real sum_kp;
      real ls_slope;
      real previous;
      real unwrapped;
      phase = uniform() - 0.5;
      delay = 0.6 * uniform() - 0.3;
      true_slope = -delay / real'(size_n);
      make_pilots(phase, delay, 10.0, 4000.0);
      model_symbol();
      run_symbol(symbol, 2'd1, theta0, theta1);
      compare("accuracy", symbol, theta0, theta1);
      slope_sq += ((theta1 - true_slope) * 512.0 * 2.0 * Pi) ** 2;
      edge_sq += (wrap(theta0 + theta1 * 512.0 - phase - true_slope * 512.0) * 2.0 * Pi) ** 2;
      model_slope_sq += ((model_theta1 - true_slope) * 512.0 * 2.0 * Pi) ** 2;

      // Least-squares slope on the unwrapped pilot phases, for reference
      sum_kk   = 0.0;
      sum_kp   = 0.0;
      previous = 0.0;
      for (int index = 0; index < num_pilots; index++) begin
        real angle;
        angle = $atan2(real'(pilot_c[index].im), real'(pilot_c[index].re)) / (2.0 * Pi) - phase;
        unwrapped = previous + wrap(angle - previous);
        previous = unwrapped;
        sum_kk += real'(pilot_tone[index]) ** 2;
        sum_kp += real'(pilot_tone[index]) * unwrapped;
      end
      ls_slope = sum_kp / sum_kk;
      ls_slope_sq += ((ls_slope - true_slope) * 512.0 * 2.0 * Pi) ** 2;

      // Neighbour-difference slope, for reference
      begin
        real diff_re;
        real diff_im;
        diff_re = 0.0;
        diff_im = 0.0;
        for (int index = 1; index < num_pilots; index++) begin
          diff_re += real'(pilot_c[index].re) * real'(pilot_c[index-1].re) +
              real'(pilot_c[index].im) * real'(pilot_c[index-1].im);
          diff_im += real'(pilot_c[index].im) * real'(pilot_c[index-1].re) -
              real'(pilot_c[index].re) * real'(pilot_c[index-1].im);
        end
        diff_slope_sq += (($atan2(
            diff_im, diff_re
        ) / (2.0 * Pi) / 8.0 - true_slope) * 512.0 * 2.0 * Pi) ** 2;
      end
    end
    $display("pilot: N = 1024, 128 pilots, 10 dB, %0d symbols, RMS phase error at tone 512:",
             symbols);
    $display("pilot:   slope part %0.4f rad (model %0.4f, least squares %0.4f,",
             $sqrt(slope_sq / symbols), $sqrt(model_slope_sq / symbols),
             $sqrt(ls_slope_sq / symbols));
    $display("pilot:   neighbour difference %0.4f)", $sqrt(diff_slope_sq / symbols));
    $display("pilot:   with the common phase %0.4f rad", $sqrt(edge_sq / symbols));
    if ($sqrt(slope_sq / symbols) > 1.05 * $sqrt(model_slope_sq / symbols) + 0.002) begin
      $display("pilot: slope error above the model's");
      failures++;
    end
  endtask

  // Closed loop: carrier offset and sampling drift with corrections applied two windows later
  task automatic test_loop(input string name, input real offset_per_symbol, input real drift_ppm,
                           input int symbols, input real snr_db, output int late_count,
                           output int early_count, output real worst_delay, output real last_phase);
    real theta0;
    real theta1;
    real corr_phase = 0.0;
    real corr_freq = 0.0;
    real pend_freq[$];
    real pend_step[$];
    int pend_adjust[$];
    int adjust_total = 0;
    real period;
    real offset;
    period = real'(size_n + size_n / 4);
    offset = offset_per_symbol / period;
    late_count = 0;
    early_count = 0;
    worst_delay = 0.0;
    model_reset();
    pend_freq   = {0.0, 0.0};
    pend_step   = {0.0, 0.0};
    pend_adjust = {0, 0};
    for (int symbol = 0; symbol < symbols; symbol++) begin
      real delay;
      real phase;
      int  adjusts_before;

      // Apply the update computed two symbols ago at this window start
      if (symbol > 0) begin
        corr_phase += corr_freq * period;
      end
      corr_freq = pend_freq.pop_front();
      corr_phase += pend_step.pop_front();
      adjust_total += pend_adjust.pop_front();

      // Pilot phase at the window centre and delay relative to the window
      delay = drift_ppm * 1.0e-6 * (real'(symbol) * period) - real'(adjust_total);
      phase = offset * (real'(symbol) * period + real'(size_n) / 2.0) -
          (corr_phase + corr_freq * real'(size_n) / 2.0);
      if (symbol > 4 && abs_real(delay) > worst_delay) worst_delay = abs_real(delay);
      make_pilots(phase, delay, snr_db, 4000.0);
      model_symbol();
      adjusts_before = adjust_count;
      run_symbol(symbol, 2'd2, theta0, theta1);
      compare(name, symbol, theta0, theta1);
      pend_freq.push_back(track_freq);
      pend_step.push_back(track_step);
      if (adjust_count != adjusts_before) begin
        pend_adjust.push_back(adjust_dir);
        if (adjust_dir > 0) late_count++;
        else early_count++;
        $display("pilot: %s symbol %0d, %0s adjust, delay %0.3f samples", name, symbol,
                 adjust_dir > 0 ? string'("late") : string'("early"), delay);
      end else begin
        pend_adjust.push_back(0);
      end
      if ((adjust_count != adjusts_before ? adjust_dir : 0) != model_pending) begin
        $display("pilot: %s symbol %0d adjust differs from the model (%0d)", name, symbol,
                 model_pending);
        failures++;
      end
      last_phase = phase;
    end
  endtask

  initial begin
    string scenario;
    int late;
    int early;
    real worst;
    real last;
    eq_pilot_valid  = 1'b0;
    eq_pilot_c      = '0;
    eq_pilot_tone   = '0;
    eq_pilot_last   = 1'b0;
    eq_pilot_pass   = 1'b0;
    eq_pilot_symbol = '0;
    eq_pilot_pkt    = '0;
    cfg_pilot       = '0;
    cfg_pilot_size  = Fft128;
    track_count     = 0;
    adjust_count    = 0;
    result_count    = 0;
    stall_count     = 0;
    void'($urandom(20261220));
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (scenario == "all" || scenario == "estimator") begin
      test_estimator();
    end

    if (scenario == "all" || scenario == "accuracy") begin
      test_accuracy();
    end

    if (scenario == "all" || scenario == "carrier") begin
      cfg_pilot.carrier_kp = 8'd64;
      cfg_pilot.carrier_ki = 8'd64;
      cfg_pilot.timing_kp  = 8'd64;
      cfg_pilot.timing_ki  = 8'd64;
      set_pilots(Fft256, 24);
      test_loop("carrier", 0.02, 0.0, 60, 40.0, late, early, worst, last);
      $display("pilot: carrier offset 0.02 turns per symbol, residual after 60 symbols %0.5f turns",
               last);
      $display("pilot: tracking frequency %e turns per sample for an offset of %e", track_freq,
               0.02 / 320.0);
      if (abs_real(last) > 0.002 || abs_real(track_freq / (0.02 / 320.0) - 1.0) > 0.02) begin
        $display("pilot: carrier loop did not settle");
        failures++;
      end
      if (late != 0 || early != 0) begin
        $display("pilot: carrier offset alone moved the window");
        failures++;
      end
    end

    if (scenario == "all" || scenario == "slip") begin
      cfg_pilot.carrier_kp = 8'd64;
      cfg_pilot.carrier_ki = 8'd64;
      cfg_pilot.timing_kp  = 8'd64;
      cfg_pilot.timing_ki  = 8'd64;
      set_pilots(Fft256, 24);
      test_loop("slip", 0.005, 200.0, 100, 25.0, late, early, worst, last);
      $display("pilot: drift of 200 ppm over 100 symbols, %0d late and %0d early adjusts", late,
               early);
      $display("pilot: worst delay seen by a window %0.3f samples", worst);
      if (late != 6 || early != 0 || worst > 0.75) begin
        $display("pilot: expected 6 late adjusts and a delay within 0.75 samples");
        failures++;
      end
    end

    if (scenario == "all" || scenario == "insert") begin
      cfg_pilot.carrier_kp = 8'd64;
      cfg_pilot.carrier_ki = 8'd64;
      cfg_pilot.timing_kp  = 8'd64;
      cfg_pilot.timing_ki  = 8'd64;
      set_pilots(Fft128, 14);
      test_loop("insert", -0.01, -300.0, 100, 20.0, late, early, worst, last);
      $display("pilot: drift of -300 ppm over 100 symbols, %0d late and %0d early adjusts", late,
               early);
      $display("pilot: worst delay seen by a window %0.3f samples", worst);
      if (late != 0 || early != 5 || worst > 0.75) begin
        $display("pilot: expected 5 early adjusts and a delay within 0.75 samples");
        failures++;
      end
    end

    if (scenario == "all" || scenario == "long") begin
      cfg_pilot.carrier_kp = 8'd64;
      cfg_pilot.carrier_ki = 8'd64;
      cfg_pilot.timing_kp  = 8'd64;
      cfg_pilot.timing_ki  = 8'd64;
      set_pilots(Fft1024, 102);
      test_loop("long", 0.003, 40.0, 200, 10.0, late, early, worst, last);
      $display(
          "pilot: drift of 40 ppm over 200 symbols at N = 1024, %0d late and %0d early adjusts",
          late, early);
      $display("pilot: worst delay seen by a window %0.3f samples", worst);
      if (late != 10 || early != 0 || worst > 0.75) begin
        $display("pilot: expected 10 late adjusts and a delay within 0.75 samples");
        failures++;
      end
    end

    if (failures != 0) begin
      $display("FAIL pilot: %0d mismatches", failures);
      $fatal(1);
    end
    $display("PASS pilot");
    $finish;
  end

endmodule
