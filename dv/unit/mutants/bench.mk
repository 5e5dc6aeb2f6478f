# Mutant runs on copies of the tree, kept out of the unit test list

.PHONY: mutants
mutants:
	dv/mutants/run.sh
