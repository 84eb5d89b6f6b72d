// Ingress testbench
module tb_ingress;
  import mgo_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int WatchdogCycles = 2000000;
  localparam int GainDelay = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic gclk;
  logic front_en = 1'b0;
  agc_cfg_t cfg;
  logic accept = 1'b0;
  logic tvalid = 1'b0;
  logic tready;
  cplx16_t tdata = '0;
  logic raw_valid;
  cplx16_t raw_sample;
  cplx16_t dc_seed = '0;
  cplx16_t removed_dc;
  logic signed [StepSumWidth-1:0] gain_sum;
  logic start = 1'b0;
  logic restore = 1'b0;
  logic busy;
  logic out_valid;
  cplx17_t out_sample;
  logic power_valid;
  logic [PowerWidth-1:0] power;
  logic saturated;
  logic out_saturated;
  logic gain_valid;
  logic gain_ready = 1'b0;
  logic signed [GainStepWidth-1:0] gain_step;

  always #5 clk = !clk;

  // Front-end gate as the sequencer opens it
  mgo_clock_gate u_front_gate (
      .clk    (clk),
      .en     (front_en || start || restore || busy),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  mgo_ingress u_dut (
      .clk                   (clk),
      .gclk                  (gclk),
      .rst_n                 (rst_n),
      .blk_rst_n             (rst_n),
      .test_en               (1'b0),
      .cfg_ing_agc           (cfg),
      .seq_ing_accept        (accept),
      .s_axis_tvalid         (tvalid),
      .s_axis_tready         (tready),
      .s_axis_tdata          (tdata),
      .ing_det_sample_valid  (raw_valid),
      .ing_det_sample        (raw_sample),
      .det_ing_dc            (dc_seed),
      .ing_det_removed_dc    (removed_dc),
      .ing_det_gain_sum      (gain_sum),
      .seq_ing_start         (start),
      .seq_ing_restore       (restore),
      .ing_seq_gain_busy     (busy),
      .ing_derot_sample_valid(out_valid),
      .ing_derot_sample      (out_sample),
      .ing_ft_saturated      (out_saturated),
      .ing_x_power_valid     (power_valid),
      .ing_x_power           (power),
      .ing_cfg_saturated     (saturated),
      .gain_valid            (gain_valid),
      .gain_ready            (gain_ready),
      .gain_step             (gain_step)
  );

  int cycle = 0;
  int errors = 0;
  bit hold_ready = 1'b0;
  bit level_step_pending = 1'b0;

  task automatic error(string text);
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // RF front end: tone plus noise at the current gain, then a fixed DC offset
  real signal_rms = 2000.0;
  real noise_rms = 300.0;
  real front_gain_db = 0.0;
  real gain_accuracy = 1.0;
  real pending_gain_db = 0.0;
  int  gain_apply_at = -1;
  real dc_re = 700.0;
  real dc_im = -450.0;
  real tone_freq = 0.0137;
  int  tone_index = 0;
  bit  clip_burst = 1'b0;
  int  source_gap = 0;

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic logic signed [15:0] to_sample(real value);
    real rounded;
    rounded = value >= 0.0 ? value + 0.5 : value - 0.5;
    if (rounded > 32767.0) return 16'sh7fff;
    if (rounded < -32768.0) return -16'sh8000;
    return 16'($rtoi(rounded));
  endfunction

  function automatic cplx16_t next_input();
    cplx16_t value;
    real gain;
    real angle;
    gain  = 10.0 ** (front_gain_db / 20.0);
    angle = 2.0 * Pi * tone_freq * real'(tone_index);
    tone_index++;
    value.re = to_sample(gain * (signal_rms * $cos(angle) + noise_rms * gauss()) + dc_re);
    value.im = to_sample(gain * (signal_rms * $sin(angle) + noise_rms * gauss()) + dc_im);
    if (clip_burst && $urandom_range(3) == 0) begin
      value.re = ($urandom_range(1) == 0) ? 16'sh7fff : -16'sh8000;
    end
    return value;
  endfunction

  // Reference model of DC removal and power, from the equations
  cplx16_t model_seed;
  int model_sum;
  bit model_sum_pending = 1'b0;
  cplx17_t expect_out[$];
  bit expect_railed[$];
  longint expect_power[$];
  longint window_sum;
  int window_count;
  bit window_restart;
  int sat_expected = 0;
  int wide_samples = 0;
  int limited_windows = 0;
  int sat_seen = 0;
  int railed_flags = 0;
  int accepted = 0;
  int last_accept_cycle = -100;

  function automatic logic signed [15:0] clamp16(longint value);
    if (value > 32767) return 16'sh7fff;
    if (value < -32768) return -16'sh8000;
    return 16'(value);
  endfunction

  function automatic longint shift_down(longint value, int shift);
    return value >>> shift;
  endfunction

  // Held DC: the seed times 2^16 * 10^(S/20) rounded, with S the sum of accepted steps
  function automatic longint model_dc(logic signed [15:0] seed);
    longint gain;
    gain = cfg.dc_gain ? longint'($rtoi(65536.0 * 10.0 ** (real'(model_sum) / 20.0) + 0.5)) : 65536;
    return longint'(clamp16(shift_down(longint'(seed) * gain + 32768, 16)));
  endfunction

  // The DC-free sample is the exact difference, and the mean power is limited to the 32-bit field
  task automatic model_sample(cplx16_t x, bit hold);
    longint  y_re;
    longint  y_im;
    cplx17_t y;
    y_re = longint'(x.re) - model_dc(model_seed.re);
    y_im = longint'(x.im) - model_dc(model_seed.im);
    y.re = 17'(y_re);
    y.im = 17'(y_im);
    if (longint'(y.re) != y_re || longint'(y.im) != y_im) error("model DC-free sample beyond 17 bits");
    if (y_re > 32767 || y_re < -32768 || y_im > 32767 || y_im < -32768) wide_samples++;
    expect_out.push_back(y);
    expect_railed.push_back(x.re == 16'sh7fff || x.re == -16'sh8000 || x.im == 16'sh7fff ||
                            x.im == -16'sh8000);
    if (hold) begin
      window_sum   = 0;
      window_count = 0;
    end else begin
      if (window_restart) begin
        window_sum   = 0;
        window_count = 0;
      end
      window_sum += y_re * y_re + y_im * y_im;
      window_count++;
      if (window_count == (1 << cfg.window_log2)) begin
        longint mean;
        mean = window_sum >>> cfg.window_log2;
        if (mean > 64'hFFFF_FFFF) begin
          mean = 64'hFFFF_FFFF;
          limited_windows++;
        end
        expect_power.push_back(mean);
        window_sum   = 0;
        window_count = 0;
      end
    end
    window_restart = 1'b0;
  endtask

  // AGC reference: level in 0.5 dB units and the step it asks for
  real last_level;
  bit  last_level_valid = 1'b0;
  int  packet_steps;
  int  packet_sum;
  int  total_sum = 0;
  int  span_count;
  bit  in_packet = 1'b0;
  bit  restoring = 1'b0;
  int  settle_strobes;
  bit  settling = 1'b0;
  bit  settle_closed = 1'b0;
  int  requests = 0;
  int  samples_checked = 0;
  int  windows_checked = 0;
  int  span_blocked = 0;
  int  restores = 0;

  function automatic int model_step(real level);
    real err;
    int  step;
    err  = level - real'(cfg.target_level);
    step = -$rtoi(err >= 0.0 ? err / 2.0 + 0.5 : err / 2.0 - 0.5);
    if (step > 31) step = 31;
    if (step < -31) step = -31;
    if (step > 31 - total_sum) step = 31 - total_sum;
    if (step < -31 - total_sum) step = -31 - total_sum;
    return step;
  endfunction

  // Transfers as the ingress sees them at the clock edge
  logic handshake_q = 1'b0;
  logic accept_q = 1'b0;
  cplx16_t taken_q;

  logic gain_handshake_q = 1'b0;
  logic signed [GainStepWidth-1:0] gain_taken_q;

  always @(posedge clk) begin
    handshake_q <= tvalid && tready;
    accept_q <= accept;
    taken_q <= tdata;
    gain_handshake_q <= gain_valid && gain_ready;
    gain_taken_q <= gain_step;
  end

  // Drive and check on the falling edge
  always @(negedge clk) begin
    cycle++;

    // A step scales the held DC for samples strobed from the second cycle after its handshake
    if (model_sum_pending) begin
      model_sum = total_sum;
      model_sum_pending = 1'b0;
    end

    // Gain requests: check the step against the model, then accept after a random wait
    if (gain_valid && !gain_ready && !gain_handshake_q && !hold_ready && $urandom_range(
            3
        ) == 0) begin
      gain_ready <= 1'b1;
    end else begin
      gain_ready <= 1'b0;
    end
    if (gain_handshake_q) begin
      requests++;
      if (restoring && !level_step_pending) begin
        if (int'(gain_taken_q) != -total_sum) begin
          error($sformatf("restore step %0d, expected %0d", gain_taken_q, -total_sum));
        end
        restores++;
      end else begin
        int expect_step;
        expect_step = model_step(last_level);
        if (!last_level_valid) error("gain step before any power result");
        if (int'(gain_taken_q) - expect_step > 1 || expect_step - int'(gain_taken_q) > 1) begin
          error($sformatf(
                "gain step %0d, model %0d at level %.2f", gain_taken_q, expect_step, last_level));
        end
        packet_steps++;
        if (packet_steps > int'(cfg.step_limit)) error("more steps than the step limit");
        if (span_count > int'(cfg.span) + 1) error("gain step after the span");
        level_step_pending = 1'b0;
      end
      total_sum += int'(gain_taken_q);
      model_sum_pending = 1'b1;
      pending_gain_db = front_gain_db + gain_accuracy * real'(gain_taken_q);
      gain_apply_at = GainDelay;
      settling = 1'b1;
      settle_closed = 1'b0;
      settle_strobes = 0;
      last_level_valid = 1'b0;
    end
    // Count and check accepted samples
    if (handshake_q) begin
      if (!accept_q) error("tready while not accepting");
      if (cycle - last_accept_cycle < 8) error("two samples within 8 cycles");
      if (!raw_valid || raw_sample != taken_q) error("raw sample does not follow the transfer");
      last_accept_cycle = cycle;
      accepted++;
      if (taken_q.re == 16'sh7fff || taken_q.re == -16'sh8000 ||
          taken_q.im == 16'sh7fff || taken_q.im == -16'sh8000) begin
        sat_expected++;
      end
      if ((front_en || restore || busy) && !start) begin
        model_sample(taken_q, busy);

        // Check the DC and the step sum handed to the detector
        if (removed_dc.re != 16'(model_dc(
                model_seed.re
            )) || removed_dc.im != 16'(model_dc(
                model_seed.im
            ))) begin
          error($sformatf(
                "DC to the detector %0d %0d, expected %0d %0d",
                removed_dc.re,
                removed_dc.im,
                model_dc(
                    model_seed.re
                ),
                model_dc(
                    model_seed.im
                )
                ));
        end
        if (int'(gain_sum) != total_sum) begin
          error($sformatf("step sum to the detector %0d, expected %0d", gain_sum, total_sum));
        end
      end
      if (in_packet) span_count++;
      if (settling) settle_strobes++;
      if (gain_apply_at > 0) begin
        gain_apply_at--;
        if (gain_apply_at == 0) front_gain_db = pending_gain_db;
      end
      tvalid <= 1'b0;
      source_gap = int'($urandom_range(6));
      if (source_gap == 0) begin
        tvalid <= 1'b1;
        tdata  <= next_input();
      end
    end else if (!tvalid) begin
      if (source_gap > 0) begin
        source_gap--;
      end else begin
        tvalid <= 1'b1;
        tdata  <= next_input();
      end
    end
    if (!rst_n && tready) error("tready in reset");

    if (saturated) sat_seen++;

    // A settle ends early only while the input is closed
    if (settling && !accept) settle_closed = 1'b1;
    if (settling && !busy && !gain_valid) begin
      settling = 1'b0;
      if ((settle_strobes < int'(cfg.settle) && !settle_closed) ||
          settle_strobes > int'(cfg.settle) + 1) begin
        error($sformatf("busy for %0d samples after a step, settle %0d", settle_strobes, cfg.settle
              ));
      end
    end

    if (cycle > WatchdogCycles) begin
      $display("FAIL ingress: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Check outputs on the gated clock, as the derotator and sequencer see them
  always @(posedge gclk) begin
    // Check DC removal
    if (out_valid) begin
      if (expect_out.size() == 0) begin
        error("DC-removed sample without a model sample");
      end else begin
        cplx17_t y;
        bit railed;
        y = expect_out.pop_front();
        railed = expect_railed.pop_front();
        samples_checked++;
        if (y != out_sample) begin
          error($sformatf(
                "DC-removed sample %0d,%0d, model %0d,%0d", out_sample.re, out_sample.im, y.re, y.im
                ));
        end
        if (out_saturated != railed) begin
          error($sformatf("saturation flag %0d with the DC-removed sample, model %0d", out_saturated,
                          railed));
        end
        if (railed) railed_flags++;
      end
    end

    // Check power and keep the level for the AGC check
    if (power_valid) begin
      if (expect_power.size() == 0) begin
        error("power result without a model window");
      end else begin
        longint p;
        p = expect_power.pop_front();
        if (p != longint'(power)) error($sformatf("power %0d, model %0d", power, p));
        windows_checked++;
        last_level = p > 0 ? 20.0 * $log10(real'(p)) : 0.0;
        last_level_valid = 1'b1;
        if (in_packet && span_count >= int'(cfg.span) + 1 && cfg.enable &&
            packet_steps < int'(cfg.step_limit) &&
            (last_level > real'(cfg.target_level + cfg.hysteresis) + 0.5 ||
             last_level < real'(cfg.target_level) - real'(cfg.hysteresis) - 0.5)) begin
          span_blocked++;
        end
      end
    end

  end

  // Start a packet
  task automatic packet_start(cplx16_t seed);
    @(posedge clk);
    #1;
    dc_seed = seed;
    start = 1'b1;
    front_en = 1'b1;
    expect_out.delete();
    expect_railed.delete();
    expect_power.delete();
    model_seed = seed;
    model_sum = total_sum;
    window_sum = 0;
    window_count = 0;
    window_restart = 1'b1;
    in_packet = 1'b1;
    packet_steps = 0;
    span_count = 0;
    last_level_valid = 1'b0;
    @(posedge clk);
    #1;
    start = 1'b0;
  endtask

  // End a packet with a gain restore
  task automatic packet_end();
    wait (!gain_valid && !busy);
    @(posedge clk);
    #1;
    restore   = 1'b1;
    in_packet = 1'b0;
    restoring = total_sum != 0;
    @(posedge clk);
    #1;
    restore  = 1'b0;
    front_en = 1'b0;
    if (restoring) begin
      wait (!busy);
      @(negedge clk);
    end
    restoring = 1'b0;
    if (total_sum != 0) error($sformatf("gain total %0d after restore", total_sum));
  endtask

  task automatic wait_samples(int count);
    int target;
    target = accepted + count;
    while (accepted < target) @(negedge clk);
  endtask

  initial begin
    cfg.enable = 1'b1;
    cfg.window_log2 = 4'd5;
    cfg.target_level = 8'd132;
    cfg.hysteresis = 8'd6;
    cfg.step_limit = 4'd3;
    cfg.settle = 12'd32;
    cfg.span = 12'd600;
    cfg.dc_gain = 1'b1;

    // Reset with samples offered
    #1 rst_n = 1'b0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    $display("ingress: reset released, accept low");
    repeat (20) @(negedge clk);
    if (accepted != 0) error("sample accepted while seq_ing_accept was low");
    @(posedge clk);
    #1 accept = 1'b1;

    // Listen with a clipping burst
    clip_burst = 1'b1;
    wait_samples(200);
    clip_burst = 1'b0;
    wait_samples(50);
    $display("ingress: listen done, %0d samples, %0d saturated", accepted, sat_expected);

    // Packet 1: 12 dB too loud, AGC steps down and restores
    front_gain_db = 0.0;
    signal_rms = 8000.0;
    packet_start('{re: 16'sd650, im: -16'sd400});
    wait_samples(1500);
    $display("ingress: packet 1, %0d steps, total %0d dB, level %.1f", packet_steps, total_sum,
             last_level);
    if (packet_steps == 0) error("no AGC step on a loud packet");
    packet_end();

    // Packet 2: quiet, with a front end that applies half of each step, so the limit stops the AGC
    signal_rms = 400.0;
    noise_rms = 60.0;
    gain_accuracy = 0.5;
    packet_start('{re: 16'sd700, im: -16'sd450});
    wait_samples(1500);
    $display("ingress: packet 2, %0d steps, total %0d dB", packet_steps, total_sum);
    if (packet_steps != int'(cfg.step_limit)) error("step limit not reached on a quiet packet");
    packet_end();

    // Packet 3: short span with a large limit and a front end that applies a quarter of each step
    gain_accuracy = 0.25;
    cfg.step_limit = 4'd15;
    cfg.span = 12'd100;
    cfg.window_log2 = 4'd3;
    cfg.dc_gain = 1'b0;
    packet_start('{re: 16'sd700, im: -16'sd450});
    wait_samples(800);
    $display("ingress: packet 3, %0d steps within a span of %0d, %0d windows off target after it",
             packet_steps, cfg.span, span_blocked);
    if (span_blocked == 0) error("span case not reached");
    packet_end();
    gain_accuracy = 1.0;
    cfg.dc_gain = 1'b1;

    // Packet 4: restore while a level step waits for gain_ready
    signal_rms = 8000.0;
    noise_rms = 300.0;
    cfg.step_limit = 4'd3;
    cfg.span = 12'd600;
    cfg.window_log2 = 4'd5;
    hold_ready = 1'b1;
    packet_start('{re: 16'sd690, im: -16'sd460});
    wait (gain_valid);
    repeat (5) @(negedge clk);
    @(posedge clk);
    #1;
    level_step_pending = 1'b1;
    restore = 1'b1;
    in_packet = 1'b0;
    restoring = 1'b1;
    @(posedge clk);
    #1;
    restore  = 1'b0;
    front_en = 1'b0;
    if (!busy) error("busy low while a step and a restore are pending");
    hold_ready = 1'b0;
    wait (!level_step_pending);
    wait (!busy);
    @(negedge clk);
    restoring = 1'b0;
    if (total_sum != 0) error($sformatf("gain total %0d after a late restore", total_sum));
    $display("ingress: restore during a pending step done, %0d restores so far", restores);
    signal_rms = 2000.0;

    // Packet 5: soft reset while a level step settles. The input closes in the cycle of the
    // restore request, so the settle ends at once and the restore step still goes out.
    signal_rms = 8000.0;
    packet_start('{re: 16'sd690, im: -16'sd460});
    wait (gain_valid);
    wait (!gain_valid);
    repeat (3) @(negedge clk);
    if (!busy || !settling) error("soft reset case: no step settling");
    @(posedge clk);
    #1;
    accept = 1'b0;
    restore = 1'b1;
    in_packet = 1'b0;
    restoring = 1'b1;
    @(posedge clk);
    #1;
    restore  = 1'b0;
    front_en = 1'b0;
    fork
      wait (!busy);
      begin
        repeat (2000) @(negedge clk);
        error("soft reset case: gain still busy 2,000 cycles after the restore request");
      end
    join_any
    disable fork;
    @(negedge clk);
    restoring = 1'b0;
    if (total_sum != 0)
      error($sformatf("gain total %0d after a restore with the input closed", total_sum));
    $display("ingress: restore with the input closed done, %0d restores so far", restores);
    @(posedge clk);
    #1 accept = 1'b1;
    signal_rms = 2000.0;

    // Packet 6: AGC off, power windows only
    cfg.enable = 1'b0;
    cfg.window_log2 = 4'd7;
    signal_rms = 2000.0;
    noise_rms = 300.0;
    packet_start('{re: 16'sd690, im: -16'sd460});
    wait_samples(600);
    if (packet_steps != 0) error("AGC step while disabled");
    packet_end();

    // Packet 7: DC near full scale and a quiet signal, so the step up saturates the held DC
    cfg.enable = 1'b1;
    cfg.window_log2 = 4'd5;
    dc_re = 32000.0;
    dc_im = -32000.0;
    signal_rms = 30.0;
    noise_rms = 20.0;
    packet_start('{re: 16'sd32000, im: -16'sd32000});
    wait_samples(600);
    $display("ingress: packet 7, %0d steps, total %0d dB, held DC saturated", packet_steps,
             total_sum);
    if (total_sum <= 0) error("no step up with the DC near full scale");
    packet_end();

    // Packet 8: AGC off, DC at full scale and an input held at the opposite rails, so that every
    // DC-free part lies beyond 16 bits and every power window reaches the limit of its field
    cfg.enable = 1'b0;
    cfg.window_log2 = 4'd4;
    dc_re = -40000.0;
    dc_im = 40000.0;
    signal_rms = 0.0;
    noise_rms = 20.0;
    packet_start('{re: 16'sh7fff, im: -16'sh8000});
    wait_samples(200);
    packet_end();
    $display("ingress: packet 8, %0d DC-free samples beyond 16 bits, %0d power windows limited",
             wide_samples, limited_windows);
    if (limited_windows == 0) error("no power window reached the limit");
    cfg.enable = 1'b1;
    cfg.window_log2 = 4'd5;
    dc_re = 700.0;
    dc_im = -450.0;
    signal_rms = 2000.0;
    noise_rms = 300.0;

    // Reset in mid-traffic, then a transfer right after it
    packet_start('{re: 16'sd690, im: -16'sd460});
    wait_samples(100);
    @(posedge clk);
    #3 rst_n = 1'b0;
    in_packet = 1'b0;
    front_en  = 1'b0;
    expect_out.delete();
    expect_railed.delete();
    expect_power.delete();
    total_sum = 0;
    settling = 1'b0;
    front_gain_db = 0.0;
    gain_apply_at = -1;
    repeat (3) @(negedge clk);
    if (tready) error("tready in reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    wait_samples(20);
    $display("ingress: reset in traffic done");

    repeat (50) @(negedge clk);
    $display("ingress: %0d samples, %0d gain requests, %0d restores", accepted, requests, restores);
    $display("ingress: %0d DC-removed samples and %0d power windows matched the model",
             samples_checked, windows_checked);
    $display("ingress: %0d DC-removed samples carried the saturation flag", railed_flags);
    if (samples_checked < 3000 || windows_checked < 50) error("too few model comparisons");
    if (wide_samples < 200) error($sformatf("only %0d DC-free samples beyond 16 bits", wide_samples));
    if (railed_flags < 100) error($sformatf("only %0d DC-free samples flagged saturated", railed_flags));
    if (sat_seen != sat_expected) begin
      error($sformatf("%0d saturation pulses, %0d saturated samples", sat_seen, sat_expected));
    end
    if (expect_out.size() != 0 || expect_railed.size() != 0 || expect_power.size() != 0) begin
      error("model results left over");
    end
    if (errors != 0) begin
      $display("FAIL ingress: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS ingress");
    $finish;
  end

endmodule
