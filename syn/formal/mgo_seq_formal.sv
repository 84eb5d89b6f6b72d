// Sequencer formal top

module mgo_seq_formal
  import mgo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input seq_cfg_t cfg_seq_free,
    input fft_cfg_t cfg_fft_free,
    input logic cfg_seq_enable,
    input logic cfg_seq_host_abort,
    input logic cfg_seq_soft_req,
    input logic be_seq_idle,
    input logic det_seq_trigger,
    input logic det_seq_coarse_valid,
    input freq_t det_seq_coarse_freq,
    input logic ing_seq_gain_busy,
    input logic ing_seq_sample_valid,
    input logic ing_seq_power_valid,
    input logic [PowerWidth-1:0] ing_seq_power,
    input logic ft_seq_candidate_confirm,
    input logic ft_seq_candidate_fail,
    input logic ft_seq_confirm,
    input logic ft_seq_abort,
    input cause_e ft_seq_abort_cause,
    input logic ft_seq_coarse_valid,
    input freq_t ft_seq_coarse_freq,
    input logic ft_seq_window_valid,
    input sample_index_t ft_seq_window_start,
    input logic ft_seq_fine_valid,
    input freq_t ft_seq_fine_freq,
    input logic [NoiseWidth-1:0] ft_seq_noise,
    input logic fft_seq_overrun,
    input logic fft_seq_lts_done,
    input logic fft_seq_window_done,
    input logic [SymCountWidth-1:0] fft_seq_window_count,
    input logic eq_seq_symbol_done,
    input pkt_id_t eq_seq_symbol_pkt,
    input logic [SymCountWidth-1:0] eq_seq_symbol_number,
    input logic [NumPktSlots-1:0] egr_seq_slot_free,
    input logic hdr_valid,
    input logic hdr_ok,
    input logic [SymCountWidth-1:0] hdr_length,
    input pkt_id_t hdr_packet
);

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
  seq_cfg_t cfg_seq;
  seq_cfg_t cfg_first_q;
  fft_cfg_t cfg_fft;
  fft_cfg_t cfg_fft_first_q;
  logic [NumPktSlots-1:0] slot_busy_q;
  logic started_q = 1'b0;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q == rst_n);
  end

  // Hold the configuration, which changes only at a commit with no packet open
  always_ff @(posedge clk) begin
    if (!started_q) begin
      cfg_first_q <= cfg_seq_free;
      cfg_fft_first_q <= cfg_fft_free;
    end
  end

  assign cfg_seq = started_q ? cfg_first_q : cfg_seq_free;
  assign cfg_fft = started_q ? cfg_fft_first_q : cfg_fft_free;

  // Egress keeps a slot busy from its reserve until at least its close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (seq_egr_reserve && seq_egr_reserve_pkt == pkt_id_t'(slot)) begin
          slot_busy_q[slot] <= 1'b1;
        end else if (seq_egr_close_valid && seq_egr_close.pkt == pkt_id_t'(slot)) begin
          slot_busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((egr_seq_slot_free & slot_busy_q) == '0);
    end
  end

  mgo_seq u_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .test_en                 (1'b0),
      .cfg_seq                 (cfg_seq),
      .cfg_seq_fft             (cfg_fft),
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
      .det_seq_coarse_valid    (det_seq_coarse_valid),
      .det_seq_coarse_freq     (det_seq_coarse_freq),
      .seq_ing_accept          (seq_ing_accept),
      .seq_ing_start           (seq_ing_start),
      .seq_ing_restore         (seq_ing_restore),
      .ing_seq_gain_busy       (ing_seq_gain_busy),
      .ing_seq_sample_valid    (ing_seq_sample_valid),
      .ing_seq_power_valid     (ing_seq_power_valid),
      .ing_seq_power           (ing_seq_power),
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
      .ft_seq_coarse_valid     (ft_seq_coarse_valid),
      .ft_seq_coarse_freq      (ft_seq_coarse_freq),
      .ft_seq_window_valid     (ft_seq_window_valid),
      .ft_seq_window_start     (ft_seq_window_start),
      .ft_seq_fine_valid       (ft_seq_fine_valid),
      .ft_seq_fine_freq        (ft_seq_fine_freq),
      .ft_seq_noise            (ft_seq_noise),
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

endmodule
