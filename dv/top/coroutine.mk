# The test coroutine of cbtm_tb inlines every task of every test into one
# generated file of about 20 MB, which takes minutes at -Os on one core while
# the other files are long done. It only sequences the stimulus, so files past
# 4 MB are built at -O0, and without the precompiled header, which is made at
# -Os and is refused at any other level.
LARGE_SOURCES := $(shell find . -maxdepth 1 -name '*.cpp' -size +4M)

$(LARGE_SOURCES:.cpp=.o): private OPT_FAST := -O0
$(LARGE_SOURCES:.cpp=.o): private VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
