// Candidate tap rotation

module mgo_finetime_taprot
  import mgo_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  freq_t                     trigger_freq,
    input  freq_t                     derot_freq,
    input  logic  [              3:0] groups,
    input  tap_t  [      NumTaps-1:0] taps,
    output logic                      done,
    output tap_t  [      NumTaps-1:0] cand_taps,
    output logic  [FtEnergyWidth-1:0] cand_energy
);

  localparam int TapIndexWidth = $clog2(NumTaps);
  localparam int ReadCopies = 4;
  localparam int RowTaps = 8;
  localparam int CopyTaps = RowTaps / ReadCopies;
  localparam int TableBits = 9;
  localparam int QuarterSize = 1 << (TableBits - 2);
  localparam int TableScale = 8;
  localparam int TrigWidth = TableScale + 2;
  localparam int ProductWidth = TrigWidth + TapWidth + 1;
  localparam real Pi = 3.14159265358979323846;
  localparam logic signed [TapWidth-1:0] TapMax = {1'b0, {(TapWidth - 1) {1'b1}}};
  localparam logic signed [TapWidth-1:0] TapMin = {1'b1, {(TapWidth - 1) {1'b0}}};

  typedef logic signed [TrigWidth-1:0] trig_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  // Quarter wave of round(256 sin(2 pi r / 512)), r = 0 to 128
  function automatic trig_t quarter_sine(int index);
    return trig_t'(
        longint'($floor((2.0 ** TableScale) * $sin(2.0 * Pi * index / (4.0 * QuarterSize)) + 0.5)));
  endfunction

  // The table covers every value of its index, zero past the quarter
  trig_t sine_table[2*QuarterSize];

  for (genvar index = 0; index < 2 * QuarterSize; index++) begin : g_table
    assign sine_table[index] = (index <= QuarterSize) ? quarter_sine(index) : '0;
  end

  // Round a scaled product to the tap format
  function automatic logic signed [TapWidth-1:0] round_tap(product_t value);
    product_t rounded;
    rounded = (value + product_t'(1 << (TableScale - 1))) >>> TableScale;
    if (rounded > product_t'(TapMax)) begin
      return TapMax;
    end else if (rounded < product_t'(TapMin)) begin
      return TapMin;
    end
    return TapWidth'(rounded);
  endfunction

  logic                                          busy_q;
  logic   [              1:0]                    begin_q;
  logic   [TapIndexWidth-1:0]                    issue_q;
  logic   [   ReadCopies-1:0][TapIndexWidth-1:0] read_q;
  tap_t   [      RowTaps-1:0]                    row_taps;
  phase_t                                        phase_q;
  freq_t                                         trigger_q;
  freq_t                                         derot_q;
  logic   [    TableBits-1:0]                    turn;
  logic   [              1:0]                    quadrant;
  logic   [    TableBits-3:0]                    inside_index;
  trig_t                                         sin_low;
  trig_t                                         sin_high;
  trig_t                                         cos_d;
  trig_t                                         sin_d;
  logic                                          rot_valid_q;
  logic   [TapIndexWidth-1:0]                    rot_index_q;
  tap_t                                          rot_tap_q;
  trig_t                                         rot_cos_q;
  trig_t                                         rot_sin_q;
  logic                                          store_valid_q;
  logic   [TapIndexWidth-1:0]                    store_index_q;
  tap_t                                          store_tap_q;
  logic   [TapIndexWidth-1:0]                    used_taps;

  // Two copies of the start pulse, one for the frequencies and one for the counters, so that the
  // start input drives few loads. Each copy reads its own state, which keeps synthesis from merging
  // them. The rotation begins one cycle after the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      begin_q <= '0;
    end else begin
      for (int copy = 0; copy < 2; copy++) begin
        if (start || begin_q[copy]) begin
          begin_q[copy] <= start && !begin_q[copy];
        end
      end
    end
  end

  // Copies of the tap count for the row selection, two taps each. Every copy counts from its own
  // state, so synthesis keeps them apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (begin_q[1] || busy_q) begin
      for (int copy = 0; copy < ReadCopies; copy++) begin
        read_q[copy] <= begin_q[1] ? '0 : read_q[copy] + 1'b1;
      end
    end
  end

  // Read the row of the tap, then the tap within it
  always_comb begin
    for (int lane = 0; lane < RowTaps; lane++) begin
      row_taps[lane] = taps[RowTaps*read_q[lane/CopyTaps][TapIndexWidth-1:3]+lane];
    end
  end

  // Issue one tap per cycle with phase i * delta, delta = trigger - derotator frequency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      issue_q <= '0;
      phase_q <= '0;
    end else if (begin_q[1]) begin
      busy_q  <= 1'b1;
      issue_q <= '0;
      phase_q <= '0;
    end else if (busy_q) begin
      busy_q  <= issue_q != '1;
      issue_q <= issue_q + 1'b1;
      phase_q <= phase_q + phase_t'(trigger_q - derot_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_q <= '0;
      derot_q   <= '0;
    end else if (begin_q[0]) begin
      trigger_q <= trigger_freq;
      derot_q   <= derot_freq;
    end
  end

  // Look up cosine and sine of the rounded phase from the quarter wave
  assign turn = TableBits'((phase_q + (phase_t'(1) <<< (PhaseWidth - TableBits - 1))) >>
                           (PhaseWidth - TableBits));
  assign quadrant = turn[TableBits-1-:2];
  assign inside_index = turn[TableBits-3:0];
  assign sin_low = sine_table[{1'b0, inside_index}];
  assign sin_high = sine_table[(TableBits-1)'(QuarterSize)-{1'b0, inside_index}];

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cos_d = sin_high;
        sin_d = sin_low;
      end
      2'd1: begin
        cos_d = -sin_low;
        sin_d = sin_high;
      end
      2'd2: begin
        cos_d = -sin_high;
        sin_d = -sin_low;
      end
      default: begin
        cos_d = sin_low;
        sin_d = -sin_high;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_q   <= 1'b0;
      store_valid_q <= 1'b0;
      done          <= 1'b0;
    end else begin
      if (busy_q || rot_valid_q) begin
        rot_valid_q <= busy_q && !start;
      end
      if (rot_valid_q || store_valid_q) begin
        store_valid_q <= rot_valid_q && !start;
      end
      if (store_valid_q || done) begin
        done <= store_valid_q && store_index_q == '1 && !start;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_index_q <= '0;
      rot_tap_q   <= '0;
      rot_cos_q   <= '0;
      rot_sin_q   <= '0;
    end else if (busy_q) begin
      rot_index_q <= issue_q;
      rot_tap_q   <= row_taps[issue_q[2:0]];
      rot_cos_q   <= cos_d;
      rot_sin_q   <= sin_d;
    end
  end

  // Rotate, round and store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_index_q <= '0;
      store_tap_q   <= '0;
    end else if (rot_valid_q) begin
      store_index_q <= rot_index_q;
      store_tap_q.re <= round_tap(
          product_t'(rot_tap_q.re * rot_cos_q) - product_t'(rot_tap_q.im * rot_sin_q)
      );
      store_tap_q.im <= round_tap(
          product_t'(rot_tap_q.re * rot_sin_q) + product_t'(rot_tap_q.im * rot_cos_q)
      );
    end
  end

  for (genvar index = 0; index < NumTaps; index++) begin : g_store
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cand_taps[index] <= '0;
      end else if (store_valid_q && store_index_q == TapIndexWidth'(index)) begin
        cand_taps[index] <= store_tap_q;
      end
    end
  end

  // Sum the energy of the taps in use
  assign used_taps = TapIndexWidth'({groups, 3'b000} - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_energy <= '0;
    end else if (start) begin
      cand_energy <= '0;
    end else if (store_valid_q && store_index_q <= used_taps) begin
      cand_energy <= cand_energy + FtEnergyWidth'(store_tap_q.re * store_tap_q.re) +
          FtEnergyWidth'(store_tap_q.im * store_tap_q.im);
    end
  end

endmodule
