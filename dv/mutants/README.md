# Planted faults

Every row of mutants.tsv is a deliberate test bug: a one-line change to an RTL file that a unit test must catch. A fault is applied only to a copy of the tree in the build folder by scripts/run_mutants.sh and never to the product. The rows were drawn with shuf by scripts/draw_mutants.py from the fixed operator list in that script, about half of them on control lines, and the table was committed before any run. A draw for a file that has changed since the previous draw takes its lines only from the change (the --since option). A row leaves the table only if it does not build or its line is gone, and later draws only add rows. A line that has moved is found again by its text when that text is unique in the file.

| Column | Meaning |
|---|---|
| id | row number |
| file, line | the RTL line changed |
| class | control or data, from the line's content |
| operator | the operator from the fixed list |
| test | the unit test that must catch the fault (dv/unit/TEST, its seed list) |
| old, new | the line before and after the change |

The copy builds the row's unit test with the flags of `make coverage` and through the object cache of the build folder, which the unchanged coverage builds fill first, so it recompiles only the generated files that its change touches.

A row counts as killed only when the test fails, a bound checker prints `%Error`, or its cycle watchdog fires. A build error or a wall-clock time-out is not a kill. The wall-clock limit of a seed is five times the wall time of the unchanged test on that seed, and at least 600 s, so it only stops a hang and never decides a row. The unchanged time is read from the passing run of that seed in `make coverage` when the run is newer than the simulator, and is otherwise measured by running the unchanged simulator first. A row whose unchanged test does not pass on a seed is reported as unjudged and counts as not killed. waivers.txt lists at most two rows that are not killed, each with its reason. A waived row is not run unless MUTANT_WAIVED=run is given, because its result cannot change the verdict, and it is reported as NOTRUN.
