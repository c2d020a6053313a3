// maint_line: maintenance ranges of exactly one line (registers document, "Maintenance command
// and interrupt": MNT_ADDR_END is the inclusive end of the range, line granular; maint.rst: one
// line request per line from line_lo to line_hi inclusive, an empty range only when the end is
// below the start).
//
// For lines in every bank, at the first and the last line of a 4 KiB page and in between:
// - clean [L, L] of a dirty line: before the command the DRAM image must still differ from the
//   written data (the stimulus check that the line is dirty in the cache), after its completion
//   it must hold the model's content of L;
// - clean and invalidate [L, L]: the DRAM image holds the data, and after a change of the DRAM
//   content behind the cache a read returns the new content;
// - invalidate [L, L] of a clean line whose DRAM content changed behind the cache: a read
//   returns the new content.
// Each group of commands is waited for through MNT_STATUS (BUSY low, DONE_COUNT advanced by the
// number issued). Expected data come from the reference model.
class axl_test_maint_line extends axl_test_feat_base;

  localparam bit [33:0] Base = 34'h0250_0000;  // first line of a 4 KiB page
  localparam int LinesPerPage = 64;

  function new(axl_env_cfg cfg);
    super.new("maint_line", cfg);
  endfunction

  virtual function void configure();
    cfg.min_reads = 16;
    cfg.watchdog_cycles = 1_000_000;
  endfunction

  // Lines under test: the first and last line of two pages and a run of consecutive lines,
  // which the bank hash spreads over every bank.
  function void pick_lines(ref bit [33:0] q[$]);
    q.delete();
    q.push_back(Base);
    q.push_back(Base + 34'(LinesPerPage - 1));
    q.push_back(Base + 34'(2 * LinesPerPage));
    q.push_back(Base + 34'(3 * LinesPerPage - 1));
    for (int i = 0; i < 2 * int'(cfg.num_banks); i++)
    q.push_back(Base + 34'(5 * LinesPerPage + 3 * i));
  endfunction

  // Number of bytes of line `l` whose DRAM content is not a value the model allows once every
  // write has completed.
  function int dram_differs(bit [33:0] l);
    bit [39:0] a;
    int n;
    n = 0;
    for (int unsigned b = 0; b < 64; b++) begin
      a = {l, 6'(b)};
      if (!model_final_ok(a, axl_dram_model::read_byte(a))) n++;
    end
    return n;
  endfunction

  task write_line(int p, bit [33:0] l);
    axl_axi_txn t;
    t = gen.line_write(p, l, 6'd4);
    do_txn(t);
    if (t.bresp != axl_pkg::AXL_RESP_OKAY)
      fail($sformatf("write %s answered %0d", t.sprint(), t.bresp));
  endtask

  task read_line(int p, bit [33:0] l);
    do_txn(gen.line_read(p, l, 6'd5));
  endtask

  // Clean of one dirty line.
  task one_clean(int p, bit [33:0] l);
    int n;
    write_line(p, l);
    if (dram_differs(l) == 0) begin
      fail($sformatf("stimulus: line %h: DRAM already holds the written data before the clean", l));
    end
    mnt_begin();
    mnt_range(MntClean, l, l);
    mnt_wait();
    n = check_dram_lines(l, l, $sformatf("one-line clean of %h", l));
    if (n != 0) fail($sformatf("one-line clean of %h: %0d DRAM bytes differ from the model", l, n));
    read_line(p, l);
  endtask

  // Clean and invalidate of one dirty line.
  task one_clean_inval(int p, bit [33:0] l);
    int n;
    write_line(p, l);
    if (dram_differs(l) == 0) begin
      fail($sformatf("stimulus: line %h: DRAM already holds the written data before the clean", l));
    end
    mnt_begin();
    mnt_range(MntCleanInval, l, l);
    mnt_wait();
    n = check_dram_lines(l, l, $sformatf("one-line clean and invalidate of %h", l));
    if (n != 0) begin
      fail($sformatf("one-line clean and invalidate of %h: %0d DRAM bytes differ", l, n));
    end
    dram_poke_line(l);
    read_line(p, l);
  endtask

  // Invalidate of one clean resident line whose DRAM content changes behind the cache.
  task one_inval(int p, bit [33:0] l);
    read_line(p, l);
    dram_poke_line(l);
    mnt_begin();
    mnt_range(MntInval, l, l);
    mnt_wait();
    read_line(p, l);
  endtask

  virtual task body();
    bit [33:0] q[$];
    int p;
    apb_start();
    pick_lines(q);
    p = 0;
    foreach (q[i]) begin
      one_clean(p, q[i]);
      p = (p + 1) % int'(cfg.num_ports);
    end
    note($sformatf("%0d one-line cleans done", q.size()));
    foreach (q[i]) begin
      one_clean_inval(p, q[i] + 34'd16);
      p = (p + 1) % int'(cfg.num_ports);
    end
    note($sformatf("%0d one-line cleans and invalidates done", q.size()));
    foreach (q[i]) begin
      one_inval(p, q[i] + 34'd32);
      p = (p + 1) % int'(cfg.num_ports);
    end
    note($sformatf("%0d one-line invalidates done", q.size()));
  endtask

endclass
