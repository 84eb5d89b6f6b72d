// Candidate control mutant miter

module mgo_finetime_cand_miter
  import mgo_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                start,
    input logic                stop,
    input logic                candidate,
    input freq_t               trigger_freq,
    input freq_t               derot_freq,
    input logic  [        3:0] groups,
    input tap_t  [NumTaps-1:0] taps,
    input logic  [        7:0] lag,
    input logic  [        4:0] confirm_periods,
    input logic                front_confirm,
    input logic                res_valid,
    input logic                sp_tested,
    input logic                hidden,
    input logic                cand_valid,
    input logic                cand_above,
    input logic                sp_single,
    input logic                cand_ready
);

  localparam int SampleSlot = 8;

  typedef struct packed {
    logic                     rotate_done;
    tap_t [NumTaps-1:0]       cand_taps;
    logic [FtEnergyWidth-1:0] cand_energy;
    logic                     search;
    logic [15:0]              count_q;
    logic                     confirm;
    logic                     fail;
  } cand_out_t;

  cand_out_t gold_out;
  cand_out_t gate_out;
  logic [15:0] confirm_limit;
  logic [3:0] gap_q;
  logic started_q = 1'b0;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q == rst_n);
  end

  // Take the period and the confirmation count from the configuration rules
  assign confirm_limit = 16'(confirm_periods) * 16'(lag);

  always_comb begin
    assume (lag >= 8'd16 && lag <= 8'd128);
    assume (confirm_periods >= 5'd3);
  end

  // Space the results like the samples of the interface, at least 8 cycles apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= 4'(SampleSlot);
    end else if (res_valid) begin
      gap_q <= '0;
    end else if (gap_q != 4'(SampleSlot)) begin
      gap_q <= gap_q + 4'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!res_valid || gap_q >= 4'(SampleSlot - 1));
    end
  end

  // Run the original and the mutated unit on the same inputs
  mgo_finetime_cand gold (
      .clk,
      .rst_n,
      .start,
      .stop,
      .candidate,
      .trigger_freq,
      .derot_freq,
      .groups,
      .taps,
      .lag,
      .confirm_limit,
      .front_confirm,
      .res_valid,
      .sp_tested,
      .hidden,
      .cand_valid,
      .cand_above,
      .sp_single,
      .cand_ready,
      .rotate_done(gold_out.rotate_done),
      .cand_taps  (gold_out.cand_taps),
      .cand_energy(gold_out.cand_energy),
      .search     (gold_out.search),
      .count_q    (gold_out.count_q),
      .confirm    (gold_out.confirm),
      .fail       (gold_out.fail)
  );

  mgo_finetime_cand_gate gate (
      .clk,
      .rst_n,
      .start,
      .stop,
      .candidate,
      .trigger_freq,
      .derot_freq,
      .groups,
      .taps,
      .lag,
      .confirm_limit,
      .front_confirm,
      .res_valid,
      .sp_tested,
      .hidden,
      .cand_valid,
      .cand_above,
      .sp_single,
      .cand_ready,
      .rotate_done(gate_out.rotate_done),
      .cand_taps  (gate_out.cand_taps),
      .cand_energy(gate_out.cand_energy),
      .search     (gate_out.search),
      .count_q    (gate_out.count_q),
      .confirm    (gate_out.confirm),
      .fail       (gate_out.fail)
  );

  // Compare every output
  always_comb begin
    if (rst_n) begin
      assert (gold_out == gate_out);
    end
  end

  // Induction invariants, asserted like the outputs
  always_comb begin
    if (rst_n) begin
      assert (gold.state_q == gate.state_q);
      assert (gold.slot_q == gate.slot_q);
      assert (gold.hits_q == gate.hits_q);
`ifdef MUTANT_M80
      assert (gold.settled_q == gate.settled_q);
      // The partner bits differ only away from a result of the search
      assert (!gold.search || gap_q == '0 || gold.partner_q == gate.partner_q);
`elsif MUTANT_M83
      assert (gold.partner_q == gate.partner_q);
      // The mutated count from zero stays at or above the result count until it saturates
      assert (gold.settled_q == gate.settled_q ||
              (gold.settled_q == '1 && (gate.settled_q == '1 || gold.count_q <= 16'(gate.settled_q))));
`endif
    end
  end

endmodule

// Tap rotation of the mutated side, shared with the original side
//
// The rows of this miter leave the tap rotation alone and its inputs are the unit's own, so the
// mutated side reads the original side's results. Two copies would leave the solver to prove two
// copies of the rotation's multipliers equal. The inputs of both instances are asserted equal.
module mgo_finetime_taprot_shared
  import mgo_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  freq_t                     trigger_freq,
    input  freq_t                     derot_freq,
    input  logic  [              3:0] groups,
    input  tap_t  [      NumTaps-1:0] taps,
    output logic                      done,
    output tap_t  [      NumTaps-1:0] cand_taps,
    output logic  [FtEnergyWidth-1:0] cand_energy
);

  assign done = mgo_finetime_cand_miter.gold.u_taprot.done;
  assign cand_taps = mgo_finetime_cand_miter.gold.u_taprot.cand_taps;
  assign cand_energy = mgo_finetime_cand_miter.gold.u_taprot.cand_energy;

  always_comb begin
    assert (rst_n == mgo_finetime_cand_miter.gold.u_taprot.rst_n);
    assert (start == mgo_finetime_cand_miter.gold.u_taprot.start);
    assert (trigger_freq == mgo_finetime_cand_miter.gold.u_taprot.trigger_freq);
    assert (derot_freq == mgo_finetime_cand_miter.gold.u_taprot.derot_freq);
    assert (groups == mgo_finetime_cand_miter.gold.u_taprot.groups);
    assert (taps == mgo_finetime_cand_miter.gold.u_taprot.taps);
  end

endmodule
