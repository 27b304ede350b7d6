# Mutants

A mutant is a deliberate one-line fault. `run.sh` plants it in a copy of `rtl/` under
`build/mutants/ID/` and runs the unit test named in its row against that copy. The design in
`rtl/` is never changed, and no design switch selects a mutant.

## Table

`mutants.tsv` holds one row a mutant, tab separated:

| column | meaning |
| --- | --- |
| id | `m001`, `m002`, ... in the order drawn |
| unit | unit whose share the row belongs to |
| file, line | RTL file and line number at the time of the draw |
| kind | `control` or `data` |
| old, new | the whole line before and after the fault, without indentation |
| test | test name in `dv/tests/tests.list` that must catch it |
| status | blank until run, then `killed`, `survived`, `waived: REASON`, `equivalent: REASON` or `removed: REASON` |

The table is committed before any run. Later draws only append rows. A row is marked
`removed: does not build` or `removed: line gone` when that happens, and no other row leaves the
table. At most two rows may be waived, each with its reason. A survivor otherwise needs a new test
or a proof that it is equivalent.

## Drawing

`make mutants-draw UNIT=lane SEED=N N_CONTROL=a N_DATA=b FILES="rtl/..."` runs `draw.sh`, which
lists the statement lines of the files with `faults.py` and shuffles the control and the data lines
separately with `shuf`, its random source being the seed repeated. Comments, declarations, port
lists, instance connections, generate conditions, `for` headers, reset conditions, assertions and
other checks, text under `ifndef SYNTHESIS`, elaboration-only functions (between the coverage-off
pragmas) and generated table files are never candidates. Lines already in the table are skipped.

A line is `control` when it is an `if` or `case` condition on a flag, state or counter, a case
label, an assignment to a valid, ready, state, enable, counter, pointer or flag register (its reset
value included), or an expression built with `&&`, `||`, `==` or `!=`. Every other line is `data`.

Each line gets one fault from this fixed list, chosen by a CRC of the seed, file and line among the
faults that apply to it:

- `==` and `!=` swapped, `<` and `<=` swapped, `>` and `>=` swapped
- `&&` and `||` swapped, binary `+` and `-` swapped
- `1'b1` and `1'b0` swapped, `'1` and `'0` swapped
- a `!` or `~` dropped, or `!( )` put around an `if` condition
- a constant moved by one (0 becomes 1, any other value goes down by one)
- a constant bit index moved by one
- the two results of a ternary swapped

Part-select bounds, replication counts and cast widths are left alone, because a fault there only
changes a width. When no fault applies to a drawn line, the next line in the shuffled order is
taken instead. The draw stops with an error if a unit runs out of lines.

## Running

`make mutants` runs every row of the units in `units.list`, the units whose own tests pass. A
unit joins that list in the change where its tests first pass. The catching test of each row is
also run once on a clean copy, and a row whose test fails there is reported as not run.

| outcome | meaning |
| --- | --- |
| killed | the test failed at run time (check, assertion or cycle watchdog) |
| survived | the test passed with the fault in place |
| no build | the copy did not compile or elaborate; not a kill |
| timeout | the wall-clock limit `MUTANTS_TIMEOUT` (seconds) ran out; not a kill |
| line gone | the old text is neither on its line nor exactly once elsewhere in the file |

When the old text has moved but appears exactly once in the file, the fault is planted there and
the new line number is shown. A survivor whose status is `equivalent:` is reported as
equivalent with its reason and counted apart from the waivers. The run fails on any other survivor
that is not waived, and on every no build, timeout, line gone or not-run row, so the table is kept
current. `run.sh -u` writes `killed`, `survived` and the `removed:` states back into the table and
leaves `waived:` and `equivalent:` rows alone; `build/mutants/results.tsv`
always gets a copy of the table with the outcomes of the run. The log patterns that tell a build
error and a time-out from a kill are kept in `tools/mutants.mk`.

## Equivalent mutants

We prove an equivalent mutant with SymbiYosys and record it in the table as
`equivalent: proved by SymbiYosys (dv/mutants/equiv/ID.sby)`. The script `equiv/ID.sby` plants
the fault with `sed` in its own copy of the RTL, builds a miter of the clean and the faulty unit
with the reset free, starts it from the reset state and proves it by induction.
Every register except the one the fault touches is compared along with the ports, which keeps the
induction short.

A mutant that is equivalent only on a legal input stream, such as m038, gets a harness
`equiv/ID_harness.sv` beside its script. The harness drives the clean and the faulty unit from one
stream, assumes the rules of that stream and asserts that the outputs agree. Submodules that the
fault cannot reach may be black boxes. The script then joins every register and black box that the
two units share with `opt_merge`, which starts both from one state, and states in a comment why
the cut is sound.

The file paths in the script are relative to the top of the repository:

```
sby -f -d build/equiv/m028 dv/mutants/equiv/m028.sby
```
