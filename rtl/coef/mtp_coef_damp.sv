// Damped coefficient update of the coefficient manager. On start it clears
// the chain's trial set, then takes the solver's step beat by beat and writes
// c + mu' * delta into the trial set, with c read from the last good set.
// Each beat costs two operations of the shared multiply-add chain, one per
// rail, and the finished pair is written when its second rail returns.
module mtp_coef_damp
  import mtp_pkg::*;
#(
    parameter int unsigned TagW = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       abort,
    input logic [7:0] mu,

    input  logic       delta_valid,
    output logic       delta_ready,
    input  mtp_delta_t delta,

    // Last good set read, trial set write
    output logic                    rd_en,
    output logic     [CoefIdxW-1:0] rd_index,
    input  mtp_cfp_t                rd_data,
    output logic                    wr_en,
    output logic     [CoefIdxW-1:0] wr_index,
    output mtp_cfp_t                wr_data,

    // Multiply-add chain
    output logic               op_valid,
    output mtp_fp_t            op_a,
    output mtp_fp_t            op_b,
    output mtp_fp_t            op_c,
    output logic    [TagW-1:0] op_tag,
    input  logic               res_valid,
    input  logic    [TagW-1:0] res_tag,
    input  mtp_fp_t            res_value,

    output logic idle
);

  localparam int unsigned InFlightW = 4;

  typedef enum logic [2:0] {
    DampIdle,
    DampClear,
    DampWait,
    DampReal,
    DampImag
  } damp_state_e;

  // mu / 128 as a single, exact for every 8-bit mu
  function automatic mtp_fp_t step_size(logic [7:0] value);
    logic [ 7:0] exponent;
    logic [22:0] fraction;
    step_size = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[bit_index]) begin
        exponent  = 8'(127 - 7 + bit_index);
        fraction  = {value, 15'b0} << (8 - bit_index);
        step_size = {1'b0, exponent, fraction};
      end
    end
  endfunction

  damp_state_e state_q;
  logic [CoefIdxW-1:0] clear_index_q;
  mtp_fp_t mu_q;
  mtp_delta_t beat_q;
  logic [InFlightW-1:0] in_flight_q;
  mtp_fp_t real_q;
  logic issue;
  logic beat_fire;

  assign delta_ready = (state_q == DampWait) && !abort;
  assign beat_fire = delta_valid && delta_ready;
  assign issue = (state_q == DampReal) || (state_q == DampImag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DampIdle;
      clear_index_q <= '0;
      mu_q <= '0;
      beat_q <= '0;
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightW'(issue) - InFlightW'(res_valid);
      if (beat_fire) begin
        beat_q <= delta;
      end

      case (state_q)
        DampIdle: begin
          if (start) begin
            state_q <= DampClear;
            clear_index_q <= '0;
            mu_q <= step_size(mu);
          end
        end
        DampClear: begin
          clear_index_q <= clear_index_q + CoefIdxW'(1);
          if (clear_index_q == CoefIdxW'(MaxCoefs - 1)) begin
            state_q <= DampWait;
          end
        end
        DampWait: begin
          if (abort) begin
            state_q <= DampIdle;
          end else if (beat_fire) begin
            state_q <= DampReal;
          end
        end
        DampReal: state_q <= DampImag;
        DampImag: state_q <= abort ? DampIdle : DampWait;
        default:  state_q <= DampIdle;
      endcase

      if (abort && state_q == DampClear) begin
        state_q <= DampIdle;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid && !res_tag[CoefIdxW]) begin
      real_q <= res_value;
    end
  end

  // Reads of the last good set
  assign rd_en = beat_fire;
  assign rd_index = delta.index;

  // Operations, rail by rail
  assign op_valid = issue;
  assign op_a = mu_q;
  assign op_b = (state_q == DampImag) ? beat_q.value.im : beat_q.value.re;
  assign op_c = (state_q == DampImag) ? rd_data.im : rd_data.re;
  assign op_tag = TagW'({state_q == DampImag, beat_q.index});

  // Trial set writes
  always_comb begin
    wr_en = 1'b0;
    wr_index = '0;
    wr_data = '0;
    if (state_q == DampClear) begin
      wr_en = 1'b1;
      wr_index = clear_index_q;
    end else if (res_valid && res_tag[CoefIdxW]) begin
      wr_en = 1'b1;
      wr_index = res_tag[CoefIdxW-1:0];
      wr_data.re = real_q;
      wr_data.im = res_value;
    end
  end

  logic unused_last;

  assign unused_last = beat_q.last;
  assign idle = (state_q == DampIdle || state_q == DampWait) && in_flight_q == '0;

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> delta.index < CoefIdxW'(MaxCoefs))
  else $error("mtp_coef_damp: step index beyond the last coefficient");

  assert property (@(posedge clk) disable iff (!rst_n) !(state_q == DampClear && res_valid))
  else $error("mtp_coef_damp: result while the trial set is cleared");

  assert property (@(posedge clk) disable iff (!rst_n) !(in_flight_q == '0 && res_valid))
  else $error("mtp_coef_damp: result with no operation in flight");
`endif

endmodule
