// inj_random: random traffic with register-armed error injection running (registers document,
// "Error injection"). Every 200 to 600 cycles an injection is armed in a random bank, word and
// codeword bit, on the bank's next data-array write; one in four flips two bits
// (uncorrectable). The model does not know which line each injection hits, only its bank and
// word index: the test tells the scoreboard of every double-bit injection before arming it
// (axl_scoreboard::inj_armed), and the scoreboard accepts SLVERR only on an R beat or an
// atomic that overlaps a word one such injection can have reached (its bank, its word index,
// armed before the response), each injection explaining one word, all answers explained at
// once (a 128-bit beat spans two words, either of which may be the poisoned one; an atomic so
// answered wrote nothing); any other SLVERR is a mismatch. Each double-bit injection is
// printed when armed and, at the end, with the word it was found to explain. Every beat answered
// OKAY must carry exactly the data the model allows: a corrected single-bit error must be
// invisible, and an uncorrectable one must never come back as OKAY data. Ends with a read-back of
// the pool. +txns=N sets the count.
class axl_test_inj_random extends axl_test_ras_base;

  int n_txns;
  int n_inj;
  int n_dbl;
  bit stop;

  function new(axl_env_cfg cfg);
    super.new("inj_random", cfg);
    n_txns = 2000;
    n_inj  = 0;
    n_dbl  = 0;
    stop   = 1'b0;
  endfunction

  virtual function void configure();
    void'($value$plusargs("txns=%d", n_txns));
    cfg.min_reads = n_txns / 5;
    cfg.watchdog_cycles = 800_000;
  endfunction

  virtual function void configure_env();
    super.configure_env();
    gen.atomic_pct = 5;
    gen.ref_mem = env.ref_mem;
  endfunction

  task injector();
    bit [31:0] st;
    int unsigned bank;
    int unsigned word;
    int unsigned bitpos;
    bit dbl;
    while (!stop) begin
      ctrl.wait_cycles($urandom_range(600, 200));
      reg_rd(RegInjStatus, st);
      if (st[InjPending]) continue;
      if (st[InjDone]) reg_wr(RegInjStatus, 32'h2);
      bank = $urandom_range(cfg.num_banks - 1, 0);
      word = $urandom_range(7, 0);
      bitpos = $urandom_range(70, 0);
      dbl = $urandom_range(3, 0) == 0;
      if (dbl) begin
        env.sb.inj_armed(bank, word, env.sb.now);
        note($sformatf("double-bit injection armed: bank %0d word %0d bit %0d", bank, word, bitpos
             ));
      end
      inj_arm(bank, word, bitpos, dbl);
      n_inj++;
      if (dbl) n_dbl++;
    end
  endtask

  virtual task body();
    apb_start();
    fork
      injector();
    join_none
    stream_random(n_txns, 6);
    env.wait_quiet();
    stop = 1'b1;
    ctrl.wait_cycles(700);
    sweep_pool();
    err_drain();
    note($sformatf(
         "%0d injections armed (%0d double-bit), %0d error records read", n_inj, n_dbl, recs.size()
         ));
    foreach (env.sb.inj_q[k]) begin
      if (env.sb.inj_q[k].tied) begin
        note($sformatf(
             "double-bit injection %0d (bank %0d word %0d) explains the SLVERR of line %h word %0d",
             k,
             env.sb.inj_q[k].bank,
             env.sb.inj_q[k].word,
             env.sb.inj_q[k].at[36:3],
             env.sb.inj_q[k].at[2:0]
             ));
      end
    end
  endtask

  virtual function void check();
    if (n_inj == 0) fail("no injection was armed");
  endfunction

endclass
