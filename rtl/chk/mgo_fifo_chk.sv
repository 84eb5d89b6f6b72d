// FIFO checker
module mgo_fifo_chk #(
    parameter int Width = 32,
    parameter int Depth = 8
) (
    input logic                       clk,
    // The reset clears the checker flops and disables the properties, so it is used both ways.
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                       flush,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          Width-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          Width-1:0] pop_data,
    input logic [$clog2(Depth+1)-1:0] count
);

  localparam int CountWidth = $clog2(Depth + 1);

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] expect_count;

  // Previous cycle, cleared by the reset. Every property reads only this cycle and these flops,
  // because Verilator keeps a multi-cycle attempt alive across a reset of a gated clock.
  logic                  flush_q;
  logic [CountWidth-1:0] count_q;
  logic                  push_q;
  logic                  pop_q;
  logic                  fall_q;
  logic                  stall_q;
  logic [     Width-1:0] data_q;

  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign expect_count = count_q + CountWidth'(push_q) - CountWidth'(pop_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      count_q <= '0;
      push_q  <= 1'b0;
      pop_q   <= 1'b0;
      fall_q  <= 1'b0;
      stall_q <= 1'b0;
      data_q  <= '0;
    end else begin
      flush_q <= flush;
      count_q <= count;
      push_q  <= push;
      pop_q   <= pop;
      fall_q  <= push && count == '0 && !flush;
      stall_q <= pop_valid && !pop_ready && !flush;
      if (push && count == '0) begin
        data_q <= push_data;
      end else if (pop_valid) begin
        data_q <= pop_data;
      end
    end
  end

  // The bound is trivially met when Depth + 1 is a power of two.
  /* verilator lint_off CMPCONST */
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth))
  else $error("mgo_fifo_chk: count %0d above depth in %m", count);
  /* verilator lint_on CMPCONST */

  a_full_push :
  assert property (@(posedge clk) disable iff (!rst_n) push && count == CountWidth'(Depth) |-> pop)
  else $error("mgo_fifo_chk: push into a full FIFO in %m");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0))
  else $error("mgo_fifo_chk: pop_valid disagrees with count in %m");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q || count == expect_count)
  else
    $error(
        "mgo_fifo_chk: count %0d after %0d with push %0b and pop %0b in %m",
        count,
        count_q,
        push_q,
        pop_q
    );

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) !flush_q || count == '0)
  else $error("mgo_fifo_chk: flush left entries in %m");

  a_fall_through :
  assert property (@(posedge clk) disable iff (!rst_n) !fall_q || (pop_valid && pop_data == data_q))
  else $error("mgo_fifo_chk: first entry did not fall through in %m");

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !stall_q || (pop_valid && pop_data == data_q))
  else $error("mgo_fifo_chk: head entry changed while stalled in %m");

endmodule
