# Compiles the generated top-level model one file at a time.
include Vtb_top.mk

TOP_OPT_LEVEL ?= -Og
OPT_FAST := $(TOP_OPT_LEVEL)
OPT_SLOW := -O0
OPT_GLOBAL := -O1

# C MODEL
# The C model runs at full optimization whatever the level of the generated code.
$(VK_USER_OBJS): private OPT_FAST := -O2

# TEST SEQUENCE
# The test sequence becomes one coroutine of over 10,000 lines, which gcc takes more than 15
# minutes to optimize, so the files that hold such a coroutine are compiled at -O0. A precompiled
# header must match the optimization level, so these files parse their own.
COROUTINE_SOURCES := $(shell awk 'FNR == 1 { co = 0 } /^[A-Za-z]/ { co = /^VlCoroutine /; n = 0 } \
	co && ++n > 10000 { print FILENAME; nextfile }' *.cpp)
COROUTINE_OBJECTS := $(COROUTINE_SOURCES:.cpp=.o)
$(COROUTINE_OBJECTS): private OPT_FAST := -O0
$(COROUTINE_OBJECTS): private VK_PCH_I_FAST :=
