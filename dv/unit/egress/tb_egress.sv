// Egress testbench

module tb_egress;
  import mgo_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam real TwoPow32 = 4294967296.0;

  typedef struct {
    int     pkt;
    cause_e cause;
    meas_t  meas;
    logic   [SampleCountWidth-1:0] window;
    longint tones;
    longint symbols;
  } record_t;

  // Clock, reset and watchdog
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $display("FAIL egress: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Device signals
  logic eq_egr_valid;
  tone_t eq_egr_tone;
  logic egr_eq_credit;
  logic [NumPktSlots-1:0] eq_egr_pending;
  logic seq_egr_reserve;
  pkt_id_t seq_egr_reserve_pkt;
  logic [NumPktSlots-1:0] egr_seq_slot_free;
  logic seq_egr_close_valid;
  close_t seq_egr_close;
  logic [SampleCountWidth-1:0] seq_egr_close_window;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [OutDataWidth-1:0] m_axis_tdata;
  tuser_t m_axis_tuser;
  logic m_axis_tlast;
  logic egr_cfg_record_valid;
  close_t egr_cfg_record;
  logic [SymCountWidth-1:0] egr_cfg_symbols;
  logic [ToneCountWidth-1:0] egr_cfg_tones;
  logic egr_x_busy;

  // Clock gate with the receiver's enable terms
  logic egr_clk;

  mgo_clock_gate u_egr_gate (
      .clk(clk),
      .en(egr_x_busy | eq_egr_valid | seq_egr_reserve | seq_egr_close_valid | (|eq_egr_pending)),
      .test_en(1'b0),
      .gclk(egr_clk)
  );

  mgo_egress u_egress (
      .clk                 (egr_clk),
      .rst_n               (rst_n),
      .eq_egr_valid        (eq_egr_valid),
      .eq_egr_tone         (eq_egr_tone),
      .egr_eq_credit       (egr_eq_credit),
      .eq_egr_pending      (eq_egr_pending),
      .seq_egr_reserve     (seq_egr_reserve),
      .seq_egr_reserve_pkt (seq_egr_reserve_pkt),
      .egr_seq_slot_free   (egr_seq_slot_free),
      .seq_egr_close_valid (seq_egr_close_valid),
      .seq_egr_close       (seq_egr_close),
      .seq_egr_close_window(seq_egr_close_window),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tuser        (m_axis_tuser),
      .m_axis_tlast        (m_axis_tlast),
      .egr_cfg_record_valid(egr_cfg_record_valid),
      .egr_cfg_record      (egr_cfg_record),
      .egr_cfg_symbols     (egr_cfg_symbols),
      .egr_cfg_tones       (egr_cfg_tones),
      .egr_x_busy          (egr_x_busy)
  );

  int errors = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Equalizer model: credits, issue, a pipeline delay and the pending flags
  int credits = EgressToneDepth;
  int issue_count[NumPktSlots];
  int inflight[NumPktSlots];
  tone_t pipe_tone[$];
  longint pipe_time[$];
  int pipe_delay = 20;
  real issue_prob = 1.0;
  real ready_prob = 1.0;
  tone_t issue_request[$];
  int requests_left[NumPktSlots];
  longint tones_pushed[NumPktSlots];
  longint symbols_pushed[NumPktSlots];
  tone_t expected_tones[$];
  int stall_every = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      eq_egr_valid   <= 1'b0;
      eq_egr_pending <= '0;
    end else begin
      automatic bit issue = 1'b0;
      automatic tone_t issued;
      credits = credits + int'(egr_eq_credit);

      // Issue one tone against a credit
      if (issue_request.size() > 0 && credits > 0 && (real'($urandom) / TwoPow32) < issue_prob) begin
        issued = issue_request.pop_front();
        requests_left[issued.pkt]--;
        issue = 1'b1;
        credits--;
        pipe_tone.push_back(issued);
        pipe_time.push_back(cycle + longint'(pipe_delay));
        inflight[issued.pkt]++;
      end

      // Pushed tones leave the in-flight count in their push cycle
      if (eq_egr_valid) inflight[eq_egr_tone.pkt]--;
      for (int pkt = 0; pkt < NumPktSlots; pkt++) eq_egr_pending[pkt] <= inflight[pkt] != 0;

      // Push in issue order after the pipeline delay
      if (pipe_tone.size() > 0 && pipe_time[0] <= cycle) begin
        eq_egr_valid <= 1'b1;
        eq_egr_tone  <= pipe_tone[0];
        expected_tones.push_back(pipe_tone[0]);
        tones_pushed[pipe_tone[0].pkt]++;
        symbols_pushed[pipe_tone[0].pkt] += longint'(pipe_tone[0].last_tone);
        void'(pipe_tone.pop_front());
        void'(pipe_time.pop_front());
      end else begin
        eq_egr_valid <= 1'b0;
      end
    end
  end

  // Output backpressure
  always @(posedge clk) begin
    if (stall_every > 0 && (cycle % longint'(stall_every)) < longint'(stall_every) / 2) begin
      m_axis_tready <= 1'b0;
    end else begin
      m_axis_tready <= (real'($urandom) / TwoPow32) < ready_prob;
    end
  end

  // Output scoreboard, records in reservation order
  int output_order[$];
  int status_order[$];
  record_t record_of[NumPktSlots];
  bit closed[NumPktSlots];
  bit status_closed[NumPktSlots];
  longint tones_requested[NumPktSlots];
  longint symbols_requested[NumPktSlots];
  int record_beat = 0;
  int records_seen = 0;
  int tones_seen = 0;
  int status_seen = 0;
  longint out_tones[NumPktSlots];
  bit record_done[NumPktSlots];
  longint free_expected_cycle[NumPktSlots];
  bit slot_held[NumPktSlots];

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tuser.end_record || m_axis_tuser.abort_record) begin
          automatic record_t want;
          automatic logic [OutDataWidth-1:0] data;
          if (output_order.size() == 0 || !closed[output_order[0]]) begin
            error("record beat with no closed packet");
          end else begin
            want = record_of[output_order[0]];
            if (int'(m_axis_tuser.pkt) != want.pkt) begin
              error($sformatf(
                    "record of packet %0d, want packet %0d first", m_axis_tuser.pkt, want.pkt));
            end
            if (int'(m_axis_tuser.bin) != record_beat) error("record beat number wrong");
            if (m_axis_tuser.end_record != (want.cause == CauseEnd)) error("record kind wrong");
            if (m_axis_tlast != (record_beat == RecordBeats - 1))
              error("tlast wrong on a record beat");
            if (m_axis_tuser.first_tone || m_axis_tuser.last_tone || m_axis_tuser.header ||
                m_axis_tuser.first_symbol)
              error("tone flags set on a record beat");
            case (record_beat)
              0: data = {16'(want.symbols), 32'(want.tones)};
              1: data = {12'd0, want.cause, want.meas.coarse_freq};
              2: data = {16'd0, want.meas.fine_freq};
              3: data = {16'd0, want.meas.power};
              4: data = {16'd0, want.meas.noise};
              default: data = {16'd0, want.window};
            endcase
            if (m_axis_tdata != data) begin
              error($sformatf(
                    "packet %0d record beat %0d: got %h, want %h",
                    want.pkt,
                    record_beat,
                    m_axis_tdata,
                    data
                    ));
            end
            if (record_beat == 0 && longint'(out_tones[want.pkt]) != want.tones) begin
              error($sformatf(
                    "record of packet %0d before its last tone (%0d of %0d out)",
                    want.pkt,
                    out_tones[want.pkt],
                    want.tones
                    ));
            end
            if (record_beat == RecordBeats - 1) begin
              void'(output_order.pop_front());
              closed[want.pkt] = 1'b0;
              record_done[want.pkt] = 1'b1;
              slot_held[want.pkt] = 1'b0;
              free_expected_cycle[want.pkt] = cycle + 1;
              records_seen++;
              record_beat = 0;
            end else begin
              record_beat++;
            end
          end
        end else begin
          if (record_beat != 0) error("tone inside a record");
          if (m_axis_tlast) error("tlast on a tone");
          if (expected_tones.size() == 0) begin
            error("tone output that was never pushed");
          end else begin
            automatic tone_t want = expected_tones.pop_front();
            automatic
            logic [OutDataWidth-1:0]
            data = {
              want.reliability, want.value.im, want.value.re
            };
            if (m_axis_tdata != data || m_axis_tuser.bin != want.bin || m_axis_tuser.pkt != want.pkt ||
                m_axis_tuser.first_tone != want.first_tone || m_axis_tuser.last_tone != want.last_tone ||
                m_axis_tuser.header != want.header || m_axis_tuser.first_symbol != want.first_symbol) begin
              error($sformatf(
                    "tone mismatch: got pkt %0d bin %0d data %h, want pkt %0d bin %0d data %h",
                    m_axis_tuser.pkt,
                    m_axis_tuser.bin,
                    m_axis_tdata,
                    want.pkt,
                    want.bin,
                    data
                    ));
            end
            if (record_done[want.pkt])
              error($sformatf("tone of packet %0d after its record", want.pkt));
            if (output_order.size() > 0 && output_order[0] != int'(want.pkt))
              error($sformatf(
                    "tone of packet %0d before the record of packet %0d", want.pkt, output_order[0]));
            out_tones[want.pkt]++;
            tones_seen++;
          end
        end
      end

      // Slot frees the cycle after the last record beat leaves, not before
      for (int pkt = 0; pkt < NumPktSlots; pkt++) begin
        if (slot_held[pkt] && egr_seq_slot_free[pkt]) error($sformatf("slot %0d free early", pkt));
        if (free_expected_cycle[pkt] == cycle && !egr_seq_slot_free[pkt]) begin
          error($sformatf("slot %0d not free after its record", pkt));
        end
      end

      // Status record
      if (egr_cfg_record_valid) begin
        automatic record_t want;
        if (status_order.size() == 0 || !status_closed[status_order[0]]) begin
          error("status record with no closed packet");
        end else begin
          want = record_of[status_order[0]];
          status_closed[status_order[0]] = 1'b0;
          void'(status_order.pop_front());
          if (int'(egr_cfg_record.pkt) != want.pkt || egr_cfg_record.cause != want.cause ||
              egr_cfg_record.meas != want.meas || longint'(egr_cfg_tones) != want.tones ||
              longint'(egr_cfg_symbols) != want.symbols) begin
            error($sformatf("status record of packet %0d wrong", want.pkt));
          end
        end
        status_seen++;
      end
    end
  end

  // Sequencer model, one close per cycle
  int next_pkt = 0;
  semaphore close_port = new(1);
  int records_waited = 0;

  task automatic reserve(int pkt);
    while (!egr_seq_slot_free[pkt]) @(posedge clk);
    seq_egr_reserve     <= 1'b1;
    seq_egr_reserve_pkt <= pkt_id_t'(pkt);
    tones_pushed[pkt] = 0;
    symbols_pushed[pkt] = 0;
    tones_requested[pkt] = 0;
    symbols_requested[pkt] = 0;
    out_tones[pkt] = 0;
    record_done[pkt] = 1'b0;
    output_order.push_back(pkt);
    status_order.push_back(pkt);
    @(posedge clk);
    seq_egr_reserve <= 1'b0;
    @(negedge clk);
    if (egr_seq_slot_free[pkt]) error($sformatf("slot %0d still free after the reserve", pkt));
    slot_held[pkt] = 1'b1;
  endtask

  // Queue the tones of some symbols for the equalizer model
  task automatic queue_symbols(int pkt, int symbols, int tones, int cut);
    for (int symbol = 0; symbol < symbols; symbol++) begin
      for (int tone = 0; tone < tones; tone++) begin
        automatic tone_t value;
        if (cut >= 0 && symbol == symbols - 1 && tone == cut) return;
        value = '0;
        value.pkt = pkt_id_t'(pkt);
        value.first_symbol = symbol == 0;
        value.header = symbol < 2;
        value.first_tone = tone == 0;
        value.last_tone = tone == tones - 1;
        value.bin = bin_t'(tone * 3 + symbol);
        value.reliability = 16'($urandom);
        value.value = $urandom;
        issue_request.push_back(value);
        requests_left[pkt]++;
        tones_requested[pkt]++;
        symbols_requested[pkt] += longint'(value.last_tone);
      end
    end
  endtask

  // Close once every requested tone has been issued. A packet with an accepted length whose symbols
  // have all been issued gets an end record whatever the cause.
  task automatic close(int pkt, cause_e cause, bit accepted = 1'b0, int length = 0);
    close_t  value;
    record_t record;
    while (requests_left[pkt] > 0) @(posedge clk);
    close_port.get(1);
    @(posedge clk);
    value.pkt = pkt_id_t'(pkt);
    value.cause = cause;
    value.accepted = accepted;
    value.length = SymCountWidth'(length);
    value.meas.coarse_freq = $urandom;
    value.meas.fine_freq = $urandom;
    value.meas.power = $urandom;
    value.meas.noise = $urandom;
    // Tones still in the pipeline belong to the record too
    record.pkt = pkt;
    record.cause = (accepted && symbols_requested[pkt] == longint'(length)) ? CauseEnd : cause;
    record.meas = value.meas;
    record.window = $urandom;
    record.tones = tones_requested[pkt];
    record.symbols = symbols_requested[pkt];
    record_of[pkt] = record;
    closed[pkt] = 1'b1;
    if (output_order.size() > 0 && output_order[0] != pkt) records_waited++;
    status_closed[pkt] = 1'b1;
    seq_egr_close_valid <= 1'b1;
    seq_egr_close       <= value;
    seq_egr_close_window <= record.window;
    @(posedge clk);
    seq_egr_close_valid <= 1'b0;
    close_port.put(1);
  endtask

  task automatic take(output int pkt);
    pkt = next_pkt;
    next_pkt = (next_pkt + 1) % NumPktSlots;
    reserve(pkt);
  endtask

  task automatic drain();
    while (output_order.size() > 0 || expected_tones.size() > 0 || issue_request.size() > 0 ||
           pipe_tone.size() > 0 || egr_x_busy) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
  endtask

  // Scenario
  initial begin
    int a, b, c;
    seq_egr_reserve = 1'b0;
    seq_egr_reserve_pkt = '0;
    seq_egr_close_valid = 1'b0;
    seq_egr_close = '0;
    seq_egr_close_window = '0;
    m_axis_tready = 1'b0;
    for (int pkt = 0; pkt < NumPktSlots; pkt++) begin
      issue_count[pkt] = 0;
      inflight[pkt] = 0;
      requests_left[pkt] = 0;
      slot_held[pkt] = 1'b0;
      tones_pushed[pkt] = 0;
      symbols_pushed[pkt] = 0;
      out_tones[pkt] = 0;
      record_done[pkt] = 1'b0;
      free_expected_cycle[pkt] = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Back-to-back packets, output always ready
    $display("phase 1: end records, output ready");
    for (int packet = 0; packet < 3; packet++) begin
      take(a);
      queue_symbols(a, 3, 40, -1);
      close(a, CauseEnd);
    end
    drain();

    // Random backpressure with overlapping packets
    $display("phase 2: random backpressure, packets overlap");
    ready_prob = 0.3;
    issue_prob = 0.8;
    for (int packet = 0; packet < 6; packet++) begin
      take(a);
      queue_symbols(a, 2, 50, -1);
      fork
        close(a, CauseEnd);
      join_none
      while (issue_request.size() > 20) @(posedge clk);
    end
    wait fork;
    drain();

    // Abort record of a new packet waits for the older end record
    $display("phase 3: abort record waits for the older end record");
    ready_prob = 0.5;
    pipe_delay = 40;
    take(a);
    take(b);
    queue_symbols(a, 4, 60, -1);
    fork
      begin
        repeat (20) @(posedge clk);
        close(b, CauseNotConfirmed);
      end
      close(a, CauseEnd);
    join
    drain();

    // Abort with tones still in the pipeline, then long stalls
    $display("phase 4: abort drains issued tones first, long output stalls");
    pipe_delay  = 30;
    stall_every = 200;
    take(a);
    queue_symbols(a, 3, 70, 25);
    close(a, CauseOverrun);
    take(b);
    take(c);
    fork
      close(c, CausePreempted);
      begin
        queue_symbols(b, 2, 33, -1);
        close(b, CauseEnd);
      end
    join
    drain();

    // Records with no tones, all slots in use
    $display("phase 5: empty packets, every slot reserved");
    stall_every = 0;
    ready_prob  = 0.6;
    pipe_delay  = 5;
    for (int packet = 0; packet < NumPktSlots; packet++) take(a);
    for (int packet = NumPktSlots - 1; packet >= 0; packet--) begin
      close((a + 1 + packet) % NumPktSlots, (packet % 2 == 0) ? CauseHostAbort : CauseNoLts);
    end
    drain();

    // Newer packet's tones pushed before the older record is queued
    $display("phase 6: tones of a newer packet arrive before the older close");
    ready_prob = 0.7;
    pipe_delay = 8;
    take(a);
    take(b);
    queue_symbols(a, 2, 30, -1);
    queue_symbols(b, 1, 20, -1);
    while (requests_left[b] > 0 || pipe_tone.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    close(a, CauseEnd);
    close(b, CauseEnd);
    drain();

    // Aborts with tones still in the pipeline, for packets with an accepted length. Every symbol
    // issued gives an end record, a cut last symbol or no accepted length keeps the abort.
    $display("phase 7: aborts after the last symbol of an accepted length was issued");
    ready_prob = 0.6;
    pipe_delay = 25;
    take(a);
    queue_symbols(a, 3, 40, -1);
    close(a, CauseHostAbort, 1'b1, 3);
    take(b);
    queue_symbols(b, 3, 40, 39);
    close(b, CauseOverrun, 1'b1, 3);
    take(c);
    queue_symbols(c, 2, 40, -1);
    close(c, CauseHostAbort, 1'b0, 2);
    take(a);
    queue_symbols(a, 2, 40, -1);
    close(a, CauseEnd, 1'b1, 2);
    take(b);
    queue_symbols(b, 2, 40, -1);
    close(b, CauseInputStall, 1'b1, 3);
    drain();

    // Idle state
    if (credits != EgressToneDepth) error($sformatf("%0d credits at the end", credits));
    if (egr_seq_slot_free != '1) error("slot not free at the end");
    if (egr_x_busy || m_axis_tvalid) error("egress busy at the end");
    if (status_seen != records_seen) error("status record count differs from output records");

    $display("records %0d, tones %0d, status records %0d, records that waited for an older one %0d",
             records_seen, tones_seen, status_seen, records_waited);
    if (errors == 0 && records_seen > 0) begin
      $display("PASS egress");
      $finish;
    end else begin
      $display("FAIL egress: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
