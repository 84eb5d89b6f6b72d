// Candidate tap rotation

module mgo_finetime_taprot
  import mgo_pkg::*;
#(
    parameter int CandTapWidth = 7
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       start,
    input  freq_t                                      delta,
    input  tap_t  [NumTaps-1:0]                        taps,
    output logic                                       done,
    output logic  [NumTaps-1:0][1:0][CandTapWidth-1:0] cand_taps
);

  localparam int TapIndexWidth = $clog2(NumTaps);
  localparam int RotWidth = 12;
  localparam int RotIterations = 12;
  localparam int InputShift = 6;
  localparam int OutputDrop = InputShift - 2;

  typedef struct packed {
    logic                     run;
    logic [TapIndexWidth-1:0] index;
  } rot_tag_t;

  logic                            busy_q;
  logic                            run_q;
  logic        [TapIndexWidth-1:0] issue_q;
  phase_t                          phase_q;
  freq_t                           delta_q;
  logic                            rot_valid;
  logic signed [     RotWidth-1:0] rot_re;
  logic signed [     RotWidth-1:0] rot_im;
  rot_tag_t                        rot_tag;
  logic signed [ CandTapWidth-1:0] rounded_re;
  logic signed [ CandTapWidth-1:0] rounded_im;

  // Issue one tap per cycle with angle i * delta
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      run_q   <= 1'b0;
      issue_q <= '0;
      phase_q <= '0;
      delta_q <= '0;
    end else if (start) begin
      busy_q  <= 1'b1;
      run_q   <= ~run_q;
      issue_q <= '0;
      phase_q <= '0;
      delta_q <= delta;
    end else if (busy_q) begin
      busy_q  <= (issue_q != TapIndexWidth'(NumTaps - 1));
      issue_q <= issue_q + TapIndexWidth'(1);
      phase_q <= phase_q + delta_q;
    end
  end

  mgo_cordic #(
      .DataWidth   (RotWidth),
      .AngleWidth  (AngleWidth),
      .Iterations  (RotIterations),
      .StagesPerReg(1),
      .Vectoring   (1'b0),
      .TagWidth    ($bits(rot_tag_t))
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (busy_q),
      .in_x     (RotWidth'(taps[issue_q].re) <<< InputShift),
      .in_y     (RotWidth'(taps[issue_q].im) <<< InputShift),
      .in_angle (phase_q[PhaseWidth-1-:AngleWidth] + angle_t'(phase_q[PhaseWidth-AngleWidth-1])),
      .in_tag   ({run_q, issue_q}),
      .out_valid(rot_valid),
      .out_x    (rot_re),
      .out_y    (rot_im),
      // The residual angle of a rotation is not used.
      /* verilator lint_off PINCONNECTEMPTY */
      .out_angle(),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_tag  (rot_tag)
  );

  // Store taps at four times the table scale
  assign rounded_re = CandTapWidth'((rot_re + RotWidth'(1 << (OutputDrop - 1))) >>> OutputDrop);
  assign rounded_im = CandTapWidth'((rot_im + RotWidth'(1 << (OutputDrop - 1))) >>> OutputDrop);

  always_ff @(posedge clk) begin
    if (rot_valid) begin
      cand_taps[rot_tag.index][0] <= rounded_re;
      cand_taps[rot_tag.index][1] <= rounded_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= rot_valid && rot_tag.run == run_q && rot_tag.index == TapIndexWidth'(NumTaps - 1);
    end
  end

endmodule
