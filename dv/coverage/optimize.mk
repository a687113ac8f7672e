# Optimization of the coverage builds

# Compile the files over 4 MB without optimization, and with the header that is precompiled
# without it. Each holds one function of the top-level test code, which the compiler takes far
# longer to optimize than the runs gain. The settings are private, so the precompiled headers
# that these objects need are still built with the options of their own kind.
huge_objects := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(huge_objects): private override OPT_FAST = $(OPT_SLOW)
$(huge_objects): private override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(huge_objects): $(VK_PCH_H).slow.gch

# Compile the files over 1.4 MB that hold nothing but one combinational settle function with
# -O1 and without a precompiled header, which is built for -O2 only. Each of these took about
# 140 processor seconds at -O2, longer than any other file, and 14 at -O1, and the runs were no
# slower.
comb_objects := $(patsubst %.cpp,%.o,$(shell for file in $$(find . -maxdepth 1 -name '*.cpp' \
  -size +1400k); do [ "$$(grep -c '^void ' $$file)" = 1 ] && \
  grep -q '^void [A-Za-z0-9_]*___nba_comb__' $$file && echo $$file; done))
$(comb_objects): private override OPT_FAST = -O1
$(comb_objects): private override VK_PCH_I_FAST =

# Start the long compiles early, so they do not wait behind the short ones. The runtime objects
# come first in the link, so they are made to wait on these, because Verilator names the goal
# and a default goal of our own is not taken.
$(VK_GLOBAL_OBJS) $(VK_USER_OBJS): | $(comb_objects) $(huge_objects)
