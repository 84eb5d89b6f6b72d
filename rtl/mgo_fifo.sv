// First-word fall-through FIFO
module mgo_fifo #(
    parameter int Width = 32,
    parameter int Depth = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          Width-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          Width-1:0] pop_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic push;
  logic pop;
  logic full;

  // A push is accepted when full if a pop leaves in the same cycle.
  assign full       = count == CountWidth'(Depth);
  assign push_ready = !full || pop_ready;
  assign pop_valid  = count != '0;
  assign pop_data   = mem_q[rd_ptr_q];
  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;

  // Storage
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && wr_ptr_q == PtrWidth'(entry)) begin
        mem_q[entry] <= push_data;
      end
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (flush) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (flush) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

endmodule
