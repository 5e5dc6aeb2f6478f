# Per-object options of the top-level bench, read by the make that Verilator
# runs in build/top/obj after its own makefile

# Compile the test processes at -O1. Every test runs as a process of its own
# that waits for test_ready, with all its tasks inlined, so these files hold
# most of the generated code and took three quarters of the compile time at
# -O2, while a run spends its time in the design, the checkers and the stimulus
# and scoreboard processes, which keep -O2. Do not go down to -O0, because the
# linker can then take the unoptimized copy of a runtime template (the force
# bookkeeping, for example) for the whole program. The files cannot use the
# precompiled header of -O2, so they read the headers themselves.
TOP_TEST_OPT     := -O1
TOP_TEST_SOURCES := $(shell grep -l '^VlCoroutine' $(filter-out %__Slow.cpp,$(wildcard $(VM_PREFIX)___024root__*.cpp)) \
                      /dev/null | xargs -r grep -l '__DOT__test_ready')
TOP_TEST_OBJECTS := $(TOP_TEST_SOURCES:.cpp=.o)

$(TOP_TEST_OBJECTS): override OPT_FAST := $(TOP_TEST_OPT)
$(TOP_TEST_OBJECTS): VK_PCH_I_FAST :=

# Rebuild them when this file changes, because make does not see new flags
$(TOP_TEST_OBJECTS): $(lastword $(MAKEFILE_LIST))

$(info top-level bench: $(words $(TOP_TEST_OBJECTS)) test process objects built with $(TOP_TEST_OPT))
