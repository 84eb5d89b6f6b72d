// Fine timing correlator array

module mgo_finetime_array
  import mgo_pkg::*;
#(
    parameter int QWidth   = 12,
    parameter int NumLanes = 8,
    parameter int AccWidth = 22
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    input  logic                                        fetch_start,
    input  logic                                        energy_load,
    input  logic        [         2:0]                  energy_row,
    input  logic        [NumLanes-1:0][1:0][QWidth-1:0] lane_sample,
    input  logic                                        use_cand,
    input  logic        [NumLanes-1:0][3:0]             groups,
    input  tap_t        [ NumTaps-1:0]                  main_taps,
    input  tap_t        [ NumTaps-1:0]                  cand_taps,
    output tap_t        [NumLanes-1:0]                  lane_tap,
    output logic signed [AccWidth-1:0]                  acc_re,
    output logic signed [AccWidth-1:0]                  acc_im
);

  localparam int NumSlots = NumTaps / NumLanes;
  localparam int SlotWidth = $clog2(NumSlots);
  localparam int PpWidth = QWidth + 1;
  localparam int NumRows = 4 * NumLanes + 1;

  typedef logic [AccWidth-1:0] row_t;

  // Booth digit controls of one tap part, digit 0 from bits 1:0, digit 1 from bits 3:1
  typedef struct packed {
    logic one;
    logic two;
    logic neg;
  } digit_t;

  function automatic digit_t booth_digit(logic [2:0] bits);
    digit_t digit;
    digit.one = bits[1] ^ bits[0];
    digit.two = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
    digit.neg = bits[2];
    return digit;
  endfunction

  // Partial product in ones' complement with the sign bit inverted. The +1 of a negation and the
  // sign offset are added through the correction row.
  function automatic logic [PpWidth-1:0] partial(logic signed [QWidth-1:0] value, digit_t digit,
                                                 logic negate);
    logic [PpWidth-1:0] magnitude;
    logic [PpWidth-1:0] product;
    magnitude = ({PpWidth{digit.one}} & PpWidth'(value)) |
        ({PpWidth{digit.two}} & (PpWidth'(value) << 1));
    product = magnitude ^ {PpWidth{digit.neg ^ negate}};
    return {~product[PpWidth-1], product[PpWidth-2:0]};
  endfunction

  // Reduce rows three to two until two remain
  function automatic void reduce_rows(input row_t rows_in[NumRows], output row_t sum_row,
                                      output row_t carry_row);
    row_t rows  [NumRows];
    int   count;
    rows  = rows_in;
    count = NumRows;
    while (count > 2) begin
      int kept;
      kept = 0;
      for (int index = 0; index + 2 < count; index += 3) begin
        row_t a;
        row_t b;
        row_t c;
        a            = rows[index];
        b            = rows[index+1];
        c            = rows[index+2];
        rows[kept]   = a ^ b ^ c;
        rows[kept+1] = ((a & b) | (a & c) | (b & c)) << 1;
        kept         = kept + 2;
      end
      for (int index = count - (count % 3); index < count; index++) begin
        rows[kept] = rows[index];
        kept       = kept + 1;
      end
      count = kept;
    end
    sum_row   = rows[0];
    carry_row = rows[1];
  endfunction

  // Every partial product row carries -2^(PpWidth-1) at its shift
  localparam row_t SignOffset = row_t'(-(2 * NumLanes * ((1 << (PpWidth - 1)) + (1 << (PpWidth + 1)))));

  logic [NumLanes-1:0]                fetch_run_q;
  tap_t [NumLanes-1:0]                tap_d;
  row_t                               fix_re_d;
  row_t                               fix_im_d;
  row_t                               fix_re_q;
  row_t                               fix_im_q;
  logic [NumLanes-1:0][SlotWidth-1:0] fetch_slot_q;
  logic                               exec_run_q;
  logic                               exec_first_q;
  logic                               sum_run_q;
  logic                               sum_first_q;
  logic [         1:0][ AccWidth-1:0] part_re_q;
  logic [         1:0][ AccWidth-1:0] part_im_q;

  // Each lane counts its own slots one cycle ahead of the products, which keeps every select
  // to one lane's taps and stops synthesis from merging the counters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_run_q  <= '0;
      fetch_slot_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (start || fetch_start) begin
          fetch_run_q[lane]  <= fetch_start && !start;
          fetch_slot_q[lane] <= '0;
        end else if (fetch_run_q[lane]) begin
          fetch_run_q[lane]  <= fetch_slot_q[lane] != SlotWidth'(NumSlots - 1);
          fetch_slot_q[lane] <= fetch_slot_q[lane] + 1'b1;
        end else if (energy_load) begin
          fetch_slot_q[lane] <= energy_row;
        end
      end
    end
  end

  // Fetch the taps of the slot, right-aligned to the newest positions
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [3:0] row;
      row = {1'b0, fetch_slot_q[lane]} + groups[lane] - 4'(NumSlots);
      tap_d[lane] = '0;
      if (!row[3]) begin
        tap_d[lane] = use_cand ? cand_taps[NumLanes*row[2:0]+lane] : main_taps[NumLanes*row[2:0]+lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_tap <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (fetch_run_q[lane] || energy_load) begin
          lane_tap[lane] <= tap_d[lane];
        end
      end
    end
  end

  // The sign offsets of the rows and the +1 of every negated product depend on the taps alone, so
  // their sums are formed with the fetch.
  always_comb begin
    fix_re_d = SignOffset;
    fix_im_d = SignOffset;
    for (int lane = 0; lane < NumLanes; lane++) begin
      fix_re_d = fix_re_d + row_t'(tap_d[lane].re[1]) + (row_t'(tap_d[lane].re[3]) << 2) +
          row_t'(tap_d[lane].im[1]) + (row_t'(tap_d[lane].im[3]) << 2);
      fix_im_d = fix_im_d + row_t'(tap_d[lane].re[1]) + (row_t'(tap_d[lane].re[3]) << 2) +
          row_t'(!tap_d[lane].im[1]) + (row_t'(!tap_d[lane].im[3]) << 2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_re_q <= '0;
      fix_im_q <= '0;
    end else if (fetch_run_q[0]) begin
      fix_re_q <= fix_re_d;
      fix_im_q <= fix_im_d;
    end
  end

  // Run the products in the cycle after each fetch and accumulate in the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_run_q   <= 1'b0;
      exec_first_q <= 1'b0;
      sum_run_q    <= 1'b0;
      sum_first_q  <= 1'b0;
    end else if (fetch_run_q[0] || exec_run_q || sum_run_q) begin
      exec_run_q   <= fetch_run_q[0];
      exec_first_q <= fetch_run_q[0] && fetch_slot_q[0] == '0;
      sum_run_q    <= exec_run_q;
      sum_first_q  <= exec_first_q;
    end
  end

  // Form the slot sum
  logic [1:0][AccWidth-1:0] slot_re;
  logic [1:0][AccWidth-1:0] slot_im;

  always_comb begin
    row_t rows_re[NumRows];
    row_t rows_im[NumRows];
    row_t sum_row;
    row_t carry_row;
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic signed [QWidth-1:0] sample_re;
      logic signed [QWidth-1:0] sample_im;
      digit_t                   re_low;
      digit_t                   re_high;
      digit_t                   im_low;
      digit_t                   im_high;
      sample_re = lane_sample[lane][0];
      sample_im = lane_sample[lane][1];
      re_low = booth_digit({lane_tap[lane].re[1:0], 1'b0});
      re_high = booth_digit(lane_tap[lane].re[3:1]);
      im_low = booth_digit({lane_tap[lane].im[1:0], 1'b0});
      im_high = booth_digit(lane_tap[lane].im[3:1]);

      // Real part, v_re t_re + v_im t_im
      rows_re[4*lane] = row_t'(partial(sample_re, re_low, 1'b0));
      rows_re[4*lane+1] = row_t'(partial(sample_re, re_high, 1'b0)) << 2;
      rows_re[4*lane+2] = row_t'(partial(sample_im, im_low, 1'b0));
      rows_re[4*lane+3] = row_t'(partial(sample_im, im_high, 1'b0)) << 2;

      // Imaginary part, v_im t_re - v_re t_im
      rows_im[4*lane] = row_t'(partial(sample_im, re_low, 1'b0));
      rows_im[4*lane+1] = row_t'(partial(sample_im, re_high, 1'b0)) << 2;
      rows_im[4*lane+2] = row_t'(partial(sample_re, im_low, 1'b1));
      rows_im[4*lane+3] = row_t'(partial(sample_re, im_high, 1'b1)) << 2;
    end
    rows_re[4*NumLanes] = fix_re_q;
    rows_im[4*NumLanes] = fix_im_q;
    reduce_rows(rows_re, sum_row, carry_row);
    slot_re = {carry_row, sum_row};
    reduce_rows(rows_im, sum_row, carry_row);
    slot_im = {carry_row, sum_row};
  end

  // Keep the slot sum in carry-save form for one stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_re_q <= '0;
      part_im_q <= '0;
    end else if (exec_run_q) begin
      part_re_q <= slot_re;
      part_im_q <= slot_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re <= '0;
      acc_im <= '0;
    end else if (sum_run_q) begin
      acc_re <= (sum_first_q ? '0 : acc_re) + part_re_q[0] + part_re_q[1];
      acc_im <= (sum_first_q ? '0 : acc_im) + part_im_q[0] + part_im_q[1];
    end
  end

endmodule
