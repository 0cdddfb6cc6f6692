# =============================================================================
# nr_tb_build.mk
# Compiler flags of the top-level testbench objects
# =============================================================================

# Verilator inlines every test task into the one coroutine of the test
# selection, and GCC takes most of an hour over that function at -O2. The
# test sequences only wait and drive, so they are compiled at -O0 and the
# design's evaluation code keeps the optimization of OPT_FAST. They include
# the plain header, because the precompiled one was built at -O2.
# The number of parts depends on the build options (coverage adds some).
NR_TB_TEST_OBJS := $(patsubst %.cpp,%.o,$(wildcard $(VM_PREFIX)_nr_tb_test__[0-9].cpp \
                     $(VM_PREFIX)_nr_tb_test__[0-9][0-9].cpp))

$(NR_TB_TEST_OBJS): override OPT_FAST = -O0
$(NR_TB_TEST_OBJS): override VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h
