# mutants: the 30 planted one-line faults of tests/shaper/mutants/mutants.tsv, each run on its own copy of
# rtl/ under $(BUILD)/mutants/ against the bench that must catch it; fails on a survivor or bad row.
mutants:
	BUILD=$(BUILD) tests/shaper/mutants/run_mutants.sh
