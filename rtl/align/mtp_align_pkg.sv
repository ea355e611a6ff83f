// Internal sizes and types of the alignment unit
package mtp_align_pkg;
  import mtp_pkg::*;

  // Sample indices within a capture and counts of them
  localparam int unsigned IndexW = 13;
  localparam int unsigned RegionAddrW = CapAddrW - 1;
  localparam int unsigned SamplesPerWord = CapWordW / 32;
  localparam int unsigned WordPosW = $clog2(SamplesPerWord);

  // Farrow interpolator
  localparam int unsigned FarrowTW = 7;
  localparam int unsigned FarrowLatency = 12;
  localparam int unsigned FarrowPrefill = 3;

  // Correlator lanes and the lag power
  localparam int unsigned LaneIdxW = $clog2(CorrLanes);
  localparam int unsigned PowerW = 57;
  localparam int unsigned PowerSumW = 65;
  localparam int unsigned LgW = 15;
  localparam int unsigned TagW = 11;
  localparam int unsigned PowerLatency = 7;

  // Fine score, the energy E(p) of a lane and the lag power P(F(p)) it divides
  localparam int unsigned EnergyW = 42;
  localparam int unsigned FinePowerW = 56;

  // Aligned stream buffer, deep enough to cover the interpolator in flight
  localparam int unsigned StreamDepth = 16;
  localparam int unsigned StreamLevelW = $clog2(StreamDepth + 1);

  typedef enum logic [2:0] {
    ModeCoarse = 3'd0,
    ModeFine   = 3'd1,
    ModeFinal  = 3'd2,
    ModeStream = 3'd3,
    ModeNone   = 3'd4
  } mtp_align_mode_e;

  // Feedback sample with its flags, as it travels beside the interpolator
  typedef struct packed {
    logic    last;
    logic    term;
    mtp_iq_t y;
  } mtp_align_fb_t;

endpackage
