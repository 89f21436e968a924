# ============================================================================
# m40.eqy : equivalence of mutant m40 with the frame check
# ============================================================================
# Run from the tree root after run.py has built the mutant copy:
#   eqy -f dv/mutants/m40.eqy -d build/mutants/m40/eqy

[gold]
read_slang -D SYNTHESIS rtl/mtsu_pkg.sv rtl/mtsu_frame_fcs.sv --top mtsu_frame_fcs
prep -top mtsu_frame_fcs
async2sync

[gate]
read_slang -D SYNTHESIS rtl/mtsu_pkg.sv build/mutants/m40/rtl/mtsu_frame_fcs.sv --top mtsu_frame_fcs
prep -top mtsu_frame_fcs
async2sync

# The flag and its valid bit stay inside one partition, so the proof sees
# that the flag is loaded before it is read.
[match mtsu_frame_fcs]
gold-nomatch adv2_short_q
gate-nomatch adv2_short_q
gold-nomatch adv2_valid_q
gate-nomatch adv2_valid_q

[strategy sby]
use sby
depth 12
engine smtbmc yices
