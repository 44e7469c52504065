# Planted faults

Every row of `mutants.tsv` is a deliberate test bug: a one-line change to the RTL that a test
must catch. `draw.py` drew the lines with `shuf` across the units, half from control logic and
half from datapath logic, and took each fault from its fixed operator list. The table was
committed before any run. A row leaves it only if it does not build or its line is gone, and a
later draw only adds rows. When a row leaves because its logic was rewritten, a new row takes the
first operator of the list on a line of the new logic and runs against the test of the old row.
M41 replaces M20 in this way.

`run_mutants.py` applies each row of a unit listed in `active_units.txt` (units whose own tests
pass) to a copy of the tree and runs the row's test there. `plant.py` applies one row, and a
formal check can call it to write a planted copy of a file beside the original. A row passes when the test fails on
the mutant. A build error or a wall-clock time-out is not a kill; the testbench's own cycle
watchdog is. `waivers.tsv` holds at most two surviving rows, each with its reason.

`make mutants` passes `COVERAGE_TESTS` on, so each copy builds its test with the same flags as
`make test`. The copies share the tree's `ccache`. Verilator packs the generated code of every
build that a row names into eight objects instead of two (`FAULT_GROUPS` in `dv/bin/run_tests.py`),
and a fault usually changes one fast and one slow file, so it recompiles about an eighth of the
code. Run `make test` first to get those hits.

A row proved equivalent to the design is listed in `equivalent.tsv` with the directory of its proof
under `dv/formal`. `make formal` runs that proof, and `run_mutants.py` does not run the row's test.
It checks that the proof exists, plants the row, runs only unbounded (`mode prove`) tasks in `make
formal` and is not listed in `dv/known_failures.txt`, because a bounded check or a failing proof
does not show equivalence. M37 is proved this way by `dv/formal/fmt_mutant_m37`. A surviving row
that still needs a new test, and that is not proved equivalent, is listed with its reason in
`known_survivors.tsv` and in the project's known issues. It is reported on every run but does not
fail CI. Row M04 sits in the shared 4-lane engine path, so its test is `sd_shared_4`, the test that
builds that path.
