// Unit test of axl_ram_1p and axl_ram_2p (behavioural models) against the common-cell contract.
//
// Single port: random reads and writes on instances of 5x13, 16x8 and 128x72 (the last one
// over 4,096 bits). Read data must be valid the cycle after a read request and hold until the
// next request; a write leaves rdata_o unchanged. One write and one read port: 16x8, 100x64
// and 128x72; read data the cycle after re_i, and a read of the address being written in the
// same cycle returns the old data. Addresses are drawn from a small window part of the time so
// that reads after writes and same-address collisions are frequent. A word is compared only
// after it has been written: the contract leaves the content of an unwritten word open, except
// that the model fills it with random values unless +axl_ram_zero is given. Reads of unwritten
// words are therefore counted and must not all be zero (all zero with +axl_ram_zero).
module tb_axl_ram;

  localparam int unsigned NumDut = 3;
  localparam int unsigned DepthTab[NumDut] = '{5, 16, 128};
  localparam int unsigned WidthTab1p[NumDut] = '{13, 8, 72};
  localparam int unsigned DepthTab2p[NumDut] = '{16, 100, 128};
  localparam int unsigned WidthTab2p[NumDut] = '{8, 64, 72};
  localparam int unsigned Cycles = 30000;
  localparam int unsigned MinReads = 4000;  // compared reads per instance
  localparam time HalfPeriod = 5;

  logic clk;
  int unsigned errors;
  int unsigned reads_1p[NumDut];
  int unsigned holds_1p[NumDut];
  int unsigned reads_2p[NumDut];
  int unsigned collisions_2p[NumDut];
  int unsigned unwritten_reads[2*NumDut];  // 1p instances first, then 2p
  int unsigned unwritten_nonzero[2*NumDut];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  function automatic int unsigned pick_addr(int unsigned depth);
    if ($urandom_range(1) != 0) return $urandom_range(depth - 1);
    return $urandom_range((depth > 4) ? 3 : depth - 1);
  endfunction

  for (genvar g = 0; g < NumDut; g++) begin : gen_1p
    localparam int unsigned Depth = DepthTab[g];
    localparam int unsigned Width = WidthTab1p[g];
    localparam int unsigned AddrW = axl_pkg::idx_w(Depth);

    logic             req;
    logic             we;
    logic [AddrW-1:0] addr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] rdata;

    axl_ram_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk),
        .test_mode_i(1'b0),
        .req_i      (req),
        .we_i       (we),
        .addr_i     (addr),
        .wdata_i    (wdata),
        .rdata_o    (rdata)
    );

    logic [Width-1:0] mem[Depth];
    bit written[Depth];

    initial begin
      automatic bit exp_known = 1'b0;  // rdata_o holds a word that was written
      automatic bit fresh = 1'b0;  // rdata_o comes from the read of the previous cycle
      automatic bit unwritten = 1'b0;  // rdata_o comes from a read of an unwritten word
      automatic logic [Width-1:0] exp = '0;
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      foreach (written[i]) written[i] = 1'b0;
      for (int unsigned c = 0; c < Cycles; c++) begin
        @(negedge clk);
        if (exp_known) begin
          if (rdata !== exp) begin
            fail($sformatf(
                 "ram_1p %0d: rdata %h, expected %h (%s)",
                 g,
                 rdata,
                 exp,
                 fresh ? "read of the previous cycle" : "held"
                 ));
          end
          if (fresh) reads_1p[g]++;
          else holds_1p[g]++;
        end
        if (unwritten) begin
          unwritten_reads[g]++;
          if (rdata !== '0) unwritten_nonzero[g]++;
        end
        unwritten = 1'b0;
        req   = ($urandom_range(99) < 70);
        we    = ($urandom_range(99) < 45);
        addr  = AddrW'(pick_addr(Depth));
        wdata = Width'({$urandom(), $urandom(), $urandom()});
        fresh = 1'b0;
        if (req && we) begin
          mem[addr] = wdata;
          written[addr] = 1'b1;
        end else if (req) begin
          exp_known = written[addr];
          exp = mem[addr];
          fresh = 1'b1;
          unwritten = !written[addr];
        end
      end
    end
  end

  for (genvar g = 0; g < NumDut; g++) begin : gen_2p
    localparam int unsigned Depth = DepthTab2p[g];
    localparam int unsigned Width = WidthTab2p[g];
    localparam int unsigned AddrW = axl_pkg::idx_w(Depth);

    logic             we;
    logic [AddrW-1:0] waddr;
    logic [Width-1:0] wdata;
    logic             re;
    logic [AddrW-1:0] raddr;
    logic [Width-1:0] rdata;

    axl_ram_2p #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk),
        .test_mode_i(1'b0),
        .we_i       (we),
        .waddr_i    (waddr),
        .wdata_i    (wdata),
        .re_i       (re),
        .raddr_i    (raddr),
        .rdata_o    (rdata)
    );

    logic [Width-1:0] mem[Depth];
    bit written[Depth];

    initial begin
      automatic bit exp_known = 1'b0;
      automatic bit unwritten = 1'b0;
      automatic logic [Width-1:0] exp = '0;
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      foreach (written[i]) written[i] = 1'b0;
      for (int unsigned c = 0; c < Cycles; c++) begin
        @(negedge clk);
        if (exp_known) begin
          if (rdata !== exp) begin
            fail($sformatf("ram_2p %0d: rdata %h, expected %h", g, rdata, exp));
          end
          reads_2p[g]++;
        end
        if (unwritten) begin
          unwritten_reads[NumDut+g]++;
          if (rdata !== '0) unwritten_nonzero[NumDut+g]++;
        end
        we = ($urandom_range(99) < 60);
        re = ($urandom_range(99) < 60);
        waddr = AddrW'(pick_addr(Depth));
        raddr = ($urandom_range(3) == 0) ? waddr : AddrW'(pick_addr(Depth));
        wdata = Width'({$urandom(), $urandom(), $urandom()});
        // The read sees the content before this cycle's write.
        exp_known = re && written[raddr];
        unwritten = re && !written[raddr];
        exp = mem[raddr];
        if (re && we && raddr == waddr && written[raddr]) collisions_2p[g]++;
        if (we) begin
          mem[waddr] = wdata;
          written[waddr] = 1'b1;
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    int unsigned unwritten_total;
    bit zero_fill;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    for (int i = 0; i < NumDut; i++) begin
      reads_1p[i] = 0;
      holds_1p[i] = 0;
      reads_2p[i] = 0;
      collisions_2p[i] = 0;
    end
    for (int i = 0; i < 2 * NumDut; i++) begin
      unwritten_reads[i]   = 0;
      unwritten_nonzero[i] = 0;
    end
    zero_fill = $test$plusargs("axl_ram_zero") != 0;
    unwritten_total = 0;
    repeat (Cycles + 2) @(negedge clk);
    for (int i = 0; i < 2 * NumDut; i++) begin
      $display("ram %0d: %0d reads of unwritten words, %0d of them not zero", i,
               unwritten_reads[i], unwritten_nonzero[i]);
      unwritten_total += unwritten_reads[i];
      if (zero_fill && unwritten_nonzero[i] != 0) fail("ram: +axl_ram_zero left words not zero");
      if (!zero_fill && unwritten_reads[i] >= 20 && unwritten_nonzero[i] == 0) begin
        fail($sformatf("ram %0d: every unwritten word read as zero: no random fill", i));
      end
    end
    if (unwritten_total < 100) fail("ram: too few reads of unwritten words");
    for (int i = 0; i < NumDut; i++) begin
      $display("ram_1p %0dx%0d: %0d reads and %0d held cycles compared", DepthTab[i],
               WidthTab1p[i], reads_1p[i], holds_1p[i]);
      $display("ram_2p %0dx%0d: %0d reads compared, %0d same-address read and write",
               DepthTab2p[i], WidthTab2p[i], reads_2p[i], collisions_2p[i]);
      if (reads_1p[i] < MinReads || holds_1p[i] < MinReads) begin
        fail($sformatf("ram_1p %0d: too few compares", i));
      end
      if (reads_2p[i] < MinReads || collisions_2p[i] < 100) begin
        fail($sformatf("ram_2p %0d: too few compares", i));
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(64'(Cycles + 1000) * 2 * HalfPeriod);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
