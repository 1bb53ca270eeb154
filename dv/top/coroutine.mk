# The test coroutine of cbtm_tb inlines every task of every test into one
# generated file of about 20 MB, which takes many minutes to optimize on one
# core while the other files are long done. It only sequences the stimulus,
# so files past 4 MB are built at -O0, and without the precompiled header,
# which is made at the level of the other files and is refused at any other.
LARGE_SOURCES := $(shell find . -maxdepth 1 -name '*.cpp' -size +4M)

$(LARGE_SOURCES:.cpp=.o): private OPT_FAST := -O0
$(LARGE_SOURCES:.cpp=.o): private VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h

# Per-cycle work is the RTL, the sampled values of the bound checkers and
# the bench monitors, which run about a quarter faster at -O2 than at the
# Verilator default of -Os.
OPT_FAST := -O2
OPT_GLOBAL := -O2
