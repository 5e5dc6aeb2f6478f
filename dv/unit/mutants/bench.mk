# Mutant runs on copies of the tree, kept out of the unit test list

# Take the mutant runner's build options, which are empty in every other run
MUTANT_VSIM_FLAGS ?=
VSIM_FLAGS += $(MUTANT_VSIM_FLAGS)

.PHONY: mutants
mutants:
	dv/mutants/run.sh

# Equivalence attempts for the surviving rows, outside CI
.PHONY: mutants-equiv
mutants-equiv:
	dv/mutants/equiv.sh
