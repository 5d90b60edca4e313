# Compiler flags of the top-level testbench build

# Keep the largest C++ files at -O0. One of them holds the initial block
# with every test, a single coroutine of about 260,000 lines, and gcc takes
# over 20 minutes on it at -O1. Verilator's make reads this file through
# MAKEFILES in the object folder, after verilation, so the sizes are known.
# These files include the plain header instead of the one precompiled at
# -O1, which gcc refuses at another optimization level.
large_sources := $(shell find . -maxdepth 1 -name '*.cpp' -size +8M)
$(large_sources:./%.cpp=%.o): CPPFLAGS += -O0
$(large_sources:./%.cpp=%.o): VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
