// Preemption candidate control

module mgo_finetime_cand
  import mgo_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      stop,
    input  logic                      candidate,
    input  freq_t                     trigger_freq,
    input  freq_t                     derot_freq,
    input  logic  [              3:0] groups,
    input  tap_t  [      NumTaps-1:0] taps,
    input  logic  [              7:0] lag,
    input  logic  [             15:0] confirm_limit,
    input  logic                      front_confirm,
    input  logic                      res_valid,
    input  logic                      sp_tested,
    input  logic                      hidden,
    input  logic                      cand_valid,
    input  logic                      cand_above,
    input  logic                      sp_single,
    input  logic                      cand_ready,
    output logic                      rotate_done,
    output tap_t  [      NumTaps-1:0] cand_taps,
    output logic  [FtEnergyWidth-1:0] cand_energy,
    output logic                      search,
    output logic  [             15:0] count_q,
    output logic                      confirm,
    output logic                      fail
);

  localparam int LagMax = 128;
  localparam int SlotWidth = $clog2(LagMax);
  localparam int SettledWidth = $clog2(2 * LagMax + 2);

  typedef enum logic [1:0] {
    CandIdle,
    CandRotate,
    CandLoad,
    CandSearch
  } cand_state_e;

  cand_state_e                    state_q;
  logic        [      LagMax-1:0] hits_q;
  logic        [   SlotWidth-1:0] slot_q;
  logic                           slot_last;
  logic                           partner_q;
  logic        [SettledWidth-1:0] settled_q;
  logic                           active;
  logic                           hit;
  logic                           pair;
  logic        [            15:0] count_next;
  logic                           count_done;
  logic                           settled;

  assign active = state_q != CandIdle;
  assign search = state_q == CandSearch;

  // Rotate the taps by the new trigger's offset
  mgo_finetime_taprot u_taprot (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (candidate),
      .trigger_freq(trigger_freq),
      .derot_freq  (derot_freq),
      .groups      (groups),
      .taps        (taps),
      .done        (rotate_done),
      .cand_taps   (cand_taps),
      .cand_energy (cand_energy)
  );

  // Leave a sample to the front packet's own short-preamble result before its confirmation
  assign hit = search && cand_valid && cand_above && !(front_confirm && sp_single);
  assign pair = res_valid && hit && partner_q;

  // Move one slot per result, every result since the pulse
  assign slot_last = {1'b0, slot_q} == lag - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (candidate || (res_valid && active)) begin
      slot_q <= (candidate || slot_last) ? '0 : slot_q + 1'b1;
    end
  end

  // Record each result's hit over the last L results
  for (genvar index = 0; index < LagMax; index++) begin : g_hits
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hits_q[index] <= 1'b0;
      end else if (candidate || (res_valid && active && slot_q == SlotWidth'(index))) begin
        hits_q[index] <= !candidate && hit;
      end
    end
  end

  // Fetch the result of L results earlier between results, which are at least 8 cycles apart, so
  // that the wide select stays off the result cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_q <= 1'b0;
    end else if (active && !res_valid) begin
      partner_q <= hits_q[slot_q];
    end
  end

  // Count tested results since the last untested one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '1;
    end else if (candidate) begin
      settled_q <= '1;
    end else if (res_valid && active) begin
      settled_q <= !sp_tested ? '0 : (settled_q == '1) ? settled_q : settled_q + 1'b1;
    end
  end

  // A step cuts the window into parts that cannot pair, so the fail waits for 2L + 1 results after it
  assign settled = sp_tested && settled_q >= {lag, 1'b0};
  assign count_next = (!hidden && count_q != '1) ? count_q + 1'b1 : count_q;
  assign count_done = count_next >= confirm_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CandIdle;
      count_q <= '0;
      confirm <= 1'b0;
      fail    <= 1'b0;
    end else begin
      confirm <= 1'b0;
      fail    <= 1'b0;
      if (candidate) begin
        state_q <= CandRotate;
        count_q <= '0;
      end else if (start || stop) begin
        state_q <= CandIdle;
      end else if (active) begin
        if (state_q == CandRotate && rotate_done) begin
          state_q <= CandLoad;
        end else if (state_q == CandLoad && cand_ready) begin
          state_q <= CandSearch;
        end
        if (pair) begin
          state_q <= CandIdle;
          confirm <= 1'b1;
        end else if (res_valid) begin
          count_q <= count_next;
          if (count_done && settled) begin
            state_q <= CandIdle;
            fail    <= 1'b1;
          end
        end
      end
    end
  end

endmodule
