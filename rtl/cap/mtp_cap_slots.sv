// Capture slot ownership and the effective capture length.
module mtp_cap_slots
  import mtp_pkg::*;
#(
    localparam int unsigned NumSlots = 1 << CapSlotW
) (
    input  logic                clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [ CapLenW-1:0] cap_len,
    input  logic                alloc_valid,
    output logic                alloc_ok,
    output logic [CapSlotW-1:0] alloc_slot,
    input  logic                cap_end_valid,
    input  logic [CapSlotW-1:0] cap_end_slot,
    input  logic                cap_end_keep,
    input  logic                hold_release_valid,
    input  logic [CapSlotW-1:0] hold_release_slot,
    input  logic                exp_acquire_valid,
    input  logic [CapSlotW-1:0] exp_acquire_slot,
    output logic                exp_acquire_ok,
    input  logic                exp_release_valid,
    input  logic [CapSlotW-1:0] exp_release_slot,
    output logic [NumSlots-1:0] slot_free,
    output logic [ CapLenW-1:0] eff_len
);

  localparam logic [CapLenW-1:0] Len2048 = 2'd0;
  localparam logic [CapLenW-1:0] Len4096 = 2'd1;
  localparam logic [CapLenW-1:0] LenLongest = 2'd2;

  logic [NumSlots-1:0] capture_q;
  logic [NumSlots-1:0] hold_q;
  logic [NumSlots-1:0] export_q;
  logic [ CapLenW-1:0] eff_len_q;

  logic [NumSlots-1:0] exists;
  logic [NumSlots-1:0] owned;
  logic [NumSlots-1:0] alloc_set;
  logic [NumSlots-1:0] end_clear;
  logic [NumSlots-1:0] keep_set;
  logic [NumSlots-1:0] hold_clear;
  logic [NumSlots-1:0] export_set;
  logic [NumSlots-1:0] export_clear;
  logic [ CapLenW-1:0] len_request;

  // Slots of the effective length
  always_comb begin
    case (eff_len_q)
      Len2048: exists = 4'b1111;
      Len4096: exists = 4'b0011;
      default: exists = 4'b0001;
    endcase
  end

  assign owned = capture_q | hold_q | export_q;
  assign slot_free = exists & ~owned;
  assign eff_len = eff_len_q;

  // Allocation, lowest free slot
  assign alloc_ok = slot_free != '0;

  always_comb begin
    logic found;
    found = 1'b0;
    alloc_slot = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (!found && slot_free[s]) begin
        found = 1'b1;
        alloc_slot = CapSlotW'(s);
      end
    end
  end

  assign exp_acquire_ok = exists[exp_acquire_slot] && hold_q[exp_acquire_slot]
      && !export_q[exp_acquire_slot];

  // Commands
  always_comb begin
    alloc_set = '0;
    end_clear = '0;
    keep_set = '0;
    hold_clear = '0;
    export_set = '0;
    export_clear = '0;
    alloc_set[alloc_slot] = alloc_valid && alloc_ok;
    end_clear[cap_end_slot] = cap_end_valid;
    keep_set[cap_end_slot] = cap_end_valid && cap_end_keep;
    hold_clear[hold_release_slot] = hold_release_valid;
    export_set[exp_acquire_slot] = exp_acquire_valid && exp_acquire_ok;
    export_clear[exp_release_slot] = exp_release_valid;
  end

  assign len_request = (cap_len > LenLongest) ? LenLongest : cap_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
      hold_q <= '0;
      export_q <= '0;
      eff_len_q <= '0;
    end else begin
      capture_q <= (capture_q & ~end_clear) | alloc_set;
      hold_q <= (hold_q & ~hold_clear) | keep_set;
      export_q <= (export_q & ~export_clear) | export_set;
      if (owned == '0 && !alloc_valid) begin
        eff_len_q <= len_request;
      end
    end
  end

`ifndef SYNTHESIS
  a_cap_end_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cap_end_valid |-> capture_q[cap_end_slot]);

  a_exp_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) exp_release_valid |-> export_q[exp_release_slot]);

  a_owned_exist :
  assert property (@(posedge clk) disable iff (!rst_n) (owned & ~exists) == '0);

  a_capture_alone :
  assert property (@(posedge clk) disable iff (!rst_n) (capture_q & hold_q) == '0);

  a_eff_len_valid :
  assert property (@(posedge clk) disable iff (!rst_n) eff_len_q <= LenLongest);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc_ok |-> exists[alloc_slot] && !owned[alloc_slot]);

  a_export_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_acquire_ok |-> exists[exp_acquire_slot] && hold_q[exp_acquire_slot]);

  // A new length waits until no slot of the old one is owned
  a_len_change_free :
  assert property (@(posedge clk) disable iff (!rst_n) eff_len_q != $past(
      eff_len_q
  ) |-> $past(
      owned
  ) == '0);

  // A slot stays owned until every owner has released it, and is free right after
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    logic released;

    assign released = (!capture_q[s] || end_clear[s]) && (!hold_q[s] || hold_clear[s]) &&
        (!export_q[s] || export_clear[s]) && !keep_set[s] && !export_set[s];

    a_owned_until_released :
    assert property (@(posedge clk) disable iff (!rst_n) owned[s] && !released |=> owned[s]);

    a_free_when_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned[s] && released && !alloc_set[s] |=> !owned[s]);
  end
`endif

endmodule
