// Fine timing leading-edge search

module mgo_finetime_edge
  import mgo_pkg::*;
#(
    parameter int PeakHold = 16,
    parameter int MaxDepth = 63
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    push,
    input  logic                    lts_search,
    input  logic [FtPowerWidth-1:0] power,
    input  logic                    limit_start,
    input  logic [FtPowerWidth-1:0] peak_power,
    input  logic [             7:0] fraction,
    input  logic                    search,
    input  logic [             5:0] depth,
    input  logic [             2:0] span_log2,
    output logic                    done,
    output logic [             5:0] offset,
    output logic [ FtCodeWidth-1:0] span_code,
    output logic                    span_stronger
);

  localparam int HistLength = PeakHold + MaxDepth + 1;
  localparam int FractionWidth = 16;
  localparam int ScaledWidth = FtPowerWidth + FractionWidth;
  localparam int StepWidth = $clog2(FractionWidth + 1);
  localparam int FloorWidth = FtPowerWidth + 1;
  localparam int PushStages = 4;

  typedef logic [FtCodeWidth-1:0] code_t;

  localparam int PushCopies = HistLength / 4;
  localparam int SpanLeaves = 64;
  localparam int SpanGroups = 8;
  localparam int MantWidth = 10;
  localparam int CompareSplit = 32;

  code_t [   HistLength-1:0]                  hist_q;
  logic  [   PushCopies-1:0]                  push_copy_q;
  logic  [              1:0]                  busy_scaled_q;
  logic                                       busy_square_q;
  logic  [    StepWidth-1:0]                  limit_step_q;
  logic                                       limit_ready_q;
  logic                                       limit_late_q;
  logic  [ FtPowerWidth-1:0]                  peak_q;
  logic  [FractionWidth-1:0]                  square_q;
  logic  [  ScaledWidth-1:0]                  scaled_q;
  logic  [  ScaledWidth-1:0]                  scaled_next;
  code_t                                      limit_code_q;
  code_t                                      limit_code_late_q;
  code_t                                      push_code;
  code_t                                      scaled_code;
  logic                                       flags_valid_q;
  logic  [       MaxDepth:1]                  flags_q;
  logic                                       span_mode;
  logic                                       span_mode_q;
  logic  [   PushStages-1:0]                  push_delay_q;
  logic                                       limit_go_q;
  logic  [   SpanLeaves-1:1]                  leaf_on_d;
  logic  [   SpanLeaves-1:1]                  leaf_on_q;
  code_t [   SpanGroups-1:0]                  group_max_q;
  logic  [ SpanGroups*2-1:1][FtCodeWidth-1:0] group_node;
  logic                                       limit_go;
  logic  [ SpanLeaves*2-1:1][FtCodeWidth-1:0] max_node;
  code_t                                      prev_max_q;
  code_t                                      best_max_q;
  logic  [   FloorWidth-1:0]                  best_floor_q;
  logic                                       prev_stronger_q;
  logic  [ FtPowerWidth-1:0]                  peak_value;

  // Keep the latest codes, newest at 0. The shift follows each push by one cycle, through one enable
  // copy per four entries, each of which reads its own state so that synthesis keeps it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_copy_q <= '0;
    end else begin
      for (int copy = 0; copy < PushCopies; copy++) begin
        if (push || push_copy_q[copy]) begin
          push_copy_q[copy] <= push && !push_copy_q[copy];
        end
      end
    end
  end

  mgo_finetime_code u_push_code (
      .value(power),
      .code (push_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= '0;
    end else begin
      for (int entry = 0; entry < HistLength; entry++) begin
        if (push_copy_q[entry/4]) begin
          hist_q[entry] <= (entry == 0) ? push_code : hist_q[entry-1];
        end
      end
    end
  end

  // Select the code that leaves a span of 2^span_log2 results at the next push
  always_comb begin
    span_code = hist_q[0];
    for (int step = 1; step <= 6; step++) begin
      if (int'(span_log2) == step) begin
        span_code = hist_q[(1<<step)-1];
      end
    end
  end

  // Value of a code, the 11 leading bits of the magnitude it stands for. The value one code above
  // the top code needs the extra bit.
  function automatic logic [FloorWidth-1:0] code_value(code_t code);
    if (code < FtCodeWidth'(1 << MantWidth)) begin
      return FloorWidth'(code);
    end
    return FloorWidth'({1'b1, code[MantWidth-1:0]}) << (code[FtCodeWidth-1:MantWidth] - 1'b1);
  endfunction

  // Largest single result of the W - 1 results before the next push, formed after every push of
  // the search once the history has shifted. Keep the span mode in a flop, because the
  // configuration flop behind it also feeds the span leaves and its wide fan-out missed setup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_mode_q <= 1'b0;
    end else if (span_mode_q != (span_log2 != '0)) begin
      span_mode_q <= span_log2 != '0;
    end
  end

  assign span_mode = span_mode_q;

  // Keep the leaves a span covers in flops, off the tree's path

  always_comb begin
    for (int leaf = 1; leaf < SpanLeaves; leaf++) begin
      leaf_on_d[leaf] = leaf < (1 << span_log2) - 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_on_q <= '0;
    end else if (leaf_on_q != leaf_on_d) begin
      leaf_on_q <= leaf_on_d;
    end
  end

  always_comb begin
    for (int leaf = 0; leaf < SpanLeaves; leaf++) begin
      if (leaf == 0) begin
        max_node[SpanLeaves+leaf] = hist_q[0];
      end else if (leaf_on_q[leaf]) begin
        max_node[SpanLeaves+leaf] = hist_q[leaf];
      end else begin
        max_node[SpanLeaves+leaf] = '0;
      end
    end
    for (int node = SpanLeaves - 1; node >= SpanGroups; node--) begin
      max_node[node] = (max_node[2*node] > max_node[2*node+1]) ? max_node[2*node] : max_node[2*node+1];
    end
    for (int node = 1; node < SpanGroups; node++) begin
      max_node[node] = '0;
    end
  end

  always_comb begin
    group_node = '0;
    for (int group = 0; group < SpanGroups; group++) begin
      group_node[SpanGroups+group] = group_max_q[group];
    end
    for (int node = SpanGroups - 1; node >= 1; node--) begin
      group_node[node] = (group_node[2*node] > group_node[2*node+1]) ? group_node[2*node] :
          group_node[2*node+1];
    end
  end

  // Step the tree after each push of a span search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_delay_q <= '0;
    end else if (push || push_delay_q != '0) begin
      push_delay_q <= {push_delay_q[PushStages-2:0], push && lts_search && span_mode};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_max_q <= '0;
      prev_max_q  <= '0;
    end else begin
      if (push_delay_q[1]) begin
        for (int group = 0; group < SpanGroups; group++) begin
          group_max_q[group] <= max_node[SpanGroups+group];
        end
      end
      if (push_delay_q[2]) begin
        prev_max_q <= group_node[1];
      end
    end
  end

  // Take the largest result of a new best span. The correlator holds the result until its next
  // strobe, and the tree still covers the W - 1 results before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_max_q <= '0;
    end else if (limit_start && span_mode) begin
      best_max_q <= (prev_max_q > push_code) ? prev_max_q : push_code;
    end
  end

  // Register the smallest magnitude whose code exceeds the best's largest, so that the replacement
  // test compares magnitudes and keeps the code search off the decision path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_floor_q <= '0;
    end else if (limit_go && span_mode) begin
      best_floor_q <= code_value(best_max_q + 1'b1);
    end
  end

  // Compare the earlier results of the next span once its tree has settled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_stronger_q <= 1'b0;
    end else if (push_delay_q[PushStages-1]) begin
      prev_stronger_q <= prev_max_q > best_max_q;
    end
  end

  assign span_stronger = prev_stronger_q || {1'b0, power} >= best_floor_q;

  // Start the limit one cycle after a new best, which the search allows by far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_go_q <= 1'b0;
    end else if (limit_start || limit_go_q) begin
      limit_go_q <= limit_start;
    end
  end

  assign limit_go   = limit_go_q;
  assign peak_value = span_mode ? FtPowerWidth'(code_value(best_max_q)) : peak_power;

  // Scale the peak by the squared fraction, most significant bit of the square first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_scaled_q <= '0;
      busy_square_q <= 1'b0;
      limit_step_q  <= '0;
      limit_ready_q <= 1'b0;
      limit_late_q  <= 1'b0;
    end else if (limit_go) begin
      busy_scaled_q <= '1;
      busy_square_q <= 1'b1;
      limit_step_q  <= '0;
      limit_ready_q <= 1'b0;
    end else begin
      if (busy_square_q) begin
        busy_square_q <= busy_square_q && limit_step_q != StepWidth'(FractionWidth - 1);
        limit_step_q  <= limit_step_q + 1'b1;
      end
      for (int copy = 0; copy < 2; copy++) begin
        if (busy_scaled_q[copy]) begin
          busy_scaled_q[copy] <= limit_step_q != StepWidth'(FractionWidth - 1);
        end
      end
      if (busy_square_q || limit_ready_q || limit_late_q) begin
        limit_ready_q <= busy_square_q && limit_step_q == StepWidth'(FractionWidth - 1);
        limit_late_q  <= limit_ready_q;
      end
    end
  end

  assign scaled_next = (scaled_q << 1) + (square_q[FractionWidth-1] ? ScaledWidth'(peak_q) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q   <= '0;
      square_q <= '0;
      scaled_q <= '0;
    end else begin
      if (limit_go) begin
        peak_q   <= peak_value;
        square_q <= FractionWidth'(fraction * fraction);
      end else if (busy_square_q) begin
        square_q <= square_q << 1;
      end
      if (limit_go) begin
        scaled_q <= '0;
      end else begin
        if (busy_scaled_q[0]) begin
          scaled_q[ScaledWidth/2-1:0] <= scaled_next[ScaledWidth/2-1:0];
        end
        if (busy_scaled_q[1]) begin
          scaled_q[ScaledWidth-1:ScaledWidth/2] <= scaled_next[ScaledWidth-1:ScaledWidth/2];
        end
      end
    end
  end

  mgo_finetime_code u_limit_code (
      .value(FtPowerWidth'(scaled_q >> FractionWidth)),
      .code (scaled_code)
  );

  // A second copy of the limit serves the older half of the comparators
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_code_q <= '0;
      limit_code_late_q <= '0;
    end else begin
      if (limit_ready_q) begin
        limit_code_q <= scaled_code;
      end
      if (limit_late_q) begin
        limit_code_late_q <= limit_code_q;
      end
    end
  end

  // Compare the codes before the peak in parallel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_q <= 1'b0;
      done          <= 1'b0;
    end else if (search || flags_valid_q || done) begin
      flags_valid_q <= search;
      done          <= flags_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else if (search) begin
      for (int back = 1; back <= MaxDepth; back++) begin
        flags_q[back] <= (back <= int'(depth)) &&
            (hist_q[PeakHold+back] >= (back < CompareSplit ? limit_code_q : limit_code_late_q));
      end
    end
  end

  // Pick the earliest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset <= '0;
    end else if (flags_valid_q) begin
      offset <= '0;
      for (int back = 1; back <= MaxDepth; back++) begin
        if (flags_q[back]) begin
          offset <= 6'(back);
        end
      end
    end
  end

endmodule
