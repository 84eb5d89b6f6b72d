// Memory-based FFT with two-buffer rotation

module mgo_fft
  import mgo_pkg::*;
  import mgo_fft_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  fft_cfg_t                          cfg_fft,
    input  logic                              derot_fft_sample_valid,
    input  dsample_t                          derot_fft_sample,
    input  logic                              seq_fft_circ_start,
    input  pkt_id_t                           seq_fft_pkt,
    input  logic                              ft_fft_window_valid,
    input  sample_index_t                     ft_fft_window_start,
    input  logic                              seq_fft_limit_valid,
    input  logic          [SymCountWidth-1:0] seq_fft_window_limit,
    input  logic                              seq_fft_abort,
    input  pkt_id_t                           seq_fft_abort_pkt,
    input  logic                              pilot_fft_adjust_valid,
    input  pkt_id_t                           pilot_fft_adjust_pkt,
    input  logic                              pilot_fft_adjust_late,
    output logic                              fft_derot_window_valid,
    output sample_index_t                     fft_derot_window_start,
    output logic                              fft_seq_overrun,
    output logic                              fft_seq_lts_done,
    output logic                              fft_seq_window_done,
    output logic          [SymCountWidth-1:0] fft_seq_window_count,
    input  logic                              ft_fft_delay_req,
    input  bin_t                              ft_fft_delay_addr,
    output logic                              fft_ft_delay_valid,
    output cplx16_t                           fft_ft_delay_data,
    output logic                              fft_be_sym_valid,
    input  logic                              be_fft_sym_ready,
    output sym_desc_t                         fft_be_sym,
    input  logic                              be_fft_rd_valid,
    input  logic          [   BufIdWidth-1:0] be_fft_rd_buffer,
    input  bin_t                              be_fft_rd_bin,
    output cplx16_t                           fft_be_rd_data,
    output logic                              fft_x_busy
);

  localparam int WordAddrWidth = Log2NMax - 1;

  // Capture to manager
  logic                                                                 cap_mgr_claim;
  pkt_id_t                                                              cap_mgr_pkt;
  fft_size_e                                                            cap_mgr_size;
  logic                                                                 mgr_cap_grant;
  logic       [   BufIdWidth-1:0]                                       mgr_cap_grant_buffer;
  logic                                                                 cap_mgr_circ_done;
  logic                                                                 cap_mgr_window_done;
  sym_kind_e                                                            cap_mgr_kind;
  logic       [SymCountWidth-1:0]                                       cap_mgr_number;
  logic       [     MagWidth-1:0]                                       cap_mgr_max;
  logic                                                                 cap_mgr_release;
  logic       [   BufIdWidth-1:0]                                       cap_mgr_buffer;
  logic                                                                 cap_wr_valid;
  logic       [   BufIdWidth-1:0]                                       cap_wr_buffer;
  bin_t                                                                 cap_wr_addr;
  cplx16_t                                                              cap_wr_data;
  logic                                                                 cap_x_busy;

  // Manager to engine
  logic                                                                 ctl_eng_start;
  fft_size_e                                                            ctl_eng_size;
  logic       [     MagWidth-1:0]                                       ctl_eng_input_max;
  logic                                                                 ctl_eng_kill;
  logic                                                                 eng_ctl_busy;
  logic                                                                 eng_ctl_done;
  fft_exp_t                                                             eng_ctl_exponent;
  logic       [   BufIdWidth-1:0]                                       mgr_x_engine_buffer;
  logic                                                                 mgr_x_delay_valid;
  logic       [   BufIdWidth-1:0]                                       mgr_x_delay_buffer;
  fft_size_e                                                            mgr_x_delay_size;
  fft_size_e                                                            mgr_x_read_size;
  buf_owner_e [   NumBuffers-1:0]                                       mgr_x_owner;
  logic                                                                 mgr_x_busy;

  // Engine banks
  logic       [              1:0]                                       eng_bank_ce;
  logic       [              1:0]                                       eng_bank_we;
  logic       [              1:0][BankAddrWidth-1:0]                    eng_bank_addr;
  logic       [              1:0][    WordWidth-1:0]                    eng_bank_wdata;
  logic       [              1:0][    WordWidth-1:0]                    bank_eng_rdata;

  // Read ports
  logic                                                                 dly_bank_req;
  logic       [   BufIdWidth-1:0]                                       dly_bank_buffer;
  logic                                                                 dly_bank_select;
  logic       [BankAddrWidth-1:0]                                       dly_bank_addr;
  logic                                                                 be_bank_req;
  logic       [   BufIdWidth-1:0]                                       be_bank_buffer;
  logic                                                                 be_bank_select;
  logic       [BankAddrWidth-1:0]                                       be_bank_addr;
  logic                                                                 be_rd_out_valid;

  // Capture write decode
  logic       [WordAddrWidth-1:0]                                       cap_word;
  logic                                                                 cap_bank_select;

  // Bank ports
  logic       [   NumBuffers-1:0][              1:0]                    bank_ce;
  logic       [   NumBuffers-1:0][              1:0]                    bank_we;
  logic       [   NumBuffers-1:0][              1:0][BankAddrWidth-1:0] bank_addr;
  logic       [   NumBuffers-1:0][              1:0][    WordWidth-1:0] bank_wmask;
  logic       [   NumBuffers-1:0][              1:0][    WordWidth-1:0] bank_wdata;
  logic       [   NumBuffers-1:0][              1:0][    WordWidth-1:0] bank_rdata;

  // Window capture
  mgo_fft_capture u_capture (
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
      .cap_mgr_claim         (cap_mgr_claim),
      .cap_mgr_pkt           (cap_mgr_pkt),
      .cap_mgr_size          (cap_mgr_size),
      .mgr_cap_grant         (mgr_cap_grant),
      .mgr_cap_grant_buffer  (mgr_cap_grant_buffer),
      .cap_mgr_circ_done     (cap_mgr_circ_done),
      .cap_mgr_window_done   (cap_mgr_window_done),
      .cap_mgr_kind          (cap_mgr_kind),
      .cap_mgr_number        (cap_mgr_number),
      .cap_mgr_max           (cap_mgr_max),
      .cap_mgr_release       (cap_mgr_release),
      .cap_mgr_buffer        (cap_mgr_buffer),
      .cap_wr_valid          (cap_wr_valid),
      .cap_wr_buffer         (cap_wr_buffer),
      .cap_wr_addr           (cap_wr_addr),
      .cap_wr_data           (cap_wr_data),
      .cap_x_busy            (cap_x_busy)
  );

  // Buffer ownership
  mgo_fft_bufmgr u_bufmgr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cap_mgr_claim       (cap_mgr_claim),
      .cap_mgr_pkt         (cap_mgr_pkt),
      .cap_mgr_size        (cap_mgr_size),
      .mgr_cap_grant       (mgr_cap_grant),
      .mgr_cap_grant_buffer(mgr_cap_grant_buffer),
      .cap_mgr_circ_done   (cap_mgr_circ_done),
      .cap_mgr_window_done (cap_mgr_window_done),
      .cap_mgr_kind        (cap_mgr_kind),
      .cap_mgr_number      (cap_mgr_number),
      .cap_mgr_max         (cap_mgr_max),
      .cap_mgr_release     (cap_mgr_release),
      .cap_mgr_buffer      (cap_mgr_buffer),
      .ft_fft_delay_req    (ft_fft_delay_req),
      .seq_fft_abort       (seq_fft_abort),
      .seq_fft_abort_pkt   (seq_fft_abort_pkt),
      .ctl_eng_start       (ctl_eng_start),
      .ctl_eng_size        (ctl_eng_size),
      .ctl_eng_input_max   (ctl_eng_input_max),
      .ctl_eng_kill        (ctl_eng_kill),
      .eng_ctl_busy        (eng_ctl_busy),
      .eng_ctl_done        (eng_ctl_done),
      .eng_ctl_exponent    (eng_ctl_exponent),
      .mgr_x_engine_buffer (mgr_x_engine_buffer),
      .mgr_x_delay_valid   (mgr_x_delay_valid),
      .mgr_x_delay_buffer  (mgr_x_delay_buffer),
      .mgr_x_delay_size    (mgr_x_delay_size),
      .mgr_x_read_size     (mgr_x_read_size),
      .fft_be_sym_valid    (fft_be_sym_valid),
      .be_fft_sym_ready    (be_fft_sym_ready),
      .fft_be_sym          (fft_be_sym),
      .mgr_x_owner         (mgr_x_owner),
      .mgr_x_busy          (mgr_x_busy)
  );

  // Butterfly engine
  mgo_fft_engine u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_eng_start    (ctl_eng_start),
      .ctl_eng_size     (ctl_eng_size),
      .ctl_eng_input_max(ctl_eng_input_max),
      .ctl_eng_kill     (ctl_eng_kill),
      .eng_ctl_busy     (eng_ctl_busy),
      .eng_ctl_done     (eng_ctl_done),
      .eng_ctl_exponent (eng_ctl_exponent),
      .eng_bank_ce      (eng_bank_ce),
      .eng_bank_we      (eng_bank_we),
      .eng_bank_addr    (eng_bank_addr),
      .eng_bank_wdata   (eng_bank_wdata),
      .bank_eng_rdata   (bank_eng_rdata)
  );

  assign bank_eng_rdata = bank_rdata[mgr_x_engine_buffer];

  // LTS1 delay read in sample order
  mgo_fft_readout #(
      .BitReverse(1'b0)
  ) u_delay_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (ft_fft_delay_req && mgr_x_delay_valid),
      .rd_buffer     (mgr_x_delay_buffer),
      .rd_bin        (ft_fft_delay_addr),
      .rd_size       (mgr_x_delay_size),
      .rd_bank_req   (dly_bank_req),
      .rd_bank_buffer(dly_bank_buffer),
      .rd_bank_select(dly_bank_select),
      .rd_bank_addr  (dly_bank_addr),
      .bank_rd_rdata (bank_rdata),
      .rd_out_valid  (fft_ft_delay_valid),
      .rd_out_data   (fft_ft_delay_data)
  );

  // Back-end readout in bin order
  mgo_fft_readout #(
      .BitReverse(1'b1)
  ) u_be_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_valid      (be_fft_rd_valid),
      .rd_buffer     (be_fft_rd_buffer),
      .rd_bin        (be_fft_rd_bin),
      .rd_size       (mgr_x_read_size),
      .rd_bank_req   (be_bank_req),
      .rd_bank_buffer(be_bank_buffer),
      .rd_bank_select(be_bank_select),
      .rd_bank_addr  (be_bank_addr),
      .bank_rd_rdata (bank_rdata),
      .rd_out_valid  (be_rd_out_valid),
      .rd_out_data   (fft_be_rd_data)
  );

  // Decode the capture address
  assign cap_word        = cap_wr_addr[BinWidth-1:1];
  assign cap_bank_select = ^cap_word;

  // Route each bank to the owner of its buffer
  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      for (int k = 0; k < 2; k++) begin
        bank_ce[b][k]    = 1'b0;
        bank_we[b][k]    = 1'b0;
        bank_addr[b][k]  = '0;
        bank_wmask[b][k] = '1;
        bank_wdata[b][k] = '0;
        // A window's first sample is written in the cycle its buffer is granted
        unique case (mgr_cap_grant && mgr_cap_grant_buffer == BufIdWidth'(b) ? OwnCapture : mgr_x_owner[b])
          OwnCapture: begin
            bank_ce[b][k]    = cap_wr_valid && cap_wr_buffer == BufIdWidth'(b)
                             && cap_bank_select == k[0];
            bank_we[b][k] = 1'b1;
            bank_addr[b][k] = cap_word[WordAddrWidth-1:1];
            bank_wmask[b][k] = cap_wr_addr[0] ? {{SampleWidth * 2{1'b1}}, {SampleWidth * 2{1'b0}}}
                                              : {{SampleWidth * 2{1'b0}}, {SampleWidth * 2{1'b1}}};
            bank_wdata[b][k] = {cap_wr_data, cap_wr_data};
          end
          OwnDelay: begin
            bank_ce[b][k]   = dly_bank_req && dly_bank_buffer == BufIdWidth'(b)
                            && dly_bank_select == k[0];
            bank_addr[b][k] = dly_bank_addr;
          end
          OwnXform: begin
            bank_ce[b][k]    = eng_bank_ce[k] && mgr_x_engine_buffer == BufIdWidth'(b);
            bank_we[b][k]    = eng_bank_we[k];
            bank_addr[b][k]  = eng_bank_addr[k];
            bank_wdata[b][k] = eng_bank_wdata[k];
          end
          OwnReadout: begin
            bank_ce[b][k]   = be_bank_req && be_bank_buffer == BufIdWidth'(b)
                            && be_bank_select == k[0];
            bank_addr[b][k] = be_bank_addr;
          end
          default: ;
        endcase
      end
    end
  end

  // Buffer banks
  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    for (genvar k = 0; k < 2; k++) begin : g_bank
      mgo_sram_sp #(
          .Depth(BankDepth),
          .Width(WordWidth)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_ce[b][k]),
          .we   (bank_we[b][k]),
          .addr (bank_addr[b][k]),
          .wmask(bank_wmask[b][k]),
          .wdata(bank_wdata[b][k]),
          .rdata(bank_rdata[b][k])
      );
    end
  end

  assign fft_x_busy = cap_x_busy || mgr_x_busy || eng_ctl_busy || fft_ft_delay_valid
                    || be_rd_out_valid;

endmodule
