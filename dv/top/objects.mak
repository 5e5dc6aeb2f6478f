# Per-object options of the top-level bench, read by the make that Verilator
# runs in build/top/obj after its own makefile

# Compile the test processes at -O1. Every test runs as a process of its own
# that waits for test_ready, with all its tasks inlined, so these files hold
# most of the generated code and took three quarters of the compile time at
# -O2, while a run spends its time in the design, the checkers and the stimulus
# and scoreboard processes, which keep -O2. Do not go down to -O0, because the
# linker can then take the unoptimized copy of a runtime template (the force
# bookkeeping, for example) for the whole program. The files cannot use the
# precompiled header of -O2, so they get one of their own at -O1. The processes
# sit in the root files or, when Verilator keeps the bench as a module of its
# own, in the files of aa_tb, where the flag is a private member.
# Fail when none is found, because the pattern no longer matches the
# generated names and every test process would build at -O2 unnoticed.
TOP_TEST_OPT     := -O1
TOP_TEST_SOURCES := $(shell grep -l '^VlCoroutine' \
                      $(filter-out %__Slow.cpp,$(wildcard $(VM_PREFIX)___024root__*.cpp $(VM_PREFIX)_aa_tb__*.cpp)) \
                      /dev/null | xargs -r grep -lE '__(DOT|PVT)__test_ready')
TOP_TEST_OBJECTS := $(TOP_TEST_SOURCES:.cpp=.o)

TOP_TEST_PCH     := $(VK_PCH_H).test

$(TOP_TEST_OBJECTS): override OPT_FAST := $(TOP_TEST_OPT)
$(TOP_TEST_OBJECTS): VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(TOP_TEST_PCH)
$(TOP_TEST_OBJECTS): $(TOP_TEST_PCH).gch

# Precompile the headers with exactly the flags of the test process objects, which
# gcc requires before it takes the header. There is no plain file of that name, so
# a header that gcc refused would stop the build instead of slowing it.
$(TOP_TEST_PCH).gch: $(VK_PCH_H) $(lastword $(MAKEFILE_LIST))
	$(OBJCACHE) $(CXX) $(TOP_TEST_OPT) $(CXXFLAGS) $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@

# Rebuild them when this file changes, because make does not see new flags
$(TOP_TEST_OBJECTS): $(lastword $(MAKEFILE_LIST))

$(info top-level bench: $(words $(TOP_TEST_OBJECTS)) test process objects built with $(TOP_TEST_OPT))
ifeq ($(TOP_TEST_OBJECTS),)
$(error top-level bench: no test process found in the generated files)
endif
