// Fine timing shift queue checker
module mgo_finetime_queue_chk #(
    parameter int Width = 1,
    parameter int Depth = 8
) (
    input logic                       clk,
    // The reset clears the checker flops and disables the properties, so it is used both ways.
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                       push,
    input logic                       pop,
    input logic                       flush,
    input logic [          Width-1:0] push_data,
    input logic [$clog2(Depth+1)-1:0] count,
    input logic [          Width-1:0] head
);

  localparam int PtrWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(Depth + 1);

  logic                full;

  // Reference ring of the pushed entries, cleared with the queue
  logic [   Width-1:0] model_q    [Depth];
  logic [PtrWidth-1:0] model_wr_q;
  logic [PtrWidth-1:0] model_rd_q;

  assign full = count == CountWidth'(Depth);

  // Step a pointer modulo the depth
  function automatic logic [PtrWidth-1:0] step(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q <= '0;
      model_rd_q <= '0;
    end else if (flush) begin
      model_wr_q <= '0;
      model_rd_q <= '0;
    end else begin
      if (push) begin
        model_q[model_wr_q] <= push_data;
        model_wr_q <= step(model_wr_q);
      end
      if (pop) begin
        model_rd_q <= step(model_rd_q);
      end
    end
  end

  // The bound is trivially met when Depth + 1 is a power of two.
  /* verilator lint_off CMPCONST */
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth))
  else $error("mgo_finetime_queue_chk: count %0d above depth %0d in %m", count, Depth);
  /* verilator lint_on CMPCONST */

  a_full_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && !pop && full))
  else $error("mgo_finetime_queue_chk: push into a full queue in %m");

  a_empty_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && count == '0))
  else $error("mgo_finetime_queue_chk: pop from an empty queue in %m");

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 || head == model_q[model_rd_q])
  else $error("mgo_finetime_queue_chk: head %h, expected %h in %m", head, model_q[model_rd_q]);

endmodule
