# Reference model self-test, one binary per build
UNIT_TESTS += model

MODEL_TEST_DIR  := $(BUILD)/model
MODEL_TEST_SRCS := dv/unit/model/aa_model_selftest.c $(addprefix dv/model/,aa_common.c \
                   aa_cluster.c aa_network.c aa_exp.c aa_control.c aa_regs.c aa_crc.c aa_model_dpi.c aa_shower.c)
MODEL_TEST_INC   = -Idv/model -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: run-model
run-model:
	@mkdir -p $(MODEL_TEST_DIR)
	@set -e; for build in default no_exp no_shape; do \
	  case $$build in no_exp) define=-DAA_NO_EXP; exp_flag=--no-exp ;; \
	    no_shape) define=-DAA_NO_SHAPE; exp_flag= ;; *) define=; exp_flag= ;; esac; \
	  echo "model: building the $$build self-test"; \
	  gcc -std=c99 -O2 -Wall -Wextra -Werror $$define $(MODEL_TEST_INC) $(MODEL_TEST_SRCS) -lm \
	    -o $(MODEL_TEST_DIR)/selftest_$$build; \
	  echo "model: running the $$build self-test"; \
	  $(MODEL_TEST_DIR)/selftest_$$build; \
	  for set in random_s1 random_s2; do \
	    echo "model: $$build model against the float64 reference, $$set"; \
	    $(MODEL_TEST_DIR)/selftest_$$build --accuracy-csv $(MODEL_TEST_DIR)/accuracy_$${build}_$$set.csv \
	      dv/tests/cases/$$set.bank 10000; \
	    python3 dv/scripts/accuracy.py --position $$exp_flag $(MODEL_TEST_DIR)/accuracy_$${build}_$$set.csv \
	      dv/tests/cases/$$set.bank; \
	    echo "model: $$build model against the float64 reference, $$set with random position rows"; \
	    $(MODEL_TEST_DIR)/selftest_$$build --position-bank dv/tests/cases/$$set.bank \
	      $(MODEL_TEST_DIR)/position_$${build}_$$set.bank 31; \
	    $(MODEL_TEST_DIR)/selftest_$$build --accuracy-csv $(MODEL_TEST_DIR)/accuracy_$${build}_$${set}_position.csv \
	      $(MODEL_TEST_DIR)/position_$${build}_$$set.bank 10000; \
	    python3 dv/scripts/accuracy.py --position $$exp_flag \
	      $(MODEL_TEST_DIR)/accuracy_$${build}_$${set}_position.csv $(MODEL_TEST_DIR)/position_$${build}_$$set.bank; \
	  done; \
	done
	@python3 dv/scripts/accuracy.py --selftest
	@echo "PASS model"
