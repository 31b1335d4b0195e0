// Synchronous FIFO with valid/ready on both sides.
module hbv_fifo #(
    parameter type         data_t = logic [7:0],
    parameter int unsigned Depth  = 4
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  flush_i,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  data_t              storage_q[Depth];
  logic [PtrW-1:0]    read_ptr_q;
  logic [PtrW-1:0]    write_ptr_q;
  logic [CountW-1:0]  count_q;
  logic               push;
  logic               pop;

  assign in_ready_o  = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = (32'(read_ptr_q) < Depth) ? storage_q[read_ptr_q] : '0;
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) storage_q[write_ptr_q] <= in_data_i;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_stable_until_taken(logic valid, logic ready, data_t data);
    @(posedge clk_i) disable iff (!rst_ni || flush_i) valid && !ready |=> valid && $stable(data);
  endproperty

  a_out_stable : assert property (p_stable_until_taken(out_valid_o, out_ready_i, out_data_o));
  a_count_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  a_pointer_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(read_ptr_q) < Depth) && (32'(write_ptr_q) < Depth));
  a_no_push_when_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |-> !push);
`endif

endmodule
