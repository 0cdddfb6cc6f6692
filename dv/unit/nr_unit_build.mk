# =============================================================================
# nr_unit_build.mk
# Compiler flags of the unit testbench objects
# =============================================================================

# The initial block of a unit testbench that runs the test cases becomes one
# coroutine, and GCC spends about ten minutes on the longest one (nr_rtx) at
# -Os. A file holding an initial-block coroutine of more than 20,000 lines is
# therefore compiled at -O0, and without exception handling, because nothing
# in the generated code or the runtime throws. The design code lies in other
# files and keeps OPT_FAST. These files include the plain header, because the
# precompiled one was built with OPT_FAST. The coroutine lies in the root
# class, or in the testbench module's own class once Verilator no longer
# inlines it.
NR_UNIT_SEQ_LINES ?= 20000

# The design code is compiled at -O1 in place of the default -Os, which
# takes GCC about 30 % less time. The unit runs are short, and the longest
# (nr_tmr) runs about a third slower.
OPT_FAST = -O1

NR_UNIT_SEQ_OBJS := $(patsubst %.cpp,%.o,$(shell awk -v limit=$(NR_UNIT_SEQ_LINES) \
  '/^VlCoroutine $(VM_PREFIX)_[A-Za-z0-9_]*___eval_initial/ { start = FNR } \
   /^}/ && start { if (FNR - start > limit) print FILENAME; start = 0 }' \
  $(filter-out %__Slow.cpp,$(wildcard $(VM_PREFIX)_*__[0-9]*.cpp)) /dev/null | sort -u))

$(NR_UNIT_SEQ_OBJS): override OPT_FAST = -O0 -fno-exceptions
$(NR_UNIT_SEQ_OBJS): override VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h

# Verilator tracks its sources but not this file, so every object depends on
# it and a change of flags here compiles them again
$(VK_OBJS_FAST) $(VK_OBJS_SLOW) $(VK_PCH_H).fast.gch $(VK_PCH_H).slow.gch: $(lastword $(MAKEFILE_LIST))
