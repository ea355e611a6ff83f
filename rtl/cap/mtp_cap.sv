// Capture memory of 2,048 words of 256 bits, shared by two writers and two readers.
// Writer words wait in small FIFOs, the arbiter grants one requester per clock,
// and the granted access is registered and sent to one of eight RAM instances
// in the next cycle. Read words return on the reader's own port three clocks
// after the grant.
module mtp_cap
  import mtp_pkg::*;
#(
    parameter type req_t = mtp_cap_req_t,
    parameter type rsp_t = mtp_cap_rsp_t,
    localparam int unsigned FifoDepth = 4,
    localparam int unsigned LevelW = $clog2(FifoDepth + 1),
    localparam int unsigned NumSlots = 1 << CapSlotW
) (
    input  logic                        clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_arb_cfg_t                arb_cfg,
    input  logic         [ CapLenW-1:0] cap_len,
    // Writers
    input  logic                        ref_push_valid,
    input  req_t                        ref_push,
    input  logic                        fb_push_valid,
    input  req_t                        fb_push,
    output logic         [  LevelW-1:0] ref_level,
    output logic         [  LevelW-1:0] fb_level,
    // Readers
    input  logic                        adapt_req_valid,
    output logic                        adapt_req_ready,
    input  req_t                        adapt_req,
    output logic                        adapt_rsp_valid,
    output rsp_t                        adapt_rsp,
    input  logic                        exp_req_valid,
    output logic                        exp_req_ready,
    input  req_t                        exp_req,
    output logic                        exp_rsp_valid,
    output rsp_t                        exp_rsp,
    // Slots
    input  logic                        alloc_valid,
    output logic                        alloc_ok,
    output logic         [CapSlotW-1:0] alloc_slot,
    input  logic                        cap_end_valid,
    input  logic         [CapSlotW-1:0] cap_end_slot,
    input  logic                        cap_end_keep,
    input  logic                        hold_release_valid,
    input  logic         [CapSlotW-1:0] hold_release_slot,
    input  logic                        exp_acquire_valid,
    input  logic         [CapSlotW-1:0] exp_acquire_slot,
    output logic                        exp_acquire_ok,
    input  logic                        exp_release_valid,
    input  logic         [CapSlotW-1:0] exp_release_slot,
    output logic         [NumSlots-1:0] slot_free,
    output logic         [ CapLenW-1:0] eff_len
);

  localparam int unsigned Macros = 8;
  localparam int unsigned MacroWords = CapWords / Macros;
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned MacroSelW = CapAddrW - MacroAddrW;
  localparam int unsigned RegionBit = CapAddrW - 1;

  logic ref_in_ready;
  logic ref_out_valid;
  logic fb_in_ready;
  logic fb_out_valid;
  // The write bit of a FIFO head is always set, which is asserted at the push ports.
  /* verilator lint_off UNUSEDSIGNAL */
  req_t ref_head;
  req_t fb_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CapRequesters-1:0] grant;

  logic access_valid_q;
  logic access_write_q;
  logic access_adapt_q;
  logic access_exp_q;
  logic [CapAddrW-1:0] access_addr_q;
  logic [CapWordW-1:0] access_wdata_q;

  logic read_adapt_q;
  logic read_exp_q;
  logic [MacroSelW-1:0] read_sel_q;
  logic [Macros-1:0][CapWordW-1:0] macro_rdata;

  logic rsp_adapt_q;
  logic rsp_exp_q;
  logic [CapWordW-1:0] rsp_data_q;

  // Writer FIFOs
  mtp_fifo #(
      .data_t(req_t),
      .Depth (FifoDepth)
  ) u_ref_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ref_push_valid),
      .in_ready (ref_in_ready),
      .in_data  (ref_push),
      .out_valid(ref_out_valid),
      .out_ready(grant[ReqRef]),
      .out_data (ref_head),
      .count    (ref_level)
  );

  mtp_fifo #(
      .data_t(req_t),
      .Depth (FifoDepth)
  ) u_fb_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fb_push_valid),
      .in_ready (fb_in_ready),
      .in_data  (fb_push),
      .out_valid(fb_out_valid),
      .out_ready(grant[ReqFb]),
      .out_data (fb_head),
      .count    (fb_level)
  );

  // Arbiter
  mtp_cap_arb #(
      .FifoDepth(FifoDepth),
      .WarnFree (1)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_cfg    (arb_cfg),
      .ref_level  (ref_level),
      .fb_level   (fb_level),
      .ref_push   (ref_push_valid),
      .fb_push    (fb_push_valid),
      .adapt_valid(adapt_req_valid),
      .exp_valid  (exp_req_valid),
      .grant      (grant)
  );

  assign adapt_req_ready = grant[ReqAdapt];
  assign exp_req_ready   = grant[ReqExport];

  // Access register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid_q <= 1'b0;
      access_write_q <= 1'b0;
      access_adapt_q <= 1'b0;
      access_exp_q   <= 1'b0;
    end else begin
      access_valid_q <= grant != '0;
      access_write_q <= grant[ReqRef] || grant[ReqFb];
      access_adapt_q <= grant[ReqAdapt];
      access_exp_q   <= grant[ReqExport];
    end
  end

  always_ff @(posedge clk) begin
    if (grant[ReqRef]) begin
      access_addr_q  <= ref_head.addr;
      access_wdata_q <= ref_head.wdata;
    end else if (grant[ReqFb]) begin
      access_addr_q  <= fb_head.addr;
      access_wdata_q <= fb_head.wdata;
    end else if (grant[ReqAdapt]) begin
      access_addr_q <= adapt_req.addr;
    end else if (grant[ReqExport]) begin
      access_addr_q <= exp_req.addr;
    end
  end

  // Memory
  for (genvar m = 0; m < Macros; m++) begin : g_macro
    localparam logic [MacroSelW-1:0] MacroIndex = m;

    mtp_ram_sp #(
        .Width(CapWordW),
        .Depth(MacroWords)
    ) u_ram (
        .clk  (clk),
        .en   (access_valid_q && access_addr_q[CapAddrW-1-:MacroSelW] == MacroIndex),
        .we   (access_write_q),
        .addr (access_addr_q[MacroAddrW-1:0]),
        .wdata(access_wdata_q),
        .rdata(macro_rdata[m])
    );
  end

  // Read return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_adapt_q <= 1'b0;
      read_exp_q <= 1'b0;
      rsp_adapt_q <= 1'b0;
      rsp_exp_q <= 1'b0;
    end else begin
      read_adapt_q <= access_adapt_q;
      read_exp_q <= access_exp_q;
      rsp_adapt_q <= read_adapt_q;
      rsp_exp_q <= read_exp_q;
    end
  end

  always_ff @(posedge clk) begin
    read_sel_q <= access_addr_q[CapAddrW-1-:MacroSelW];
    if (read_adapt_q || read_exp_q) begin
      rsp_data_q <= macro_rdata[read_sel_q];
    end
  end

  assign adapt_rsp_valid = rsp_adapt_q;
  assign exp_rsp_valid   = rsp_exp_q;

  always_comb begin
    adapt_rsp = '0;
    adapt_rsp.rdata = rsp_data_q;
    exp_rsp = '0;
    exp_rsp.rdata = rsp_data_q;
  end

  // Slots
  mtp_cap_slots u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .cap_len           (cap_len),
      .alloc_valid       (alloc_valid),
      .alloc_ok          (alloc_ok),
      .alloc_slot        (alloc_slot),
      .cap_end_valid     (cap_end_valid),
      .cap_end_slot      (cap_end_slot),
      .cap_end_keep      (cap_end_keep),
      .hold_release_valid(hold_release_valid),
      .hold_release_slot (hold_release_slot),
      .exp_acquire_valid (exp_acquire_valid),
      .exp_acquire_slot  (exp_acquire_slot),
      .exp_acquire_ok    (exp_acquire_ok),
      .exp_release_valid (exp_release_valid),
      .exp_release_slot  (exp_release_slot),
      .slot_free         (slot_free),
      .eff_len           (eff_len)
  );

