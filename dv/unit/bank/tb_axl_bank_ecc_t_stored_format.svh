// Test stored_format of the bank ECC testbench, a task of tb_axl_bank_ecc_body (included in its
// module scope; it uses the body's state, requests and checks).
// -------------------------------------------------------------------------------------------
// Tests
// -------------------------------------------------------------------------------------------
// Entries and lines are stored with the documented layout and check bits: the base of every
// injection below.
task automatic t_stored_format();
  line_t l;
  int unsigned w;
  set_test("stored_format");
  for (int unsigned i = 0; i < 4; i++) begin
    make_resident(i[0], l, w);
    if (w == NoWay) continue;
    check_tag_stored(l, w, i[0], "after a fill");
    check_data_stored(set_of(l), w, ref_mem.read(l), "after a fill");
  end
  expect_no_recs("fills without errors");
endtask
