// FFT in-place radix-2 engine
module mgo_fft_engine
  import mgo_pkg::*;
  import mgo_fft_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        ctl_eng_start,
    input  fft_size_e                                   ctl_eng_size,
    input  logic      [MagWidth-1:0]                    ctl_eng_input_max,
    input  logic                                        ctl_eng_kill,
    output logic                                        eng_ctl_busy,
    output logic                                        eng_ctl_done,
    output fft_exp_t                                    eng_ctl_exponent,
    output logic      [         1:0]                    eng_bank_ce,
    output logic      [         1:0]                    eng_bank_we,
    output logic      [         1:0][BankAddrWidth-1:0] eng_bank_addr,
    output logic      [         1:0][    WordWidth-1:0] eng_bank_wdata,
    input  logic      [         1:0][    WordWidth-1:0] bank_eng_rdata
);

  localparam int WordAddrWidth = Log2NMax - 1;
  localparam int GroupWidth = Log2NMax - 2;
  localparam int StageWidth = 4;
  localparam int TwiddleIndexWidth = Log2NMax - 1;
  localparam int TwiddleWidth = 17;
  localparam int BflyLatency = 4;

  // Write issue follows read issue by this many cycles, which must be odd so reads and writes alternate
  localparam int WriteDelay = 3 + BflyLatency;

  // Cycles from the last read of a stage to the first read of the next, covering the last write and
  // the block floating point maximum
  localparam int DrainCycles = WriteDelay + 3;

  typedef enum logic [1:0] {
    EngIdle  = 2'd0,
    EngRun   = 2'd1,
    EngDrain = 2'd2
  } eng_state_e;

  typedef logic [WordAddrWidth-1:0] word_addr_t;

  typedef struct packed {
    logic                  final_stage;
    logic [GroupWidth-1:0] last_group;
    word_addr_t            split_mask;
    word_addr_t            low_mask;
    word_addr_t            span_mask;
    logic [StageWidth-1:0] twiddle_shift;
  } geometry_t;

  geometry_t                                          geometry_q;

  eng_state_e                                         state_q;
  fft_size_e                                          size_q;
  logic        [       StageWidth-1:0]                stage_q;
  logic        [       GroupWidth-1:0]                group_q;
  logic                                               phase_q;
  logic        [                  3:0]                drain_q;
  logic        [                  1:0]                shift_q;
  fft_exp_t                                           exponent_q;
  logic        [         MagWidth-1:0]                stage_max_q;
  logic                                               final_stage;
  word_addr_t                                         split_mask;
  word_addr_t                                         word_a;
  word_addr_t                                         word_b;
  logic                                               read_issue;
  logic                                               stage_end;
  logic                                               stage_begin;
  logic        [         MagWidth-1:0]                next_max;
  logic        [                  1:0]                next_shift;

  // Pipeline from read issue to write issue
  logic        [         WriteDelay:1]                pipe_valid_q;
  word_addr_t  [         WriteDelay:1]                pipe_word_q;
  logic        [                  1:0][WordWidth-1:0] read_data_q;
  logic                                               word_a_bank_q;
  logic        [TwiddleIndexWidth-1:0]                twiddle_index;
  logic        [TwiddleIndexWidth-1:0]                cos_index_q;
  logic        [TwiddleIndexWidth-1:0]                sin_index_q;
  logic                                               cos_negate_q;
  logic                                               twiddle_valid_q;
  logic        [                 15:0]                cos_value;
  logic        [                 15:0]                sin_value;
  logic signed [     TwiddleWidth-1:0]                w_re_q;
  logic signed [     TwiddleWidth-1:0]                w_im_q;
  logic                                               twiddle_valid;
  logic        [        WordWidth-1:0]                word_a_data;
  logic        [        WordWidth-1:0]                word_b_data;
  logic                                               bfly_in_valid;
  cplx16_t                                            bfly_x;
  cplx16_t                                            bfly_y;
  logic                                               bfly_out_valid;
  cplx16_t                                            bfly_top;
  cplx16_t                                            bfly_bottom;
  cplx16_t                                            hold_top_q;
  cplx16_t                                            hold_bottom_q;
  logic                                               write_issue;
  word_addr_t                                         write_word_a;
  word_addr_t                                         write_word_b;
  logic        [        WordWidth-1:0]                write_data_a;
  logic        [        WordWidth-1:0]                write_data_b;
  logic                                               mag_valid_q;
  logic        [         MagWidth-1:0]                mag_top_q;
  logic        [         MagWidth-1:0]                mag_bottom_q;

  // Stage geometry, registered at each stage start
  function automatic geometry_t geometry(input fft_size_e size, input logic [StageWidth-1:0] stage);
    logic      [StageWidth-1:0] log2n;
    logic      [StageWidth-1:0] split_bit;
    geometry_t                  result;
    log2n = StageWidth'(7) + StageWidth'(size);
    result.final_stage = stage == log2n - StageWidth'(1);
    result.last_group = GroupWidth'((1 << (log2n - StageWidth'(2))) - 1);

    // Pair words a and a + distance/2, or words 2j and 2j+1 in the last stage
    split_bit = result.final_stage ? '0 : log2n - StageWidth'(2) - stage;
    result.split_mask = word_addr_t'(1) << split_bit;
    result.low_mask = result.split_mask - word_addr_t'(1);

    // Sample index modulo the butterfly distance, scaled to the 1024-point twiddle table
    result.span_mask = (result.split_mask << 1) - word_addr_t'(1);
    result.twiddle_shift = stage + StageWidth'(Log2NMax) - log2n;
    return result;
  endfunction

  assign word_a = ((word_addr_t'(group_q) & ~geometry_q.low_mask) << 1)
                | (word_addr_t'(group_q) & geometry_q.low_mask);
  assign word_b = word_a | geometry_q.split_mask;
  assign final_stage = geometry_q.final_stage;
  assign split_mask = geometry_q.split_mask;

  // Pick the scaling of the next stage from the largest magnitude of the previous one
  function automatic logic [1:0] stage_shift(input logic [MagWidth-1:0] magnitude);
    if (magnitude >= MagWidth'(1 << 15)) begin
      return 2'd2;
    end else if (magnitude >= MagWidth'(1 << 14)) begin
      return 2'd1;
    end
    return 2'd0;
  endfunction

  // Sequence reads
  assign read_issue  = state_q == EngRun && !phase_q;
  assign stage_end   = read_issue && group_q == geometry_q.last_group;
  assign stage_begin = state_q == EngDrain && drain_q == '0 && !final_stage;
  assign next_max    = stage_begin ? stage_max_q : ctl_eng_input_max;
  assign next_shift  = stage_shift(next_max);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= EngIdle;
      size_q       <= Fft128;
      geometry_q   <= '0;
      stage_q      <= '0;
      group_q      <= '0;
      phase_q      <= 1'b0;
      drain_q      <= '0;
      shift_q      <= '0;
      exponent_q   <= '0;
      eng_ctl_done <= 1'b0;
    end else begin
      eng_ctl_done <= 1'b0;
      if (ctl_eng_kill) begin
        state_q <= EngIdle;
      end else begin
        unique case (state_q)
          EngIdle: begin
            if (ctl_eng_start) begin
              state_q    <= EngRun;
              size_q     <= ctl_eng_size;
              geometry_q <= geometry(ctl_eng_size, '0);
              stage_q    <= '0;
              group_q    <= '0;
              phase_q    <= 1'b0;
              shift_q    <= next_shift;
              exponent_q <= fft_exp_t'(next_shift);
            end
          end
          EngRun: begin
            phase_q <= !phase_q;
            if (read_issue) begin
              group_q <= group_q + GroupWidth'(1);
            end
            if (stage_end) begin
              state_q <= EngDrain;
              drain_q <= 4'(DrainCycles - 2);
            end
          end
          EngDrain: begin
            drain_q <= drain_q - 4'd1;
            if (drain_q == '0) begin
              if (final_stage) begin
                state_q      <= EngIdle;
                eng_ctl_done <= 1'b1;
              end else begin
                state_q    <= EngRun;
                geometry_q <= geometry(size_q, stage_q + StageWidth'(1));
                stage_q    <= stage_q + StageWidth'(1);
                group_q    <= '0;
                phase_q    <= 1'b0;
                shift_q    <= next_shift;
                exponent_q <= exponent_q + fft_exp_t'(next_shift);
              end
            end
          end
          default: state_q <= EngIdle;
        endcase
      end
    end
  end

  assign eng_ctl_busy     = state_q != EngIdle || (|pipe_valid_q);
  assign eng_ctl_exponent = exponent_q;

  // Carry word a along the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else if (ctl_eng_kill) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[WriteDelay-1:1], read_issue};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_word_q <= '0;
    end else if (read_issue || (|pipe_valid_q)) begin
      pipe_word_q <= {pipe_word_q[WriteDelay-1:1], word_a};
    end
  end

  // Register read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q   <= '0;
      word_a_bank_q <= '0;
    end else if (pipe_valid_q[1]) begin
      read_data_q   <= bank_eng_rdata;
      word_a_bank_q <= ^pipe_word_q[1];
    end
  end

  assign word_a_data   = word_a_bank_q ? read_data_q[1] : read_data_q[0];
  assign word_b_data   = word_a_bank_q ? read_data_q[0] : read_data_q[1];

  // Index the twiddle of each butterfly two cycles ahead of it
  assign twiddle_valid = read_issue || pipe_valid_q[1];
  always_comb begin
    word_addr_t word;
    word_addr_t offset;
    word   = read_issue ? word_a : pipe_word_q[1];
    offset = (word << 1) & geometry_q.span_mask;
    if (!read_issue) begin
      offset = offset + word_addr_t'(1);
    end
    twiddle_index = final_stage ? '0 : TwiddleIndexWidth'(offset << geometry_q.twiddle_shift);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twiddle_valid_q <= 1'b0;
    end else begin
      twiddle_valid_q <= twiddle_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cos_index_q  <= '0;
      sin_index_q  <= '0;
      cos_negate_q <= '0;
    end else if (twiddle_valid) begin
      if (twiddle_index <= TwiddleIndexWidth'(NMax / 4)) begin
        cos_index_q  <= twiddle_index;
        sin_index_q  <= TwiddleIndexWidth'(NMax / 4) - twiddle_index;
        cos_negate_q <= 1'b0;
      end else begin
        cos_index_q  <= TwiddleIndexWidth'(NMax / 2) - twiddle_index;
        sin_index_q  <= twiddle_index - TwiddleIndexWidth'(NMax / 4);
        cos_negate_q <= 1'b1;
      end
    end
  end

  mgo_fft_twiddle u_twiddle (
      .cos_index(cos_index_q),
      .sin_index(sin_index_q),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  // W = cos - j sin, and the cosine is negative past a quarter turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_re_q <= '0;
      w_im_q <= '0;
    end else if (twiddle_valid_q) begin
      w_re_q <= cos_negate_q ? -TwiddleWidth'(cos_value) : TwiddleWidth'(cos_value);
      w_im_q <= -TwiddleWidth'(sin_value);
    end
  end

  // Feed the two butterflies of a word pair
  assign bfly_in_valid = pipe_valid_q[2] || pipe_valid_q[3];
  always_comb begin
    if (final_stage) begin
      bfly_x = pipe_valid_q[2] ? word_a_data[31:0] : word_b_data[31:0];
      bfly_y = pipe_valid_q[2] ? word_a_data[63:32] : word_b_data[63:32];
    end else begin
      bfly_x = pipe_valid_q[2] ? word_a_data[31:0] : word_a_data[63:32];
      bfly_y = pipe_valid_q[2] ? word_b_data[31:0] : word_b_data[63:32];
    end
  end

  mgo_fft_bfly #(
      .TwiddleWidth(TwiddleWidth)
  ) u_bfly (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (bfly_in_valid),
      .in_x      (bfly_x),
      .in_y      (bfly_y),
      .in_w_re   (w_re_q),
      .in_w_im   (w_im_q),
      .in_shift  (shift_q),
      .out_valid (bfly_out_valid),
      .out_top   (bfly_top),
      .out_bottom(bfly_bottom)
  );

  // Hold the first butterfly of the pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_top_q <= '0;
      hold_bottom_q <= '0;
    end else if (pipe_valid_q[WriteDelay-1]) begin
      hold_top_q    <= bfly_top;
      hold_bottom_q <= bfly_bottom;
    end
  end

  // Write both words back
  assign write_issue  = pipe_valid_q[WriteDelay];
  assign write_word_a = pipe_word_q[WriteDelay];
  assign write_word_b = final_stage ? write_word_a | word_addr_t'(1) : write_word_a | split_mask;
  assign write_data_a = final_stage ? {hold_bottom_q, hold_top_q} : {bfly_top, hold_top_q};
  assign write_data_b = final_stage ? {bfly_bottom, bfly_top} : {bfly_bottom, hold_bottom_q};

  // Drive both banks
  always_comb begin
    eng_bank_ce    = '0;
    eng_bank_we    = '0;
    eng_bank_addr  = '0;
    eng_bank_wdata = '0;
    if (write_issue) begin
      eng_bank_ce                   = 2'b11;
      eng_bank_we                   = 2'b11;
      eng_bank_addr[^write_word_a]  = BankAddrWidth'(write_word_a >> 1);
      eng_bank_addr[^write_word_b]  = BankAddrWidth'(write_word_b >> 1);
      eng_bank_wdata[^write_word_a] = write_data_a;
      eng_bank_wdata[^write_word_b] = write_data_b;
    end else if (read_issue) begin
      eng_bank_ce            = 2'b11;
      eng_bank_addr[^word_a] = BankAddrWidth'(word_a >> 1);
      eng_bank_addr[^word_b] = BankAddrWidth'(word_b >> 1);
    end
  end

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

  // Track the largest output magnitude of the stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= bfly_out_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_top_q <= '0;
      mag_bottom_q <= '0;
    end else if (bfly_out_valid) begin
      mag_top_q    <= magnitude(bfly_top);
      mag_bottom_q <= magnitude(bfly_bottom);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_max_q <= '0;
    end else if (ctl_eng_start || stage_begin) begin
      stage_max_q <= '0;
    end else if (mag_valid_q) begin
      if (mag_top_q > stage_max_q && mag_top_q >= mag_bottom_q) begin
        stage_max_q <= mag_top_q;
      end else if (mag_bottom_q > stage_max_q) begin
        stage_max_q <= mag_bottom_q;
      end
    end
  end

endmodule
