# Kiskadee-LTAP build targets

SHELL := /bin/bash
TOP := klt_top
FILELIST := rtl/klt.f
SEED ?= 1
TESTS ?= *
AREA ?=

include tools/tools.mk

LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all lint lint-verilator lint-slang test elab coverage clean

all: lint test elab

lint: lint-verilator lint-slang

# each shipped build: full size and the reduced size used for layout
lint-verilator:
	verilator --lint-only -Wall $(LINT_WAIVERS) -f $(FILELIST) --top-module $(TOP)
	verilator --lint-only -Wall $(LINT_WAIVERS) +define+KLT_REDUCED -f $(FILELIST) --top-module $(TOP)

lint-slang:
	slang -f $(FILELIST) --top $(TOP) -Weverything -Wno-unused -Wno-padding
	slang -f $(FILELIST) --top $(TOP) -Weverything -Wno-unused -Wno-padding -DKLT_REDUCED

test:
	python3 dv/run_tests.py --seed $(SEED) -k '$(TESTS)' $(addprefix --area ,$(AREA))

coverage:
	python3 dv/run_tests.py --seed $(SEED) --coverage -k '$(TESTS)'
	python3 dv/coverage_report.py build/test/cov

elab:
	$(ELAB_CMD)

clean:
	rm -rf build
