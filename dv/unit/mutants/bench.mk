# Mutant runs on copies of the tree, kept out of the unit test list

.PHONY: mutants
mutants:
	dv/mutants/run.sh

# Equivalence attempts for the surviving rows, outside CI
.PHONY: mutants-equiv
mutants-equiv:
	dv/mutants/equiv.sh
