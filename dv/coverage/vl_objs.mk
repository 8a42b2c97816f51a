# Read after the model's own makefile, in the bench's build folder
OPT_FAST := $(VL_CXX_OPT)
OPT_GLOBAL := $(VL_CXX_OPT)

# A test sequence with its tasks inlined becomes one coroutine of 25,000 to
# 100,000 lines, which output splitting cannot divide. The C++ compiler needs
# many minutes for it with any optimisation, so files holding such a function
# compile at -O0, without the precompiled header, which is valid only at one
# level.
VL_BIG_SRCS := $(shell awk '/^VlCoroutine .* [{]$$/ {start = FNR} \
  /^[}]$$/ && start {if (FNR - start > $(VL_BIG_LINES)) print FILENAME; start = 0}' *.cpp | sort -u)

# A group file of --output-groups includes others, and one that includes
# such a file must compile at -O0 as well
VL_BIG_OBJS := $(VL_BIG_SRCS) $(if $(VL_BIG_SRCS),$(shell grep -l -F \
  $(foreach f,$(VL_BIG_SRCS),-e '#include "$(f)"') *.cpp))
$(VL_BIG_OBJS:.cpp=.o): OPT_FAST := -O0
$(VL_BIG_OBJS:.cpp=.o): VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h

# Neither the model nor Verilator's runtime throws. Without exception
# handling the compiler needs about a quarter less time for these files,
# most of which went into the cleanups of the long coroutine.
$(VL_BIG_OBJS:.cpp=.o): CXXFLAGS += -fno-exceptions

# Verilator's runtime and the fatal handler compile the same way in every
# bench, so the caller's compiler cache builds them once a run
$(VK_GLOBAL_OBJS) $(VK_USER_OBJS): OBJCACHE := $(if $(VL_CCACHE),CCACHE_DIR=$(VL_CCACHE) ccache)
