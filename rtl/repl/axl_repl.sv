// Tree pseudo-LRU replacement of one bank, restricted to a mask of candidate ways.
//
// State: Ways-1 tree bits per set in two-port RAMs (axl_ram_2p), split by the high set bits into
// arrays of at most 4,096 bits. With AXL_ASAP7 an array of more than StateFlopMaxBits bits goes
// onto the platform's fakeregfile macros (Gateway, 256 x 15: two fakeregfile_128x64), a smaller
// one stays in flops (Controller 64 x 3, the smoke point 64 x 7). Node
// n (1 to Ways-1) has children 2n and 2n+1; leaf Ways+w is way w. A bit of 1 means that the
// right half holds the less recently used ways.
// Timing, matching the bank pipeline: rd_en_i/rd_set_i at S1; the state is registered at S2 and
// S3; victim_o is combinational at S3 from cand_i and invalid_i; the update at S4 makes upd_way_i
// most recently used in the current state of its set and writes it back. The state in S2 and S3
// takes every newer write of its set (forwarding), so no update is lost, whatever the spacing
// of accesses to one set and with or without a read in the same cycle.
// Victim: the lowest candidate way that is invalid, else the tree walk from the root taking the
// less recently used half when it holds a candidate, else the other half.
// Reset: the bank sweeps every set through sweep_en_i/sweep_set_i (state zero).
`include "axl_assert.svh"

module axl_repl #(
    parameter axl_pkg::axl_cfg_t Cfg = axl_pkg::CfgGateway,  // configuration
    localparam int unsigned Ways = Cfg.NumWays,
    localparam int unsigned WayW = axl_pkg::cfg_way_w(Cfg),
    localparam int unsigned SetW = axl_pkg::cfg_set_w(Cfg)
) (
    input  logic            clk_i,        // clock
    input  logic            rst_ni,       // asynchronous reset, active low
    input  logic            test_mode_i,  // scan test mode
    // S1: state read
    input  logic            rd_en_i,      // read the state of rd_set_i
    input  logic [SetW-1:0] rd_set_i,     // set of the operation entering S2
    // S3: victim choice
    input  logic [Ways-1:0] cand_i,       // ways that may be chosen
    input  logic [Ways-1:0] invalid_i,    // ways holding no valid line
    output logic [WayW-1:0] victim_o,     // chosen way
    output logic            victim_ok_o,  // cand_i is not empty
    // S4: update
    input  logic            upd_en_i,     // make upd_way_i most recently used
    input  logic [SetW-1:0] upd_set_i,    // set of the operation in S4
    input  logic [WayW-1:0] upd_way_i,    // accessed way
    // Reset sweep
    input  logic            sweep_en_i,   // write the reset state into sweep_set_i
    input  logic [SetW-1:0] sweep_set_i   // set being swept
);

  localparam int unsigned Sets = axl_pkg::cfg_sets(Cfg);
  localparam int unsigned Levels = $clog2(Ways);
  localparam int unsigned StateW = Ways - 1;
  localparam int unsigned Nodes = 2 * Ways;  // node indices 1 .. 2*Ways-1
  localparam int unsigned MaxChunkBits = 4096;
  // Largest state array kept in flops on ASAP7. A fakeregfile_128x64 macro (the smallest
  // footprint for 128 sets or more) is about 465 square micrometres with its halo, the area of
  // some 1,500 flops; an array of a few hundred bits is smaller in flops, one of thousands
  // (with its write enables and its Sets-to-1 read multiplexer) is smaller as macros.
  localparam int unsigned StateFlopMaxBits = 1024;
  // Smallest power-of-two number of chunks that keeps each array within MaxChunkBits.
  localparam int unsigned Chunks = chunks_for(Sets, StateW, MaxChunkBits);
  localparam int unsigned ChunkW = axl_pkg::idx_w(Chunks);
  localparam int unsigned ChunkSets = Sets / Chunks;
  localparam int unsigned ChunkSetW = axl_pkg::idx_w(ChunkSets);

  function automatic int unsigned chunks_for(int unsigned sets, int unsigned width,
                                             int unsigned max_bits);
    int unsigned n;
    n = 1;
    while ((n < sets) && ((sets / n) * width > max_bits)) n = n * 2;
    return n;
  endfunction

  logic [StateW-1:0] rd_state;  // RAM read data, valid at S2
  logic [StateW-1:0] s3_state_q;
  logic [StateW-1:0] s4_state_q;
  logic [StateW-1:0] upd_state;  // state after the S4 update
  logic              wr_en;
  logic [  SetW-1:0] wr_set;
  logic [StateW-1:0] wr_state;

  // ---------------------------------------------------------------------------------------------
  // State array
  // ---------------------------------------------------------------------------------------------
  assign wr_en    = sweep_en_i || upd_en_i;
  assign wr_set   = sweep_en_i ? sweep_set_i : upd_set_i;
  assign wr_state = sweep_en_i ? '0 : upd_state;

  // Two-port arrays of at most MaxChunkBits bits each (the flop budget of one inferred array in
  // the ASAP7 flow), selected by the high set-index bits: a read at S1 and the update write of
  // S4 always proceed in the same cycle, in the same chunk or in two different ones, so no
  // update waits for or yields to a read.
  if (Chunks == 1) begin : gen_ram_one
    axl_ram_2p #(
        .Width      (StateW),
        .Depth      (Sets),
        .FlopMaxBits(StateFlopMaxBits)
    ) u_state (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .we_i       (wr_en),
        .waddr_i    (wr_set),
        .wdata_i    (wr_state),
        .re_i       (rd_en_i),
        .raddr_i    (rd_set_i),
        .rdata_o    (rd_state)
    );
  end else begin : gen_ram_chunks
    logic [Chunks-1:0][StateW-1:0] chunk_rdata;
    logic [ChunkW-1:0] rd_chunk_q;  // chunk of the last read, selects its data at S2

    for (genvar c = 0; c < Chunks; c++) begin : gen_chunk
      axl_ram_2p #(
          .Width      (StateW),
          .Depth      (ChunkSets),
          .FlopMaxBits(StateFlopMaxBits)
      ) u_state (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .we_i       (wr_en && (wr_set[SetW-1-:ChunkW] == ChunkW'(unsigned'(c)))),
          .waddr_i    (wr_set[ChunkSetW-1:0]),
          .wdata_i    (wr_state),
          .re_i       (rd_en_i && (rd_set_i[SetW-1-:ChunkW] == ChunkW'(unsigned'(c)))),
          .raddr_i    (rd_set_i[ChunkSetW-1:0]),
          .rdata_o    (chunk_rdata[c])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_rd_chunk
      if (!rst_ni) begin
        rd_chunk_q <= '0;
      end else if (rd_en_i) begin
        rd_chunk_q <= rd_set_i[SetW-1-:ChunkW];
      end
    end

    assign rd_state = chunk_rdata[rd_chunk_q];
  end

  // Pipeline copies of the state and set of the operations in S2 to S4 (datapath, no reset;
  // they shift every cycle with the pipeline, which never stalls).
  // Forwarding: a read at S1 in cycle t returns the state before the write of that cycle (the
  // arrays read the old word), so it misses the writes of the operations in S4 at t, t+1 and
  // t+2. The first is held in the last-write register while this operation is in S2; the second
  // is this cycle's write while it is in S2, the third this cycle's write while it is in S3. The
  // newest matching write wins.
  logic [  SetW-1:0] s2_set_q;
  logic [  SetW-1:0] s3_set_q;
  logic [  SetW-1:0] s4_set_q;
  logic [StateW-1:0] s3_state_d;
  logic [StateW-1:0] s4_state_d;
  logic              lw_valid_q;  // a write was made in the previous cycle
  logic [  SetW-1:0] lw_set_q;
  logic [StateW-1:0] lw_state_q;

  always_ff @(posedge clk_i) begin : p_set_pipe
    s2_set_q <= rd_set_i;
    s3_set_q <= s2_set_q;
    s4_set_q <= s3_set_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_lw_ctrl
    if (!rst_ni) begin
      lw_valid_q <= 1'b0;
    end else begin
      lw_valid_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin : p_lw_data
    if (wr_en) begin
      lw_set_q   <= wr_set;
      lw_state_q <= wr_state;
    end
  end

  always_comb begin : p_fwd
    s3_state_d = rd_state;
    if (lw_valid_q && (lw_set_q == s2_set_q)) s3_state_d = lw_state_q;
    if (wr_en && (wr_set == s2_set_q)) s3_state_d = wr_state;
    s4_state_d = s3_state_q;
    if (wr_en && (wr_set == s3_set_q)) s4_state_d = wr_state;
  end

  always_ff @(posedge clk_i) begin : p_state
    s3_state_q <= s3_state_d;
    s4_state_q <= s4_state_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Victim choice at S3
  // ---------------------------------------------------------------------------------------------
  logic [ Ways-1:0] inv_cand;
  logic [ WayW-1:0] inv_way;
  logic             inv_any;
  logic [Nodes-1:0] sub_any;  // node holds a candidate in its subtree
  logic [ WayW-1:0] tree_way;

  assign inv_cand = cand_i & invalid_i;

  axl_prio_enc #(
      .N(Ways)
  ) u_inv_enc (
      .in_i   (inv_cand),
      .idx_o  (inv_way),
      .valid_o(inv_any)
  );

  always_comb begin : p_sub_any
    sub_any = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      sub_any[Ways+w] = cand_i[w];
    end
    for (int unsigned n = Ways - 1; n >= 1; n--) begin
      sub_any[n] = sub_any[2*n] || sub_any[2*n+1];
    end
  end

  // Walk from the root: Levels steps of a two-way choice.
  always_comb begin : p_walk
    int unsigned node;
    logic go_right;
    node = 1;
    for (int unsigned l = 0; l < Levels; l++) begin
      if (s3_state_q[node-1]) begin
        go_right = sub_any[2*node+1] || !sub_any[2*node];
      end else begin
        go_right = !sub_any[2*node] && sub_any[2*node+1];
      end
      node = 2 * node + (go_right ? 1 : 0);
    end
    tree_way = WayW'(node - Ways);
  end

  assign victim_o    = inv_any ? inv_way : tree_way;
  assign victim_ok_o = |cand_i;

  // ---------------------------------------------------------------------------------------------
  // Update at S4: every node on the path to the accessed way points away from it
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_update
    int unsigned node;
    logic right;
    upd_state = s4_state_q;
    node = 1;
    for (int unsigned l = 0; l < Levels; l++) begin
      right = upd_way_i[Levels-1-l];
      upd_state[node-1] = !right;
      node = 2 * node + (right ? 1 : 0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  /* verilator lint_off SYNCASYNCNET */
  `AXL_ELAB_CHECK(gen_chk_cfg, axl_pkg::cfg_legal(Cfg), "illegal configuration")
  `AXL_ELAB_CHECK(gen_chk_ways, axl_pkg::is_pow2(Ways) && (Ways >= 2), "Ways: power of two")
  `AXL_ASSERT(a_victim_cand, victim_ok_o |-> cand_i[victim_o])
  `AXL_ASSERT(a_invalid_first, (|(cand_i & invalid_i)) |-> invalid_i[victim_o])
  `AXL_ASSERT_NEVER(a_sweep_and_update, sweep_en_i && upd_en_i)
  // The update modifies the state read (and forwarded) for the operation in S4, of its own set.
  `AXL_ASSERT(a_upd_own_set, upd_en_i |-> (upd_set_i == s4_set_q))
  `AXL_ELAB_CHECK(gen_chk_chunk, (ChunkSets * StateW <= MaxChunkBits) || (ChunkSets == 1),
                  "replacement state chunk over the flop budget")
  /* verilator lint_on SYNCASYNCNET */

endmodule
