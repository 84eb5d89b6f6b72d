// Pilot tracking definitions

package mgo_pilot_pkg;

  import mgo_pkg::*;

  // Rotator words: pilots enter at four times their value, angles in 2^-20 turn
  localparam int RotWidth = 20;
  localparam int RotInWidth = 18;
  localparam int RotAngleWidth = 20;
  localparam int RotAngleShift = PhaseWidth - RotAngleWidth;

  // Pilot sums and their tone spread
  localparam int SumWidth = RotWidth + 7;
  localparam int HalfCountWidth = 7;
  localparam int SpreadWidth = ToneIndexWidth + HalfCountWidth;

  // Shared multiplier and its round-shift
  localparam int MulBWidth = 17;
  localparam int ProductWidth = 41;
  localparam int ShiftWidth = 5;
  localparam int InvMantWidth = 16;
  localparam int InvExpWidth = 5;

  // Widest adder, the round-shift increment
  localparam int AddWidth = PhaseWidth + 1;

  typedef logic [AddWidth-1:0] add_word_t;
  typedef logic signed [RotWidth-1:0] rot_word_t;
  typedef logic signed [RotAngleWidth-1:0] rot_angle_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [MulBWidth-1:0] mul_b_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  // Rotator item, tagged with its sum, the last pilot of a pass and its mode
  typedef struct packed {
    logic lower;
    logic upper;
    logic last;
    logic vector;
  } rot_tag_t;

  typedef struct packed {
    rot_word_t  x;
    rot_word_t  y;
    rot_angle_t z;
    rot_tag_t   tag;
  } rot_item_t;

  // Window adjustment decided by the timing loop
  typedef struct packed {
    logic active;
    logic late;
  } adjust_t;

  // Brent-Kung prefix adder with a carry in. The flow maps the + operator to Kogge-Stone, which
  // is twice the size and faster than these paths need. Upper bits left unused are removed.
  function automatic add_word_t prefix_add(add_word_t a, add_word_t b, logic carry);
    logic      [AddWidth:0] generate_bits;
    logic      [AddWidth:0] propagate_bits;
    add_word_t              half_sum;
    half_sum       = a ^ b;
    generate_bits  = {a & b, carry};
    propagate_bits = {half_sum, 1'b0};
    for (int span = 1; span <= AddWidth; span = span * 2) begin
      for (int i = 2 * span - 1; i <= AddWidth; i = i + 2 * span) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    for (int span = 2 ** ($clog2(AddWidth + 1) - 1); span >= 1; span = span / 2) begin
      for (int i = 3 * span - 1; i <= AddWidth; i = i + 2 * span) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return half_sum ^ generate_bits[AddWidth-1:0];
  endfunction

endpackage
