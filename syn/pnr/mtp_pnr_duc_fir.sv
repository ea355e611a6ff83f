// Layout top for one DUC polyphase filter rail, with the taps and coefficients on packed ports
module mtp_pnr_duc_fir
  import mtp_pkg::*;
#(
    localparam int unsigned Taps = 18,
    localparam int unsigned AccW = 32
) (
    input  logic                      clk,
    input  logic        [Taps*16-1:0] coef,
    input  logic        [Taps*16-1:0] taps,
    output logic signed [   AccW-1:0] sum
);

  logic signed [15:0] coef_words[Taps];
  mtp_rail_t          tap_words [Taps];

  for (genvar j = 0; j < Taps; j++) begin : g_unpack
    assign coef_words[j] = coef[16*j+:16];
    assign tap_words[j]  = taps[16*j+:16];
  end

  mtp_duc_fir #(
      .Taps(Taps),
      .AccW(AccW)
  ) u_fir (
      .clk (clk),
      .coef(coef_words),
      .taps(tap_words),
      .sum (sum)
  );

endmodule
