// Cover points of the PA fault causes
module mtp_out_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] cause
);

  c_pa_pin :
  cover property (@(posedge clk) disable iff (!rst_n) cause[0]);

  c_pa_peak :
  cover property (@(posedge clk) disable iff (!rst_n) cause[1]);

  c_pa_average :
  cover property (@(posedge clk) disable iff (!rst_n) cause[2]);

endmodule

bind mtp_out mtp_out_cover u_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .cause({cause.avg, cause.peak, cause.pin})
);
