// FIFO checker
module mgo_fifo_chk #(
    parameter int Width = 32,
    parameter int Depth = 8
) (
    input logic                       clk,
    input logic                       rst_n,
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

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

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
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(
      count
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )))
  else $error("mgo_fifo_chk: count did not follow push and pop in %m");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0)
  else $error("mgo_fifo_chk: flush left entries in %m");

  a_fall_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && count == '0 && !flush |=> pop_valid && pop_data == $past(
      push_data
  ))
  else $error("mgo_fifo_chk: first entry did not fall through in %m");

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready && !flush |=> pop_valid && $stable(
      pop_data
  ))
  else $error("mgo_fifo_chk: head entry changed while stalled in %m");

endmodule
