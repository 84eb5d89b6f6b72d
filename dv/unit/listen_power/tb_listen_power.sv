// Listen power testbench

module tb_listen_power;
  import mgo_pkg::*;
  import tb_listen_power_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int CyclesPerSample = 8;
  localparam int ProgressSamples = 100000;
  localparam int SetupCycles = 20000;
  localparam int DrainCycles = 64;
  localparam int ResetCycles = 10;
  localparam logic [ApbDataWidth-1:0] CtrlEnable = 32'h1;
  localparam logic [ApbDataWidth-1:0] CtrlCommit = 32'h2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic test_en = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic [ApbDataWidth-1:0] pwdata = '0;
  logic [ApbDataWidth/8-1:0] pstrb = '0;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [NumRx-1:0] s_axis_tvalid = '0;
  logic [NumRx-1:0] s_axis_tready;
  cplx16_t [NumRx-1:0] s_axis_tdata;
  logic [NumRx-1:0] m_axis_tvalid;
  logic [NumRx-1:0][OutDataWidth-1:0] m_axis_tdata;
  tuser_t [NumRx-1:0] m_axis_tuser;
  logic [NumRx-1:0] m_axis_tlast;
  logic [NumRx-1:0] gain_valid;
  logic [NumRx-1:0][GainStepWidth-1:0] gain_step;
  logic [NumRx-1:0] irq;

  always #5 clk = !clk;

  mgo_ofdmrx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready('1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .gain_valid   (gain_valid),
      .gain_ready   ('1),
      .gain_step    (gain_step),
      .hdr_valid    ('0),
      .hdr_ok       ('0),
      .hdr_length   ('0),
      .hdr_packet   ('0),
      .irq          (irq)
  );

  // Run settings
  longint unsigned num_samples = 1000000;
  real noise_rms = 724.0;
  int quant_shift = -1;
  longint unsigned watchdog;

  // Observed activity
  longint unsigned cycle = 0;
  longint unsigned measured_cycles = 0;
  longint unsigned accepted[NumRx] = '{default: 0};
  longint unsigned takes = 0;
  longint unsigned raw_triggers = 0;
  longint unsigned not_listen = 0;
  longint unsigned outputs = 0;
  logic [NumRx-1:0] trigger;
  logic [NumRx-1:0] take;
  logic [NumRx-1:0] listening;
  logic [NumRx-1:0] trigger_q = '0;

  // Observe each receiver's sequencer
  for (genvar rx = 0; rx < NumRx; rx++) begin : g_observe
    assign trigger[rx] = u_dut.g_rx[rx].u_rx_core.det_seq_trigger;
    assign take[rx] = u_dut.g_rx[rx].u_rx_core.seq_det_take;
    assign listening[rx] = u_dut.g_rx[rx].u_rx_core.seq_cfg_state == StListen;
  end

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic logic signed [SampleWidth-1:0] to_sample(real value);
    if (value >= 32767.0) return 16'sh7fff;
    if (value <= -32768.0) return -16'sh8000;
    return SampleWidth'($rtoi(value >= 0.0 ? value + 0.5 : value - 0.5));
  endfunction

  function automatic cplx16_t noise_sample();
    cplx16_t value;
    value.re = to_sample(noise_rms * gauss());
    value.im = to_sample(noise_rms * gauss());
    return value;
  endfunction

  task automatic fail(string reason);
    $display("FAIL listen_power: %s", reason);
    $fatal(1);
  endtask

  // One APB transfer to one receiver, waiting for pready
  task automatic apb_transfer(input int rx, input logic write, input logic [RxWindowWidth-1:0] addr,
                              input logic [ApbDataWidth-1:0] wdata,
                              output logic [ApbDataWidth-1:0] rdata);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= {(ApbAddrWidth - RxWindowWidth)'(rx), addr};
    pwdata <= wdata;
    pstrb <= '1;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    if (pslverr) fail($sformatf("APB error at rx%0d offset 0x%03h", rx, addr));
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic apb_write(input int rx, input logic [RxWindowWidth-1:0] addr,
                           input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused;
    apb_transfer(rx, 1'b1, addr, data, unused);
  endtask

  task automatic apb_read(input int rx, input logic [RxWindowWidth-1:0] addr,
                          output logic [ApbDataWidth-1:0] data);
    apb_transfer(rx, 1'b0, addr, '0, data);
  endtask

  // Count cycles and listen events
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      trigger_q <= trigger;
      for (int rx = 0; rx < NumRx; rx++) begin
        if (take[rx]) begin
          takes <= takes + 1;
          $display("listen_power: rx%0d trigger taken at cycle %0d after %0d samples", rx, cycle,
                   accepted[rx]);
        end
      end
      raw_triggers <= raw_triggers + 64'($countones(trigger & ~trigger_q));
    end
    if (measure) begin
      measured_cycles <= measured_cycles + 1;
      if (listening != '1) not_listen <= not_listen + 1;
      if ((m_axis_tvalid | gain_valid) != '0) outputs <= outputs + 1;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // Feed each receiver its own noise at one sample per eight cycles
  always @(posedge clk) begin
    for (int rx = 0; rx < NumRx; rx++) begin
      if (!s_axis_tvalid[rx] || s_axis_tready[rx]) begin
        s_axis_tdata[rx] <= noise_sample();
      end
      if (s_axis_tvalid[rx] && s_axis_tready[rx]) begin
        accepted[rx] <= accepted[rx] + 1;
        if (rx == 0 && (accepted[rx] + 1) % 64'(ProgressSamples) == 0) begin
          $display(
              "listen_power: %0d samples per receiver, %0d triggers taken, %0d SRAM enable cycles",
              accepted[rx] + 1, takes, sram_ce_cycles);
        end
      end
    end
  end

  initial begin
    logic [ApbDataWidth-1:0] data;
    int fd;

    // Read settings
    void'($value$plusargs("samples=%d", num_samples));
    void'($value$plusargs("noise_rms=%f", noise_rms));
    void'($value$plusargs("quant_shift=%d", quant_shift));
    watchdog = num_samples * CyclesPerSample + 64'(SetupCycles);
    fd = $fopen(CountsFile, "w");
    $fclose(fd);
    $display("listen_power: %0d samples, noise %.0f LSB rms per part, one sample per %0d cycles",
             num_samples, noise_rms, CyclesPerSample);

    // Reset twice with assertions off, in functional mode. Registers behind closed gates reset in
    // simulation only on a falling edge of their reset, and the core reset synchronizer gives one only once
    // it has been released.
    $assertoff;
    #1 rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    $asserton;
    rst_n <= 1'b1;
    out_of_reset = 1'b1;
    repeat (ResetCycles) @(posedge clk);

    // Enable every receiver, with only QUANT_SHIFT changed when asked
    for (int rx = 0; rx < NumRx; rx++) begin
      if (quant_shift >= 0) begin
        apb_read(rx, RegDetCfg, data);
        data[31:28] = 4'(quant_shift);
        apb_write(rx, RegDetCfg, data);
        apb_write(rx, RegCtrl, CtrlCommit);
        $display("listen_power: rx%0d DET_CFG QUANT_SHIFT set to %0d", rx, quant_shift);
      end
      apb_write(rx, RegCtrl, CtrlEnable);
    end
    for (int rx = 0; rx < NumRx; rx++) begin
      do apb_read(rx, RegStatus, data); while (data[2:0] != 3'(StListen));
      apb_read(rx, RegDetCfg, data);
      $display("listen_power: rx%0d in LISTEN at cycle %0d, DET_CFG 0x%08h", rx, cycle, data);
    end

    // Measure over exactly eight cycles per sample
    s_axis_tvalid <= '1;
    @(negedge clk);
    measure = 1'b1;
    for (longint unsigned step = 0; step < num_samples * CyclesPerSample; step++) @(negedge clk);
    measure = 1'b0;
    s_axis_tvalid <= '0;
    repeat (DrainCycles) @(posedge clk);

    // Check the listen conditions
    $display("listen_power: %0d cycles measured, %0d triggers taken, %0d raw", measured_cycles,
             takes, raw_triggers);
    fd = $fopen(CountsFile, "a");
    $fdisplay(fd, "CYCLES %0d", measured_cycles);
    $fdisplay(fd, "RECEIVERS %0d", NumRx);
    for (int rx = 0; rx < NumRx; rx++) $fdisplay(fd, "SAMPLES rx%0d %0d", rx, accepted[rx]);
    $fdisplay(fd, "TAKES %0d", takes);
    $fdisplay(fd, "NOT_LISTEN %0d", not_listen);
    $fclose(fd);
    for (int rx = 0; rx < NumRx; rx++) begin
      apb_read(rx, RegStatus, data);
      $display("listen_power: rx%0d accepted %0d samples", rx, accepted[rx]);
      if (accepted[rx] != num_samples)
        fail($sformatf("rx%0d accepted %0d samples, %0d sent", rx, accepted[rx], num_samples));
      if (data[2:0] != 3'(StListen))
        fail($sformatf("rx%0d in state %0d at the end, not LISTEN", rx, data[2:0]));
      apb_read(rx, RegCountTrigger, data);
      if (data != 0) fail($sformatf("rx%0d COUNT_TRIGGER reads %0d", rx, data));
    end
    if (measured_cycles != num_samples * CyclesPerSample) fail("measurement window length");
    if (not_listen != 0) fail($sformatf("a receiver left LISTEN for %0d cycles", not_listen));
    if (takes != 0) fail($sformatf("%0d triggers taken, so this is no listen figure", takes));
    if (outputs != 0) fail($sformatf("output or gain request valid in %0d cycles", outputs));
    if (sram_ce_cycles != 0) fail($sformatf("SRAM enabled in %0d cycles", sram_ce_cycles));
    $display("PASS listen_power");
    $finish;
  end

endmodule
