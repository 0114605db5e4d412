// Synchronous FIFO of typed entries
module ipk_fifo #(
    parameter type entry_t = logic [7:0],
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic push_valid_i,
    output logic push_ready_o,
    input entry_t push_data_i,
    output logic pop_valid_o,
    input logic pop_ready_i,
    output entry_t pop_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  entry_t storage[Depth];
  logic [PtrBits-1:0] read_ptr;
  logic [PtrBits-1:0] write_ptr;
  logic [CountBits-1:0] count;
  logic push;
  logic pop;

  assign push_ready_o = (count != CountBits'(Depth));
  assign pop_valid_o = (count != '0);
  assign pop_data_o = storage[read_ptr];
  assign count_o = count;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PtrBits-1:0] advance(logic [PtrBits-1:0] ptr);
    if (ptr == PtrBits'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else if (clear_i) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= advance(write_ptr);
      end
      if (pop) begin
        read_ptr <= advance(read_ptr);
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage holds data only, so it is not reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage[write_ptr] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= CountBits'(Depth))
  else $error("fifo count overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o && !pop_ready_i && !clear_i
                   |=> pop_valid_o && $stable(
      pop_data_o
  ))
  else $error("fifo output changed while stalled");
`endif

endmodule
