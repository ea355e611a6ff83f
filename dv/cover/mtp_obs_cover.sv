// Cover points of the capture lengths
module mtp_obs_cover
  import mtp_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               cap_done,
    input logic [CapLenW-1:0] len_q
);

  c_capture_2048 :
  cover property (@(posedge clk) disable iff (!rst_n) cap_done && len_q == 2'd0);

  c_capture_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) cap_done && len_q == 2'd1);

  c_capture_8192 :
  cover property (@(posedge clk) disable iff (!rst_n) cap_done && len_q == 2'd2);

endmodule

bind mtp_obs mtp_obs_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .cap_done(cap_done),
    .len_q   (len_q)
);
