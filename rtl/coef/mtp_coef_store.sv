// Coefficient store of the coefficient manager. Each chain has two physical
// sets of 24 complex singles, and good_set names the one that holds the last
// good coefficients, so accepting a trial is a pointer flip. Every physical
// set has an engine copy and a register copy, written together, because the
// register read port has no handshake and must never wait. After reset all
// words are written once (identity at index 0), and until then the store
// refuses imports and reads back the identity. A chain clear rewrites that
// chain's words the same way, yielding to engine writes, and holds imports off.
module mtp_coef_store
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [NumChains-1:0] good_set,
    input  logic [NumChains-1:0] clear,
    output logic                 init_done,

    // Engine read and write, set 0 last good and 1 trial
    input  logic                     eng_rd_en,
    input  logic     [ChainIdxW-1:0] eng_rd_chain,
    input  logic                     eng_rd_set,
    input  logic     [ CoefIdxW-1:0] eng_rd_index,
    output mtp_cfp_t                 eng_rd_data,
    input  logic                     eng_wr_en,
    input  logic     [ChainIdxW-1:0] eng_wr_chain,
    input  logic                     eng_wr_set,
    input  logic     [ CoefIdxW-1:0] eng_wr_index,
    input  mtp_cfp_t                 eng_wr_data,

    // Import into the last good set
    input  logic                         coef_wr_block,
    input  logic         [ChainIdxW-1:0] coef_wr_block_chain,
    input  logic                         coef_wr_valid,
    output logic                         coef_wr_ready,
    input  mtp_coef_wr_t                 coef_wr,

    // Register read
    input  logic     [ChainIdxW-1:0] coef_rd_chain,
    input  logic                     coef_rd_set,
    input  logic     [ CoefIdxW-1:0] coef_rd_index,
    output mtp_cfp_t                 coef_rd_data
);

  localparam int unsigned Words = MaxChains * (1 << CoefIdxW);
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned WordW = $bits(mtp_cfp_t);
  localparam int unsigned Sets = 2;
  localparam mtp_fp_t FpOne = 32'h3f80_0000;

  typedef logic [AddrW-1:0] addr_t;

  // Initialization sweep
  addr_t init_addr_q;
  logic  init_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr_q <= '0;
      init_busy_q <= 1'b1;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + addr_t'(1);
      if (init_addr_q == addr_t'(Words - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done = !init_busy_q;

  // Chain clear sweeps, one chain at a time, the lowest waiting one first
  logic [NumChains-1:0] clear_pending_q;
  logic clear_active_q;
  logic [ChainIdxW-1:0] clear_chain_q;
  logic [CoefIdxW-1:0] clear_index_q;
  logic [ChainIdxW-1:0] clear_next;
  logic clear_busy;
  logic clear_write;

  always_comb begin
    clear_next = '0;
    for (int c = NumChains - 1; c >= 0; c--) begin
      if (clear_pending_q[c]) clear_next = ChainIdxW'(c);
    end
  end

  assign clear_busy  = |clear_pending_q;
  assign clear_write = clear_active_q && !init_busy_q && !eng_wr_en;

  // A new clear of the chain under way restarts it, so every word is written after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= '0;
      clear_active_q  <= 1'b0;
      clear_chain_q   <= '0;
      clear_index_q   <= '0;
    end else begin
      if (!clear_active_q && clear_busy) begin
        clear_active_q <= 1'b1;
        clear_chain_q  <= clear_next;
        clear_index_q  <= '0;
      end else if (clear_write) begin
        clear_index_q <= clear_index_q + 1'b1;
        if (clear_index_q == '1) begin
          clear_active_q <= 1'b0;
          clear_pending_q[clear_chain_q] <= 1'b0;
        end
      end
      if (clear_active_q && clear[clear_chain_q]) begin
        clear_active_q <= 1'b1;
        clear_index_q  <= '0;
      end
      for (int c = 0; c < NumChains; c++) begin
        if (clear[c]) clear_pending_q[c] <= 1'b1;
      end
    end
  end

  function automatic mtp_cfp_t identity_word(logic [CoefIdxW-1:0] index);
    identity_word.re = (index == '0) ? FpOne : '0;
    identity_word.im = '0;
  endfunction

  // Write port, shared by the sweep, the engine and imports
  logic import_fire;
  logic import_in_range;
  logic [Sets-1:0] wr_en;
  addr_t wr_addr;
  mtp_cfp_t wr_data;
  logic wr_phys;

  // Only the chain whose job reads its last good set holds its imports off
  assign coef_wr_ready = init_done && !eng_wr_en && !clear_busy
      && !(coef_wr_block && coef_wr.chain == coef_wr_block_chain);
  assign import_fire = coef_wr_valid && coef_wr_ready;
  assign import_in_range = coef_wr.index < CoefIdxW'(MaxCoefs);

  always_comb begin
    wr_en   = '0;
    wr_addr = '0;
    wr_data = '0;
    wr_phys = 1'b0;
    if (init_busy_q) begin
      wr_en   = '1;
      wr_addr = init_addr_q;
      wr_data = identity_word(init_addr_q[CoefIdxW-1:0]);
    end else if (eng_wr_en) begin
      wr_phys = good_set[eng_wr_chain] ^ eng_wr_set;
      wr_en[wr_phys] = 1'b1;
      wr_addr = {eng_wr_chain, eng_wr_index};
      wr_data = eng_wr_data;
    end else if (clear_write) begin
      wr_en   = '1;
      wr_addr = {clear_chain_q, clear_index_q};
      wr_data = identity_word(clear_index_q);
    end else if (import_fire && import_in_range) begin
      wr_phys = good_set[coef_wr.chain];
      wr_en[wr_phys] = 1'b1;
      wr_addr = {coef_wr.chain, coef_wr.index};
      wr_data = coef_wr.value;
    end
  end

  // Read side selects
  logic eng_rd_phys_q;
  logic reg_rd_phys_q;
  logic reg_rd_init_q;
  logic [CoefIdxW-1:0] reg_rd_index_q;
  logic [Sets-1:0][WordW-1:0] eng_words;
  logic [Sets-1:0][WordW-1:0] reg_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_rd_phys_q  <= 1'b0;
      reg_rd_phys_q  <= 1'b0;
      reg_rd_init_q  <= 1'b1;
      reg_rd_index_q <= '0;
    end else begin
      if (eng_rd_en) begin
        eng_rd_phys_q <= good_set[eng_rd_chain] ^ eng_rd_set;
      end
      reg_rd_phys_q  <= good_set[coef_rd_chain] ^ coef_rd_set;
      reg_rd_init_q  <= init_busy_q;
      reg_rd_index_q <= coef_rd_index;
    end
  end

  for (genvar set = 0; set < Sets; set++) begin : g_set
    mtp_ram_1r1w #(
        .Width(WordW),
        .Depth(Words)
    ) u_engine_copy (
        .clk    (clk),
        .wr_en  (wr_en[set]),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (eng_rd_en),
        .rd_addr({eng_rd_chain, eng_rd_index}),
        .rd_data(eng_words[set])
    );

    mtp_ram_1r1w #(
        .Width(WordW),
        .Depth(Words)
    ) u_register_copy (
        .clk    (clk),
        .wr_en  (wr_en[set]),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (1'b1),
        .rd_addr({coef_rd_chain, coef_rd_index}),
        .rd_data(reg_words[set])
    );
  end

  assign eng_rd_data  = eng_words[eng_rd_phys_q];
  assign coef_rd_data = reg_rd_init_q ? identity_word(reg_rd_index_q) : reg_words[reg_rd_phys_q];

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_wr_en && init_busy_q))
  else $error("mtp_coef_store: engine write during the initialization sweep");

  assert property (@(posedge clk) disable iff (!rst_n) !(eng_rd_en && init_busy_q))
  else $error("mtp_coef_store: engine read during the initialization sweep");

  assert property (@(posedge clk) disable iff (!rst_n) !(import_fire && clear_write))
  else $error("mtp_coef_store: import write during a chain clear");

  assert property (@(posedge clk) disable iff (!rst_n) eng_wr_en |-> eng_wr_index < CoefIdxW'(MaxCoefs))
  else $error("mtp_coef_store: engine write beyond the last coefficient");

  assert property (@(posedge clk) disable iff (!rst_n)
      coef_wr_valid && !coef_wr_ready |=> coef_wr_valid && $stable(
      coef_wr
  ))
  else $error("mtp_coef_store: import write changed before it was taken");
`endif

endmodule
