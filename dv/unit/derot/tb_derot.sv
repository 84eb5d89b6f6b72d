// Derotator testbench

module tb_derot;
  import mgo_pkg::*;

  localparam int NumSamples = 4000;
  localparam int WatchdogCycles = 60000;
  localparam int Tolerance = 3;
  localparam real Pi = 3.14159265358979323846;

  typedef struct {
    sample_index_t index;
    real           re;
    real           im;
    longint        freq;
    int            cycle;
  } expect_t;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  int            cycle = 0;

  logic          ing_derot_sample_valid = 1'b0;
  cplx17_t       ing_derot_sample = '0;
  logic          seq_derot_start = 1'b0;
  pkt_id_t       seq_derot_pkt = '0;
  logic          seq_derot_coarse_load = 1'b0;
  freq_t         seq_derot_coarse_freq = '0;
  logic          ft_derot_fine_valid = 1'b0;
  freq_t         ft_derot_fine_freq = '0;
  logic          pilot_derot_track_valid = 1'b0;
  pkt_id_t       pilot_derot_track_pkt = '0;
  freq_t         pilot_derot_track_freq = '0;
  phase_t        pilot_derot_track_phase = '0;
  logic          fft_derot_window_valid = 1'b0;
  sample_index_t fft_derot_window_start = '0;
  logic          ft_derot_half_scale = 1'b0;
  logic          half_at_edge = 1'b0;
  logic          derot_x_sample_valid;
  dsample_t      derot_x_sample;
  freq_t         derot_x_freq;

  // Stimulus schedule by cycle
  bit            sched_strobe                   [int];
  cplx17_t       sched_value                    [int];
  bit            sched_half                     [int];
  pkt_id_t       sched_start                    [int];
  freq_t         sched_coarse                   [int];
  freq_t         sched_fine                     [int];
  freq_t         sched_track_freq               [int];
  phase_t        sched_track_phase              [int];
  pkt_id_t       sched_track_pkt                [int];
  sample_index_t sched_window                   [int];
  bit            sched_window_off               [int];

  // Reference model state
  longint        model_coarse = 0;
  longint        model_fine = 0;
  longint        model_track = 0;
  longint        model_phase = 0;
  pkt_id_t       model_pkt = '0;
  bit            model_first = 1'b1;
  longint        model_count = 0;
  bit            model_pending = 1'b0;
  longint        model_pending_freq = 0;
  longint        model_pending_phase = 0;
  int            applied = 0;
  expect_t       expected                       [$];
  int            freq_check_cycle               [$];
  longint        freq_check_value               [$];

  int            outputs = 0;
  int            dropped = 0;
  int            failures = 0;
  int            latency = -1;
  int            max_error = 0;
  int            max_error_half = 0;
  int            railed = 0;
  int            railed_half = 0;
  int            outputs_half = 0;
  int            last_strobe = 0;

  always #5 clk = !clk;

  mgo_derot dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ing_derot_sample_valid (ing_derot_sample_valid),
      .ing_derot_sample       (ing_derot_sample),
      .seq_derot_start        (seq_derot_start),
      .seq_derot_pkt          (seq_derot_pkt),
      .seq_derot_coarse_load  (seq_derot_coarse_load),
      .seq_derot_coarse_freq  (seq_derot_coarse_freq),
      .ft_derot_fine_valid    (ft_derot_fine_valid),
      .ft_derot_fine_freq     (ft_derot_fine_freq),
      .pilot_derot_track_valid(pilot_derot_track_valid),
      .pilot_derot_track_pkt  (pilot_derot_track_pkt),
      .pilot_derot_track_freq (pilot_derot_track_freq),
      .pilot_derot_track_phase(pilot_derot_track_phase),
      .fft_derot_window_valid (fft_derot_window_valid),
      .fft_derot_window_start (fft_derot_window_start),
      .ft_derot_half_scale    (ft_derot_half_scale),
      .derot_x_sample_valid   (derot_x_sample_valid),
      .derot_x_sample         (derot_x_sample),
      .derot_x_freq           (derot_x_freq)
  );

  function automatic longint wrap32(longint value);
    longint wrapped;
    wrapped = value & 64'hFFFF_FFFF;
    if (wrapped >= 64'h8000_0000) begin
      wrapped = wrapped - 64'h1_0000_0000;
    end
    return wrapped;
  endfunction

  // Round half up and saturate to the output range
  function automatic longint clamp16(real value);
    longint rounded;
    rounded = longint'($floor(value + 0.5));
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  function automatic freq_t hz_word(real turns);
    return freq_t'(longint'($floor(turns * 4294967296.0 + 0.5)));
  endfunction

  // Build the schedule
  initial begin
    int at;
    int strobe_cycles[$];
    at = 30;
    sched_start[20] = 2'd1;
    sched_coarse[20] = hz_word(0.0123);
    // Samples 1000 to 1999, 2500 to 2999 and 3500 on are rounded at half scale, and their inputs span the
    // 17-bit range. Diagonal full-scale samples saturate, and samples just inside the rail do not.
    for (int sample = 0; sample < NumSamples; sample ++) begin
      cplx17_t value;
      bit      half;
      int      span;
      half = (sample >= 1000 && sample < 2000) || (sample >= 2500 && sample < 3000) || sample >= 3500;
      span = half ? 46000 : 23000;
      value.re = 17'($urandom_range(0, 2 * span)) - 17'(span);
      value.im = 17'($urandom_range(0, 2 * span)) - 17'(span);
      if (sample % 97 == 5) begin
        value.re = half ? 17'sd65535 : 17'sd32767;
        value.im = half ? -17'sd65535 : 17'sd32767;
      end else if (sample % 89 == 7) begin
        value.re = half ? -17'sd65520 : 17'sd32755;
        value.im = '0;
      end else if (sample % 83 == 11) begin
        value.re = '0;
        value.im = half ? 17'sd65520 : -17'sd32755;
      end
      sched_strobe[at] = 1'b1;
      sched_value[at]  = value;
      strobe_cycles.push_back(at);
      at += 8 + $urandom_range(0, 4);
    end

    // Raise the scale between the output of one sample and the rounding of the next, as fine timing does,
    // and drop it at the restarts
    sched_half[strobe_cycles[999]+27] = 1'b1;
    sched_half[strobe_cycles[2499]+27] = 1'b1;
    sched_half[strobe_cycles[3499]+27] = 1'b1;

    // Coarse reloads one cycle before, on and one cycle after a strobe
    for (int event_index = 0; event_index < 12; event_index++) begin
      int base;
      base = strobe_cycles[100+event_index*61];
      sched_coarse[base+(event_index%3)-1] =
          hz_word((real'($urandom_range(0, 2000)) - 1000.0) * 1.0e-5);
    end

    // Fine updates at the same three offsets
    for (int event_index = 0; event_index < 6; event_index++) begin
      int base;
      base = strobe_cycles[130+event_index*113];
      sched_fine[base+(event_index%3)-1] =
          hz_word((real'($urandom_range(0, 200)) - 100.0) * 1.0e-6);
    end

    // Tracking for packet 1 at windows 900 and 1200, one for another packet is ignored
    sched_track_pkt[strobe_cycles[850]] = 2'd1;
    sched_track_freq[strobe_cycles[850]] = hz_word(2.5e-5);
    sched_track_phase[strobe_cycles[850]] = phase_t'(32'h1000_0000);
    sched_window[strobe_cycles[860]] = sample_index_t'(900);
    sched_track_pkt[strobe_cycles[1000]] = 2'd3;
    sched_track_freq[strobe_cycles[1000]] = hz_word(4.0e-3);
    sched_track_phase[strobe_cycles[1000]] = phase_t'(32'h4000_0000);
    sched_window[strobe_cycles[1010]] = sample_index_t'(1100);
    sched_track_pkt[strobe_cycles[1150]] = 2'd1;
    sched_track_freq[strobe_cycles[1150]] = hz_word(-3.0e-5);
    sched_track_phase[strobe_cycles[1150]] = phase_t'(32'hF000_0000);
    sched_window[strobe_cycles[1160]] = sample_index_t'(1200);
    sched_window_off[strobe_cycles[1300]] = 1'b1;

    // A pending update whose window is not valid waits
    sched_track_pkt[strobe_cycles[1400]] = 2'd1;
    sched_track_freq[strobe_cycles[1400]] = hz_word(1.0e-5);
    sched_track_phase[strobe_cycles[1400]] = phase_t'(32'h0800_0000);
    sched_window[strobe_cycles[1600]] = sample_index_t'(1700);

    // Restart one cycle after a strobe, then on a strobe
    sched_start[strobe_cycles[2000]+1] = 2'd2;
    sched_half[strobe_cycles[2000]+2] = 1'b0;
    sched_coarse[strobe_cycles[2000]+1] = hz_word(-0.0201);
    sched_window_off[strobe_cycles[2000]+1] = 1'b1;
    sched_track_pkt[strobe_cycles[2100]] = 2'd1;
    sched_track_freq[strobe_cycles[2100]] = hz_word(7.0e-5);
    sched_track_phase[strobe_cycles[2100]] = phase_t'(32'h2000_0000);
    sched_track_pkt[strobe_cycles[2200]] = 2'd2;
    sched_track_freq[strobe_cycles[2200]] = hz_word(-6.0e-5);
    sched_track_phase[strobe_cycles[2200]] = phase_t'(32'h3000_0000);
    sched_window[strobe_cycles[2210]] = sample_index_t'(400);
    sched_start[strobe_cycles[3000]] = 2'd3;
    sched_half[strobe_cycles[3000]+1] = 1'b0;
    sched_window_off[strobe_cycles[3000]] = 1'b1;
    last_strobe = strobe_cycles[NumSamples-1];
  end

  // Drive one cycle of the schedule just after the clock edge
  always @(posedge clk) begin
    #1;
    ing_derot_sample_valid <= sched_strobe.exists(cycle);
    ing_derot_sample <= sched_value.exists(cycle) ? sched_value[cycle] : cplx17_t'('x);
    if (sched_half.exists(cycle)) begin
      ft_derot_half_scale <= sched_half[cycle];
    end
    seq_derot_start <= sched_start.exists(cycle);
    seq_derot_pkt <= sched_start.exists(cycle) ? sched_start[cycle] : pkt_id_t'(0);
    seq_derot_coarse_load <= sched_coarse.exists(cycle);
    seq_derot_coarse_freq <= sched_coarse.exists(cycle) ? sched_coarse[cycle] : freq_t'('x);
    ft_derot_fine_valid <= sched_fine.exists(cycle);
    ft_derot_fine_freq <= sched_fine.exists(cycle) ? sched_fine[cycle] : freq_t'('x);
    pilot_derot_track_valid <= sched_track_pkt.exists(cycle);
    pilot_derot_track_pkt <= sched_track_pkt.exists(cycle) ? sched_track_pkt[cycle] : pkt_id_t'(0);
    pilot_derot_track_freq <= sched_track_freq.exists(cycle) ? sched_track_freq[cycle] : freq_t'(0);
    pilot_derot_track_phase <= sched_track_phase.exists(
        cycle
    ) ? sched_track_phase[cycle] : phase_t'(0);
    if (sched_window.exists(cycle)) begin
      fft_derot_window_valid <= 1'b1;
      fft_derot_window_start <= sched_window[cycle];
    end else if (sched_window_off.exists(cycle)) begin
      fft_derot_window_valid <= 1'b0;
    end
  end

  // Double-precision model, terms as they stand after the pulses of the strobe cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      bit apply;
      apply = 1'b0;
      if (ing_derot_sample_valid && !seq_derot_start && model_pending && fft_derot_window_valid &&
          sample_index_t'(model_count) == fft_derot_window_start) begin
        apply = 1'b1;
      end
      // A start drops the samples still in flight
      if (seq_derot_start) begin
        dropped += expected.size();
        expected.delete();
        model_fine  = 0;
        model_track = 0;
        model_first = 1'b1;
        model_count = 0;
        model_pkt   = seq_derot_pkt;
      end
      if (seq_derot_coarse_load) model_coarse = longint'(seq_derot_coarse_freq);
      if (ft_derot_fine_valid) model_fine = longint'(ft_derot_fine_freq);
      if (ing_derot_sample_valid) begin
        expect_t entry;
        longint  freq;
        longint  add;
        real     turns;
        add = 0;
        if (apply) begin
          model_track = model_pending_freq;
          add = model_pending_phase;
          applied++;
        end
        freq = wrap32(model_coarse + model_fine + model_track);
        model_phase = model_first ? wrap32(add) : wrap32(model_phase + freq + add);
        model_first = 1'b0;
        turns = real'(model_phase) / 4294967296.0;
        entry.index = sample_index_t'(model_count);
        entry.re = real'(ing_derot_sample.re) * $cos(2.0 * Pi * turns) +
            real'(ing_derot_sample.im) * $sin(2.0 * Pi * turns);
        entry.im = real'(ing_derot_sample.im) * $cos(2.0 * Pi * turns) -
            real'(ing_derot_sample.re) * $sin(2.0 * Pi * turns);
        entry.freq = freq;
        entry.cycle = cycle;
        expected.push_back(entry);
        freq_check_cycle.push_back(cycle + 5);
        freq_check_value.push_back(freq);
        model_count++;
      end
      if (seq_derot_start) begin
        model_pending = 1'b0;
      end else if (pilot_derot_track_valid && pilot_derot_track_pkt == model_pkt) begin
        model_pending = 1'b1;
        model_pending_freq = longint'(pilot_derot_track_freq);
        model_pending_phase = longint'(pilot_derot_track_phase);
      end else if (apply) begin
        model_pending = 1'b0;
      end
    end
  end

  // The output register takes the scale at the edge before the output strobe
  always @(posedge clk) begin
    half_at_edge <= ft_derot_half_scale;
  end

  // Compare outputs
  always @(posedge clk) begin
    if (rst_n && derot_x_sample_valid) begin
      expect_t entry;
      longint expect_re;
      longint expect_im;
      real divisor;
      int error_re;
      int error_im;
      if (expected.size() == 0) begin
        $display("FAIL derot: output with no input pending at cycle %0d", cycle);
        $fatal(1);
      end
      entry = expected.pop_front();
      if (latency < 0) begin
        latency = cycle - entry.cycle;
        $display("derot: latency %0d cycles", latency);
      end else if (cycle - entry.cycle != latency) begin
        $display("derot: sample %0d latency %0d, expected %0d", outputs, cycle - entry.cycle,
                 latency);
        failures++;
      end
      divisor = half_at_edge ? 2.0 : 1.0;
      expect_re = clamp16(entry.re / divisor);
      expect_im = clamp16(entry.im / divisor);
      error_re = int'(longint'(derot_x_sample.value.re) - expect_re);
      error_im = int'(longint'(derot_x_sample.value.im) - expect_im);
      if (error_re < 0) error_re = -error_re;
      if (error_im < 0) error_im = -error_im;
      if (half_at_edge) begin
        outputs_half++;
        if (error_re > max_error_half) max_error_half = error_re;
        if (error_im > max_error_half) max_error_half = error_im;
      end else begin
        if (error_re > max_error) max_error = error_re;
        if (error_im > max_error) max_error = error_im;
      end
      if (entry.re / divisor > 32768.0 || entry.re / divisor < -32769.0 ||
          entry.im / divisor > 32768.0 || entry.im / divisor < -32769.0) begin
        if (half_at_edge) railed_half++;
        else railed++;
      end
      if (derot_x_sample.index != entry.index || error_re > Tolerance || error_im > Tolerance) begin
        if (failures < 10) begin
          $display("derot: sample %0d index %0d (%0d) scale %0d value %0d,%0d expected %0d,%0d",
                   outputs, derot_x_sample.index, entry.index, half_at_edge,
                   derot_x_sample.value.re, derot_x_sample.value.im, expect_re, expect_im);
        end
        failures++;
      end
      outputs++;
      if (outputs % 1000 == 0) begin
        $display("derot: %0d samples checked, largest error %0d LSB at the input scale, %0d at half scale",
                 outputs, max_error, max_error_half);
      end
    end
    if (freq_check_cycle.size() != 0 && freq_check_cycle[0] == cycle) begin
      void'(freq_check_cycle.pop_front());
      if (longint'(derot_x_freq) != freq_check_value[0]) begin
        if (failures < 10) begin
          $display("derot: frequency word %0d, expected %0d at cycle %0d", derot_x_freq,
                   freq_check_value[0], cycle);
        end
        failures++;
      end
      void'(freq_check_value.pop_front());
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("FAIL derot: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle > last_strobe + 100 && last_strobe > 0);
    if (outputs + dropped != NumSamples) begin
      $display("FAIL derot: %0d outputs and %0d dropped at starts for %0d inputs", outputs,
               dropped, NumSamples);
      $fatal(1);
    end
    if (applied != 4) begin
      $display("FAIL derot: model applied %0d tracking updates, schedule expects 4", applied);
      $fatal(1);
    end
    if (outputs_half < 1000 || railed == 0 || railed_half == 0) begin
      $display("FAIL derot: %0d outputs at half scale, %0d and %0d beyond the rail, schedule expects more",
               outputs_half, railed, railed_half);
      $fatal(1);
    end
    if (failures != 0) begin
      $display("FAIL derot: %0d mismatches", failures);
      $fatal(1);
    end
    $display("derot: %0d samples (%0d at half scale), %0d dropped at starts, %0d tracking updates",
             outputs, outputs_half, dropped, applied);
    $display("derot: largest error %0d LSB at the input scale and %0d at half scale, %0d and %0d beyond the rail",
             max_error, max_error_half, railed, railed_half);
    $display("PASS derot");
    $finish;
  end

endmodule
