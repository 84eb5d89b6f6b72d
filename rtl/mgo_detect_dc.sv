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
    input  logic    [BlockLog2:0] age_limit,
    output logic                  guard,
    output logic                  reload,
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
  always_ff @(posedge block_clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_q <= 1'b0;
    end else if (take) begin
      reload_q <= estimate_valid;
    end else if (quiet) begin
      reload_q <= 1'b0;
    end
  end

  assign guard = guard_q;
  assign reload = quiet && reload_q;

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
