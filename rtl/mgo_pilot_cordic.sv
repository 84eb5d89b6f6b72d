// Pilot rotation and vectoring CORDIC

module mgo_pilot_cordic
  import mgo_pilot_pkg::*;
#(
    parameter int Rotations = 16,
    parameter int RotationsPerStage = 3
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      flush,
    input  logic      in_valid,
    input  rot_item_t in_item,
    output logic      out_valid,
    output rot_item_t out_item,
    output logic      cordic_x_busy
);

  // Micro-rotations left over after the last full stage are not registered. They run ahead of the
  // sums and the angle registers, which have time to spare.
  localparam int Stages = Rotations / RotationsPerStage;
  localparam real Pi = 3.14159265358979323846;
  localparam rot_angle_t HalfTurn = {1'b1, {(RotAngleWidth - 1) {1'b0}}};

  // Arc tangent of 2^-step in 2^-20 turn, rounded to nearest
  function automatic rot_angle_t atan_step(int step);
    return rot_angle_t'(longint'($atan(2.0 ** (-step)) / (2.0 * Pi) * (2.0 ** RotAngleWidth)));
  endfunction

  // Add with a carry in
  function automatic rot_word_t add_carry(rot_word_t a, rot_word_t b, logic carry);
    return RotWidth'(prefix_add(add_word_t'(a), add_word_t'(b), carry));
  endfunction

  // Quadrant pre-rotation, negating by one's complement
  function automatic rot_item_t prerotate(rot_item_t item);
    rot_item_t result;
    result = item;
    if (item.tag.vector) begin
      result.z = '0;
      if (item.x[RotWidth-1]) begin
        result.x = ~item.x;
        result.y = ~item.y;
        result.z = HalfTurn;
      end
    end else begin
      result.z = {{2{item.z[RotAngleWidth-1]}}, item.z[RotAngleWidth-3:0]};
      unique case (item.z[RotAngleWidth-1-:2])
        2'b01: begin
          result.x = ~item.y;
          result.y = item.x;
        end
        2'b10: begin
          result.x = item.y;
          result.y = ~item.x;
        end
        default: ;
      endcase
    end
    return result;
  endfunction

  logic entry_valid_q;
  rot_item_t entry_item_q;
  logic [Stages-1:0] stage_valid;

  // Split so that Verilator sees the unregistered steps as a chain, not a loop.
  logic [Rotations:0] chain_valid  /* verilator split_var */;
  rot_item_t chain_item[Rotations+1]  /* verilator split_var */;

  // Entry register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else if (flush || in_valid || entry_valid_q) begin
      entry_valid_q <= in_valid && !flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_item_q <= '0;
    end else if (in_valid) begin
      entry_item_q <= in_item;
    end
  end

  assign chain_valid[0] = entry_valid_q;
  assign chain_item[0]  = prerotate(entry_item_q);

  // Micro-rotations, up means counterclockwise
  for (genvar step = 0; step < Rotations; step++) begin : g_step
    localparam rot_angle_t AtanStep = atan_step(step);
    rot_item_t next_item;
    rot_word_t x_shift;
    rot_word_t y_shift;
    logic      up;

    // Shift in their own statements, because the masks below are unsigned
    assign x_shift = rot_word_t'(chain_item[step].x) >>> step;
    assign y_shift = rot_word_t'(chain_item[step].y) >>> step;
    assign up = chain_item[step].tag.vector ? chain_item[step].y[RotWidth-1] :
        !chain_item[step].z[RotAngleWidth-1];

    always_comb begin
      next_item.tag = chain_item[step].tag;
      next_item.x   = add_carry(chain_item[step].x, y_shift ^ {RotWidth{up}}, up);
      next_item.y   = add_carry(chain_item[step].y, x_shift ^ {RotWidth{!up}}, !up);
      next_item.z   = add_carry(chain_item[step].z, AtanStep ^ {RotAngleWidth{up}}, up);
    end

    if ((step + 1) % RotationsPerStage == 0) begin : g_reg
      localparam int Stage = step / RotationsPerStage;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chain_valid[step+1] <= 1'b0;
        end else if (flush || chain_valid[step] || chain_valid[step+1]) begin
          chain_valid[step+1] <= chain_valid[step] && !flush;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chain_item[step+1] <= '0;
        end else if (chain_valid[step]) begin
          chain_item[step+1] <= next_item;
        end
      end

      assign stage_valid[Stage] = chain_valid[step+1];
    end else begin : g_comb
      assign chain_valid[step+1] = chain_valid[step];
      assign chain_item[step+1]  = next_item;
    end
  end

  assign out_valid     = chain_valid[Rotations];
  assign out_item      = chain_item[Rotations];
  assign cordic_x_busy = entry_valid_q || (|stage_valid);

endmodule
