// Pilot tracking and drift loops

module mgo_pilot
  import mgo_pkg::*;
  import mgo_pilot_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  pilot_cfg_t                      cfg_pilot,
    input  fft_size_e                       cfg_pilot_size,
    input  logic                            eq_pilot_valid,
    input  cplx16_t                         eq_pilot_c,
    input  tone_index_t                     eq_pilot_tone,
    input  logic                            eq_pilot_last,
    input  logic                            eq_pilot_pass,
    input  logic        [SymCountWidth-1:0] eq_pilot_symbol,
    input  pkt_id_t                         eq_pilot_pkt,
    output logic                            pilot_eq_result_valid,
    output logic                            pilot_eq_again,
    output phase_t                          pilot_eq_theta0,
    output phase_t                          pilot_eq_theta1,
    output logic                            pilot_derot_track_valid,
    output pkt_id_t                         pilot_derot_track_pkt,
    output freq_t                           pilot_derot_track_freq,
    output phase_t                          pilot_derot_track_phase,
    output logic                            pilot_fft_adjust_valid,
    output pkt_id_t                         pilot_fft_adjust_pkt,
    output logic                            pilot_fft_adjust_late,
    output logic                            pilot_x_busy
);

  localparam int IndexWidth = 8;
  localparam int ToneWidth = ToneIndexWidth + 1;
  localparam int NormShiftWidth = 4;

  typedef logic signed [ToneWidth-1:0] tone_t;
  typedef logic signed [SpreadWidth-1:0] spread_t;

  typedef enum logic [1:0] {
    EstCollect   = 2'd0,
    EstNormLower = 2'd1,
    EstNormUpper = 2'd2,
    EstAngles    = 2'd3
  } est_state_e;

  // Pass bookkeeping
  logic                            in_pass_q;
  pkt_id_t                         pass_pkt_q;
  logic       [ SymCountWidth-1:0] pass_symbol_q;
  logic                            pass_second_q;
  logic                            pass_packet_q;
  logic                            pass_change;
  logic                            new_pass;
  logic                            new_packet;
  phase_t                          pass_slope_d;
  phase_t                          slope_q;
  logic       [    IndexWidth-1:0] pilot_count;
  logic       [HalfCountWidth-1:0] half_count;

  // Pilot stage
  logic                            pilot_valid_q1;
  cplx16_t                         pilot_c_q1;
  tone_t                           pilot_tone_q1;
  logic                            pilot_last_q1;
  logic                            pilot_first_q1;
  logic                            pilot_second_q1;
  logic       [    IndexWidth-1:0] pilot_index_q1;
  logic                            pilot_lower;
  logic                            pilot_upper;
  logic                            pilot_clear;
  logic                            pilot_loop_reset;
  logic                            pilot_loop_timing;
  logic                            pilot_div_start;
  spread_t                         spread_q;
  spread_t                         spread_d;

  // Shared multiplier
  phase_t                          mul_a;
  mul_b_t                          mul_b;
  product_t                        mul_product;

  // Rotator
  logic                            entry_valid;
  rot_item_t                       entry_item;
  logic                            est_norm;
  logic                            vector_issue;
  logic                            rot_out_valid;
  rot_item_t                       rot_out_item;
  logic                            rot_busy;

  // Sums and their angles
  sum_t                            lower_re_q;
  sum_t                            lower_im_q;
  sum_t                            upper_re_q;
  sum_t                            upper_im_q;
  logic                            acc_live;
  sum_t                            acc_base_re;
  sum_t                            acc_base_im;
  sum_t                            acc_re;
  sum_t                            acc_im;
  rot_word_t                       norm_re;
  rot_word_t                       norm_im;
  logic       [NormShiftWidth-1:0] norm_shift;
  est_state_e                      est_state_q;
  rot_angle_t                      angle_lower_q;
  rot_angle_t                      angle_lower_inverted;
  rot_angle_t                      angle_delta;
  logic                            est_angle;
  logic                            est_delta;
  logic                            est_theta0;
  rot_angle_t                      theta0_q;

  // Divider and loop
  logic                            div_busy;
  logic                            div_valid;
  logic       [  InvMantWidth-1:0] div_mant;
  logic       [   InvExpWidth-1:0] div_exp;
  mul_b_t                          loop_mul_b;
  logic                            loop_mul_theta0;
  logic                            loop_slope_write;
  phase_t                          loop_slope;
  logic                            loop_theta1_done;
  phase_t                          loop_theta1;
  phase_t                          loop_drift;
  pkt_id_t                         loop_pkt;
  logic                            loop_busy;

  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            loop_mul_want;
  logic                            loop_carrier;
  logic                            loop_slope_fire;
  logic                            loop_idle;
  logic                            loop_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            result_set;

  // Start a new pass on a change of packet, symbol or pass
  assign pass_change = !in_pass_q || eq_pilot_pkt != pass_pkt_q ||
      eq_pilot_symbol != pass_symbol_q || eq_pilot_pass != pass_second_q;
  assign new_pass = eq_pilot_valid && pass_change;
  assign new_packet = !eq_pilot_pass && (eq_pilot_symbol == '0 || eq_pilot_pkt != loop_pkt);
  assign pilot_count = cfg_pilot.num_pilots > IndexWidth'(NumPilotsMax) ?
      IndexWidth'(NumPilotsMax) : cfg_pilot.num_pilots;
  assign half_count = HalfCountWidth'(pilot_count >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass_q     <= 1'b0;
      pass_pkt_q    <= '0;
      pass_symbol_q <= '0;
      pass_second_q <= 1'b0;
      pass_packet_q <= 1'b0;
    end else if (eq_pilot_valid) begin
      in_pass_q <= !eq_pilot_last;
      if (pass_change) begin
        pass_pkt_q    <= eq_pilot_pkt;
        pass_symbol_q <= eq_pilot_symbol;
        pass_second_q <= eq_pilot_pass;
        pass_packet_q <= new_packet;
      end
    end
  end

  // Remove the predicted slope in the first pass and the full slope in the second.
  // The sequencer reuses the register for the angle difference and the residual once
  // the last pilot has been multiplied.
  always_comb begin
    if (eq_pilot_pass) begin
      pass_slope_d = loop_theta1;
    end else if (new_packet) begin
      pass_slope_d = '0;
    end else begin
      pass_slope_d = loop_drift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slope_q <= '0;
    end else if (new_pass || est_delta || loop_slope_write) begin
      if (new_pass) begin
        slope_q <= pass_slope_d;
      end else if (est_delta) begin
        slope_q <= phase_t'(angle_delta);
      end else begin
        slope_q <= loop_slope;
      end
    end
  end

  // Pilot stage. The second pass negates the tone, so theta1 is multiplied as it stands.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_valid_q1 <= 1'b0;
    end else if (eq_pilot_valid || pilot_valid_q1) begin
      pilot_valid_q1 <= eq_pilot_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_c_q1 <= '0;
      pilot_tone_q1 <= '0;
      pilot_last_q1 <= '0;
      pilot_first_q1 <= '0;
      pilot_second_q1 <= '0;
      pilot_index_q1 <= '0;
    end else if (eq_pilot_valid) begin
      pilot_c_q1      <= eq_pilot_c;
      pilot_tone_q1   <= eq_pilot_pass ? -tone_t'(eq_pilot_tone) : tone_t'(eq_pilot_tone);
      pilot_last_q1   <= eq_pilot_last;
      pilot_first_q1  <= pass_change;
      pilot_second_q1 <= eq_pilot_pass;
      pilot_index_q1  <= pass_change ? '0 : pilot_index_q1 + IndexWidth'(1);
    end
  end

  // Sum of each pilot. The second pass puts every pilot into the lower sum.
  assign pilot_lower = pilot_second_q1 || pilot_index_q1 < IndexWidth'(half_count);
  assign pilot_upper = !pilot_second_q1 && pilot_index_q1 >= pilot_count - IndexWidth'(half_count);
  assign pilot_clear = pilot_valid_q1 && pilot_first_q1;
  assign pilot_loop_reset = pilot_clear && pass_packet_q;
  assign pilot_loop_timing = pilot_valid_q1 && pilot_last_q1 && pilot_second_q1;
  assign pilot_div_start = pilot_valid_q1 && pilot_last_q1 && !pilot_second_q1 &&
      (pass_packet_q || !div_valid);

  // Tone spread of the halves, upper tones added and lower tones subtracted
  always_comb begin
    spread_t base;
    spread_t term;
    base = pilot_first_q1 ? '0 : spread_q;
    term = (pilot_lower || pilot_upper) ? spread_t'(pilot_tone_q1) : '0;
    term = pilot_lower ? ~term : term;
    spread_d = SpreadWidth'(prefix_add(add_word_t'(base), add_word_t'(term), pilot_lower));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread_q <= '0;
    end else if (pilot_valid_q1 && !pilot_second_q1) begin
      spread_q <= spread_d;
    end
  end

  mgo_pilot_div u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (pilot_div_start),
      .abort      (new_pass),
      .clear      (pilot_loop_reset),
      .half_count (half_count),
      .spread     (spread_q),
      .div_x_busy (div_busy),
      .div_x_valid(div_valid),
      .div_x_mant (div_mant),
      .div_x_exp  (div_exp)
  );

  // Shared multiplier, pilots first. The rotation angle keeps the product modulo one turn.
  assign mul_a = loop_mul_theta0 ? phase_t'({theta0_q, {RotAngleShift{1'b0}}}) : slope_q;
  assign mul_b = pilot_valid_q1 ? mul_b_t'(pilot_tone_q1) : loop_mul_b;
  assign mul_product = product_t'(mul_a) * product_t'(mul_b);

  // Rotator entry: a pilot at four times its value, or a normalized sum to vector
  assign est_norm = est_state_q == EstNormLower || est_state_q == EstNormUpper;
  assign vector_issue = est_norm && !pilot_valid_q1;
  assign entry_valid = pilot_valid_q1 || vector_issue;

  always_comb begin
    if (pilot_valid_q1) begin
      entry_item.x = rot_word_t'($signed({pilot_c_q1.re, 2'b00}));
      entry_item.y = rot_word_t'($signed({pilot_c_q1.im, 2'b00}));
      entry_item.z = mul_product[RotAngleShift+:RotAngleWidth];
      entry_item.tag.lower = pilot_lower;
      entry_item.tag.upper = pilot_upper;
      entry_item.tag.last = pilot_last_q1;
      entry_item.tag.vector = 1'b0;
    end else begin
      entry_item.x = norm_re;
      entry_item.y = norm_im;
      entry_item.z = '0;
      entry_item.tag.lower = 1'b0;
      entry_item.tag.upper = est_state_q == EstNormUpper;
      entry_item.tag.last = 1'b0;
      entry_item.tag.vector = 1'b1;
    end
  end

  mgo_pilot_cordic u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (new_pass),
      .in_valid     (entry_valid),
      .in_item      (entry_item),
      .out_valid    (rot_out_valid),
      .out_item     (rot_out_item),
      .cordic_x_busy(rot_busy)
  );

  // Accumulate the halves, or the whole set in the second pass
  assign acc_live = rot_out_valid && !rot_out_item.tag.vector;
  assign acc_base_re = rot_out_item.tag.upper ? upper_re_q : lower_re_q;
  assign acc_base_im = rot_out_item.tag.upper ? upper_im_q : lower_im_q;
  assign acc_re = SumWidth'(prefix_add(
      add_word_t'(acc_base_re), add_word_t'(sum_t'($signed(rot_out_item.x))), 1'b0
  ));
  assign acc_im = SumWidth'(prefix_add(
      add_word_t'(acc_base_im), add_word_t'(sum_t'($signed(rot_out_item.y))), 1'b0
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lower_re_q <= '0;
      lower_im_q <= '0;
    end else if (pilot_clear || (acc_live && rot_out_item.tag.lower)) begin
      lower_re_q <= pilot_clear ? '0 : acc_re;
      lower_im_q <= pilot_clear ? '0 : acc_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_re_q <= '0;
      upper_im_q <= '0;
    end else if (pilot_clear || (acc_live && rot_out_item.tag.upper)) begin
      upper_re_q <= pilot_clear ? '0 : acc_re;
      upper_im_q <= pilot_clear ? '0 : acc_im;
    end
  end

  // Shift a sum right until both parts fit 18 bits, so its angle keeps full resolution
  always_comb begin
    sum_t re;
    sum_t im;
    re = est_state_q == EstNormUpper ? upper_re_q : lower_re_q;
    im = est_state_q == EstNormUpper ? upper_im_q : lower_im_q;
    norm_shift = '0;
    for (int bit_index = RotInWidth - 1; bit_index < SumWidth - 1; bit_index++) begin
      if ((re[bit_index+1] ^ re[bit_index]) || (im[bit_index+1] ^ im[bit_index])) begin
        norm_shift = NormShiftWidth'(bit_index - RotInWidth + 2);
      end
    end
    norm_re = rot_word_t'(re >>> norm_shift);
    norm_im = rot_word_t'(im >>> norm_shift);
  end

  // Estimator, restarted by every new pass
  assign est_angle = est_state_q == EstAngles && rot_out_valid && rot_out_item.tag.vector;
  assign est_delta = est_angle && !pass_second_q && rot_out_item.tag.upper && !new_pass;
  assign est_theta0 = est_angle && pass_second_q && !new_pass;
  assign angle_lower_inverted = ~angle_lower_q;
  assign angle_delta = RotAngleWidth'(prefix_add(
      add_word_t'(rot_out_item.z), add_word_t'(angle_lower_inverted), 1'b1
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_state_q <= EstCollect;
    end else if (new_pass) begin
      est_state_q <= EstCollect;
    end else begin
      unique case (est_state_q)
        EstCollect: begin
          if (acc_live && rot_out_item.tag.last) begin
            est_state_q <= EstNormLower;
          end
        end
        EstNormLower: begin
          if (vector_issue) begin
            est_state_q <= pass_second_q ? EstAngles : EstNormUpper;
          end
        end
        EstNormUpper: begin
          if (vector_issue) begin
            est_state_q <= EstAngles;
          end
        end
        EstAngles: begin
          if (est_angle && (pass_second_q || rot_out_item.tag.upper)) begin
            est_state_q <= EstCollect;
          end
        end
        default: est_state_q <= EstCollect;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_lower_q <= '0;
      theta0_q      <= '0;
    end else if (est_angle) begin
      if (!rot_out_item.tag.upper) begin
        angle_lower_q <= rot_out_item.z;
      end
      if (pass_second_q) begin
        theta0_q <= rot_out_item.z;
      end
    end
  end

  mgo_pilot_loop u_loop (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_pilot              (cfg_pilot),
      .cfg_pilot_size         (cfg_pilot_size),
      .pass_loop_kill         (new_pass),
      .pass_loop_reset        (pilot_loop_reset),
      .pass_loop_pkt          (pass_pkt_q),
      .pilot_loop_mul         (pilot_valid_q1),
      .mul_loop_product       (mul_product),
      .est_loop_slope         (est_delta),
      .pilot_loop_timing      (pilot_loop_timing),
      .est_loop_carrier       (est_theta0),
      .div_x_valid            (div_valid),
      .div_x_mant             (div_mant),
      .div_x_exp              (div_exp),
      .loop_mul_b             (loop_mul_b),
      .loop_mul_theta0        (loop_mul_theta0),
      .loop_x_mul_want        (loop_mul_want),
      .loop_x_carrier         (loop_carrier),
      .loop_x_slope_fire      (loop_slope_fire),
      .loop_x_slope_write     (loop_slope_write),
      .loop_x_slope           (loop_slope),
      .loop_x_theta1_done     (loop_theta1_done),
      .loop_x_theta1          (loop_theta1),
      .loop_x_drift           (loop_drift),
      .loop_x_pkt             (loop_pkt),
      .loop_x_idle            (loop_idle),
      .loop_x_held            (loop_held),
      .loop_x_busy            (loop_busy),
      .pilot_derot_track_valid(pilot_derot_track_valid),
      .pilot_derot_track_pkt  (pilot_derot_track_pkt),
      .pilot_derot_track_freq (pilot_derot_track_freq),
      .pilot_derot_track_phase(pilot_derot_track_phase),
      .pilot_fft_adjust_valid (pilot_fft_adjust_valid),
      .pilot_fft_adjust_pkt   (pilot_fft_adjust_pkt),
      .pilot_fft_adjust_late  (pilot_fft_adjust_late)
  );

  // Results to the equalizer, withheld when a new pass starts
  assign result_set = (loop_theta1_done || est_theta0) && !new_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_eq_result_valid <= 1'b0;
      pilot_eq_again        <= 1'b0;
    end else if (result_set || pilot_eq_result_valid) begin
      pilot_eq_result_valid <= result_set;
      pilot_eq_again        <= loop_theta1_done;
    end
  end

  assign pilot_eq_theta0 = phase_t'({theta0_q, {RotAngleShift{1'b0}}});
  assign pilot_eq_theta1 = loop_theta1;

  // A pass cut short leaves the estimator in collect, which needs no clock
  assign pilot_x_busy = pilot_valid_q1 || rot_busy || est_state_q != EstCollect || div_busy ||
      loop_busy || pilot_eq_result_valid;

endmodule
