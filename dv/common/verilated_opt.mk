# Read by the make that Verilator runs in a testbench build folder. Files that hold testbench
# processes (coroutines) and no evaluation of the design are compiled at OPT_SLOW with the slow
# precompiled header, because gcc takes about four times as long over them at -O1 and the runs
# spend little time in them. This needs ungrouped output, since a group file only includes the
# others.
FAST_SOURCES := $(filter-out %Slow.cpp,$(wildcard *.cpp))
PROCESS_SOURCES := $(shell grep -l '^VlCoroutine .*{$$' $(FAST_SOURCES) /dev/null)
EVAL_SOURCES := $(shell grep -l '^void .*___\(nba\|act\|ico\)_.*{$$' $(FAST_SOURCES) /dev/null)
TESTBENCH_PROCESS_OBJS := $(patsubst %.cpp,%.o,$(filter-out $(EVAL_SOURCES),$(PROCESS_SOURCES)))
$(TESTBENCH_PROCESS_OBJS): override OPT_FAST = $(OPT_SLOW)
$(TESTBENCH_PROCESS_OBJS): VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TESTBENCH_PROCESS_OBJS): $(addsuffix .slow.gch,$(wildcard *__pch.h))
