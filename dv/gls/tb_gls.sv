// Gate-level testbench of one receiver

`timescale 1ns / 1ps

`include "tb_gls_ports.svh"

module tb_gls;

  localparam int HalfPeriod = 5;
  localparam int LineLength = 1024;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        test_en;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [12:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [47:0] m_axis_tdata;
  logic [17:0] m_axis_tuser;
  logic        m_axis_tlast;
  logic        gain_valid;
  logic        gain_ready;
  logic [ 5:0] gain_step;
  logic        hdr_valid;
  logic        hdr_ok;
  logic [15:0] hdr_length;
  logic [ 1:0] hdr_packet;
  logic        irq;

  mgo_rx_core dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_en      (test_en),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .gain_valid   (gain_valid),
      .gain_ready   (gain_ready),
      .gain_step    (gain_step),
      .hdr_valid    (hdr_valid),
      .hdr_ok       (hdr_ok),
      .hdr_length   (hdr_length),
      .hdr_packet   (hdr_packet),
      .irq          (irq)
  );

  // Flop scan generated from the netlist
  `include "tb_gls_flops.svh"

  always #(HalfPeriod) clk = ~clk;

  string stimulus_path;
  string response_path;
  string line;
  int stimulus_file;
  int response_file;
  int fields;
  int cycle;
  int released;
  bit in_reset;
  bit zero_start;
  int reset_unknown;
  int other_unknown;
  int known;
  int failures;
  int dump_from;
  int first_reset_unknown;
  int dump_to;

  // Report the flops that are still unknown
  task automatic report_flops(input string when, input bit reset_must_be_known);
    count_flops(reset_must_be_known, reset_unknown, other_unknown, known);
    $display("[%8d] flops %s: %0d of %0d with a reset unknown, %0d of %0d without a reset unknown",
             cycle, when, reset_unknown, FlopsWithReset, other_unknown, FlopsWithoutReset);
    if (reset_must_be_known && reset_unknown != 0) begin
      $display("FAIL gls: %0d flops with a reset are unknown %s", reset_unknown, when);
      failures++;
    end
  endtask

  // Play the recorded stimulus and write the response of every cycle
  initial begin
    if (!$value$plusargs(
            "stimulus=%s", stimulus_path
        ) || !$value$plusargs(
            "response=%s", response_path
        )) begin
      $display("FAIL gls: +stimulus=<file> and +response=<file> are required");
      $finish;
    end
    stimulus_file = $fopen(stimulus_path, "r");
    response_file = $fopen(response_path, "w");
    if (stimulus_file == 0 || response_file == 0) begin
      $display("FAIL gls: cannot open %s or %s", stimulus_path, response_path);
      $finish;
    end
    $fdisplay(response_file, "# %s", `TB_GLS_RESPONSE_NAMES);
    if (!$value$plusargs("dump_from=%d", dump_from)) dump_from = -1;
    if (!$value$plusargs("dump_to=%d", dump_to)) dump_to = dump_from + 16;
    failures = 0;
    released = 0;
    first_reset_unknown = -1;
    in_reset = 1'b0;
    cycle = 0;

    // Check that every flop starts unknown, or known in the diagnostic run with models that start at 0
    zero_start = $test$plusargs("zero_start");
    count_flops(1'b0, reset_unknown, other_unknown, known);
    $display("[%8d] flops at start: %0d of %0d known", cycle, known,
             FlopsWithReset + FlopsWithoutReset);
    if (known != (zero_start ? FlopsWithReset + FlopsWithoutReset : 0)) begin
      $display("FAIL gls: %0d flops are known before any stimulus", known);
      failures++;
    end

    while ($fgets(
        line, stimulus_file
    ) != 0) begin
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;

      // Apply one cycle's stimulus half a period before the rising edge
      if (cycle != 0) @(negedge clk);
      fields = $sscanf(line, `TB_GLS_STIMULUS_FORMAT, `TB_GLS_STIMULUS);
      if (fields != 17) begin
        $display("FAIL gls: stimulus line %0d has %0d fields: %s", cycle, fields, line);
        failures++;
        break;
      end

      // Check the reset state once reset has been released
      if (rst_n === 1'b0) in_reset = 1'b1;
      if (rst_n === 1'b1 && in_reset && released == 0) begin
        released = cycle;
        #1 report_flops("after reset", 1);
      end

      // Dump the nets of the netlist's top level over the cycles asked for
      if (cycle == dump_from) begin
        $dumpfile("tb_gls.vcd");
        $dumpvars(1, dut);
      end
      if (cycle == dump_to) $dumpoff;

      // Sample the response just before the rising edge
      #(HalfPeriod - 2);
      $fdisplay(response_file, `TB_GLS_RESPONSE_FORMAT, `TB_GLS_RESPONSE);

      // Check that no flop with a reset turns unknown after the release, and name the first ones
      if (released != 0 && first_reset_unknown < 0) begin
        count_reset_unknown(1'b0, reset_unknown);
        if (reset_unknown != 0) begin
          first_reset_unknown = cycle;
          $display("[%8d] %0d flops with a reset are unknown before this edge:", cycle,
                   reset_unknown);
          count_reset_unknown(1'b1, reset_unknown);
          $display("FAIL gls: flops with a reset turned unknown at cycle %0d", cycle);
          failures++;
        end
      end
      cycle++;
      if (cycle % 2000 == 0) begin
        $display("[%8d] cycles played", cycle);
        $fflush();
      end
    end

    @(negedge clk);
    report_flops("at the end", 0);
    $fclose(response_file);
    $display("[%8d] cycles played, reset released at cycle %0d", cycle, released);
    if (released == 0) begin
      $display("FAIL gls: the stimulus never releases reset");
      failures++;
    end
    if (failures == 0) $display("PASS gls: netlist played");
    $finish;
  end

endmodule
