# Read by the generated make of the optimized top-level builds, after its own makefile.
# The task states_reach of tb_top becomes one C++ function of about 200,000 lines, which the
# compiler did not finish optimizing in 20 minutes, so the file that holds it is compiled at
# OPT_SLOW, like the set-up code. It goes without the precompiled header, which the compiler
# refuses at another optimization level.
slow_task_files := $(shell grep -l -s -e '__VnoInFunc_states_reach' $(VM_PREFIX)_*.cpp)
$(slow_task_files:.cpp=.o): override OPT_FAST := $(OPT_SLOW)
$(slow_task_files:.cpp=.o): override VK_PCH_I_FAST :=
