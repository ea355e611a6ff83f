// Flop-based first-word fall-through FIFO for any depth of two or more.
// Entries sit in a circular buffer addressed by read and write pointers that
// wrap at Depth, so the depth need not be a power of two. A push and a pop can
// both happen in one cycle, and the ready and valid outputs depend only on the
// held count.
module mtp_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned Depth = 4
) (
    input  logic                            clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            in_valid,
    output logic                            in_ready,
    input  data_t                           in_data,
    output logic                            out_valid,
    input  logic                            out_ready,
    output data_t                           out_data,
    output logic  [$clog2(Depth + 1) - 1:0] count
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  if (Depth < 2) begin : g_bad_depth
    $error("mtp_fifo: Depth must be at least 2");
  end

  data_t entries[Depth];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready = count_q != FullCount;
  assign out_valid = count_q != '0;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_data = entries[read_ptr_q];
  assign count = count_q;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr_q] <= in_data;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && count_q == FullCount));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && count_q == '0));

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FullCount);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
