// NMSE task of the adaptation engine: complex gain, corrected NMSE and its
// standard error from the alignment sums. A short program runs in order on the
// module's own converter, multiplier, adder and rsqrt unit, and each operation
// issues as soon as a scoreboard shows its operands written, so independent
// operations go back to back. An abort waits for the units to drain.
module mtp_adapt_nmse
  import mtp_pkg::*;
#(
    parameter type req_t = mtp_align_result_t,
    parameter type rsp_t = mtp_nmse_result_t
) (
    input  logic    clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic    req_valid,
    output logic    req_ready,
    // The task reads only the sums and the count of the alignment result.
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t    req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mtp_fp_t noise_power,
    // The port name is fixed by the engine's interface, so the C++ word warning is waived.
    /* verilator lint_off SYMRSVDWORD */
    input  logic    abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic    done,
    output rsp_t    result
);

  localparam int unsigned SlotW = 5;
  localparam int unsigned Slots = 32;
  localparam int unsigned ProgramLength = 30;
  localparam int unsigned PcW = 5;
  localparam int unsigned I2fLatency = 3;
  localparam int unsigned DrainW = 5;
  localparam mtp_fp_t One = 32'h3f80_0000;

  // Operand slots: 0-4 converted inputs, 5-6 constants, 7 and up results
  localparam logic [SlotW-1:0] SlotUu = 5'd0;
  localparam logic [SlotW-1:0] SlotYy = 5'd1;
  localparam logic [SlotW-1:0] SlotYuRe = 5'd2;
  localparam logic [SlotW-1:0] SlotYuIm = 5'd3;
  localparam logic [SlotW-1:0] SlotCount = 5'd4;
  localparam logic [SlotW-1:0] SlotNoise = 5'd5;
  localparam logic [SlotW-1:0] SlotOne = 5'd6;
  localparam logic [SlotW-1:0] SlotRsqrtUu = 5'd7;
  localparam logic [SlotW-1:0] SlotProdYyUu = 5'd8;
  localparam logic [SlotW-1:0] SlotSquareRe = 5'd9;
  localparam logic [SlotW-1:0] SlotSquareIm = 5'd10;
  localparam logic [SlotW-1:0] SlotNoiseCount = 5'd11;
  localparam logic [SlotW-1:0] SlotRsqrtProd = 5'd12;
  localparam logic [SlotW-1:0] SlotRsqrtYy = 5'd13;
  localparam logic [SlotW-1:0] SlotRsqrtCount = 5'd14;
  localparam logic [SlotW-1:0] SlotPowerYu = 5'd15;
  localparam logic [SlotW-1:0] SlotRcpUu = 5'd16;
  localparam logic [SlotW-1:0] SlotGainRe = 5'd17;
  localparam logic [SlotW-1:0] SlotGainIm = 5'd18;
  localparam logic [SlotW-1:0] SlotRcpProd = 5'd19;
  localparam logic [SlotW-1:0] SlotRcpYy = 5'd20;
  localparam logic [SlotW-1:0] SlotRho = 5'd21;
  localparam logic [SlotW-1:0] SlotRatio = 5'd22;
  localparam logic [SlotW-1:0] SlotOneMinusRho = 5'd23;
  localparam logic [SlotW-1:0] SlotNmse = 5'd24;
  localparam logic [SlotW-1:0] SlotTwiceNmse = 5'd25;
  localparam logic [SlotW-1:0] SlotNoiseLevel = 5'd26;
  localparam logic [SlotW-1:0] SlotNoiseTerm = 5'd27;
  localparam logic [SlotW-1:0] SlotRsqrtTerm = 5'd28;
  localparam logic [SlotW-1:0] SlotFourthRoot = 5'd29;
  localparam logic [SlotW-1:0] SlotRootTerm = 5'd30;
  localparam logic [SlotW-1:0] SlotSigma = 5'd31;

  // Slots that hold their value from the accept on
  localparam logic [Slots-1:0] ConstantSlots = 1 << SlotNoise | 1 << SlotOne;

  typedef enum logic [1:0] {
    OpI2f   = 2'd0,
    OpMul   = 2'd1,
    OpAdd   = 2'd2,
    OpRsqrt = 2'd3
  } op_e;

  typedef struct packed {
    op_e              op;
    logic             sub;
    logic [SlotW-1:0] src_a;
    logic [SlotW-1:0] src_b;
    logic [SlotW-1:0] dest;
  } instr_t;

  typedef enum logic [1:0] {
    StateIdle,
    StateRun,
    StateDrain
  } state_e;

  // Program
  function automatic instr_t program_at(logic [PcW-1:0] pc);
    instr_t word;
    word = '{op: OpI2f, sub: 1'b0, src_a: SlotUu, src_b: SlotUu, dest: SlotUu};
    case (pc)
      5'd1: word = '{op: OpI2f, sub: 1'b0, src_a: SlotYy, src_b: SlotYy, dest: SlotYy};
      5'd2: word = '{op: OpI2f, sub: 1'b0, src_a: SlotYuRe, src_b: SlotYuRe, dest: SlotYuRe};
      5'd3: word = '{op: OpI2f, sub: 1'b0, src_a: SlotYuIm, src_b: SlotYuIm, dest: SlotYuIm};
      5'd4:
      word = '{op: OpI2f, sub: 1'b0, src_a: SlotCount, src_b: SlotCount, dest: SlotCount};
      5'd5: word = '{op: OpRsqrt, sub: 1'b0, src_a: SlotUu, src_b: SlotUu, dest: SlotRsqrtUu};
      5'd6: word = '{op: OpMul, sub: 1'b0, src_a: SlotYy, src_b: SlotUu, dest: SlotProdYyUu};
      5'd7:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotYuRe, src_b: SlotYuRe, dest: SlotSquareRe};
      5'd8:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotYuIm, src_b: SlotYuIm, dest: SlotSquareIm};
      5'd9:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotNoise, src_b: SlotCount, dest: SlotNoiseCount};
      5'd10:
      word = '{
          op: OpRsqrt,
          sub: 1'b0,
          src_a: SlotProdYyUu,
          src_b: SlotProdYyUu,
          dest: SlotRsqrtProd
      };
      5'd11: word = '{op: OpRsqrt, sub: 1'b0, src_a: SlotYy, src_b: SlotYy, dest: SlotRsqrtYy};
      5'd12:
      word = '{
          op: OpRsqrt,
          sub: 1'b0,
          src_a: SlotCount,
          src_b: SlotCount,
          dest: SlotRsqrtCount
      };
      5'd13:
      word = '{
          op: OpAdd,
          sub: 1'b0,
          src_a: SlotSquareRe,
          src_b: SlotSquareIm,
          dest: SlotPowerYu
      };
      5'd14:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotRsqrtUu, src_b: SlotRsqrtUu, dest: SlotRcpUu};
      5'd15:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotYuRe, src_b: SlotRcpUu, dest: SlotGainRe};
      5'd16:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotYuIm, src_b: SlotRcpUu, dest: SlotGainIm};
      5'd17:
      word = '{
          op: OpMul,
          sub: 1'b0,
          src_a: SlotRsqrtProd,
          src_b: SlotRsqrtProd,
          dest: SlotRcpProd
      };
      5'd18:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotRsqrtYy, src_b: SlotRsqrtYy, dest: SlotRcpYy};
      5'd19:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotPowerYu, src_b: SlotRcpProd, dest: SlotRho};
      5'd20:
      word = '{op: OpMul, sub: 1'b0, src_a: SlotNoiseCount, src_b: SlotRcpYy, dest: SlotRatio};
      5'd21:
      word = '{op: OpAdd, sub: 1'b1, src_a: SlotOne, src_b: SlotRho, dest: SlotOneMinusRho};
      5'd22:
      word = '{op: OpAdd, sub: 1'b1, src_a: SlotOneMinusRho, src_b: SlotRatio, dest: SlotNmse};

      // Standard error, sqrt(r * (r + 2 x) / count)
      5'd23:
      word = '{op: OpAdd, sub: 1'b0, src_a: SlotNmse, src_b: SlotNmse, dest: SlotTwiceNmse};
      5'd24:
      word = '{
          op: OpAdd,
          sub: 1'b0,
          src_a: SlotRatio,
          src_b: SlotTwiceNmse,
          dest: SlotNoiseLevel
      };
      5'd25:
      word = '{
          op: OpMul,
          sub: 1'b0,
          src_a: SlotRatio,
          src_b: SlotNoiseLevel,
          dest: SlotNoiseTerm
      };
      5'd26:
      word = '{
          op: OpRsqrt,
          sub: 1'b0,
          src_a: SlotNoiseTerm,
          src_b: SlotNoiseTerm,
          dest: SlotRsqrtTerm
      };
      5'd27:
      word = '{
          op: OpRsqrt,
          sub: 1'b0,
          src_a: SlotRsqrtTerm,
          src_b: SlotRsqrtTerm,
          dest: SlotFourthRoot
      };
      5'd28:
      word = '{
          op: OpMul,
          sub: 1'b0,
          src_a: SlotFourthRoot,
          src_b: SlotFourthRoot,
          dest: SlotRootTerm
      };
      5'd29:
      word = '{
          op: OpMul,
          sub: 1'b0,
          src_a: SlotRootTerm,
          src_b: SlotRsqrtCount,
          dest: SlotSigma
      };
      default: ;
    endcase
    return word;
  endfunction

  // Control
  state_e state_q;
  logic alive_q;
  logic [PcW-1:0] pc_q;
  logic [DrainW-1:0] drain_q;
  logic [Slots-1:0] ready_q;
  logic accept;
  logic issue;
  logic finished;
  instr_t instr;

  // Ready stays low until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign req_ready = alive_q && state_q == StateIdle;
  assign accept = req_valid && req_ready;
  assign instr = program_at(pc_q);
  assign issue = state_q == StateRun && !abort && 32'(pc_q) < ProgramLength &&
      (instr.op == OpI2f || (ready_q[instr.src_a] && ready_q[instr.src_b]));
  assign finished = state_q == StateRun && !abort && 32'(pc_q) == ProgramLength &&
      ready_q[SlotNmse] && ready_q[SlotSigma] && ready_q[SlotGainRe] && ready_q[SlotGainIm];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateIdle;
      pc_q <= '0;
      drain_q <= '0;
    end else begin
      case (state_q)
        StateIdle: begin
          pc_q <= '0;
          if (accept) begin
            state_q <= abort ? StateDrain : StateRun;
            drain_q <= DrainW'(FpRsqrtLatency);
          end
        end
        StateRun: begin
          if (abort) begin
            state_q <= StateDrain;
          end else if (finished) begin
            state_q <= StateIdle;
          end
          if (issue) begin
            pc_q <= pc_q + PcW'(1);
          end
        end
        default: begin
          drain_q <= drain_q - DrainW'(1);
          if (drain_q == '0) begin
            state_q <= StateIdle;
          end
        end
      endcase
    end
  end

  // Request capture
  logic signed [AccW-1:0] int_q[5];
  mtp_fp_t noise_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      int_q[SlotUu[2:0]] <= req.suu;
      int_q[SlotYy[2:0]] <= req.syy;
      int_q[SlotYuRe[2:0]] <= req.syu_re;
      int_q[SlotYuIm[2:0]] <= req.syu_im;
      int_q[SlotCount[2:0]] <= AccW'(req.count);
      noise_q <= noise_power;
    end
  end

  // Operand reads
  mtp_fp_t slot_q[Slots];
  mtp_fp_t operand_a;
  mtp_fp_t operand_b;

  function automatic mtp_fp_t read_slot(logic [SlotW-1:0] index);
    case (index)
      SlotNoise: return noise_q;
      SlotOne:   return One;
      default:   return slot_q[index];
    endcase
  endfunction

  assign operand_a = read_slot(instr.src_a);
  assign operand_b = read_slot(instr.src_b);

  // Units
  logic i2f_out_valid;
  logic mul_out_valid;
  logic add_out_valid;
  logic rsqrt_out_valid;
  mtp_fp_t i2f_result;
  mtp_fp_t mul_result;
  mtp_fp_t add_result;
  mtp_fp_t rsqrt_result;

  mtp_fp_i2f u_i2f (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue && instr.op == OpI2f),
      .a        (int_q[instr.src_a[2:0]]),
      .scale    (6'd0),
      .out_valid(i2f_out_valid),
      .result   (i2f_result)
  );

  mtp_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue && instr.op == OpMul),
      .a        (operand_a),
      .b        (operand_b),
      .out_valid(mul_out_valid),
      .result   (mul_result)
  );

  mtp_fp_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue && instr.op == OpAdd),
      .a        (operand_a),
      .b        (operand_b),
      .sub      (instr.sub),
      .out_valid(add_out_valid),
      .result   (add_result)
  );

  mtp_fp_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue && instr.op == OpRsqrt),
      .a        (operand_a),
      .out_valid(rsqrt_out_valid),
      .result   (rsqrt_result)
  );

  // Destination tags beside each pipeline
  logic [SlotW-1:0] i2f_dest_q[I2fLatency];
  logic [SlotW-1:0] mul_dest_q[FpMulLatency];
  logic [SlotW-1:0] add_dest_q[FpAddLatency];
  logic [SlotW-1:0] rsqrt_dest_q[FpRsqrtLatency];

  always_ff @(posedge clk) begin
    i2f_dest_q[0]   <= instr.dest;
    mul_dest_q[0]   <= instr.dest;
    add_dest_q[0]   <= instr.dest;
    rsqrt_dest_q[0] <= instr.dest;
    for (int s = 1; s < I2fLatency; s++) begin
      i2f_dest_q[s] <= i2f_dest_q[s-1];
    end
    for (int s = 1; s < FpMulLatency; s++) begin
      mul_dest_q[s] <= mul_dest_q[s-1];
    end
    for (int s = 1; s < FpAddLatency; s++) begin
      add_dest_q[s] <= add_dest_q[s-1];
    end
    for (int s = 1; s < FpRsqrtLatency; s++) begin
      rsqrt_dest_q[s] <= rsqrt_dest_q[s-1];
    end
  end

  // Write-back and scoreboard
  // Results of an aborted task still land while draining, and the next accept
  // clears the scoreboard only after the drain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else if (accept) begin
      ready_q <= ConstantSlots;
    end else begin
      if (i2f_out_valid) begin
        ready_q[i2f_dest_q[I2fLatency-1]] <= 1'b1;
      end
      if (mul_out_valid) begin
        ready_q[mul_dest_q[FpMulLatency-1]] <= 1'b1;
      end
      if (add_out_valid) begin
        ready_q[add_dest_q[FpAddLatency-1]] <= 1'b1;
      end
      if (rsqrt_out_valid) begin
        ready_q[rsqrt_dest_q[FpRsqrtLatency-1]] <= 1'b1;
      end
    end
  end

  // The NMSE is clamped as it is written, because the standard error is formed from the
  // clamped value. Only a finite negative value becomes +0, so that an infinite noise ratio
  // still reaches the manager as a non-finite NMSE.
  logic add_to_nmse;
  logic add_negative;
  mtp_fp_t add_written;

  assign add_to_nmse  = add_dest_q[FpAddLatency-1] == SlotNmse;
  assign add_negative = add_result[FpW-1] && add_result[FpW-2-:8] != '1;
  assign add_written  = add_to_nmse && add_negative ? '0 : add_result;

  always_ff @(posedge clk) begin
    if (i2f_out_valid) begin
      slot_q[i2f_dest_q[I2fLatency-1]] <= i2f_result;
    end
    if (mul_out_valid) begin
      slot_q[mul_dest_q[FpMulLatency-1]] <= mul_result;
    end
    if (add_out_valid) begin
      slot_q[add_dest_q[FpAddLatency-1]] <= add_written;
    end
    if (rsqrt_out_valid) begin
      slot_q[rsqrt_dest_q[FpRsqrtLatency-1]] <= rsqrt_result;
    end
  end

  // Result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= finished || (state_q == StateDrain && drain_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (finished) begin
      result.aborted <= 1'b0;
      result.nmse <= slot_q[SlotNmse];
      result.sigma <= slot_q[SlotSigma];
      result.gain.re <= slot_q[SlotGainRe];
      result.gain.im <= slot_q[SlotGainIm];
    end else if (state_q == StateDrain && drain_q == '0) begin
      result <= '0;
      result.aborted <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_one_write_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mul_out_valid && add_out_valid) |-> mul_dest_q[FpMulLatency-1] != add_dest_q[FpAddLatency-1]);

  a_no_issue_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> state_q == StateRun);

  a_done_from_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(state_q) != StateIdle);

  a_drain_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateDrain |-> 32'(drain_q) <= FpRsqrtLatency);

  a_nmse_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished |-> !slot_q[SlotNmse][FpW-1] || slot_q[SlotNmse][FpW-2-:8] == '1);

  a_drain_ends_in_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == StateDrain && drain_q == '0) |=> done && result.aborted);
`endif

endmodule
