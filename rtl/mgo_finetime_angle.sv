// Fine timing vector angle

module mgo_finetime_angle #(
    parameter int InWidth = 48,
    parameter int VectorLimit = 18,
    parameter int AngleWidth = 20,
    parameter int Iterations = 20
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic signed [        InWidth-1:0] in_re,
    input  logic signed [        InWidth-1:0] in_im,
    output logic                              done,
    output logic                              done_copy,
    output logic signed [     AngleWidth-1:0] angle,
    output logic        [    VectorLimit+1:0] magnitude,
    output logic        [$clog2(InWidth)-1:0] shift
);

  localparam int ShiftWidth = $clog2(InWidth);
  localparam int FracBits = 4;
  localparam int WorkWidth = VectorLimit + 3 + FracBits;
  localparam int AngleGuard = 4;
  localparam int ZWidth = AngleWidth + AngleGuard;
  localparam int StepWidth = $clog2(Iterations);
  localparam real Pi = 3.14159265358979323846;

  typedef logic signed [WorkWidth-1:0] work_t;
  typedef logic signed [ZWidth-1:0] z_t;

  function automatic z_t atan_step(int step);
    return z_t'(longint'($atan(2.0 ** (-step)) / (2.0 * Pi) * (2.0 ** ZWidth) + 0.5));
  endfunction

  // The table covers every value of the step, zero past the last iteration
  z_t atan_table[2**StepWidth];

  for (genvar step = 0; step < 2 ** StepWidth; step++) begin : g_atan
    assign atan_table[step] = (step < Iterations) ? atan_step(step) : '0;
  end

  typedef enum logic [1:0] {
    AnIdle,
    AnLoadRe,
    AnLoadIm,
    AnRotate
  } angle_state_e;

  angle_state_e                  state_q;
  logic signed  [   InWidth-1:0] hold_re_q;
  logic signed  [   InWidth-1:0] hold_im_q;
  logic         [   InWidth-1:0] abs_or;
  logic         [ShiftWidth-1:0] shift_d;
  logic         [ StepWidth-1:0] step_q;
  logic         [ StepWidth-1:0] step_x_q;
  logic         [ StepWidth-1:0] step_y_q;
  logic                          run_x_q;
  logic                          run_y_q;
  work_t                         x_q;
  work_t                         y_q;
  z_t                            z_q;
  work_t                         x_shift;
  work_t                         y_shift;
  work_t                         y_next;
  logic                          down_q;
  logic         [           1:0] pick_re_q;
  logic                          load_x_q;
  logic         [           1:0] load_im_q;
  logic signed  [   InWidth-1:0] norm_in;
  logic signed  [ VectorLimit:0] norm_part;

  // Iterate once per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= AnIdle;
      step_q    <= '0;
      done      <= 1'b0;
      done_copy <= 1'b0;
    end else begin
      if (done) begin
        done <= 1'b0;
      end
      // A second done pulse for half of the loads. It reads its own state, so that synthesis
      // keeps it apart from the first.
      done_copy <= state_q == AnRotate && step_q == StepWidth'(Iterations - 1) && !done_copy;
      unique case (state_q)
        AnIdle: begin
          if (start) begin
            state_q <= AnLoadRe;
          end
        end
        AnLoadRe: state_q <= AnLoadIm;
        AnLoadIm: begin
          state_q <= AnRotate;
          step_q  <= '0;
        end
        AnRotate: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(Iterations - 1)) begin
            state_q <= AnIdle;
            done    <= 1'b1;
          end
        end
        default:  state_q <= AnIdle;
      endcase
    end
  end

  // Find the shift that brings both parts into [-2^VectorLimit, 2^VectorLimit)
  assign abs_or = (in_re[InWidth-1] ? ~in_re : in_re) | (in_im[InWidth-1] ? ~in_im : in_im);

  always_comb begin
    shift_d = '0;
    for (int bit_index = VectorLimit; bit_index < InWidth - 1; bit_index++) begin
      if (abs_or[bit_index]) begin
        shift_d = ShiftWidth'(bit_index - VectorLimit + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_re_q <= '0;
      hold_im_q <= '0;
      shift <= '0;
    end else if (start && state_q == AnIdle) begin
      hold_re_q <= in_re;
      hold_im_q <= in_im;
      shift     <= shift_d;
    end
  end

  // Copies of the load states, so that the state register drives few loads: two copies of the
  // real-part state select one half each of the shifter input, one loads x, and two copies of the
  // imaginary-part state load y and z. Each copy reads its own state, so synthesis keeps them apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_re_q <= '0;
      load_x_q  <= 1'b0;
      load_im_q <= '0;
    end else begin
      for (int copy = 0; copy < 2; copy++) begin
        pick_re_q[copy] <= start && state_q == AnIdle && !pick_re_q[copy];
        load_im_q[copy] <= pick_re_q[copy] && !load_im_q[copy];
      end
      load_x_q <= start && state_q == AnIdle && !load_x_q;
    end
  end

  // One shifter normalizes the real part, then the imaginary part
  assign norm_in = {
    pick_re_q[1] ? hold_re_q[InWidth-1:InWidth/2] : hold_im_q[InWidth-1:InWidth/2],
    pick_re_q[0] ? hold_re_q[InWidth/2-1:0] : hold_im_q[InWidth/2-1:0]
  };
  assign norm_part = (VectorLimit + 1)'(norm_in >>> shift);

  // x and y each have their own copy of the step and of the rotate flag, counting from their own
  // state, so that the state register drives few loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_x_q <= '0;
      step_y_q <= '0;
      run_x_q  <= 1'b0;
      run_y_q  <= 1'b0;
    end else if (load_im_q[1]) begin
      step_x_q <= '0;
      step_y_q <= '0;
      run_x_q  <= 1'b1;
      run_y_q  <= 1'b1;
    end else begin
      if (run_x_q) begin
        step_x_q <= step_x_q + 1'b1;
        run_x_q  <= step_x_q != StepWidth'(Iterations - 1);
      end
      if (run_y_q) begin
        step_y_q <= step_y_q + 1'b1;
        run_y_q  <= step_y_q != StepWidth'(Iterations - 1);
      end
    end
  end

  // Rotate into the right half plane, then drive y to zero
  assign x_shift = x_q >>> step_x_q;
  assign y_shift = y_q >>> step_y_q;

  // The sign of y steers the three registers, so x and z read a copy of it taken with y
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q <= '0;
      y_q <= '0;
      z_q <= '0;
    end else begin
      if (load_x_q) begin
        x_q <= hold_re_q[InWidth-1] ? -(work_t'(norm_part) <<< FracBits) :
            work_t'(norm_part) <<< FracBits;
      end else if (run_x_q) begin
        x_q <= down_q ? x_q - y_shift : x_q + y_shift;
      end
      if (load_im_q[0] || run_y_q) begin
        y_q <= y_next;
      end
      if (load_im_q[1]) begin
        z_q <= hold_re_q[InWidth-1] ? z_t'(1) <<< (ZWidth - 1) : '0;
      end else if (state_q == AnRotate) begin
        z_q <= down_q ? z_q - atan_table[step_q] : z_q + atan_table[step_q];
      end
    end
  end

  always_comb begin
    if (load_im_q[0]) begin
      y_next = hold_re_q[InWidth-1] ? -(work_t'(norm_part) <<< FracBits) : work_t'(norm_part) <<< FracBits;
    end else begin
      y_next = y_q[WorkWidth-1] ? y_q + x_shift : y_q - x_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_q <= '0;
    end else if (load_im_q[0] || run_y_q) begin
      down_q <= y_next[WorkWidth-1];
    end
  end

  // Round the angle and drop the fraction of the magnitude
  assign angle = AngleWidth'((z_q + (z_t'(1) <<< (AngleGuard - 1))) >>> AngleGuard);
  assign magnitude = (VectorLimit + 2)'(x_q >>> FracBits);

endmodule
