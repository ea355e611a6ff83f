// The release and the mutant generator, each with play_q, play_high_q, starting and above
// exposed, and a shadow of the last start's above for each
module equiv_inv (
    input          clk,
    input          rst_n,
    input  [  2:0] slot,
    input          alloc,
    input          alloc_lane,
    input          alloc_bank,
    input  [  6:0] alloc_length,
    input          alloc_hit,
    input  [ 31:0] alloc_scale,
    input  [511:0] row0_copy,
    input  [255:0] rd_data
);
  wire       gold_play;
  wire [7:0] gold_high;
  wire       gold_starting;
  wire [7:0] gold_above;
  wire       gate_play;
  wire [7:0] gate_high;
  wire       gate_starting;
  wire [7:0] gate_above;
  reg  [7:0] gold_shadow;
  reg  [7:0] gate_shadow;

  gold u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (slot),
      .alloc       (alloc),
      .alloc_lane  (alloc_lane),
      .alloc_bank  (alloc_bank),
      .alloc_length(alloc_length),
      .alloc_hit   (alloc_hit),
      .alloc_scale (alloc_scale),
      .row0_copy   (row0_copy),
      .rd_data     (rd_data),
      .play_q      (gold_play),
      .play_high_q (gold_high),
      .starting    (gold_starting),
      .above       (gold_above)
  );

  gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (slot),
      .alloc       (alloc),
      .alloc_lane  (alloc_lane),
      .alloc_bank  (alloc_bank),
      .alloc_length(alloc_length),
      .alloc_hit   (alloc_hit),
      .alloc_scale (alloc_scale),
      .row0_copy   (row0_copy),
      .rd_data     (rd_data),
      .play_q      (gate_play),
      .play_high_q (gate_high),
      .starting    (gate_starting),
      .above       (gate_above)
  );

  always @(posedge clk) begin
    if (gold_starting) gold_shadow <= gold_above;
    if (gate_starting) gate_shadow <= gate_above;
  end

  always @* if ($initstate) assume (!rst_n);
  always @* if (!$initstate) begin
    assert (!gold_play || gold_high == gold_shadow);
    assert (!gate_play || gate_high == gate_shadow);
  end
endmodule
