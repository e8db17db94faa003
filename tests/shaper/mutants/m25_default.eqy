# Mutant m25: opah_csa_3to2 unmutated (gold/) against the faulted copy (rtl/) at WIDTH 62,
# the default ACC_W (COEF_W 27 + SAMPLE_W 33 + 2).
# The block builds the cell only inside opah_csa_tree at WIDTH = ACC_W, at least 11 at any legal
# parameter set, so the faulted WIDTH 1 branch is never elaborated there.
# Run by run_mutants.sh from the mutant's build folder, which holds both copies.
[gold]
read_slang --top opah_csa_3to2 -G WIDTH=62 gold/opah_csa_3to2.sv
prep -top opah_csa_3to2

[gate]
read_slang --top opah_csa_3to2 -G WIDTH=62 rtl/opah_csa_3to2.sv
prep -top opah_csa_3to2

[strategy sat]
use sat
depth 1
