// Configuration testbench wrapper

module tb_cfg
  import mgo_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               psel,
    input  logic                                               penable,
    input  logic                                               pwrite,
    input  logic [        RxWindowWidth-1:0]                   paddr,
    input  logic [         ApbDataWidth-1:0]                   pwdata,
    input  logic [       ApbDataWidth/8-1:0]                   pstrb,
    input  logic [                      2:0]                   pprot,
    output logic [         ApbDataWidth-1:0]                   prdata,
    output logic                                               pready,
    output logic                                               pslverr,
    input  logic                                               be_cfg_tone_rd_en,
    input  logic [             BinWidth-1:0]                   be_cfg_tone_rd_bin,
    output logic [       ToneEntryWidth-1:0]                   tone_rd_data,
    input  logic [                      2:0]                   seq_state,
    input  logic                                               seq_cfg_commit_ok,
    input  logic                                               seq_cfg_soft_ready,
    input  logic                                               seq_cfg_trigger,
    input  logic                                               ing_cfg_saturated,
    input  logic                                               egr_cfg_record_valid,
    input  logic [           PktIdWidth-1:0]                   record_pkt,
    input  logic [                      3:0]                   record_cause,
    input  logic [            FreqWidth-1:0]                   record_coarse,
    input  logic [            FreqWidth-1:0]                   record_fine,
    input  logic [           PowerWidth-1:0]                   record_power,
    input  logic [           NoiseWidth-1:0]                   record_noise,
    input  logic [        SymCountWidth-1:0]                   egr_cfg_symbols,
    input  logic [       ToneCountWidth-1:0]                   egr_cfg_tones,
    output logic [                   16-1:0][ApbDataWidth-1:0] active_word,
    output logic [ NumTaps*$bits(tap_t)-1:0]                   sp_taps,
    output logic [ NumTaps*$bits(tap_t)-1:0]                   lts_taps,
    output logic [NumPilotsMax*BinWidth-1:0]                   pilots,
    output logic                                               cfg_seq_enable,
    output logic                                               cfg_seq_host_abort,
    output logic                                               cfg_seq_soft_req,
    output logic                                               cfg_x_soft_reset,
    output logic                                               cfg_x_commit,
    output logic                                               irq,
    output logic [                     31:0]                   reg_gate_edges
);

  rx_cfg_t active;
  tap_t [NumTaps-1:0] sp_taps_array;
  tap_t [NumTaps-1:0] lts_taps_array;
  bin_t [NumPilotsMax-1:0] pilots_array;
  tone_entry_t tone_entry;
  close_t record;

  assign record.pkt = record_pkt;
  assign record.cause = cause_e'(record_cause);
  assign record.meas.coarse_freq = record_coarse;
  assign record.meas.fine_freq = record_fine;
  assign record.meas.power = record_power;
  assign record.meas.noise = record_noise;

  mgo_cfg u_cfg (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (1'b0),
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
      .cfg_x_active        (active),
      .cfg_x_sp_taps       (sp_taps_array),
      .cfg_x_lts_taps      (lts_taps_array),
      .cfg_x_pilots        (pilots_array),
      .be_cfg_tone_rd_en   (be_cfg_tone_rd_en),
      .be_cfg_tone_rd_bin  (be_cfg_tone_rd_bin),
      .cfg_be_tone_rd_data (tone_entry),
      .cfg_seq_enable      (cfg_seq_enable),
      .cfg_seq_host_abort  (cfg_seq_host_abort),
      .cfg_seq_soft_req    (cfg_seq_soft_req),
      .seq_cfg_soft_ready  (seq_cfg_soft_ready),
      .cfg_x_soft_reset    (cfg_x_soft_reset),
      .seq_cfg_state       (rx_state_e'(seq_state)),
      .seq_cfg_commit_ok   (seq_cfg_commit_ok),
      .cfg_x_commit        (cfg_x_commit),
      .seq_cfg_trigger     (seq_cfg_trigger),
      .ing_cfg_saturated   (ing_cfg_saturated),
      .egr_cfg_record_valid(egr_cfg_record_valid),
      .egr_cfg_record      (record),
      .egr_cfg_symbols     (egr_cfg_symbols),
      .egr_cfg_tones       (egr_cfg_tones),
      .irq                 (irq)
  );

  // Count edges of the register gate
  initial reg_gate_edges = 0;
  always @(posedge u_cfg.reg_clk) reg_gate_edges <= reg_gate_edges + 1;

  assign tone_rd_data = tone_entry;
  assign sp_taps = sp_taps_array;
  assign lts_taps = lts_taps_array;
  assign pilots = pilots_array;

  // Pack the active fields back into the documented register layout
  always_comb begin
    active_word = '0;
    active_word[0][1:0] = active.fft.size;
    active_word[0][24:16] = active.fft.cp_len;
    active_word[1][7:0] = active.det.lag;
    active_word[1][15:8] = active.det.window;
    active_word[1][23:16] = active.det.hold_count;
    active_word[1][27:24] = active.det.dc_shift;
    active_word[1][31:28] = active.det.quant_shift;
    active_word[2][15:0] = active.det.threshold;
    active_word[2][31:16] = active.det.rearm_threshold;
    active_word[3][0] = active.agc.enable;
    active_word[3][7:4] = active.agc.window_log2;
    active_word[3][15:8] = active.agc.target_level;
    active_word[3][23:16] = active.agc.hysteresis;
    active_word[3][27:24] = active.agc.step_limit;
    active_word[3][1] = active.agc.dc_gain;
    active_word[4][11:0] = active.agc.settle;
    active_word[4][27:16] = active.agc.span;
    active_word[5][6:0] = active.ft.sp_taps;
    active_word[5][14:8] = active.ft.lts_taps;
    active_word[5][20:16] = active.ft.confirm_periods;
    active_word[5][31:24] = active.ft.edge_fraction;
    active_word[6][15:0] = active.ft.sp_threshold;
    active_word[6][31:16] = active.ft.lts_threshold;
    active_word[7][5:0] = active.ft.history_depth;
    active_word[7][13:8] = active.ft.timing_advance;
    active_word[7][31:16] = active.ft.search_timeout;
    active_word[8][1:0] = active.ce.smooth_taps;
    active_word[8][15:8] = active.ce.w3_center;
    active_word[8][23:16] = active.ce.w3_side;
    active_word[9][7:0] = active.pilot.num_pilots;
    active_word[10][3:0] = active.seq.header_symbols;
    active_word[10][31:16] = active.seq.max_length;
    active_word[11][23:0] = active.seq.header_timeout;
    active_word[12][15:0] = active.seq.stall_timeout;
    active_word[13][7:0] = active.ce.w5_center;
    active_word[13][15:8] = active.ce.w5_inner;
    active_word[13][23:16] = active.ce.w5_outer;
    active_word[14][7:0] = active.pilot.carrier_kp;
    active_word[14][15:8] = active.pilot.carrier_ki;
    active_word[14][23:16] = active.pilot.timing_kp;
    active_word[14][31:24] = active.pilot.timing_ki;
    active_word[15][2:0] = active.ft.lts_span;
    active_word[15][5:4] = active.ft.sp_span;
    active_word[15][8] = active.ft.track;
  end

endmodule
