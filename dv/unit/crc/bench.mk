# Bank CRC of the weight sets from zlib against the reference model
UNIT_TESTS += crc

CRC_TEST_DIR   := $(BUILD)/crc
CRC_TEST_FILES := $(addprefix dv/tests/cases/,random_s1.bank pm127.bank wide_bits.bank zero.bank random_s2.bank)

.PHONY: run-crc
run-crc:
	@mkdir -p $(CRC_TEST_DIR)
	@echo "crc: building the model's CRC printer"
	gcc -std=c99 -O2 -Wall -Wextra -Werror $(MODEL_TEST_INC) $(MODEL_TEST_SRCS) -lm -o $(CRC_TEST_DIR)/selftest
	@echo "crc: comparing zlib with the model"
	python3 dv/scripts/crc_check.py --model $(CRC_TEST_DIR)/selftest --full $(CRC_TEST_DIR)/full_random.bank \
	  --same dv/tests/cases/wide_bits.bank dv/tests/cases/random_s1.bank $(CRC_TEST_FILES)
	@echo "PASS crc"
