// Sequencer testbench

// Drive a one-cycle pulse from one falling edge to the next
`define PULSE(signal) \
  signal = 1'b1; \
  @(negedge clk); \
  signal = 1'b0;

// Drive two one-cycle pulses in the same cycle
`define PULSE2(first, second) \
  first = 1'b1; \
  second = 1'b1; \
  @(negedge clk); \
  first = 1'b0; \
  second = 1'b0;

module tb_seq;
  import mgo_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam int HeaderSymbols = 2;
  localparam int MaxLength = 20;
  localparam int HeaderTimeout = 500;
  localparam int StallTimeout = 200;
  localparam int DrainSamples = NMax + NMax / 4 + 2;
  localparam fft_size_e FftSize = Fft512;
  localparam int CpLength = 64;
  localparam int DataOffset = 2 * 512 + CpLength;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic test_en = 1'b0;
  int cycle = 0;
  int errors = 0;

  // Sequencer inputs
  seq_cfg_t cfg_seq;
  fft_cfg_t cfg_seq_fft;
  logic cfg_seq_enable = 1'b0;
  logic cfg_seq_host_abort = 1'b0;
  logic cfg_seq_soft_req = 1'b0;
  logic be_seq_idle = 1'b1;
  logic det_seq_trigger = 1'b0;
  logic det_seq_coarse_valid = 1'b0;
  freq_t det_seq_coarse_freq = '0;
  logic ing_seq_gain_busy = 1'b0;
  logic ing_seq_sample_valid = 1'b0;
  logic ing_seq_power_valid = 1'b0;
  logic [PowerWidth-1:0] ing_seq_power = '0;
  logic ft_seq_candidate_confirm = 1'b0;
  logic ft_seq_candidate_fail = 1'b0;
  logic ft_seq_confirm = 1'b0;
  logic ft_seq_abort = 1'b0;
  cause_e ft_seq_abort_cause = CauseNotConfirmed;
  logic ft_seq_coarse_valid = 1'b0;
  freq_t ft_seq_coarse_freq = '0;
  logic ft_seq_window_valid = 1'b0;
  sample_index_t ft_seq_window_start = '0;
  logic ft_seq_fine_valid = 1'b0;
  freq_t ft_seq_fine_freq = '0;
  logic [NoiseWidth-1:0] ft_seq_noise = '0;
  logic fft_seq_overrun = 1'b0;
  logic fft_seq_lts_done = 1'b0;
  logic fft_seq_window_done = 1'b0;
  logic [SymCountWidth-1:0] fft_seq_window_count = '0;
  logic eq_seq_symbol_done = 1'b0;
  pkt_id_t eq_seq_symbol_pkt = '0;
  logic [SymCountWidth-1:0] eq_seq_symbol_number = '0;
  logic [NumPktSlots-1:0] egr_seq_slot_free;
  logic [NumPktSlots-1:0] slot_free_model = '1;
  logic [NumPktSlots-1:0] slot_blocked = '0;
  logic hdr_valid = 1'b0;
  logic hdr_ok = 1'b0;
  logic [SymCountWidth-1:0] hdr_length = '0;
  pkt_id_t hdr_packet = '0;

  // Sequencer outputs
  logic seq_cfg_soft_ready;
  rx_state_e seq_cfg_state;
  logic seq_cfg_commit_ok;
  logic seq_cfg_trigger;
  logic seq_x_det_en;
  logic seq_x_front_en;
  logic seq_x_capture_en;
  pkt_id_t seq_x_front_pkt;
  logic seq_det_take;
  logic seq_det_clear;
  logic seq_det_hdr_wait;
  logic seq_ing_accept;
  logic seq_ing_start;
  logic seq_ing_restore;
  logic seq_derot_start;
  logic seq_derot_coarse_load;
  freq_t seq_derot_coarse_freq;
  logic seq_ft_start;
  logic seq_ft_stop;
  logic seq_ft_candidate;
  logic seq_fft_circ_start;
  logic seq_fft_limit_valid;
  logic [SymCountWidth-1:0] seq_fft_window_limit;
  logic seq_fft_abort;
  pkt_id_t seq_fft_abort_pkt;
  logic [NumPktSlots-1:0][SymCountWidth-1:0] seq_eq_limit;
  logic [NumPktSlots-1:0] seq_eq_limit_final;
  logic seq_eq_abort;
  pkt_id_t seq_eq_abort_pkt;
  logic seq_egr_reserve;
  pkt_id_t seq_egr_reserve_pkt;
  logic seq_egr_close_valid;
  close_t seq_egr_close;
  logic [SampleCountWidth-1:0] seq_egr_close_window;

  always #5 clk = !clk;

  assign egr_seq_slot_free = slot_free_model & ~slot_blocked;

  mgo_seq u_seq (.*);

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL seq: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("  error at cycle %0d: %s", cycle, what);
  endtask

  // Input samples every 8 cycles while enabled
  logic samples_on = 1'b1;
  int   sample_phase = 0;
  int   samples_seen = 0;
  always @(negedge clk) begin
    sample_phase = (sample_phase + 1) % 8;
    ing_seq_sample_valid <= samples_on && (sample_phase == 0) && seq_ing_accept;
    if (samples_on && (sample_phase == 0) && seq_ing_accept) samples_seen++;
  end

  // Egress model: a slot frees some cycles after its record
  close_t closes[$];
  int slot_timer[NumPktSlots];
  int reserves = 0;
  int closes_seen = 0;
  logic [NumPktSlots-1:0] open_slots = '0;
  logic hold_slots = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      open_slots = '0;
      slot_free_model <= '1;
      for (int slot = 0; slot < NumPktSlots; slot++) slot_timer[slot] = 0;
    end else begin
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (slot_timer[slot] > 0 && !hold_slots) begin
          slot_timer[slot]--;
          if (slot_timer[slot] == 0) slot_free_model[slot] <= 1'b1;
        end
      end
      if (seq_egr_reserve) begin
        reserves++;
        if (!egr_seq_slot_free[seq_egr_reserve_pkt]) fail("reserve of a busy slot");
        slot_free_model[seq_egr_reserve_pkt] <= 1'b0;
        open_slots[seq_egr_reserve_pkt] = 1'b1;
      end
      if (seq_egr_close_valid) begin
        closes_seen++;
        if (!open_slots[seq_egr_close.pkt])
          fail($sformatf("close of packet %0d without a reserve", seq_egr_close.pkt));
        open_slots[seq_egr_close.pkt] = 1'b0;
        slot_timer[seq_egr_close.pkt] = 10;
        closes.push_back(seq_egr_close);
        $display("  close: packet %0d cause %0d at cycle %0d", seq_egr_close.pkt,
                 seq_egr_close.cause, cycle);
      end
    end
  end

  // Pulse counters
  int takes = 0, starts = 0, loads = 0, restores = 0, clears = 0, candidates = 0, circ_starts = 0;
  int stops = 0, aborts = 0;
  always @(negedge clk) begin
    if (seq_det_take) takes++;
    if (seq_derot_start) starts++;
    if (seq_derot_coarse_load) loads++;
    if (seq_ing_restore) restores++;
    if (seq_det_clear) clears++;
    if (seq_ft_candidate) candidates++;
    if (seq_fft_circ_start) circ_starts++;
    if (seq_ft_stop) stops++;
    if (seq_fft_abort) aborts++;
  end

  // Coarse loads: the derotator value at every load, and the last one per packet for its record
  freq_t last_load[NumPktSlots];
  freq_t load_values[$];
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_egr_reserve) last_load[seq_egr_reserve_pkt] = '0;
      if (seq_derot_coarse_load) begin
        last_load[seq_x_front_pkt] = seq_derot_coarse_freq;
        load_values.push_back(seq_derot_coarse_freq);
      end
    end
  end

  // Input samples since enable, the first derotated sample of each start, and data window 0
  longint sample_count = 0;
  longint stream_base[NumPktSlots];
  longint window_expect[NumPktSlots];
  bit window_reached[NumPktSlots];
  int windows_checked = 0;
  bit drop_seen = 1'b0;
  pkt_id_t drop_pkt = '0;
  always @(posedge clk) begin
    if (!rst_n || seq_cfg_state == StDisabled) begin
      sample_count = 0;
    end else begin
      if (seq_egr_reserve) window_reached[seq_egr_reserve_pkt] = 1'b0;
      if (seq_ing_start) stream_base[seq_x_front_pkt] = sample_count + longint'(ing_seq_sample_valid);
      if (ft_seq_window_valid && seq_cfg_state == StAcquire)
        window_expect[seq_x_front_pkt] = stream_base[seq_x_front_pkt] +
            longint'(ft_seq_window_start) + longint'(DataOffset);
      if (fft_seq_window_done && seq_cfg_state == StTrack && !window_reached[seq_x_front_pkt] &&
          u_seq.front_live)
        window_reached[seq_x_front_pkt] = 1'b1;
      if (seq_egr_close_valid) begin
        automatic longint want = window_reached[seq_egr_close.pkt] ?
            window_expect[seq_egr_close.pkt] : 0;
        if (seq_egr_close_window != SampleCountWidth'(want))
          fail($sformatf("packet %0d record window start %0d, expected %0d", seq_egr_close.pkt,
                         seq_egr_close_window, SampleCountWidth'(want)));
        if (!drop_seen || drop_pkt != seq_egr_close.pkt)
          fail($sformatf("packet %0d record without its FFT drop a cycle before", seq_egr_close.pkt));
        if (seq_eq_abort != (seq_egr_close.cause != CauseEnd) || seq_eq_abort_pkt != seq_egr_close.pkt)
          fail($sformatf("packet %0d record cause %0d with equalizer abort %0d", seq_egr_close.pkt,
                         seq_egr_close.cause, seq_eq_abort));
        if (seq_egr_close.meas.coarse_freq != last_load[seq_egr_close.pkt])
          fail($sformatf("packet %0d record coarse %h, last load %h", seq_egr_close.pkt,
                         seq_egr_close.meas.coarse_freq, last_load[seq_egr_close.pkt]));
        windows_checked++;
      end
      if (ing_seq_sample_valid) sample_count++;
    end
    drop_seen = rst_n && seq_fft_abort;
    drop_pkt  = seq_fft_abort_pkt;
  end

  // Stimulus helpers, all driven at the falling edge
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask


  pkt_id_t next_pkt = '0;
  close_t  last_close;

  task automatic expect_state(input rx_state_e state, input string where);
    if (seq_cfg_state != state)
      fail($sformatf("%s: state %0d, expected %0d", where, seq_cfg_state, state));
  endtask

  // Wait for a closing record and compare it
  task automatic expect_close(input pkt_id_t pkt, input cause_e cause, input string where,
                              input int limit = 20);
    int waited = 0;
    while (closes.size() == 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (closes.size() == 0) begin
      fail($sformatf("%s: no close within %0d cycles", where, limit));
    end else begin
      close_t record = closes.pop_front();
      last_close = record;
      if (record.pkt != pkt || record.cause != cause) begin
        fail($sformatf(
             "%s: close packet %0d cause %0d, expected packet %0d cause %0d",
             where,
             record.pkt,
             record.cause,
             pkt,
             cause
             ));
      end
    end
  endtask

  // Accepted header length carried by the last record
  task automatic expect_length(input bit accepted, input int length, input string where);
    if (last_close.accepted != accepted || (accepted && last_close.length != SymCountWidth'(length)))
      fail($sformatf("%s: record accepted %0d length %0d, expected %0d and %0d", where,
                     last_close.accepted, last_close.length, accepted, length));
  endtask

  task automatic expect_no_close(input string where);
    if (closes.size() != 0) begin
      fail($sformatf(
           "%s: unexpected close of packet %0d cause %0d", where, closes[0].pkt, closes[0].cause));
      closes.delete();
    end
  endtask

  // Cycles from a cause to a state without the aborted packet in front
  task automatic expect_return(input string where, input bit to_acquire = 1'b0);
    int waited = 0;
    while (!((seq_cfg_state == StListen) || (seq_cfg_state == StDisabled) ||
             (to_acquire && seq_cfg_state == StAcquire && seq_x_front_pkt == next_pkt - 1'b1)) &&
           waited <= AbortBound) begin
      @(negedge clk);
      waited++;
    end
    if (waited > AbortBound) fail($sformatf("%s: not back within %0d cycles", where, AbortBound));
  endtask

  // Take a trigger in listen and check the start sequence
  task automatic take_packet(input freq_t coarse);
    hold_trigger(50);
    if (!seq_det_take) begin
      fail("trigger not taken");
      return;
    end
    if (!seq_egr_reserve || seq_egr_reserve_pkt != next_pkt) fail("reserve not with the take");
    @(negedge clk);
    if (!(seq_ing_start && seq_derot_start && seq_ft_start))
      fail("start pulses not one cycle after the take");
    if (seq_x_front_pkt != next_pkt) fail("front packet id");
    if (seq_eq_limit[next_pkt] != SymCountWidth'(HeaderSymbols) || seq_eq_limit_final[next_pkt])
      fail("initial eq limit");
    expect_state(StAcquire, "after take");
    next_pkt++;
    detector_coarse(coarse);
    wait_cycles(3);
  endtask

  task automatic confirm_packet();
    `PULSE(ft_seq_confirm)
    if (!seq_fft_circ_start || !seq_x_capture_en) fail("no circular capture start at the confirm");
    if (seq_fft_limit_valid) fail("fft limit still valid at the circular capture start");
  endtask

  task automatic train_packet(input freq_t fine, input logic [NoiseWidth-1:0] noise,
                              input logic [PowerWidth-1:0] power);
    ing_seq_power = power;
    `PULSE(ing_seq_power_valid)
    ft_seq_window_start = sample_index_t'($urandom_range(200, 3000));
    `PULSE(ft_seq_window_valid)
    expect_state(StTrain, "after window");
    ing_seq_power = 32'hDEAD_BEEF;
    `PULSE(ing_seq_power_valid)
    ft_seq_fine_freq = fine;
    ft_seq_noise = noise;
    `PULSE(ft_seq_fine_valid)
    `PULSE(fft_seq_lts_done)
    expect_state(StTrack, "after LTS done");
  endtask

  task automatic train_packet_without_lts(input freq_t fine, input logic [NoiseWidth-1:0] noise,
                                          input logic [PowerWidth-1:0] power);
    ing_seq_power = power;
    `PULSE(ing_seq_power_valid)
    ft_seq_window_start = sample_index_t'($urandom_range(200, 3000));
    `PULSE(ft_seq_window_valid)
    expect_state(StTrain, "after window");
    ft_seq_fine_freq = fine;
    ft_seq_noise = noise;
    `PULSE(ft_seq_fine_valid)
  endtask

  task automatic window_done(input int count);
    fft_seq_window_count = SymCountWidth'(count);
    `PULSE(fft_seq_window_done)
  endtask

  task automatic symbol_done(input pkt_id_t pkt, input int number);
    eq_seq_symbol_pkt = pkt;
    eq_seq_symbol_number = SymCountWidth'(number);
    `PULSE(eq_seq_symbol_done)
  endtask

  // Set the header result without its valid
  task automatic header_fields(input logic ok, input int length, input pkt_id_t pkt);
    hdr_ok = ok;
    hdr_length = SymCountWidth'(length);
    hdr_packet = pkt;
  endtask

  task automatic header(input logic ok, input int length, input pkt_id_t pkt);
    header_fields(ok, length, pkt);
    `PULSE(hdr_valid)
  endtask

  // Packet in track with its header symbols done
  task automatic packet_to_header(output pkt_id_t pkt);
    pkt = next_pkt;
    take_packet(32'h0100_0000 + 32'(pkt));
    confirm_packet();
    train_packet(32'h10, 32'h20, 32'h30);
    window_done(1);
    window_done(2);
    symbol_done(pkt, 0);
    symbol_done(pkt, 1);
  endtask

  // Answer the header, expect a normal close and finish window 3
  task automatic end_at_header(input pkt_id_t pkt, input int length, input string where);
    header(1'b1, length, pkt);
    expect_close(pkt, CauseEnd, where);
    window_done(3);
    settle_restore();
  endtask

  // Drive the detector's coarse frequency with its valid
  task automatic detector_coarse(input freq_t coarse);
    det_seq_coarse_freq = coarse;
    `PULSE(det_seq_coarse_valid)
  endtask

  // Hold the trigger until it is taken, for at most limit cycles unless limit is 0
  task automatic hold_trigger(input int limit);
    int guard = 0;
    det_seq_trigger = 1'b1;
    while (!seq_det_take && (limit == 0 || guard < limit)) begin
      @(negedge clk);
      guard++;
    end
    det_seq_trigger = 1'b0;
  endtask

  // Raise the trigger for two cycles, then wait two more
  task automatic brief_trigger();
    det_seq_trigger = 1'b1;
    wait_cycles(2);
    det_seq_trigger = 1'b0;
    wait_cycles(2);
  endtask

  // End the front packet by a host abort and wait out the restore
  task automatic host_abort_close(input pkt_id_t pkt, input string where);
    `PULSE(cfg_seq_host_abort)
    expect_close(pkt, CauseHostAbort, where);
    settle_restore();
  endtask

  task automatic settle_restore();
    int guard = 0;
    while ((u_seq.restore_q || seq_cfg_state == StAbort) && guard < 100) begin
      @(negedge clk);
      guard++;
    end
    wait_cycles(12);
  endtask

  // Scenarios
  task automatic normal_packet();
    pkt_id_t pkt = next_pkt;
    int restores_before;
    $display("normal packet with measurements");
    take_packet(32'h1234_5678);
    if (loads == 0) fail("coarse not loaded");
    confirm_packet();
    train_packet(32'hFFFF_F000, 32'h0000_0777, 32'h0004_0000);
    if (seq_eq_limit[pkt] != SymCountWidth'(HeaderSymbols)) fail("eq limit before header");
    window_done(1);
    window_done(2);
    symbol_done(pkt, 0);
    window_done(3);
    symbol_done(pkt, 1);
    header(1'b1, 5, pkt);
    @(negedge clk);
    if (seq_eq_limit[pkt] != 5 || !seq_eq_limit_final[pkt]) fail("eq limit after header");
    if (!seq_fft_limit_valid || seq_fft_window_limit != 5) fail("fft limit after header");
    window_done(4);
    restores_before = restores;
    expect_state(StTrack, "before last window");
    window_done(5);
    @(negedge clk);
    expect_state(StListen, "after last window");
    if (restores != restores_before + 1) fail("no gain restore at the last window");
    for (int symbol = 2; symbol < 5; symbol++) symbol_done(pkt, symbol);
    expect_close(pkt, CauseEnd, "normal end");
    expect_length(1'b1, 5, "normal end");
    if (last_close.meas.coarse_freq != 32'h1234_5678 ||
        last_close.meas.fine_freq != 32'hFFFF_F000 ||
        last_close.meas.noise != 32'h0000_0777 ||
        last_close.meas.power != 32'h0004_0000) begin
      fail($sformatf(
           "end record measurements %h %h %h %h",
           last_close.meas.coarse_freq,
           last_close.meas.fine_freq,
           last_close.meas.power,
           last_close.meas.noise
           ));
    end
    settle_restore();
  endtask

  task automatic gain_restore();
    pkt_id_t pkt;
    int clears_before;
    $display("gain restore holds the front gate and clears the detector");
    packet_to_header(pkt);
    header(1'b1, 2, pkt);
    expect_close(pkt, CauseEnd, "two-symbol packet");
    window_done(3);
    clears_before = clears;
    wait_cycles(1);
    ing_seq_gain_busy = 1'b1;
    wait_cycles(30);
    if (!seq_x_front_en) fail("front gate closed while gain busy");
    det_seq_trigger = 1'b1;
    wait_cycles(5);
    if (seq_cfg_state != StListen) fail("trigger taken while gain busy");
    det_seq_trigger = 1'b0;
    wait_cycles(2);
    ing_seq_gain_busy = 1'b0;
    wait_cycles(3);
    if (clears != clears_before + 1) fail("no detector clear after the restore step");
    // The gate stays open for the pipeline drain after the packet, then closes
    wait_cycles(64);
    if (seq_x_front_en) fail("front gate still open after the restore and the drain");
    wait_cycles(4);
  endtask

  task automatic header_only();
    pkt_id_t pkt;
    int drain_start;
    $display("header-only packet, result after extra windows: the record drops the window in capture");
    packet_to_header(pkt);
    window_done(3);
    header(1'b1, HeaderSymbols, pkt);
    expect_state(StListen, "at once after the result");
    expect_close(pkt, CauseEnd, "header only");
    if (!seq_fft_limit_valid || seq_fft_window_limit != SymCountWidth'(HeaderSymbols))
      fail("fft limit after a header-only result");
    @(negedge clk);
    if (u_seq.drain_q) fail("window drain outlived the record of its packet");
    settle_restore();

    $display("header-only result before the last header symbol is equalized: drain by count");
    pkt = next_pkt;
    take_packet(32'h44);
    confirm_packet();
    train_packet(1, 2, 3);
    window_done(1);
    window_done(2);
    symbol_done(pkt, 0);
    header(1'b1, HeaderSymbols, pkt);
    expect_state(StListen, "at once after the result, record still owed");
    drain_start = samples_seen;
    wait_cycles(200);
    if (!seq_x_front_en) fail("front gate closed with a window in capture");
    while (u_seq.drain_q && samples_seen - drain_start < DrainSamples + 10) @(negedge clk);
    if (u_seq.drain_q) fail("drain did not end");
    if (samples_seen - drain_start < DrainSamples - 2) fail("drain ended early");
    expect_no_close("before the last header symbol");
    symbol_done(pkt, 1);
    expect_close(pkt, CauseEnd, "header only after the drain");
    settle_restore();

    $display("header-only result before the last header symbol, trigger taken during the drain");
    pkt = next_pkt;
    take_packet(32'h45);
    confirm_packet();
    train_packet(1, 2, 3);
    window_done(1);
    window_done(2);
    symbol_done(pkt, 0);
    header(1'b1, HeaderSymbols, pkt);
    settle_restore();
    if (!u_seq.drain_q) fail("no window drain after a header-only result");
    take_packet(32'h77);
    expect_state(StAcquire, "trigger taken while a window drains");
    confirm_packet();
    if (u_seq.drain_q) fail("window drain outlived the circular capture start");
    symbol_done(pkt, 1);
    expect_close(pkt, CauseEnd, "header-only packet behind a new packet");
    host_abort_close(pkt + 2'd1, "packet after a header-only packet");

    $display("header-only packet, result before the last header symbol");
    pkt = next_pkt;
    take_packet(32'h55);
    confirm_packet();
    train_packet(1, 2, 3);
    window_done(1);
    symbol_done(pkt, 0);
    header(1'b1, HeaderSymbols, pkt);
    window_done(2);
    @(negedge clk);
    expect_state(StListen, "last window of a header-only packet");
    expect_no_close("before the last header symbol");
    symbol_done(pkt, 1);
    expect_close(pkt, CauseEnd, "header only, early result");
    settle_restore();

    $display("header result in the cycle of the last header symbol");
    pkt = next_pkt;
    take_packet(32'h66);
    confirm_packet();
    train_packet(1, 2, 3);
    window_done(1);
    window_done(2);
    symbol_done(pkt, 0);
    eq_seq_symbol_pkt = pkt;
    eq_seq_symbol_number = 1;
    hdr_ok = 1'b1;
    hdr_length = SymCountWidth'(HeaderSymbols);
    hdr_packet = pkt;
    eq_seq_symbol_done = 1'b1;
    hdr_valid = 1'b1;
    @(negedge clk);
    eq_seq_symbol_done = 1'b0;
    hdr_valid = 1'b0;
    expect_close(pkt, CauseEnd, "result with the last header symbol");
    window_done(3);
    settle_restore();
  endtask

  task automatic header_rules();
    pkt_id_t pkt;
    $display("stale and foreign header results are discarded");
    packet_to_header(pkt);
    header(1'b0, 3, pkt + 2'd1);
    header(1'b1, 1000, pkt - 2'd1);
    wait_cycles(3);
    expect_no_close("foreign results");
    if (seq_eq_limit_final[pkt]) fail("foreign result accepted");
    header(1'b0, 3, pkt);
    expect_close(pkt, CauseHeaderError, "header error");
    expect_return("header error");
    header(1'b1, 4, pkt);
    wait_cycles(3);
    expect_no_close("late result of an aborted packet");
    settle_restore();

    $display("bad lengths");
    packet_to_header(pkt);
    header(1'b1, HeaderSymbols - 1, pkt);
    expect_close(pkt, CauseBadLength, "length below H");
    expect_return("bad length");
    settle_restore();
    packet_to_header(pkt);
    header(1'b1, MaxLength + 1, pkt);
    expect_close(pkt, CauseBadLength, "length above max");
    settle_restore();
    packet_to_header(pkt);
    header(1'b1, MaxLength, pkt);
    wait_cycles(3);
    expect_no_close("maximum length accepted");
    cfg_seq_host_abort = 1'b1;
    @(negedge clk);
    cfg_seq_host_abort = 1'b0;
    expect_close(pkt, CauseHostAbort, "host abort in track");
    expect_return("host abort in track");
    settle_restore();

    $display("header timeout by cycles and by a needed buffer");
    packet_to_header(pkt);
    wait_cycles(HeaderTimeout - 10);
    expect_no_close("before the header timeout");
    expect_close(pkt, CauseHeaderTimeout, "header timeout", 40);
    settle_restore();
    packet_to_header(pkt);
    window_done(3);
    wait_cycles(5);
    `PULSE(fft_seq_overrun)
    expect_close(pkt, CauseHeaderTimeout, "overrun while the header result is pending");
    settle_restore();
  endtask

  task automatic abort_causes();
    pkt_id_t pkt;
    $display("fine-timing aborts in acquire");
    pkt = next_pkt;
    take_packet(1);
    ft_seq_abort_cause = CauseNotConfirmed;
    `PULSE(ft_seq_abort)
    expect_close(pkt, CauseNotConfirmed, "not confirmed");
    expect_return("not confirmed");
    settle_restore();
    pkt = next_pkt;
    take_packet(1);
    confirm_packet();
    ft_seq_abort_cause = CauseNoLts;
    `PULSE(ft_seq_abort)
    expect_close(pkt, CauseNoLts, "no LTS");
    expect_return("no LTS");
    settle_restore();

    $display("overrun in acquire, train and track, none before the circular capture start");
    pkt = next_pkt;
    take_packet(1);
    `PULSE(fft_seq_overrun)
    wait_cycles(3);
    expect_no_close("overrun before the circular capture start");
    confirm_packet();
    `PULSE(fft_seq_overrun)
    expect_close(pkt, CauseOverrun, "overrun in acquire");
    expect_return("overrun in acquire");
    settle_restore();
    pkt = next_pkt;
    take_packet(1);
    confirm_packet();
    `PULSE(ft_seq_window_valid)
    `PULSE(fft_seq_overrun)
    expect_close(pkt, CauseOverrun, "overrun in train");
    settle_restore();
    pkt = next_pkt;
    take_packet(1);
    confirm_packet();
    train_packet(1, 1, 1);
    window_done(1);
    `PULSE(fft_seq_overrun)
    expect_close(pkt, CauseOverrun, "overrun in track");
    settle_restore();

    $display("input stall in acquire, train and track");
    for (int where = 0; where < 3; where++) begin
      pkt = next_pkt;
      take_packet(1);
      confirm_packet();
      if (where >= 1) `PULSE(ft_seq_window_valid)
      if (where >= 2) `PULSE(fft_seq_lts_done)
      samples_on = 1'b0;
      wait_cycles(StallTimeout - 20);
      expect_no_close("before the stall timeout");
      expect_close(pkt, CauseInputStall, "input stall", 40);
      samples_on = 1'b1;
      expect_return("input stall");
      settle_restore();
    end

    $display("two causes in one cycle: lower code wins");
    pkt = next_pkt;
    take_packet(1);
    confirm_packet();
    ft_seq_abort_cause = CauseNoLts;
    ft_seq_abort = 1'b1;
    fft_seq_overrun = 1'b1;
    cfg_seq_host_abort = 1'b1;
    @(negedge clk);
    ft_seq_abort = 1'b0;
    fft_seq_overrun = 1'b0;
    cfg_seq_host_abort = 1'b0;
    expect_close(pkt, CauseNoLts, "simultaneous causes");
    settle_restore();
  endtask

  task automatic host_and_enable();
    pkt_id_t first;
    pkt_id_t second;
    $display("host abort in acquire and train, ignored when idle");
    for (int where = 0; where < 2; where++) begin
      first = next_pkt;
      take_packet(1);
      confirm_packet();
      if (where == 1) `PULSE(ft_seq_window_valid)
      `PULSE(cfg_seq_host_abort)
      expect_close(first, CauseHostAbort, "host abort");
      expect_return("host abort");
      settle_restore();
    end
    `PULSE(cfg_seq_host_abort)
    wait_cycles(4);
    expect_no_close("host abort while idle");
    expect_state(StListen, "host abort while idle");

    $display("host abort closes a finishing packet and the front packet, oldest first");
    packet_to_header(first);
    header(1'b1, 4, first);
    window_done(3);
    window_done(4);
    @(negedge clk);
    expect_state(StListen, "first packet captured");
    settle_restore();
    second = next_pkt;
    take_packet(7);
    `PULSE(cfg_seq_host_abort)
    expect_close(first, CauseHostAbort, "older packet first");
    expect_length(1'b1, 4, "older packet first");
    expect_close(second, CauseHostAbort, "then the front packet");
    expect_length(1'b0, 0, "then the front packet");
    expect_return("host abort of two packets");
    settle_restore();

    $display("abort in the cycle of the last symbol: end wins");
    packet_to_header(first);
    header(1'b1, 3, first);
    window_done(3);
    @(negedge clk);
    expect_state(StListen, "captured");
    settle_restore();
    eq_seq_symbol_pkt = first;
    eq_seq_symbol_number = 2;
    eq_seq_symbol_done = 1'b1;
    cfg_seq_host_abort = 1'b1;
    @(negedge clk);
    eq_seq_symbol_done = 1'b0;
    cfg_seq_host_abort = 1'b0;
    expect_close(first, CauseEnd, "end with a host abort");
    expect_length(1'b1, 3, "end with a host abort");
    wait_cycles(4);
    expect_no_close("second record for the same packet");

    // The last symbol was issued before the abort, and its done comes after the record. The record
    // keeps the abort cause with the accepted length, and the egress gives the end record.
    $display("abort before the done of the last symbol: one record with the accepted length");
    packet_to_header(first);
    header(1'b1, 3, first);
    window_done(3);
    @(negedge clk);
    settle_restore();
    `PULSE(cfg_seq_host_abort)
    expect_close(first, CauseHostAbort, "abort before the last done");
    expect_length(1'b1, 3, "abort before the last done");
    expect_return("abort before the last done");
    symbol_done(first, 2);
    wait_cycles(4);
    expect_no_close("symbol done after the record");
    expect_state(StListen, "symbol done after the record");

    $display("host abort of a finishing packet in listen");
    packet_to_header(first);
    header(1'b1, 4, first);
    window_done(3);
    window_done(4);
    @(negedge clk);
    settle_restore();
    expect_state(StListen, "finishing packet");
    `PULSE(cfg_seq_host_abort)
    expect_state(StAbort, "abort of a finishing packet");
    expect_close(first, CauseHostAbort, "finishing packet");
    expect_return("finishing packet");
    wait_cycles(3);
    expect_state(StListen, "after the abort of a finishing packet");

    $display("disable while busy and while idle");
    first = next_pkt;
    take_packet(1);
    confirm_packet();
    cfg_seq_enable = 1'b0;
    @(negedge clk);
    if (seq_ing_accept) fail("input accepted after disable");
    expect_close(first, CauseHostAbort, "disable in acquire");
    expect_return("disable");
    wait_cycles(3);
    expect_state(StDisabled, "after disable");
    cfg_seq_enable = 1'b1;
    @(negedge clk);
    if (!seq_det_clear) fail("no detector clear on enable");
    @(negedge clk);
    expect_state(StListen, "after enable");
    settle_restore();
    cfg_seq_enable = 1'b0;
    wait_cycles(2);
    expect_state(StDisabled, "disable while idle");
    if (!seq_cfg_commit_ok) fail("commit not allowed while disabled and idle");
    be_seq_idle = 1'b0;
    @(negedge clk);
    if (seq_cfg_commit_ok) fail("commit allowed with a busy back end");
    be_seq_idle = 1'b1;
    cfg_seq_enable = 1'b1;
    wait_cycles(3);
  endtask

  task automatic trigger_rules();
    pkt_id_t pkt;
    int takes_before;
    $display("triggers: ignored in track, without a free slot and while gain busy");
    pkt = next_pkt;
    take_packet(1);
    confirm_packet();
    train_packet(1, 2, 3);
    window_done(1);
    takes_before = takes;
    det_seq_trigger = 1'b1;
    wait_cycles(20);
    if (takes != takes_before) fail("trigger taken in track before the header windows");
    det_seq_trigger = 1'b0;
    window_done(2);
    symbol_done(pkt, 0);
    symbol_done(pkt, 1);
    header(1'b1, 4, pkt);
    det_seq_trigger = 1'b1;
    wait_cycles(20);
    if (takes != takes_before) fail("trigger taken in track after the header result");
    det_seq_trigger = 1'b0;
    window_done(3);
    window_done(4);
    symbol_done(pkt, 2);
    symbol_done(pkt, 3);
    expect_close(pkt, CauseEnd, "after the ignored triggers");
    settle_restore();
    hold_slots = 1'b1;
    slot_blocked[next_pkt] = 1'b1;
    takes_before = takes;
    det_seq_trigger = 1'b1;
    wait_cycles(20);
    if (takes != takes_before) fail("trigger taken without a free slot");
    slot_blocked = '0;
    hold_slots = 1'b0;
    ing_seq_gain_busy = 1'b1;
    wait_cycles(20);
    if (takes != takes_before) fail("trigger taken while gain busy");
    ing_seq_gain_busy = 1'b0;
    det_seq_trigger   = 1'b0;
    wait_cycles(10);
    if (seq_cfg_state == StListen && !seq_cfg_commit_ok) fail("commit not allowed in idle listen");
  endtask

  task automatic preemption();
    pkt_id_t old_pkt;
    pkt_id_t new_pkt;
    int takes_before;
    int loads_before;
    $display("preemption confirmed in acquire");
    old_pkt = next_pkt;
    take_packet(32'h1111);
    confirm_packet();
    takes_before = takes;
    det_seq_trigger = 1'b1;
    wait_cycles(2);
    det_seq_trigger = 1'b0;
    if (takes != takes_before + 1) fail("candidate not taken");
    if (seq_egr_reserve) fail("candidate reserved at the take");
    wait_cycles(3);
    detector_coarse(32'h2222);
    if (!seq_ft_candidate) fail("no candidate search after the coarse");
    loads_before = loads;
    wait_cycles(5);
    if (loads != loads_before) fail("front coarse reloaded from the candidate");
    new_pkt = next_pkt;
    `PULSE(ft_seq_candidate_confirm)
    expect_close(old_pkt, CausePreempted, "preempted");
    next_pkt++;
    wait_cycles(4);
    expect_state(StAcquire, "new packet in acquire");
    if (seq_x_front_pkt != new_pkt) fail("new packet id");
    if (loads != loads_before + 1) fail("new coarse not loaded");
    confirm_packet();
    train_packet(5, 6, 7);
    window_done(1);
    window_done(2);
    symbol_done(new_pkt, 0);
    symbol_done(new_pkt, 1);
    end_at_header(new_pkt, 2, "preempting packet ends");

    $display("preemption confirmed in train");
    old_pkt = next_pkt;
    take_packet(32'h6666);
    confirm_packet();
    `PULSE(ft_seq_window_valid)
    brief_trigger();
    `PULSE(det_seq_coarse_valid)
    new_pkt = next_pkt;
    wait_cycles(1);
    `PULSE(ft_seq_candidate_confirm)
    expect_close(old_pkt, CausePreempted, "preempted in train");
    next_pkt++;
    wait_cycles(4);
    expect_state(StAcquire, "preempting packet in acquire");
    host_abort_close(new_pkt, "cleanup after preemption in train");

    $display("preemption candidate fails in train");
    old_pkt = next_pkt;
    take_packet(32'h3333);
    confirm_packet();
    `PULSE(ft_seq_window_valid)
    brief_trigger();
    `PULSE(det_seq_coarse_valid)
    wait_cycles(3);
    `PULSE(ft_seq_candidate_fail)
    wait_cycles(3);
    expect_no_close("failed candidate");
    expect_state(StTrain, "front continues after a failed candidate");
    if (seq_x_front_pkt != old_pkt) fail("front id changed by a failed candidate");
    `PULSE(fft_seq_lts_done)
    window_done(1);
    window_done(2);
    symbol_done(old_pkt, 0);
    symbol_done(old_pkt, 1);
    end_at_header(old_pkt, 2, "front ends after a failed candidate");
    take_packet(1);
    if (seq_x_front_pkt != next_pkt - 1'b1) fail("packet id skipped after a failed candidate");
    host_abort_close(next_pkt - 1'b1, "cleanup");

    $display("front fails while a candidate is pending: the candidate starts");
    old_pkt = next_pkt;
    take_packet(32'h4444);
    brief_trigger();
    detector_coarse(32'h5555);
    wait_cycles(2);
    new_pkt = next_pkt;
    ft_seq_abort_cause = CauseNotConfirmed;
    `PULSE(ft_seq_abort)
    expect_close(old_pkt, CauseNotConfirmed, "front not confirmed");
    next_pkt++;
    wait_cycles(4);
    expect_state(StAcquire, "candidate promoted");
    if (seq_x_front_pkt != new_pkt) fail("promoted packet id");
    `PULSE(ft_seq_candidate_confirm)
    wait_cycles(2);
    expect_no_close("late candidate answer after promotion");
    `PULSE(cfg_seq_host_abort)
    expect_close(new_pkt, CauseHostAbort, "promoted packet");
    if (last_close.meas.coarse_freq != 32'h5555) fail("promoted packet coarse");
    settle_restore();
  endtask

  task automatic soft_reset();
    pkt_id_t pkt;
    int guard = 0;
    $display("soft reset in track performs a host abort first");
    packet_to_header(pkt);
    be_seq_idle = 1'b0;
    cfg_seq_soft_req = 1'b1;
    @(negedge clk);
    expect_close(pkt, CauseHostAbort, "soft reset abort");
    expect_state(StSoftRst, "soft reset");
    if (seq_ing_accept) fail("input accepted in soft reset");
    wait_cycles(10);
    if (seq_cfg_soft_ready) fail("soft ready with a busy back end");
    be_seq_idle = 1'b1;
    while (!seq_cfg_soft_ready && guard < 50) begin
      @(negedge clk);
      guard++;
    end
    if (!seq_cfg_soft_ready) fail("soft ready never raised");
    cfg_seq_soft_req = 1'b0;
    rst_n = 1'b0;
    wait_cycles(16);
    expect_state(StDisabled, "in soft reset");
    if (seq_ing_accept || seq_x_front_en) fail("outputs active in soft reset");
    rst_n = 1'b1;
    next_pkt = '0;
    @(negedge clk);
    expect_state(StListen, "first cycle after soft reset");
    if (!seq_det_clear) fail("no detector clear after soft reset");
    take_packet(9);
    if (seq_x_front_pkt != 0) fail("packet ids do not restart after a soft reset");
    host_abort_close(0, "after soft reset");
  endtask

  // Coarse frequency sources and the value in the record
  task automatic coarse_source();
    pkt_id_t pkt;
    int loads_before;
    $display("coarse frequency: detector estimate at the take, then fine-timing refreshes");
    pkt = next_pkt;
    load_values.delete();
    take_packet(32'h0ABC_0001);
    if (load_values.size() != 1 || load_values[0] != 32'h0ABC_0001)
      fail("detector estimate of the take not loaded");
    loads_before = loads;
    detector_coarse(32'h0BAD_0002);
    wait_cycles(3);
    if (loads != loads_before) fail("detector refresh loaded after the take estimate");
    ft_seq_coarse_freq = 32'h0123_4567;
    `PULSE(ft_seq_coarse_valid)
    if (!seq_derot_coarse_load || seq_derot_coarse_freq != 32'h0123_4567)
      fail("fine-timing refresh not loaded one cycle later");
    confirm_packet();
    ft_seq_coarse_freq = 32'h0765_4321;
    `PULSE(ft_seq_coarse_valid)
    @(negedge clk);
    if (load_values[$] != 32'h0765_4321) fail("second fine-timing refresh not loaded");

    $display("coarse frequency: refreshes during a candidate still belong to the front packet");
    brief_trigger();
    detector_coarse(32'h0000_CAFE);
    ft_seq_coarse_freq = 32'h0246_8ACE;
    `PULSE(ft_seq_coarse_valid)
    @(negedge clk);
    if (load_values[$] != 32'h0246_8ACE) fail("refresh with a candidate pending not loaded");
    `PULSE(ft_seq_candidate_fail)
    loads_before = loads;
    ing_seq_power = 32'h10;
    `PULSE(ing_seq_power_valid)
    `PULSE(ft_seq_window_valid)
    expect_state(StTrain, "coarse test in train");
    ft_seq_coarse_freq = 32'h0DEA_D000;
    `PULSE(ft_seq_coarse_valid)
    wait_cycles(3);
    if (loads != loads_before) fail("refresh loaded in train");
    `PULSE(cfg_seq_host_abort)
    expect_close(pkt, CauseHostAbort, "coarse test");
    if (last_close.meas.coarse_freq != 32'h0246_8ACE) fail("record coarse is not the last load");
    settle_restore();

    $display("coarse frequency: refresh in the start cycles is not the new packet's");
    pkt = next_pkt;
    hold_trigger(0);
    loads_before = loads;
    ft_seq_coarse_freq = 32'h0111_0000;
    `PULSE(ft_seq_coarse_valid)
    ft_seq_coarse_valid = 1'b1;
    @(negedge clk);
    ft_seq_coarse_valid = 1'b0;
    next_pkt++;
    wait_cycles(3);
    if (loads != loads_before) fail("refresh of the start cycles loaded");
    detector_coarse(32'h0222_0000);
    wait_cycles(2);
    if (loads != loads_before + 1 || load_values[$] != 32'h0222_0000)
      fail("take estimate not loaded after a refresh in the start cycles");
    host_abort_close(pkt, "start-cycle refresh test");
  endtask

  // Trigger in the header wait: a candidate without a reserve, then its search
  task automatic wait_candidate(input freq_t coarse, input string where);
    hold_trigger(50);
    if (!seq_det_take) begin
      fail({where, ": trigger in the header wait not taken"});
      return;
    end
    if (seq_egr_reserve) fail({where, ": trigger in the header wait taken as a packet"});
    wait_cycles(3);
    detector_coarse(coarse);
    if (!seq_ft_candidate) fail({where, ": no candidate search after the coarse"});
    wait_cycles(2);
  endtask

  // Start of a candidate as a new packet, one cycle after its answer or cause
  task automatic expect_cand_start(input freq_t coarse, input string where);
    int loads_before = loads;
    if (!seq_egr_reserve || seq_egr_reserve_pkt != next_pkt) fail({where, ": no reserve for the candidate"});
    @(negedge clk);
    if (!(seq_ing_start && seq_derot_start && seq_ft_start)) fail({where, ": candidate start pulses"});
    if (seq_x_front_pkt != next_pkt) fail({where, ": candidate packet id"});
    expect_state(StAcquire, where);
    next_pkt++;
    wait_cycles(3);
    if (loads != loads_before + 1 || load_values[$] != coarse) fail({where, ": candidate estimate not loaded"});
  endtask

  // Take in TRACK at the confirmation of a candidate of the header wait
  task automatic take_in_track(input pkt_id_t old_pkt);
    int stops_before = stops;
    int restores_before = restores;
    freq_t coarse = 32'h0F00_0000 + 32'(old_pkt);
    wait_candidate(coarse, "take in track");
    if (seq_x_front_pkt != old_pkt) fail("front changed by a candidate of the header wait");
    expect_state(StTrack, "header wait with a candidate");
    `PULSE(ft_seq_candidate_confirm)
    expect_cand_start(coarse, "take in track");
    if (seq_x_front_pkt != old_pkt + 2'd1) fail("new front id after a take in track");
    if (stops != stops_before || restores != restores_before)
      fail("stop or restore pulsed for a take in track");
    if (!seq_fft_limit_valid || seq_fft_window_limit != SymCountWidth'(HeaderSymbols))
      fail("fft limit not set to the header windows at a take in track");
    if (!u_seq.back_valid_q || u_seq.back_pkt_q != old_pkt) fail("older packet not kept behind");
  endtask

  // Candidate answers and same-cycle rules of the header wait
  task automatic wait_candidate_rules();
    pkt_id_t first;
    int restores_before;
    int stops_before;
    int takes_before;
    int reserves_before;

    $display("header wait: a failed candidate leaves the packet waiting");
    packet_to_header(first);
    wait_candidate(32'h0A00_0001, "failed wait candidate");
    expect_state(StTrack, "packet waits with a candidate");
    if (!seq_det_hdr_wait) fail("header wait ended by its candidate");
    `PULSE(ft_seq_candidate_fail)
    wait_cycles(3);
    expect_no_close("failed wait candidate");
    expect_state(StTrack, "packet waits after a failed candidate");
    if (seq_x_front_pkt != first) fail("front id changed by a failed wait candidate");
    end_at_header(first, HeaderSymbols, "packet after a failed wait candidate");

    $display("header wait: result L = H while the candidate searches, confirmation after the end");
    first = next_pkt;
    take_packet(32'h0100_0000);
    confirm_packet();
    train_packet(32'h10, 32'h20, 32'h30);
    window_done(1);
    window_done(2);
    symbol_done(first, 0);
    wait_candidate(32'h0A00_0002, "kept wait candidate");
    restores_before = restores;
    stops_before = stops;
    takes_before = takes;
    header(1'b1, HeaderSymbols, first);
    @(negedge clk);
    expect_state(StListen, "packet ended with its candidate pending");
    expect_no_close("header-only packet before its last header symbol");
    det_seq_trigger = 1'b1;
    wait_cycles(5);
    det_seq_trigger = 1'b0;
    if (takes != takes_before) fail("trigger taken with a candidate pending in listen");
    symbol_done(first, 1);
    expect_close(first, CauseEnd, "header-only packet in the back end");
    wait_cycles(20);
    expect_state(StListen, "candidate searches after its packet's record");
    if (!seq_x_front_en) fail("front gate closed with a candidate pending");
    if (seq_cfg_commit_ok) fail("commit allowed with a candidate pending");
    if (restores != restores_before || stops != stops_before)
      fail("front end ended with a candidate pending");
    `PULSE(ft_seq_candidate_confirm)
    expect_cand_start(32'h0A00_0002, "candidate confirmed after its packet's end");
    if (restores != restores_before || stops != stops_before)
      fail("restore or stop at the start of a kept candidate");
    host_abort_close(next_pkt - 2'd1, "cleanup");

    $display("header wait: a candidate that fails after its packet's end ends the front end then");
    packet_to_header(first);
    wait_candidate(32'h0A00_0003, "kept candidate that fails");
    restores_before = restores;
    stops_before = stops;
    header(1'b1, HeaderSymbols, first);
    expect_close(first, CauseEnd, "header-only packet with its candidate pending");
    wait_cycles(5);
    expect_state(StListen, "candidate kept after the record");
    if (restores != restores_before || stops != stops_before)
      fail("front end ended with a candidate pending");
    `PULSE(ft_seq_candidate_fail)
    wait_cycles(2);
    if (restores != restores_before + 1 || stops != stops_before + 1)
      fail("no restore and stop at the failure of a kept candidate");
    settle_restore();
    wait_cycles(70);
    if (seq_x_front_en) fail("front gate open after the kept candidate failed");
    if (!seq_cfg_commit_ok) fail("commit not allowed after the kept candidate failed");

    $display("header wait: host abort with a kept candidate");
    packet_to_header(first);
    wait_candidate(32'h0A00_0004, "kept candidate at a host abort");
    window_done(3);
    header(1'b1, HeaderSymbols + 2, first);
    window_done(4);
    @(negedge clk);
    expect_state(StListen, "longer packet captured with its candidate pending");
    restores_before = restores;
    `PULSE(cfg_seq_host_abort)
    expect_close(first, CauseHostAbort, "packet in the back end at a host abort");
    expect_return("host abort with a kept candidate");
    if (restores != restores_before + 1) fail("no restore at a host abort with a kept candidate");
    settle_restore();

    $display("header wait: confirmation in the cycle of the last window ends the packet and starts the candidate");
    packet_to_header(first);
    wait_candidate(32'h0A00_0005, "confirmation at the last window");
    header(1'b1, HeaderSymbols + 2, first);
    wait_cycles(2);
    expect_state(StTrack, "longer packet goes on with its candidate");
    window_done(3);
    fft_seq_window_count = SymCountWidth'(HeaderSymbols + 2);
    `PULSE2(fft_seq_window_done, ft_seq_candidate_confirm)
    expect_cand_start(32'h0A00_0005, "confirmation at the last window");
    symbol_done(first, 2);
    expect_no_close("longer packet before its last symbol");
    symbol_done(first, 3);
    expect_close(first, CauseEnd, "longer packet ends after its candidate started");
    host_abort_close(next_pkt - 2'd1, "cleanup");

    $display("header wait: confirmation after a longer result preempts the packet in track");
    packet_to_header(first);
    wait_candidate(32'h0A00_0006, "confirmation after a longer result");
    header(1'b1, HeaderSymbols + 3, first);
    window_done(3);
    `PULSE(ft_seq_candidate_confirm)
    expect_cand_start(32'h0A00_0006, "candidate after a preemption in track");
    expect_close(first, CausePreempted, "longer packet preempted in track");
    host_abort_close(next_pkt - 2'd1, "cleanup");

    $display("header wait: result L = H and confirmation in one cycle");
    packet_to_header(first);
    wait_candidate(32'h0A00_0007, "confirmation with the result");
    header_fields(1'b1, HeaderSymbols, first);
    `PULSE2(hdr_valid, ft_seq_candidate_confirm)
    expect_cand_start(32'h0A00_0007, "confirmation with the result");
    expect_close(first, CauseEnd, "header-only packet with a confirmation in its result cycle");
    host_abort_close(next_pkt - 2'd1, "cleanup");

    $display("header wait: an overrun before the candidate's estimate takes the newer packet");
    packet_to_header(first);
    hold_trigger(0);
    `PULSE(fft_seq_overrun)
    if (!seq_egr_reserve || seq_egr_reserve_pkt != next_pkt)
      fail("overrun with a candidate before its estimate took no packet");
    @(negedge clk);
    expect_state(StAcquire, "packet taken at the overrun");
    next_pkt++;
    expect_no_close("waiting packet at the overrun take");
    if (!u_seq.back_valid_q || u_seq.back_pkt_q != first) fail("older packet not waiting after the overrun take");
    detector_coarse(32'h0A00_0008);
    wait_cycles(3);
    if (load_values[$] != 32'h0A00_0008) fail("estimate of a packet taken at an overrun not loaded");
    header(1'b1, HeaderSymbols, first);
    expect_close(first, CauseEnd, "waiting packet after the overrun take");
    ft_seq_abort_cause = CauseNotConfirmed;
    `PULSE(ft_seq_abort)
    expect_close(next_pkt - 2'd1, CauseNotConfirmed, "packet taken at the overrun");
    expect_return("packet taken at the overrun");
    settle_restore();
    wait_cycles(70);
    if (seq_x_front_en) fail("front gate held by a window drain after an overrun take");

    $display("header wait: an overrun while the candidate searches takes the newer packet");
    packet_to_header(first);
    wait_candidate(32'h0A00_0009, "overrun while searching");
    `PULSE(fft_seq_overrun)
    expect_cand_start(32'h0A00_0009, "overrun while searching");
    header(1'b1, HeaderSymbols + 1, first);
    expect_close(first, CausePreempted, "longer waiting packet after the overrun take");
    host_abort_close(next_pkt - 2'd1, "cleanup");

    $display("header wait: a failure in the cycle of an overrun is applied first");
    packet_to_header(first);
    wait_candidate(32'h0A00_000A, "failure with an overrun");
    reserves_before = reserves;
    `PULSE2(fft_seq_overrun, ft_seq_candidate_fail)
    expect_close(first, CauseHeaderTimeout, "overrun with a failing candidate");
    expect_return("overrun with a failing candidate");
    expect_state(StListen, "no packet after a failing candidate");
    if (reserves != reserves_before) fail("failed candidate started at an overrun");
    settle_restore();

    $display("header wait: a failure in the cycle of a header error is applied first");
    packet_to_header(first);
    wait_candidate(32'h0A00_000B, "failure with a header error");
    reserves_before = reserves;
    header_fields(1'b0, HeaderSymbols, first);
    `PULSE2(hdr_valid, ft_seq_candidate_fail)
    expect_close(first, CauseHeaderError, "header error with a failing candidate");
    expect_return("header error with a failing candidate");
    if (reserves != reserves_before) fail("failed candidate started at a header error");
    settle_restore();

    $display("header wait: a header error with a candidate searching starts the candidate");
    packet_to_header(first);
    wait_candidate(32'h0A00_000C, "header error with a candidate");
    header(1'b0, HeaderSymbols, first);
    expect_cand_start(32'h0A00_000C, "candidate after a header error");
    expect_close(first, CauseHeaderError, "header error with a candidate searching");
    host_abort_close(next_pkt - 2'd1, "cleanup");

    $display("stale candidate answer in the cycle of seq_ft_candidate");
    first = next_pkt;
    take_packet(32'h0100_0001);
    brief_trigger();
    detector_coarse(32'h0A00_000D);
    if (!seq_ft_candidate) fail("no candidate search after the coarse");
    `PULSE(ft_seq_candidate_confirm)
    wait_cycles(3);
    expect_no_close("answer in the cycle of seq_ft_candidate");
    expect_state(StAcquire, "front after a stale answer");
    if (seq_x_front_pkt != first) fail("front changed by a stale answer");
    `PULSE(ft_seq_candidate_confirm)
    expect_cand_start(32'h0A00_000D, "candidate after the stale answer");
    expect_close(first, CausePreempted, "confirmation after the stale answer");
    host_abort_close(next_pkt - 2'd1, "cleanup");
  endtask

  // A result with L = H accepted before symbol H - 1 is done: the newer packet may be taken over in TRACK
  // while the older one still finishes its header symbols
  task automatic track_take_accepted();
    pkt_id_t first;
    pkt_id_t second;
    pkt_id_t third;
    $display("take in track: a result accepted for the waiting packet allows the next take");
    first = next_pkt;
    take_packet(7);
    confirm_packet();
    train_packet(1, 2, 3);
    window_done(1);
    window_done(2);
    symbol_done(first, 0);
    second = next_pkt;
    take_in_track(first);
    header(1'b1, HeaderSymbols, first);
    if (u_seq.back_valid_q) fail("packet still waits after its result");
    confirm_packet();
    train_packet(4, 5, 6);
    expect_no_close("accepted packet at the newer packet's LTS2");
    window_done(1);
    window_done(2);
    third = next_pkt;
    take_in_track(second);
    expect_no_close("older packets before their last header symbols");
    symbol_done(first, 1);
    expect_close(first, CauseEnd, "accepted packet at its last header symbol");
    `PULSE(cfg_seq_host_abort)
    expect_close(second, CauseHostAbort, "second packet, oldest first");
    expect_close(third, CauseHostAbort, "third packet");
    settle_restore();
  endtask

  // A decoder slower than the newer packet's preamble, with windows H and H + 1 captured before the take
  task automatic track_take_slow_decoder();
    pkt_id_t first;
    pkt_id_t second;
    int fft_aborts_before;
    $display("take in track: slow decoder after windows H and H+1 were captured");
    first = next_pkt;
    take_packet(11);
    confirm_packet();
    train_packet(1, 2, 3);
    for (int window = 1; window <= HeaderSymbols + 2; window++) begin
      window_done(window);
      if (window <= HeaderSymbols) symbol_done(first, window - 1);
    end
    if (seq_eq_limit_final[first]) fail("header limit final before the take");
    second = next_pkt;
    fft_aborts_before = aborts;
    take_in_track(first);
    if (!seq_eq_limit_final[first] || seq_eq_limit[first] != SymCountWidth'(HeaderSymbols))
      fail("waiting packet's windows from symbol H on not released to the equalizer");
    if (aborts != fft_aborts_before) fail("FFT drop of the waiting packet at the take");
    confirm_packet();
    ing_seq_power = 32'h30;
    `PULSE(ing_seq_power_valid)
    wait_cycles(300);
    if (!seq_eq_limit_final[first] || seq_eq_limit[first] != SymCountWidth'(HeaderSymbols))
      fail("waiting packet's header limit changed while it waits");
    expect_no_close("waiting packet before its slow result");
    header(1'b1, HeaderSymbols, first);
    expect_close(first, CauseEnd, "slow result with L = H after the header symbols");
    `PULSE(ft_seq_window_valid)
    `PULSE(fft_seq_lts_done)
    expect_state(StTrack, "newer packet after the slow result");
    expect_no_close("newer packet in track");
    host_abort_close(second, "cleanup");

    $display("take in track: slow decoder, symbol H - 1 equalized only after the take");
    first = next_pkt;
    take_packet(12);
    confirm_packet();
    train_packet(1, 2, 3);
    for (int window = 1; window <= HeaderSymbols + 1; window++) window_done(window);
    symbol_done(first, 0);
    second = next_pkt;
    take_in_track(first);
    symbol_done(first, HeaderSymbols - 1);
    wait_cycles(3);
    expect_no_close("last header symbol of the waiting packet without its result");
    header(1'b1, HeaderSymbols, first);
    expect_close(first, CauseEnd, "slow result after the last header symbol");
    host_abort_close(second, "cleanup");
  endtask

  // HDR_TIMEOUT = 0 and the waiting packet's result lost or sent with another packet number
  task automatic track_take_lost_result();
    pkt_id_t first;
    pkt_id_t second;
    $display("take in track: lost result with HDR_TIMEOUT = 0, closed at the newer packet's LTS2");
    cfg_seq.header_timeout = '0;
    packet_to_header(first);
    second = next_pkt;
    take_in_track(first);
    header(1'b1, HeaderSymbols, first + 2'd2);
    header(1'b1, HeaderSymbols, second);
    confirm_packet();
    train_packet_without_lts(4, 5, 6);
    wait_cycles(4 * HeaderTimeout);
    expect_no_close("waiting packet with the timer disabled before the newer packet's LTS2");
    `PULSE(fft_seq_lts_done)
    expect_close(first, CauseHeaderTimeout, "lost result at the newer packet's LTS2");
    expect_state(StTrack, "newer packet after its LTS2");
    window_done(1);
    window_done(2);
    symbol_done(second, 0);
    symbol_done(second, 1);
    header(1'b1, HeaderSymbols, second);
    expect_close(second, CauseEnd, "newer packet after the lost result");
    expect_return("newer packet ended");
    settle_restore();

    $display("take in track: lost result with HDR_TIMEOUT = 0, newer packet not confirmed");
    packet_to_header(first);
    second = next_pkt;
    take_in_track(first);
    header(1'b0, HeaderSymbols, first - 2'd1);
    wait_cycles(4 * HeaderTimeout);
    expect_no_close("waiting packet with the timer disabled");
    ft_seq_abort_cause = CauseNotConfirmed;
    `PULSE(ft_seq_abort)
    expect_close(first, CauseHeaderTimeout, "waiting packet when the newer one fails");
    expect_close(second, CauseNotConfirmed, "newer packet not confirmed");
    expect_return("both closed");
    if (u_seq.alive_q != '0) fail("packet left open with the timer disabled");
    settle_restore();
    cfg_seq.header_timeout = 24'(HeaderTimeout);
  endtask

  task automatic track_take();
    pkt_id_t first;
    pkt_id_t second;
    $display("take in track: header-only result ends the older packet");
    packet_to_header(first);
    second = next_pkt;
    take_in_track(first);
    wait_cycles(5);
    expect_no_close("older packet before its result");
    header(1'b1, HeaderSymbols, first);
    expect_close(first, CauseEnd, "header-only packet behind the front");
    confirm_packet();
    host_abort_close(second, "packet taken in track");

    $display("take in track: result before the last header symbol is equalized");
    first = next_pkt;
    take_packet(3);
    confirm_packet();
    train_packet(1, 2, 3);
    window_done(1);
    window_done(2);
    symbol_done(first, 0);
    second = next_pkt;
    take_in_track(first);
    header(1'b1, HeaderSymbols, first);
    wait_cycles(4);
    expect_no_close("older packet before its last header symbol");
    if (!seq_eq_limit_final[first]) fail("older packet limit not final");
    symbol_done(first, 1);
    expect_close(first, CauseEnd, "older packet at its last header symbol");
    host_abort_close(second, "cleanup");

    $display("take in track: longer length, error, bad length and timeout abort the older packet");
    for (int outcome = 0; outcome < 4; outcome++) begin
      cause_e want;
      packet_to_header(first);
      second = next_pkt;
      take_in_track(first);
      unique case (outcome)
        0: begin
          header(1'b1, HeaderSymbols + 3, first);
          want = CausePreempted;
        end
        1: begin
          header(1'b0, HeaderSymbols, first);
          want = CauseHeaderError;
        end
        2: begin
          header(1'b1, MaxLength + 1, first);
          want = CauseBadLength;
        end
        default: begin
          wait_cycles(HeaderTimeout - 30);
          expect_no_close("older packet before its header timeout");
          want = CauseHeaderTimeout;
        end
      endcase
      expect_close(first, want, "older packet behind the front", 60);
      if (!seq_fft_abort || seq_fft_abort_pkt != first) begin
        @(negedge clk);
      end
      expect_state(StAcquire, "front unaffected by the older packet's abort");
      if (seq_x_front_pkt != second) fail("front changed by the older packet's abort");
      header(1'b1, HeaderSymbols, first);
      wait_cycles(3);
      expect_no_close("second result for the older packet");
      host_abort_close(second, "cleanup");
    end

    $display("take in track: newer packet aborted first, records of both");
    packet_to_header(first);
    second = next_pkt;
    take_in_track(first);
    ft_seq_abort_cause = CauseNotConfirmed;
    `PULSE(ft_seq_abort)
    expect_close(second, CauseNotConfirmed, "newer packet not confirmed");
    expect_return("newer packet not confirmed");
    if (!seq_x_front_en) fail("front gate closed during the window drain");
    header(1'b1, HeaderSymbols, first);
    expect_close(first, CauseEnd, "older packet in listen");
    window_done(3);
    wait_cycles(70);
    if (seq_x_front_en) fail("front gate open after the drained window");
    settle_restore();

    $display("take in track: the newer packet's LTS2 closes the waiting packet, which may then wait itself");
    packet_to_header(first);
    second = next_pkt;
    take_in_track(first);
    confirm_packet();
    ing_seq_power = 32'h30;
    `PULSE(ing_seq_power_valid)
    `PULSE(ft_seq_window_valid)
    wait_cycles(20);
    expect_no_close("waiting packet before the newer packet's LTS2");
    `PULSE(fft_seq_lts_done)
    expect_close(first, CauseHeaderTimeout, "waiting packet at the newer packet's LTS2");
    expect_state(StTrack, "newer packet after its LTS2");
    header(1'b1, HeaderSymbols, first);
    wait_cycles(3);
    expect_no_close("late result of the closed waiting packet");
    window_done(1);
    window_done(2);
    take_in_track(second);
    expect_state(StAcquire, "third packet");

    $display("take in track: host abort closes both, oldest first");
    `PULSE(cfg_seq_host_abort)
    expect_close(second, CauseHostAbort, "waiting packet first");
    expect_close(next_pkt - 2'd1, CauseHostAbort, "then the front packet");
    settle_restore();

    track_take_accepted();
    track_take_slow_decoder();
    track_take_lost_result();

    $display("take in track: soft reset with a packet waiting behind");
    packet_to_header(first);
    second = next_pkt;
    take_in_track(first);
    cfg_seq_soft_req = 1'b1;
    @(negedge clk);
    expect_close(first, CauseHostAbort, "waiting packet in soft reset");
    expect_close(second, CauseHostAbort, "front packet in soft reset");
    while (!seq_cfg_soft_ready) @(negedge clk);
    cfg_seq_soft_req = 1'b0;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    next_pkt = '0;
    wait_cycles(2);
    expect_state(StListen, "after the soft reset");
    settle_restore();
  endtask

  // Random packet paths, each with the cause the bench expects
  int random_causes[16];
  int random_track_takes = 0;

  task automatic random_abort_front(input int stage, input pkt_id_t pkt);
    int choice = $urandom_range(0, 3);
    cause_e cause;
    wait_cycles($urandom_range(0, 40));
    unique case (choice)
      0: begin
        if (stage == 0) begin
          ft_seq_abort_cause = CauseNotConfirmed;
          cause = CauseNotConfirmed;
          `PULSE(ft_seq_abort)
        end else if (stage == 1) begin
          ft_seq_abort_cause = CauseNoLts;
          cause = CauseNoLts;
          `PULSE(ft_seq_abort)
        end else begin
          cause = CauseOverrun;
          `PULSE(fft_seq_overrun)
        end
      end
      1: begin
        // An overrun before the circular capture start is an older capture's and is ignored
        if (stage == 0) begin
          `PULSE(fft_seq_overrun)
          wait_cycles(3);
          expect_no_close("overrun before the circular capture start");
          ft_seq_abort_cause = CauseNotConfirmed;
          cause = CauseNotConfirmed;
          `PULSE(ft_seq_abort)
        end else begin
          cause = CauseOverrun;
          `PULSE(fft_seq_overrun)
        end
      end
      2: begin
        cause = CauseInputStall;
        samples_on = 1'b0;
      end
      default: begin
        cause = CauseHostAbort;
        `PULSE(cfg_seq_host_abort)
      end
    endcase
    expect_close(pkt, cause, $sformatf("random stage %0d choice %0d", stage, choice),
                 StallTimeout + 20);
    random_causes[cause]++;
    samples_on = 1'b1;
    expect_return("random abort");
    settle_restore();
  endtask

  task automatic random_track(input pkt_id_t pkt);
    int choice = $urandom_range(0, 8);
    int length;
    window_done(1);
    window_done(2);
    symbol_done(pkt, 0);
    if ($urandom_range(0, 1) == 1) header(1'b1, 3, pkt + 2'd1);
    symbol_done(pkt, 1);
    wait_cycles($urandom_range(0, 20));
    unique case (choice)
      0: begin
        header(1'b0, 4, pkt);
        expect_close(pkt, CauseHeaderError, "random header error");
        random_causes[CauseHeaderError]++;
      end
      1: begin
        header(1'b1, ($urandom_range(0, 1) == 1) ? 1 : MaxLength + 1 + $urandom_range(0, 9), pkt);
        expect_close(pkt, CauseBadLength, "random bad length");
        random_causes[CauseBadLength]++;
      end
      2: begin
        window_done(3);
        `PULSE(fft_seq_overrun)
        expect_close(pkt, CauseHeaderTimeout, "random overrun with the header pending");
        random_causes[CauseHeaderTimeout]++;
      end
      3: begin
        `PULSE(cfg_seq_host_abort)
        expect_close(pkt, CauseHostAbort, "random host abort in track");
        random_causes[CauseHostAbort]++;
      end
      4, 5: begin
        pkt_id_t newer = next_pkt;
        int outcome = $urandom_range(0, 5);
        cause_e want;
        take_in_track(pkt);
        random_track_takes++;
        wait_cycles($urandom_range(0, 30));
        unique case (outcome)
          5: begin
            confirm_packet();
            `PULSE(ft_seq_window_valid)
            wait_cycles($urandom_range(0, 30));
            `PULSE(fft_seq_lts_done)
            want = CauseHeaderTimeout;
          end
          0: begin
            header(1'b1, HeaderSymbols, pkt);
            want = CauseEnd;
          end
          1: begin
            header(1'b1, HeaderSymbols + $urandom_range(1, 5), pkt);
            want = CausePreempted;
          end
          2: begin
            header(1'b0, HeaderSymbols, pkt);
            want = CauseHeaderError;
          end
          3: begin
            header(1'b1, MaxLength + 1, pkt);
            want = CauseBadLength;
          end
          default: want = CauseHeaderTimeout;
        endcase
        expect_close(pkt, want, "random older packet behind the front", HeaderTimeout + 20);
        random_causes[want]++;
        `PULSE(cfg_seq_host_abort)
        expect_close(newer, CauseHostAbort, "random packet taken in track");
      end
      default: begin
        length = $urandom_range(HeaderSymbols, HeaderSymbols + 4);
        header(1'b1, length, pkt);
        if (length == HeaderSymbols) begin
          expect_close(pkt, CauseEnd, "random header-only packet");
          window_done(3);
        end else begin
          for (int window = 3; window <= length; window++) begin
            window_done(window);
            wait_cycles($urandom_range(0, 3));
            symbol_done(pkt, window - 2);
          end
          @(negedge clk);
          expect_state(StListen, "random packet captured");
          expect_no_close("random packet before its last symbol");
          symbol_done(pkt, length - 1);
          expect_close(pkt, CauseEnd, "random packet end");
        end
        random_causes[CauseEnd]++;
      end
    endcase
    expect_return("random track");
    settle_restore();
  endtask

  task automatic random_packets(input int count);
    pkt_id_t pkt;
    int stage;
    $display("random packet paths: %0d packets", count);
    for (int index = 0; index < count; index++) begin
      pkt = next_pkt;
      take_packet($urandom);
      stage = $urandom_range(0, 3);
      if (stage == 0) begin
        random_abort_front(0, pkt);
        continue;
      end
      confirm_packet();
      if (stage == 1) begin
        random_abort_front(1, pkt);
        continue;
      end
      `PULSE(ft_seq_window_valid)
      if (stage == 2) begin
        random_abort_front(2, pkt);
        continue;
      end
      `PULSE(fft_seq_lts_done)
      random_track(pkt);
    end
    $display("  %0d packets taken in track behind a waiting one", random_track_takes);
    for (int cause = 0; cause < 10; cause++) begin
      $display("  cause %0d: %0d packets", cause, random_causes[cause]);
      if (random_causes[cause] == 0) begin
        fail($sformatf("random phase never produced cause %0d", cause));
      end
    end
  endtask

  task automatic soft_reset_idle();
    int guard = 0;
    $display("soft reset while disabled");
    cfg_seq_enable = 1'b0;
    wait_cycles(3);
    expect_state(StDisabled, "disabled before soft reset");
    cfg_seq_soft_req = 1'b1;
    while (!seq_cfg_soft_ready && guard < 10) begin
      @(negedge clk);
      guard++;
    end
    if (!seq_cfg_soft_ready) fail("soft ready while disabled and idle");
    cfg_seq_soft_req = 1'b0;
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    expect_state(StDisabled, "disabled after soft reset");
    cfg_seq_enable = 1'b1;
    wait_cycles(2);
    expect_state(StListen, "enabled after soft reset");
    next_pkt = '0;
  endtask

  initial begin
    #1 rst_n = 1'b0;
    cfg_seq.header_symbols = 4'(HeaderSymbols);
    cfg_seq.max_length = 16'(MaxLength);
    cfg_seq.header_timeout = 24'(HeaderTimeout);
    cfg_seq.stall_timeout = 16'(StallTimeout);
    cfg_seq_fft.size = FftSize;
    cfg_seq_fft.cp_len = 9'(CpLength);
    wait_cycles(3);
    rst_n = 1'b1;
    @(negedge clk);
    expect_state(StDisabled, "out of reset");
    if (seq_ing_accept) fail("input accepted while disabled");
    cfg_seq_enable = 1'b1;
    wait_cycles(3);
    expect_state(StListen, "enabled");
    normal_packet();
    gain_restore();
    header_only();
    header_rules();
    abort_causes();
    host_and_enable();
    trigger_rules();
    preemption();
    coarse_source();
    track_take();
    wait_candidate_rules();
    soft_reset();
    soft_reset_idle();
    random_packets(400);
    wait_cycles(50);
    expect_no_close("end of test");
    if (open_slots != '0) fail($sformatf("packets left open: %b", open_slots));
    $display("%0d cycles, %0d reserves, %0d closes, %0d records checked for window start and coarse, %0d errors",
             cycle, reserves, closes_seen, windows_checked, errors);
    if (errors != 0) begin
      $display("FAIL seq: %0d checks failed", errors);
      $fatal(1);
    end
    $display("PASS seq");
    $finish;
  end

endmodule
