# Optimization of the coverage builds

# Compile the files over 4 MB without optimization, and with the header that is precompiled
# without it. Each holds one function of the top-level test code, which the compiler takes far
# longer to optimize than the runs gain. The settings are private, so the precompiled headers
# that these objects need are still built with the options of their own kind.
huge_objects := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(huge_objects): private override OPT_FAST = $(OPT_SLOW)
$(huge_objects): private override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(huge_objects): $(VK_PCH_H).slow.gch
