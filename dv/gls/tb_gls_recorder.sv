// Receiver port recorder

`include "tb_gls_ports.svh"

module tb_gls_recorder
  import mgo_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         test_en,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic    [ RxWindowWidth-1:0] paddr,
    input logic    [  ApbDataWidth-1:0] pwdata,
    input logic    [ApbDataWidth/8-1:0] pstrb,
    input logic    [               2:0] pprot,
    input logic    [  ApbDataWidth-1:0] prdata,
    input logic                         pready,
    input logic                         pslverr,
    input logic                         s_axis_tvalid,
    input logic                         s_axis_tready,
    input cplx16_t                      s_axis_tdata,
    input logic                         m_axis_tvalid,
    input logic                         m_axis_tready,
    input logic    [  OutDataWidth-1:0] m_axis_tdata,
    input tuser_t                       m_axis_tuser,
    input logic                         m_axis_tlast,
    input logic                         gain_valid,
    input logic                         gain_ready,
    input logic    [ GainStepWidth-1:0] gain_step,
    input logic                         hdr_valid,
    input logic                         hdr_ok,
    input logic    [ SymCountWidth-1:0] hdr_length,
    input pkt_id_t                      hdr_packet,
    input logic                         irq
);

  int file = 0;
  string path;

  // Open the record named by +gls_record=<file>
  initial begin
    if ($value$plusargs("gls_record=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) begin
        $error("gls recorder: cannot open %s", path);
      end else begin
        $fdisplay(file, "# %s | %s", `TB_GLS_STIMULUS_NAMES, `TB_GLS_RESPONSE_NAMES);
        $display("gls recorder: writing the ports of %m to %s", path);
      end
    end
  end

  // Write what the receiver sees and drives at every rising edge.
  // The file is flushed every cycle because the harness ends without running final blocks.
  always @(posedge clk) begin
    if (file != 0) begin
      $fdisplay(file, `TB_GLS_RECORD_FORMAT, `TB_GLS_STIMULUS, `TB_GLS_RESPONSE);
      $fflush(file);
    end
  end

endmodule
