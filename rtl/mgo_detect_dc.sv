// Detector pre-packet DC estimate

module mgo_detect_dc
  import mgo_pkg::*;
#(
    parameter int BlockLog2 = 9
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  test_en,
    input  logic                  sample_valid,
    input  cplx16_t               sample,
    input  logic                  sample_loud,
    input  logic                  clear,
    input  logic                  busy,
    input  logic                  take,
    input  logic                  gain_busy,
    input  logic    [BlockLog2:0] age_limit,
    input  logic    [        1:0] fresh_shift,
    input  logic    [        3:0] quant_shift,
    output logic                  guard,
    output logic                  reload,
    output logic                  reload_fresh,
    output logic                  taken_block,
    output logic                  step_hold,
    output cplx16_t               fresh,
    output logic                  estimate_valid,
    output cplx16_t               estimate
);

  localparam int CountWidth = BlockLog2;
  localparam int AccWidth = SampleWidth + BlockLog2;
  localparam int AgeWidth = BlockLog2 + 1;
  localparam int LoudLimit = 8;
  localparam int LoudWidth = $clog2(LoudLimit + 1);

  typedef logic signed [AccWidth-1:0] acc_t;

  typedef struct packed {
    acc_t im;
    acc_t re;
  } cplx_acc_t;

  typedef enum logic [2:0] {
    SnapEmpty    = 3'd0,
    SnapYoung    = 3'd1,
    SnapTrusted  = 3'd2,
    SnapRejected = 3'd3,
    SnapLoud     = 3'd4
  } snap_state_e;

  // Block bookkeeping
  logic [CountWidth-1:0] count_q;
  logic guard_q;
  logic reload_q;
  cplx_acc_t acc_q;
  cplx_acc_t acc_next;
  snap_state_e newest_state_q;
  logic older_valid_q;
  logic [LoudWidth-1:0] loud_count_q;
  logic [LoudWidth-1:0] loud_next;
  logic block_loud;
  logic restart;
  logic quiet;
  logic block_end;
  logic store;
  logic [AgeWidth-1:0] age_next;
  logic newest_trusted_next;
  logic block_clk;
  logic snap_clk;

  assign restart = clear || (sample_valid && busy);
  assign quiet = sample_valid && !busy && !clear;
  assign block_end = quiet && count_q == '1;
  assign store = block_end && !guard_q;
  assign age_next = AgeWidth'(count_q) + 1'b1;

  // Count samples above the listen noise floor, which only a signal produces
  assign loud_next = (count_q == '0 ? '0 : loud_count_q) + LoudWidth'(sample_loud);
  assign block_loud = loud_next >= LoudWidth'(LoudLimit);

  // A young snapshot is trusted once the samples after it span a whole detection
  assign newest_trusted_next = newest_state_q == SnapTrusted ||
      (newest_state_q == SnapYoung && age_next >= age_limit);

  mgo_clock_gate u_block_gate (
      .clk    (clk),
      .en     (sample_valid || clear || take),
      .test_en(test_en),
      .gclk   (block_clk)
  );

  mgo_clock_gate u_snap_gate (
      .clk    (clk),
      .en     (store),
      .test_en(test_en),
      .gclk   (snap_clk)
  );

  // Count the block and decide what each snapshot may be used for
  always_ff @(posedge block_clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      guard_q <= 1'b0;
      loud_count_q <= '0;
      newest_state_q <= SnapEmpty;
      older_valid_q <= 1'b0;
    end else if (restart) begin
      count_q <= '0;
      if (sample_valid && busy) begin
        guard_q <= 1'b1;
      end
      if (newest_state_q == SnapYoung) begin
        newest_state_q <= SnapRejected;
      end
    end else if (quiet) begin
      count_q <= count_q + 1'b1;
      loud_count_q <= block_loud ? LoudWidth'(LoudLimit) : loud_next;
      if (store) begin
        newest_state_q <= block_loud ? SnapLoud : SnapYoung;
        if (newest_trusted_next) begin
          older_valid_q <= 1'b1;
        end
      end else if (newest_trusted_next) begin
        newest_state_q <= SnapTrusted;
      end
      if (block_end) begin
        guard_q <= 1'b0;
      end
    end
  end

  // Reload the blocker from a block estimate at the first quiet sample after a take. The blocker's own
  // estimate, handed over when no block exists, holds part of the preamble and is not loaded back.
  logic window_open_q;
  logic fresh_valid_q;
  logic reload_fresh_q;
  logic fresh_ready;

  assign fresh_ready = window_open_q && fresh_valid_q;

  always_ff @(posedge block_clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_q <= 1'b0;
    end else if (take) begin
      reload_q <= estimate_valid || fresh_ready;
    end else if (quiet) begin
      reload_q <= 1'b0;
    end
  end

  assign guard  = guard_q;
  assign reload = quiet && reload_q;

  // Pick the reload source at the take, so that a later fresh mean cannot change it. Note also whether the
  // ingress got a block mean, because only a block mean may be held through a header wait or gain step.
  logic take_clk;
  logic taken_block_q;

  mgo_clock_gate u_take_gate (
      .clk    (clk),
      .en     (take),
      .test_en(test_en),
      .gclk   (take_clk)
  );

  always_ff @(posedge take_clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_fresh_q <= 1'b0;
      taken_block_q  <= 1'b0;
    end else if (take) begin
      reload_fresh_q <= fresh_ready;
      taken_block_q  <= estimate_valid;
    end
  end

  assign reload_fresh = reload_fresh_q;
  assign taken_block  = taken_block_q;

  // Remember a gain step that was busy since the last strobe
  // Set in every busy cycle rather than at a busy strobe: at AGC_TIME.SETTLE 0 the busy time can fall
  // between two strobes, and the next sample is the only one that sees the new removed DC.
  logic step_hold_q;
  logic step_en;
  logic step_clk;

  assign step_en = gain_busy || (sample_valid && step_hold_q);

  mgo_clock_gate u_step_gate (
      .clk    (clk),
      .en     (step_en),
      .test_en(test_en),
      .gclk   (step_clk)
  );

  always_ff @(posedge step_clk or negedge rst_n) begin
    if (!rst_n) begin
      step_hold_q <= 1'b0;
    end else if (step_en) begin
      step_hold_q <= gain_busy;
    end
  end

  // Hold a busy sample in the step and the first one after it
  assign step_hold   = busy && (gain_busy || step_hold_q);

  // Sum the block, starting afresh with its first sample
  assign acc_next.re = (count_q == '0 ? '0 : acc_q.re) + acc_t'(sample.re);
  assign acc_next.im = (count_q == '0 ? '0 : acc_q.im) + acc_t'(sample.im);

  always_ff @(posedge block_clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (quiet) begin
      acc_q <= acc_next;
    end
  end

  // Reload window and fresh mean
  localparam int FreshLog2Min = 4;
  localparam int HalfWidth = SampleWidth + FreshLog2Min + 2;
  localparam int HalvesWidth = AccWidth + 1;

  typedef logic signed [HalfWidth-1:0] half_t;
  typedef logic signed [HalvesWidth-1:0] halves_t;

  logic [2:0] fresh_log2;
  logic [CountWidth-1:0] fresh_last;
  logic [AgeWidth:0] window_length;
  logic window_close;
  logic half_latch;
  logic fresh_latch;
  logic fresh_ok;
  half_t half_re_q;
  half_t half_im_q;
  cplx16_t fresh_q;
  logic window_clk;
  logic half_clk;
  logic fresh_clk;

  assign fresh_log2 = 3'(FreshLog2Min) + 3'(fresh_shift);
  assign fresh_last = (CountWidth'(1) << fresh_log2) - 1'b1;
  assign window_length = {age_limit, 1'b0} > (AgeWidth + 1)'(1 << BlockLog2) ?
      (AgeWidth + 1)'(1 << BlockLog2) : {age_limit, 1'b0};
  assign window_close = quiet && window_open_q && (AgeWidth + 1)'(age_next) >= window_length;
  assign half_latch = quiet && window_open_q && count_q == (fresh_last >> 1);
  assign fresh_latch = quiet && window_open_q && count_q == fresh_last;

  // The two halves of a changed offset agree within the noise, a tail or preamble in one half does not
  function automatic logic halves_agree(acc_t sum, half_t first, logic [2:0] log2,
                                        logic [3:0] shift);
    halves_t difference;
    halves_t magnitude;
    difference = halves_t'(sum) - (halves_t'(first) <<< 1);
    magnitude  = difference < 0 ? -difference : difference;
    return magnitude < (halves_t'(1) <<< (5'(shift) + 5'(log2)));
  endfunction

  function automatic logic signed [SampleWidth-1:0] fresh_mean(acc_t sum, logic [2:0] log2);
    acc_t rounded;
    rounded = sum + (acc_t'(1) <<< (log2 - 3'd1));
    return SampleWidth'(rounded >>> log2);
  endfunction

  assign fresh_ok = halves_agree(
      acc_next.re, half_re_q, fresh_log2, quant_shift
  ) && halves_agree(
      acc_next.im, half_im_q, fresh_log2, quant_shift
  );

  mgo_clock_gate u_window_gate (
      .clk    (clk),
      .en     (reload || window_close || fresh_latch),
      .test_en(test_en),
      .gclk   (window_clk)
  );

  // A reload opens the window and discards the fresh mean
  always_ff @(posedge window_clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= 1'b0;
      fresh_valid_q <= 1'b0;
    end else if (reload) begin
      window_open_q <= 1'b1;
      fresh_valid_q <= 1'b0;
    end else begin
      if (window_close) begin
        window_open_q <= 1'b0;
      end
      if (fresh_latch && fresh_ok) begin
        fresh_valid_q <= 1'b1;
      end
    end
  end

  mgo_clock_gate u_half_gate (
      .clk    (clk),
      .en     (half_latch),
      .test_en(test_en),
      .gclk   (half_clk)
  );

  always_ff @(posedge half_clk or negedge rst_n) begin
    if (!rst_n) begin
      half_re_q <= '0;
      half_im_q <= '0;
    end else if (half_latch) begin
      half_re_q <= HalfWidth'(acc_next.re);
      half_im_q <= HalfWidth'(acc_next.im);
    end
  end

  mgo_clock_gate u_fresh_gate (
      .clk    (clk),
      .en     (fresh_latch && fresh_ok),
      .test_en(test_en),
      .gclk   (fresh_clk)
  );

  always_ff @(posedge fresh_clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (fresh_latch && fresh_ok) begin
      fresh_q.re <= fresh_mean(acc_next.re, fresh_log2);
      fresh_q.im <= fresh_mean(acc_next.im, fresh_log2);
    end
  end

  assign fresh = fresh_q;

  // Keep the rounded means of the last two stored blocks
  function automatic logic signed [SampleWidth-1:0] block_mean(acc_t sum);
    acc_t rounded;
    rounded = sum + acc_t'(1 <<< (BlockLog2 - 1));
    return SampleWidth'(rounded >>> BlockLog2);
  endfunction

  cplx16_t newest_q;
  cplx16_t older_q;

  // Only a trusted snapshot moves to older, so older is always the last trusted one
  always_ff @(posedge snap_clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q  <= '0;
      newest_q <= '0;
    end else begin
      if (store && newest_trusted_next) begin
        older_q <= newest_q;
      end
      if (store) begin
        newest_q.re <= block_mean(acc_next.re);
        newest_q.im <= block_mean(acc_next.im);
      end
    end
  end

  // Prefer a trusted snapshot, newest first, then a quiet one that a trigger came too soon after
  assign estimate_valid = older_valid_q || newest_state_q == SnapTrusted ||
      newest_state_q == SnapYoung || newest_state_q == SnapRejected;
  assign estimate = newest_state_q == SnapTrusted || !older_valid_q ? newest_q : older_q;

endmodule
