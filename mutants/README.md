# Mutants

Every row of `table.tsv` is a deliberate test bug: a one-line fault planted in a copy of the RTL to show that the named test target catches it. The product tree is never changed. `draw.sh` drew the rows with `shuf` from the units' RTL files, half of them from control lines, and took each fault from its fixed operator list. Rows are only appended by later draws. A draw given a git revision as its fourth argument takes only lines added or changed since that revision, so that a new feature's lines get rows of their own. A row leaves the table only when it does not build or its line is gone.

Rows 8 and 11 of the first draw left the table because their faults did not build. Row 21 follows its line from `hn_dma_write.sv` into `hn_dma_slots.sv`, where the DMA's command intake and slot table moved unchanged. Row 6 left when the cluster stopped clearing its lane sums on a flush, and row 15 when the feeder check moved out of the decoder and its line was rewritten; rows 35 and 36 were drawn in their place. Rows 3, 5, 7 and 33 follow their lines to the positions they moved to, because the same text now stands more than once in those files. Rows 29 and 42 left when a descriptor's store, semaphore write and fault state moved from its slot into a tail entry and their lines were rewritten; rows 43 and 44 were drawn in their place from the lines changed since. Row 4 follows its line down the issue unit, and rows 23 and 44 theirs down the map check and the decoder. Row 28 keeps its fault on the input region compare, which now reads the word count from a register.

`run.sh` copies the tree for each row, applies the fault and runs the row's test target, which is the narrowest existing test that was seen to kill the row. The target can carry make variables that select part of a testbench (for example `test-cluster CLUSTER_CASES=stride`), and every mutated testbench is built once per row. A failing test after a clean build is a kill, and so is the testbench's cycle watchdog. A build failure is no kill, and neither is a wall-clock time-out (`MUTANT_TIMEOUT`, 3,600 s by default), which fails the run. `make mutants` runs the rows of the units listed in `ci_units.txt`, which are the units whose own tests pass, and fails on any survivor that is not waived. `waived.tsv` lists the waived survivors, at most two, each with the reason it cannot be killed and the proof that settles it. A row whose target is a proof (`formal-equiv-router`, `formal-pe-fill`) runs that proof in its copy instead of a test. The row passes only when the proof passes, and a failed, undecided or unfinished proof fails the run. `formal-equiv-router` proves the mutated router equal to the router of the unmutated tree, which `run.sh` passes as `MUTANT_REFERENCE`, at every output from reset. `formal-pe-fill` proves that the PE takes no weight or preload flit before its first configuration or flush after reset, and `fill_half_q` is read only by such a take. Each row's result line in `build/mutants/results.tsv` gives the CPU time (user and system) that its build and run used.

Rows run side by side, as many as there are cores, but never more than the free memory and the free disk hold at `MUTANT_ROW_MB` (1,000 MB by default) of each per row; the cores are shared out among the running rows. `MUTANT_JOBS` sets the number of rows instead of the core count. A row whose copy of the tree fails counts as a row that did not build, and a run that has room for no row fails.

Every row compiles through the compiler cache in `build/ccache`, the same cache that `make test` fills, so a row recompiles only the generated C++ files that its fault changed. After `make test` a row of `test-cmd-flow` takes about 15 s of CPU time, against about 100 s with an empty cache. Run `make test-<unit>` once before you run rows by hand to get the same saving.

| Column | Meaning |
|---|---|
| id | row number |
| unit | RTL unit folder |
| file, line | the line that is changed |
| old, new | the line before and after the fault |
| target | the test target that must catch it, with any make variables that narrow it, or the proof that settles it |
