// Single-port synchronous RAM wrapper, Depth words of Width bits, no write mask.
//
// Latency: rdata_o is valid the cycle after a read and holds until the next read; a write
// leaves rdata_o unchanged (no write-through). With RegCtl = 0 a read or write (req_i high, we_i
// selecting) is performed in the cycle it is presented. With RegCtl = 1 the wrapper registers
// req_i, we_i and addr_i: they are presented one cycle before the access, while wdata_i belongs
// to the access cycle; on ASAP7 each macro column has its own copy of those registers, so that
// every macro's enable and address pins are driven by a flop of their own. These registers load
// every cycle and have no reset: a caller holding req_i low in reset clears them at the first
// edge, and nothing relies on the RAM content after reset.
// No reset: nothing may rely on the content of an unwritten word. In simulation the array
// starts with pseudo-random content of its own generator (axl_pkg::sim_ram_seed, no draw from
// the simulator's random stream) unless the plusarg +axl_ram_zero is given, which zero-fills it.
// Technology: with AXL_ASAP7 defined, an array over FlopMaxBits bits is tiled in width and
// depth onto one type of the platform's single-port fakeram macros (axl_ram_1p_asap7: the type
// with the least footprint for this shape); smaller arrays stay as flops, in synthesis each word
// and the read data a clock-gated register group (axl_cg_reg), in simulation a behavioural array
// with the same load conditions. A depth-tiled array registers the row of the last read to
// select the output macro.
// Handshake: none. addr_i must be below Depth (an out-of-range write is dropped by the model).
`include "axl_assert.svh"

module axl_ram_1p #(
    parameter int unsigned Width = 32,  // word width in bits
    parameter int unsigned Depth = 256,  // words, 1 or more
    // Largest array (Width * Depth bits) kept in flops with AXL_ASAP7; a larger one goes onto
    // macros. The flow's limit (4,096) by default; 0 puts any array onto macros.
    parameter int unsigned FlopMaxBits = 4096,
    // 1: req_i, we_i and addr_i are registered inside the wrapper (presented a cycle early).
    parameter bit RegCtl = 1'b0,
    localparam int unsigned AddrW = axl_pkg::idx_w(Depth)  // address width
) (
    input  logic             clk_i,        // clock
    // Unused where the macro form (AXL_ASAP7) has no clock gate.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             test_mode_i,  // scan test mode
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             req_i,        // read or write (in the next cycle with RegCtl)
    input  logic             we_i,         // 1: write, 0: read
    input  logic [AddrW-1:0] addr_i,       // word address
    input  logic [Width-1:0] wdata_i,      // write data, in the access cycle
    output logic [Width-1:0] rdata_o       // read data, the cycle after a read access
);

`ifdef AXL_ASAP7
  localparam bit UseMacro = (Width * Depth) > FlopMaxBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
    axl_ram_1p_asap7 #(
        .Width (Width),
        .Depth (Depth),
        .RegCtl(RegCtl)
    ) u_tiles (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );

  end else begin : gen_flops
    // Access of this cycle: the inputs, or the inputs of the previous cycle with RegCtl.
    logic             acc_req;
    logic             acc_we;
    logic [AddrW-1:0] acc_addr;
    // In simulation the storage itself, which testbenches reach for error injection
    // (u_ram.gen_flops.mem); in synthesis the outputs of the word registers.
    logic [Width-1:0] mem      [Depth];

    if (RegCtl) begin : gen_ctl_reg
      logic             req_q;
      logic             we_q;
      logic [AddrW-1:0] addr_q;

      // Loaded every cycle, no reset (see the header).
      always_ff @(posedge clk_i) begin : p_ctl
        req_q  <= req_i;
        we_q   <= we_i;
        addr_q <= addr_i;
      end

      assign acc_req  = req_q;
      assign acc_we   = we_q;
      assign acc_addr = addr_q;
    end else begin : gen_ctl_direct
      assign acc_req  = req_i;
      assign acc_we   = we_i;
      assign acc_addr = addr_i;
    end

`ifdef SYNTHESIS
    // One clock-gated register group per word, clocked only by a write of that word, and one
    // for the read data, clocked only by a read.
    for (genvar i = 0; i < Depth; i++) begin : gen_word
      axl_cg_reg #(
          .Width(Width)
      ) u_word (
          .clk_i      (clk_i),
          .test_mode_i(test_mode_i),
          .en_i       (acc_req && acc_we && (acc_addr == AddrW'(i))),
          .d_i        (wdata_i),
          .q_o        (mem[i])
      );
    end

    axl_cg_reg #(
        .Width(Width)
    ) u_rdata (
        .clk_i      (clk_i),
        .test_mode_i(test_mode_i),
        .en_i       (acc_req && !acc_we),
        .d_i        (mem[acc_addr]),
        .q_o        (rdata_o)
    );
`else
    // Simulation: the behavioural array (plain always rather than always_ff: the fill below and
    // testbenches also write it) and read register, with the load conditions of the registers
    // of synthesis. In scan test mode those registers' clock gates are open (groups of 4 bits
    // or more, axl_cg_reg's MinGateW): every word takes wdata_i and the read register loads at
    // every edge, as in synthesis.
    localparam bit TestGated = Width >= 4;
    logic [Width-1:0] rdata_q;
    logic             test_load;  // test mode: every register group loads

    assign test_load = test_mode_i && TestGated;

    always @(posedge clk_i) begin : p_write
      if (test_load) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          mem[i] <= wdata_i;
        end
      end else if (acc_req && acc_we) begin
        mem[acc_addr] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin : p_read
      if ((acc_req && !acc_we) || test_load) begin
        rdata_q <= mem[acc_addr];
      end
    end

    assign rdata_o = rdata_q;

    initial begin : p_fill
      // rng is read and advanced by sim_ram_word (inout), which Verilator does not count as a use.
      /* verilator lint_off UNUSEDSIGNAL */
      longint unsigned rng;
      /* verilator lint_on UNUSEDSIGNAL */
      bit zero;
      zero = $test$plusargs("axl_ram_zero") != 0;
      rng  = axl_pkg::sim_ram_seed($sformatf("%m"));
      for (int unsigned i = 0; i < Depth; i++) begin
        mem[i] = Width'(axl_pkg::sim_ram_word(rng, Width, zero));
      end
    end
`endif

    `AXL_ASSERT(a_known_acc, acc_req |-> !$isunknown({acc_we, acc_addr}), clk_i, 1'b1)
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions (the cell has no reset: checks on inputs are not gated, and only fire on a
  // request that is known to be high)
  // ---------------------------------------------------------------------------------------------
  `AXL_ELAB_CHECK(gen_chk_depth, Depth >= 1, "Depth must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_width, Width >= 1, "Width must be at least 1")
  `AXL_ELAB_CHECK(gen_chk_flop_max, FlopMaxBits <= 4096,
                  "FlopMaxBits must not exceed the flow's 4,096-bit flop array limit")

  `AXL_ASSERT(a_known_req, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
