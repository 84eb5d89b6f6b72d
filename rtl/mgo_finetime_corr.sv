// Fine timing correlators

module mgo_finetime_corr
  import mgo_pkg::*;
#(
    parameter int QWidth = 6,
    parameter int CandTapWidth = 7,
    parameter int MagWidth = 16,
    parameter int ShiftWidth = 4
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  flush,
    input  logic                                                  sample_valid,
    input  dsample_t                                              sample,
    input  logic          [ShiftWidth-1:0]                        shift,
    input  logic          [           6:0]                        sp_len,
    input  logic          [           6:0]                        lts_len,
    input  tap_t          [   NumTaps-1:0]                        sp_taps,
    input  tap_t          [   NumTaps-1:0]                        lts_taps,
    input  logic          [   NumTaps-1:0][1:0][CandTapWidth-1:0] cand_taps,
    input  logic          [2*MagWidth-1:0]                        sp_threshold,
    input  logic          [2*MagWidth-1:0]                        lts_threshold,
    output logic                                                  corr_valid,
    output sample_index_t                                         corr_index,
    output logic          [ShiftWidth-1:0]                        corr_shift,
    output logic                                                  corr_sp_above,
    output logic                                                  corr_cand_above,
    output logic                                                  corr_lts_above,
    output logic          [  MagWidth-1:0]                        corr_lts_mag,
    output logic                                                  corr_sp_strong,
    output logic                                                  corr_lts_strong,
    output logic          [  MagWidth-1:0]                        corr_sp_mag,
    output logic          [          13:0]                        corr_sp_energy,
    output logic          [          13:0]                        corr_lts_energy
);

  localparam int NumLanes = 8;
  localparam int NumSlots = NumTaps / NumLanes;
  localparam int SlotWidth = $clog2(NumSlots);
  localparam int LaneWidth = $clog2(NumLanes);
  localparam int NumCorr = 3;
  localparam int CorrSp = 0;
  localparam int CorrLts = 1;
  localparam int CorrCand = 2;
  localparam int ProdWidth = QWidth + CandTapWidth + 1;
  localparam int TreeWidth = ProdWidth + LaneWidth;
  localparam int AccWidth = TreeWidth + SlotWidth;
  localparam int CandDrop = 2;
  localparam int TapEnergyWidth = 2 * TapWidth;
  localparam int EnergyTreeWidth = TapEnergyWidth + LaneWidth;
  localparam int EnergyWidth = EnergyTreeWidth + SlotWidth;
  localparam logic signed [QWidth-1:0] QMax = {1'b0, {(QWidth - 1) {1'b1}}};

  typedef struct packed {
    logic signed [QWidth-1:0] im;
    logic signed [QWidth-1:0] re;
  } qsample_t;

  typedef struct packed {
    logic signed [ProdWidth-1:0] im;
    logic signed [ProdWidth-1:0] re;
  } prod_t;

  typedef struct packed {
    logic signed [TreeWidth-1:0] im;
    logic signed [TreeWidth-1:0] re;
  } tree_t;

  typedef struct packed {
    logic signed [AccWidth-1:0] im;
    logic signed [AccWidth-1:0] re;
  } acc_t;

  typedef struct packed {
    sample_index_t         index;
    logic [ShiftWidth-1:0] shift;
    logic                  sp_ok;
    logic                  lts_ok;
  } tag_t;

  // Reduce to QWidth bits with rounding and symmetric saturation
  function automatic logic signed [QWidth-1:0] reduce(logic signed [SampleWidth-1:0] value,
                                                      logic [ShiftWidth-1:0] amount);
    logic signed [SampleWidth:0] rounded;
    rounded = (SampleWidth + 1)'(value);
    if (amount != 0) begin
      rounded = rounded + ((SampleWidth + 1)'(1) <<< (amount - 1));
    end
    rounded = rounded >>> amount;
    if (rounded > (SampleWidth + 1)'(QMax)) begin
      return QMax;
    end else if (rounded < -(SampleWidth + 1)'(QMax)) begin
      return -QMax;
    end
    return QWidth'(rounded);
  endfunction

  // Rescale a stored sample from one shift to another, rounding like the reduction. Six steps or
  // more leave zero or full scale, so the amount is limited to QWidth.
  function automatic logic signed [QWidth-1:0] rescale(logic signed [QWidth-1:0] value,
                                                       logic [ShiftWidth-1:0] from_shift,
                                                       logic [ShiftWidth-1:0] to_shift);
    logic signed [    2*QWidth:0] wide;
    logic        [ShiftWidth-1:0] amount;
    wide   = (2 * QWidth + 1)'(value);
    amount = (to_shift > from_shift) ? to_shift - from_shift : from_shift - to_shift;
    if (amount > ShiftWidth'(QWidth)) begin
      amount = ShiftWidth'(QWidth);
    end
    if (to_shift > from_shift) begin
      wide = (wide + ((2 * QWidth + 1)'(1) <<< (amount - 1))) >>> amount;
    end else begin
      wide = wide <<< amount;
    end
    if (wide > (2 * QWidth + 1)'(QMax)) begin
      return QMax;
    end else if (wide < -(2 * QWidth + 1)'(QMax)) begin
      return -QMax;
    end
    return QWidth'(wide);
  endfunction

  // Multiply a sample by a conjugated tap
  function automatic prod_t conj_product(qsample_t value, logic signed [CandTapWidth-1:0] tap_re,
                                         logic signed [CandTapWidth-1:0] tap_im);
    prod_t product;
    product.re = ProdWidth'(value.re) * ProdWidth'(tap_re) + ProdWidth'(value.im) * ProdWidth'(tap_im);
    product.im = ProdWidth'(value.im) * ProdWidth'(tap_re) - ProdWidth'(value.re) * ProdWidth'(tap_im);
    return product;
  endfunction

  // Tap energy |t|^2
  function automatic logic [TapEnergyWidth-1:0] tap_energy(tap_t tap);
    return TapEnergyWidth'(TapEnergyWidth'(tap.re) * TapEnergyWidth'(tap.re)) +
        TapEnergyWidth'(TapEnergyWidth'(tap.im) * TapEnergyWidth'(tap.im));
  endfunction

  // Approximate magnitude, max + 3/8 min
  function automatic logic [MagWidth-1:0] magnitude(logic [MagWidth-1:0] a, logic [MagWidth-1:0] b);
    logic [MagWidth-1:0] larger;
    logic [MagWidth-1:0] smaller;
    larger  = (a > b) ? a : b;
    smaller = (a > b) ? b : a;
    return larger + (smaller >> 2) + (smaller >> 3);
  endfunction

  // Absolute value saturated to MagWidth - 1 bits
  function automatic logic [MagWidth-1:0] abs_sat(logic signed [AccWidth-1:0] value);
    logic [AccWidth-1:0] absolute;
    absolute = value[AccWidth-1] ? AccWidth'(-value) : AccWidth'(value);
    if (absolute > AccWidth'({(MagWidth - 1) {1'b1}})) begin
      return {1'b0, {(MagWidth - 1) {1'b1}}};
    end
    return MagWidth'(absolute);
  endfunction

  // Stage 1: reduced sample
  logic                                                                    reduced_valid_q1;
  qsample_t                                                                reduced_q1;
  sample_index_t                                                           index_q1;
  logic          [ShiftWidth-1:0]                                          shift_q1;
  logic          [ShiftWidth-1:0]                                          line_shift_q;
  logic          [           6:0]                                          fill_q;

  // Delay lines, oldest at position 0
  qsample_t      [   NumTaps-1:0]                                          sp_line_q;
  qsample_t      [   NumTaps-1:0]                                          lts_line_q;

  // Multiply-accumulate slots
  logic                                                                    mac_run_q;
  logic          [ SlotWidth-1:0]                                          slot_q;
  tag_t                                                                    mac_tag_q;
  logic                                                                    prod_valid_q;
  logic                                                                    prod_first_q;
  logic                                                                    prod_last_q;
  tag_t                                                                    prod_tag_q;
  prod_t         [   NumCorr-1:0][       NumLanes-1:0]                     prod_d;
  prod_t         [   NumCorr-1:0][       NumLanes-1:0]                     prod_q;
  logic                                                                    tree_valid_q;
  logic                                                                    tree_first_q;
  logic                                                                    tree_last_q;
  tag_t                                                                    tree_tag_q;
  tree_t         [   NumCorr-1:0]                                          tree_d;
  tree_t         [   NumCorr-1:0]                                          tree_q;
  logic                                                                    acc_done_q;
  tag_t                                                                    acc_tag_q;
  acc_t          [   NumCorr-1:0]                                          acc_q;

  // Tap energy of the short-preamble and LTS tables, summed like the products
  logic          [           1:0][       NumLanes-1:0][TapEnergyWidth-1:0] energy_d;
  logic          [           1:0][       NumLanes-1:0][TapEnergyWidth-1:0] energy_q;
  logic          [           1:0][EnergyTreeWidth-1:0]                     energy_tree_d;
  logic          [           1:0][EnergyTreeWidth-1:0]                     energy_tree_q;
  logic          [           1:0][    EnergyWidth-1:0]                     energy_acc_q;

  // Magnitude stages
  logic          [           4:1]                                          mag_valid_q;
  tag_t          [           4:1]                                          mag_tag_q;
  logic          [   NumCorr-1:0][                1:0][      MagWidth-1:0] abs_q1;
  logic          [   NumCorr-1:0][       MagWidth-1:0]                     mag_q2;
  logic          [   NumCorr-1:0][       MagWidth-1:0]                     mag_q3;
  logic          [   NumCorr-1:0][     2*MagWidth-1:0]                     square_q3;

  // Reduce and count fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reduced_valid_q1 <= 1'b0;
      fill_q           <= '0;
    end else begin
      reduced_valid_q1 <= sample_valid & ~flush;
      if (flush) begin
        fill_q <= '0;
      end else if (reduced_valid_q1 && fill_q != 7'(NumTaps)) begin
        fill_q <= fill_q + 7'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      reduced_q1.re <= reduce(sample.value.re, shift);
      reduced_q1.im <= reduce(sample.value.im, shift);
      index_q1      <= sample.index;
      shift_q1      <= shift;
    end
  end

  // Track the shift of the samples held in the lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_shift_q <= '0;
    end else if (reduced_valid_q1) begin
      line_shift_q <= shift_q1;
    end
  end

  // Shift delay lines, entering at the last used tap. A new shift rescales the held samples, so that
  // no result mixes two scales (the first samples of a packet are reduced before its power is known).
  always_ff @(posedge clk) begin
    if (reduced_valid_q1) begin
      for (int position = 0; position < NumTaps; position++) begin
        if (7'(position) == sp_len - 7'd1) begin
          sp_line_q[position] <= reduced_q1;
        end else if (position < NumTaps - 1) begin
          sp_line_q[position].re <= rescale(sp_line_q[position+1].re, line_shift_q, shift_q1);
          sp_line_q[position].im <= rescale(sp_line_q[position+1].im, line_shift_q, shift_q1);
        end
        if (7'(position) == lts_len - 7'd1) begin
          lts_line_q[position] <= reduced_q1;
        end else if (position < NumTaps - 1) begin
          lts_line_q[position].re <= rescale(lts_line_q[position+1].re, line_shift_q, shift_q1);
          lts_line_q[position].im <= rescale(lts_line_q[position+1].im, line_shift_q, shift_q1);
        end
      end
    end
  end

  // Run eight slots per sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_run_q <= 1'b0;
      slot_q    <= '0;
    end else if (flush) begin
      mac_run_q <= 1'b0;
      slot_q    <= '0;
    end else if (reduced_valid_q1) begin
      mac_run_q <= 1'b1;
      slot_q    <= '0;
    end else if (mac_run_q) begin
      mac_run_q <= (slot_q != SlotWidth'(NumSlots - 1));
      slot_q    <= slot_q + SlotWidth'(1);
    end
  end

  // Fill counts this sample in, so compare with the length minus one.
  always_ff @(posedge clk) begin
    if (reduced_valid_q1) begin
      mac_tag_q.index  <= index_q1;
      mac_tag_q.shift  <= shift_q1;
      mac_tag_q.sp_ok  <= (fill_q >= sp_len - 7'd1);
      mac_tag_q.lts_ok <= (fill_q >= lts_len - 7'd1);
    end
  end

  // Select eight taps per correlator
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic     [6:0] tap_index;
      qsample_t       sp_value;
      qsample_t       lts_value;
      tap_index = {1'b0, slot_q, LaneWidth'(lane)};
      sp_value = sp_line_q[tap_index[5:0]];
      lts_value = lts_line_q[tap_index[5:0]];
      prod_d[CorrSp][lane] = '0;
      prod_d[CorrLts][lane] = '0;
      prod_d[CorrCand][lane] = '0;
      energy_d[0][lane] = '0;
      energy_d[1][lane] = '0;
      if (tap_index < sp_len) begin
        energy_d[0][lane] = tap_energy(sp_taps[tap_index[5:0]]);
        prod_d[CorrSp][lane] = conj_product(
          sp_value,
          CandTapWidth'(sp_taps[tap_index[5:0]].re),
          CandTapWidth'(sp_taps[tap_index[5:0]].im)
        );
        prod_d[CorrCand][lane] =
            conj_product(sp_value, cand_taps[tap_index[5:0]][0], cand_taps[tap_index[5:0]][1]);
      end
      if (tap_index < lts_len) begin
        energy_d[1][lane] = tap_energy(lts_taps[tap_index[5:0]]);
        prod_d[CorrLts][lane] = conj_product(
          lts_value,
          CandTapWidth'(lts_taps[tap_index[5:0]].re),
          CandTapWidth'(lts_taps[tap_index[5:0]].im)
        );
      end
    end
  end

  // Stage: products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= mac_run_q & ~flush;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_run_q) begin
      prod_q       <= prod_d;
      energy_q     <= energy_d;
      prod_first_q <= (slot_q == '0);
      prod_last_q  <= (slot_q == SlotWidth'(NumSlots - 1));
    end
    if (mac_run_q && slot_q == SlotWidth'(NumSlots - 1)) begin
      prod_tag_q <= mac_tag_q;
    end
  end

  // Stage: adder tree
  always_comb begin
    for (int corr = 0; corr < NumCorr; corr++) begin
      tree_d[corr] = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        tree_d[corr].re = tree_d[corr].re + TreeWidth'(prod_q[corr][lane].re);
        tree_d[corr].im = tree_d[corr].im + TreeWidth'(prod_q[corr][lane].im);
      end
    end
    for (int table_index = 0; table_index < 2; table_index++) begin
      energy_tree_d[table_index] = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        energy_tree_d[table_index] = energy_tree_d[table_index] +
            EnergyTreeWidth'(energy_q[table_index][lane]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_q <= 1'b0;
    end else begin
      tree_valid_q <= prod_valid_q & ~flush;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      tree_q        <= tree_d;
      energy_tree_q <= energy_tree_d;
      tree_first_q  <= prod_first_q;
      tree_last_q   <= prod_last_q;
      tree_tag_q    <= prod_tag_q;
    end
  end

  // Stage: accumulate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= tree_valid_q & tree_last_q & ~flush;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid_q) begin
      for (int corr = 0; corr < NumCorr; corr++) begin
        acc_q[corr].re <= (tree_first_q ? '0 : acc_q[corr].re) + AccWidth'(tree_q[corr].re);
        acc_q[corr].im <= (tree_first_q ? '0 : acc_q[corr].im) + AccWidth'(tree_q[corr].im);
      end
      for (int table_index = 0; table_index < 2; table_index++) begin
        energy_acc_q[table_index] <= (tree_first_q ? '0 : energy_acc_q[table_index]) +
            EnergyWidth'(energy_tree_q[table_index]);
      end
    end
    if (tree_valid_q && tree_last_q) begin
      acc_tag_q <= tree_tag_q;
    end
  end

  // Magnitude pipeline valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_q <= '0;
    end else if (flush) begin
      mag_valid_q <= '0;
    end else begin
      mag_valid_q <= {mag_valid_q[3:1], acc_done_q};
    end
  end

  // Stage M1: absolute values, candidate scaled back to tap units
  always_ff @(posedge clk) begin
    if (acc_done_q) begin
      mag_tag_q[1]    <= acc_tag_q;
      corr_sp_energy  <= energy_acc_q[0];
      corr_lts_energy <= energy_acc_q[1];
      for (int corr = 0; corr < NumCorr; corr++) begin
        acc_t scaled;
        scaled = acc_q[corr];
        if (corr == CorrCand) begin
          scaled.re = (acc_q[corr].re + AccWidth'(1 << (CandDrop - 1))) >>> CandDrop;
          scaled.im = (acc_q[corr].im + AccWidth'(1 << (CandDrop - 1))) >>> CandDrop;
        end
        abs_q1[corr][0] <= abs_sat(scaled.re);
        abs_q1[corr][1] <= abs_sat(scaled.im);
      end
    end
  end

  // Stage M2: magnitude
  always_ff @(posedge clk) begin
    if (mag_valid_q[1]) begin
      mag_tag_q[2] <= mag_tag_q[1];
      for (int corr = 0; corr < NumCorr; corr++) begin
        mag_q2[corr] <= magnitude(abs_q1[corr][0], abs_q1[corr][1]);
      end
    end
  end

  // Stage M3: square
  always_ff @(posedge clk) begin
    if (mag_valid_q[2]) begin
      mag_tag_q[3] <= mag_tag_q[2];
      for (int corr = 0; corr < NumCorr; corr++) begin
        mag_q3[corr]    <= mag_q2[corr];
        square_q3[corr] <= mag_q2[corr] * mag_q2[corr];
      end
    end
  end

  // Stage M4: threshold
  always_ff @(posedge clk) begin
    if (mag_valid_q[3]) begin
      mag_tag_q[4] <= mag_tag_q[3];
      corr_sp_above <= mag_tag_q[3].sp_ok && (square_q3[CorrSp] >= sp_threshold);
      corr_cand_above <= mag_tag_q[3].sp_ok && (square_q3[CorrCand] >= sp_threshold);
      corr_lts_above <= mag_tag_q[3].lts_ok && (square_q3[CorrLts] >= lts_threshold);
      corr_lts_mag <= mag_tag_q[3].lts_ok ? mag_q3[CorrLts] : '0;
      corr_sp_mag <= mag_tag_q[3].sp_ok ? mag_q3[CorrSp] : '0;
      corr_lts_strong <= mag_tag_q[3].lts_ok &&
          ((2 * MagWidth + 1)'(square_q3[CorrLts]) >= ((2 * MagWidth + 1)'(lts_threshold) << 1));
      corr_sp_strong  <= mag_tag_q[3].sp_ok &&
          ((2 * MagWidth + 1)'(square_q3[CorrSp]) >= ((2 * MagWidth + 1)'(sp_threshold) << 1));
    end
  end

  assign corr_valid = mag_valid_q[4];
  assign corr_index = mag_tag_q[4].index;
  assign corr_shift = mag_tag_q[4].shift;

endmodule
