# =============================================================================
# nr_tb_build.mk
# Compiler flags of the top-level testbench objects
# =============================================================================

# The test sequences only wait and drive, so their objects are compiled with
# OPT_SLOW (no optimization) and the precompiled header built for it, while
# the design's evaluation code keeps OPT_FAST. The number of parts depends
# on the tests and the build options (coverage adds some).
NR_TB_TEST_OBJS := $(patsubst %.cpp,%.o,$(wildcard $(VM_PREFIX)_nr_tb_test__[0-9].cpp \
                     $(VM_PREFIX)_nr_tb_test__[0-9][0-9].cpp \
                     $(VM_PREFIX)_nr_tb_test__[0-9][0-9][0-9].cpp))

# No generated file, testbench source or runtime file throws or catches, so
# the unoptimized objects and their precompiled header leave out exception
# handling, which GCC otherwise spends about a tenth of their time on. An
# exception from the C++ library still ends the run, as it did before.
OPT_SLOW = -fno-exceptions

$(NR_TB_TEST_OBJS): override OPT_FAST = $(OPT_SLOW)
$(NR_TB_TEST_OBJS): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(NR_TB_TEST_OBJS): $(VK_PCH_H).slow.gch

# Verilator tracks its sources but not this file, so every object depends on
# it and a change of flags here compiles them again
$(VK_OBJS_FAST) $(VK_OBJS_SLOW) $(VK_PCH_H).fast.gch $(VK_PCH_H).slow.gch: $(lastword $(MAKEFILE_LIST))
