# Per-object options of the top-level bench, read by the make that Verilator
# runs in build/top/obj after its own makefile

# Compile the test processes without optimization. Every test runs as a process
# of its own that waits for test_ready, with all its tasks inlined, so these
# files hold most of the generated code and took three quarters of the compile
# time at -O2, while a run spends its time in the design, the checkers and the
# stimulus and scoreboard processes, which keep -O2. The files share the
# precompiled header of the setup code, whose flags they then match.
TOP_TEST_SOURCES := $(shell grep -l '^VlCoroutine' $(filter-out %__Slow.cpp,$(wildcard $(VM_PREFIX)___024root__*.cpp)) \
                      /dev/null | xargs -r grep -l '__DOT__test_ready')
TOP_TEST_OBJECTS := $(TOP_TEST_SOURCES:.cpp=.o)

$(TOP_TEST_OBJECTS): override OPT_FAST := $(OPT_SLOW)
$(TOP_TEST_OBJECTS): VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(TOP_TEST_OBJECTS): $(VK_PCH_H).slow.gch

$(info top-level bench: $(words $(TOP_TEST_OBJECTS)) test process objects built with $(OPT_SLOW))
