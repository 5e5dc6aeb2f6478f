# SymbiYosys proofs, each job bounded in time and failing unless it passes

.PHONY: formal
formal:
	dv/formal/run.sh
