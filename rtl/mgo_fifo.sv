// First-word fall-through FIFO on a two-port RAM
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

  localparam int PtrWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_next;
  logic                push;
  logic                pop;
  logic                full;
  logic                head_read;
  logic                head_write;
  logic                ram_a_we;
  logic                ram_b_ce;
  logic [PtrWidth-1:0] ram_b_addr;

  if (Depth < 2) begin : g_depth_check
    $fatal(1, "mgo_fifo: depth %0d is below 2", Depth);
  end

  // A push is accepted when full if a pop leaves in the same cycle.
  assign full       = count == CountWidth'(Depth);
  assign push_ready = !full || pop_ready;
  assign pop_valid  = count != '0;
  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;

  // Storage
  mgo_sram_tp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .a_we   (ram_a_we),
      .a_addr (wr_ptr_q),
      .a_wdata(push_data),
      .b_ce   (ram_b_ce),
      .b_we   (head_write),
      .b_addr (ram_b_addr),
      .b_wdata(push_data),
      .b_rdata(pop_data)
  );

  // The head always sits in the RAM's read register. A pop reads the next entry in the same
  // edge, and a push that becomes the head at once is written through port B.
  assign rd_ptr_next = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
  assign head_read   = pop && count >= CountWidth'(2);
  assign head_write  = push && count - CountWidth'(pop) == '0;
  assign ram_a_we    = push && !head_write;
  assign ram_b_ce    = head_read || head_write;
  assign ram_b_addr  = head_write ? wr_ptr_q : rd_ptr_next;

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
      rd_ptr_q <= rd_ptr_next;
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