`ifndef SYNTHESIS
  a_ref_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) ref_push_valid |-> ref_in_ready);

  a_fb_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) fb_push_valid |-> fb_in_ready);

  a_ref_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant[ReqRef] |-> ref_out_valid);

  a_fb_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant[ReqFb] |-> fb_out_valid);

  a_ref_push_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_push_valid |=> !ref_push_valid ##1 !ref_push_valid ##1 !ref_push_valid);

  a_fb_push_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_push_valid |=> !fb_push_valid ##1 !fb_push_valid ##1 !fb_push_valid);

  a_ref_push_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_push_valid |-> ref_push.write && !ref_push.addr[RegionBit]);

  a_fb_push_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_push_valid |-> fb_push.write && fb_push.addr[RegionBit]);

  a_adapt_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_req_valid |-> !adapt_req.write);

  a_exp_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) exp_req_valid |-> !exp_req.write);

  a_adapt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_req_valid && !adapt_req_ready |=> adapt_req_valid && $stable(
      adapt_req
  ));

  a_exp_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_req_valid && !exp_req_ready |=> exp_req_valid && $stable(
      exp_req
  ));

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(adapt_rsp_valid && exp_rsp_valid));

  // Writer words in order
  // Every pushed word is queued here and must be the next write of its writer at the macro
  // ports, so a dropped, repeated or misplaced word fails. A write in cycle t belongs to the
  // writer granted in cycle t - 1.
  localparam int unsigned Writers = 2;
  localparam int unsigned ShadowW = $clog2(FifoDepth + 2);

  logic [Macros-1:0] macro_enable;
  logic [Macros-1:0] macro_write;
  logic [Macros-1:0][CapAddrW-1:0] macro_addr;
  logic [Macros-1:0][CapWordW-1:0] macro_wdata;
  logic [CapAddrW-1:0] write_addr;
  logic [CapWordW-1:0] write_data;
  logic [Writers-1:0] writer_push;
  req_t [Writers-1:0] writer_word;
  logic [Writers-1:0] writer_granted_q;
  logic [Writers-1:0] writer_write;
  logic [Writers-1:0][ShadowW-1:0] shadow_count_q;
  req_t [Writers-1:0][FifoDepth:0] shadow_q;

  for (genvar m = 0; m < Macros; m++) begin : g_port
    assign macro_enable[m] = g_macro[m].u_ram.en;
    assign macro_write[m]  = g_macro[m].u_ram.en && g_macro[m].u_ram.we;
    assign macro_addr[m]   = {MacroSelW'(m), g_macro[m].u_ram.addr};
    assign macro_wdata[m]  = g_macro[m].u_ram.wdata;
  end

  always_comb begin
    write_addr = '0;
    write_data = '0;
    for (int unsigned m = 0; m < Macros; m++) begin
      if (macro_write[m]) begin
        write_addr = write_addr | macro_addr[m];
        write_data = write_data | macro_wdata[m];
      end
    end
  end

  assign writer_push  = {fb_push_valid, ref_push_valid};
  assign writer_word  = {fb_push, ref_push};
  assign writer_write = writer_granted_q & {Writers{macro_write != '0}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_granted_q <= '0;
      shadow_count_q   <= '0;
    end else begin
      writer_granted_q <= {grant[ReqFb], grant[ReqRef]};
      for (int unsigned w = 0; w < Writers; w++) begin
        shadow_count_q[w] <= shadow_count_q[w] + ShadowW'(writer_push[w])
            - ShadowW'(writer_write[w]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < Writers; w++) begin
      if (writer_write[w]) begin
        for (int unsigned i = 0; i < FifoDepth; i++) begin
          shadow_q[w][i] <= shadow_q[w][i+1];
        end
      end
      if (writer_push[w]) begin
        shadow_q[w][shadow_count_q[w]-ShadowW'(writer_write[w])] <= writer_word[w];
      end
    end
  end

  a_one_macro :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(macro_enable));

  a_write_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (macro_write != '0) == (writer_granted_q != '0));

  for (genvar w = 0; w < Writers; w++) begin : g_word_order
    a_write_pushed :
    assert property (@(posedge clk) disable iff (!rst_n) writer_write[w] |-> shadow_count_q[w] != '0);

    a_write_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_write[w] |-> write_addr == shadow_q[w][0].addr && write_data == shadow_q[w][0].wdata);

    a_words_pending :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q[w] <= ShadowW'(FifoDepth));
  end
`endif

endmodule
