// FFT unit testbench
module tb_fft;
  import mgo_pkg::*;

  localparam int SamplePeriod = 8;
  localparam int WatchdogCycles = 4_000_000;
  localparam int AbortBound = 16;

  typedef struct {
    int re;
    int im;
  } cval_t;

  typedef struct packed {
    pkt_id_t                  pkt;
    sym_kind_e                kind;
    logic [SymCountWidth-1:0] number;
  } desc_key_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;
  string scenario;
  int size_code;
  int seed;
  int dump_fd;

  // DUT ports
  fft_cfg_t cfg_fft;
  logic derot_fft_sample_valid;
  dsample_t derot_fft_sample;
  logic seq_fft_circ_start;
  pkt_id_t seq_fft_pkt;
  logic ft_fft_window_valid;
  sample_index_t ft_fft_window_start;
  logic seq_fft_limit_valid;
  logic [SymCountWidth-1:0] seq_fft_window_limit;
  logic seq_fft_abort;
  pkt_id_t seq_fft_abort_pkt;
  logic tb_abort;
  pkt_id_t tb_abort_pkt;
  logic consumer_abort = 1'b0;
  pkt_id_t consumer_abort_pkt = '0;
  logic pilot_fft_adjust_valid;
  pkt_id_t pilot_fft_adjust_pkt;
  logic pilot_fft_adjust_late;
  logic fft_derot_window_valid;
  sample_index_t fft_derot_window_start;
  logic fft_seq_overrun;
  logic fft_seq_lts_done;
  logic fft_seq_window_done;
  logic [SymCountWidth-1:0] fft_seq_window_count;
  logic ft_fft_delay_req;
  bin_t ft_fft_delay_addr;
  logic fft_ft_delay_valid;
  cplx16_t fft_ft_delay_data;
  logic fft_be_sym_valid;
  logic be_fft_sym_ready;
  sym_desc_t fft_be_sym;
  logic be_fft_rd_valid;
  logic [BufIdWidth-1:0] be_fft_rd_buffer;
  bin_t be_fft_rd_bin;
  cplx16_t fft_be_rd_data;
  logic fft_x_busy;

  // Aborts come from the sequencer model or from the consumer in the middle of a readout
  assign seq_fft_abort     = tb_abort || consumer_abort;
  assign seq_fft_abort_pkt = consumer_abort ? consumer_abort_pkt : tb_abort_pkt;

  mgo_fft u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_fft               (cfg_fft),
      .derot_fft_sample_valid(derot_fft_sample_valid),
      .derot_fft_sample      (derot_fft_sample),
      .seq_fft_circ_start    (seq_fft_circ_start),
      .seq_fft_pkt           (seq_fft_pkt),
      .ft_fft_window_valid   (ft_fft_window_valid),
      .ft_fft_window_start   (ft_fft_window_start),
      .seq_fft_limit_valid   (seq_fft_limit_valid),
      .seq_fft_window_limit  (seq_fft_window_limit),
      .seq_fft_abort         (seq_fft_abort),
      .seq_fft_abort_pkt     (seq_fft_abort_pkt),
      .pilot_fft_adjust_valid(pilot_fft_adjust_valid),
      .pilot_fft_adjust_pkt  (pilot_fft_adjust_pkt),
      .pilot_fft_adjust_late (pilot_fft_adjust_late),
      .fft_derot_window_valid(fft_derot_window_valid),
      .fft_derot_window_start(fft_derot_window_start),
      .fft_seq_overrun       (fft_seq_overrun),
      .fft_seq_lts_done      (fft_seq_lts_done),
      .fft_seq_window_done   (fft_seq_window_done),
      .fft_seq_window_count  (fft_seq_window_count),
      .ft_fft_delay_req      (ft_fft_delay_req),
      .ft_fft_delay_addr     (ft_fft_delay_addr),
      .fft_ft_delay_valid    (fft_ft_delay_valid),
      .fft_ft_delay_data     (fft_ft_delay_data),
      .fft_be_sym_valid      (fft_be_sym_valid),
      .be_fft_sym_ready      (be_fft_sym_ready),
      .fft_be_sym            (fft_be_sym),
      .be_fft_rd_valid       (be_fft_rd_valid),
      .be_fft_rd_buffer      (be_fft_rd_buffer),
      .be_fft_rd_bin         (be_fft_rd_bin),
      .fft_be_rd_data        (fft_be_rd_data),
      .fft_x_busy            (fft_x_busy)
  );

  // Clock, cycle count and watchdog
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $display("FAIL fft: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Report a mismatch
  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Stimulus model

  cval_t stream[$];
  int window_start[$];
  cval_t window_input[desc_key_t][$];
  int window_kind[desc_key_t];
  string kind_name[5] = '{"random", "full-scale", "tone", "impulse", "small"};
  int size_n;
  int cp_len;
  int lts_start;
  int planned_data;

  function automatic int clip16(input real value);
    int rounded;
    rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // Fill one window with a signal of the given kind
  function automatic void fill_window(input int start, input int kind);
    int  tone;
    int  where;
    real angle;
    unique case (kind)
      0: begin
        for (int j = 0; j < size_n; j++) begin
          stream[start+j] = '{rand_range(-32768, 32767), rand_range(-32768, 32767)};
        end
      end
      1: begin
        for (int j = 0; j < size_n; j++) begin
          stream[start+j] = '{
              $urandom_range(0, 1) != 0 ? 32767 : -32768,
              $urandom_range(0, 1) != 0 ? 32767 : -32768
          };
        end
      end
      2: begin
        tone = rand_range(0, size_n - 1);
        for (int j = 0; j < size_n; j++) begin
          angle = 2.0 * 3.14159265358979323846 * real'(tone) * real'(j) / real'(size_n);
          stream[start+j] = '{clip16(32767.0 * $cos(angle)), clip16(32767.0 * $sin(angle))};
        end
      end
      3: begin
        where = rand_range(0, size_n - 1);
        for (int j = 0; j < size_n; j++) begin
          stream[start+j] = '{0, 0};
        end
        stream[start+where] = '{32767, -32768};
      end
      default: begin
        for (int j = 0; j < size_n; j++) begin
          stream[start+j] = '{rand_range(-200, 200), rand_range(-200, 200)};
        end
      end
    endcase
  endfunction

  // Copy a window into the expected inputs
  function automatic void record_window(input pkt_id_t pkt, input sym_kind_e kind, input int number,
                                        input int start);
    desc_key_t key;
    key = '{pkt, kind, SymCountWidth'(number)};
    window_input[key] = {};
    for (int j = 0; j < size_n; j++) begin
      window_input[key].push_back(stream[start+j]);
    end
  endfunction

  // Back-end consumer

  fft_size_e cfg_size_of[NumPktSlots];
  desc_key_t expected_desc[$];
  int consumer_hold = 0;
  int symbols_read = 0;
  int read_stride = 1;
  int abort_on_read = -1;
  bit reset_cut = 1'b0;
  int reset_cuts = 0;
  bit capture_live = 1'b0;
  int mid_read_aborts = 0;

  initial begin
    be_fft_sym_ready = 1'b0;
    be_fft_rd_valid  = 1'b0;
    be_fft_rd_buffer = '0;
    be_fft_rd_bin    = '0;
    forever begin
      sym_desc_t desc;
      desc_key_t key;
      cval_t spectrum[];
      int n;
      int pending[$];
      @(negedge clk);
      if (rst_n && fft_be_sym_valid) begin
        desc = fft_be_sym;
        n = 128 << int'(cfg_size_of[desc.pkt]);
        key = '{desc.pkt, desc.kind, desc.number};
        if (expected_desc.size() == 0) begin
          fail($sformatf(
               "unexpected descriptor pkt %0d kind %0d number %0d", desc.pkt, desc.kind, desc.number
               ));
        end else if (expected_desc[0] != key) begin
          fail($sformatf(
               "descriptor pkt %0d kind %0d number %0d, expected pkt %0d kind %0d number %0d",
               desc.pkt,
               desc.kind,
               desc.number,
               expected_desc[0].pkt,
               expected_desc[0].kind,
               expected_desc[0].number
               ));
          void'(expected_desc.pop_front());
        end else begin
          void'(expected_desc.pop_front());
        end
        spectrum = new[n];
        pending  = {};
        // Read every bin once in a scrambled order, one request per cycle
        for (int k = 0; k < n + FftReadLatency; k++) begin
          // Abort the symbol's packet half way through its readout
          consumer_abort = abort_on_read >= 0 && int'(desc.pkt) == abort_on_read
                         && desc.kind == SymData && k == n / 2;
          consumer_abort_pkt = desc.pkt;
          if (consumer_abort) begin
            mid_read_aborts++;
            capture_live  = 1'b0;
            abort_on_read = -1;
            if (u_dut.mgr_x_owner[!desc.buffer] != mgo_fft_pkg::OwnCapture) begin
              fail("other buffer not capturing at the mid-readout abort");
            end
            $display("cycle %0d: abort of packet %0d during the readout of data %0d", cycle,
                     desc.pkt, desc.number);
          end
          if (k < n) begin
            be_fft_rd_valid  = 1'b1;
            be_fft_rd_buffer = desc.buffer;
            be_fft_rd_bin    = bin_t'((k * read_stride) % n);
            pending.push_back((k * read_stride) % n);
          end else begin
            be_fft_rd_valid = 1'b0;
          end
          if (k >= FftReadLatency) begin
            int bin;
            bin = pending.pop_front();
            spectrum[bin] = '{int'(fft_be_rd_data.re), int'(fft_be_rd_data.im)};
          end
          @(negedge clk);
          if (!rst_n) begin
            reset_cut = 1'b1;
            break;
          end
          if (!fft_be_sym_valid || fft_be_sym != desc) begin
            fail("descriptor changed during readout");
          end
        end
        be_fft_rd_valid = 1'b0;
        consumer_abort  = 1'b0;
        if (reset_cut) begin
          $display("cycle %0d: readout cut by reset", cycle);
          reset_cut = 1'b0;
          reset_cuts++;
        end else begin
          dump_symbol(desc, key, spectrum, n);
          symbols_read++;
          while (consumer_hold != 0) @(negedge clk);
          be_fft_sym_ready = 1'b1;
          @(negedge clk);
          be_fft_sym_ready = 1'b0;
        end
      end
    end
  end

  // Write one symbol for check.py
  function automatic void dump_symbol(input sym_desc_t desc, input desc_key_t key,
                                      input cval_t spectrum[], input int n);
    if (!window_input.exists(key)) begin
      fail($sformatf(
           "no recorded input for pkt %0d kind %0d number %0d", key.pkt, key.kind, key.number));
      return;
    end
    $fwrite(dump_fd, "sym %s %0d %0d %0d %0d %0d %s\n", scenario, desc.pkt, desc.kind, desc.number,
            n, desc.exponent, kind_name[window_kind[key]]);
    $fwrite(dump_fd, "in");
    for (int j = 0; j < n; j++) begin
      $fwrite(dump_fd, " %0d %0d", window_input[key][j].re, window_input[key][j].im);
    end
    $fwrite(dump_fd, "\nout");
    for (int j = 0; j < n; j++) begin
      $fwrite(dump_fd, " %0d %0d", spectrum[j].re, spectrum[j].im);
    end
    $fwrite(dump_fd, "\n");
    $display("cycle %0d: read pkt %0d %s %0d, N %0d, exponent %0d", cycle, desc.pkt,
             desc.kind == SymLts ? "LTS" : "data", desc.number, n, desc.exponent);
  endfunction

  // Delay-read checker

  cval_t delay_expected[$];
  int delay_checked = 0;

  always @(negedge clk) begin
    if (rst_n && fft_ft_delay_valid) begin
      if (delay_expected.size() == 0) begin
        fail("delay data without a request");
      end else begin
        cval_t want;
        want = delay_expected.pop_front();
        if (int'(fft_ft_delay_data.re) != want.re || int'(fft_ft_delay_data.im) != want.im) begin
          fail($sformatf(
               "delay read %0d,%0d expected %0d,%0d",
               fft_ft_delay_data.re,
               fft_ft_delay_data.im,
               want.re,
               want.im
               ));
        end
        delay_checked++;
      end
    end
  end

  // Event monitors

  int overruns = 0;
  int last_overrun_cycle = 0;
  int lts_dones = 0;
  int window_dones = 0;
  int last_window_count = 0;
  int engine_start_cycle = 0;
  int transform_cycles[4] = '{0, 0, 0, 0};
  int overlap_writes = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (fft_seq_overrun) begin
        overruns++;
        last_overrun_cycle = cycle;
        $display("cycle %0d: overrun", cycle);
      end
      if (fft_seq_lts_done) lts_dones++;
      if (fft_seq_window_done) begin
        window_dones++;
        last_window_count = int'(fft_seq_window_count);
      end
      if (u_dut.cap_wr_valid && u_dut.eng_ctl_busy) overlap_writes++;
      if (u_dut.ctl_eng_start) engine_start_cycle = cycle;
      if (u_dut.eng_ctl_done) begin
        transform_cycles[u_dut.u_engine.size_q] = cycle - engine_start_cycle;
      end
    end
  end

  // Port drivers

  task automatic idle_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic pulse_abort(input pkt_id_t pkt);
    tb_abort     = 1'b1;
    tb_abort_pkt = pkt;
    @(negedge clk);
    tb_abort = 1'b0;
  endtask

  // Build the sample stream and the expected windows of a packet
  task automatic plan_packet(input pkt_id_t pkt, input fft_size_e size, input int cp,
                             input int data_windows, input int guard, input int adjust_late_at,
                             input int adjust_early_at);
    int next;
    size_n = 128 << int'(size);
    cp_len = cp;
    planned_data = data_windows;
    cfg_size_of[pkt] = size;
    cfg_fft.size = size;
    cfg_fft.cp_len = 9'(cp);
    stream = {};
    lts_start = guard;
    for (int i = 0; i < guard + 2 * size_n + (data_windows + 2) * (size_n + cp) + 64; i++) begin
      stream.push_back('{rand_range(-3000, 3000), rand_range(-3000, 3000)});
    end
    window_start = {};
    fill_window(lts_start + size_n, 0);
    record_window(pkt, SymLts, 0, lts_start + size_n);
    window_kind[desc_key_t'{pkt, SymLts, '0}] = 0;
    next = lts_start + 2 * size_n + cp;
    for (int m = 0; m < data_windows; m++) begin
      window_start.push_back(next);
      fill_window(next, (m + int'(size)) % 5);
      record_window(pkt, SymData, m, next);
      window_kind[desc_key_t'{pkt, SymData, SymCountWidth'(m)}] = (m + int'(size)) % 5;
      next += size_n + cp;
      if (m == adjust_late_at) next += 1;
      if (m == adjust_early_at) next -= 1;
    end
  endtask

  // Drive a planned packet, ending the stream early at stop_index
  task automatic drive_packet(input pkt_id_t pkt, input int limit, input int limit_at_window,
                              input int adjust_late_at, input int adjust_early_at,
                              input int stop_index, input bit expect_windows);
    int last_index;
    last_index = window_start.size() > 0 ? window_start[$] + 2 * size_n + cp_len + 4
                                         : lts_start + 2 * size_n + cp_len + 4;
    if (stop_index >= 0 && stop_index < last_index) last_index = stop_index;

    // With the limit known, the samples stop right after the last window as they do when the receiver
    // returns to listen
    if (limit == planned_data && window_start.size() > 0) last_index = window_start[$] + size_n + 2;
    seq_fft_pkt        = pkt;
    capture_live       = 1'b1;
    seq_fft_circ_start = 1'b1;
    @(negedge clk);
    seq_fft_circ_start = 1'b0;
    if (expect_windows) begin
      expected_desc.push_back('{pkt, SymLts, 0});
      for (int m = 0; m < planned_data && (limit < 0 || m < limit); m++) begin
        expected_desc.push_back('{pkt, SymData, SymCountWidth'(m)});
      end
    end
    for (int i = 0; i <= last_index; i++) begin
      idle_cycles(SamplePeriod - 1);
      derot_fft_sample_valid    = 1'b1;
      derot_fft_sample.index    = sample_index_t'(i);
      derot_fft_sample.value.re = 16'(stream[i].re);
      derot_fft_sample.value.im = 16'(stream[i].im);
      @(negedge clk);
      derot_fft_sample_valid = 1'b0;

      // Decide the LTS1 window half way through LTS1
      if (i == lts_start + size_n / 2) begin
        ft_fft_window_valid = 1'b1;
        ft_fft_window_start = sample_index_t'(lts_start);
        @(negedge clk);
        ft_fft_window_valid = 1'b0;
      end

      // Read LTS1 back at every LTS2 sample
      if (i >= lts_start + size_n && i < lts_start + 2 * size_n) begin
        @(negedge clk);
        ft_fft_delay_req  = 1'b1;
        ft_fft_delay_addr = bin_t'((i - size_n) % size_n);
        delay_expected.push_back(stream[i-size_n]);
        @(negedge clk);
        ft_fft_delay_req = 1'b0;
      end

      // Give the window limit once known
      if (limit >= 0 && i == (limit_at_window == 0 ? lts_start + 2 * size_n : window_start[limit_at_window])) begin
        seq_fft_limit_valid  = 1'b1;
        seq_fft_window_limit = SymCountWidth'(limit);
      end

      // Move the next window from the middle of window m
      for (int m = 0; m < window_start.size(); m++) begin
        if (i == window_start[m] + size_n / 2 && (m == adjust_late_at || m == adjust_early_at)) begin
          pilot_fft_adjust_valid = 1'b1;
          pilot_fft_adjust_pkt   = pkt;
          pilot_fft_adjust_late  = m == adjust_late_at;
          @(negedge clk);
          pilot_fft_adjust_valid = 1'b0;
        end
        if (i == window_start[m] && capture_live) begin
          if (!fft_derot_window_valid && (limit < 0 || m < limit)) begin
            fail($sformatf("window %0d: derotator window not valid", m));
          end
        end
        if (i == window_start[m] - 1 && (limit < 0 || m < limit) && fft_derot_window_valid && capture_live
            && int'(fft_derot_window_start) != window_start[m]) begin
          fail($sformatf(
               "window %0d: derotator window start %0d, expected %0d",
               m,
               fft_derot_window_start,
               window_start[m]
               ));
        end
      end
    end
    seq_fft_limit_valid = 1'b0;
  endtask

  // Wait until every expected symbol has been read
  task automatic wait_drained(input int max_cycles);
    int start;
    start = cycle;
    while ((expected_desc.size() != 0 || fft_be_sym_valid || fft_x_busy) && cycle - start < max_cycles) begin
      @(negedge clk);
    end
    if (expected_desc.size() != 0) begin
      fail($sformatf("%0d symbols never presented", expected_desc.size()));
      expected_desc = {};
    end
    if (fft_x_busy) fail("unit still busy after the packet");
  endtask

  // Check that an abort freed the packet's buffers in time
  task automatic check_abort(input pkt_id_t pkt);
    int start;
    bit clean;
    start = cycle;
    pulse_abort(pkt);
    do begin
      clean = 1'b1;
      for (int b = 0; b < NumBuffers; b++) begin
        if (u_dut.mgr_x_owner[b] != mgo_fft_pkg::OwnFree && u_dut.mgr_x_owner[b] != mgo_fft_pkg::OwnReadout
            && u_dut.u_bufmgr.info_q[b].pkt == pkt) begin
          clean = 1'b0;
        end
      end
      if (!clean) @(negedge clk);
    end while (!clean && cycle - start <= AbortBound);
    if (!clean)
      fail($sformatf("abort of packet %0d left buffers after %0d cycles", pkt, AbortBound));
    else $display("cycle %0d: abort of packet %0d done in %0d cycles", cycle, pkt, cycle - start);
  endtask

  // Scenarios

  task automatic scenario_sizes();
    fft_size_e first;
    fft_size_e second;
    first = fft_size_e'(size_code);
    second = fft_size_e'((size_code + 1) % 4);
    read_stride = 2 * rand_range(0, 200) + 1;

    // Packet 0: eight data windows, one late and one early adjust, limit known after window 0
    $display("packet 0: N %0d", 128 << int'(first));
    plan_packet(2'd0, first, (128 << int'(first)) / 4, 8, 40, 2, 4);
    drive_packet(2'd0, 8, 0, 2, 4, -1, 1'b1);
    wait_drained(200_000);
    if (window_dones != 8 || last_window_count != 8 || lts_dones != 1) begin
      fail($sformatf(
           "packet 0: %0d window done, last count %0d, %0d LTS done",
           window_dones,
           last_window_count,
           lts_dones
           ));
    end

    // Packet 1: another size, shortest cyclic prefix, no limit and a stopped stream
    $display("packet 1: N %0d", 128 << int'(second));
    window_dones = 0;
    plan_packet(2'd1, second, 8, 5, 12, -1, 1);
    drive_packet(2'd1, 5, 3, -1, 1, -1, 1'b1);
    wait_drained(200_000);
    if (window_dones != 5) fail($sformatf("packet 1: %0d window done", window_dones));
    if (overruns != 0) fail($sformatf("%0d unexpected overruns", overruns));
  endtask

  task automatic scenario_overrun();
    fft_size_e size;
    int overruns_before;
    size = fft_size_e'(size_code);

    // Hold the LTS symbol so that data window 1 finds no buffer
    $display("overrun at a data window");
    consumer_hold = 1;
    plan_packet(2'd0, size, 16, 4, 20, -1, -1);
    expected_desc.push_back('{2'd0, SymLts, 0});
    expected_desc.push_back('{2'd0, SymData, 0});
    drive_packet(2'd0, -1, 0, -1, -1, window_start[1] + 20, 1'b0);
    if (overruns != 1) fail($sformatf("expected one overrun, saw %0d", overruns));
    if (window_dones != 1) fail($sformatf("expected one data window, saw %0d", window_dones));

    // A new packet finds both buffers taken and its LTS1 window arrives first
    $display("overrun at circular capture");
    overruns_before = overruns;
    plan_packet(2'd1, size, 16, 1, 20, -1, -1);
    drive_packet(2'd1, -1, 0, -1, -1, lts_start + size_n - 1, 1'b0);
    if (overruns != overruns_before + 1) fail("no overrun for a circular capture without a buffer");

    // Abort packet 0 while its LTS symbol is being read; data 0 is dropped, LTS stays
    $display("abort with a readout in progress");
    check_abort(2'd0);
    check_abort(2'd1);
    if (!fft_be_sym_valid || fft_be_sym.kind != SymLts) fail("presented symbol lost by the abort");
    void'(expected_desc.pop_back());
    consumer_hold = 0;
    wait_drained(50_000);

    // Abort in the middle of a transform, then run a clean packet
    $display("abort during a transform");
    plan_packet(2'd2, size, 16, 1, 20, -1, -1);
    drive_packet(2'd2, -1, 0, -1, -1, lts_start + 2 * size_n, 1'b0);
    repeat (20) @(negedge clk);
    if (u_dut.mgr_x_owner[u_dut.mgr_x_engine_buffer] != mgo_fft_pkg::OwnXform) begin
      fail("engine not transforming when the abort was sent");
    end
    check_abort(2'd2);
    wait_drained(50_000);
    overruns = 0;
    window_dones = 0;
    lts_dones = 0;
    $display("clean packet after aborts");
    plan_packet(2'd3, size, 32, 3, 20, -1, -1);
    drive_packet(2'd3, 3, 0, -1, -1, -1, 1'b1);
    wait_drained(200_000);
    if (overruns != 0 || window_dones != 3 || lts_dones != 1)
      fail("clean packet after aborts failed");

    // Abort while data 0 is read and data 1 is captured into the other buffer
    $display("abort during a readout with capture on the other buffer");
    plan_packet(2'd0, size, 16, 4, 20, -1, -1);
    abort_on_read = 0;
    expected_desc.push_back('{2'd0, SymLts, 0});
    expected_desc.push_back('{2'd0, SymData, 0});
    drive_packet(2'd0, -1, 0, -1, -1, -1, 1'b0);
    wait_drained(200_000);
    if (mid_read_aborts != 1) fail("no abort during a readout");
    if (overruns != 0) fail("overrun after an abort");
  endtask

  task automatic scenario_reset();
    fft_size_e size;
    size = fft_size_e'(size_code);

    // Reset half way through the readout of data 0 while data 1 is captured
    $display("reset in mid-traffic");
    plan_packet(2'd0, size, 16, 4, 20, -1, -1);
    expected_desc.push_back('{2'd0, SymLts, 0});
    expected_desc.push_back('{2'd0, SymData, 0});
    drive_packet(
        2'd0, -1, 0, -1, -1,
        window_start[0] + size_n + ((size_n / 2 + 10) * (7 + int'(size))) / 8 + size_n / 16, 1'b0);
    if (u_dut.mgr_x_owner[0] != mgo_fft_pkg::OwnReadout && u_dut.mgr_x_owner[1] != mgo_fft_pkg::OwnReadout)
      fail("no readout in progress when the reset was applied");
    if (u_dut.mgr_x_owner[0] != mgo_fft_pkg::OwnCapture && u_dut.mgr_x_owner[1] != mgo_fft_pkg::OwnCapture)
      fail("no capture in progress when the reset was applied");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expected_desc  = {};
    delay_expected = {};
    if (fft_be_sym_valid || fft_seq_overrun || fft_ft_delay_valid) fail("outputs active in reset");
    rst_n = 1'b1;

    // Start the next packet in the first cycle after the reset
    $display("packet in the first cycle after reset");
    window_dones = 0;
    lts_dones = 0;
    plan_packet(2'd1, size, 32, 3, 20, 0, -1);
    drive_packet(2'd1, 3, 0, 0, -1, -1, 1'b1);
    wait_drained(200_000);
    if (overruns != 0 || window_dones != 3 || lts_dones != 1) fail("packet after reset failed");
    $display("%0d readouts cut by the reset", reset_cuts);
    if (reset_cuts != 1) fail("the reset did not cut a readout");
  endtask

  // Main

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "sizes";
    if (!$value$plusargs("size=%d", size_code)) size_code = 3;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed + 17 * size_code));
    dump_fd                = $fopen("fft_dump.txt", "w");
    cfg_fft                = '0;
    derot_fft_sample_valid = 1'b0;
    derot_fft_sample       = '0;
    seq_fft_circ_start     = 1'b0;
    seq_fft_pkt            = '0;
    ft_fft_window_valid    = 1'b0;
    ft_fft_window_start    = '0;
    seq_fft_limit_valid    = 1'b0;
    seq_fft_window_limit   = '0;
    tb_abort               = 1'b0;
    tb_abort_pkt           = '0;
    pilot_fft_adjust_valid = 1'b0;
    pilot_fft_adjust_pkt   = '0;
    pilot_fft_adjust_late  = 1'b0;
    ft_fft_delay_req       = 1'b0;
    ft_fft_delay_addr      = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    $display("scenario %s, size code %0d", scenario, size_code);

    if (scenario == "sizes") begin
      scenario_sizes();
    end else if (scenario == "overrun") begin
      scenario_overrun();
    end else if (scenario == "reset") begin
      scenario_reset();
    end else begin
      fail($sformatf("unknown scenario %s", scenario));
    end

    // Report transform time against the butterfly count plus the stage drains
    for (int s = 0; s < 4; s++) begin
      if (transform_cycles[s] != 0) begin
        $display("transform cycles at N %0d: %0d (butterfly cycles %0d, limit %0d)", 128 << s,
                 transform_cycles[s], (64 << s) * (7 + s), (64 << s) * (7 + s) + 16 * (7 + s));
        $fwrite(dump_fd, "cycles %0d %0d\n", 128 << s, transform_cycles[s]);
        if (transform_cycles[s] > (64 << s) * (7 + s) + 16 * (7 + s)) fail("transform too slow");
      end
    end
    $display("%0d capture writes during a transform", overlap_writes);
    if (scenario == "sizes" && overlap_writes == 0) fail("capture never ran during a transform");
    $display("%0d symbols read, %0d delay reads checked", symbols_read, delay_checked);
    $fclose(dump_fd);
    if (delay_checked == 0 && scenario == "sizes") fail("no delay read checked");
    if (errors == 0) begin
      $display("PASS fft");
    end else begin
      $display("FAIL fft: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
