// Derotator

module mgo_derot
  import mgo_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          ing_derot_sample_valid,
    input  cplx17_t       ing_derot_sample,
    input  logic          seq_derot_start,
    input  pkt_id_t       seq_derot_pkt,
    input  logic          seq_derot_coarse_load,
    input  freq_t         seq_derot_coarse_freq,
    input  logic          ft_derot_fine_valid,
    input  freq_t         ft_derot_fine_freq,
    input  logic          pilot_derot_track_valid,
    input  pkt_id_t       pilot_derot_track_pkt,
    input  freq_t         pilot_derot_track_freq,
    input  phase_t        pilot_derot_track_phase,
    input  logic          fft_derot_window_valid,
    input  sample_index_t fft_derot_window_start,
    input  logic          ft_derot_half_scale,
    output logic          derot_x_sample_valid,
    output dsample_t      derot_x_sample,
    output freq_t         derot_x_freq
);

  localparam int FlightWidth = 3;
  localparam int ReleaseDelay = 7;
  localparam logic signed [SampleWidth-1:0] PartMax = 16'sh7fff;
  localparam logic signed [SampleWidth-1:0] PartMin = 16'sh8000;

  // Frequency terms
  freq_t                           coarse_q;
  freq_t                           fine_q;
  freq_t                           track_q;
  pkt_id_t                         pkt_q;

  // Pending tracking update
  logic                            pending_q;
  freq_t                           pending_freq_q;
  phase_t                          pending_phase_q;

  // Packet sample count
  logic                            first_pending_q;
  sample_index_t                   count_q;

  // Sample pipeline
  logic                            apply_d0;
  logic                            first_d0;
  sample_index_t                   index_d0;
  logic          [            6:1] valid_q;
  logic                            hold_first_q;
  cplx17_t                         hold_value_q;
  phase_t                          hold_phase_add_q;
  logic                            first_q4;
  freq_t                           sum_q2;
  freq_t                           track_q2;
  freq_t                           freq_q3;
  phase_t                          step_q4;
  phase_t                          acc_q;
  angle_t                          rotate_angle_d6;
  logic                            rotate_done;
  rotated_t                        rotate_value;
  logic          [ ReleaseDelay:1] release_q;
  logic                            rotate_out_valid;
  sample_index_t                   out_count_q;
  logic                            out_valid_q;
  dsample_t                        out_sample_q;

  // Samples in flight, and those left from before a start
  logic          [FlightWidth-1:0] in_flight_q;
  logic          [FlightWidth-1:0] stale_q;

  // Index and tracking decision at the input strobe
  assign first_d0 = seq_derot_start | first_pending_q;
  assign index_d0 = seq_derot_start ? '0 : count_q;
  assign apply_d0 = ing_derot_sample_valid && pending_q && !seq_derot_start &&
      fft_derot_window_valid && (index_d0 == fft_derot_window_start);

  // Count samples of the packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending_q <= 1'b1;
      count_q         <= '0;
      pkt_q           <= '0;
    end else begin
      if (seq_derot_start) begin
        pkt_q <= seq_derot_pkt;
      end
      if (seq_derot_start || ing_derot_sample_valid) begin
        first_pending_q <= seq_derot_start && !ing_derot_sample_valid;
        count_q         <= index_d0 + sample_index_t'(ing_derot_sample_valid);
      end
    end
  end

  // Hold coarse and fine terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_q <= '0;
      fine_q   <= '0;
    end else begin
      if (seq_derot_coarse_load) begin
        coarse_q <= seq_derot_coarse_freq;
      end
      if (seq_derot_start || ft_derot_fine_valid) begin
        fine_q <= ft_derot_fine_valid ? ft_derot_fine_freq : '0;
      end
    end
  end

  // Hold tracking update until its window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      track_q   <= '0;
    end else begin
      if (seq_derot_start) begin
        pending_q <= 1'b0;
      end else if (pilot_derot_track_valid && pilot_derot_track_pkt == pkt_q) begin
        pending_q <= 1'b1;
      end else if (apply_d0) begin
        pending_q <= 1'b0;
      end
      if (seq_derot_start || apply_d0) begin
        track_q <= apply_d0 ? pending_freq_q : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_freq_q  <= '0;
      pending_phase_q <= '0;
    end else if (pilot_derot_track_valid && pilot_derot_track_pkt == pkt_q) begin
      pending_freq_q  <= pilot_derot_track_freq;
      pending_phase_q <= pilot_derot_track_phase;
    end
  end

  // Pipeline valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[5:1], ing_derot_sample_valid};
    end
  end

  // Hold the sample once. The next strobe comes no sooner than 8 cycles later, after the CORDIC has
  // taken the value in cycle 6.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_first_q <= '0;
      hold_value_q <= '0;
      hold_phase_add_q <= '0;
    end else if (ing_derot_sample_valid) begin
      hold_first_q     <= first_d0;
      hold_value_q     <= ing_derot_sample;
      hold_phase_add_q <= apply_d0 ? pending_phase_q : '0;
    end
  end

  // Stage 2: coarse plus fine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q2   <= '0;
      track_q2 <= '0;
    end else if (valid_q[1]) begin
      sum_q2   <= coarse_q + fine_q;
      track_q2 <= track_q;
    end
  end

  // Stage 3: add tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q3 <= '0;
    end else if (valid_q[2]) begin
      freq_q3 <= sum_q2 + track_q2;
    end
  end

  assign derot_x_freq = freq_q3;

  // Stage 4: phase step, none for the first sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q4 <= '0;
      step_q4  <= '0;
    end else if (valid_q[3]) begin
      first_q4 <= hold_first_q;
      step_q4  <= (hold_first_q ? '0 : phase_t'(freq_q3)) + hold_phase_add_q;
    end
  end

  // Stage 5: accumulate phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (valid_q[4]) begin
      acc_q <= (first_q4 ? '0 : acc_q) + step_q4;
    end
  end

  // Round and negate the angle into the CORDIC.
  // The angle is -(a + r) = ~a + !r for the upper bits a and rounding bit r.
  assign rotate_angle_d6 = ~acc_q[PhaseWidth-1-:AngleWidth] + angle_t'(!acc_q[PhaseWidth-AngleWidth-1]);

  // The front gate can close with samples in the pipeline, which then leave when it opens for the next
  // packet, so a start drops every sample still in flight, as the ingress does with its strobes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      stale_q     <= '0;
    end else begin
      in_flight_q <= in_flight_q + FlightWidth'(ing_derot_sample_valid) - FlightWidth'(rotate_out_valid);
      if (seq_derot_start) begin
        stale_q <= in_flight_q - FlightWidth'(rotate_out_valid);
      end else if (rotate_out_valid && stale_q != '0) begin
        stale_q <= stale_q - FlightWidth'(1);
      end
    end
  end

  // Rotate by minus the phase
  mgo_derot_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[6]),
      .in_value (hold_value_q),
      .in_angle (rotate_angle_d6),
      .out_valid(rotate_done),
      .out_value(rotate_value)
  );

  // Delay the result to its fixed output time. The CORDIC result holds until the next sample's result
  // overwrites it 8 or more cycles later, in the same edge as the output register reads it at the latest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else if (rotate_done || release_q != '0) begin
      release_q <= {release_q[ReleaseDelay-1:1], rotate_done};
    end
  end

  assign rotate_out_valid = release_q[ReleaseDelay];

  // Register the output.
  // The output valid drives the enables of every consumer, so it leaves a flop through one gate, which
  // drops the sample held in the cycle of a start. Samples leave in order and every dropped one comes
  // before the start, so the index is the count of samples passed since the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_count_q <= '0;
    end else begin
      out_valid_q <= rotate_out_valid && stale_q == '0 && !seq_derot_start;
      if (seq_derot_start) begin
        out_count_q <= '0;
      end else if (rotate_out_valid && stale_q == '0) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  // Round to the packet's scale and saturate. Fine timing sets the scale 7 cycles after the 16th
  // sample's output strobe, and the 17th sample is read here 7 or more cycles after it.
  function automatic logic signed [SampleWidth-1:0] round_scale(
      logic signed [RotatedWidth-1:0] value, logic half);
    logic signed [RotatedWidth:0] rounded;
    rounded = half ? ((RotatedWidth + 1)'(value) + (RotatedWidth + 1)'(2)) >>> 2 :
        ((RotatedWidth + 1)'(value) + (RotatedWidth + 1)'(1)) >>> 1;
    if (rounded > (RotatedWidth + 1)'(PartMax)) begin
      return PartMax;
    end else if (rounded < (RotatedWidth + 1)'(PartMin)) begin
      return PartMin;
    end
    return SampleWidth'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sample_q <= '0;
    end else begin
      if (rotate_out_valid) begin
        out_sample_q.value.re <= round_scale(rotate_value.re, ft_derot_half_scale);
        out_sample_q.value.im <= round_scale(rotate_value.im, ft_derot_half_scale);
      end
      if (rotate_out_valid && stale_q == '0 && !seq_derot_start) begin
        out_sample_q.index <= out_count_q;
      end
    end
  end

  assign derot_x_sample_valid = out_valid_q && !seq_derot_start;
  assign derot_x_sample       = out_sample_q;

endmodule
