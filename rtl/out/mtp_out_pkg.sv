// Link between the two output stages of a chain pair
package mtp_out_pkg;

  localparam int unsigned LinkRampW = 15;
  localparam int unsigned LinkPowerW = 32;
  // Block sum of the average detector and its limit, up to 2^15 clocks of four sample powers
  localparam int unsigned LimitW = 49;

  // The lead's ramp state goes to the partner, and the partner's sample powers go to the lead
  typedef struct packed {
    logic [LinkRampW-1:0]       ramp;
    logic [1:0][LinkPowerW-1:0] power;
  } mtp_out_link_t;

endpackage
