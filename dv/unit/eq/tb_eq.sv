// Equalizer testbench

module tb_eq;
  import mgo_pkg::*;

  localparam int WatchdogCycles = 4_000_000;
  localparam int MaxSymbols = 64;
  localparam real Pi = 3.14159265358979323846;
  localparam real TwoPow32 = 4294967296.0;

  typedef enum int {
    ExpectNormal,
    ExpectDrop,
    ExpectAbort
  } expect_e;

  typedef struct {
    int      pkt;
    int      number;
    int      exponent;
    int      slot;
    bit      double_pass;
    longint  theta0;
    longint  theta1;
    expect_e expect_kind;
    longint  abort_cycle;
    bit      limit_hold;
  } symbol_t;

  typedef struct {
    int  bin;
    real re;
    real im;
    real magnitude;
    int  reliability;
  } tone_exp_t;

  // Clock, reset and watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("FAIL eq: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Configuration
  fft_size_e                                          size;
  int                                                 num_bins;
  tone_entry_t                                        tone_table            [        NMax];
  est_word_t                                          store                 [        NMax];
  bin_t                                               pilot_bins            [NumPilotsMax];
  int                                                 num_pilots;
  int                                                 num_data;
  int                                                 header_symbols;
  real                                                ready_prob;
  cplx16_t                                            sample_mem            [  MaxSymbols] [NMax];
  int                                                 lts_exp               [ NumPktSlots];

  // Device signals
  logic        [              7:0]                    cfg_eq_num_pilots;
  bin_t        [ NumPilotsMax-1:0]                    cfg_eq_pilots;
  logic                                               fft_eq_sym_valid;
  logic                                               eq_fft_sym_ready;
  sym_desc_t                                          fft_eq_sym;
  logic                                               eq_fft_rd_valid;
  bin_t                                               eq_fft_rd_bin;
  cplx16_t                                            fft_eq_rd_data;
  logic                                               eq_cfg_tone_rd_en;
  bin_t                                               eq_cfg_tone_rd_bin;
  tone_entry_t                                        cfg_eq_tone_rd_data;
  logic                                               eq_store_rd_en;
  bin_t                                               eq_store_addr;
  est_word_t                                          store_eq_rdata;
  logic                                               ce_eq_lts_valid;
  pkt_id_t                                            ce_eq_lts_pkt;
  fft_exp_t                                           ce_eq_lts_exp;
  logic                                               eq_pilot_valid;
  cplx16_t                                            eq_pilot_c;
  tone_index_t                                        eq_pilot_tone;
  logic                                               eq_pilot_last;
  logic                                               eq_pilot_pass;
  logic        [SymCountWidth-1:0]                    eq_pilot_symbol;
  pkt_id_t                                            eq_pilot_pkt;
  logic                                               pilot_eq_result_valid;
  logic                                               pilot_eq_again;
  phase_t                                             pilot_eq_theta0;
  phase_t                                             pilot_eq_theta1;
  logic        [  NumPktSlots-1:0][SymCountWidth-1:0] seq_eq_limit;
  logic        [  NumPktSlots-1:0]                    seq_eq_limit_final;
  logic                                               seq_eq_abort;
  pkt_id_t                                            seq_eq_abort_pkt;
  logic                                               eq_seq_symbol_done;
  pkt_id_t                                            eq_seq_symbol_pkt;
  logic        [SymCountWidth-1:0]                    eq_seq_symbol_number;
  logic                                               eq_egr_valid;
  tone_t                                              eq_egr_tone;
  logic                                               egr_eq_credit;
  logic        [  NumPktSlots-1:0]                    eq_egr_pending;
  logic                                               eq_x_busy;

  // Clock gate with the receiver's enable terms
  logic                                               eq_clk;
  longint                                             gated_cycles = 0;

  mgo_clock_gate u_eq_gate (
      .clk(clk),
      .en     (eq_x_busy | fft_eq_sym_valid | ce_eq_lts_valid | seq_eq_abort | pilot_eq_result_valid
               | egr_eq_credit),
      .test_en(1'b0),
      .gclk(eq_clk)
  );

  always @(posedge eq_clk) gated_cycles <= gated_cycles + 1;

  mgo_eq u_eq (
      .clk                  (eq_clk),
      .rst_n                (rst_n),
      .blk_rst_n            (rst_n),
      .cfg_eq_size          (size),
      .cfg_eq_num_pilots    (cfg_eq_num_pilots),
      .cfg_eq_pilots        (cfg_eq_pilots),
      .cfg_eq_header_symbols(4'(header_symbols)),
      .fft_eq_sym_valid     (fft_eq_sym_valid),
      .eq_fft_sym_ready     (eq_fft_sym_ready),
      .fft_eq_sym           (fft_eq_sym),
      .eq_fft_rd_valid      (eq_fft_rd_valid),
      .eq_fft_rd_bin        (eq_fft_rd_bin),
      .fft_eq_rd_data       (fft_eq_rd_data),
      .eq_cfg_tone_rd_en    (eq_cfg_tone_rd_en),
      .eq_cfg_tone_rd_bin   (eq_cfg_tone_rd_bin),
      .cfg_eq_tone_rd_data  (cfg_eq_tone_rd_data),
      .eq_store_rd_en       (eq_store_rd_en),
      .eq_store_addr        (eq_store_addr),
      .store_eq_rdata       (store_eq_rdata),
      .ce_eq_lts_valid      (ce_eq_lts_valid),
      .ce_eq_lts_pkt        (ce_eq_lts_pkt),
      .ce_eq_lts_exp        (ce_eq_lts_exp),
      .eq_pilot_valid       (eq_pilot_valid),
      .eq_pilot_c           (eq_pilot_c),
      .eq_pilot_tone        (eq_pilot_tone),
      .eq_pilot_last        (eq_pilot_last),
      .eq_pilot_pass        (eq_pilot_pass),
      .eq_pilot_symbol      (eq_pilot_symbol),
      .eq_pilot_pkt         (eq_pilot_pkt),
      .pilot_eq_result_valid(pilot_eq_result_valid),
      .pilot_eq_again       (pilot_eq_again),
      .pilot_eq_theta0      (pilot_eq_theta0),
      .pilot_eq_theta1      (pilot_eq_theta1),
      .seq_eq_limit         (seq_eq_limit),
      .seq_eq_limit_final   (seq_eq_limit_final),
      .seq_eq_abort         (seq_eq_abort),
      .seq_eq_abort_pkt     (seq_eq_abort_pkt),
      .eq_seq_symbol_done   (eq_seq_symbol_done),
      .eq_seq_symbol_pkt    (eq_seq_symbol_pkt),
      .eq_seq_symbol_number (eq_seq_symbol_number),
      .eq_egr_valid         (eq_egr_valid),
      .eq_egr_tone          (eq_egr_tone),
      .egr_eq_credit        (egr_eq_credit),
      .eq_egr_pending       (eq_egr_pending),
      .eq_x_busy            (eq_x_busy)
  );

  // Error reporting
  int errors = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Signed tone index, written out from the bin definition
  function automatic int tone_index(int bin);
    return (bin < num_bins / 2) ? bin : bin - num_bins;
  endfunction

  function automatic int ascending_bin(int position);
    return (position + num_bins / 2) % num_bins;
  endfunction

  function automatic real pow2(int exponent);
    real result = 1.0;
    for (int step = 0; step < (exponent < 0 ? -exponent : exponent); step++) begin
      result = (exponent < 0) ? result / 2.0 : result * 2.0;
    end
    return result;
  endfunction

  function automatic real sat16(real value);
    if (value > 32767.0) return 32767.0;
    if (value < -32768.0) return -32768.0;
    return value;
  endfunction

  function automatic longint sat16_int(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Double-precision equalizer model
  function automatic tone_exp_t model_tone(int slot, int bin, int e_data, int e_lts, longint theta0,
                                           longint theta1);
    tone_exp_t result;
    real y_re, y_im, h_re, h_im, p_re, p_im, gain, scale, phase, turns, z_re, z_im;
    longint phase_word;
    y_re = real'(sample_mem[slot][bin].re);
    y_im = real'(sample_mem[slot][bin].im);
    h_re = real'(store[bin].h_conj.re);
    h_im = real'(store[bin].h_conj.im);
    p_re = y_re * h_re - y_im * h_im;
    p_im = y_re * h_im + y_im * h_re;
    gain = real'(store[bin].gain_mant) * pow2(-(int'(store[bin].gain_exp) + 11));
    scale = pow2(e_data - e_lts);
    phase_word = (theta0 + theta1 * longint'(tone_index(bin))) & 64'hFFFF_FFFF;
    turns = real'(phase_word) / TwoPow32;
    phase = -2.0 * Pi * turns;
    z_re = (p_re * $cos(phase) - p_im * $sin(phase)) * gain * scale * 4096.0;
    z_im = (p_re * $sin(phase) + p_im * $cos(phase)) * gain * scale * 4096.0;
    result.bin = bin;
    result.re = sat16(z_re);
    result.im = sat16(z_im);
    result.magnitude = $sqrt(z_re * z_re + z_im * z_im);
    result.reliability = int'(store[bin].reliability);
    return result;
  endfunction

  // Exact pilot model: Y*conj(H)*conj(P), then a rounded shift by 15
  function automatic void model_pilot(int slot, int bin, output longint c_re, output longint c_im);
    longint y_re, y_im, h_re, h_im, p_re, p_im, r_re, r_im;
    y_re = longint'(sample_mem[slot][bin].re);
    y_im = longint'(sample_mem[slot][bin].im);
    h_re = longint'(store[bin].h_conj.re);
    h_im = longint'(store[bin].h_conj.im);
    p_re = y_re * h_re - y_im * h_im;
    p_im = y_re * h_im + y_im * h_re;
    case (tone_table[bin].pilot_value)
      ValPlusOne: begin
        r_re = p_re;
        r_im = p_im;
      end
      ValPlusJ: begin
        r_re = p_im;
        r_im = -p_re;
      end
      ValMinusOne: begin
        r_re = -p_re;
        r_im = -p_im;
      end
      default: begin
        r_re = -p_im;
        r_im = p_re;
      end
    endcase
    c_re = sat16_int((r_re + 16384) >>> 15);
    c_im = sat16_int((r_im + 16384) >>> 15);
  endfunction

  // Tone table, pilot list and estimate store
  function automatic void build_tables(int seed_unused);
    int guard;
    num_pilots = 0;
    num_data = 0;
    guard = num_bins / 16;
    for (int position = 0; position < num_bins; position++) begin
      int bin = ascending_bin(position);
      tone_entry_t entry;
      real magnitude, angle, snr, h2, x;
      int gain_exp;
      entry = '0;
      entry.pilot_value = unit_value_e'($urandom_range(0, 3));
      if (position < guard || position >= num_bins - guard || bin == 0) begin
        entry.kind = ToneNull;
      end else if (position % 9 == 4 && num_pilots < NumPilotsMax) begin
        entry.kind = TonePilot;
        pilot_bins[num_pilots] = bin_t'(bin);
        num_pilots++;
      end else if ($urandom_range(0, 19) == 0) begin
        entry.kind = ToneRsvd;
      end else begin
        entry.kind = ToneData;
        num_data++;
      end
      tone_table[bin] = entry;

      // Channel and MMSE gain, with a few deep fades for small gain exponents
      magnitude = ($urandom_range(0, 15) == 0) ? real'($urandom_range(3, 60)) :
          real'($urandom_range(800, 6000));
      angle = 2.0 * Pi * real'($urandom) / TwoPow32;
      snr = $pow(10.0, real'($urandom_range(50, 300)) / 100.0);
      store[bin].h_conj.re = 16'($rtoi(magnitude * $cos(angle)));
      store[bin].h_conj.im = 16'($rtoi(-magnitude * $sin(angle)));
      h2 = real'(store[bin].h_conj.re) * real'(store[bin].h_conj.re) + real'(store[bin].h_conj.im) * real'(store[bin].h_conj.im);
      x = h2 * (1.0 + 1.0 / snr) + 1.0;
      gain_exp = 0;
      while (pow2(gain_exp + 1) <= x && gain_exp < 31) gain_exp++;
      store[bin].gain_exp = 5'(gain_exp);
      store[bin].gain_mant =
          11'(pow2(11 + gain_exp) / x > 2047.0 ? 2047 : $rtoi(pow2(11 + gain_exp) / x + 0.5));
      store[bin].reliability = 16'(snr * 64.0 > 65535.0 ? 65535 : $rtoi(snr * 64.0));
    end
  endfunction

  // Received symbol: unit points through the channel, with scaled outliers
  function automatic void build_symbol(int slot, int e_data, int e_lts, longint theta0,
                                       longint theta1);
    for (int bin = 0; bin < num_bins; bin++) begin
      real x_re, x_im, h_re, h_im, y_re, y_im, phase, scale, limit;
      longint phase_word;
      x_re = (real'($urandom_range(0, 3)) - 1.5) / 1.5;
      x_im = (real'($urandom_range(0, 3)) - 1.5) / 1.5;
      if ($urandom_range(0, 19) == 0) begin
        x_re = x_re * 12.0;
        x_im = x_im * 6.0;
      end
      h_re = real'(store[bin].h_conj.re);
      h_im = -real'(store[bin].h_conj.im);
      phase_word = (theta0 + theta1 * longint'(tone_index(bin))) & 64'hFFFF_FFFF;
      phase = 2.0 * Pi * real'(phase_word) / TwoPow32;
      scale = pow2(e_lts - e_data);
      y_re = (x_re * h_re - x_im * h_im) * scale;
      y_im = (x_re * h_im + x_im * h_re) * scale;
      limit = (y_re > y_im ? y_re : y_im);
      limit = (limit > -y_re ? limit : -y_re);
      limit = (limit > -y_im ? limit : -y_im);
      if (limit > 30000.0) begin
        y_re = y_re * 30000.0 / limit;
        y_im = y_im * 30000.0 / limit;
      end
      sample_mem[slot][bin].re = 16'($rtoi(y_re * $cos(phase) - y_im * $sin(phase)));
      sample_mem[slot][bin].im = 16'($rtoi(y_re * $sin(phase) + y_im * $cos(phase)));
    end
  endfunction

  // FFT descriptor queue and readout, latency 2
  symbol_t symbols[$];
  symbol_t head;
  int next_slot = 0;
  int present_delay = 0;
  cplx16_t read_pipe[2];
  logic [1:0] read_valid_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      fft_eq_sym_valid <= 1'b0;
      read_valid_pipe  <= '0;
    end else begin
      if (fft_eq_sym_valid && eq_fft_sym_ready) begin
        fft_eq_sym_valid <= 1'b0;
        present_delay    <= $urandom_range(0, 6);
      end else if (!fft_eq_sym_valid && symbols.size() > 0) begin
        if (present_delay == 0) begin
          fft_eq_sym_valid    <= 1'b1;
          fft_eq_sym          <= '0;
          fft_eq_sym.pkt      <= pkt_id_t'(symbols[0].pkt);
          fft_eq_sym.kind     <= SymData;
          fft_eq_sym.number   <= SymCountWidth'(symbols[0].number);
          fft_eq_sym.exponent <= fft_exp_t'(symbols[0].exponent);
          fft_eq_sym.buffer   <= BufIdWidth'(symbols[0].slot);
        end else begin
          present_delay <= present_delay - 1;
        end
      end
      read_valid_pipe <= {read_valid_pipe[0], eq_fft_rd_valid};
      read_pipe[0]    <= eq_fft_rd_valid ? sample_mem[symbols[0].slot][eq_fft_rd_bin] : 'x;
      read_pipe[1]    <= read_pipe[0];
    end
  end

  assign fft_eq_rd_data = read_pipe[1];

  // Tone table and store, latency 1
  always @(posedge clk) begin
    if (eq_cfg_tone_rd_en) cfg_eq_tone_rd_data <= tone_table[eq_cfg_tone_rd_bin];
    if (eq_store_rd_en) store_eq_rdata <= store[eq_store_addr];
  end

  // Egress credit model
  int egress_count = 0;
  int egress_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      egr_eq_credit <= 1'b0;
      egress_count  <= 0;
    end else begin
      automatic bit pop = egress_count > 0 && (real'($urandom) / TwoPow32) < ready_prob;
      automatic int next_count = egress_count + int'(eq_egr_valid) - int'(pop);
      egr_eq_credit <= pop;
      if (next_count > EgressToneDepth)
        error($sformatf("egress FIFO overflow, %0d tones", next_count));
      if (next_count > egress_max) egress_max <= next_count;
      egress_count <= next_count;
    end
  end

  // Pilot unit model
  int pilot_index = 0;
  int pilot_pass_seen = 0;
  int result_delay = -1;
  bit result_again;
  longint total_pilots = 0;
  longint pilot_first_cycle = 0;
  longint pilot_last_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      pilot_eq_result_valid <= 1'b0;
    end else begin
      pilot_eq_result_valid <= 1'b0;
      if (result_delay == 0) begin
        pilot_eq_result_valid <= 1'b1;
        pilot_eq_again        <= result_again;
        pilot_eq_theta0       <= phase_t'(head.theta0);
        pilot_eq_theta1       <= phase_t'(head.theta1);
        result_delay          <= -1;
      end else if (result_delay > 0) begin
        result_delay <= result_delay - 1;
      end
      if (eq_pilot_valid) begin
        longint c_re, c_im;
        int bin;
        if (!fft_eq_sym_valid || symbols.size() == 0) begin
          error("pilot value with no descriptor presented");
        end else begin
          head = symbols[0];
          if (head.expect_kind == ExpectDrop) error("pilot pass for a dropped descriptor");
          if (head.limit_hold) error("pilot pass while the header limit holds the symbol");
          bin = int'(pilot_bins[pilot_index]);
          model_pilot(head.slot, bin, c_re, c_im);
          if (pilot_index == 0) pilot_first_cycle = cycle;
          if (pilot_read_to_valid < 0) pilot_read_to_valid = cycle - pilot_read_cycle;
          if (longint'(eq_pilot_c.re) != c_re || longint'(eq_pilot_c.im) != c_im) begin
            error($sformatf(
                  "pilot %0d bin %0d: got (%0d, %0d), want (%0d, %0d)",
                  pilot_index,
                  bin,
                  eq_pilot_c.re,
                  eq_pilot_c.im,
                  c_re,
                  c_im
                  ));
          end
          if (int'(eq_pilot_tone) != tone_index(bin)) begin
            error($sformatf(
                  "pilot %0d tone %0d, want %0d", pilot_index, eq_pilot_tone, tone_index(bin)));
          end
          if (eq_pilot_last != (pilot_index == num_pilots - 1)) error("pilot last flag wrong");
          if (int'(eq_pilot_pass) != pilot_pass_seen) error("pilot pass flag wrong");
          if (int'(eq_pilot_symbol) != head.number || int'(eq_pilot_pkt) != head.pkt) begin
            error("pilot symbol or packet wrong");
          end
          total_pilots++;
          pilot_index = pilot_index + 1;
          if (eq_pilot_last) begin
            pilot_last_cycle = cycle;
            pilot_index      = 0;
            result_again     = head.double_pass && pilot_pass_seen == 0;
            pilot_pass_seen  = result_again ? 1 : 0;
            result_delay <= $urandom_range(2, 20);
          end
        end
      end
    end
  end

  // Output scoreboard, per presented descriptor
  int pushed = 0;
  int data_reads = 0;
  bit done_seen = 0;
  int symbols_checked = 0;
  int tones_checked = 0;
  real worst_error = 0.0;
  real worst_small_error = 0.0;
  real worst_ratio = 0.0;
  longint outstanding = 0;
  longint first_read_cycle = 0;
  longint pilot_read_cycle = -1;
  longint read_to_push = -1;
  longint pilot_read_to_valid = -1;
  longint last_push_cycle = 0;
  longint present_cycle = 0;
  tone_exp_t expected[$];
  bit expected_built = 0;
  longint cycles_data_pass[$];
  longint cycles_symbol[$];
  longint cycles_pilot_pass[$];

  always @(posedge clk) begin
    if (rst_n) begin
      // Pending covers every issued tone until its push
      for (int pkt = 0; pkt < NumPktSlots; pkt++) begin
        if (outstanding > 0 && symbols.size() > 0 && symbols[0].pkt == pkt && !eq_egr_pending[pkt]) begin
          error($sformatf("pending low for packet %0d with %0d tones outstanding", pkt, outstanding
                ));
        end
      end
      if (fft_eq_sym_valid && symbols.size() > 0 && !expected_built) begin
        head = symbols[0];
        expected.delete();
        for (int position = 0; position < num_bins; position++) begin
          automatic int bin = ascending_bin(position);
          if (tone_table[bin].kind == ToneData) begin
            expected.push_back(
                model_tone(
                head.slot, bin, head.exponent, lts_exp[head.pkt], head.theta0, head.theta1));
          end
        end
        expected_built = 1;
        present_cycle  = cycle;
      end

      // Abort time as sampled by the equalizer
      if (seq_eq_abort && symbols.size() > 0 && symbols[0].pkt == int'(seq_eq_abort_pkt)) begin
        symbols[0].abort_cycle = cycle;
      end

      // Reads classify as pilot or data by the tone table
      if (eq_fft_rd_valid) begin
        head = symbols[0];
        if (tone_table[eq_fft_rd_bin].kind == ToneData) begin
          if (data_reads == 0) first_read_cycle = cycle;
          data_reads++;
          if (head.expect_kind == ExpectDrop) error("data read for a dropped descriptor");
          if (head.expect_kind == ExpectAbort && cycle > head.abort_cycle) begin
            error($sformatf("tone issued %0d cycles after the abort", cycle - head.abort_cycle));
          end
          if (head.limit_hold) error("data read while the header limit holds the symbol");
        end else if (tone_table[eq_fft_rd_bin].kind != TonePilot) begin
          error($sformatf("read of bin %0d, neither data nor pilot", eq_fft_rd_bin));
        end else if (pilot_read_cycle < 0) begin
          pilot_read_cycle = cycle;
        end
      end
      outstanding <= outstanding + longint'(eq_fft_rd_valid && tone_table[eq_fft_rd_bin].kind == ToneData)
          - longint'(eq_egr_valid);

      // Pushed tones against the model
      if (eq_egr_valid) begin
        head = symbols[0];
        last_push_cycle = cycle;
        if (pushed >= expected.size()) begin
          error("more tones than data bins");
        end else begin
          automatic tone_exp_t want = expected[pushed];
          // The phasor error scales with Z before it saturates, so the bound takes that magnitude
          automatic real magnitude = want.magnitude;
          automatic real tolerance = 1.0 + magnitude * 1.0e-4;
          automatic real error_re = real'(eq_egr_tone.value.re) - want.re;
          automatic real error_im = real'(eq_egr_tone.value.im) - want.im;
          // A tone pushed at all was issued, so the last data tone marks a complete pass even
          // when the abort came after it
          automatic bit last = head.expect_kind != ExpectDrop && pushed == expected.size() - 1;
          if (read_to_push < 0) read_to_push = cycle - first_read_cycle;
          error_re = error_re < 0 ? -error_re : error_re;
          error_im = error_im < 0 ? -error_im : error_im;
          if (error_re > worst_error) worst_error = error_re;
          if (error_im > worst_error) worst_error = error_im;
          if (magnitude < 8192.0 && error_re > worst_small_error) worst_small_error = error_re;
          if (magnitude < 8192.0 && error_im > worst_small_error) worst_small_error = error_im;
          if (error_re / tolerance > worst_ratio) worst_ratio = error_re / tolerance;
          if (error_im / tolerance > worst_ratio) worst_ratio = error_im / tolerance;
          if (error_re > tolerance || error_im > tolerance) begin
            error($sformatf(
                  "pkt %0d sym %0d bin %0d: got (%0d, %0d), want (%.2f, %.2f)",
                  head.pkt,
                  head.number,
                  want.bin,
                  int'($signed(
                      eq_egr_tone.value.re
                  )),
                  int'($signed(
                      eq_egr_tone.value.im
                  )),
                  want.re,
                  want.im
                  ));
          end
          if (int'(eq_egr_tone.bin) != want.bin) begin
            error($sformatf("tone %0d bin %0d, want %0d", pushed, eq_egr_tone.bin, want.bin));
          end
          if (int'(eq_egr_tone.reliability) != want.reliability)
            error("reliability not passed through");
          if (eq_egr_tone.first_tone != (pushed == 0)) error("first tone flag wrong");
          if (eq_egr_tone.last_tone != last)
            error($sformatf("last tone flag wrong at tone %0d", pushed));
          if (eq_egr_tone.header != (head.number < header_symbols)) error("header flag wrong");
          if (eq_egr_tone.first_symbol != (head.number == 0)) error("first symbol flag wrong");
          if (int'(eq_egr_tone.pkt) != head.pkt) error("packet id wrong");
          tones_checked++;
        end
        pushed++;
      end

      if (eq_seq_symbol_done) begin
        head = symbols[0];
        done_seen = 1;
        if (head.expect_kind == ExpectDrop) error("symbol done for a dropped symbol");
        if (head.expect_kind == ExpectAbort && data_reads < expected.size()) begin
          error(
              $sformatf(
              "symbol done for a pass cut after %0d of %0d data reads", data_reads, expected.size()
              ));
        end
        if (int'(eq_seq_symbol_pkt) != head.pkt || int'(eq_seq_symbol_number) != head.number) begin
          error("symbol done with the wrong packet or number");
        end
        if (pushed != expected.size()) error("symbol done before the last tone");
      end

      // Pop closes the descriptor
      if (eq_fft_sym_ready) begin
        head = symbols[0];
        if (!fft_eq_sym_valid) error("pop with no descriptor");
        case (head.expect_kind)
          ExpectNormal: begin
            if (pushed != expected.size() || !(done_seen || eq_seq_symbol_done)) begin
              error($sformatf(
                    "pkt %0d sym %0d: %0d of %0d tones, done %0d",
                    head.pkt,
                    head.number,
                    pushed,
                    expected.size(),
                    done_seen
                    ));
            end
            cycles_symbol.push_back(cycle - present_cycle);
            cycles_data_pass.push_back(last_push_cycle - first_read_cycle + 1);
          end
          ExpectDrop: begin
            if (pushed != 0) error("dropped descriptor produced tones");
          end
          default: begin
            if (pushed != data_reads)
              error("aborted symbol: tones pushed differ from tones issued");
            if (data_reads == expected.size() && !(done_seen || eq_seq_symbol_done)) begin
              error($sformatf(
                    "pkt %0d sym %0d: every data tone issued before the abort, no done",
                    head.pkt,
                    head.number
                    ));
            end
          end
        endcase
        $display("cycle %0d: pkt %0d sym %0d popped (%s), %0d tones", cycle, head.pkt, head.number,
                 head.expect_kind.name(), pushed);
        symbols_checked++;
        void'(symbols.pop_front());
        pilot_pass_seen = 0;
        pushed = 0;
        data_reads = 0;
        done_seen = 0;
        expected_built = 0;
      end
    end
  end

  // Scenario helpers
  task automatic start_packet(int pkt, int e_lts);
    @(posedge clk);
    ce_eq_lts_valid         <= 1'b1;
    ce_eq_lts_pkt           <= pkt_id_t'(pkt);
    ce_eq_lts_exp           <= fft_exp_t'(e_lts);
    seq_eq_limit[pkt]       <= '1;
    seq_eq_limit_final[pkt] <= 1'b0;
    lts_exp[pkt] = e_lts;
    @(posedge clk);
    ce_eq_lts_valid <= 1'b0;
  endtask

  task automatic queue_symbol(int pkt, int number, int e_data, bit double_pass);
    symbol_t symbol;
    symbol.pkt = pkt;
    symbol.number = number;
    symbol.exponent = e_data;
    symbol.slot = next_slot;
    symbol.double_pass = double_pass;
    symbol.theta0 = longint'($urandom);
    symbol.theta1 = longint'($signed($urandom)) >>> 7;
    symbol.expect_kind = ExpectNormal;
    symbol.abort_cycle = longint'(WatchdogCycles);
    symbol.limit_hold = 0;
    next_slot = (next_slot + 1) % MaxSymbols;
    build_symbol(symbol.slot, e_data, lts_exp[pkt], symbol.theta0, symbol.theta1);
    symbols.push_back(symbol);
  endtask

  // Queue a symbol with a chosen common phase and slope
  task automatic queue_phase(int pkt, int number, int e_data, longint theta0, longint theta1);
    queue_symbol(pkt, number, e_data, 0);
    symbols[symbols.size()-1].theta0 = theta0;
    symbols[symbols.size()-1].theta1 = theta1;
    build_symbol(symbols[symbols.size()-1].slot, e_data, lts_exp[pkt], theta0, theta1);
  endtask

  // Edge bins: the most negative products, the shift extremes and a zero gain
  int edge_data  [8];
  int edge_pilots[2];

  function automatic void set_edge_bins();
    int found = 0;
    for (int position = 0; position < num_bins && found < 8; position++) begin
      int bin = ascending_bin(position);
      if (tone_table[bin].kind == ToneData) begin
        edge_data[found] = bin;
        found++;
      end
    end
    edge_pilots[0] = int'(pilot_bins[0]);
    edge_pilots[1] = int'(pilot_bins[num_pilots-1]);
    tone_table[edge_pilots[0]].pilot_value = ValPlusJ;
    tone_table[edge_pilots[1]].pilot_value = ValMinusJ;
    for (int index = 0; index < 8; index++) begin
      store[edge_data[index]].gain_mant = 11'd2047;
      store[edge_data[index]].gain_exp  = (index < 2) ? 5'd31 : 5'd0;
    end
    store[edge_data[4]].gain_mant = 11'd0;
    store[edge_data[5]].gain_mant = 11'd1024;
    store[edge_data[5]].h_conj.re = 16'sd1;
    store[edge_data[5]].h_conj.im = 16'sd0;
    for (int index = 6; index < 10; index++) begin
      int bin = (index < 8) ? edge_data[index] : edge_pilots[index-8];
      store[bin].h_conj.re = 16'sd32767;
      store[bin].h_conj.im = -16'sd32768;
      store[bin].gain_mant = 11'd2047;
      store[bin].gain_exp  = 5'd5;
    end
  endfunction

  function automatic void set_edge_samples(int slot);
    for (int index = 0; index < 2; index++) begin
      sample_mem[slot][edge_data[index]].re   = -16'sd32768;
      sample_mem[slot][edge_data[index]].im   = 16'sd32767;
      sample_mem[slot][edge_data[index+2]].re = 16'sd3;
      sample_mem[slot][edge_data[index+2]].im = -16'sd2;
    end

    // With q = 15 this saturates the real part of T while P' stays inside 23 bits
    sample_mem[slot][edge_data[5]].re = 16'sd64;
    sample_mem[slot][edge_data[5]].im = 16'sd8;
    for (int index = 6; index < 10; index++) begin
      int bin = (index < 8) ? edge_data[index] : edge_pilots[index-8];
      sample_mem[slot][bin].re = -16'sd32768;
      sample_mem[slot][bin].im = -16'sd32768;
    end
  endfunction

  // Loud bins: h = 1024, gain 1024·2^-11, so with e_data - e_LTS = -8 the tone is Z = 2Y and
  // |Z| < 64 keeps P' = Y·2^17 inside 23 bits
  function automatic void set_loud_bins();
    for (int bin = 0; bin < num_bins; bin++) begin
      if (tone_table[bin].kind == ToneData) begin
        store[bin].h_conj.re = 16'sd1024;
        store[bin].h_conj.im = 16'sd0;
        store[bin].gain_mant = 11'd1024;
        store[bin].gain_exp  = 5'd0;
      end
    end
  endfunction

  function automatic void set_loud_samples(int slot);
    for (int bin = 0; bin < num_bins; bin++) begin
      if (tone_table[bin].kind == ToneData) begin
        int magnitude;
        magnitude = $urandom_range(8, 22);
        sample_mem[slot][bin].re = 16'($signed($urandom_range(0, 2 * magnitude)) - magnitude);
        sample_mem[slot][bin].im = 16'($signed($urandom_range(0, 2 * magnitude)) - magnitude);
      end
    end
  endfunction

  task automatic wait_idle();
    while (symbols.size() > 0 || eq_x_busy) @(posedge clk);
    repeat (50) @(posedge clk);
  endtask

  task automatic abort_packet(int pkt);
    @(posedge clk);
    seq_eq_abort     <= 1'b1;
    seq_eq_abort_pkt <= pkt_id_t'(pkt);
    for (int index = 0; index < symbols.size(); index++) begin
      if (symbols[index].pkt == pkt) begin
        if (index == 0 && fft_eq_sym_valid) begin
          symbols[index].expect_kind = ExpectAbort;
        end else begin
          symbols[index].expect_kind = ExpectDrop;
        end
      end
    end
    @(posedge clk);
    seq_eq_abort <= 1'b0;
  endtask

  function automatic void mark_limit(int pkt, int limit, bit final_limit);
    for (int index = 0; index < symbols.size(); index++) begin
      if (symbols[index].pkt == pkt) begin
        symbols[index].limit_hold = symbols[index].number >= limit && !final_limit;
        if (symbols[index].number >= limit && final_limit) symbols[index].expect_kind = ExpectDrop;
      end
    end
  endfunction

  // Scenario
  int size_code;

  initial begin
    if (!$value$plusargs("size=%d", size_code)) size_code = 0;
    size = fft_size_e'(size_code);
    num_bins = 128 << size_code;
    header_symbols = 2;
    ready_prob = 1.0;
    ce_eq_lts_valid = 1'b0;
    seq_eq_abort = 1'b0;
    seq_eq_abort_pkt = '0;
    seq_eq_limit = '1;
    seq_eq_limit_final = '0;
    pilot_eq_again = 1'b0;
    pilot_eq_theta0 = '0;
    pilot_eq_theta1 = '0;
    build_tables(0);
    cfg_eq_num_pilots = 8'(num_pilots);
    for (int index = 0; index < NumPilotsMax; index++) begin
      cfg_eq_pilots[index] = (index < num_pilots) ? pilot_bins[index] : '0;
    end
    $display("eq test: N = %0d, %0d data tones, %0d pilots, egress depth %0d", num_bins, num_data,
             num_pilots, EgressToneDepth);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Exponents e_LTS = 8, e_data = 9, output ready
    $display("phase 1: e_LTS 8, e_data 9, output always ready");
    start_packet(0, 8);
    for (int number = 0; number < 3; number++) queue_symbol(0, number, 9, number == 1);
    wait_idle();

    // Exponents e_LTS = 9, e_data = 8, output stalls
    $display("phase 2: e_LTS 9, e_data 8, output ready 40%%");
    ready_prob = 0.4;
    start_packet(1, 9);
    for (int number = 0; number < 3; number++) queue_symbol(1, number, 8, number != 1);
    wait_idle();

    // Header limit: wait below the limit, then a final limit drops the rest
    $display("phase 3: header limit wait and final-limit drop");
    ready_prob = 0.8;
    start_packet(2, 7);
    seq_eq_limit[2] <= SymCountWidth'(2);
    for (int number = 0; number < 5; number++) queue_symbol(2, number, 6 + number, 0);
    mark_limit(2, 2, 0);
    while (!(fft_eq_sym_valid && symbols[0].number == 2)) @(posedge clk);
    repeat (2000) @(posedge clk);
    if (symbols.size() != 3) error("descriptor popped while the header limit holds it");
    seq_eq_limit[2]       <= SymCountWidth'(4);
    seq_eq_limit_final[2] <= 1'b1;
    for (int index = 0; index < symbols.size(); index++) symbols[index].limit_hold = 0;
    mark_limit(2, 4, 1);
    wait_idle();

    // Abort in mid-symbol, later descriptors of the packet dropped
    $display("phase 4: abort in the data pass");
    ready_prob = 0.7;
    start_packet(3, 8);
    for (int number = 0; number < 3; number++) queue_symbol(3, number, 8, 0);
    while (data_reads < num_data / 3) @(posedge clk);
    abort_packet(3);
    wait_idle();

    // Abort during the pilot pass, and abort while waiting for the header limit
    $display("phase 5: abort in the pilot pass and while waiting for the limit");
    start_packet(0, 10);
    for (int number = 0; number < 2; number++) queue_symbol(0, number, 10, 1);
    while (!eq_pilot_valid) @(posedge clk);
    abort_packet(0);
    wait_idle();
    start_packet(1, 8);
    seq_eq_limit[1] <= SymCountWidth'(1);
    for (int number = 0; number < 3; number++) queue_symbol(1, number, 8, 0);
    mark_limit(1, 1, 0);
    while (!(fft_eq_sym_valid && symbols[0].number == 1)) @(posedge clk);
    repeat (300) @(posedge clk);
    for (int index = 0; index < symbols.size(); index++) symbols[index].limit_hold = 0;
    abort_packet(1);
    wait_idle();

    // Recovery after the aborts, mixed exponents and stalls
    $display("phase 6: new packets after the aborts");
    ready_prob = 0.5;
    start_packet(3, 6);
    for (int number = 0; number < 4; number++) queue_symbol(3, number, 4 + 2 * number, number == 2);
    wait_idle();
    ready_prob = 1.0;
    start_packet(0, 9);
    for (int number = 0; number < 2; number++) queue_symbol(0, number, 9, 1);
    wait_idle();

    // No pilots: the pass is skipped and the phase correction is zero
    $display("phase 7: no pilots");
    cfg_eq_num_pilots = '0;
    start_packet(1, 8);
    for (int number = 0; number < 2; number++) begin
      queue_symbol(1, number, 8, 0);
      symbols[symbols.size()-1].theta0 = 0;
      symbols[symbols.size()-1].theta1 = 0;
      build_symbol(symbols[symbols.size()-1].slot, 8, 8, 0, 0);
    end
    wait_idle();
    cfg_eq_num_pilots = 8'(num_pilots);

    // Aborts after the last data read of symbol 0: while the null bins behind it are scanned, with
    // the output ready and with it stalled, and after the complete marker while the pipeline drains.
    // Symbol 0 must complete in each case and symbol 1 is dropped.
    $display("phase 8: aborts after the last data tone was issued");
    for (int variant = 0; variant < 3; variant++) begin
      automatic string want_state = (variant < 2) ? "EqData" : "EqDrain";
      ready_prob = (variant == 1) ? 0.3 : 1.0;
      start_packet(2, 8);
      for (int number = 0; number < 2; number++) queue_symbol(2, number, 8, 0);
      if (variant < 2) begin
        while (data_reads < num_data) @(posedge clk);
      end else begin
        while (u_eq.state_q.name() != "EqDrain") @(posedge clk);
      end
      abort_packet(2);
      #1;
      $display("variant %0d: abort taken in %s after %0d of %0d data reads", variant,
               u_eq.state_q.name(), data_reads, num_data);
      if (u_eq.state_q.name() != want_state || data_reads != num_data) begin
        error($sformatf(
              "variant %0d: abort taken in %s, want %s after the last data read",
              variant,
              u_eq.state_q.name(),
              want_state
              ));
      end
      wait_idle();
    end
    ready_prob = 1.0;

    // Phasor edges: the angle steps by one code per tone across each quadrant edge and each
    // mirror point of the table, where the segment offset wraps from 255 to -256
    $display("phase 9: phasor quadrant edges and table mirror points");
    ready_prob = 0.9;
    start_packet(2, 8);
    for (int number = 0; number < 8; number++) begin
      automatic longint code = longint'(number) * 64'h8000;
      queue_phase(2, number, 8, (-code * 16384) & 64'hFFFF_FFFF, -16384);
    end
    wait_idle();

    // Shift extremes (q = -31 and 30), saturation of the scaled and gained values, a zero gain and
    // the most negative products on data tones and on pilots of value +j and -j. The phase is zero,
    // so a saturated component cannot turn into the other one.
    $display("phase 10: shift extremes, saturation, zero gain and extreme products");
    set_edge_bins();
    start_packet(3, 15);
    queue_phase(3, 0, 0, 0, 0);
    set_edge_samples(symbols[symbols.size()-1].slot);
    queue_phase(3, 1, 15, 0, 0);
    set_edge_samples(symbols[symbols.size()-1].slot);
    wait_idle();
    start_packet(0, 0);
    queue_phase(0, 0, 15, 0, 0);
    set_edge_samples(symbols[symbols.size()-1].slot);
    queue_phase(0, 1, 0, 0, 0);
    set_edge_samples(symbols[symbols.size()-1].slot);
    wait_idle();

    // Large Z under a rotation: |Z| from 16 to 62 at every angle, where the output must be the
    // rotated value saturated per part, with P' still inside 23 bits
    $display("phase 11: saturation after the rotation, |Z| up to 62");
    set_loud_bins();
    start_packet(1, 12);
    for (int number = 0; number < 4; number++) begin
      queue_phase(1, number, 4, longint'($urandom), longint'($signed($urandom)) >>> 3);
      set_loud_samples(symbols[symbols.size()-1].slot);
    end
    wait_idle();

    // Every credit returns once the egress model drains
    while (egress_count != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    if (int'(u_eq.credit_q) != EgressToneDepth) begin
      error($sformatf("credits %0d at the end, want %0d", u_eq.credit_q, EgressToneDepth));
    end
    if (eq_x_busy || eq_egr_pending != '0) error("equalizer busy after the last descriptor");

    // Figures
    $display("symbols checked %0d, tones checked %0d, pilots checked %0d", symbols_checked,
             tones_checked, total_pilots);
    $display("equalizer clock enabled in %0d of %0d cycles", gated_cycles, cycle);
    $display("largest error %.3f LSB (%.3f LSB below magnitude 2.0), largest egress occupancy %0d",
             worst_error, worst_small_error, egress_max);
    $display("largest error against the bound %.3f", worst_ratio);
    if (cycles_data_pass.size() > 0) begin
      $display("phase 1 symbol 0: %0d cycles presented to pop, data pass %0d cycles for %0d tones",
               cycles_symbol[0], cycles_data_pass[0], num_data);
      $display("first data read to its push %0d cycles, first pilot read to its value %0d cycles",
               read_to_push, pilot_read_to_valid);
    end
    if (errors == 0 && symbols_checked > 0) begin
      $display("PASS eq");
      $finish;
    end else begin
      $display("FAIL eq: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
