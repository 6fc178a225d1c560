# Compiles the generated top-level model, with optimization off for the largest files.
include Vtb_top.mk

TOP_OPT_LEVEL ?= -O1
OPT_FAST := $(TOP_OPT_LEVEL)
OPT_SLOW := -O0
OPT_GLOBAL := -O1

# A precompiled header must match the optimization level, so these files parse their own.
LARGE_OBJECTS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(LARGE_OBJECTS): private OPT_FAST := -O0
$(LARGE_OBJECTS): private VK_PCH_I_FAST :=

# The C model steps beside the design in every clock, so it is optimized at every P.
$(VK_USER_OBJS): private OPT_FAST := -O2
