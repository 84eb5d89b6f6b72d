// Receiver control sequencer

module mgo_seq
  import mgo_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    test_en,
    input  seq_cfg_t                                                cfg_seq,
    input  fft_cfg_t                                                cfg_seq_fft,
    input  logic                                                    cfg_seq_enable,
    input  logic                                                    cfg_seq_host_abort,
    input  logic                                                    cfg_seq_soft_req,
    output logic                                                    seq_cfg_soft_ready,
    output rx_state_e                                               seq_cfg_state,
    output logic                                                    seq_cfg_commit_ok,
    output logic                                                    seq_cfg_trigger,
    input  logic                                                    be_seq_idle,
    output logic                                                    seq_x_det_en,
    output logic                                                    seq_x_front_en,
    output logic                                                    seq_x_capture_en,
    output pkt_id_t                                                 seq_x_front_pkt,
    input  logic                                                    det_seq_trigger,
    output logic                                                    seq_det_take,
    output logic                                                    seq_det_clear,
    output logic                                                    seq_det_hdr_wait,
    input  logic                                                    det_seq_coarse_valid,
    input  freq_t                                                   det_seq_coarse_freq,
    output logic                                                    seq_ing_accept,
    output logic                                                    seq_ing_start,
    output logic                                                    seq_ing_restore,
    input  logic                                                    ing_seq_gain_busy,
    input  logic                                                    ing_seq_sample_valid,
    input  logic                                                    ing_seq_power_valid,
    input  logic          [      PowerWidth-1:0]                    ing_seq_power,
    output logic                                                    seq_derot_start,
    output logic                                                    seq_derot_coarse_load,
    output freq_t                                                   seq_derot_coarse_freq,
    output logic                                                    seq_ft_start,
    output logic                                                    seq_ft_stop,
    output logic                                                    seq_ft_candidate,
    input  logic                                                    ft_seq_candidate_confirm,
    input  logic                                                    ft_seq_candidate_fail,
    input  logic                                                    ft_seq_confirm,
    input  logic                                                    ft_seq_abort,
    input  cause_e                                                  ft_seq_abort_cause,
    input  logic                                                    ft_seq_coarse_valid,
    input  freq_t                                                   ft_seq_coarse_freq,
    input  logic                                                    ft_seq_window_valid,
    input  sample_index_t                                           ft_seq_window_start,
    input  logic                                                    ft_seq_fine_valid,
    input  freq_t                                                   ft_seq_fine_freq,
    input  logic          [      NoiseWidth-1:0]                    ft_seq_noise,
    output logic                                                    seq_fft_circ_start,
    output logic                                                    seq_fft_limit_valid,
    output logic          [   SymCountWidth-1:0]                    seq_fft_window_limit,
    output logic                                                    seq_fft_abort,
    output pkt_id_t                                                 seq_fft_abort_pkt,
    input  logic                                                    fft_seq_overrun,
    input  logic                                                    fft_seq_lts_done,
    input  logic                                                    fft_seq_window_done,
    input  logic          [   SymCountWidth-1:0]                    fft_seq_window_count,
    output logic          [     NumPktSlots-1:0][SymCountWidth-1:0] seq_eq_limit,
    output logic          [     NumPktSlots-1:0]                    seq_eq_limit_final,
    output logic                                                    seq_eq_abort,
    output pkt_id_t                                                 seq_eq_abort_pkt,
    input  logic                                                    eq_seq_symbol_done,
    input  pkt_id_t                                                 eq_seq_symbol_pkt,
    input  logic          [   SymCountWidth-1:0]                    eq_seq_symbol_number,
    output logic                                                    seq_egr_reserve,
    output pkt_id_t                                                 seq_egr_reserve_pkt,
    input  logic          [     NumPktSlots-1:0]                    egr_seq_slot_free,
    output logic                                                    seq_egr_close_valid,
    output close_t                                                  seq_egr_close,
    output logic          [SampleCountWidth-1:0]                    seq_egr_close_window,
    input  logic                                                    hdr_valid,
    input  logic                                                    hdr_ok,
    input  logic          [   SymCountWidth-1:0]                    hdr_length,
    input  pkt_id_t                                                 hdr_packet
);

  // Cycles the front end stays clocked after a restore request before the busy flag is trusted
  localparam int RestoreHold = 4;
  localparam int RestoreWidth = $clog2(RestoreHold + 1);

  // Front gate drain after a packet, longer than the derotator and fine-timing pipelines
  localparam int FrontDrainCycles = 63;
  localparam int FrontDrainWidth = $clog2(FrontDrainCycles + 1);

  // Samples after which a window that was in capture when its packet left the front must have ended
  localparam int DrainSamples = NMax + NMax / 4 + 2;
  localparam int DrainWidth = $clog2(DrainSamples + 1);

  // Smallest FFT size, the unit of FFT_CFG.SIZE
  localparam int MinFftPoints = 128;

  localparam int HdrTimerWidth = $bits(cfg_seq.header_timeout);
  localparam int StallWidth = $bits(cfg_seq.stall_timeout);

  // Preemption candidate
  typedef enum logic [1:0] {
    CandNone   = 2'd0,
    CandTaken  = 2'd1,
    CandCoarse = 2'd2,
    CandSearch = 2'd3
  } cand_e;

  // Sequencer state
  rx_state_e state_q;
  rx_state_e state_d;
  cand_e cand_q;
  cand_e cand_d;
  pkt_id_t front_pkt_q;
  pkt_id_t next_pkt_q;
  logic capture_q;
  logic start_q;
  logic start_listen_q;
  logic load_pending_q;
  logic trigger_coarse_q;
  freq_t coarse_q;
  logic drain_q;
  pkt_id_t drain_pkt_q;
  logic [DrainWidth-1:0] drain_count_q;
  logic [SymCountWidth-1:0] captured_q;
  logic hdr_done_q;
  logic [HdrTimerWidth-1:0] hdr_timer_q;
  logic [StallWidth-1:0] stall_q;
  logic restore_q;
  logic [RestoreWidth-1:0] restore_hold_q;
  logic restore_busy_q;

  // Packet that left the front to wait for its header result
  logic back_valid_q;
  pkt_id_t back_pkt_q;
  logic back_done_q;
  logic [HdrTimerWidth-1:0] back_timer_q;

  // Input samples since the receiver was enabled, and the first data window of the front packet
  logic [SampleCountWidth-1:0] sample_count_q;
  logic [SampleCountWidth-1:0] window_start_q;

  // Packet slots
  logic [NumPktSlots-1:0] alive_q;
  logic [NumPktSlots-1:0] pending_q;
  cause_e [NumPktSlots-1:0] cause_q;
  logic [NumPktSlots-1:0][SymCountWidth-1:0] limit_q;
  logic [NumPktSlots-1:0] final_q;
  logic [NumPktSlots-1:0] accepted_q;
  meas_t [NumPktSlots-1:0] meas_q;
  logic [NumPktSlots-1:0][SampleCountWidth-1:0] window_q;
  logic slot_clk;

  // Registered outputs
  logic det_take_q;
  logic det_clear_q;
  logic ing_start_q;
  logic ing_restore_q;
  logic derot_start_q;
  logic coarse_load_q;
  logic ft_start_q;
  logic ft_stop_q;
  logic ft_candidate_q;
  logic circ_start_q;
  logic limit_valid_q;
  logic [SymCountWidth-1:0] window_limit_q;
  logic close_valid_q;
  pkt_id_t close_pkt_q;
  cause_e close_cause_q;
  close_t close_record;
  logic abort_q;
  logic reserve_q;
  pkt_id_t reserve_pkt_q;

  // Decisions of this cycle
  logic front_active;
  logic front_live;
  logic host_abort;
  logic abort_all;
  logic trigger_ok;
  logic take_listen;
  logic take_track;
  logic take_cand;
  logic cand_confirm;
  logic cand_answer_ok;
  logic cand_fail;
  logic cand_linger;
  logic cand_keep;
  logic track_preempt;
  logic wait_overrun_take;
  logic end_take;
  logic front_done;
  logic hdr_accept;
  logic hdr_good;
  logic hdr_wait;
  logic wait_open;
  logic length_bad;
  logic [SymCountWidth-1:0] header_symbols;
  logic header_limit_reached;
  logic hdr_last_done;
  logic circ_start;
  logic hdr_expired;
  logic stall_expired;
  logic front_overrun;
  logic drain_start;
  logic drain_exit;
  logic window_last;
  logic window_decide;
  logic front_cause_valid;
  cause_e front_cause;
  logic back_hdr_accept;
  logic back_last_done;
  logic back_final;
  logic back_end;
  logic back_expired;
  logic back_overtaken;
  logic back_cause_valid;
  cause_e back_cause;
  logic promote;
  logic new_front;
  logic retire;
  logic leave_front;
  logic front_release;
  logic [FrontDrainWidth-1:0] front_drain_q;
  logic cand_start;
  logic det_coarse_accept;
  logic ft_coarse_accept;
  logic coarse_accept;
  freq_t coarse_pick;
  logic coarse_load_d;
  logic [SampleCountWidth-1:0] data_offset;
  logic [NumPktSlots-1:0] end_req;
  logic [NumPktSlots-1:0] close_req;
  cause_e [NumPktSlots-1:0] close_cause;
  logic serve_valid;
  pkt_id_t serve_pkt;
  logic meas_power_we;
  logic meas_fine_we;
  logic meas_window_we;
  logic slot_we;

  // Keep the front gate open after a packet until the derotator and fine-timing pipelines have shifted out
  // their last strobes, because a strobe frozen high behind a closed gate reads as a sample forever.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_drain_q <= '0;
    end else if (front_release || (front_drain_q != '0)) begin
      front_drain_q <= front_release ? FrontDrainWidth'(FrontDrainCycles) : front_drain_q - 1'b1;
    end
  end

  // Front packet
  assign front_active = (state_q == StAcquire) || (state_q == StTrain) || (state_q == StTrack);
  assign front_live = front_active && alive_q[front_pkt_q] && !pending_q[front_pkt_q];
  assign header_symbols = SymCountWidth'(cfg_seq.header_symbols);

  // Host requests abort every open packet
  assign host_abort = cfg_seq_host_abort || cfg_seq_soft_req || !cfg_seq_enable;
  assign abort_all = host_abort || (state_q == StSoftRst);

  // Trigger acceptance. The trigger level is stale in the cycle a detector take or clear is issued.
  assign trigger_ok = det_seq_trigger && egr_seq_slot_free[next_pkt_q] && !ing_seq_gain_busy &&
      !restore_q && !det_clear_q && !det_take_q;
  assign take_listen = (state_q == StListen) && (cand_q == CandNone) && !host_abort && trigger_ok;

  // Candidate answers. An answer in the cycle of seq_ft_candidate belongs to a dropped candidate.
  assign cand_answer_ok = (cand_q == CandSearch) && !ft_candidate_q;
  assign cand_confirm = ft_seq_candidate_confirm && cand_answer_ok;
  assign cand_fail = ft_seq_candidate_fail && cand_answer_ok;

  // A candidate of the header wait that outlived its packet's front end
  assign cand_linger = (state_q == StListen) && (cand_q != CandNone);

  // Header result of the front packet
  assign hdr_accept = hdr_valid && (state_q == StTrack) && front_live && !final_q[front_pkt_q] &&
      (hdr_packet == front_pkt_q);
  assign length_bad = (hdr_length < header_symbols) || (hdr_length > cfg_seq.max_length);
  assign hdr_good = hdr_accept && hdr_ok && !length_bad;

  // The header windows are captured and only the result is missing, so a trigger is taken as a candidate
  assign hdr_wait = (state_q == StTrack) && front_live && !final_q[front_pkt_q] &&
      (captured_q >= header_symbols);

  // A header wait that can hand the front to a newer packet: none waits behind it and no result is taken now
  assign wait_open = hdr_wait && !back_valid_q && !hdr_accept;

  // Timers
  assign hdr_expired = hdr_done_q && !final_q[front_pkt_q] && (cfg_seq.header_timeout != '0) &&
      (hdr_timer_q == cfg_seq.header_timeout);
  assign stall_expired = (cfg_seq.stall_timeout != '0) && (stall_q == cfg_seq.stall_timeout);

  // Overruns before the circular capture start belong to the capture of an older packet
  assign front_overrun = fft_seq_overrun && capture_q;

  // Capture end
  assign window_last = fft_seq_window_done && final_q[front_pkt_q] &&
      (fft_seq_window_count >= limit_q[front_pkt_q]);
  assign hdr_last_done = (state_q == StTrack) && front_live && eq_seq_symbol_done &&
      (eq_seq_symbol_pkt == front_pkt_q) && (eq_seq_symbol_number == header_symbols - 1'b1);
  assign header_limit_reached = (hdr_done_q || hdr_last_done) && (hdr_length == header_symbols);

  // Front packet has all its windows
  assign front_done = (state_q == StTrack) &&
      (window_last || (hdr_good && ((captured_q >= hdr_length) ||
                                    (fft_seq_window_done && (fft_seq_window_count >= hdr_length)))));

  // Wait candidate outcomes. A confirmation after a result above H preempts the packet unless its last
  // window comes in the same cycle, and any overrun in the wait takes the newer packet.
  assign track_preempt = cand_confirm && (state_q == StTrack) && !front_done &&
      (final_q[front_pkt_q] || (hdr_accept && !(hdr_good && (hdr_length == header_symbols))));
  assign wait_overrun_take = wait_open && !host_abort &&
      (cand_q != CandNone) && !cand_fail && front_overrun;

  // Front abort cause, lowest code first
  always_comb begin
    front_cause_valid = 1'b0;
    front_cause = CauseHostAbort;
    if (front_live) begin
      if (ft_seq_abort && ((state_q == StAcquire) || (state_q == StTrain))) begin
        front_cause_valid = 1'b1;
        front_cause = ft_seq_abort_cause;
      end else if (cand_confirm && !host_abort && ((state_q != StTrack) || track_preempt)) begin
        front_cause_valid = 1'b1;
        front_cause = CausePreempted;
      end else if (hdr_accept && !hdr_ok) begin
        front_cause_valid = 1'b1;
        front_cause = CauseHeaderError;
      end else if (hdr_expired || (front_overrun && !wait_overrun_take && (state_q == StTrack) &&
                                   hdr_done_q && !final_q[front_pkt_q])) begin
        front_cause_valid = 1'b1;
        front_cause = CauseHeaderTimeout;
      end else if (hdr_accept && length_bad) begin
        front_cause_valid = 1'b1;
        front_cause = CauseBadLength;
      end else if (front_overrun && !wait_overrun_take) begin
        front_cause_valid = 1'b1;
        front_cause = CauseOverrun;
      end else if (stall_expired) begin
        front_cause_valid = 1'b1;
        front_cause = CauseInputStall;
      end
    end
  end

  // Header result of the packet behind the front
  assign back_hdr_accept = hdr_valid && back_valid_q && (hdr_packet == back_pkt_q) &&
      alive_q[back_pkt_q] && !pending_q[back_pkt_q];
  assign back_last_done = back_valid_q && eq_seq_symbol_done && (eq_seq_symbol_pkt == back_pkt_q) &&
      (eq_seq_symbol_number == header_symbols - 1'b1);
  assign back_expired = back_valid_q && back_done_q && (cfg_seq.header_timeout != '0) &&
      (back_timer_q == cfg_seq.header_timeout);
  assign back_final = back_hdr_accept && hdr_ok && (hdr_length == header_symbols);

  // Buffer rule of the waiting packet. A newer packet that has captured its LTS2 needs the back end next,
  // and with the timer disabled a newer packet that fails in the front leaves nothing else to close it.
  assign back_overtaken = back_valid_q && alive_q[back_pkt_q] && !pending_q[back_pkt_q] &&
      !back_hdr_accept && !host_abort &&
      ((fft_seq_lts_done && (state_q == StTrain) && front_live) ||
       ((cfg_seq.header_timeout == '0) && front_cause_valid && !promote));
  assign back_end = back_final && (back_done_q || back_last_done);

  // A longer packet than its header symbols lost its data windows to the newer packet
  always_comb begin
    back_cause_valid = 1'b0;
    back_cause = CauseHostAbort;
    if (back_hdr_accept && hdr_ok && !length_bad && (hdr_length != header_symbols)) begin
      back_cause_valid = 1'b1;
      back_cause = CausePreempted;
    end else if (back_hdr_accept && !hdr_ok) begin
      back_cause_valid = 1'b1;
      back_cause = CauseHeaderError;
    end else if (back_expired || back_overtaken) begin
      back_cause_valid = 1'b1;
      back_cause = CauseHeaderTimeout;
    end else if (back_hdr_accept && length_bad) begin
      back_cause_valid = 1'b1;
      back_cause = CauseBadLength;
    end
  end

  // A candidate outlives a failed front packet, unless it fails in the same cycle
  assign promote = front_cause_valid && !host_abort && (cand_q != CandNone) && !cand_fail &&
      ((state_q == StAcquire) || (state_q == StTrain) || (state_q == StTrack));
  assign take_cand = ((((state_q == StAcquire) || (state_q == StTrain)) && front_live) ||
                      wait_open) &&
      (cand_q == CandNone) && !front_cause_valid && !host_abort && trigger_ok;
  assign take_track = wait_open && !front_cause_valid && !host_abort &&
      (cand_confirm || wait_overrun_take);

  // Last needed window captured
  assign retire = front_done && !host_abort && !front_cause_valid;

  // A wait candidate still pending when its packet retires keeps the front end running until it answers
  assign cand_keep = retire && (cand_q != CandNone) && !cand_fail && !cand_confirm;
  assign end_take = cand_confirm && !host_abort && (retire || cand_linger);
  assign new_front = take_listen || take_track || promote || end_take;

  // A window beyond the packet's needs may be in capture when it leaves the front. The FFT limit stops the
  // capture after that window, and the front gate stays open until it has ended. After an overrun the
  // capture is idle already.
  assign drain_start = ((take_track && !wait_overrun_take) ||
                        (retire && hdr_good && (captured_q >= hdr_length))) && !fft_seq_window_done;
  assign drain_exit = drain_q && (fft_seq_window_done || fft_seq_overrun || circ_start ||
                                  (serve_valid && (serve_pkt == drain_pkt_q)) || stall_expired ||
                                  (drain_count_q == DrainWidth'(DrainSamples)));

  // Next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StDisabled: begin
        if (cfg_seq_soft_req) begin
          state_d = StSoftRst;
        end else if (cfg_seq_enable) begin
          state_d = StListen;
        end
      end
      StListen: begin
        if (cfg_seq_soft_req) begin
          state_d = StSoftRst;
        end else if (host_abort) begin
          state_d = (|alive_q) ? StAbort : (cfg_seq_enable ? StListen : StDisabled);
        end else if (take_listen || end_take) begin
          state_d = StAcquire;
        end
      end
      StAcquire, StTrain, StTrack: begin
        if (cfg_seq_soft_req) begin
          state_d = StSoftRst;
        end else if (host_abort) begin
          state_d = StAbort;
        end else if (promote || take_track || end_take) begin
          state_d = StAcquire;
        end else if (front_cause_valid) begin
          state_d = StAbort;
        end else if (retire) begin
          state_d = StListen;
        end else if ((state_q == StAcquire) && ft_seq_window_valid) begin
          state_d = StTrain;
        end else if ((state_q == StTrain) && fft_seq_lts_done) begin
          state_d = StTrack;
        end
      end
      StAbort: begin
        if (cfg_seq_soft_req) begin
          state_d = StSoftRst;
        end else if (!(|pending_q) && !(|close_req)) begin
          state_d = cfg_seq_enable ? StListen : StDisabled;
        end
      end
      StSoftRst: state_d = StSoftRst;
      default:   state_d = StDisabled;
    endcase
  end

  assign leave_front = front_active && !((state_d == StAcquire) || (state_d == StTrain) ||
                                         (state_d == StTrack)) ;

  // End of the front end: restore, fine-timing stop and gate drain
  assign front_release = (leave_front && !cand_keep) ||
      (cand_linger && !end_take && (cand_fail || host_abort));

  // Candidate
  always_comb begin
    cand_d = cand_q;
    unique case (cand_q)
      CandNone: if (take_cand) cand_d = CandTaken;
      CandTaken: cand_d = CandCoarse;
      CandCoarse: if (det_seq_coarse_valid) cand_d = CandSearch;
      CandSearch: if (cand_fail || cand_confirm) cand_d = CandNone;
      default: cand_d = CandNone;
    endcase
    if (front_release || promote || take_track || end_take ||
        ((state_q == StTrain) && (state_d == StTrack))) begin
      cand_d = CandNone;
    end
  end

  // Coarse frequency. The detector's estimate of the take is loaded first, then every fine-timing refresh
  // in acquire replaces it. A refresh in the two start cycles still belongs to the previous packet.
  assign det_coarse_accept = det_seq_coarse_valid && trigger_coarse_q && (cand_q == CandNone);
  assign ft_coarse_accept = ft_seq_coarse_valid && !start_q && !ft_start_q;
  assign coarse_accept = (det_coarse_accept || ft_coarse_accept) && (state_q == StAcquire) &&
      front_live && !new_front;
  assign coarse_pick = ft_coarse_accept ? ft_seq_coarse_freq : det_seq_coarse_freq;
  assign coarse_load_d = (coarse_accept || load_pending_q) && (state_q == StAcquire) &&
      front_live && !new_front && !start_q && !derot_start_q;

  // Circular capture starts at the first confirmation
  assign circ_start = (state_q == StAcquire) && ft_seq_confirm && front_live && !capture_q &&
      !front_cause_valid && !host_abort && !new_front;

  // Window decision of the front packet
  assign window_decide = (state_q == StAcquire) && ft_seq_window_valid && front_live &&
      !front_cause_valid && !host_abort && !new_front;

  // Data window 0 starts 2N + CP samples after LTS1
  assign data_offset = (SampleCountWidth'(2 * MinFftPoints) << cfg_seq_fft.size) +
      SampleCountWidth'(cfg_seq_fft.cp_len);

  // Closing requests
  always_comb begin
    for (int slot = 0; slot < NumPktSlots; slot++) begin
      end_req[slot] = eq_seq_symbol_done && (eq_seq_symbol_pkt == pkt_id_t'(slot)) &&
          accepted_q[slot] && (eq_seq_symbol_number == limit_q[slot] - 1'b1);
      if (hdr_good && header_limit_reached && (front_pkt_q == pkt_id_t'(slot))) begin
        end_req[slot] = 1'b1;
      end
      if (back_end && (back_pkt_q == pkt_id_t'(slot))) begin
        end_req[slot] = 1'b1;
      end
      close_req[slot] = alive_q[slot] && !pending_q[slot] &&
          (end_req[slot] || abort_all || (front_cause_valid && (front_pkt_q == pkt_id_t'(slot))) ||
           (back_cause_valid && (back_pkt_q == pkt_id_t'(slot))));
      if (end_req[slot]) begin
        close_cause[slot] = CauseEnd;
      end else if (front_cause_valid && (front_pkt_q == pkt_id_t'(slot))) begin
        close_cause[slot] = front_cause;
      end else if (back_cause_valid && (back_pkt_q == pkt_id_t'(slot))) begin
        close_cause[slot] = back_cause;
      end else begin
        close_cause[slot] = CauseHostAbort;
      end
    end
  end

  // Serve the oldest pending close
  always_comb begin
    serve_valid = 1'b0;
    serve_pkt   = next_pkt_q;
    for (int age = NumPktSlots - 1; age >= 0; age--) begin
      if (pending_q[next_pkt_q+pkt_id_t'(age)]) begin
        serve_valid = 1'b1;
        serve_pkt   = next_pkt_q + pkt_id_t'(age);
      end
    end
  end

  // State and front packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StDisabled;
      cand_q <= CandNone;
      front_pkt_q <= '0;
      next_pkt_q <= '0;
      capture_q <= 1'b0;
      start_q <= 1'b0;
      start_listen_q <= 1'b0;
    end else begin
      state_q <= state_d;
      cand_q <= cand_d;
      start_q <= new_front;
      start_listen_q <= take_listen;
      if (new_front) begin
        front_pkt_q <= next_pkt_q;
        next_pkt_q  <= next_pkt_q + 1'b1;
      end
      if (new_front || leave_front) begin
        capture_q <= 1'b0;
      end else if (circ_start) begin
        capture_q <= 1'b1;
      end
    end
  end

  // Coarse value for the derotator and the record
  assign cand_start = (promote || take_track || end_take) && (cand_q == CandSearch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
      trigger_coarse_q <= 1'b0;
      coarse_q <= '0;
    end else begin
      if (new_front) begin
        load_pending_q <= cand_start;
      end else if (coarse_load_d || leave_front) begin
        load_pending_q <= 1'b0;
      end else if (coarse_accept) begin
        load_pending_q <= 1'b1;
      end

      // A promoted candidate already has its estimate, a new take waits for it
      if (new_front) begin
        trigger_coarse_q <= !cand_start;
      end else if (coarse_accept || leave_front) begin
        trigger_coarse_q <= 1'b0;
      end

      if (cand_start) begin
        coarse_q <= det_seq_coarse_freq;
      end else if (coarse_accept) begin
        coarse_q <= coarse_pick;
      end
    end
  end

  // Capture and header progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q <= '0;
      drain_q <= 1'b0;
      drain_pkt_q <= '0;
      drain_count_q <= '0;
      hdr_done_q <= 1'b0;
      hdr_timer_q <= '0;
    end else begin
      if (new_front || leave_front) begin
        captured_q <= '0;
      end else if ((state_q == StTrack) && fft_seq_window_done) begin
        captured_q <= fft_seq_window_count;
      end

      if (drain_start) begin
        drain_q <= 1'b1;
        drain_pkt_q <= front_pkt_q;
      end else if (drain_exit) begin
        drain_q <= 1'b0;
      end

      if (!drain_q || drain_start) begin
        drain_count_q <= '0;
      end else if (ing_seq_sample_valid && (drain_count_q != DrainWidth'(DrainSamples))) begin
        drain_count_q <= drain_count_q + 1'b1;
      end

      if (new_front) begin
        hdr_done_q <= 1'b0;
      end else if (hdr_last_done) begin
        hdr_done_q <= 1'b1;
      end

      if (!hdr_done_q || (state_q != StTrack)) begin
        hdr_timer_q <= '0;
      end else if (hdr_timer_q != cfg_seq.header_timeout) begin
        hdr_timer_q <= hdr_timer_q + 1'b1;
      end
    end
  end

  // Packet waiting behind the front for its header result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_q <= 1'b0;
      back_pkt_q   <= '0;
      back_done_q  <= 1'b0;
      back_timer_q <= '0;
    end else begin
      if (take_track) begin
        back_valid_q <= 1'b1;
        back_pkt_q   <= front_pkt_q;
      end else if (back_hdr_accept || back_expired || close_req[back_pkt_q]) begin
        back_valid_q <= 1'b0;
      end

      if (take_track) begin
        back_done_q <= hdr_done_q || hdr_last_done;
      end else if (back_last_done) begin
        back_done_q <= 1'b1;
      end

      // The timer carries on from the front packet's own
      if (take_track) begin
        back_timer_q <= (hdr_done_q && (hdr_timer_q != cfg_seq.header_timeout)) ?
            hdr_timer_q + 1'b1 : hdr_timer_q;
      end else if (back_valid_q && back_done_q && (back_timer_q != cfg_seq.header_timeout)) begin
        back_timer_q <= back_timer_q + 1'b1;
      end
    end
  end

  // Input stall watchdog, also for a window drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (!(front_active || drain_q) || ing_seq_sample_valid || new_front) begin
      stall_q <= '0;
    end else if (stall_q != cfg_seq.stall_timeout) begin
      stall_q <= stall_q + 1'b1;
    end
  end

  // Count input samples from enable, and note the first one of the packet's derotated stream. A sample
  // strobed in the start cycle is not passed on, so the stream begins with the next one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count_q <= '0;
    end else if (state_q == StDisabled) begin
      if (sample_count_q != '0) begin
        sample_count_q <= '0;
      end
    end else if (ing_seq_sample_valid) begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_start_q <= '0;
    end else if (ing_start_q) begin
      window_start_q <= sample_count_q + SampleCountWidth'(ing_seq_sample_valid);
    end else if (window_decide) begin
      window_start_q <= window_start_q + SampleCountWidth'(ft_seq_window_start) + data_offset;
    end
  end

  // Gain restore
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_q <= 1'b0;
      restore_hold_q <= '0;
      restore_busy_q <= 1'b0;
    end else begin
      if (front_release) begin
        restore_q <= 1'b1;
        restore_hold_q <= RestoreWidth'(RestoreHold);
        restore_busy_q <= 1'b0;
      end else if (restore_q) begin
        if (restore_hold_q != '0) begin
          restore_hold_q <= restore_hold_q - 1'b1;
        end
        if (ing_seq_gain_busy) begin
          restore_busy_q <= 1'b1;
        end
        if ((restore_hold_q == '0) && !ing_seq_gain_busy) begin
          restore_q <= 1'b0;
        end
      end
    end
  end

  // Packet slot bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q   <= '0;
      pending_q <= '0;
      cause_q   <= '{default: CauseEnd};
    end else begin
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (new_front && (next_pkt_q == pkt_id_t'(slot))) begin
          alive_q[slot] <= 1'b1;
        end else if (serve_valid && (serve_pkt == pkt_id_t'(slot))) begin
          alive_q[slot] <= 1'b0;
        end
        if (close_req[slot]) begin
          pending_q[slot] <= 1'b1;
          cause_q[slot]   <= close_cause[slot];
        end else if (serve_valid && (serve_pkt == pkt_id_t'(slot))) begin
          pending_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Limits and measurements sit behind their own gate
  assign meas_power_we = ing_seq_power_valid && (state_q == StAcquire) && front_live;
  assign meas_fine_we = ft_seq_fine_valid && front_live;
  assign meas_window_we = (state_q == StTrack) && front_live && fft_seq_window_done &&
      (captured_q == '0);
  assign slot_we = new_front || hdr_good || back_final || coarse_load_d || meas_power_we ||
      meas_fine_we || meas_window_we || take_track || circ_start;

  // Open the slot gate for writes
  mgo_clock_gate u_slot_gate (
      .clk    (clk),
      .en     (slot_we),
      .test_en(test_en),
      .gclk   (slot_clk)
  );

  always_ff @(posedge slot_clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q    <= '0;
      final_q    <= '0;
      accepted_q <= '0;
      meas_q     <= '0;
      window_q   <= '0;
    end else begin
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (new_front && (next_pkt_q == pkt_id_t'(slot))) begin
          limit_q[slot]    <= header_symbols;
          final_q[slot]    <= 1'b0;
          accepted_q[slot] <= 1'b0;
          meas_q[slot]     <= '0;
          window_q[slot]   <= '0;
        end else if (front_pkt_q == pkt_id_t'(slot)) begin
          if (hdr_good) begin
            limit_q[slot]    <= hdr_length;
            final_q[slot]    <= 1'b1;
            accepted_q[slot] <= 1'b1;
          end

          // Make the limit of a packet that starts to wait final, so that the equalizer drops its
          // windows from symbol H on and frees their buffers for the newer packet.
          if (take_track) begin
            final_q[slot] <= 1'b1;
          end
          if (coarse_load_d) begin
            meas_q[slot].coarse_freq <= coarse_accept ? coarse_pick : coarse_q;
          end
          if (meas_power_we) begin
            meas_q[slot].power <= ing_seq_power;
          end
          if (meas_fine_we) begin
            meas_q[slot].fine_freq <= ft_seq_fine_freq;
            meas_q[slot].noise <= ft_seq_noise;
          end
          if (meas_window_we) begin
            window_q[slot] <= window_start_q;
          end
        end else if (back_final && (back_pkt_q == pkt_id_t'(slot))) begin
          accepted_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Output pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_take_q <= 1'b0;
      det_clear_q <= 1'b0;
      ing_start_q <= 1'b0;
      ing_restore_q <= 1'b0;
      derot_start_q <= 1'b0;
      coarse_load_q <= 1'b0;
      ft_start_q <= 1'b0;
      ft_stop_q <= 1'b0;
      ft_candidate_q <= 1'b0;
      circ_start_q <= 1'b0;
      reserve_q <= 1'b0;
      reserve_pkt_q <= '0;
    end else begin
      det_take_q <= take_listen || take_cand;
      det_clear_q <= ((state_q == StDisabled) && (state_d == StListen)) ||
          (restore_q && restore_busy_q && (restore_hold_q == '0) && !ing_seq_gain_busy);
      ing_start_q <= start_q;
      derot_start_q <= start_q;
      ft_start_q <= start_q;
      ing_restore_q <= front_release;
      coarse_load_q <= coarse_load_d;
      ft_stop_q <= front_release;
      ft_candidate_q <= (cand_q == CandCoarse) && det_seq_coarse_valid && (cand_d == CandSearch);
      circ_start_q <= circ_start;
      reserve_q <= new_front;
      if (new_front) begin
        reserve_pkt_q <= next_pkt_q;
      end
    end
  end

  // FFT limit. It stays in force after its packet has left the front, until the next circular capture
  // start, so that a capture still running for that packet ends after its current window.
  always_ff @(posedge slot_clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_valid_q  <= 1'b0;
      window_limit_q <= '0;
    end else if (circ_start) begin
      limit_valid_q <= 1'b0;
    end else if (take_track) begin
      limit_valid_q  <= 1'b1;
      window_limit_q <= header_symbols;
    end else if (hdr_good) begin
      limit_valid_q  <= 1'b1;
      window_limit_q <= hdr_length;
    end
  end

  // Closing record and abort of the served packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
      close_pkt_q <= '0;
      close_cause_q <= CauseEnd;
      abort_q <= 1'b0;
    end else begin
      close_valid_q <= serve_valid;
      abort_q <= serve_valid && (cause_q[serve_pkt] != CauseEnd);
      if (serve_valid) begin
        close_pkt_q   <= serve_pkt;
        close_cause_q <= cause_q[serve_pkt];
      end
    end
  end

  // A closed slot is not written again before its id is reused, so the record reads it in place.
  assign close_record.pkt = close_pkt_q;
  assign close_record.cause = close_cause_q;
  assign close_record.accepted = accepted_q[close_pkt_q];
  assign close_record.length = limit_q[close_pkt_q];
  assign close_record.meas = meas_q[close_pkt_q];
  assign seq_egr_close_window = window_q[close_pkt_q];

  // Outputs
  assign seq_cfg_state = state_q;
  assign seq_cfg_trigger = det_take_q;
  assign seq_cfg_commit_ok = (((state_q == StListen) && !take_listen && !cand_linger) ||
                              (state_q == StDisabled)) &&
      be_seq_idle && !(|alive_q) && !restore_q && !ing_seq_gain_busy;
  assign seq_cfg_soft_ready = (state_q == StSoftRst) && !(|alive_q) && !restore_q &&
      !ing_seq_gain_busy && be_seq_idle;

  assign seq_x_det_en = cfg_seq_enable || (state_q != StDisabled);
  // The front gate opens from listen together with the start pulses, not a cycle before them, because the
  // ingress drops a strobe left in its pipeline only in the start cycle.
  assign seq_x_front_en = (front_active && !start_listen_q) || cand_linger || ing_start_q || derot_start_q ||
      ft_start_q || ft_stop_q || ing_restore_q || coarse_load_q || restore_q || ing_seq_gain_busy ||
      drain_q || (front_drain_q != '0);
  assign seq_x_capture_en = capture_q || circ_start_q || serve_valid;
  assign seq_x_front_pkt = front_pkt_q;

  assign seq_det_take = det_take_q;
  assign seq_det_clear = det_clear_q;
  assign seq_det_hdr_wait = hdr_wait;
  assign seq_ing_accept = cfg_seq_enable && (state_q != StDisabled) && (state_q != StSoftRst);
  assign seq_ing_start = ing_start_q;
  assign seq_ing_restore = ing_restore_q;
  assign seq_derot_start = derot_start_q;
  assign seq_derot_coarse_load = coarse_load_q;
  assign seq_derot_coarse_freq = coarse_q;
  assign seq_ft_start = ft_start_q;
  assign seq_ft_stop = ft_stop_q;
  assign seq_ft_candidate = ft_candidate_q;
  assign seq_fft_circ_start = circ_start_q;
  assign seq_fft_limit_valid = limit_valid_q;
  assign seq_fft_window_limit = window_limit_q;
  // Every close also drops what the FFT still holds of its packet, in the cycle the packet stops being open
  // and one cycle ahead of its record. After an end that is at most a window captured beyond the packet's
  // length, which nothing reads.
  assign seq_fft_abort = serve_valid;
  assign seq_fft_abort_pkt = serve_pkt;
  assign seq_eq_limit = limit_q;
  assign seq_eq_limit_final = final_q;
  assign seq_eq_abort = abort_q;
  assign seq_eq_abort_pkt = close_pkt_q;
  assign seq_egr_reserve = reserve_q;
  assign seq_egr_reserve_pkt = reserve_pkt_q;
  assign seq_egr_close_valid = close_valid_q;
  assign seq_egr_close = close_record;

endmodule
