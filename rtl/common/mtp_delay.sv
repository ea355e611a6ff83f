// Fixed delay of Depth clocks, optionally reset to zero
module mtp_delay #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 1,
    parameter bit Reset = 1'b0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  data_t d,
    output data_t q
);

  if (Depth == 0) begin : g_wire
    logic unused_clk;
    logic unused_rst_n;
    assign unused_clk = clk;
    assign unused_rst_n = rst_n;
    assign q = d;

  end else begin : g_stages
    data_t stages_q[Depth];

    if (Reset) begin : g_reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int i = 0; i < Depth; i++) begin
            stages_q[i] <= '0;
          end
        end else begin
          stages_q[0] <= d;
          for (int i = 1; i < Depth; i++) begin
            stages_q[i] <= stages_q[i-1];
          end
        end
      end

    end else begin : g_no_reset
      logic unused_rst_n;
      assign unused_rst_n = rst_n;

      always_ff @(posedge clk) begin
        stages_q[0] <= d;
        for (int i = 1; i < Depth; i++) begin
          stages_q[i] <= stages_q[i-1];
        end
      end
    end

    assign q = stages_q[Depth-1];
  end

endmodule
