// Configuration registers, tables and interrupts

module mgo_cfg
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
    output rx_cfg_t                          cfg_x_active,
    output tap_t        [       NumTaps-1:0] cfg_x_sp_taps,
    output tap_t        [       NumTaps-1:0] cfg_x_lts_taps,
    output bin_t        [  NumPilotsMax-1:0] cfg_x_pilots,
    input  logic                             be_cfg_tone_rd_en,
    input  bin_t                             be_cfg_tone_rd_bin,
    output tone_entry_t                      cfg_be_tone_rd_data,
    output logic                             cfg_seq_enable,
    output logic                             cfg_seq_host_abort,
    output logic                             cfg_seq_soft_req,
    input  logic                             seq_cfg_soft_ready,
    output logic                             cfg_x_soft_reset,
    input  rx_state_e                        seq_cfg_state,
    input  logic                             seq_cfg_commit_ok,
    output logic                             cfg_x_commit,
    input  logic                             seq_cfg_trigger,
    input  logic                             ing_cfg_saturated,
    input  logic                             egr_cfg_record_valid,
    input  close_t                           egr_cfg_record,
    input  logic        [ SymCountWidth-1:0] egr_cfg_symbols,
    input  logic        [ToneCountWidth-1:0] egr_cfg_tones,
    output logic                             irq
);

  // Shadowed configuration words, FFT_CFG to FT_SPAN
  localparam int NumCfgWords = 16;
  localparam int CfgIndexWidth = $clog2(NumCfgWords);
  localparam logic [NumCfgWords-1:0][ApbDataWidth-1:0] CfgMask = {
    32'h0000_0137,  // FT_SPAN
    32'hFFFF_FFFF,  // PILOT_LOOP
    32'h00FF_FFFF,  // CE_WEIGHTS
    32'h0000_FFFF,  // STALL_TIMEOUT
    32'h00FF_FFFF,  // HDR_TIMEOUT
    32'hFFFF_000F,  // HDR_CFG
    32'h0000_00FF,  // PILOT_CFG
    32'h00FF_FF03,  // CE_CFG
    32'hFFFF_3F3F,  // FT_TIMING
    32'hFFFF_FFFF,  // FT_THRESH
    32'hFF1F_7F7F,  // FT_CFG
    32'h0FFF_0FFF,  // AGC_TIME
    32'h0FFF_FFF3,  // AGC_CFG
    32'hFFFF_FFFF,  // DET_THRESH
    32'hFFFF_FFFF,  // DET_CFG
    32'h01FF_0003  // FFT_CFG
  };
  localparam logic [NumCfgWords-1:0][ApbDataWidth-1:0] CfgReset = {
    32'h0000_0000,  // FT_SPAN
    32'h0000_0000,  // PILOT_LOOP
    32'h0008_2030,  // CE_WEIGHTS
    32'h0000_1000,  // STALL_TIMEOUT
    32'h0004_0000,  // HDR_TIMEOUT
    32'h0400_0001,  // HDR_CFG
    32'h0000_0000,  // PILOT_CFG
    32'h0020_4000,  // CE_CFG
    32'h0400_0410,  // FT_TIMING
    32'h2000_2000,  // FT_THRESH
    32'h8004_4040,  // FT_CFG
    32'h0100_0020,  // AGC_TIME
    32'h0306_8452,  // AGC_CFG
    32'h1000_4000,  // DET_THRESH
    32'h9610_4040,  // DET_CFG
    32'h0010_0000  // FFT_CFG
  };
  localparam int IdxFft = (int'(RegFftCfg) - int'(RegFftCfg)) / 4;
  localparam int IdxDet = (int'(RegDetCfg) - int'(RegFftCfg)) / 4;
  localparam int IdxDetThresh = (int'(RegDetThresh) - int'(RegFftCfg)) / 4;
  localparam int IdxAgc = (int'(RegAgcCfg) - int'(RegFftCfg)) / 4;
  localparam int IdxAgcTime = (int'(RegAgcTime) - int'(RegFftCfg)) / 4;
  localparam int IdxFt = (int'(RegFtCfg) - int'(RegFftCfg)) / 4;
  localparam int IdxFtThresh = (int'(RegFtThresh) - int'(RegFftCfg)) / 4;
  localparam int IdxFtTiming = (int'(RegFtTiming) - int'(RegFftCfg)) / 4;
  localparam int IdxCe = (int'(RegCeCfg) - int'(RegFftCfg)) / 4;
  localparam int IdxPilot = (int'(RegPilotCfg) - int'(RegFftCfg)) / 4;
  localparam int IdxHdr = (int'(RegHdrCfg) - int'(RegFftCfg)) / 4;
  localparam int IdxHdrTimeout = (int'(RegHdrTimeout) - int'(RegFftCfg)) / 4;
  localparam int IdxStall = (int'(RegStallTimeout) - int'(RegFftCfg)) / 4;
  localparam int IdxCeWeights = (int'(RegCeWeights) - int'(RegFftCfg)) / 4;
  localparam int IdxPilotLoop = (int'(RegPilotLoop) - int'(RegFftCfg)) / 4;
  localparam int IdxFtSpan = (int'(RegFtSpan) - int'(RegFftCfg)) / 4;

  // Soft reset hold, not counting the core reset synchronizer
  localparam int SoftHoldCycles = 16;
  localparam int SoftSyncCycles = 2;
  localparam int SoftCountWidth = $clog2(SoftHoldCycles + 1);

  // CTRL bits
  localparam int CtrlEnable = 0;
  localparam int CtrlCommit = 1;
  localparam int CtrlAbort = 2;
  localparam int CtrlSoftReset = 3;

  typedef enum logic [1:0] {
    SoftIdle = 2'd0,
    SoftWait = 2'd1,
    SoftHold = 2'd2,
    SoftSync = 2'd3
  } soft_e;

  // Access decode
  logic apb_access;
  logic apb_write;
  logic apb_read;
  logic hit_page0;
  logic hit_cfg;
  logic hit_ctrl;
  logic hit_status;
  logic hit_irq_status;
  logic hit_irq_mask;
  logic hit_meas;
  logic hit_id;
  logic hit_tables;
  logic hit_flop_table;
  logic hit_tone;
  logic hit_any;
  logic [CfgIndexWidth-1:0] cfg_index;
  logic [ApbDataWidth-1:0] strb_mask;
  logic table_open;
  logic tbl_write;
  logic tbl_read;
  logic tone_first;
  logic [ApbDataWidth-1:0] tbl_rdata;
  logic [ApbDataWidth-1:0] tone_rdata;
  logic [ApbDataWidth-1:0] reg_rdata;

  // Control state on the free-running clock
  logic ready_q;
  logic tone_wait_q;
  logic tone_ok_q;
  logic enable_q;
  logic commit_pending_q;
  logic host_abort_q;
  soft_e soft_q;
  logic soft_reset_q;
  logic [SoftCountWidth-1:0] soft_count_q;
  logic commit;
  logic soft_busy;

  // Gated registers
  logic reg_clk;
  logic stat_clk;
  logic reg_gate_en;
  logic stat_gate_en;
  logic [NumCfgWords-1:0][ApbDataWidth-1:0] shadow_q;
  logic [NumCfgWords-1:0][ApbDataWidth-1:0] active_q;
  irq_t irq_status_q;
  irq_t irq_mask_q;
  irq_t irq_event;
  meas_t meas_q;
  cause_e meas_cause_q;
  pkt_id_t meas_pkt_q;
  logic [SymCountWidth-1:0] meas_symbols_q;
  logic [ToneCountWidth-1:0] meas_tones_q;
  logic [ApbDataWidth-1:0] count_pkt_q;
  logic [ApbDataWidth-1:0] count_abort_q;
  logic [ApbDataWidth-1:0] count_sat_q;
  logic [ApbDataWidth-1:0] count_trigger_q;
  logic record_end;

  // APB phases
  assign apb_access = psel && penable && ready_q;
  assign apb_write = apb_access && pwrite;
  assign apb_read = apb_access && !pwrite;

  // Decode the receiver window
  assign hit_page0 = (paddr[RxWindowWidth-1:8] == '0);
  assign hit_ctrl = hit_page0 && (paddr[7:2] == RegCtrl[7:2]);
  assign hit_status = hit_page0 && (paddr[7:2] == RegStatus[7:2]);
  assign hit_irq_status = hit_page0 && (paddr[7:2] == RegIrqStatus[7:2]);
  assign hit_irq_mask = hit_page0 && (paddr[7:2] == RegIrqMask[7:2]);
  assign hit_cfg = hit_page0 && (paddr[7:2] >= RegFftCfg[7:2]) && (paddr[7:2] <= RegFtSpan[7:2]);
  assign hit_meas = hit_page0 && (paddr[7:2] >= RegMeasCoarse[7:2]) &&
      (paddr[7:2] <= RegMeasTones[7:2]);
  assign hit_id = hit_page0 && (paddr[7:2] == RegId[7:2]);
  assign hit_tone = (paddr >= TableTones);
  assign hit_flop_table = (paddr >= TableSpTaps) &&
      (paddr < TablePilots + RxWindowWidth'(4 * NumPilotsMax));
  assign hit_tables = hit_flop_table || hit_tone;
  assign hit_any = hit_ctrl || hit_status || hit_irq_status || hit_irq_mask || hit_cfg ||
      hit_meas || hit_id || hit_tables;
  assign cfg_index = CfgIndexWidth'((paddr[7:2] - RegFftCfg[7:2]));

  always_comb begin
    for (int lane = 0; lane < ApbDataWidth / 8; lane++) begin
      strb_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end

  // Tables open only while disabled with an idle back end
  assign table_open = (seq_cfg_state == StDisabled) && seq_cfg_commit_ok && !soft_busy;

  // The tone table always takes one wait state
  assign tone_first = apb_access && hit_tone && !tone_wait_q;
  assign tbl_write  = apb_write && table_open && ((hit_flop_table) || (hit_tone && !tone_wait_q));
  assign tbl_read   = apb_read && table_open && ((hit_flop_table) || (hit_tone && !tone_wait_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      tone_wait_q <= 1'b0;
      tone_ok_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (tone_first) begin
        tone_wait_q <= 1'b1;
        tone_ok_q   <= table_open;
      end else if (tone_wait_q) begin
        tone_wait_q <= 1'b0;
      end
    end
  end

  // Control register and commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      commit_pending_q <= 1'b0;
      host_abort_q <= 1'b0;
    end else begin
      host_abort_q <= apb_write && hit_ctrl && pstrb[0] && pwdata[CtrlAbort];
      if (apb_write && hit_ctrl && pstrb[0]) begin
        enable_q <= pwdata[CtrlEnable];
      end
      if (apb_write && hit_ctrl && pstrb[0] && pwdata[CtrlCommit]) begin
        commit_pending_q <= 1'b1;
      end else if (commit) begin
        commit_pending_q <= 1'b0;
      end
    end
  end

  // Copy the shadows at the first allowed cycle
  assign commit = commit_pending_q && seq_cfg_commit_ok && !soft_busy;

  // Soft reset sequence
  // The core reset request is its own flop, set and cleared with the moves into and out of SoftHold. It
  // reaches asynchronous resets, and a decode of soft_q would pulse on the two-bit move from SoftSync to SoftIdle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_q <= SoftIdle;
      soft_reset_q <= 1'b0;
      soft_count_q <= '0;
    end else begin
      unique case (soft_q)
        SoftIdle: begin
          if (apb_write && hit_ctrl && pstrb[0] && pwdata[CtrlSoftReset]) begin
            soft_q <= SoftWait;
          end
        end
        SoftWait: begin
          if (seq_cfg_soft_ready) begin
            soft_q <= SoftHold;
            soft_reset_q <= 1'b1;
            soft_count_q <= SoftCountWidth'(SoftHoldCycles - 1);
          end
        end
        SoftHold: begin
          if (soft_count_q == '0) begin
            soft_q <= SoftSync;
            soft_reset_q <= 1'b0;
            soft_count_q <= SoftCountWidth'(SoftSyncCycles - 1);
          end else begin
            soft_count_q <= soft_count_q - 1'b1;
          end
        end
        SoftSync: begin
          // An enabled receiver leaves DISABLED one cycle after its core reset ends, so STATUS keeps
          // reading SOFT_RESET until then and never shows DISABLED in between.
          if (soft_count_q == '0 && (!enable_q || seq_cfg_state != StDisabled)) begin
            soft_q <= SoftIdle;
          end else if (soft_count_q != '0) begin
            soft_count_q <= soft_count_q - 1'b1;
          end
        end
        default: begin
          soft_q <= SoftIdle;
          soft_reset_q <= 1'b0;
        end
      endcase
    end
  end

  assign soft_busy = (soft_q != SoftIdle);

  // Register gates open on writes and commits
  assign reg_gate_en = (apb_write && (hit_cfg || hit_flop_table)) || commit;
  assign stat_gate_en = egr_cfg_record_valid || ing_cfg_saturated || seq_cfg_trigger || commit ||
      (apb_write && (hit_irq_status || hit_irq_mask));

  // Open the register gates for updates
  mgo_clock_gate u_reg_gate (
      .clk    (clk),
      .en     (reg_gate_en),
      .test_en(test_en),
      .gclk   (reg_clk)
  );

  mgo_clock_gate u_stat_gate (
      .clk    (clk),
      .en     (stat_gate_en),
      .test_en(test_en),
      .gclk   (stat_clk)
  );

  // Shadow and active configuration
  always_ff @(posedge reg_clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= CfgReset;
      active_q <= CfgReset;
    end else begin
      for (int word = 0; word < NumCfgWords; word++) begin
        if (apb_write && hit_cfg && (cfg_index == CfgIndexWidth'(word))) begin
          shadow_q[word] <= (shadow_q[word] & ~(strb_mask & CfgMask[word])) |
              (pwdata & strb_mask & CfgMask[word]);
        end
      end
      if (commit) begin
        active_q <= shadow_q;
      end
    end
  end

  // Active configuration fields
  always_comb begin
    cfg_x_active.fft.size = fft_size_e'(active_q[IdxFft][1:0]);
    cfg_x_active.fft.cp_len = active_q[IdxFft][24:16];

    cfg_x_active.det.lag = active_q[IdxDet][7:0];
    cfg_x_active.det.window = active_q[IdxDet][15:8];
    cfg_x_active.det.hold_count = active_q[IdxDet][23:16];
    cfg_x_active.det.dc_shift = active_q[IdxDet][27:24];
    cfg_x_active.det.quant_shift = active_q[IdxDet][31:28];
    cfg_x_active.det.threshold = active_q[IdxDetThresh][15:0];
    cfg_x_active.det.rearm_threshold = active_q[IdxDetThresh][31:16];

    cfg_x_active.agc.enable = active_q[IdxAgc][0];
    cfg_x_active.agc.window_log2 = active_q[IdxAgc][7:4];
    cfg_x_active.agc.target_level = active_q[IdxAgc][15:8];
    cfg_x_active.agc.hysteresis = active_q[IdxAgc][23:16];
    cfg_x_active.agc.step_limit = active_q[IdxAgc][27:24];
    cfg_x_active.agc.dc_gain = active_q[IdxAgc][1];
    cfg_x_active.agc.settle = active_q[IdxAgcTime][11:0];
    cfg_x_active.agc.span = active_q[IdxAgcTime][27:16];

    cfg_x_active.ft.sp_taps = active_q[IdxFt][6:0];
    cfg_x_active.ft.lts_taps = active_q[IdxFt][14:8];
    cfg_x_active.ft.confirm_periods = active_q[IdxFt][20:16];
    cfg_x_active.ft.edge_fraction = active_q[IdxFt][31:24];
    cfg_x_active.ft.sp_threshold = active_q[IdxFtThresh][15:0];
    cfg_x_active.ft.lts_threshold = active_q[IdxFtThresh][31:16];
    cfg_x_active.ft.history_depth = active_q[IdxFtTiming][5:0];
    cfg_x_active.ft.timing_advance = active_q[IdxFtTiming][13:8];
    cfg_x_active.ft.search_timeout = active_q[IdxFtTiming][31:16];
    cfg_x_active.ft.lts_span = active_q[IdxFtSpan][2:0];
    cfg_x_active.ft.sp_span = active_q[IdxFtSpan][5:4];
    cfg_x_active.ft.track = active_q[IdxFtSpan][8];

    cfg_x_active.ce.smooth_taps = active_q[IdxCe][1:0];
    cfg_x_active.ce.w3_center = active_q[IdxCe][15:8];
    cfg_x_active.ce.w3_side = active_q[IdxCe][23:16];
    cfg_x_active.ce.w5_center = active_q[IdxCeWeights][7:0];
    cfg_x_active.ce.w5_inner = active_q[IdxCeWeights][15:8];
    cfg_x_active.ce.w5_outer = active_q[IdxCeWeights][23:16];

    cfg_x_active.pilot.num_pilots = active_q[IdxPilot][7:0];
    cfg_x_active.pilot.carrier_kp = active_q[IdxPilotLoop][7:0];
    cfg_x_active.pilot.carrier_ki = active_q[IdxPilotLoop][15:8];
    cfg_x_active.pilot.timing_kp = active_q[IdxPilotLoop][23:16];
    cfg_x_active.pilot.timing_ki = active_q[IdxPilotLoop][31:24];

    cfg_x_active.seq.header_symbols = active_q[IdxHdr][3:0];
    cfg_x_active.seq.max_length = active_q[IdxHdr][31:16];
    cfg_x_active.seq.header_timeout = active_q[IdxHdrTimeout][23:0];
    cfg_x_active.seq.stall_timeout = active_q[IdxStall][15:0];
  end

  // Interrupt events
  assign record_end = (egr_cfg_record.cause == CauseEnd);
  always_comb begin
    irq_event = '0;
    irq_event.packet_end = egr_cfg_record_valid && record_end;
    irq_event.packet_abort = egr_cfg_record_valid && !record_end;
    irq_event.header_error = egr_cfg_record_valid && (egr_cfg_record.cause == CauseHeaderError);
    irq_event.overrun = egr_cfg_record_valid && (egr_cfg_record.cause == CauseOverrun);
    irq_event.commit_done = commit;
  end

  // Interrupt status and mask, an event wins over a clearing write
  always_ff @(posedge stat_clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_mask_q   <= '0;
    end else begin
      if (apb_write && hit_irq_status && pstrb[0]) begin
        irq_status_q <= (irq_status_q & ~irq_t'(pwdata[IrqWidth-1:0])) | irq_event;
      end else begin
        irq_status_q <= irq_status_q | irq_event;
      end
      if (apb_write && hit_irq_mask && pstrb[0]) begin
        irq_mask_q <= irq_t'(pwdata[IrqWidth-1:0]);
      end
    end
  end

  assign irq = |(irq_status_q & irq_mask_q);

  // Last closing record
  always_ff @(posedge stat_clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_q <= '0;
      meas_cause_q <= CauseEnd;
      meas_pkt_q <= '0;
      meas_symbols_q <= '0;
      meas_tones_q <= '0;
    end else if (egr_cfg_record_valid) begin
      meas_q <= egr_cfg_record.meas;
      meas_cause_q <= egr_cfg_record.cause;
      meas_pkt_q <= egr_cfg_record.pkt;
      meas_symbols_q <= egr_cfg_symbols;
      meas_tones_q <= egr_cfg_tones;
    end
  end

  // Event counters
  always_ff @(posedge stat_clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pkt_q <= '0;
      count_abort_q <= '0;
      count_sat_q <= '0;
      count_trigger_q <= '0;
    end else begin
      if (egr_cfg_record_valid && record_end) begin
        count_pkt_q <= count_pkt_q + 1'b1;
      end
      if (egr_cfg_record_valid && !record_end) begin
        count_abort_q <= count_abort_q + 1'b1;
      end
      if (ing_cfg_saturated) begin
        count_sat_q <= count_sat_q + 1'b1;
      end
      if (seq_cfg_trigger) begin
        count_trigger_q <= count_trigger_q + 1'b1;
      end
    end
  end

  // Tables
  mgo_cfg_tables u_tables (
      .clk                (clk),
      .gclk               (reg_clk),
      .rst_n              (rst_n),
      .apb_tbl_write      (tbl_write),
      .apb_tbl_read       (tbl_read),
      .apb_tbl_addr       (paddr),
      .apb_tbl_wdata      (pwdata[BinWidth-1:0]),
      .apb_tbl_strb       (pstrb[1:0]),
      .tbl_apb_rdata      (tbl_rdata),
      .tbl_apb_tone_rdata (tone_rdata),
      .cfg_x_sp_taps      (cfg_x_sp_taps),
      .cfg_x_lts_taps     (cfg_x_lts_taps),
      .cfg_x_pilots       (cfg_x_pilots),
      .be_cfg_tone_rd_en  (be_cfg_tone_rd_en),
      .be_cfg_tone_rd_bin (be_cfg_tone_rd_bin),
      .cfg_be_tone_rd_data(cfg_be_tone_rd_data)
  );

  // Register readback
  always_comb begin
    reg_rdata = '0;
    if (hit_ctrl) begin
      reg_rdata[CtrlEnable] = enable_q;
    end else if (hit_status) begin
      reg_rdata[2:0] = soft_busy ? StSoftRst : seq_cfg_state;
      reg_rdata[4]   = commit_pending_q;
      reg_rdata[5]   = soft_busy;
      reg_rdata[6]   = table_open;
    end else if (hit_irq_status) begin
      reg_rdata[IrqWidth-1:0] = irq_status_q;
    end else if (hit_irq_mask) begin
      reg_rdata[IrqWidth-1:0] = irq_mask_q;
    end else if (hit_cfg) begin
      for (int word = 0; word < NumCfgWords; word++) begin
        if (cfg_index == CfgIndexWidth'(word)) begin
          reg_rdata = shadow_q[word];
        end
      end
    end else if (hit_meas) begin
      unique case (paddr[7:2])
        RegMeasCoarse[7:2]: reg_rdata = meas_q.coarse_freq;
        RegMeasFine[7:2]: reg_rdata = meas_q.fine_freq;
        RegMeasPower[7:2]: reg_rdata = meas_q.power;
        RegMeasNoise[7:2]: reg_rdata = meas_q.noise;
        RegMeasClose[7:2]: begin
          reg_rdata[3:0]   = meas_cause_q;
          reg_rdata[5:4]   = meas_pkt_q;
          reg_rdata[31:16] = meas_symbols_q;
        end
        RegCountPkt[7:2]: reg_rdata = count_pkt_q;
        RegCountAbort[7:2]: reg_rdata = count_abort_q;
        RegCountSat[7:2]: reg_rdata = count_sat_q;
        RegCountTrigger[7:2]: reg_rdata = count_trigger_q;
        RegMeasTones[7:2]: reg_rdata = meas_tones_q;
        default: reg_rdata = '0;
      endcase
    end else if (hit_id) begin
      reg_rdata = BlockId;
    end
  end

  // Response
  always_comb begin
    pready  = ready_q && !(psel && penable && hit_tone && !tone_wait_q);
    pslverr = 1'b0;
    prdata  = '0;
    if (apb_access && pready) begin
      if (!hit_any) begin
        pslverr = 1'b1;
      end else if (hit_tone) begin
        pslverr = !tone_ok_q;
        prdata  = (tone_ok_q && !pwrite) ? tone_rdata : '0;
      end else if (hit_flop_table) begin
        pslverr = !table_open;
        prdata  = (table_open && !pwrite) ? tbl_rdata : '0;
      end else if (!pwrite) begin
        prdata = reg_rdata;
      end
    end
  end

  // Commands to the sequencer
  assign cfg_seq_enable = enable_q;
  assign cfg_seq_host_abort = host_abort_q;
  assign cfg_seq_soft_req = (soft_q == SoftWait);
  assign cfg_x_soft_reset = soft_reset_q;
  assign cfg_x_commit = commit;

  // Protection attributes are accepted and have no effect
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  // The accepted length of a record is used in the egress only
  logic unused_record;
  assign unused_record = ^{egr_cfg_record.accepted, egr_cfg_record.length};

endmodule
