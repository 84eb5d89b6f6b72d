// Fine timing gain-step masks and preamble chain

module mgo_finetime_chain
  import mgo_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic              config_due,
    input  logic       [ 7:0] lag,
    input  logic       [ 7:0] det_window,
    input  logic       [11:0] settle,
    input  logic       [15:0] search_timeout,
    input  logic       [ 3:0] sp_groups,
    input  logic       [ 1:0] sp_span_log2,
    input  logic       [ 3:0] lts_groups,
    input  logic       [ 2:0] lts_span_log2,
    input  logic              track,
    input  logic              raw_push,
    input  logic              raw_pop,
    input  logic              raw_flush,
    input  logic       [ 3:0] raw_count,
    input  logic              gain_busy,
    input  logic              flags_valid,
    input  det_flags_t        flags,
    input  logic              res_valid,
    input  logic              confirm,
    output logic              sp_tested_q,
    output logic              lts_tested_q,
    output logic              hidden_q,
    output logic              mask_hold_q,
    output logic              flags_known_q,
    output logic              flags_periodic_q,
    output logic              flags_aperiodic_q,
    output logic              chain_open_q,
    output logic       [15:0] chain_age_q,
    output logic              periodic_near_q,
    output logic              flag_write,
    output logic       [ 3:0] flag_count_q
);

  localparam int RawDepth = 8;
  localparam int FlagDelay = 15;
  localparam int LagMin = 16;
  localparam int LagMax = 128;
  localparam int WindowMax = 128;
  localparam int SettledWidth = 9;
  localparam int AgeWidth = 13;
  localparam int SinceWidth = 9;
  localparam int RunWidth = 7;
  localparam int NearWidth = 8;
  localparam int ClearWidth = 9;

  typedef struct packed {
    logic busy;
    logic overdue;
  } gain_entry_t;

  typedef struct packed {
    logic       seen;
    det_flags_t flags;
  } flag_entry_t;

  // Lengths latched at start
  logic        [SettledWidth-1:0] sp_reach_q;
  logic        [SettledWidth-1:0] lts_reach_q;
  logic        [SettledWidth-1:0] det_reach_q;
  logic        [    AgeWidth-1:0] overdue_len_q;
  logic        [  SinceWidth-1:0] hold_len_q;
  logic        [    RunWidth-1:0] close_len_q;
  logic        [   NearWidth-1:0] near_len_q;
  logic        [  ClearWidth-1:0] clear_len_q;
  logic        [             7:0] lag_clamped;
  logic        [             7:0] window_clamped;

  // Gain and flag queues beside the raw queue
  gain_entry_t                    gain_entry;
  flag_entry_t                    flag_entry;
  gain_entry_t                    gain_queue_head;
  flag_entry_t                    flag_queue_head;
  logic        [             3:0] gain_count;
  logic        [   FlagDelay-1:0] push_delay_q;
  logic        [    AgeWidth-1:0] busy_age_q;
  gain_entry_t                    gain_head;
  flag_entry_t                    flag_head;
  logic                           head_valid;

  // Counts over popped samples and results
  logic        [SettledWidth-1:0] settled_q;
  logic                           tail_overdue_q;
  logic        [  SinceWidth-1:0] hidden_since_q;
  logic        [    RunWidth-1:0] aperiodic_run_q;
  logic                           decide_due;
  logic                           sp_tested_d;
  logic                           hidden_d;
  logic                           flags_known_d;
  logic                           chain_end;
  logic        [   NearWidth-1:0] periodic_since_q;
  logic        [  ClearWidth-1:0] aperiodic_since_q;

  assign lag_clamped = (lag < 8'(LagMin)) ? 8'(LagMin) : (lag > 8'(LagMax)) ? 8'(LagMax) : lag;
  assign window_clamped = (det_window == '0) ? 8'd1 :
      (det_window > 8'(WindowMax)) ? 8'(WindowMax) : det_window;

  // Latch the reaches of both tests, the detector's sums and the hidden stretch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_reach_q    <= '0;
      lts_reach_q   <= '0;
      det_reach_q   <= '0;
      overdue_len_q <= '0;
      hold_len_q    <= '0;
      close_len_q   <= '0;
      near_len_q    <= '0;
      clear_len_q   <= '0;
    end else if (config_due) begin
      sp_reach_q <= SettledWidth'({sp_groups, 3'b000}) + (SettledWidth'(1) << sp_span_log2) -
          SettledWidth'(1);
      lts_reach_q <= SettledWidth'({lts_groups, 3'b000}) + (SettledWidth'(1) << lts_span_log2) -
          SettledWidth'(1);
      det_reach_q <= SettledWidth'(lag_clamped) + SettledWidth'(window_clamped) - SettledWidth'(1);
      overdue_len_q <= AgeWidth'(settle) + AgeWidth'({sp_groups, 3'b000}) +
          (AgeWidth'(1) << sp_span_log2) - AgeWidth'(1);
      hold_len_q <= {lag_clamped, 1'b0} + SinceWidth'(2);
      close_len_q <= RunWidth'((window_clamped + 8'd1) >> 1);
      near_len_q <= lag_clamped;
      clear_len_q <= {lag_clamped, 1'b0};
    end
  end

  // Gain state of each raw sample, with the age of its busy stretch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_age_q <= '0;
    end else if (raw_push) begin
      busy_age_q <= !gain_busy ? '0 : (busy_age_q == '1) ? busy_age_q : busy_age_q + 1'b1;
    end
  end

  // The gain queue pops one cycle after the raw queue, so it holds the raw count plus that pop
  assign gain_entry = '{busy: gain_busy, overdue: gain_busy && busy_age_q >= overdue_len_q};

  mgo_finetime_queue #(
      .Width ($bits(gain_entry_t)),
      .Depth (RawDepth),
      .Follow(1'b1)
  ) u_gain_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (raw_push),
      .pop         (raw_pop),
      .flush       (raw_flush),
      .push_data   (gain_entry),
      .follow_count(raw_count + 4'(raw_pop)),
      .count       (gain_count),
      .head        (gain_queue_head)
  );

  // The detector decides sample n 15 cycles after fine timing strobes it, so the flags of that cycle
  // belong to the sample pushed 15 cycles earlier. A push without its flags (after a detector clear)
  // leaves the entry unseen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_delay_q <= '0;
    end else if (raw_flush) begin
      push_delay_q <= '0;
    end else if (raw_push || push_delay_q != '0) begin
      push_delay_q <= {push_delay_q[FlagDelay-2:0], raw_push};
    end
  end

  assign flag_write = push_delay_q[FlagDelay-1] && !raw_flush;
  assign flag_entry = '{seen: flags_valid, flags: flags};

  mgo_finetime_queue #(
      .Width($bits(flag_entry_t)),
      .Depth(RawDepth)
  ) u_flag_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (flag_write),
      .pop         (raw_pop),
      .flush       (raw_flush),
      .push_data   (flag_entry),
      .follow_count('0),
      .count       (flag_count_q),
      .head        (flag_queue_head)
  );

  assign head_valid = gain_count != '0;
  assign gain_head  = head_valid ? gain_queue_head : '0;
  assign flag_head  = (flag_count_q != '0) ? flag_queue_head : '0;

  // Settled samples before the head and the overdue state of the newest unsettled one. Samples
  // before the start count as settled.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q      <= '1;
      tail_overdue_q <= 1'b0;
    end else if (start) begin
      settled_q      <= '1;
      tail_overdue_q <= 1'b0;
    end else if (raw_pop) begin
      settled_q <= gain_head.busy ? '0 : (settled_q == '1) ? settled_q : settled_q + 1'b1;
      if (gain_head.busy) begin
        tail_overdue_q <= gain_head.overdue;
      end
    end
  end

  // Decide the tests of the next result from the queue heads, well before it arrives
  assign sp_tested_d = !gain_head.busy && settled_q >= sp_reach_q - 1'b1;
  assign hidden_d = !sp_tested_d && !(gain_head.busy ? gain_head.overdue : tail_overdue_q);
  assign decide_due = head_valid || !sp_tested_q || !lts_tested_q || hidden_q || flags_known_q;
  assign flags_known_d = head_valid && flag_head.seen && flag_head.flags.full && !gain_head.busy &&
      settled_q >= det_reach_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_tested_q       <= 1'b1;
      lts_tested_q      <= 1'b1;
      hidden_q          <= 1'b0;
      flags_known_q     <= 1'b0;
      flags_periodic_q  <= 1'b0;
      flags_aperiodic_q <= 1'b0;
    end else if (decide_due) begin
      sp_tested_q <= !head_valid || sp_tested_d;
      lts_tested_q <= !head_valid || (!gain_head.busy && settled_q >= lts_reach_q - 1'b1);
      hidden_q <= head_valid && hidden_d;
      flags_known_q <= flags_known_d;
      flags_periodic_q <= flag_head.flags.periodic;
      flags_aperiodic_q <= flag_head.flags.aperiodic;
    end
  end

  // Results since the last hidden one; the LTS test and NO_LTS wait 2L + 2 results after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hidden_since_q <= '1;
      mask_hold_q    <= 1'b0;
    end else if (start) begin
      hidden_since_q <= '1;
      mask_hold_q    <= 1'b0;
    end else begin
      if (res_valid) begin
        hidden_since_q <= hidden_q ? '0 : (hidden_since_q == '1) ? hidden_since_q :
            hidden_since_q + 1'b1;
      end
      if (decide_due || mask_hold_q) begin
        mask_hold_q <= hidden_q || {1'b0, hidden_since_q} + 1'b1 < {1'b0, hold_len_q};
      end
    end
  end

  // Count results since the newest known periodic and aperiodic flags
  // Both load saturated in the cycle that latches L, as if no flags had been seen. The start itself
  // cannot load them because L is latched one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      periodic_since_q  <= '0;
      aperiodic_since_q <= '0;
    end else if (config_due) begin
      periodic_since_q  <= lag_clamped;
      aperiodic_since_q <= {lag_clamped, 1'b0};
    end else if (res_valid) begin
      periodic_since_q <= (flags_known_q && flags_periodic_q) ? '0 :
          (periodic_since_q >= near_len_q) ? periodic_since_q : periodic_since_q + 1'b1;
      aperiodic_since_q <= (flags_known_q && flags_aperiodic_q) ? '0 :
          (aperiodic_since_q >= clear_len_q) ? aperiodic_since_q : aperiodic_since_q + 1'b1;
    end
  end

  // A later peak needs a periodic result among its last L or no aperiodic one among its last 2L
  // The gate is formed from the head of the next result, whose own flags are not yet counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      periodic_near_q <= 1'b1;
    end else if (decide_due) begin
      periodic_near_q <= (flags_known_d && flag_head.flags.periodic) ||
          {1'b0, periodic_since_q} + 1'b1 < {1'b0, near_len_q} ||
          (!(flags_known_d && flag_head.flags.aperiodic) &&
           {1'b0, aperiodic_since_q} + 1'b1 >= {1'b0, clear_len_q});
    end
  end

  // Chain of short-preamble peaks: open from the confirmation until the detector finds ceil(W/2)
  // aperiodic results in a row, or until SEARCH_TIMEOUT results have passed
  assign chain_end = (flags_known_q && flags_aperiodic_q && aperiodic_run_q + 1'b1 >= close_len_q) ||
      chain_age_q + 16'd2 >= search_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_open_q    <= 1'b0;
      chain_age_q     <= '0;
      aperiodic_run_q <= '0;
    end else if (start) begin
      chain_open_q    <= 1'b0;
      chain_age_q     <= '0;
      aperiodic_run_q <= '0;
    end else if (confirm) begin
      chain_open_q    <= track;
      chain_age_q     <= '0;
      aperiodic_run_q <= '0;
    end else if (res_valid && chain_open_q) begin
      chain_age_q <= chain_age_q + 1'b1;
      if (flags_known_q) begin
        aperiodic_run_q <= flags_aperiodic_q ? aperiodic_run_q + 1'b1 : '0;
      end
      if (chain_end) begin
        chain_open_q <= 1'b0;
      end
    end
  end

endmodule
