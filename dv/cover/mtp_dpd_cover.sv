// Cover points of the predistorter modes and LUT bank swaps
module mtp_dpd_cover
  import mtp_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input mtp_dpd_cfg_t cfg_now,
    input mtp_dpd_cfg_t cfg_q,
    input logic         lut_wr_valid,
    input mtp_lut_wr_t  lut_wr
);

  localparam int unsigned AgeW = $clog2(LatDpd + 1);
  localparam logic [AgeW-1:0] Drained = AgeW'(LatDpd);

  logic swap;
  logic old_bank_q;
  logic [AgeW-1:0] since_swap_q;
  logic memory_taps;
  logic cross_terms;

  // cfg_q holds the settings of the pair before, so a change of bank is a swap, and the bank
  // it left stays in the actuator for LatDpd clocks
  assign swap = cfg_now.lut_bank != cfg_q.lut_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_bank_q   <= 1'b0;
      since_swap_q <= Drained;
    end else if (swap) begin
      old_bank_q   <= cfg_q.lut_bank;
      since_swap_q <= '0;
    end else if (since_swap_q != Drained) begin
      since_swap_q <= since_swap_q + 1'b1;
    end
  end

  assign memory_taps = cfg_now.branch_en[3:1] != '0 && cfg_now.branch_en[7:4] == '0;
  assign cross_terms = cfg_now.branch_en[7:4] != '0 && cfg_now.branch_en != '1;

  c_dpd_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_now.bypass);

  c_dpd_branch_0_only :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_now.bypass && cfg_now.branch_en == 8'h01);

  c_dpd_memory_taps :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_now.bypass && memory_taps);

  c_dpd_cross_terms :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_now.bypass && cross_terms);

  c_dpd_all_branches :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_now.bypass && cfg_now.branch_en == '1);

  c_dpd_lut_swap_under_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      since_swap_q != Drained && lut_wr_valid && lut_wr.bank == old_bank_q);

endmodule

bind mtp_dpd mtp_dpd_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_now     (cfg_now),
    .cfg_q       (cfg_q),
    .lut_wr_valid(lut_wr_valid),
    .lut_wr      (lut_wr)
);
