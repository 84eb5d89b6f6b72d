// Gate-level record fields

`ifndef TB_GLS_PORTS_SVH
`define TB_GLS_PORTS_SVH

// Name the fields of a record line, stimulus first and response after the bar
`define TB_GLS_STIMULUS_NAMES \
  "rst_n test_en psel penable pwrite paddr pwdata pstrb pprot s_axis_tvalid s_axis_tdata m_axis_tready gain_ready hdr_valid hdr_ok hdr_length hdr_packet"
`define TB_GLS_RESPONSE_NAMES \
  "prdata pready pslverr s_axis_tready m_axis_tvalid m_axis_tdata m_axis_tuser m_axis_tlast gain_valid gain_step irq"

`define TB_GLS_STIMULUS_FORMAT "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h"
`define TB_GLS_RECORD_FORMAT \
  "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h | %h %h %h %h %h %h %h %h %h %h %h"
`define TB_GLS_RESPONSE_FORMAT "%h %h %h %h %h %h %h %h %h %h %h"

`define TB_GLS_STIMULUS \
  rst_n, test_en, psel, penable, pwrite, paddr, pwdata, pstrb, pprot, s_axis_tvalid, s_axis_tdata, \
  m_axis_tready, gain_ready, hdr_valid, hdr_ok, hdr_length, hdr_packet

`define TB_GLS_RESPONSE \
  prdata, pready, pslverr, s_axis_tready, m_axis_tvalid, m_axis_tdata, m_axis_tuser, m_axis_tlast, \
  gain_valid, gain_step, irq

`endif
