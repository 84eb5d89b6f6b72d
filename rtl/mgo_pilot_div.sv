// Half count over tone spread, one quotient bit per cycle

module mgo_pilot_div
  import mgo_pilot_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic                             abort,
    input  logic                             clear,
    input  logic        [HalfCountWidth-1:0] half_count,
    input  logic signed [   SpreadWidth-1:0] spread,
    output logic                             div_x_busy,
    output logic                             div_x_valid,
    output logic        [  InvMantWidth-1:0] div_x_mant,
    output logic        [   InvExpWidth-1:0] div_x_exp
);

  localparam int RemWidth = SpreadWidth;
  localparam int DiffWidth = RemWidth + 2;
  localparam int CountWidth = $clog2(InvMantWidth);

  logic                           run_q;
  logic                           first_q;
  logic                           found_q;
  logic        [    RemWidth-1:0] rem_q;
  logic        [InvMantWidth-2:0] quot_q;
  logic        [  CountWidth-1:0] count_q;
  logic        [ InvExpWidth-1:0] exp_q;
  logic        [   DiffWidth-1:0] spread_inverted;
  logic signed [   DiffWidth-1:0] diff;
  logic                           fits;
  logic                           zero;
  logic        [    RemWidth-1:0] rem_d;

  // Trial subtraction of the spread
  assign spread_inverted = ~DiffWidth'(spread);
  assign diff = DiffWidth'(prefix_add(add_word_t'(rem_q), add_word_t'(spread_inverted), 1'b1));
  assign fits = !diff[DiffWidth-1];
  assign rem_d = fits ? RemWidth'(diff) << 1 : rem_q << 1;

  // A spread below the half count, or no half at all, gives a zero quotient
  assign zero = first_q && (half_count == '0 || (fits && diff != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      first_q     <= 1'b0;
      found_q     <= 1'b0;
      rem_q       <= '0;
      quot_q      <= '0;
      count_q     <= '0;
      exp_q       <= '0;
      div_x_valid <= 1'b0;
      div_x_mant  <= '0;
      div_x_exp   <= '0;
    end else if (start || abort || clear || run_q) begin
      // A division cut off by a new pass stays invalid, so the next first pass starts it again
      if (abort) begin
        run_q <= 1'b0;
      end else if (start) begin
        run_q       <= 1'b1;
        first_q     <= 1'b1;
        found_q     <= 1'b0;
        rem_q       <= RemWidth'(half_count);
        count_q     <= '0;
        exp_q       <= '0;
        div_x_valid <= 1'b0;
      end else if (clear) begin
        run_q       <= 1'b0;
        div_x_valid <= 1'b0;
      end else if (zero) begin
        run_q       <= 1'b0;
        div_x_valid <= 1'b1;
        div_x_mant  <= '0;
        div_x_exp   <= '0;
      end else begin
        first_q <= 1'b0;
        rem_q   <= rem_d;

        // Count leading zero bits of the quotient, then take sixteen more bits
        if (!found_q) begin
          found_q <= fits;
          if (!fits) begin
            exp_q <= exp_q + InvExpWidth'(1);
          end
        end else if (count_q == CountWidth'(InvMantWidth - 1)) begin
          run_q       <= 1'b0;
          div_x_valid <= 1'b1;
          div_x_mant  <= {1'b1, quot_q} + InvMantWidth'(fits);
          div_x_exp   <= exp_q;
        end else begin
          quot_q  <= {quot_q[InvMantWidth-3:0], fits};
          count_q <= count_q + CountWidth'(1);
        end
      end
    end
  end

  assign div_x_busy = run_q;

endmodule
