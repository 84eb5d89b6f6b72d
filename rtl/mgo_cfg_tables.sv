// Host-loaded tables

module mgo_cfg_tables
  import mgo_pkg::*;
(
    input  logic                            clk,
    input  logic                            gclk,
    input  logic                            rst_n,
    input  logic                            apb_tbl_write,
    input  logic                            apb_tbl_read,
    input  logic        [RxWindowWidth-1:0] apb_tbl_addr,
    input  logic        [     BinWidth-1:0] apb_tbl_wdata,
    input  logic        [              1:0] apb_tbl_strb,
    output logic        [ ApbDataWidth-1:0] tbl_apb_rdata,
    output logic        [ ApbDataWidth-1:0] tbl_apb_tone_rdata,
    output tap_t        [      NumTaps-1:0] cfg_x_sp_taps,
    output tap_t        [      NumTaps-1:0] cfg_x_lts_taps,
    output bin_t        [ NumPilotsMax-1:0] cfg_x_pilots,
    input  logic                            be_cfg_tone_rd_en,
    input  bin_t                            be_cfg_tone_rd_bin,
    output tone_entry_t                     cfg_be_tone_rd_data
);

  localparam int TapIndexWidth = $clog2(NumTaps);
  localparam int PilotIndexWidth = $clog2(NumPilotsMax);
  localparam int ToneBits = ToneEntryWidth - 1;
  localparam logic [ToneEntryWidth-1:0] ToneMask = {1'b0, {ToneBits{1'b1}}};

  // Windows inside the receiver space
  localparam logic [RxWindowWidth-1:0] SpEnd = TableSpTaps + RxWindowWidth'(4 * NumTaps);
  localparam logic [RxWindowWidth-1:0] LtsEnd = TableLtsTaps + RxWindowWidth'(4 * NumTaps);
  localparam logic [RxWindowWidth-1:0] PilotEnd = TablePilots + RxWindowWidth'(4 * NumPilotsMax);

  logic hit_sp;
  logic hit_lts;
  logic hit_pilot;
  logic hit_tone;
  logic [TapIndexWidth-1:0] tap_index;
  logic [PilotIndexWidth-1:0] pilot_index;
  bin_t tone_bin;
  tap_t [NumTaps-1:0] sp_taps_q;
  tap_t [NumTaps-1:0] lts_taps_q;
  bin_t [NumPilotsMax-1:0] pilots_q;
  bin_t pilot_wdata;
  logic tone_ce;
  logic tone_we;
  bin_t tone_addr;
  logic [ToneEntryWidth-1:0] tone_wmask;
  logic [ToneEntryWidth-1:0] tone_rdata;

  // Decode
  assign hit_sp = (apb_tbl_addr >= TableSpTaps) && (apb_tbl_addr < SpEnd);
  assign hit_lts = (apb_tbl_addr >= TableLtsTaps) && (apb_tbl_addr < LtsEnd);
  assign hit_pilot = (apb_tbl_addr >= TablePilots) && (apb_tbl_addr < PilotEnd);
  assign hit_tone = (apb_tbl_addr >= TableTones);
  assign tap_index = apb_tbl_addr[2+:TapIndexWidth];
  assign pilot_index = apb_tbl_addr[2+:PilotIndexWidth];
  assign tone_bin = apb_tbl_addr[2+:BinWidth];

  // Merge the strobed bytes of a pilot entry
  always_comb begin
    pilot_wdata = pilots_q[pilot_index];
    if (apb_tbl_strb[0]) begin
      pilot_wdata[7:0] = apb_tbl_wdata[7:0];
    end
    if (apb_tbl_strb[1]) begin
      pilot_wdata[BinWidth-1:8] = apb_tbl_wdata[BinWidth-1:8];
    end
  end

  // Tap and pilot flops
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      sp_taps_q  <= '0;
      lts_taps_q <= '0;
      pilots_q   <= '0;
    end else if (apb_tbl_write) begin
      for (int entry = 0; entry < NumTaps; entry++) begin
        if (hit_sp && apb_tbl_strb[0] && (tap_index == TapIndexWidth'(entry))) begin
          sp_taps_q[entry] <= apb_tbl_wdata[$bits(tap_t)-1:0];
        end
        if (hit_lts && apb_tbl_strb[0] && (tap_index == TapIndexWidth'(entry))) begin
          lts_taps_q[entry] <= apb_tbl_wdata[$bits(tap_t)-1:0];
        end
      end
      for (int entry = 0; entry < NumPilotsMax; entry++) begin
        if (hit_pilot && (pilot_index == PilotIndexWidth'(entry))) begin
          pilots_q[entry] <= pilot_wdata;
        end
      end
    end
  end

  // Flop table readback
  always_comb begin
    tbl_apb_rdata = '0;
    if (apb_tbl_read) begin
      if (hit_sp) begin
        tbl_apb_rdata[$bits(tap_t)-1:0] = sp_taps_q[tap_index];
      end else if (hit_lts) begin
        tbl_apb_rdata[$bits(tap_t)-1:0] = lts_taps_q[tap_index];
      end else if (hit_pilot) begin
        tbl_apb_rdata[BinWidth-1:0] = pilots_q[pilot_index];
      end
    end
  end

  // The host reaches the tone table only while the back end is idle, so it never
  // competes with a back-end read.
  assign tone_ce = be_cfg_tone_rd_en || ((apb_tbl_write || apb_tbl_read) && hit_tone);
  assign tone_we = !be_cfg_tone_rd_en && apb_tbl_write && hit_tone;
  assign tone_addr = be_cfg_tone_rd_en ? be_cfg_tone_rd_bin : tone_bin;
  assign tone_wmask = {1'b0, {ToneBits{apb_tbl_strb[0]}}};

  mgo_sram_sp #(
      .Depth(NMax),
      .Width(ToneEntryWidth)
  ) u_tones (
      .clk  (clk),
      .ce   (tone_ce),
      .we   (tone_we),
      .addr (tone_addr),
      .wmask(tone_wmask),
      .wdata(apb_tbl_wdata[ToneEntryWidth-1:0]),
      .rdata(tone_rdata)
  );

  // Reserved entry bit reads zero
  assign tbl_apb_tone_rdata = ApbDataWidth'(tone_rdata & ToneMask);
  assign cfg_be_tone_rd_data = tone_rdata & ToneMask;

  assign cfg_x_sp_taps = sp_taps_q;
  assign cfg_x_lts_taps = lts_taps_q;
  assign cfg_x_pilots = pilots_q;

endmodule
