# The test coroutine of cbtm_tb inlines every task of every test into one
# generated file of about 20 MB, which takes many minutes to optimize on one
# core while the other files are long done. It only sequences the stimulus,
# so files past 4 MB are built at -O0, and without the precompiled header,
# which is made at the level of the other files and is refused at any other.
LARGE_SOURCES := $(shell find . -maxdepth 1 -name '*.cpp' -size +4M)

$(LARGE_SOURCES:.cpp=.o): private OPT_FAST := -O0
$(LARGE_SOURCES:.cpp=.o): private VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h

# A configuration can set the level of the other files and the Verilator
# runtime in place of the default -Os.
ifneq ($(CBTM_OPT_FAST),)
OPT_FAST := $(CBTM_OPT_FAST)
OPT_GLOBAL := $(CBTM_OPT_FAST)
endif
