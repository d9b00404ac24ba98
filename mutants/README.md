# Mutants

Every row of `table.tsv` is a deliberate test bug: a one-line fault planted in a copy of the RTL to show that the named test target catches it. The product tree is never changed. `draw.sh` drew the rows with `shuf` from the units' RTL files, half of them from control lines, and took each fault from its fixed operator list. Rows are only appended by later draws. A row leaves the table only when it does not build or its line is gone.

Rows 8 and 11 of the first draw left the table because their faults did not build. Row 21 follows its line from `hn_dma_write.sv` into `hn_dma_slots.sv`, where the DMA's command intake and slot table moved unchanged.

`run.sh` copies the tree for each row, applies the fault and runs the row's test target. A failing test after a clean build is a kill, and so is the testbench's cycle watchdog. A build failure is no kill, and neither is a wall-clock time-out (`MUTANT_TIMEOUT`, 3,600 s by default), which fails the run. `make mutants` runs the rows of the units listed in `ci_units.txt`, which are the units whose own tests pass, and fails on any survivor that is not waived. `waived.tsv` lists the waived survivors, at most two, each with the reason it cannot be killed.

| Column | Meaning |
|---|---|
| id | row number |
| unit | RTL unit folder |
| file, line | the line that is changed |
| old, new | the line before and after the fault |
| target | the test target that must catch it |
