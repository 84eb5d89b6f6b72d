// Detector testbench
module tb_detect;
  import mgo_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int DefaultLag = 64;
  localparam int DefaultWindow = 64;
  localparam int NewWindow = 32;
  localparam int PreambleRepeats = 16;
  localparam int DataSamples = 1500;
  localparam int NumTones = 12;
  localparam real SignalRms = 1448.0;
  localparam real DefaultNoiseRms = 1024.0;
  localparam int TriggerDelay = 17;
  localparam int BusySamples = 2600;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic test_en = 1'b0;
  det_cfg_t cfg_det;
  logic sample_valid = 1'b0;
  cplx16_t sample = '0;
  logic clear = 1'b0;
  logic take = 1'b0;
  logic front_en = 1'b0;
  logic hdr_wait = 1'b0;
  logic signed [StepSumWidth-1:0] gain_sum = '0;
  cplx16_t removed_dc = '0;
  logic gain_busy = 1'b0;
  logic trigger;
  cplx16_t dc;
  logic coarse_valid;
  freq_t coarse_freq;
  logic flags_valid;
  det_flags_t flags;

  always #5 clk = !clk;

  mgo_detect u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (test_en),
      .cfg_det             (cfg_det),
      .ing_det_sample_valid(sample_valid),
      .ing_det_sample      (sample),
      .seq_det_clear       (clear),
      .seq_det_take        (take),
      .seq_x_front_en      (front_en),
      .seq_det_hdr_wait    (hdr_wait),
      .ing_det_gain_sum    (gain_sum),
      .ing_det_removed_dc  (removed_dc),
      .ing_det_gain_busy   (gain_busy),
      .det_seq_trigger     (trigger),
      .det_ing_dc          (dc),
      .det_x_coarse_valid  (coarse_valid),
      .det_x_coarse_freq   (coarse_freq),
      .det_ft_flags_valid  (flags_valid),
      .det_ft_flags        (flags)
  );

  // Stimulus state
  int lag;
  int window;
  int fd;
  int cycle = 0;
  int num_samples;
  int num_packets;
  bit noise_only;
  int watchdog;
  real dc_re = 310.0;
  real level = 1.0;
  real dc_im = -170.0;
  int dc_step_at;
  real noise_rms;
  real dc_bound;
  real freq_max;

  // Sample stream plan: noise gap, then preamble and data, per packet
  int packet_start[$];
  real packet_freq[$];
  int packet_index;
  real tone_re[NumTones];
  real tone_im[NumTones];
  int tone_bin[NumTones];
  real carrier_phase;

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

  task automatic new_preamble();
    for (int tone = 0; tone < NumTones; tone++) begin
      tone_bin[tone] = 1 + int'($urandom_range(62));
      tone_re[tone]  = ($urandom_range(1) == 0) ? 1.0 : -1.0;
      tone_im[tone]  = ($urandom_range(1) == 0) ? 1.0 : -1.0;
    end
  endtask

  // Signal of sample n: preamble or data of the current packet, else silence
  function automatic void make_sample(int n, output real sig_re, output real sig_im);
    int  offset;
    real gain;
    real base_re;
    real base_im;
    sig_re = 0.0;
    sig_im = 0.0;
    if (packet_index >= packet_start.size()) return;
    offset = n - packet_start[packet_index];
    if (offset < 0) return;
    if (offset < lag * PreambleRepeats) begin
      gain = SignalRms / $sqrt(real'(NumTones));
      base_re = 0.0;
      base_im = 0.0;
      for (int tone = 0; tone < NumTones; tone++) begin
        real angle;
        angle = 2.0 * Pi * real'(tone_bin[tone] * (offset % lag)) / real'(lag);
        base_re += gain * (tone_re[tone] * $cos(angle) - tone_im[tone] * $sin(angle));
        base_im += gain * (tone_re[tone] * $sin(angle) + tone_im[tone] * $cos(angle));
      end
    end else begin
      base_re = SignalRms * gauss();
      base_im = SignalRms * gauss();
    end
    carrier_phase = 2.0 * Pi * packet_freq[packet_index] * real'(offset);
    sig_re = base_re * $cos(carrier_phase) - base_im * $sin(carrier_phase);
    sig_im = base_re * $sin(carrier_phase) + base_im * $cos(carrier_phase);
  endfunction

  // Count gated-clock edges to estimate the share of enabled flop bits
  longint edges_dc = 0;
  longint edges_quant = 0;
  longint edges_read = 0;
  longint edges_write = 0;
  longint edges_product = 0;
  longint edges_sum = 0;
  longint edges_decide = 0;
  longint edges_step = 0;
  longint edges_prod = 0;
  longint edges_corr = 0;
  longint edges_energy = 0;
  longint edges_thresh = 0;
  longint edges_rearm = 0;
  longint edges_result = 0;
  longint edges_coarse = 0;
  longint edges_block = 0;
  longint edges_snap = 0;
  longint listen_cycles = 0;

  always @(posedge u_dut.dc_clk) edges_dc++;
  always @(posedge u_dut.quant_clk) edges_quant++;
  always @(posedge u_dut.read_clk) edges_read++;
  always @(posedge u_dut.product_clk) edges_product++;
  always @(posedge u_dut.sum_clk) edges_sum++;
  always @(posedge u_dut.decide_clk) edges_decide++;
  always @(posedge u_dut.u_metric.step_clk) edges_step++;
  always @(posedge u_dut.u_metric.prod_clk) edges_prod++;
  always @(posedge u_dut.u_metric.corr_clk) edges_corr++;
  always @(posedge u_dut.u_metric.energy_clk) edges_energy++;
  always @(posedge u_dut.u_metric.thresh_clk) edges_thresh++;
  always @(posedge u_dut.u_metric.rearm_clk) edges_rearm++;
  always @(posedge u_dut.u_metric.result_clk) edges_result++;
  always @(posedge u_dut.u_coarse.coarse_clk) edges_coarse++;
  always @(posedge u_dut.u_dc.block_clk) edges_block++;
  always @(posedge u_dut.u_dc.snap_clk) edges_snap++;

  always @(posedge clk) begin
    if (rst_n) begin
      listen_cycles++;
      if (u_dut.stage[2]) edges_write++;
    end
  end

  // Flop bits behind each gate, from the register widths of the RTL
  function automatic real enabled_bits();
    longint total;
    total = 7 * listen_cycles + 100 * edges_dc + 89 * edges_quant + 60 * edges_read +
        64 * edges_write + 31 * edges_product + 81 * edges_sum + 10 * edges_decide +
        9 * edges_step + 32 * edges_prod + 32 * edges_corr + 32 * edges_energy +
        34 * edges_thresh + 34 * edges_rearm + 5 * edges_result + 108 * edges_coarse +
        69 * edges_block + 64 * edges_snap;
    return real'(total) / real'(listen_cycles);
  endfunction

  // Metric boundary vectors on a second metric instance. Every vector is checked against the
  // exact comparisons of the detector specification, with |P|^2 placed at or next to each boundary.
  localparam longint Scale = 64'd1 << 18;

  logic metric_valid = 1'b0;
  logic metric_ready = 1'b0;
  logic signed [15:0] metric_sum_re = '0;
  logic signed [15:0] metric_sum_im = '0;
  logic [15:0] metric_energy = '0;
  logic [15:0] metric_threshold = '0;
  logic [15:0] metric_rearm = '0;
  logic metric_out_valid;
  logic metric_out_ready;
  logic metric_out_above;
  logic metric_out_below;
  int metric_vectors;
  int metric_done = 0;
  int metric_errors = 0;
  bit metric_busy = 1'b0;
  bit expect_above;
  bit expect_below;

  mgo_detect_metric #(
      .SumWidth   (16),
      .EnergyWidth(16)
  ) u_metric_boundary (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .in_flush       (1'b0),
      .in_valid       (metric_valid),
      .in_ready       (metric_ready),
      .in_sum_re      (metric_sum_re),
      .in_sum_im      (metric_sum_im),
      .in_energy      (metric_energy),
      .threshold      (metric_threshold),
      .rearm_threshold(metric_rearm),
      .out_valid      (metric_out_valid),
      .out_ready      (metric_out_ready),
      .out_above      (metric_out_above),
      .out_below      (metric_out_below)
  );

  function automatic longint isqrt(longint value);
    longint root;
    if (value <= 0) return 0;
    root = longint'($sqrt(real'(value)));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  // Split a target |P|^2 into two parts, each of random sign
  task automatic set_power(longint power);
    longint re;
    longint im;
    if (power < 0) power = 0;
    re = isqrt(power);
    im = isqrt(power - re * re);
    if ($urandom_range(1) == 1) begin
      longint swap;
      swap = re;
      re   = im;
      im   = swap;
    end
    metric_sum_re = 16'($urandom_range(1) == 1 ? -re : re);
    metric_sum_im = 16'($urandom_range(1) == 1 ? -im : im);
  endtask

  task automatic next_metric_vector();
    int kind;
    longint energy_square;
    longint power;
    int root;
    int step;
    kind = int'($urandom_range(4));
    metric_energy = 16'($urandom_range(1, 65535));
    metric_threshold = 16'($urandom_range(1, 65535));
    metric_rearm = 16'($urandom_range(1, 65535));
    energy_square = longint'(metric_energy) * longint'(metric_energy);
    case (kind)
      0: begin
        // Largest |P|^2 below the re-arm boundary, and two below it
        power = (longint'(metric_rearm) * energy_square + Scale - 1) / Scale - 1;
        set_power(power - longint'($urandom_range(2)));
      end
      1: begin
        // Largest |P|^2 below the trigger boundary, and two above it
        power = (longint'(metric_threshold) * energy_square + Scale - 1) / Scale - 1;
        set_power(power + longint'($urandom_range(2)));
      end
      2: begin
        // Exact equality, 2^18 |P|^2 = T E^2
        root = int'($urandom_range(1, 255));
        step = int'($urandom_range(1, 127));
        metric_energy = 16'(512 * step);
        metric_threshold = 16'(root * root);
        metric_rearm = 16'(root * root);
        metric_sum_re = 16'(root * step);
        metric_sum_im = '0;
      end
      3: begin
        power = longint'(metric_energy) / 2;
        set_power(longint'($urandom) % (power * power + 1));
      end
      default: begin
        metric_energy = '0;
        set_power(longint'($urandom_range(1000)));
      end
    endcase
    power = longint'(metric_sum_re) * longint'(metric_sum_re) +
        longint'(metric_sum_im) * longint'(metric_sum_im);
    energy_square = longint'(metric_energy) * longint'(metric_energy);
    expect_above = metric_energy != 0 && Scale * power >= longint'(metric_threshold) * energy_square;
    expect_below = metric_energy == 0 || Scale * power < longint'(metric_rearm) * energy_square;
    metric_ready = 1'($urandom_range(1));
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      metric_valid <= 1'b0;
      if (metric_busy && metric_out_valid) begin
        if (metric_out_above !== expect_above || metric_out_below !== expect_below ||
            metric_out_ready !== metric_ready) begin
          metric_errors++;
          if (metric_errors <= 10) begin
            $display("detect: metric P = (%0d, %0d), E = %0d, T = %0d, Tr = %0d", metric_sum_re,
                     metric_sum_im, metric_energy, metric_threshold, metric_rearm);
            $display("detect: above %0b below %0b, want %0b %0b", metric_out_above,
                     metric_out_below, expect_above, expect_below);
          end
        end
        metric_done++;
        metric_busy = 1'b0;
      end else if (!metric_busy && metric_done < metric_vectors) begin
        next_metric_vector();
        metric_valid <= 1'b1;
        metric_busy = 1'b1;
      end
    end
  end

  // Drive and sample on the falling edge
  int sample_count = 0;
  int next_strobe = 40;
  int strobe_cycle[$];
  logic listening = 1'b1;
  int take_sample = -1;
  int takes = 0;
  int coarse_count = 0;
  int trigger_count = 0;
  int commit_sample;
  bit committed = 1'b0;
  bit clear_after_packet = 1'b0;
  int clear_at = -1;
  int gap_extra;
  int new_window;
  int new_dc_shift;
  int first_gap;
  int refuse_every;
  int refused = 0;
  int refused_last = -1;
  int gap_min;
  int gap_range;
  real burst_re;
  int burst_period;
  int burst_length;
  int busy_samples;
  real step_re;
  real step_im;
  bit clear_always;
  int held_gain;
  int wait_samples;
  real gain = 1.0;
  cplx16_t dc_packet = '0;

  // Gain steps as the ingress makes them: busy from the request (a restore one cycle earlier), the
  // handshake ready_delay cycles later, the sum in the cycle after it and the removed DC one cycle later.
  // The settle time counts the samples strobed from the cycle after the handshake on.
  int strobe_period;
  int settle;
  int ready_delay;
  int step_lead;
  int step_after;
  int apply_delay;
  bit step_active = 1'b0;
  bit step_restore;
  bit step_done = 1'b0;
  int step_request;
  int step_handshake;
  int step_fall;
  int step_settled;
  int step_sum;
  real step_gain;
  bit gain_pending = 1'b0;
  int gain_wait;
  int front_close = -1;
  bit closing = 1'b0;
  int step_strobe_sample = -1;

  // DC that the ingress removes at a gain sum, the packet estimate scaled by the rounded gain
  function automatic cplx16_t scaled_dc(cplx16_t packet_dc, int sum);
    longint  factor;
    longint  value;
    cplx16_t scaled;
    factor = longint'($rtoi(65536.0 * 10.0 ** (real'(sum) / 20.0) + 0.5));
    value = (longint'(packet_dc.re) * factor + 32768) >>> 16;
    scaled.re = value > 32767 ? 16'sh7fff : value < -32768 ? -16'sh8000 : 16'(value);
    value = (longint'(packet_dc.im) * factor + 32768) >>> 16;
    scaled.im = value > 32767 ? 16'sh7fff : value < -32768 ? -16'sh8000 : 16'(value);
    return scaled;
  endfunction

  cplx16_t step_dc;

  function automatic void print_dc(string tag, cplx16_t value);
    logic signed [15:0] value_re;
    logic signed [15:0] value_im;
    value_re = value.re;
    value_im = value.im;
    $fdisplay(fd, "%s %0d %0d %0d", tag, cycle, value_re, value_im);
  endfunction

  // Request a step or restore whose handshake comes in cycle handshake
  task automatic request_step(int request, int handshake, int sum, bit restore);
    step_active = 1'b1;
    step_restore = restore;
    step_request = request;
    step_handshake = handshake;
    step_fall = -1;
    step_settled = 0;
    step_sum = sum;
    $fdisplay(fd, "H %0d %0d %0d %0d", request, handshake, restore, sum);
    $display("detect: %s to %0d dB, request in cycle %0d, handshake in cycle %0d",
             restore ? "restore" : "gain step", sum, request, handshake);
  endtask

  initial begin
    string mode;
    int value;
    int gap;
    int position;
    if (!$value$plusargs("mode=%s", mode)) mode = "preamble";
    noise_only = mode == "noise";
    if (!$value$plusargs("lag=%d", lag)) lag = DefaultLag;
    if (!$value$plusargs("window=%d", window)) window = DefaultWindow;
    if (!$value$plusargs("metric_vectors=%d", metric_vectors)) metric_vectors = 0;
    if (!$value$plusargs("samples=%d", num_samples)) num_samples = noise_only ? 200000 : 40000;

    // Plan packets
    if (!$value$plusargs("first_gap=%d", first_gap)) first_gap = -1;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 2500;
    if (!$value$plusargs("gap_range=%d", gap_range)) gap_range = 2500;
    if (!$value$plusargs("dc_step_at=%d", dc_step_at)) dc_step_at = -1;
    if (!$value$plusargs("refuse_every=%d", refuse_every)) refuse_every = 0;
    if (!$value$plusargs("noise=%f", noise_rms)) noise_rms = DefaultNoiseRms;
    if ($value$plusargs("dc_re=%f", dc_re)) $display("detect: DC offset real part %.0f", dc_re);
    if ($value$plusargs("dc_im=%f", dc_im))
      $display("detect: DC offset imaginary part %.0f", dc_im);
    if (!$value$plusargs("dc_bound=%f", dc_bound)) dc_bound = -1.0;
    if (!$value$plusargs("freq_max=%f", freq_max)) freq_max = 0.0036;
    if (!$value$plusargs("burst_re=%f", burst_re)) burst_re = 0.0;
    if (!$value$plusargs("burst_period=%d", burst_period)) burst_period = 700;
    if (!$value$plusargs("burst_length=%d", burst_length)) burst_length = 12;
    if (!$value$plusargs("busy=%d", busy_samples)) busy_samples = BusySamples;
    if (!$value$plusargs("step_re=%f", step_re)) step_re = -520.0;
    if (!$value$plusargs("step_im=%f", step_im)) step_im = 260.0;
    clear_always = $test$plusargs("clear_always");
    if (!$value$plusargs("held_gain=%d", held_gain)) held_gain = 0;
    if (!$value$plusargs("wait=%d", wait_samples)) wait_samples = 0;
    if (!$value$plusargs("strobe_period=%d", strobe_period)) strobe_period = 8;
    if (!$value$plusargs("settle=%d", settle)) settle = 32;
    if (!$value$plusargs("ready_delay=%d", ready_delay)) ready_delay = 0;
    if (!$value$plusargs("step_lead=%d", step_lead)) step_lead = 3;
    if (!$value$plusargs("step_after=%d", step_after)) step_after = -1;
    if (!$value$plusargs("apply_delay=%d", apply_delay)) apply_delay = 0;
    if (burst_re != 0.0)
      $display(
          "detect: real bursts of %.0f, %0d samples every %0d", burst_re, burst_length, burst_period
      );
    position = 0;
    num_packets = 0;
    if (!noise_only) begin
      while (1) begin
        gap = gap_min + int'($urandom_range(gap_range));
        if (num_packets == 0 && first_gap >= 0) gap = first_gap;
        if (position + gap + lag * PreambleRepeats + DataSamples > num_samples) break;
        position += gap;
        packet_start.push_back(position);
        packet_freq.push_back((real'($urandom_range(2000)) - 1000.0) / 1000.0 * freq_max);
        position += lag * PreambleRepeats + DataSamples;
        num_packets++;
      end
    end
    commit_sample = noise_only ? num_samples / 2 : packet_start[num_packets/2] - 1500;
    watchdog = (strobe_period + 6) * num_samples + 1000;

    // Program a lag outside 16 to 128 over a preamble of the lag it stands for
    if (!$value$plusargs("cfg_lag=%d", value)) value = lag;
    cfg_det.lag = 8'(value);
    cfg_det.window = 8'(window);
    if (!$value$plusargs("threshold=%d", value)) value = 19661;
    cfg_det.threshold = 16'(value);
    if (!$value$plusargs("rearm=%d", value)) value = 9830;
    cfg_det.rearm_threshold = 16'(value);
    if (!$value$plusargs("hold=%d", value)) value = 16;
    cfg_det.hold_count = 8'(value);
    if (!$value$plusargs("new_window=%d", new_window)) new_window = NewWindow;
    if (!$value$plusargs("new_dc_shift=%d", new_dc_shift)) new_dc_shift = -1;
    if (!$value$plusargs("gap_extra=%d", gap_extra)) gap_extra = 4;
    if (!$value$plusargs("dc_shift=%d", value)) value = 10;
    cfg_det.dc_shift = 4'(value);
    if (!$value$plusargs("quant_shift=%d", value)) value = 9;
    cfg_det.quant_shift = 4'(value);
    if (!$value$plusargs("level_shift=%d", value)) value = 0;
    level = 1.0 / real'(1 << value);

    // Hold every clock gate open, as in scan, so that only the register enables hold the state
    if ($test$plusargs("test_en")) begin
      test_en = 1'b1;
      $display("detect: test_en high, clock gates open");
    end

    fd = $fopen("detect_dump.txt", "w");
    $fdisplay(fd, "CFG %0d %0d %0d %0d %0d %0d %0d %0d", cfg_det.lag, cfg_det.window,
              cfg_det.threshold, cfg_det.rearm_threshold, cfg_det.hold_count, cfg_det.dc_shift,
              TriggerDelay, cfg_det.quant_shift);
    for (int packet = 0; packet < num_packets; packet++) begin
      $fdisplay(fd, "P %0d %0d %.9f", packet, packet_start[packet], packet_freq[packet]);
    end
    $fdisplay(fd, "Q 0 %.3f %.3f", dc_re * level, dc_im * level);
    if (dc_bound > 0.0) $fdisplay(fd, "DCBOUND %.3f", dc_bound);
    if (dc_step_at >= 0)
      $fdisplay(fd, "Q %0d %.3f %.3f", dc_step_at, step_re * level, step_im * level);
    if ($value$plusargs("allow=%d", value)) $fdisplay(fd, "ALLOW %0d", value);
    $fdisplay(fd, "SETTLE %0d", settle);
    $display("detect: mode %s, %0d samples, %0d packets", mode, num_samples, num_packets);
    packet_index = 0;
    new_preamble();
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      sample_valid <= 1'b0;
      take <= 1'b0;
      clear <= 1'b0;

      // Strobe a sample
      if (cycle == next_strobe && sample_count < num_samples) begin
        real sig_re;
        real sig_im;
        logic signed [15:0] x_re;
        logic signed [15:0] x_im;
        if (packet_index < packet_start.size() &&
            sample_count >= packet_start[packet_index] + lag * PreambleRepeats + DataSamples) begin
          packet_index++;
          new_preamble();
        end
        make_sample(sample_count, sig_re, sig_im);

        // Apply a step to the input no earlier than the removed DC changes
        if (gain_pending && cycle >= step_handshake + 2) begin
          if (gain_wait == 0) begin
            gain = step_gain;
            gain_pending = 1'b0;
            $fdisplay(fd, "A %0d %0d", sample_count, cycle);
          end else begin
            gain_wait--;
          end
        end

        // Add a burst to the real part between packets
        // Keep the burst shorter than the lag, so it cannot correlate with itself and trigger.
        if (burst_re != 0.0 && sample_count % burst_period < burst_length &&
            (packet_index >= packet_start.size() || sample_count < packet_start[packet_index])) begin
          sig_re += burst_re;
        end
        if (sample_count == dc_step_at) begin
          dc_re = step_re;
          dc_im = step_im;
          $display("detect: DC offset steps to (%.0f, %.0f) at sample %0d", dc_re, dc_im,
                   sample_count);
        end
        x_re = to_sample(gain * level * (sig_re + noise_rms * gauss() + dc_re));
        x_im = to_sample(gain * level * (sig_im + noise_rms * gauss() + dc_im));
        sample.re <= x_re;
        sample.im <= x_im;
        $fdisplay(fd, "X %0d %0d %0d %0d", sample_count, cycle, x_re, x_im);
        sample_valid <= 1'b1;
        strobe_cycle.push_back(cycle);
        if (step_active && step_fall < 0 && cycle >= step_handshake + 1 && settle > 0) begin
          step_settled++;
          if (step_settled == settle) begin
            step_fall = cycle + 2 + int'(step_restore);
          end
        end
        if (sample_count == step_strobe_sample) begin
          step_strobe_sample = -1;
          if (step_after >= 0) begin
            request_step(cycle + step_after - ready_delay, cycle + step_after, held_gain, 1'b0);
          end
        end
        sample_count++;
        next_strobe = cycle + strobe_period + int'($urandom_range(gap_extra));
        if (step_strobe_sample < 0 && step_after < 0 && held_gain != 0 && !listening &&
            !step_done && !step_active && sample_count == take_sample + 17) begin
          request_step(next_strobe - step_lead - ready_delay, next_strobe - step_lead, held_gain,
                       1'b0);
        end
        if (sample_count % 10000 == 0) begin
          $display("detect: %0d samples, %0d takes", sample_count, takes);
        end
      end

      // Commit a new window in listen
      if (!committed && sample_count == commit_sample && cycle == next_strobe - 5) begin
        committed = 1'b1;
        cfg_det.window <= 8'(new_window);
        clear <= 1'b1;
        $fdisplay(fd, "C %0d %0d", cycle, new_window);
        $display("detect: window changed to %0d at sample %0d", new_window, sample_count);
        if (new_dc_shift >= 0) begin
          cfg_det.dc_shift <= 4'(new_dc_shift);
          $fdisplay(fd, "K %0d %0d", cycle, new_dc_shift);
          $display("detect: DC_SHIFT changed to %0d", new_dc_shift);
        end
      end

      // Record the DC filter after every sample and its period flags
      foreach (strobe_cycle[index]) begin
        int number;
        number = sample_count - strobe_cycle.size() + index;
        if (cycle == strobe_cycle[index] + 2) begin
          $fdisplay(fd, "DD %0d %0d %0d", number, u_dut.dc_re_q, u_dut.dc_im_q);
        end
        if (cycle == strobe_cycle[index] + TriggerDelay - 1 && flags_valid) begin
          $fdisplay(fd, "L %0d %0d %0d %0d", number, flags.full, flags.periodic, flags.aperiodic);
        end
      end

      // Record the trigger of every sample
      foreach (strobe_cycle[index]) begin
        if (cycle == strobe_cycle[index] + TriggerDelay) begin
          int number;
          number = sample_count - strobe_cycle.size() + index;
          $fdisplay(fd, "S %0d %0d", number, trigger);
          if (trigger) trigger_count++;
          // Refuse every packet of a chosen stride, as with no free record slot
          if (trigger && refuse_every > 0 && packet_index % refuse_every == refuse_every - 1 &&
              packet_index != refused_last) begin
            refused_last = packet_index;
            refused++;
            $fdisplay(fd, "R %0d", packet_index);
            $display("detect: packet %0d refused", packet_index);
          end
          // Take the trigger, but let the first one of a run wait a little
          if (trigger && listening && !(takes == 0 && trigger_count < 6) &&
              packet_index != refused_last) begin
            take <= 1'b1;
            listening   = 1'b0;
            take_sample = number;
            takes++;
            $fdisplay(fd, "T %0d %0d", cycle, number);
            $display("detect: take at sample %0d", number);
          end
        end
      end
      while (strobe_cycle.size() > 0 && cycle > strobe_cycle[0] + TriggerDelay) begin
        void'(strobe_cycle.pop_front());
      end

      // Run the step: busy, handshake, sum, removed DC and the end of the settle time
      if (step_active) begin
        if (cycle == step_request - int'(step_restore)) begin
          gain_busy <= 1'b1;
          $fdisplay(fd, "U %0d 1", cycle);
        end
        if (cycle == step_handshake + 1) begin
          gain_sum <= StepSumWidth'(step_sum);
          $fdisplay(fd, "G %0d %0d", cycle, step_sum);
          if (settle == 0) step_fall = step_handshake + 2 + int'(step_restore);
        end
        if (cycle == step_handshake + 2) begin
          step_dc = scaled_dc(dc_packet, step_sum);
          removed_dc <= step_dc;
          print_dc("E", step_dc);
          step_gain = 10.0 ** (real'(step_sum) / 20.0);
          gain_pending = 1'b1;
          gain_wait = apply_delay;
        end
        if (cycle == step_fall) begin
          gain_busy <= 1'b0;
          step_active = 1'b0;
          step_done   = !step_restore;
          $fdisplay(fd, "U %0d 0", cycle);
          if (step_restore) front_close = cycle + 1;
        end
      end

      // Wait for the header result at the end of the packet
      if (!listening && !closing && wait_samples > 0 && !hdr_wait && cycle == next_strobe - 3 &&
          sample_count >= take_sample + busy_samples - wait_samples) begin
        hdr_wait <= 1'b1;
        $fdisplay(fd, "W %0d 1", cycle);
      end

      // Back to listen once the packet has passed. A held step is restored first, with the
      // front-end gate open until the cycle after the restore has settled, as the sequencer keeps it.
      if (!listening && !closing && !step_active && cycle == next_strobe - 3 &&
          sample_count >= take_sample + busy_samples) begin
        closing = 1'b1;
        if (hdr_wait) begin
          hdr_wait <= 1'b0;
          $fdisplay(fd, "W %0d 0", cycle);
        end
        if (gain_sum != '0) begin
          $fdisplay(fd, "O %0d", cycle);
          request_step(cycle + 2, cycle + 2 + ready_delay, 0, 1'b1);
        end else begin
          front_close = cycle;
        end
      end

      if (cycle == front_close) begin
        front_close = -1;
        closing = 1'b0;
        listening = 1'b1;
        step_done = 1'b0;
        front_en <= 1'b0;
        $fdisplay(fd, "B %0d 0", cycle);
        clear_after_packet = !clear_after_packet || clear_always;
        if (clear_after_packet) begin
          clear_at = cycle + int'($urandom_range(12));
        end
      end

      // Clear after a packet at a random phase of the sample slot
      if (cycle == clear_at) begin
        clear <= 1'b1;
        $fdisplay(fd, "C %0d %0d", cycle, cfg_det.window);
      end

      // The front-end gate opens the cycle after the take, as the start pulses do, and the ingress
      // starts removing the packet estimate
      if (take) begin
        front_en <= 1'b1;
        $fdisplay(fd, "B %0d 1", cycle);
        dc_packet = dc;
        removed_dc <= dc;
        print_dc("E", dc);
        if (step_after >= 0 && held_gain != 0) step_strobe_sample = take_sample + 16;
      end

      if (take) begin
        logic signed [15:0] dc_re_out;
        logic signed [15:0] dc_im_out;
        dc_re_out = dc.re;
        dc_im_out = dc.im;
        $fdisplay(fd, "D %0d %0d %0d", cycle, dc_re_out, dc_im_out);
      end

      if (coarse_valid) begin
        coarse_count++;
        $fdisplay(fd, "F %0d %0d", cycle, coarse_freq);
      end

      if (sample_count >= num_samples && strobe_cycle.size() == 0 && cycle > next_strobe + 40) begin
        $fclose(fd);
        if (!noise_only && takes < num_packets - refused) begin
          $display("FAIL detect: %0d takes for %0d packets", takes, num_packets);
          $fatal(1);
        end
        if (metric_done < metric_vectors || metric_errors != 0) begin
          $display("FAIL detect: %0d of %0d metric boundary vectors wrong, %0d run", metric_errors,
                   metric_vectors, metric_done);
          $fatal(1);
        end
        if (coarse_count != takes) begin
          $display("FAIL detect: %0d coarse results for %0d takes", coarse_count, takes);
          $fatal(1);
        end
        $display("detect: %0d takes, %0d coarse results, dump written", takes, coarse_count);
        $display("detect: %.1f flop bits enabled per cycle on average, %.2f cycles per sample",
                 enabled_bits(), real'(listen_cycles) / real'(num_samples));
        $display("PASS detect");
        $finish;
      end

      if (cycle > watchdog) begin
        $display("FAIL detect: watchdog after %0d cycles", cycle);
        $fatal(1);
      end
    end
  end

endmodule
