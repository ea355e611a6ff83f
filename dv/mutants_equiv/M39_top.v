// Both peak qualifiers share every input, and reset is low in the first step
module equiv_top (
    input         clk,
    input         rst_n,
    input  [31:0] sample,
    input         enable,
    input         wide,
    input  [15:0] threshold,
    input  [ 2:0] win_half,
    input         bank,
    input  [ 6:0] length,
    input  [31:0] power_in,
    input  [31:0] scale_in,
    output        trigger
);
  always @* if ($initstate) assume (!rst_n);

  miter u_miter (
      .in_clk      (clk),
      .in_rst_n    (rst_n),
      .in_sample   (sample),
      .in_enable   (enable),
      .in_wide     (wide),
      .in_threshold(threshold),
      .in_win_half (win_half),
      .in_bank     (bank),
      .in_length   (length),
      .in_power_in (power_in),
      .in_scale_in (scale_in),
      .trigger     (trigger)
  );
endmodule
