// FFT formal top

module mgo_fft_formal
  import mgo_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic          [              8:0] cfg_cp_len,
    input logic                              derot_fft_sample_valid,
    input dsample_t                          derot_fft_sample,
    input logic                              seq_fft_circ_start,
    input pkt_id_t                           seq_fft_pkt,
    input logic                              ft_fft_window_valid,
    input sample_index_t                     ft_fft_window_start,
    input logic                              seq_fft_limit_valid,
    input logic          [SymCountWidth-1:0] seq_fft_window_limit,
    input logic                              seq_fft_abort,
    input pkt_id_t                           seq_fft_abort_pkt,
    input logic                              pilot_fft_adjust_valid,
    input pkt_id_t                           pilot_fft_adjust_pkt,
    input logic                              pilot_fft_adjust_late,
    input logic                              ft_fft_delay_req,
    input bin_t                              ft_fft_delay_addr,
    input logic                              be_fft_sym_ready,
    input logic                              be_fft_rd_valid,
    input logic          [   BufIdWidth-1:0] be_fft_rd_buffer,
    input bin_t                              be_fft_rd_bin
);

  fft_cfg_t                          cfg_fft;
  logic                              fft_derot_window_valid;
  sample_index_t                     fft_derot_window_start;
  logic                              fft_seq_overrun;
  logic                              fft_seq_lts_done;
  logic                              fft_seq_window_done;
  logic          [SymCountWidth-1:0] fft_seq_window_count;
  logic                              fft_ft_delay_valid;
  cplx16_t                           fft_ft_delay_data;
  logic                              fft_be_sym_valid;
  sym_desc_t                         fft_be_sym;
  cplx16_t                           fft_be_rd_data;
  logic                              fft_x_busy;
  logic                              started_q = 1'b0;

  // Fix the size at 128 points
  assign cfg_fft.size   = Fft128;
  assign cfg_fft.cp_len = cfg_cp_len;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q == rst_n);
  end

  // Consumer pops and reads only the presented buffer. Fine timing finishes the LTS1 delay
  // reads, or the packet is aborted, before the next packet starts its circular capture.
  always_comb begin
    if (rst_n) begin
      assume (!seq_fft_circ_start || !u_fft.mgr_x_delay_valid);
      assume (!be_fft_sym_ready || fft_be_sym_valid);
      assume (!be_fft_rd_valid || (fft_be_sym_valid && be_fft_rd_buffer == fft_be_sym.buffer));
    end
  end

  mgo_fft u_fft (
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

endmodule
