// Derotator checker

module mgo_derot_chk
  import mgo_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           ing_derot_sample_valid,
    input logic           seq_derot_start,
    input logic           ft_derot_half_scale,
    input logic           derot_x_sample_valid,
    input dsample_t       derot_x_sample,
    input logic           apply_d0,
    input logic           pending_q,
    input logic           first_pending_q,
    input logic     [6:1] valid_q,
    input cplx17_t        hold_value_q,
    input logic           rotate_done,
    input logic           rotate_out_valid,
    input logic     [7:1] release_q,
    input logic     [2:0] stale_q,
    input logic           fft_derot_window_valid,
    input logic           pilot_derot_track_valid
);

  localparam int SampleSlot = 8;
  localparam int MaxInFlight = 4;
  localparam int SumWidth = WideSampleWidth + 1;
  localparam logic [SumWidth-1:0] RailInput = SumWidth'(32762);
  localparam logic [SumWidth-1:0] RailHalf = SumWidth'(65528);

  logic          [3:0] gap_q;
  logic          [2:0] in_flight_q;
  logic                index_seen_q;
  logic                started_q;
  sample_index_t       last_index_q;

  // Events of the previous edge. Every property reads only this cycle and flops that the reset
  // clears, because Verilator keeps a multi-cycle attempt alive across a reset of a gated clock.
  logic                out_valid_q;
  logic                applied_q;
  logic                start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      applied_q   <= 1'b0;
      start_q     <= 1'b0;
    end else begin
      out_valid_q <= derot_x_sample_valid;
      applied_q   <= apply_d0 && !pilot_derot_track_valid;
      start_q     <= seq_derot_start && !ing_derot_sample_valid;
    end
  end

  // Count cycles between strobes and samples in flight. The clock is gated between packets, so the count
  // restarts full at a start, where the cycles of the closed gate cannot be counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q        <= 4'(SampleSlot);
      in_flight_q  <= '0;
      index_seen_q <= 1'b0;
      last_index_q <= '0;
      started_q    <= 1'b0;
    end else begin
      if (ing_derot_sample_valid) begin
        gap_q <= '0;
      end else if (seq_derot_start) begin
        gap_q <= 4'(SampleSlot);
      end else if (gap_q != 4'(SampleSlot)) begin
        gap_q <= gap_q + 4'd1;
      end
      if (seq_derot_start) begin
        in_flight_q <= 3'(ing_derot_sample_valid);
      end else begin
        in_flight_q <= in_flight_q + 3'(ing_derot_sample_valid) - 3'(derot_x_sample_valid);
      end
      if (seq_derot_start) begin
        started_q <= 1'b1;
      end else if (derot_x_sample_valid) begin
        started_q <= 1'b0;
      end
      if (derot_x_sample_valid) begin
        index_seen_q <= 1'b1;
        last_index_q <= derot_x_sample.index;
      end
    end
  end

  // Queue |re| + |im| of every CORDIC input until its result is rounded, and judge there whether the
  // packet's scale lets an output part reach the rail.
  logic [SumWidth-1:0] sum_q[MaxInFlight];
  logic [2:0] sum_count_q;
  logic rail_allowed_q;

  function automatic logic [SumWidth-1:0] part_sum(cplx17_t value);
    logic [WideSampleWidth-1:0] re_mag;
    logic [WideSampleWidth-1:0] im_mag;
    re_mag = value.re[WideSampleWidth-1] ? WideSampleWidth'(-value.re) : WideSampleWidth'(value.re);
    im_mag = value.im[WideSampleWidth-1] ? WideSampleWidth'(-value.im) : WideSampleWidth'(value.im);
    return SumWidth'(re_mag) + SumWidth'(im_mag);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_count_q <= '0;
      rail_allowed_q <= 1'b0;
      for (int entry = 0; entry < MaxInFlight; entry++) begin
        sum_q[entry] <= '0;
      end
    end else begin
      sum_count_q <= sum_count_q + 3'(valid_q[6]) - 3'(rotate_out_valid);
      for (int entry = 0; entry < MaxInFlight; entry++) begin
        if (valid_q[6] && 3'(entry) == sum_count_q - 3'(rotate_out_valid)) begin
          sum_q[entry] <= part_sum(hold_value_q);
        end else if (rotate_out_valid && entry < MaxInFlight - 1) begin
          sum_q[entry] <= sum_q[entry+1];
        end
      end
      if (rotate_out_valid) begin
        rail_allowed_q <= sum_q[0] >= (ft_derot_half_scale ? RailHalf : RailInput);
      end
    end
  end

  a_rail_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_count_q <= 3'(MaxInFlight) && !(rotate_out_valid && sum_count_q == '0))
  else $error("mgo_derot_chk: %0d CORDIC results in flight", sum_count_q);

  a_rail_scale :
  assert property (@(posedge clk) disable iff (!rst_n)
      derot_x_sample_valid && (derot_x_sample.value.re == 16'sh7fff ||
      derot_x_sample.value.re == 16'sh8000 || derot_x_sample.value.im == 16'sh7fff ||
      derot_x_sample.value.im == 16'sh8000) |-> rail_allowed_q)
  else
    $error(
        "mgo_derot_chk: output (%0d, %0d) at the rail of its scale from a smaller input",
        derot_x_sample.value.re,
        derot_x_sample.value.im
    );

  // Input rate
  a_input_rate :
  assert property (@(posedge clk) disable iff (!rst_n) ing_derot_sample_valid |-> gap_q >= 4'(SampleSlot - 1))
  else $error("mgo_derot_chk: input strobes %0d cycles apart", gap_q + 1);

  // One output per input, in order
  a_pipeline_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(valid_q))
  else $error("mgo_derot_chk: two samples in one pipeline slot");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= 3'(MaxInFlight))
  else $error("mgo_derot_chk: %0d samples in flight", in_flight_q);

  a_output_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(derot_x_sample_valid && out_valid_q))
  else $error("mgo_derot_chk: output strobe longer than one cycle");

  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    derot_x_sample_valid && index_seen_q |->
      derot_x_sample.index == last_index_q + 1'b1 || derot_x_sample.index == '0)
  else $error("mgo_derot_chk: index %0d after %0d", derot_x_sample.index, last_index_q);

  // A start drops the samples in flight, so its first output is sample 0
  a_start_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    derot_x_sample_valid && started_q |-> derot_x_sample.index == '0)
  else $error("mgo_derot_chk: first output after a start has index %0d", derot_x_sample.index);

  // The CORDIC result of a sample is read in the cycle of release_q[7] at the latest, so no newer result
  // may arrive while an older one still waits. A sample from before a start may be overwritten, because
  // the closed gate does not count towards its spacing and the sample is dropped anyway.
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stale_q == '0 |-> !(rotate_done && release_q[7:1] != '0))
  else $error("mgo_derot_chk: CORDIC result overwritten before it left");

  a_release_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) stale_q == '0 |-> $onehot0(release_q))
  else $error("mgo_derot_chk: two results waiting for release");

  // Tracking updates apply once, inside a scheduled window
  a_apply_window :
  assert property (@(posedge clk) disable iff (!rst_n) apply_d0 |-> fft_derot_window_valid && pending_q)
  else $error("mgo_derot_chk: tracking update applied outside a window");

  a_apply_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(applied_q && pending_q))
  else $error("mgo_derot_chk: tracking update still pending after it was applied");

  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) !start_q || first_pending_q)
  else $error("mgo_derot_chk: start did not rearm the first sample");

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) derot_x_sample_valid |-> !$isunknown(
      derot_x_sample
  ))
  else $error("mgo_derot_chk: output sample unknown");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pending_q, first_pending_q, valid_q, derot_x_sample_valid}
  ))
  else $error("mgo_derot_chk: control state unknown");

endmodule
