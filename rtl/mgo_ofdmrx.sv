// Quad OFDM inner receiver

module mgo_ofdmrx
  import mgo_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           rst_n,
  input  logic                                           test_en,
  input  logic                                           psel,
  input  logic                                           penable,
  input  logic                                           pwrite,
  input  logic    [       ApbAddrWidth-1:0]              paddr,
  input  logic    [       ApbDataWidth-1:0]              pwdata,
  input  logic    [     ApbDataWidth/8-1:0]              pstrb,
  input  logic    [                    2:0]              pprot,
  output logic    [       ApbDataWidth-1:0]              prdata,
  output logic                                           pready,
  output logic                                           pslverr,
  input  logic    [              NumRx-1:0]              s_axis_tvalid,
  output logic    [              NumRx-1:0]              s_axis_tready,
  input  cplx16_t [              NumRx-1:0]              s_axis_tdata,
  output logic    [              NumRx-1:0]              m_axis_tvalid,
  input  logic    [              NumRx-1:0]              m_axis_tready,
  output logic    [              NumRx-1:0][OutDataWidth-1:0] m_axis_tdata,
  output tuser_t  [              NumRx-1:0]              m_axis_tuser,
  output logic    [              NumRx-1:0]              m_axis_tlast,
  output logic    [              NumRx-1:0]              gain_valid,
  input  logic    [              NumRx-1:0]              gain_ready,
  output logic    [              NumRx-1:0][GainStepWidth-1:0] gain_step,
  input  logic    [              NumRx-1:0]              hdr_valid,
  input  logic    [              NumRx-1:0]              hdr_ok,
  input  logic    [              NumRx-1:0][SymCountWidth-1:0] hdr_length,
  input  pkt_id_t [              NumRx-1:0]              hdr_packet,
  output logic    [              NumRx-1:0]              irq
);

  localparam int RxSelWidth = ApbAddrWidth - RxWindowWidth;

  logic rst_n_sync;
  logic [RxSelWidth-1:0] apb_rx_sel;
  logic [NumRx-1:0][ApbDataWidth-1:0] rx_apb_prdata;
  logic [NumRx-1:0] rx_apb_pready;
  logic [NumRx-1:0] rx_apb_pslverr;

  // Synchronize the reset release
  mgo_reset_sync #(
    .Stages(2)
  ) u_reset_sync (
    .clk        (clk),
    .rst_n_async(rst_n),
    .rst_req    (1'b0),
    .test_en    (test_en),
    .rst_n_sync (rst_n_sync)
  );

  // Select the receiver window
  assign apb_rx_sel = paddr[ApbAddrWidth-1:RxWindowWidth];

  for (genvar rx = 0; rx < NumRx; rx++) begin : g_rx
    logic [GainStepWidth-1:0] rx_gain_step;

    mgo_rx_core u_rx_core (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .test_en      (test_en),
      .psel         (psel && (apb_rx_sel == RxSelWidth'(rx))),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr[RxWindowWidth-1:0]),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (rx_apb_prdata[rx]),
      .pready       (rx_apb_pready[rx]),
      .pslverr      (rx_apb_pslverr[rx]),
      .s_axis_tvalid(s_axis_tvalid[rx]),
      .s_axis_tready(s_axis_tready[rx]),
      .s_axis_tdata (s_axis_tdata[rx]),
      .m_axis_tvalid(m_axis_tvalid[rx]),
      .m_axis_tready(m_axis_tready[rx]),
      .m_axis_tdata (m_axis_tdata[rx]),
      .m_axis_tuser (m_axis_tuser[rx]),
      .m_axis_tlast (m_axis_tlast[rx]),
      .gain_valid   (gain_valid[rx]),
      .gain_ready   (gain_ready[rx]),
      .gain_step    (rx_gain_step),
      .hdr_valid    (hdr_valid[rx]),
      .hdr_ok       (hdr_ok[rx]),
      .hdr_length   (hdr_length[rx]),
      .hdr_packet   (hdr_packet[rx]),
      .irq          (irq[rx])
    );

    assign gain_step[rx] = rx_gain_step;
  end

  // Return the selected receiver's response
  always_comb begin
    prdata  = '0;
    pready  = 1'b1;
    pslverr = 1'b0;
    for (int rx = 0; rx < NumRx; rx++) begin
      if (apb_rx_sel == RxSelWidth'(rx)) begin
        prdata  = rx_apb_prdata[rx];
        pready  = rx_apb_pready[rx];
        pslverr = rx_apb_pslverr[rx];
      end
    end
  end

endmodule
