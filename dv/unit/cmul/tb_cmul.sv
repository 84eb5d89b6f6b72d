// Complex multiplier testbench
module tb_cmul;

  localparam int NumVectors = 200000;
  localparam int TagWidth = 20;
  localparam int WatchdogCycles = 4 * NumVectors;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic signed [15:0] a_re, a_im, b_re, b_im;
  logic signed [17:0] wide_a_re, wide_a_im;
  logic signed [11:0] wide_b_re, wide_b_im;
  logic [TagWidth-1:0] in_tag;

  typedef struct {
    longint re;
    longint im;
    int tag;
  } result_t;

  result_t expected_plain[$];
  result_t expected_conj[$];
  result_t expected_wide[$];
  int errors = 0;
  int checked = 0;
  int sent = 0;
  int saturated = 0;
  int cycle = 0;

  always #5 clk = !clk;

  // Devices under test
  logic out_valid_plain, out_valid_conj, out_valid_wide;
  logic signed [15:0] p_re_plain, p_im_plain, p_re_conj, p_im_conj;
  logic signed [19:0] p_re_wide, p_im_wide;
  logic [TagWidth-1:0] out_tag_plain, out_tag_conj, out_tag_wide;

  mgo_cmul #(
      .TagWidth(TagWidth)
  ) u_plain (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a_re     (a_re),
      .a_im     (a_im),
      .b_re     (b_re),
      .b_im     (b_im),
      .in_tag   (in_tag),
      .out_valid(out_valid_plain),
      .p_re     (p_re_plain),
      .p_im     (p_im_plain),
      .out_tag  (out_tag_plain)
  );

  mgo_cmul #(
      .ConjB   (1),
      .TagWidth(TagWidth)
  ) u_conj (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a_re     (a_re),
      .a_im     (a_im),
      .b_re     (b_re),
      .b_im     (b_im),
      .in_tag   (in_tag),
      .out_valid(out_valid_conj),
      .p_re     (p_re_conj),
      .p_im     (p_im_conj),
      .out_tag  (out_tag_conj)
  );

  mgo_cmul #(
      .AWidth  (18),
      .BWidth  (12),
      .OutWidth(20),
      .Shift   (8),
      .ConjB   (1),
      .TagWidth(TagWidth)
  ) u_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a_re     (wide_a_re),
      .a_im     (wide_a_im),
      .b_re     (wide_b_re),
      .b_im     (wide_b_im),
      .in_tag   (in_tag),
      .out_valid(out_valid_wide),
      .p_re     (p_re_wide),
      .p_im     (p_im_wide),
      .out_tag  (out_tag_wide)
  );

  // Golden model
  function automatic longint shift_round_saturate(longint value, int shift, int width);
    longint rounded = (shift > 0) ? ((value + (64'sd1 <<< (shift - 1))) >>> shift) : value;
    longint max_value = (64'sd1 <<< (width - 1)) - 1;
    longint min_value = -(64'sd1 <<< (width - 1));
    if (rounded > max_value) return max_value;
    if (rounded < min_value) return min_value;
    return rounded;
  endfunction

  function automatic result_t model(longint ar, longint ai, longint br, longint bi, bit conj,
                                    int shift, int width, int tag);
    result_t result;
    longint  bi_used = conj ? -bi : bi;
    result.re  = shift_round_saturate(ar * br - ai * bi_used, shift, width);
    result.im  = shift_round_saturate(ar * bi_used + ai * br, shift, width);
    result.tag = tag;
    return result;
  endfunction

  function automatic longint pick(int width);
    int choice = $urandom_range(0, 9);
    longint max_value = (64'sd1 <<< (width - 1)) - 1;
    case (choice)
      0: return -max_value - 1;
      1: return max_value;
      2: return 0;
      3: return -max_value;
      default: return longint'($signed($urandom)) >>> (32 - width);
    endcase
  endfunction

  // Check outputs
  task automatic compare(input string name, ref result_t expected[$], input logic signed [31:0] re,
                         logic signed [31:0] im, int tag, int width);
    result_t want;
    if (expected.size() == 0) begin
      $display("FAIL cmul: %s output without input", name);
      $fatal(1);
    end
    want = expected.pop_front();
    if (longint'(re) != want.re || longint'(im) != want.im || tag != want.tag) begin
      errors++;
      if (errors < 10) begin
        $display("mismatch %s tag %0d: got (%0d, %0d) tag %0d, want (%0d, %0d)", name, want.tag,
                 re, im, tag, want.re, want.im);
      end
    end
    if (want.re == (64'sd1 <<< (width - 1)) - 1 || want.im == (64'sd1 <<< (width - 1)) - 1 ||
        want.re == -(64'sd1 <<< (width - 1)) || want.im == -(64'sd1 <<< (width - 1))) begin
      saturated++;
    end
    checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid_plain) begin
      compare("plain", expected_plain, 32'(p_re_plain), 32'(p_im_plain), int'(out_tag_plain), 16);
    end
    if (rst_n && out_valid_conj) begin
      compare("conj", expected_conj, 32'(p_re_conj), 32'(p_im_conj), int'(out_tag_conj), 16);
    end
    if (rst_n && out_valid_wide) begin
      compare("wide", expected_wide, 32'(p_re_wide), 32'(p_im_wide), int'(out_tag_wide), 20);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL cmul: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Stimulus
  initial begin
    in_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    while (sent < NumVectors) begin
      @(negedge clk);
      in_valid = $urandom_range(0, 3) != 0;
      a_re = 16'(pick(16));
      a_im = 16'(pick(16));
      b_re = 16'(pick(16));
      b_im = 16'(pick(16));
      wide_a_re = 18'(pick(18));
      wide_a_im = 18'(pick(18));
      wide_b_re = 12'(pick(12));
      wide_b_im = 12'(pick(12));
      in_tag = TagWidth'(sent);
      if (in_valid) begin
        expected_plain.push_back(
            model(longint'(a_re), longint'(a_im), longint'(b_re), longint'(b_im), 0, 15, 16, sent));
        expected_conj.push_back(
            model(longint'(a_re), longint'(a_im), longint'(b_re), longint'(b_im), 1, 15, 16, sent));
        expected_wide.push_back(model(
                                longint'(wide_a_re),
                                longint'(wide_a_im),
                                longint'(wide_b_re),
                                longint'(wide_b_im),
                                1,
                                8,
                                20,
                                sent
                                ));
        sent++;
        if (sent % 50000 == 0) $display("sent %0d vectors, checked %0d results", sent, checked);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(posedge clk);
    $display("checked %0d results, %0d with a saturated part, %0d mismatches", checked, saturated,
             errors);
    if (errors != 0) begin
      $display("FAIL cmul: %0d mismatches", errors);
      $fatal(1);
    end
    if (checked != 3 * NumVectors || saturated == 0) begin
      $display("FAIL cmul: checked %0d of %0d, %0d saturated", checked, 3 * NumVectors, saturated);
      $fatal(1);
    end
    $display("PASS cmul");
    $finish;
  end

endmodule
