PYTHON ?= python3
ROOT := $(CURDIR)

include tools/sim.mk

UNIT_TESTS :=
TOP_TESTS :=
include $(sort $(wildcard dv/unit/*/unit.mk))
include $(wildcard dv/top/top.mk)

.PHONY: all test lint elab clean

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf build
