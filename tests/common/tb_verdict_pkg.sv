// tb_verdict_pkg: the unit benches' mismatch policy. A mismatch ends the run with $fatal; with
// +checkers_only it is counted instead, so a planted fault shows whether the bound checkers alone
// catch it, and such a run can never end in PASS.
package tb_verdict_pkg;

  class bench_verdict;
    string bench;
    bit checkers_only;
    int ignored_mismatches;

    function new(string bench_name);
      bench = bench_name;
      checkers_only = $test$plusargs("checkers_only");
      ignored_mismatches = 0;
    endfunction

    function void fail(longint cycle, string what);
      if (!checkers_only) $fatal(1, "FAIL %s: cycle %0d: %s", bench, cycle, what);
      if (ignored_mismatches == 0) $display("bench mismatch ignored: cycle %0d: %s", cycle, what);
      ignored_mismatches++;
    endfunction

    // Before the PASS line: a checkers-only run that got this far was caught by no assertion.
    function void require_full_run();
      if (checkers_only)
        $fatal(
            1,
            "FAIL %s: no assertion fired (checkers only), %0d bench mismatches",
            bench,
            ignored_mismatches
        );
    endfunction
  endclass

endpackage
