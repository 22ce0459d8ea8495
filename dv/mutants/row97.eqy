# Equivalence of mutant row 97 (mutants.tsv) with the design, in the build without the predecoder.
# Run from the repository root after placing a copy of rtl/bsq_peeler_scan.sv with the row applied
# (line 254, passable = '1;) in build/eqy97/: eqy -f dv/mutants/row97.eqy
# The row sets the top bit of passable, which no logic reads, so only that net is left unmatched.

[gold]
read_slang -D BSQ_NO_PREDECODE -G Depth=32 -G Reads=4 -G SmallSize=16 --top bsq_peeler_scan rtl/bsq_pkg.sv rtl/bsq_peeler_scan.sv
prep -top bsq_peeler_scan

[gate]
read_slang -D BSQ_NO_PREDECODE -G Depth=32 -G Reads=4 -G SmallSize=16 --top bsq_peeler_scan rtl/bsq_pkg.sv build/eqy97/bsq_peeler_scan.sv
prep -top bsq_peeler_scan

[match bsq_peeler_scan]
gold-nomatch g_leap.passable*
gate-nomatch g_leap.passable*

[strategy sby]
use sby
depth 2
engine smtbmc yices
