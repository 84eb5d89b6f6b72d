// Channel estimator testbench

module tb_chanest;
  import mgo_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int WatchdogCycles = 200000;
  localparam int NumPackets = 4;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  int                           cycle = 0;

  ce_cfg_t                      cfg_ce;
  fft_size_e                    cfg_ce_size;
  logic                         fft_ce_sym_valid;
  logic                         ce_fft_sym_ready;
  sym_desc_t                    fft_ce_sym;
  logic                         ce_fft_rd_valid;
  bin_t                         ce_fft_rd_bin;
  cplx16_t                      fft_ce_rd_data;
  logic                         ce_cfg_tone_rd_en;
  bin_t                         ce_cfg_tone_rd_bin;
  tone_entry_t                  cfg_ce_tone_rd_data;
  logic                         ft_ce_noise_valid;
  logic        [NoiseWidth-1:0] ft_ce_noise;
  logic                         ft_ce_half_scale;
  pkt_id_t                      seq_ce_pkt;
  logic                         ce_store_wr_en;
  bin_t                         ce_store_addr;
  est_word_t                    ce_store_wdata;
  logic                         ce_eq_lts_valid;
  pkt_id_t                      ce_eq_lts_pkt;
  fft_exp_t                     ce_eq_lts_exp;
  logic                         ce_x_busy;

  // Models of the transform buffer, tone table and store
  cplx16_t                      spectrum            [          NMax];
  tone_entry_t                  tones               [          NMax];
  est_word_t                    store               [          NMax];
  int                           store_writes        [          NMax];
  cplx16_t                      read_pipe           [FftReadLatency];
  int                           failures = 0;
  int                           checks = 0;
  int                           reports = 0;
  int                           width_count         [             6];
  pkt_id_t                      reported_pkt;
  fft_exp_t                     reported_exp;
  int                           worst_h = 0;
  real                          worst_gain = 0.0;
  real                          worst_rel = 0.0;
  int                           worst_release = 0;
  int                           zero_sigma_bins = 0;

  always #5 clk = !clk;

  // Gate the unit clock as the receiver core does
  logic unit_clk;

  mgo_clock_gate u_gate (
      .clk    (clk),
      .en     (ce_x_busy | fft_ce_sym_valid | ft_ce_noise_valid),
      .test_en(1'b0),
      .gclk   (unit_clk)
  );

  mgo_chanest dut (
      .clk(unit_clk),
      .*
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL chanest: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Readout with the FFT latency of two
  always @(posedge clk) begin
    read_pipe[0] <= ce_fft_rd_valid ? spectrum[ce_fft_rd_bin] : cplx16_t'('x);
    read_pipe[1] <= read_pipe[0];
    cfg_ce_tone_rd_data <= ce_cfg_tone_rd_en ? tones[ce_cfg_tone_rd_bin] : tone_entry_t'('x);
  end

  assign fft_ce_rd_data = read_pipe[FftReadLatency-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (store_writes[bin]) store_writes[bin] <= 0;
    end
    if (ce_store_wr_en) begin
      store[ce_store_addr] <= ce_store_wdata;
      store_writes[ce_store_addr] <= store_writes[ce_store_addr] + 1;
    end
    if (ce_eq_lts_valid) begin
      reports      <= reports + 1;
      reported_pkt <= ce_eq_lts_pkt;
      reported_exp <= ce_eq_lts_exp;
    end
  end

  function automatic real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Round half up and saturate to 16 bits
  function automatic real round_half_up(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) return 32767.0;
    if (rounded < -32768.0) return -32768.0;
    return rounded;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
  endfunction

  function automatic int clamp16(real value);
    int rounded;
    rounded = int'(value);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  // Training value X as a complex number
  function automatic void unit_value(unit_value_e value, output real re, output real im);
    re = 0.0;
    im = 0.0;
    unique case (value)
      ValPlusOne:  re = 1.0;
      ValPlusJ:    im = 1.0;
      ValMinusOne: re = -1.0;
      default:     im = -1.0;
    endcase
  endfunction

  function automatic bit is_train(int tone, int size_n);
    if (tone < -size_n / 2 || tone >= size_n / 2) return 1'b0;
    return tones[(tone+size_n)%size_n].train;
  endfunction

  // One packet: build the spectrum, run the estimator and compare with the model
  task automatic run_packet(input fft_size_e size, input logic [1:0] taps, input pkt_id_t pkt,
                            input int exponent, input real snr_db, input bit zero_noise,
                            input int reset_at = 0, input longint noise_force = -1,
                            input real amp_scale = 1.0, input bit half = 1'b0);
    int size_n;
    int guard;
    int reports_before;
    int start_cycle;
    real h_re[NMax];
    real h_im[NMax];
    real ls_re[NMax];
    real ls_im[NMax];
    real sigma_bin;
    real sigma_model;
    real noise_sample;
    longint noise_word;
    longint sigma_word;
    int sigma_shift;
    int scale_exp;
    int deadline;
    real delay;
    real phase0;
    real amp;
    size_n = 128 << size;
    guard  = size_n / 8;

    // Tone plan: guards, a DC null, a two-tone null and one isolated training tone
    for (int bin = 0; bin < size_n; bin++) begin
      int tone;
      tone = bin < size_n / 2 ? bin : bin - size_n;
      tones[bin] = '0;
      tones[bin].train_value = unit_value_e'($urandom_range(0, 3));
      tones[bin].pilot_value = unit_value_e'($urandom_range(0, 3));
      if (tone >= -size_n / 2 + guard && tone < size_n / 2 - guard && tone != 0 &&
          tone != 20 && tone != 21 && tone != -30 && tone != -32) begin
        tones[bin].train = 1'b1;
        tones[bin].kind  = (tone % 8 == 0) ? TonePilot : ToneData;
      end
      store[bin] = est_word_t'('x);
      store_writes[bin] = 0;
    end

    // Channel of a few paths, scaled so the LTS2 bins sit near 2^12
    delay  = 1.0 + 3.0 * uniform();
    phase0 = uniform();
    amp    = (3000.0 + 2000.0 * uniform()) * amp_scale;
    for (int bin = 0; bin < size_n; bin++) begin
      real frac;
      frac = real'(bin) / real'(size_n);
      h_re[bin] = amp * ($cos(2.0 * Pi * (phase0 - frac * delay)) +
                         0.5 * $cos(2.0 * Pi * (0.3 - frac * 2.0 * delay)));
      h_im[bin] = amp * ($sin(2.0 * Pi * (phase0 - frac * delay)) +
                         0.5 * $sin(2.0 * Pi * (0.3 - frac * 2.0 * delay)));
    end

    // Noise per bin and the matching per-sample word
    sigma_bin = zero_noise ? 0.0 : amp * amp / (10.0 ** (snr_db / 10.0));
    // The noise word is in LSB^2 of the input, four times larger for a packet at half scale
    scale_exp = half ? exponent + 1 : exponent;
    noise_sample = sigma_bin * (4.0 ** scale_exp) / real'(size_n);
    noise_word = longint'(noise_sample);
    if (noise_word > 64'hFFFF_FFFF) noise_word = 64'hFFFF_FFFF;
    if (noise_force >= 0) noise_word = noise_force;
    sigma_bin = real'(noise_word) * real'(size_n) / (4.0 ** scale_exp);

    // The estimator holds sigma^2 with 6 fraction bits and rounds a right shift half up
    sigma_shift = 13 + int'(size) - 2 * scale_exp;
    if (sigma_shift >= 0) begin
      sigma_word = noise_word << sigma_shift;
    end else begin
      sigma_word = (noise_word + (64'd1 << (-sigma_shift - 1))) >> (-sigma_shift);
    end
    sigma_model = real'(sigma_word) / 64.0;
    if (sigma_model == 0.0) zero_sigma_bins += size_n;

    for (int bin = 0; bin < size_n; bin++) begin
      real x_re;
      real x_im;
      real y_re;
      real y_im;
      unit_value(tones[bin].train_value, x_re, x_im);
      y_re = h_re[bin] * x_re - h_im[bin] * x_im + $sqrt(sigma_bin / 2.0) * gauss();
      y_im = h_re[bin] * x_im + h_im[bin] * x_re + $sqrt(sigma_bin / 2.0) * gauss();
      spectrum[bin].re = 16'(clamp16(y_re));
      spectrum[bin].im = 16'(clamp16(y_im));
      ls_re[bin] = real'(spectrum[bin].re) * x_re + real'(spectrum[bin].im) * x_im;
      ls_im[bin] = real'(spectrum[bin].im) * x_re - real'(spectrum[bin].re) * x_im;
    end

    // Deliver the noise as fine timing does, then the descriptor
    cfg_ce_size = size;
    cfg_ce.smooth_taps = taps;
    @(posedge clk);
    ft_ce_noise_valid <= 1'b1;
    ft_ce_noise       <= NoiseWidth'(noise_word);
    ft_ce_half_scale  <= half;
    seq_ce_pkt        <= pkt;
    @(posedge clk);
    ft_ce_noise_valid <= 1'b0;
    seq_ce_pkt        <= pkt + 2'd1;
    repeat ($urandom_range(1, 20)) @(posedge clk);
    fft_ce_sym_valid    <= 1'b1;
    fft_ce_sym          <= '0;
    fft_ce_sym.pkt      <= pkt;
    fft_ce_sym.kind     <= SymLts;
    fft_ce_sym.exponent <= fft_exp_t'(exponent);
    fft_ce_sym.buffer   <= 1'($urandom_range(0, 1));
    reports_before = reports;
    start_cycle = cycle;

    // Reset in the middle of the pass, then offer noise and descriptor in the first cycle after it
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      rst_n            <= 1'b0;
      fft_ce_sym_valid <= 1'b0;
      repeat (3) @(posedge clk);
      $display("chanest: reset %0d cycles into the pass, descriptor offered again", reset_at);
      rst_n             <= 1'b1;
      ft_ce_noise_valid <= 1'b1;
      seq_ce_pkt        <= pkt;
      fft_ce_sym_valid  <= 1'b1;
      @(posedge clk);
      ft_ce_noise_valid <= 1'b0;
      reports_before = reports;
      start_cycle = cycle;
    end
    do @(posedge clk); while (!ce_fft_sym_ready);
    fft_ce_sym_valid <= 1'b0;
    $display("chanest: packet %0d, N = %0d, taps mode %0d, %0d cycles from descriptor to release",
             pkt, size_n, taps, cycle - start_cycle);

    // Release before data window 1 needs the buffer: (N + 2 CP + 1) samples of 8 cycles after the
    // transform ends, less the transform time of the first data symbol, with CP = 8. The FFT unit
    // test measures 505, 1,089, 2,377 and 5,201 cycles per transform.
    case (size)
      Fft128:  deadline = (size_n + 17) * 8 - 505;
      Fft256:  deadline = (size_n + 17) * 8 - 1089;
      Fft512:  deadline = (size_n + 17) * 8 - 2377;
      default: deadline = (size_n + 17) * 8 - 5201;
    endcase
    if (cycle - start_cycle > deadline) begin
      $display("chanest: release after %0d cycles, beyond the deadline of %0d", cycle - start_cycle,
               deadline);
      failures++;
    end
    if (size == Fft1024 && cycle - start_cycle > worst_release) worst_release = cycle - start_cycle;

    // Report precedes the release
    if (reports != reports_before + 1 || reported_pkt != pkt || reported_exp != fft_exp_t'(exponent)) begin
      $display("chanest: report missing or wrong (pkt %0d exp %0d)", reported_pkt, reported_exp);
      failures++;
    end

    // Compare every bin with the model
    for (int bin = 0; bin < size_n; bin++) begin
      int  tone;
      int  width;
      real s_re;
      real s_im;
      real power;
      real gain_model;
      real gain_rtl;
      real rel_model;
      real rel_rtl;
      real bound;
      int  err_re;
      int  err_im;
      tone = bin < size_n / 2 ? bin : bin - size_n;
      checks++;
      if (store_writes[bin] != 1) begin
        $display("chanest: bin %0d written %0d times", bin, store_writes[bin]);
        failures++;
        continue;
      end
      if (!tones[bin].train) begin
        if (store[bin] != '0) begin
          $display("chanest: bin %0d is not a training tone but holds %h", bin, store[bin]);
          failures++;
        end
        continue;
      end

      // Widest symmetric window of training tones
      width = 1;
      if (taps >= 2'd1 && is_train(tone - 1, size_n) && is_train(tone + 1, size_n)) width = 3;
      if (taps >= 2'd2 && width == 3 && is_train(tone - 2, size_n) && is_train(tone + 2, size_n))
        width = 5;
      if (width == 5) begin
        s_re = (cfg_ce.w5_center * ls_re[bin] +
                cfg_ce.w5_inner * (ls_re[(bin + size_n - 1) % size_n] + ls_re[(bin + 1) % size_n]) +
                cfg_ce.w5_outer * (ls_re[(bin + size_n - 2) % size_n] + ls_re[(bin + 2) % size_n]))
            / 128.0;
        s_im = (cfg_ce.w5_center * ls_im[bin] +
                cfg_ce.w5_inner * (ls_im[(bin + size_n - 1) % size_n] + ls_im[(bin + 1) % size_n]) +
                cfg_ce.w5_outer * (ls_im[(bin + size_n - 2) % size_n] + ls_im[(bin + 2) % size_n]))
            / 128.0;
      end else if (width == 3) begin
        s_re = (cfg_ce.w3_center * ls_re[bin] +
                cfg_ce.w3_side * (ls_re[(bin + size_n - 1) % size_n] + ls_re[(bin + 1) % size_n]))
            / 128.0;
        s_im = (cfg_ce.w3_center * ls_im[bin] +
                cfg_ce.w3_side * (ls_im[(bin + size_n - 1) % size_n] + ls_im[(bin + 1) % size_n]))
            / 128.0;
      end else begin
        s_re = ls_re[bin];
        s_im = ls_im[bin];
      end

      width_count[width]++;

      // conj(H) within one LSB of the rounded model
      err_re = int'(store[bin].h_conj.re) - int'(s_re);
      err_im = int'(store[bin].h_conj.im) + int'(s_im);
      if (err_re < 0) err_re = -err_re;
      if (err_im < 0) err_im = -err_im;
      if (err_re > worst_h) worst_h = err_re;
      if (err_im > worst_h) worst_h = err_im;
      if (err_re > 1 || err_im > 1) begin
        $display("chanest: bin %0d (width %0d) conj(H) (%0d, %0d), model (%f, %f)", bin, width,
                 store[bin].h_conj.re, store[bin].h_conj.im, s_re, -s_im);
        failures++;
      end

      // Gain 1/(|H|^2 + sigma^2) within 2^-9 relative, with H rounded half up and saturated. A
      // denominator below 1.0 saturates the word and one of 2^32 or more flushes it.
      power = round_half_up(s_re) ** 2 + round_half_up(s_im) ** 2;
      if (power + sigma_model < 1.0) begin
        gain_model = 2047.0 / 2048.0;
      end else if (power + sigma_model >= 4294967296.0) begin
        gain_model = 0.0;
      end else begin
        gain_model = 1.0 / (power + sigma_model);
      end
      gain_rtl = real'(store[bin].gain_mant) * (2.0 ** (-(real'(store[bin].gain_exp) + 11.0)));
      if (gain_model == 0.0) begin
        if (gain_rtl != 0.0) begin
          $display("chanest: bin %0d gain %e, model 0", bin, gain_rtl);
          failures++;
        end
      end else begin
        if (abs_real(gain_rtl / gain_model - 1.0) > worst_gain) begin
          worst_gain = abs_real(gain_rtl / gain_model - 1.0);
        end
        if (abs_real(gain_rtl / gain_model - 1.0) > 2.0 ** -9) begin
          $display("chanest: bin %0d gain %e, model %e", bin, gain_rtl, gain_model);
          failures++;
        end
      end

      // Reliability |H|^2/sigma^2 in UQ10.6 within 0.5% or 2 LSB. With sigma^2 = 0 it saturates,
      // or is 0 when |H|^2 is 0 too.
      if (sigma_model > 0.0) begin
        rel_model = power / sigma_model * 64.0;
      end else begin
        rel_model = power > 0.0 ? 65535.0 : 0.0;
      end
      if (rel_model > 65535.0) rel_model = 65535.0;
      rel_rtl = real'(store[bin].reliability);
      bound   = 0.005 * rel_model > 2.0 ? 0.005 * rel_model : 2.0;
      if (abs_real(rel_rtl - rel_model) / bound > worst_rel) begin
        worst_rel = abs_real(rel_rtl - rel_model) / bound;
      end
      if (abs_real(
              rel_rtl - rel_model
          ) > 2.0 && abs_real(
              rel_rtl - rel_model
          ) > 0.005 * rel_model) begin
        $display("chanest: bin %0d reliability %0.0f, model %0.1f", bin, rel_rtl, rel_model);
        failures++;
      end
    end
  endtask

  initial begin
    fft_ce_sym_valid  = 1'b0;
    fft_ce_sym        = '0;
    ft_ce_noise_valid = 1'b0;
    ft_ce_noise       = '0;
    ft_ce_half_scale  = 1'b0;
    seq_ce_pkt        = '0;
    cfg_ce_size       = Fft128;
    cfg_ce            = '0;
    cfg_ce.w3_center  = 8'd64;
    cfg_ce.w3_side    = 8'd32;
    cfg_ce.w5_center  = 8'd52;
    cfg_ce.w5_inner   = 8'd26;
    cfg_ce.w5_outer   = 8'd12;
    void'($urandom(20261220));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed packets: sizes, smoothing modes, exponents and SNR
    run_packet(Fft128, 2'd2, 2'd0, 5, 20.0, 1'b0);
    run_packet(Fft1024, 2'd2, 2'd1, 8, 10.0, 1'b0);
    run_packet(Fft256, 2'd1, 2'd2, 6, 30.0, 1'b0);
    run_packet(Fft512, 2'd0, 2'd3, 7, 0.0, 1'b0);
    run_packet(Fft128, 2'd3, 2'd0, 4, 15.0, 1'b1);
    run_packet(Fft256, 2'd2, 2'd1, 6, 20.0, 1'b0, 150);
    run_packet(Fft128, 2'd1, 2'd2, 5, 20.0, 1'b0, 5);
    run_packet(Fft1024, 2'd2, 2'd3, 8, 10.0, 1'b0, 0, -1, 1.0, 1'b1);

    // Both scales at the same exponent
    $display("chanest: one exponent at the input scale and at half scale");
    run_packet(Fft256, 2'd2, 2'd0, 6, 20.0, 1'b0, 0, -1, 1.0, 1'b0);
    run_packet(Fft256, 2'd2, 2'd1, 6, 20.0, 1'b0, 0, -1, 1.0, 1'b1);

    // Random packets
    for (int packet = 0; packet < NumPackets; packet++) begin
      run_packet(fft_size_e'($urandom_range(0, 3)), 2'($urandom_range(0, 2)), 2'(packet),
                 $urandom_range(3, 10), real'($urandom_range(0, 30)), 1'b0, 0, -1, 1.0,
                 1'($urandom_range(0, 1)));
    end

    // Noise shifts of -19 at half scale and +16 at the input scale, the second with the largest noise
    // word, so sigma^2 fills 48 bits and the gain is flushed
    $display("chanest: noise shift -19 and +16");
    run_packet(Fft128, 2'd2, 2'd0, 15, 20.0, 1'b0, 0, -1, 1.0, 1'b1);
    run_packet(Fft1024, 2'd2, 2'd1, 0, 20.0, 1'b0, 0, 64'hFFFF_FFFF);

    // Noise 3 shifted right by 3 rounds once to sigma^2 = 0, and zero noise, each on a channel of a
    // few LSB so that |H|^2 takes small values
    $display("chanest: sigma^2 of zero with small |H|^2");
    run_packet(Fft128, 2'd1, 2'd2, 8, 20.0, 1'b0, 0, 3, 0.0005);
    run_packet(Fft256, 2'd2, 2'd3, 6, 20.0, 1'b1, 0, -1, 0.0005);

    // Resets in the two cycles of a slot
    $display("chanest: resets in both cycles of a slot");
    run_packet(Fft256, 2'd2, 2'd0, 6, 20.0, 1'b0, 151);
    run_packet(Fft256, 2'd2, 2'd1, 6, 20.0, 1'b0, 152);

    $display("chanest: training tones smoothed over 5, 3 and 1 tones: %0d, %0d, %0d",
             width_count[5], width_count[3], width_count[1]);
    $display("chanest: %0d bins checked, worst conj(H) error %0d LSB, gain relative error %e",
             checks, worst_h, worst_gain);
    $display("chanest: worst reliability error %0.2f of its bound", worst_rel);
    $display("chanest: %0d bins with sigma^2 = 0, longest release at N = 1024 %0d cycles",
             zero_sigma_bins, worst_release);
    if (failures != 0) begin
      $display("FAIL chanest: %0d mismatches", failures);
      $fatal(1);
    end
    $display("PASS chanest");
    $finish;
  end

endmodule
