module lhn_fifo #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Depth  = 4,
    parameter int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    input  logic [Width-1:0] push_data,
    output logic             push_ready,

    output logic             pop_valid,
    output logic [Width-1:0] pop_data,
    input  logic             pop_ready,

    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [ Depth-1:0][Width-1:0] mem_q;
  logic [  PtrW-1:0]            wr_ptr_q;
  logic [  PtrW-1:0]            rd_ptr_q;
  logic [CountW-1:0]            count_q;
  logic                         push_fire;
  logic                         pop_fire;

  assign push_ready = (count_q != CountW'(Depth));
  assign pop_valid = (count_q != '0);
  assign pop_data = mem_q[rd_ptr_q];
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign count = count_q;

  function automatic logic [PtrW-1:0] ptr_next(input logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // storage
  always_ff @(posedge clk) begin
    if (push_fire) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (pop_fire) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
