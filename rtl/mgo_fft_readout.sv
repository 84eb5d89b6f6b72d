// FFT buffer read port
module mgo_fft_readout
  import mgo_pkg::*;
  import mgo_fft_pkg::*;
#(
    parameter bit BitReverse = 1'b1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              rd_valid,
    input  logic      [   BufIdWidth-1:0]                     rd_buffer,
    input  bin_t                                              rd_bin,
    input  fft_size_e                                         rd_size,
    output logic                                              rd_bank_req,
    output logic      [   BufIdWidth-1:0]                     rd_bank_buffer,
    output logic                                              rd_bank_select,
    output logic      [BankAddrWidth-1:0]                     rd_bank_addr,
    input  logic      [   NumBuffers-1:0][1:0][WordWidth-1:0] bank_rd_rdata,
    output logic                                              rd_out_valid,
    output cplx16_t                                           rd_out_data
);

  localparam int WordAddrWidth = Log2NMax - 1;

  bin_t                     reversed;
  bin_t                     position;
  logic [WordAddrWidth-1:0] word;
  logic                     valid_q1;
  logic [   BufIdWidth-1:0] buffer_q1;
  logic                     bank_q1;
  logic                     half_q1;
  logic [    WordWidth-1:0] word_data;

  // Map the bin to its stored position
  always_comb begin
    for (int bit_index = 0; bit_index < BinWidth; bit_index++) begin
      reversed[bit_index] = rd_bin[BinWidth-1-bit_index];
    end
  end

  assign position       = BitReverse ? reversed >> (3 - int'(rd_size)) : rd_bin;
  assign word           = position[BinWidth-1:1];
  assign rd_bank_req    = rd_valid;
  assign rd_bank_buffer = rd_buffer;
  assign rd_bank_select = ^word;
  assign rd_bank_addr   = word[WordAddrWidth-1:1];

  // Remember which half to take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1     <= 1'b0;
      rd_out_valid <= 1'b0;
    end else begin
      valid_q1     <= rd_valid;
      rd_out_valid <= valid_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q1 <= '0;
      bank_q1   <= '0;
      half_q1   <= '0;
    end else if (rd_valid) begin
      buffer_q1 <= rd_buffer;
      bank_q1   <= rd_bank_select;
      half_q1   <= position[0];
    end
  end

  // Select the sample
  assign word_data = bank_rd_rdata[buffer_q1][bank_q1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_data <= '0;
    end else if (valid_q1) begin
      rd_out_data <= half_q1 ? word_data[63:32] : word_data[31:0];
    end
  end

endmodule
