// One OFDM receiver

module mgo_rx_core
  import mgo_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             test_en,
  input  logic                             psel,
  input  logic                             penable,
  input  logic                             pwrite,
  input  logic        [ RxWindowWidth-1:0] paddr,
  input  logic        [  ApbDataWidth-1:0] pwdata,
  input  logic        [ApbDataWidth/8-1:0] pstrb,
  input  logic        [               2:0] pprot,
  output logic        [  ApbDataWidth-1:0] prdata,
  output logic                             pready,
  output logic                             pslverr,
  input  logic                             s_axis_tvalid,
  output logic                             s_axis_tready,
  input  cplx16_t                          s_axis_tdata,
  output logic                             m_axis_tvalid,
  input  logic                             m_axis_tready,
  output logic        [  OutDataWidth-1:0] m_axis_tdata,
  output tuser_t                           m_axis_tuser,
  output logic                             m_axis_tlast,
  output logic                             gain_valid,
  input  logic                             gain_ready,
  output logic signed [ GainStepWidth-1:0] gain_step,
  input  logic                             hdr_valid,
  input  logic                             hdr_ok,
  input  logic        [ SymCountWidth-1:0] hdr_length,
  input  pkt_id_t                          hdr_packet,
  output logic                             irq
);

  // Configuration outputs
  rx_cfg_t cfg_x_active;
  tap_t [NumTaps-1:0] cfg_x_sp_taps;
  tap_t [NumTaps-1:0] cfg_x_lts_taps;
  bin_t [NumPilotsMax-1:0] cfg_x_pilots;
  tone_entry_t cfg_be_tone_rd_data;
  logic cfg_seq_enable;
  logic cfg_seq_host_abort;
  logic cfg_seq_soft_req;
  logic cfg_x_soft_reset;
  logic cfg_x_commit;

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
  cplx16_t ing_det_removed_dc;
  logic signed [StepSumWidth-1:0] ing_det_gain_sum;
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

  // Front-end outputs
  logic ing_det_sample_valid;
  cplx16_t ing_det_sample;
  logic ing_seq_gain_busy;
  logic det_ft_flags_valid;
  det_flags_t det_ft_flags;
  logic ing_derot_sample_valid;
  cplx17_t ing_derot_sample;
  logic ing_ft_saturated;
  logic ing_x_power_valid;
  logic [PowerWidth-1:0] ing_x_power;
  logic ing_cfg_saturated;
  logic det_seq_trigger;
  cplx16_t det_ing_dc;
  logic det_x_coarse_valid;
  freq_t det_x_coarse_freq;
  logic derot_x_sample_valid;
  dsample_t derot_x_sample;
  freq_t derot_x_freq;
  logic ft_seq_candidate_confirm;
  logic ft_seq_candidate_fail;
  logic ft_x_sp_peak;
  logic ft_seq_confirm;
  logic ft_seq_abort;
  cause_e ft_seq_abort_cause;
  logic ft_x_window_valid;
  sample_index_t ft_x_window_start;
  logic ft_fft_delay_req;
  bin_t ft_fft_delay_addr;
  logic ft_x_fine_valid;
  freq_t ft_x_fine_freq;
  logic [NoiseWidth-1:0] ft_x_noise;
  logic ft_x_half_scale;

  // Coarse frequency refresh from fine timing
  logic ft_x_coarse_valid;
  freq_t ft_x_coarse_freq;

  // FFT outputs
  logic fft_derot_window_valid;
  sample_index_t fft_derot_window_start;
  logic fft_seq_overrun;
  logic fft_seq_lts_done;
  logic fft_seq_window_done;
  logic [SymCountWidth-1:0] fft_seq_window_count;
  logic fft_ft_delay_valid;
  cplx16_t fft_ft_delay_data;
  logic fft_be_sym_valid;
  sym_desc_t fft_be_sym;
  cplx16_t fft_be_rd_data;
  logic fft_x_busy;

  // Back-end outputs
  logic ce_fft_sym_ready;
  logic ce_fft_rd_valid;
  bin_t ce_fft_rd_bin;
  logic ce_cfg_tone_rd_en;
  bin_t ce_cfg_tone_rd_bin;
  logic ce_store_wr_en;
  bin_t ce_store_addr;
  est_word_t ce_store_wdata;
  logic ce_eq_lts_valid;
  pkt_id_t ce_eq_lts_pkt;
  fft_exp_t ce_eq_lts_exp;
  logic ce_x_busy;
  logic pilot_eq_result_valid;
  logic pilot_eq_again;
  phase_t pilot_eq_theta0;
  phase_t pilot_eq_theta1;
  logic pilot_derot_track_valid;
  pkt_id_t pilot_derot_track_pkt;
  freq_t pilot_derot_track_freq;
  phase_t pilot_derot_track_phase;
  logic pilot_fft_adjust_valid;
  pkt_id_t pilot_fft_adjust_pkt;
  logic pilot_fft_adjust_late;
  logic pilot_x_busy;
  logic eq_fft_sym_ready;
  logic eq_fft_rd_valid;
  bin_t eq_fft_rd_bin;
  logic eq_cfg_tone_rd_en;
  bin_t eq_cfg_tone_rd_bin;
  logic eq_store_rd_en;
  bin_t eq_store_addr;
  est_word_t store_eq_rdata;
  logic eq_pilot_valid;
  cplx16_t eq_pilot_c;
  tone_index_t eq_pilot_tone;
  logic eq_pilot_last;
  logic eq_pilot_pass;
  logic [SymCountWidth-1:0] eq_pilot_symbol;
  pkt_id_t eq_pilot_pkt;
  logic eq_seq_symbol_done;
  pkt_id_t eq_seq_symbol_pkt;
  logic [SymCountWidth-1:0] eq_seq_symbol_number;
  logic eq_egr_valid;
  tone_t eq_egr_tone;
  logic [NumPktSlots-1:0] eq_egr_pending;
  logic eq_x_busy;
  logic egr_eq_credit;
  logic [NumPktSlots-1:0] egr_seq_slot_free;
  logic egr_cfg_record_valid;
  close_t egr_cfg_record;
  logic [SymCountWidth-1:0] egr_cfg_symbols;
  logic [ToneCountWidth-1:0] egr_cfg_tones;
  logic egr_x_busy;

  // Gated clocks
  logic det_clk;
  logic front_clk;
  logic fft_clk;
  logic ce_clk;
  logic pilot_clk;
  logic eq_clk;
  logic egr_clk;

  // Soft reset domain
  logic core_rst_n;
  logic be_seq_idle;
  logic be_owner_lts;

  // Hold the datapath and sequencer in reset during a soft reset
  mgo_reset_sync #(
    .Stages(2)
  ) u_core_reset (
    .clk        (clk),
    .rst_n_async(rst_n),
    .rst_req    (cfg_x_soft_reset),
    .test_en    (test_en),
    .rst_n_sync (core_rst_n)
  );

  // Configuration
  mgo_cfg u_cfg (
    .clk                 (clk),
    .rst_n               (rst_n),
    .test_en             (test_en),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .paddr               (paddr),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .pprot               (pprot),
    .prdata              (prdata),
    .pready              (pready),
    .pslverr             (pslverr),
    .cfg_x_active        (cfg_x_active),
    .cfg_x_sp_taps       (cfg_x_sp_taps),
    .cfg_x_lts_taps      (cfg_x_lts_taps),
    .cfg_x_pilots        (cfg_x_pilots),
    .be_cfg_tone_rd_en   (be_owner_lts ? ce_cfg_tone_rd_en : eq_cfg_tone_rd_en),
    .be_cfg_tone_rd_bin  (be_owner_lts ? ce_cfg_tone_rd_bin : eq_cfg_tone_rd_bin),
    .cfg_be_tone_rd_data (cfg_be_tone_rd_data),
    .cfg_seq_enable      (cfg_seq_enable),
    .cfg_seq_host_abort  (cfg_seq_host_abort),
    .cfg_seq_soft_req    (cfg_seq_soft_req),
    .seq_cfg_soft_ready  (seq_cfg_soft_ready),
    .cfg_x_soft_reset    (cfg_x_soft_reset),
    .seq_cfg_state       (seq_cfg_state),
    .seq_cfg_commit_ok   (seq_cfg_commit_ok),
    .cfg_x_commit        (cfg_x_commit),
    .seq_cfg_trigger     (seq_cfg_trigger),
    .ing_cfg_saturated   (ing_cfg_saturated),
    .egr_cfg_record_valid(egr_cfg_record_valid),
    .egr_cfg_record      (egr_cfg_record),
    .egr_cfg_symbols     (egr_cfg_symbols),
    .egr_cfg_tones       (egr_cfg_tones),
    .irq                 (irq)
  );

  // Sequencer
  mgo_seq u_seq (
    .clk                     (clk),
    .rst_n                   (core_rst_n),
    .test_en                 (test_en),
    .cfg_seq                 (cfg_x_active.seq),
    .cfg_seq_fft             (cfg_x_active.fft),
    .cfg_seq_enable          (cfg_seq_enable),
    .cfg_seq_host_abort      (cfg_seq_host_abort),
    .cfg_seq_soft_req        (cfg_seq_soft_req),
    .seq_cfg_soft_ready      (seq_cfg_soft_ready),
    .seq_cfg_state           (seq_cfg_state),
    .seq_cfg_commit_ok       (seq_cfg_commit_ok),
    .seq_cfg_trigger         (seq_cfg_trigger),
    .be_seq_idle             (be_seq_idle),
    .seq_x_det_en            (seq_x_det_en),
    .seq_x_front_en          (seq_x_front_en),
    .seq_x_capture_en        (seq_x_capture_en),
    .seq_x_front_pkt         (seq_x_front_pkt),
    .det_seq_trigger         (det_seq_trigger),
    .seq_det_take            (seq_det_take),
    .seq_det_clear           (seq_det_clear),
    .seq_det_hdr_wait        (seq_det_hdr_wait),
    .det_seq_coarse_valid    (det_x_coarse_valid),
    .det_seq_coarse_freq     (det_x_coarse_freq),
    .seq_ing_accept          (seq_ing_accept),
    .seq_ing_start           (seq_ing_start),
    .seq_ing_restore         (seq_ing_restore),
    .ing_seq_gain_busy       (ing_seq_gain_busy),
    .ing_seq_sample_valid    (ing_det_sample_valid),
    .ing_seq_power_valid     (ing_x_power_valid),
    .ing_seq_power           (ing_x_power),
    .seq_derot_start         (seq_derot_start),
    .seq_derot_coarse_load   (seq_derot_coarse_load),
    .seq_derot_coarse_freq   (seq_derot_coarse_freq),
    .seq_ft_start            (seq_ft_start),
    .seq_ft_stop             (seq_ft_stop),
    .seq_ft_candidate        (seq_ft_candidate),
    .ft_seq_candidate_confirm(ft_seq_candidate_confirm),
    .ft_seq_candidate_fail   (ft_seq_candidate_fail),
    .ft_seq_confirm          (ft_seq_confirm),
    .ft_seq_abort            (ft_seq_abort),
    .ft_seq_abort_cause      (ft_seq_abort_cause),
    .ft_seq_coarse_valid     (ft_x_coarse_valid),
    .ft_seq_coarse_freq      (ft_x_coarse_freq),
    .ft_seq_window_valid     (ft_x_window_valid),
    .ft_seq_window_start     (ft_x_window_start),
    .ft_seq_fine_valid       (ft_x_fine_valid),
    .ft_seq_fine_freq        (ft_x_fine_freq),
    .ft_seq_noise            (ft_x_noise),
    .seq_fft_circ_start      (seq_fft_circ_start),
    .seq_fft_limit_valid     (seq_fft_limit_valid),
    .seq_fft_window_limit    (seq_fft_window_limit),
    .seq_fft_abort           (seq_fft_abort),
    .seq_fft_abort_pkt       (seq_fft_abort_pkt),
    .fft_seq_overrun         (fft_seq_overrun),
    .fft_seq_lts_done        (fft_seq_lts_done),
    .fft_seq_window_done     (fft_seq_window_done),
    .fft_seq_window_count    (fft_seq_window_count),
    .seq_eq_limit            (seq_eq_limit),
    .seq_eq_limit_final      (seq_eq_limit_final),
    .seq_eq_abort            (seq_eq_abort),
    .seq_eq_abort_pkt        (seq_eq_abort_pkt),
    .eq_seq_symbol_done      (eq_seq_symbol_done),
    .eq_seq_symbol_pkt       (eq_seq_symbol_pkt),
    .eq_seq_symbol_number    (eq_seq_symbol_number),
    .seq_egr_reserve         (seq_egr_reserve),
    .seq_egr_reserve_pkt     (seq_egr_reserve_pkt),
    .egr_seq_slot_free       (egr_seq_slot_free),
    .seq_egr_close_valid     (seq_egr_close_valid),
    .seq_egr_close           (seq_egr_close),
    .seq_egr_close_window    (seq_egr_close_window),
    .hdr_valid               (hdr_valid),
    .hdr_ok                  (hdr_ok),
    .hdr_length              (hdr_length),
    .hdr_packet              (hdr_packet)
  );

  // Clock gates
  mgo_clock_gate u_det_gate (
    .clk    (clk),
    .en     (seq_x_det_en),
    .test_en(test_en),
    .gclk   (det_clk)
  );

  mgo_clock_gate u_front_gate (
    .clk    (clk),
    .en     (seq_x_front_en),
    .test_en(test_en),
    .gclk   (front_clk)
  );

  mgo_clock_gate u_fft_gate (
    .clk    (clk),
    .en     (seq_x_capture_en | fft_x_busy),
    .test_en(test_en),
    .gclk   (fft_clk)
  );

  mgo_clock_gate u_ce_gate (
    .clk    (clk),
    .en     (ce_x_busy | fft_be_sym_valid | ft_x_fine_valid),
    .test_en(test_en),
    .gclk   (ce_clk)
  );

  mgo_clock_gate u_pilot_gate (
    .clk    (clk),
    .en     (pilot_x_busy | eq_pilot_valid),
    .test_en(test_en),
    .gclk   (pilot_clk)
  );

  mgo_clock_gate u_eq_gate (
    .clk(clk),
    .en(eq_x_busy | fft_be_sym_valid | ce_eq_lts_valid | seq_eq_abort | pilot_eq_result_valid
        | egr_eq_credit),
    .test_en(test_en),
    .gclk(eq_clk)
  );

  mgo_clock_gate u_egr_gate (
    .clk(clk),
    .en(egr_x_busy | eq_egr_valid | seq_egr_reserve | seq_egr_close_valid | (|eq_egr_pending)),
    .test_en(test_en),
    .gclk(egr_clk)
  );

  // Ingress
  mgo_ingress u_ingress (
    .clk                   (clk),
    .gclk                  (front_clk),
    .rst_n                 (core_rst_n),
    .blk_rst_n             (rst_n),
    .test_en               (test_en),
    .cfg_ing_agc           (cfg_x_active.agc),
    .seq_ing_accept        (seq_ing_accept),
    .s_axis_tvalid         (s_axis_tvalid),
    .s_axis_tready         (s_axis_tready),
    .s_axis_tdata          (s_axis_tdata),
    .ing_det_sample_valid  (ing_det_sample_valid),
    .ing_det_sample        (ing_det_sample),
    .det_ing_dc            (det_ing_dc),
    .ing_det_removed_dc    (ing_det_removed_dc),
    .ing_det_gain_sum      (ing_det_gain_sum),
    .seq_ing_start         (seq_ing_start),
    .seq_ing_restore       (seq_ing_restore),
    .ing_seq_gain_busy     (ing_seq_gain_busy),
    .ing_derot_sample_valid(ing_derot_sample_valid),
    .ing_derot_sample      (ing_derot_sample),
    .ing_ft_saturated      (ing_ft_saturated),
    .ing_x_power_valid     (ing_x_power_valid),
    .ing_x_power           (ing_x_power),
    .ing_cfg_saturated     (ing_cfg_saturated),
    .gain_valid            (gain_valid),
    .gain_ready            (gain_ready),
    .gain_step             (gain_step)
  );

  // Detector
  mgo_detect u_detect (
    .clk                 (det_clk),
    .rst_n               (core_rst_n),
    .test_en             (test_en),
    .cfg_det             (cfg_x_active.det),
    .ing_det_sample_valid(ing_det_sample_valid),
    .ing_det_sample      (ing_det_sample),
    .seq_det_clear       (seq_det_clear | cfg_x_commit),
    .seq_det_take        (seq_det_take),
    .seq_x_front_en      (seq_x_front_en),
    .seq_det_hdr_wait    (seq_det_hdr_wait),
    .ing_det_gain_sum    (ing_det_gain_sum),
    .ing_det_removed_dc  (ing_det_removed_dc),
    .ing_det_gain_busy   (ing_seq_gain_busy),
    .det_seq_trigger     (det_seq_trigger),
    .det_ing_dc          (det_ing_dc),
    .det_x_coarse_valid  (det_x_coarse_valid),
    .det_x_coarse_freq   (det_x_coarse_freq),
    .det_ft_flags_valid  (det_ft_flags_valid),
    .det_ft_flags        (det_ft_flags)
  );

  // Fine timing refreshes the coarse frequency itself, so its short-preamble peak has no reader here.
  logic unused_ft_x_sp_peak;
  assign unused_ft_x_sp_peak = ft_x_sp_peak;

  // Derotator
  mgo_derot u_derot (
    .clk                    (front_clk),
    .rst_n                  (core_rst_n),
    .ing_derot_sample_valid (ing_derot_sample_valid),
    .ing_derot_sample       (ing_derot_sample),
    .seq_derot_start        (seq_derot_start),
    .seq_derot_pkt          (seq_x_front_pkt),
    .seq_derot_coarse_load  (seq_derot_coarse_load),
    .seq_derot_coarse_freq  (seq_derot_coarse_freq),
    .ft_derot_fine_valid    (ft_x_fine_valid),
    .ft_derot_fine_freq     (ft_x_fine_freq),
    .pilot_derot_track_valid(pilot_derot_track_valid),
    .pilot_derot_track_pkt  (pilot_derot_track_pkt),
    .pilot_derot_track_freq (pilot_derot_track_freq),
    .pilot_derot_track_phase(pilot_derot_track_phase),
    .fft_derot_window_valid (fft_derot_window_valid),
    .fft_derot_window_start (fft_derot_window_start),
    .ft_derot_half_scale    (ft_x_half_scale),
    .derot_x_sample_valid   (derot_x_sample_valid),
    .derot_x_sample         (derot_x_sample),
    .derot_x_freq           (derot_x_freq)
  );

  // Fine timing
  mgo_finetime u_finetime (
    .clk                     (front_clk),
    .rst_n                   (core_rst_n),
    .cfg_ft                  (cfg_x_active.ft),
    .cfg_ft_size             (cfg_x_active.fft.size),
    .cfg_ft_lag              (cfg_x_active.det.lag),
    .cfg_ft_det_window       (cfg_x_active.det.window),
    .cfg_ft_agc_settle       (cfg_x_active.agc.settle),
    .cfg_ft_sp_taps          (cfg_x_sp_taps),
    .cfg_ft_lts_taps         (cfg_x_lts_taps),
    .ing_ft_sample_valid     (ing_derot_sample_valid),
    .ing_ft_sample           (ing_derot_sample),
    .ing_ft_saturated        (ing_ft_saturated),
    .ing_ft_gain_busy        (ing_seq_gain_busy),
    .det_ft_flags_valid      (det_ft_flags_valid),
    .det_ft_flags            (det_ft_flags),
    .derot_ft_sample_valid   (derot_x_sample_valid),
    .derot_ft_sample         (derot_x_sample),
    .derot_ft_freq           (derot_x_freq),
    .seq_ft_start            (seq_ft_start),
    .seq_ft_stop             (seq_ft_stop),
    .seq_ft_candidate        (seq_ft_candidate),
    .det_ft_coarse_freq      (det_x_coarse_freq),
    .ft_seq_candidate_confirm(ft_seq_candidate_confirm),
    .ft_seq_candidate_fail   (ft_seq_candidate_fail),
    .ft_x_sp_peak            (ft_x_sp_peak),
    .ft_seq_confirm          (ft_seq_confirm),
    .ft_seq_abort            (ft_seq_abort),
    .ft_seq_abort_cause      (ft_seq_abort_cause),
    .ft_x_coarse_valid       (ft_x_coarse_valid),
    .ft_x_coarse_freq        (ft_x_coarse_freq),
    .ft_x_window_valid       (ft_x_window_valid),
    .ft_x_window_start       (ft_x_window_start),
    .ft_fft_delay_req        (ft_fft_delay_req),
    .ft_fft_delay_addr       (ft_fft_delay_addr),
    .fft_ft_delay_valid      (fft_ft_delay_valid),
    .fft_ft_delay_data       (fft_ft_delay_data),
    .ft_x_fine_valid         (ft_x_fine_valid),
    .ft_x_fine_freq          (ft_x_fine_freq),
    .ft_x_noise              (ft_x_noise),
    .ft_x_half_scale         (ft_x_half_scale)
  );

  // FFT
  mgo_fft u_fft (
    .clk                   (fft_clk),
    .rst_n                 (core_rst_n),
    .cfg_fft               (cfg_x_active.fft),
    .derot_fft_sample_valid(derot_x_sample_valid),
    .derot_fft_sample      (derot_x_sample),
    .seq_fft_circ_start    (seq_fft_circ_start),
    .seq_fft_pkt           (seq_x_front_pkt),
    .ft_fft_window_valid   (ft_x_window_valid),
    .ft_fft_window_start   (ft_x_window_start),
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
    .be_fft_sym_ready      (be_owner_lts ? ce_fft_sym_ready : eq_fft_sym_ready),
    .fft_be_sym            (fft_be_sym),
    .be_fft_rd_valid       (be_owner_lts ? ce_fft_rd_valid : eq_fft_rd_valid),
    .be_fft_rd_buffer      (fft_be_sym.buffer),
    .be_fft_rd_bin         (be_owner_lts ? ce_fft_rd_bin : eq_fft_rd_bin),
    .fft_be_rd_data        (fft_be_rd_data),
    .fft_x_busy            (fft_x_busy)
  );

  // Route the head symbol to its owner
  assign be_owner_lts = (fft_be_sym.kind == SymLts);

  // Channel estimator
  mgo_chanest u_chanest (
    .clk                (ce_clk),
    .rst_n              (core_rst_n),
    .cfg_ce             (cfg_x_active.ce),
    .cfg_ce_size        (cfg_x_active.fft.size),
    .fft_ce_sym_valid   (fft_be_sym_valid & be_owner_lts),
    .ce_fft_sym_ready   (ce_fft_sym_ready),
    .fft_ce_sym         (fft_be_sym),
    .ce_fft_rd_valid    (ce_fft_rd_valid),
    .ce_fft_rd_bin      (ce_fft_rd_bin),
    .fft_ce_rd_data     (fft_be_rd_data),
    .ce_cfg_tone_rd_en  (ce_cfg_tone_rd_en),
    .ce_cfg_tone_rd_bin (ce_cfg_tone_rd_bin),
    .cfg_ce_tone_rd_data(cfg_be_tone_rd_data),
    .ft_ce_noise_valid  (ft_x_fine_valid),
    .ft_ce_noise        (ft_x_noise),
    .ft_ce_half_scale   (ft_x_half_scale),
    .seq_ce_pkt         (seq_x_front_pkt),
    .ce_store_wr_en     (ce_store_wr_en),
    .ce_store_addr      (ce_store_addr),
    .ce_store_wdata     (ce_store_wdata),
    .ce_eq_lts_valid    (ce_eq_lts_valid),
    .ce_eq_lts_pkt      (ce_eq_lts_pkt),
    .ce_eq_lts_exp      (ce_eq_lts_exp),
    .ce_x_busy          (ce_x_busy)
  );

  // Estimate store
  mgo_sram_sp #(
    .Depth(NMax),
    .Width($bits(est_word_t))
  ) u_store (
    .clk  (clk),
    .ce   (ce_store_wr_en | eq_store_rd_en),
    .we   (ce_store_wr_en),
    .addr (ce_store_wr_en ? ce_store_addr : eq_store_addr),
    .wmask({$bits(est_word_t) {1'b1}}),
    .wdata(ce_store_wdata),
    .rdata(store_eq_rdata)
  );

  // Pilot tracking
  mgo_pilot u_pilot (
    .clk                    (pilot_clk),
    .rst_n                  (core_rst_n),
    .cfg_pilot              (cfg_x_active.pilot),
    .cfg_pilot_size         (cfg_x_active.fft.size),
    .eq_pilot_valid         (eq_pilot_valid),
    .eq_pilot_c             (eq_pilot_c),
    .eq_pilot_tone          (eq_pilot_tone),
    .eq_pilot_last          (eq_pilot_last),
    .eq_pilot_pass          (eq_pilot_pass),
    .eq_pilot_symbol        (eq_pilot_symbol),
    .eq_pilot_pkt           (eq_pilot_pkt),
    .pilot_eq_result_valid  (pilot_eq_result_valid),
    .pilot_eq_again         (pilot_eq_again),
    .pilot_eq_theta0        (pilot_eq_theta0),
    .pilot_eq_theta1        (pilot_eq_theta1),
    .pilot_derot_track_valid(pilot_derot_track_valid),
    .pilot_derot_track_pkt  (pilot_derot_track_pkt),
    .pilot_derot_track_freq (pilot_derot_track_freq),
    .pilot_derot_track_phase(pilot_derot_track_phase),
    .pilot_fft_adjust_valid (pilot_fft_adjust_valid),
    .pilot_fft_adjust_pkt   (pilot_fft_adjust_pkt),
    .pilot_fft_adjust_late  (pilot_fft_adjust_late),
    .pilot_x_busy           (pilot_x_busy)
  );

  // Equalizer
  mgo_eq u_eq (
    .clk                  (eq_clk),
    .rst_n                (core_rst_n),
    .blk_rst_n            (rst_n),
    .cfg_eq_size          (cfg_x_active.fft.size),
    .cfg_eq_num_pilots    (cfg_x_active.pilot.num_pilots),
    .cfg_eq_pilots        (cfg_x_pilots),
    .cfg_eq_header_symbols(cfg_x_active.seq.header_symbols),
    .fft_eq_sym_valid     (fft_be_sym_valid & ~be_owner_lts),
    .eq_fft_sym_ready     (eq_fft_sym_ready),
    .fft_eq_sym           (fft_be_sym),
    .eq_fft_rd_valid      (eq_fft_rd_valid),
    .eq_fft_rd_bin        (eq_fft_rd_bin),
    .fft_eq_rd_data       (fft_be_rd_data),
    .eq_cfg_tone_rd_en    (eq_cfg_tone_rd_en),
    .eq_cfg_tone_rd_bin   (eq_cfg_tone_rd_bin),
    .cfg_eq_tone_rd_data  (cfg_be_tone_rd_data),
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

  // Egress keeps its contents through a soft reset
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

  // Back end idle for commits and table access
  assign be_seq_idle = ~(fft_x_busy | ce_x_busy | pilot_x_busy | eq_x_busy);

endmodule
