# Cover points, bound into every Verilator build of a coverage run. A bind
# whose target module is not in a build binds nothing.

COVER_LIST := $(ROOT)/dv/cover/cover.f

# The compile of a model with line and branch counters takes far longer than
# its run in every test, so coverage builds are compiled without optimization.
COVERAGE_VLT_OPTIONS ?= -CFLAGS -O0

ifeq ($(COVERAGE),1)
VLT_COVERAGE_BUILD += -F $(COVER_LIST) $(COVERAGE_VLT_OPTIONS)
endif
