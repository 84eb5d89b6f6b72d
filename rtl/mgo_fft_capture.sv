// FFT window capture
module mgo_fft_capture
  import mgo_pkg::*;
  import mgo_fft_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  fft_cfg_t                          cfg_fft,
    input  logic                              derot_fft_sample_valid,
    input  dsample_t                          derot_fft_sample,
    input  logic                              seq_fft_circ_start,
    input  pkt_id_t                           seq_fft_pkt,
    input  logic                              ft_fft_window_valid,
    input  sample_index_t                     ft_fft_window_start,
    input  logic                              seq_fft_limit_valid,
    input  logic          [SymCountWidth-1:0] seq_fft_window_limit,
    input  logic                              seq_fft_abort,
    input  pkt_id_t                           seq_fft_abort_pkt,
    input  logic                              pilot_fft_adjust_valid,
    input  pkt_id_t                           pilot_fft_adjust_pkt,
    input  logic                              pilot_fft_adjust_late,
    output logic                              fft_derot_window_valid,
    output sample_index_t                     fft_derot_window_start,
    output logic                              fft_seq_overrun,
    output logic                              fft_seq_lts_done,
    output logic                              fft_seq_window_done,
    output logic          [SymCountWidth-1:0] fft_seq_window_count,
    output logic                              cap_mgr_claim,
    output pkt_id_t                           cap_mgr_pkt,
    output fft_size_e                         cap_mgr_size,
    input  logic                              mgr_cap_grant,
    input  logic          [   BufIdWidth-1:0] mgr_cap_grant_buffer,
    output logic                              cap_mgr_circ_done,
    output logic                              cap_mgr_window_done,
    output sym_kind_e                         cap_mgr_kind,
    output logic          [SymCountWidth-1:0] cap_mgr_number,
    output logic          [     MagWidth-1:0] cap_mgr_max,
    output logic                              cap_mgr_release,
    output logic          [   BufIdWidth-1:0] cap_mgr_buffer,
    output logic                              cap_wr_valid,
    output logic          [   BufIdWidth-1:0] cap_wr_buffer,
    output bin_t                              cap_wr_addr,
    output cplx16_t                           cap_wr_data,
    output logic                              cap_x_busy
);

  typedef enum logic [2:0] {
    CapIdle    = 3'd0,
    CapWaitBuf = 3'd1,
    CapCirc    = 3'd2,
    CapGap     = 3'd3,
    CapWindow  = 3'd4
  } cap_state_e;

  cap_state_e                        state_q;
  pkt_id_t                           pkt_q;
  fft_size_e                         size_q;
  logic          [              8:0] cp_len_q;
  logic          [   BufIdWidth-1:0] buffer_q;
  logic                              circ_written_q;
  sample_index_t                     circ_first_q;
  sample_index_t                     circ_last_q;
  logic                              window_known_q;
  logic                              lts_next_q;
  sample_index_t                     next_start_q;
  logic          [SymCountWidth-1:0] next_number_q;
  logic          [SymCountWidth-1:0] number_q;
  bin_t                              offset_q;
  logic          [     MagWidth-1:0] max_q;
  logic                              sample_valid_q1;
  dsample_t                          sample_q1;
  logic          [     MagWidth-1:0] mag_q1;

  bin_t                              size_mask;
  bin_t                              last_offset;
  sample_index_t                     index;
  logic                              circ_write;
  logic                              circ_end;
  logic                              circ_late;
  logic                              window_due;
  logic                              limit_stop;
  logic                              window_begin;
  logic                              window_write;
  logic                              window_end;
  logic                              adjust;
  logic                              abort;
  sample_index_t                     start_base;
  logic          [     MagWidth-1:0] max_next;

  // Magnitude estimate max + min/2, never below the true magnitude
  function automatic logic [MagWidth-1:0] magnitude(input cplx16_t value);
    logic [MagWidth-1:0] abs_re;
    logic [MagWidth-1:0] abs_im;
    abs_re = value.re[SampleWidth-1] ? MagWidth'(-MagWidth'(value.re)) : MagWidth'(value.re);
    abs_im = value.im[SampleWidth-1] ? MagWidth'(-MagWidth'(value.im)) : MagWidth'(value.im);
    if (abs_re >= abs_im) begin
      return abs_re + (abs_im >> 1);
    end
    return abs_im + (abs_re >> 1);
  endfunction

  // Register the incoming sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q1 <= 1'b0;
    end else begin
      sample_valid_q1 <= derot_fft_sample_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q1 <= '0;
      mag_q1 <= '0;
    end else if (derot_fft_sample_valid) begin
      sample_q1 <= derot_fft_sample;
      mag_q1    <= magnitude(derot_fft_sample.value);
    end
  end

  // Decode the sample against the window schedule
  assign size_mask = bin_t'((NMax >> (3 - int'(size_q))) - 1);
  assign last_offset = size_mask;
  assign index = sample_q1.index;
  assign circ_write = state_q == CapCirc && sample_valid_q1;
  assign circ_end = circ_write && window_known_q && index == circ_last_q;
  assign window_due = state_q == CapGap && sample_valid_q1 && index == next_start_q;
  assign limit_stop = !lts_next_q && seq_fft_limit_valid && next_number_q >= seq_fft_window_limit;
  assign window_begin = window_due && !limit_stop && mgr_cap_grant;
  assign window_write = state_q == CapWindow && sample_valid_q1;
  assign window_end = window_write && offset_q == last_offset;
  assign abort = seq_fft_abort && seq_fft_abort_pkt == pkt_q && state_q != CapIdle;
  assign adjust       = pilot_fft_adjust_valid && pilot_fft_adjust_pkt == pkt_q
                      && ((state_q == CapGap && !lts_next_q) || state_q == CapWindow);
  assign max_next = mag_q1 > max_q ? mag_q1 : max_q;

  // LTS1 must lie inside what the circular capture holds
  always_comb begin
    circ_late = 1'b1;
    if (circ_written_q) begin
      circ_late = circ_first_q > ft_fft_window_start;
    end else if (circ_write) begin
      circ_late = index > ft_fft_window_start;
    end
  end

  // Request a buffer
  assign cap_mgr_claim = (state_q == CapWaitBuf || (window_due && !limit_stop)) && !abort;
  assign cap_mgr_pkt   = pkt_q;
  assign cap_mgr_size  = size_q;

  // Window start after this one, moved by one sample for a slip or insert
  always_comb begin
    start_base = window_begin ? index + sample_index_t'(size_mask) + sample_index_t'(1)
                              + sample_index_t'(cp_len_q) : next_start_q;
    if (adjust) begin
      start_base = pilot_fft_adjust_late ? start_base + sample_index_t'(1)
                                         : start_base - sample_index_t'(1);
    end
  end

  // Window schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q              <= CapIdle;
      pkt_q                <= '0;
      size_q               <= Fft128;
      cp_len_q             <= '0;
      buffer_q             <= '0;
      circ_written_q       <= 1'b0;
      circ_first_q         <= '0;
      circ_last_q          <= '0;
      window_known_q       <= 1'b0;
      lts_next_q           <= 1'b1;
      next_start_q         <= '0;
      next_number_q        <= '0;
      number_q             <= '0;
      offset_q             <= '0;
      max_q                <= '0;
      fft_seq_overrun      <= 1'b0;
      fft_seq_lts_done     <= 1'b0;
      fft_seq_window_done  <= 1'b0;
      fft_seq_window_count <= '0;
    end else begin
      fft_seq_overrun     <= 1'b0;
      fft_seq_lts_done    <= 1'b0;
      fft_seq_window_done <= 1'b0;
      next_start_q        <= start_base;

      unique case (state_q)
        CapWaitBuf: begin
          if (mgr_cap_grant) begin
            state_q  <= CapCirc;
            buffer_q <= mgr_cap_grant_buffer;
          end
        end
        CapCirc: begin
          if (circ_write && !circ_written_q) begin
            circ_written_q <= 1'b1;
            circ_first_q   <= index;
          end
          if (circ_end) begin
            state_q <= CapGap;
          end
        end
        CapGap: begin
          // End as soon as the limit is known, because the front end may stop sending samples
          if (limit_stop) begin
            state_q <= CapIdle;
          end else if (window_due) begin
            if (mgr_cap_grant) begin
              state_q  <= CapWindow;
              buffer_q <= mgr_cap_grant_buffer;
              offset_q <= bin_t'(1);
              max_q    <= mag_q1;
              if (lts_next_q) begin
                number_q <= '0;
              end else begin
                number_q      <= next_number_q;
                next_number_q <= next_number_q + SymCountWidth'(1);
              end
            end else begin
              state_q         <= CapIdle;
              fft_seq_overrun <= 1'b1;
            end
          end
        end
        CapWindow: begin
          if (window_write) begin
            offset_q <= offset_q + bin_t'(1);
            max_q    <= max_next;
          end
          if (window_end) begin
            state_q    <= CapGap;
            lts_next_q <= 1'b0;
            if (lts_next_q) begin
              fft_seq_lts_done <= 1'b1;
            end else begin
              fft_seq_window_done  <= 1'b1;
              fft_seq_window_count <= number_q + SymCountWidth'(1);
            end
          end
        end
        default: ;
      endcase

      // Place LTS1, or give up if it cannot be held
      if (ft_fft_window_valid && (state_q == CapWaitBuf || state_q == CapCirc)) begin
        if (state_q == CapWaitBuf || circ_late) begin
          state_q         <= CapIdle;
          fft_seq_overrun <= 1'b1;
        end else begin
          window_known_q <= 1'b1;
          circ_last_q    <= ft_fft_window_start + sample_index_t'(size_mask);
          next_start_q   <= ft_fft_window_start + sample_index_t'(size_mask) + sample_index_t'(1);
        end
      end

      // Stop on abort of this packet, and report nothing more for it
      if (abort) begin
        state_q             <= CapIdle;
        fft_seq_overrun     <= 1'b0;
        fft_seq_lts_done    <= 1'b0;
        fft_seq_window_done <= 1'b0;
      end

      // Start circular capture of a new packet
      if (seq_fft_circ_start) begin
        state_q        <= CapWaitBuf;
        pkt_q          <= seq_fft_pkt;
        size_q         <= cfg_fft.size;
        cp_len_q       <= cfg_fft.cp_len;
        circ_written_q <= 1'b0;
        window_known_q <= 1'b0;
        lts_next_q     <= 1'b1;
        next_number_q  <= '0;
      end
    end
  end

  // Hand finished buffers to the manager
  assign cap_mgr_circ_done = circ_end;
  assign cap_mgr_window_done = window_end;
  assign cap_mgr_kind = lts_next_q ? SymLts : SymData;
  assign cap_mgr_number = number_q;
  assign cap_mgr_max = max_next;
  assign cap_mgr_release     = (state_q == CapCirc && ft_fft_window_valid && circ_late)
                             || (seq_fft_circ_start && (state_q == CapCirc || state_q == CapWindow));
  assign cap_mgr_buffer = buffer_q;

  // Write the sample
  assign cap_wr_valid = circ_write || window_write || window_begin;
  assign cap_wr_buffer = window_begin ? mgr_cap_grant_buffer : buffer_q;
  assign cap_wr_addr = circ_write ? index[BinWidth-1:0] & size_mask : window_begin ? '0 : offset_q;
  assign cap_wr_data = sample_q1.value;

  // Show the next data window to the derotator
  assign fft_derot_window_valid = window_known_q && !limit_stop
                                && ((state_q == CapGap && !lts_next_q) || state_q == CapWindow);
  assign fft_derot_window_start = next_start_q;

  assign cap_x_busy = state_q != CapIdle || sample_valid_q1 || fft_seq_overrun || fft_seq_lts_done
                    || fft_seq_window_done;

endmodule
