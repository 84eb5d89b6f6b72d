// Always-on packet detector

module mgo_detect
  import mgo_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           test_en,
    input  det_cfg_t                       cfg_det,
    input  logic                           ing_det_sample_valid,
    input  cplx16_t                        ing_det_sample,
    input  logic                           seq_det_clear,
    input  logic                           seq_det_take,
    input  logic                           seq_x_front_en,
    input  logic                           seq_det_hdr_wait,
    input  logic signed [StepSumWidth-1:0] ing_det_gain_sum,
    input  cplx16_t                        ing_det_removed_dc,
    input  logic                           ing_det_gain_busy,
    output logic                           det_seq_trigger,
    output cplx16_t                        det_ing_dc,
    output logic                           det_x_coarse_valid,
    output freq_t                          det_x_coarse_freq,
    output logic                           det_ft_flags_valid,
    output det_flags_t                     det_ft_flags
);

  // Reduced-precision samples keep four bits per part after a programmable shift
  localparam int QuantWidth = 4;
  localparam int QuantMax = 7;
  localparam int LagMin = 16;
  localparam int LagMax = 128;
  localparam int WindowMax = 128;
  localparam int Depth = LagMax + WindowMax;
  localparam int AddrWidth = $clog2(Depth);
  localparam int FillWidth = AddrWidth + 1;
  localparam int DcFracWidth = 16;
  localparam int DcWidth = SampleWidth + DcFracWidth;
  localparam int DiffWidth = DcWidth + 1;
  localparam int DcFreeWidth = SampleWidth + 2;
  localparam int TermWidth = 2 * QuantWidth + 1;
  localparam int DeltaWidth = TermWidth + 1;
  localparam int SumWidth = 16;
  localparam int EnergyWidth = 16;
  localparam int RunWidth = 8;
  localparam int NumStages = 7;

  typedef logic signed [DcWidth-1:0] dc_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [DcFreeWidth-1:0] dcfree_t;
  typedef logic signed [QuantWidth-1:0] quant_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [FillWidth-1:0] fill_t;

  typedef struct packed {
    quant_t im;
    quant_t re;
  } qsample_t;

  typedef struct packed {
    term_t im;
    term_t re;
  } term_pair_t;

  // Legal ranges of lag, window and hold count
  fill_t lag;
  fill_t window;
  logic [RunWidth-1:0] hold_count;

  assign lag = cfg_det.lag < 8'(LagMin) ? fill_t'(LagMin) :
      cfg_det.lag > 8'(LagMax) ? fill_t'(LagMax) : fill_t'(cfg_det.lag);
  assign window = cfg_det.window == '0 ? fill_t'(1) :
      cfg_det.window > 8'(WindowMax) ? fill_t'(WindowMax) : fill_t'(cfg_det.window);
  assign hold_count = cfg_det.hold_count == '0 ? RunWidth'(1) : cfg_det.hold_count;

  // Stage strobes on the detector clock
  logic [NumStages:1] stage_q;
  logic [NumStages:0] stage;

  assign stage = {stage_q, ing_det_sample_valid};

  // A clear drops every sample in flight. This also removes a strobe left frozen by a closed gate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (stage != '0 || seq_det_clear) begin
      stage_q <= seq_det_clear ? '0 : stage[NumStages-1:0];
    end
  end

  // Stage gates
  logic metric_valid;
  logic metric_ready;
  logic metric_above;
  logic metric_below;
  logic dc_clk;
  logic quant_clk;
  logic read_clk;
  logic product_clk;
  logic sum_clk;
  logic decide_clk;

  mgo_clock_gate u_dc_gate (
      .clk    (clk),
      .en     (stage[0]),
      .test_en(test_en),
      .gclk   (dc_clk)
  );

  mgo_clock_gate u_quant_gate (
      .clk    (clk),
      .en     (stage[1]),
      .test_en(test_en),
      .gclk   (quant_clk)
  );

  mgo_clock_gate u_read_gate (
      .clk    (clk),
      .en     (stage[2] || stage[3] || stage[4] || seq_det_clear),
      .test_en(test_en),
      .gclk   (read_clk)
  );

  mgo_clock_gate u_product_gate (
      .clk    (clk),
      .en     (stage[5]),
      .test_en(test_en),
      .gclk   (product_clk)
  );

  mgo_clock_gate u_sum_gate (
      .clk    (clk),
      .en     (stage[6] || seq_det_clear || seq_det_take),
      .test_en(test_en),
      .gclk   (sum_clk)
  );

  mgo_clock_gate u_decide_gate (
      .clk    (clk),
      .en     (metric_valid || seq_det_clear || seq_det_take),
      .test_en(test_en),
      .gclk   (decide_clk)
  );

  // Subtract the DC estimate and form its next step
  dc_t dc_re_q;
  dc_t dc_im_q;
  dcfree_t dcfree_re_q1;
  dcfree_t dcfree_im_q1;
  dc_t dc_step_re_q1;
  dc_t dc_step_im_q1;

  function automatic logic signed [SampleWidth:0] round_dc(dc_t dc);
    logic signed [DcWidth:0] rounded;
    rounded = (DcWidth + 1)'(dc) + (DcWidth + 1)'(1 <<< (DcFracWidth - 1));
    return (SampleWidth + 1)'(rounded >>> DcFracWidth);
  endfunction

  function automatic dcfree_t remove_dc(logic signed [SampleWidth-1:0] sample, dc_t dc);
    return dcfree_t'(sample) - dcfree_t'(round_dc(dc));
  endfunction

  function automatic logic signed [SampleWidth-1:0] dc_estimate(dc_t dc);
    logic signed [SampleWidth:0] rounded;
    rounded = round_dc(dc);
    if (rounded > (SampleWidth + 1)'(16'sh7fff)) begin
      return 16'sh7fff;
    end
    return SampleWidth'(rounded);
  endfunction

  // A part of 8 * 2^QUANT_SHIFT or more is far above a noise floor of 1 to 2 LSB after the shift
  function automatic logic part_loud(dcfree_t value, logic [3:0] shift);
    logic [DcFreeWidth-2:0] magnitude;
    magnitude = value[DcFreeWidth-1] ? ~value[DcFreeWidth-2:0] : value[DcFreeWidth-2:0];
    return (magnitude >> (5'(shift) + 5'd3)) != '0;
  endfunction

  logic loud_re;
  logic loud_im;
  logic block_busy;
  logic block_guard;
  logic block_reload;
  logic block_reload_fresh;
  logic block_taken;
  logic block_step_hold;
  cplx16_t block_fresh;
  cplx16_t reload_dc;

  assign loud_re = part_loud(remove_dc(ing_det_sample.re, dc_re_q), cfg_det.quant_shift);
  assign loud_im = part_loud(remove_dc(ing_det_sample.im, dc_im_q), cfg_det.quant_shift);

  // Count the first samples after reset, while the estimate settles as a running mean
  localparam int SettleWidth = 16;

  logic [SettleWidth-1:0] settle_q;
  logic settled_q;
  logic settled;
  logic [3:0] dc_step_shift;

  assign settled = settled_q || settle_q >= SettleWidth'(1) << cfg_det.dc_shift;

  always_comb begin
    dc_step_shift = '0;
    for (int bit_index = 1; bit_index < SettleWidth; bit_index++) begin
      if (settle_q[bit_index]) begin
        dc_step_shift = 4'(bit_index);
      end
    end
    if (settled) begin
      dc_step_shift = cfg_det.dc_shift;
    end
  end

  always_ff @(posedge quant_clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q  <= SettleWidth'(1);
      settled_q <= 1'b0;
    end else if (stage[1] && settled) begin
      settled_q <= 1'b1;
    end else if (stage[1]) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Step the estimate
  function automatic dc_t full_step(logic signed [SampleWidth-1:0] sample, dc_t dc,
                                    logic [3:0] shift);
    return DcWidth'(((diff_t'(sample) <<< DcFracWidth) - diff_t'(dc)) >>> shift);
  endfunction

  dcfree_t dcfree_re;
  dcfree_t dcfree_im;
  dc_t loud_step;
  dc_t dc_step_re;
  dc_t dc_step_im;

  assign dcfree_re = remove_dc(ing_det_sample.re, dc_re_q);
  assign dcfree_im = remove_dc(ing_det_sample.im, dc_im_q);
  assign loud_step = DcWidth'(diff_t'(1) <<< (6'(cfg_det.quant_shift) + 6'(DcFracWidth + 3) -
      6'(cfg_det.dc_shift)));

  // Move a settled estimate by a fixed step towards a loud part during a packet and the guard after it.
  // A loud part there is signal, and its full step would leave a residue that the metric sees as a
  // slowly decaying offset once the signal ends.
  always_comb begin
    dc_step_re = full_step(ing_det_sample.re, dc_re_q, dc_step_shift);
    dc_step_im = full_step(ing_det_sample.im, dc_im_q, dc_step_shift);
    if (settled && (block_busy || block_guard) && loud_re) begin
      dc_step_re = dcfree_re[DcFreeWidth-1] ? -loud_step : loud_step;
    end
    if (settled && (block_busy || block_guard) && loud_im) begin
      dc_step_im = dcfree_im[DcFreeWidth-1] ? -loud_step : loud_step;
    end

    // Restore the estimate of listen after a packet, which also undoes a gain step ahead of the DC
    if (block_reload) begin
      dc_step_re = (dc_t'(reload_dc.re) <<< DcFracWidth) - dc_re_q;
      dc_step_im = (dc_t'(reload_dc.im) <<< DcFracWidth) - dc_im_q;
    end

    // Hold the DC that the ingress removes while a packet waits for its header result. The front end
    // stays open for a take in TRACK, so the loud steps of the packet's data are never reloaded away.
    // The same hold through a gain step keeps the DC from before the step out of the metric.
    // A packet that took the blocker's own estimate is not held, because that estimate holds part of
    // the preamble.
    if ((seq_det_hdr_wait || block_step_hold) && block_taken) begin
      dc_step_re = (dc_t'(ing_det_removed_dc.re) <<< DcFracWidth) - dc_re_q;
      dc_step_im = (dc_t'(ing_det_removed_dc.im) <<< DcFracWidth) - dc_im_q;
    end
  end

  always_ff @(posedge dc_clk or negedge rst_n) begin
    if (!rst_n) begin
      dcfree_re_q1  <= '0;
      dcfree_im_q1  <= '0;
      dc_step_re_q1 <= '0;
      dc_step_im_q1 <= '0;
    end else begin
      if (stage[0]) begin
        dcfree_re_q1  <= dcfree_re;
        dcfree_im_q1  <= dcfree_im;
        dc_step_re_q1 <= dc_step_re;
        dc_step_im_q1 <= dc_step_im;
      end
    end
  end

  // Estimate the DC before the packet from block means of quiet samples
  localparam int DcBlockLog2 = 9;

  logic block_loud;
  logic [DcBlockLog2:0] block_age_limit;
  logic [1:0] fresh_shift;
  logic block_dc_valid;
  cplx16_t block_dc;

  assign block_busy = seq_x_front_en || det_seq_trigger || seq_det_take;
  assign block_loud = loud_re || loud_im;
  assign block_age_limit = (DcBlockLog2 + 1)'(lag) + (DcBlockLog2 + 1)'(window) +
      (DcBlockLog2 + 1)'(hold_count) + 1'b1;

  // Fresh mean over the largest power of two not above the lag
  assign fresh_shift = lag >= fill_t'(128) ? 2'd3 : lag >= fill_t'(64) ? 2'd2 :
      lag >= fill_t'(32) ? 2'd1 : 2'd0;
  assign reload_dc = block_reload_fresh ? block_fresh : det_ing_dc;

  mgo_detect_dc #(
      .BlockLog2(DcBlockLog2)
  ) u_dc (
      .clk           (clk),
      .rst_n         (rst_n),
      .test_en       (test_en),
      .sample_valid  (stage[0]),
      .sample        (ing_det_sample),
      .sample_loud   (block_loud),
      .clear         (seq_det_clear),
      .busy          (block_busy),
      .take          (seq_det_take),
      .gain_busy     (ing_det_gain_busy),
      .age_limit     (block_age_limit),
      .fresh_shift   (fresh_shift),
      .quant_shift   (cfg_det.quant_shift),
      .guard         (block_guard),
      .reload        (block_reload),
      .reload_fresh  (block_reload_fresh),
      .taken_block   (block_taken),
      .step_hold     (block_step_hold),
      .fresh         (block_fresh),
      .estimate_valid(block_dc_valid),
      .estimate      (block_dc)
  );

  // Follow the gain held since listen with whole bits of shift, so that the noise stays in range
  localparam int StepSumMax = (1 << (GainStepWidth - 1)) - 1;
  localparam int ShiftSumWidth = 6;

  typedef logic signed [ShiftSumWidth-1:0] shift_sum_t;

  // Whole bits of a gain step, the floor of S / 6.0206 over the sum's range
  function automatic shift_sum_t gain_bits(int step);
    if (step > 0) begin
      return shift_sum_t'((step - 1) / 6);
    end else if (step < 0) begin
      return -shift_sum_t'((-step - 1) / 6 + 1);
    end
    return '0;
  endfunction

  shift_sum_t gain_bits_table[2*StepSumMax+1];

  for (genvar index = 0; index <= 2 * StepSumMax; index++) begin : g_gain_bits
    assign gain_bits_table[index] = gain_bits(index - StepSumMax);
  end

  logic [3:0] quant_shift_q;
  logic [3:0] quant_shift_target;
  shift_sum_t shift_sum;
  logic [$clog2(2*StepSumMax+1)-1:0] gain_index;
  logic shift_clk;

  assign gain_index = ($clog2(2 * StepSumMax + 1))'(ing_det_gain_sum + StepSumWidth'(StepSumMax));
  assign shift_sum = shift_sum_t'(cfg_det.quant_shift) + gain_bits_table[gain_index];
  assign quant_shift_target = shift_sum < 0 ? 4'd0 : shift_sum > shift_sum_t'(15) ? 4'd15 :
      shift_sum[3:0];

  mgo_clock_gate u_shift_gate (
      .clk    (clk),
      .en     (quant_shift_target != quant_shift_q),
      .test_en(test_en),
      .gclk   (shift_clk)
  );

  always_ff @(posedge shift_clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_shift_q <= '0;
    end else if (quant_shift_target != quant_shift_q) begin
      quant_shift_q <= quant_shift_target;
    end
  end

  // Update the DC estimate and quantize
  qsample_t quant_q2;

  typedef logic signed [DcFreeWidth:0] rounded_t;

  function automatic quant_t quantize(dcfree_t value, logic [3:0] shift);
    rounded_t half;
    rounded_t scaled;
    half   = (shift == '0) ? '0 : rounded_t'(1) <<< (shift - 4'd1);
    scaled = (rounded_t'(value) + half) >>> shift;
    if (scaled > rounded_t'(QuantMax)) begin
      return quant_t'(QuantMax);
    end else if (scaled < -rounded_t'(QuantMax)) begin
      return -quant_t'(QuantMax);
    end
    return quant_t'(scaled);
  endfunction

  always_ff @(posedge quant_clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_re_q <= '0;
      dc_im_q <= '0;
    end else if (stage[1]) begin
      dc_re_q <= dc_re_q + dc_step_re_q1;
      dc_im_q <= dc_im_q + dc_step_im_q1;
    end
  end

  // Scale a loud sample down by whole powers of two instead of clipping each part. Clipping the parts
  // separately pulls the correlation angle towards multiples of a quarter turn, which biased the coarse
  // frequency by several hundred hertz at 20 dB SNR.
  //
  // Both parts fit at a shift s >= 1 exactly when m < 15 * 2^(s-1), with m the larger of the parts after
  // a one's complement of negative values. With the leading one of m at bit p, the smallest such s is
  // p - 2, plus one when bits p to p - 3 are all set. At s = 0 a part of -8 does not fit although its
  // complement is 7, so that shift is tested on the parts themselves.
  typedef logic [DcFreeWidth-2:0] magnitude_t;

  function automatic magnitude_t ones_magnitude(dcfree_t value);
    return magnitude_t'(value[DcFreeWidth-1] ? ~value : value);
  endfunction

  function automatic logic fits_unshifted(dcfree_t value);
    return value >= -dcfree_t'(QuantMax) && value <= dcfree_t'(QuantMax);
  endfunction

  magnitude_t magnitude_re;
  magnitude_t magnitude_im;
  magnitude_t quant_magnitude;
  logic [3:0] fit_shift;
  logic [3:0] quant_shift_d;

  assign magnitude_re = ones_magnitude(dcfree_re_q1);
  assign magnitude_im = ones_magnitude(dcfree_im_q1);
  assign quant_magnitude = magnitude_re > magnitude_im ? magnitude_re : magnitude_im;

  always_comb begin
    fit_shift = 4'd1;
    for (int lead = 3; lead < DcFreeWidth - 1; lead++) begin
      if (quant_magnitude[lead]) begin
        fit_shift = 4'(lead - 2) + 4'(&quant_magnitude[lead-:4]);
      end
    end
    if (fits_unshifted(dcfree_re_q1) && fits_unshifted(dcfree_im_q1)) begin
      fit_shift = '0;
    end
    quant_shift_d = fit_shift > quant_shift_q ? fit_shift : quant_shift_q;
  end

  always_ff @(posedge quant_clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_q2 <= '0;
    end else begin
      if (stage[1]) begin
        quant_q2.re <= quantize(dcfree_re_q1, quant_shift_d);
        quant_q2.im <= quantize(dcfree_im_q1, quant_shift_d);
      end
    end
  end

  // Write the delay line and read the three older samples on successive cycles
  addr_t write_addr_q;
  addr_t sample_addr_q3;
  addr_t read_addr;
  fill_t fill_q;
  qsample_t read_data;
  qsample_t new_q3;
  qsample_t old_lag_q3;
  qsample_t old_q4;
  qsample_t lag_q5;
  logic add_q3;
  logic remove_q3;
  logic ready_q3;

  // Reading lag + window back first is safe even when it wraps onto the write address
  always_comb begin
    if (stage[2]) begin
      read_addr = write_addr_q - addr_t'(window) - addr_t'(lag);
    end else if (stage[3]) begin
      read_addr = sample_addr_q3 - addr_t'(window);
    end else begin
      read_addr = sample_addr_q3 - addr_t'(lag);
    end
  end

  mgo_detect_delay #(
      .Depth    (Depth),
      .BankDepth(8),
      .Width    ($bits(qsample_t))
  ) u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .test_en   (test_en),
      .write_en  (stage[2]),
      .write_addr(write_addr_q),
      .write_data(quant_q2),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      fill_q <= '0;
    end else begin
      if (stage[2]) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (seq_det_clear) begin
        fill_q <= '0;
      end else if (stage[2] && fill_q < lag + window) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_addr_q3 <= '0;
      new_q3 <= '0;
      old_lag_q3 <= '0;
      add_q3 <= '0;
      remove_q3 <= '0;
      ready_q3 <= '0;
      old_q4 <= '0;
      lag_q5 <= '0;
    end else begin
      if (stage[2]) begin
        sample_addr_q3 <= write_addr_q;
        new_q3 <= quant_q2;
        old_lag_q3 <= read_data;
        add_q3 <= fill_q >= lag;
        remove_q3 <= fill_q >= lag + window;
        ready_q3 <= fill_q >= lag + window - 1'b1;
      end
      if (stage[3]) begin
        old_q4 <= read_data;
      end
      if (stage[4]) begin
        lag_q5 <= read_data;
      end
    end
  end

  // Form the products entering and leaving the window
  delta_t corr_delta_re_q6;
  delta_t corr_delta_im_q6;
  delta_t energy_delta_q6;
  logic   ready_q6;

  function automatic term_pair_t corr_term(qsample_t now, qsample_t past);
    term_pair_t term;
    term.re = term_t'(now.re * past.re) + term_t'(now.im * past.im);
    term.im = term_t'(now.im * past.re) - term_t'(now.re * past.im);
    return term;
  endfunction

  function automatic term_t energy_term(qsample_t now, qsample_t past);
    return term_t'(now.re * now.re) + term_t'(now.im * now.im) + term_t'(past.re * past.re) +
        term_t'(past.im * past.im);
  endfunction

  term_pair_t corr_new;
  term_pair_t corr_old;

  assign corr_new = add_q3 ? corr_term(new_q3, lag_q5) : '0;
  assign corr_old = remove_q3 ? corr_term(old_q4, old_lag_q3) : '0;

  always_ff @(posedge product_clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_delta_re_q6 <= '0;
      corr_delta_im_q6 <= '0;
      energy_delta_q6 <= '0;
      ready_q6 <= '0;
    end else if (stage[5]) begin
      corr_delta_re_q6 <= delta_t'(corr_new.re) - delta_t'(corr_old.re);
      corr_delta_im_q6 <= delta_t'(corr_new.im) - delta_t'(corr_old.im);
      energy_delta_q6 <= (add_q3 ? delta_t'(energy_term(
          new_q3, lag_q5
      )) : '0) - (remove_q3 ? delta_t'(energy_term(
          old_q4, old_lag_q3
      )) : '0);
      ready_q6 <= ready_q3;
    end
  end

  // Running sums
  sum_t sum_re_q;
  sum_t sum_im_q;
  logic [EnergyWidth-1:0] energy_q;
  logic ready_q7;

  always_ff @(posedge sum_clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re_q   <= '0;
      sum_im_q   <= '0;
      energy_q   <= '0;
      ready_q7   <= 1'b0;
      det_ing_dc <= '0;
    end else begin
      if (seq_det_clear) begin
        sum_re_q <= '0;
        sum_im_q <= '0;
        energy_q <= '0;
        ready_q7 <= 1'b0;
      end else if (stage[6]) begin
        sum_re_q <= sum_re_q + sum_t'(corr_delta_re_q6);
        sum_im_q <= sum_im_q + sum_t'(corr_delta_im_q6);
        energy_q <= energy_q + EnergyWidth'(energy_delta_q6);
        ready_q7 <= ready_q6;
      end
      if (seq_det_take && block_dc_valid) begin
        det_ing_dc <= block_dc;
      end else if (seq_det_take) begin
        det_ing_dc.re <= dc_estimate(dc_re_q);
        det_ing_dc.im <= dc_estimate(dc_im_q);
      end
    end
  end

  // Plateau metric

  mgo_detect_metric #(
      .SumWidth   (SumWidth),
      .EnergyWidth(EnergyWidth)
  ) u_metric (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .in_flush       (seq_det_clear),
      .in_valid       (stage[7]),
      .in_ready       (ready_q7),
      .in_sum_re      (sum_re_q),
      .in_sum_im      (sum_im_q),
      .in_energy      (energy_q),
      .threshold      (cfg_det.threshold),
      .rearm_threshold(cfg_det.rearm_threshold),
      .out_valid      (metric_valid),
      .out_ready      (metric_ready),
      .out_above      (metric_above),
      .out_below      (metric_below)
  );

  // Hand the metric's own flags to fine timing
  assign det_ft_flags_valid = metric_valid;
  assign det_ft_flags = '{full: metric_ready, periodic: metric_above, aperiodic: metric_below};

  // Arm, count and trigger
  logic armed_q;
  logic [RunWidth-1:0] run_q;
  logic [RunWidth-1:0] run_next;

  assign run_next = run_q == '1 ? run_q : run_q + 1'b1;

  always_ff @(posedge decide_clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
      run_q <= '0;
      det_seq_trigger <= 1'b0;
    end else if (seq_det_clear) begin
      armed_q <= 1'b1;
      run_q <= '0;
      det_seq_trigger <= 1'b0;
    end else if (seq_det_take) begin
      armed_q <= 1'b0;
      run_q <= '0;
      det_seq_trigger <= 1'b0;
    end else if (metric_valid) begin
      if (!metric_ready) begin
        run_q <= '0;
        det_seq_trigger <= 1'b0;
      end else if (armed_q) begin
        run_q <= metric_above ? run_next : '0;
        det_seq_trigger <= metric_above && run_next >= hold_count;
      end else if (!metric_below) begin
        run_q <= '0;
      end else if (run_next >= RunWidth'(window)) begin
        armed_q <= 1'b1;
        run_q   <= '0;
      end else begin
        run_q <= run_next;
      end
    end
  end

  // Coarse frequency from the window sum at a take
  mgo_detect_coarse #(
      .CorrWidth(SumWidth),
      .LagMin   (LagMin),
      .LagMax   (LagMax)
  ) u_coarse (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_en     (test_en),
      .launch      (seq_det_take),
      .corr_re     (sum_re_q),
      .corr_im     (sum_im_q),
      .lag         (lag[7:0]),
      .coarse_valid(det_x_coarse_valid),
      .coarse_freq (det_x_coarse_freq)
  );

endmodule
