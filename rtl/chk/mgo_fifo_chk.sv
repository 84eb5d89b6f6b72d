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
    input logic [$clog2(Depth+1)-1:0] count,
    input logic [  $clog2(Depth)-1:0] wr_ptr_q,
    input logic [  $clog2(Depth)-1:0] rd_ptr_q,
    input logic                       head_read,
    input logic                       head_write,
    input logic                       ram_a_we,
    input logic                       ram_b_ce,
    input logic [  $clog2(Depth)-1:0] ram_b_addr
);

  localparam int PtrWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(Depth + 1);

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] expect_count;
  logic [    PtrWidth:0] ptr_sum;
  logic [  PtrWidth-1:0] expect_wr_ptr;

  // Reference queue and the previous cycle, cleared by the reset. Every property reads only this
  // cycle and these flops, because Verilator keeps a multi-cycle attempt alive across a reset of a
  // gated clock.
  logic [     Width-1:0] model_q       [Depth];
  logic [  PtrWidth-1:0] model_wr_q;
  logic [  PtrWidth-1:0] model_rd_q;
  logic [CountWidth-1:0] model_count_q;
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

  // Step a pointer modulo the depth
  function automatic logic [PtrWidth-1:0] step(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Locate the write pointer from the read pointer and the count
  assign ptr_sum = (PtrWidth + 1)'(rd_ptr_q) + (PtrWidth + 1)'(count);
  assign expect_wr_ptr = (ptr_sum >= (PtrWidth + 1)'(Depth))
      ? PtrWidth'(ptr_sum - (PtrWidth + 1)'(Depth)) : PtrWidth'(ptr_sum);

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

  // Follow every accepted push and pop in the reference queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_wr_q    <= '0;
      model_rd_q    <= '0;
      model_count_q <= '0;
    end else if (flush) begin
      model_wr_q    <= '0;
      model_rd_q    <= '0;
      model_count_q <= '0;
    end else begin
      if (push) begin
        model_q[model_wr_q] <= push_data;
        model_wr_q <= step(model_wr_q);
      end
      if (pop && model_count_q != '0) begin
        model_rd_q <= step(model_rd_q);
      end
      model_count_q <= model_count_q + CountWidth'(push) - CountWidth'(pop && model_count_q != '0);
    end
  end

  // The bound is trivially met when Depth + 1 is a power of two.
  /* verilator lint_off CMPCONST */
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth))
  else $error("mgo_fifo_chk: count %0d above depth in %m", count);
  /* verilator lint_on CMPCONST */

  a_full_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && count == CountWidth'(Depth)) || pop)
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

  a_model_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_q)
  else $error("mgo_fifo_chk: count %0d, reference queue holds %0d in %m", count, model_count_q);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr_q == expect_wr_ptr)
  else
    $error(
        "mgo_fifo_chk: write pointer %0d, read pointer %0d and count %0d disagree in %m",
        wr_ptr_q,
        rd_ptr_q,
        count
    );

  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid || pop_data == model_q[model_rd_q])
  else $error("mgo_fifo_chk: head %h, expected %h in %m", pop_data, model_q[model_rd_q]);

  a_fall_through :
  assert property (@(posedge clk) disable iff (!rst_n) !fall_q || (pop_valid && pop_data == data_q))
  else $error("mgo_fifo_chk: first entry did not fall through in %m");

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !stall_q || (pop_valid && pop_data == data_q))
  else $error("mgo_fifo_chk: head entry changed while stalled in %m");

  a_port_b_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_read && head_write))
  else $error("mgo_fifo_chk: port B asked to read and write in one cycle in %m");

  a_port_b_enable :
  assert property (@(posedge clk) disable iff (!rst_n) ram_b_ce == (head_read || head_write))
  else $error("mgo_fifo_chk: port B enabled without an access in %m");

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_a_we && ram_b_ce && wr_ptr_q == ram_b_addr))
  else $error("mgo_fifo_chk: both ports access entry %0d in one cycle in %m", wr_ptr_q);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_a_we && head_write))
  else $error("mgo_fifo_chk: a push written on both ports in %m");

endmodule
