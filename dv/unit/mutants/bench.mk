# Mutant runs on copies of the tree, kept out of the unit test list

# Take the mutant runner's build and run options, which are empty in every other run
MUTANT_VSIM_FLAGS ?=
MUTANT_VSIM_RUN ?=
VSIM_FLAGS += $(MUTANT_VSIM_FLAGS)
VSIM_RUN += $(MUTANT_VSIM_RUN)

.PHONY: mutants
mutants:
	dv/mutants/run.sh

# Equivalence attempts for the surviving rows, outside CI
.PHONY: mutants-equiv
mutants-equiv:
	dv/mutants/equiv.sh
